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
  localparam int unsigned TERMS = 11;
  localparam int unsigned POSITIVE = 5;
  localparam int unsigned ROWS = TERMS + 1;
  localparam logic [INDEX_W-1:0] GROUP_BIT = INDEX_W'(1) << (IW - 1);
  localparam logic [INDEX_W-1:0] LOW_MASK = GROUP_BIT - INDEX_W'(1);

  // 32'h9E3779B1 is 2^0 + 2^9 + 2^22 + 2^29 + 2^31 - 2^4 - 2^6 - 2^11 - 2^15 - 2^19 - 2^25
  localparam int unsigned SHIFT[TERMS] = '{0, 9, 22, 29, 31, 4, 6, 11, 15, 19, 25};

  // A negative term is the inverted fingerprint shifted, plus 2^k - 2^(k + 12), and those
  // constants are summed into one row.
  function automatic logic [PRODUCT_W-1:0] negative_constant();
    logic [63:0] sum;
    sum = '0;
    for (int unsigned t = POSITIVE; t < TERMS; t++) begin
      sum = sum + (64'(1) << SHIFT[t]) - (64'(1) << (SHIFT[t] + FP_W));
    end
    return PRODUCT_W'(sum);
  endfunction

  typedef logic [PRODUCT_W-1:0] row_t;

  function automatic row_t [1:0] compress(row_t a, row_t b, row_t c);
    row_t [1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  row_t [ROWS-1:0] term;
  row_t [7:0] level1;
  row_t [5:0] level2;
  row_t [3:0] level3;
  row_t [2:0] level4;
  row_t [1:0] level5;
  row_t product;
  logic [FP_W-1:0] inverted;
  logic [HASH_W-1:0] hash;

  assign inverted = ~fp;

  always_comb begin
    for (int unsigned t = 0; t < TERMS; t++) begin
      logic [FP_W-1:0] digits;
      digits  = (t < POSITIVE) ? fp : inverted;
      term[t] = row_t'(digits) << SHIFT[t];
    end
    term[TERMS] = negative_constant();
  end

  // carry-save tree, twelve rows down to two, then one carry-propagate add
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      level1[2*k+:2] = compress(term[3*k], term[3*k+1], term[3*k+2]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      level2[2*k+:2] = compress(level1[3*k], level1[3*k+1], level1[3*k+2]);
    end
    level2[5:4] = level1[7:6];
    for (int unsigned k = 0; k < 2; k++) begin
      level3[2*k+:2] = compress(level2[3*k], level2[3*k+1], level2[3*k+2]);
    end
    level4[1:0] = compress(level3[0], level3[1], level3[2]);
    level4[2] = level3[3];
    level5 = compress(level4[0], level4[1], level4[2]);
  end

  // Ripple carry for the last add. It fits the cycle and takes a fraction of the cells of the
  // prefix adder that the flow maps a plus operator to.
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int unsigned i = 0; i < PRODUCT_W; i++) begin
      product[i] = level5[0][i] ^ level5[1][i] ^ carry;
      carry = (level5[0][i] & level5[1][i]) | (carry & (level5[0][i] ^ level5[1][i]));
    end
  end
  assign hash = HASH_W'(product >> (PRODUCT_W - HASH_W));

  assign alt  = (index ^ (GROUP_BIT | (INDEX_W'(hash) & LOW_MASK))) & (GROUP_BIT | LOW_MASK);

  // same rule as the package
  always_comb begin
    a_package_rule : assert (alt == wt_synp_pkg::wt_alt_index(index, fp, IW));
  end

endmodule
