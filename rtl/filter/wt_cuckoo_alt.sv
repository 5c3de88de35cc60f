// Other bucket of a fingerprint, the package rule with the hash multiply in signed digits
module wt_cuckoo_alt #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    localparam int unsigned INDEX_W = wt_synp_pkg::INDEX_W,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W
) (
    input  logic [INDEX_W-1:0] index,
    input  logic [   FP_W-1:0] fp,
    output logic [INDEX_W-1:0] alt
);

  localparam int unsigned IW = CFG.index_w;
  localparam int unsigned HASH_W = wt_synp_pkg::FP_HASH_W;
  localparam int unsigned PRODUCT_W = 32;
  localparam logic [INDEX_W-1:0] GROUP_BIT = INDEX_W'(1) << (IW - 1);
  localparam logic [INDEX_W-1:0] LOW_MASK = GROUP_BIT - INDEX_W'(1);

  logic [PRODUCT_W-1:0] term;
  logic [PRODUCT_W-1:0] product;
  logic [HASH_W-1:0] hash;

  // fp times 32'h9E3779B1 with the constant as 2^0 - 2^4 - 2^6 + 2^9 - 2^11 - 2^15 - 2^19 + 2^22
  // - 2^25 + 2^29 + 2^31, which takes 11 partial products where the plain multiply takes 19
  assign term = PRODUCT_W'(fp);
  assign product = term + (term << 9) + (term << 22) + (term << 29) + (term << 31) - (term << 4)
      - (term << 6) - (term << 11) - (term << 15) - (term << 19) - (term << 25);
  assign hash = HASH_W'(product >> (PRODUCT_W - HASH_W));

  assign alt = (index ^ (GROUP_BIT | (INDEX_W'(hash) & LOW_MASK))) & (GROUP_BIT | LOW_MASK);

  // same rule as the package
  always_comb begin
    a_package_rule : assert (alt == wt_synp_pkg::wt_alt_index(index, fp, IW));
  end

endmodule
