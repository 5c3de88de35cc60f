// Lookup pipeline of the cuckoo filter.
// The bank reads happen two cycles after the request, and in that same cycle we compare the pair
// and fingerprint against the stash and the victim register. The hit leaves L_LOOKUP cycles after
// the request and a lookup never waits.
module wt_cuckoo_lookup #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type lookup_req_t = wt_synp_pkg::wt_lookup_req_t,
    parameter type lookup_rsp_t = wt_synp_pkg::wt_lookup_rsp_t,
    localparam int unsigned GROUPS = 2,
    localparam int unsigned INDEX_W = wt_synp_pkg::INDEX_W,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W,
    localparam int unsigned SLOTS = wt_synp_pkg::SLOTS,
    localparam int unsigned BANKS = wt_synp_pkg::BANKS_PER_GROUP,
    localparam int unsigned BANK_SEL_W = wt_synp_pkg::BANK_SEL_W,
    localparam int unsigned BUCKET_W = wt_synp_pkg::BUCKET_W,
    localparam int unsigned WORD_W = wt_synp_pkg::WORD_W,
    localparam int unsigned WORD_AW = CFG.index_w - 5,
    localparam int unsigned ENTRIES = CFG.stash_entries
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  lookup_valid,
    input  lookup_req_t                                           lookup_req,
    output logic                                                  hit_valid,
    output lookup_rsp_t                                           hit_rsp,
    input  logic                                                  trusted,
    output logic        [ GROUPS-1:0]                             rd_valid,
    output logic        [ GROUPS-1:0][BANK_SEL_W-1:0]             rd_bank,
    output logic        [ GROUPS-1:0][   WORD_AW-1:0]             rd_addr,
    input  logic        [ GROUPS-1:0][     BANKS-1:0][WORD_W-1:0] rd_data,
    input  logic        [ENTRIES-1:0]                             stash_used,
    input  logic        [ENTRIES-1:0][   INDEX_W-1:0]             stash_index,
    input  logic        [ENTRIES-1:0][      FP_W-1:0]             stash_fp,
    input  logic                                                  victim_valid,
    input  logic        [INDEX_W-1:0]                             victim_index,
    input  logic        [   FP_W-1:0]                             victim_fp
);

  localparam int unsigned IW = CFG.index_w;
  localparam int unsigned TAIL = wt_synp_pkg::L_LOOKUP - 4;
  localparam logic [INDEX_W-1:0] INDEX_MASK = INDEX_W'((1 << IW) - 1);

  // request register
  logic req_valid;
  logic [INDEX_W-1:0] req_index;
  logic [FP_W-1:0] req_fp;
  logic [INDEX_W-1:0] req_alt;
  logic req_index_group;

  // bank read stage
  logic read_valid;
  logic [GROUPS-1:0][INDEX_W-1:0] read_pair;
  logic [FP_W-1:0] read_fp;
  logic [ENTRIES-1:0] stash_match;
  logic victim_match;
  logic read_repeat;
  logic last_read;
  logic [GROUPS-1:0][INDEX_W-1:0] last_pair;
  logic [FP_W-1:0] last_fp;

  // word stage
  logic word_valid;
  logic word_repeat;
  logic word_trusted;
  logic word_side_hit;
  logic [FP_W-1:0] word_fp;
  logic [GROUPS-1:0][BANK_SEL_W-1:0] word_bank;
  logic [GROUPS-1:0] word_half;

  // compare stage
  logic cmp_valid;
  logic cmp_repeat;
  logic cmp_trusted;
  logic cmp_side_hit;
  logic [FP_W-1:0] cmp_fp;
  logic [GROUPS-1:0][BUCKET_W-1:0] cmp_bucket;
  logic slot_hit;

  // answer delay
  logic [TAIL-1:0] tail_valid;
  logic [TAIL-1:0] tail_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_valid <= 1'b0;
    else req_valid <= lookup_valid;
  end

  always_ff @(posedge clk) begin
    req_index <= lookup_req.index & INDEX_MASK;
    req_fp <= lookup_req.fp;
  end

  // bucket pair, ordered by group
  assign req_alt = wt_synp_pkg::wt_alt_index(req_index, req_fp, IW);
  assign req_index_group = req_index[IW-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid <= 1'b0;
    else read_valid <= req_valid;
  end

  always_ff @(posedge clk) begin
    read_pair[0] <= req_index_group ? req_alt : req_index;
    read_pair[1] <= req_index_group ? req_index : req_alt;
    read_fp <= req_fp;
  end

  // A lookup equal to the one just before it skips its bank reads and takes that answer, whose
  // sample point still follows its own request. A single flow at line rate then holds its two
  // banks only every other cycle, and maintenance and the flush sweep get through.
  assign read_repeat = read_valid && last_read && (read_pair == last_pair) && (read_fp == last_fp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_read <= 1'b0;
    else last_read <= read_valid && !read_repeat;
  end

  always_ff @(posedge clk) begin
    last_pair <= read_pair;
    last_fp   <= read_fp;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_read
    assign rd_valid[g] = read_valid && !read_repeat;
    assign rd_bank[g]  = read_pair[g][BANK_SEL_W-1:0];
    assign rd_addr[g]  = WORD_AW'(read_pair[g] >> 4);
  end

  // stash and victim are compared in the cycle of the bank reads
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      stash_match[e] = stash_used[e] && (stash_fp[e] == read_fp)
          && ((stash_index[e] == read_pair[0]) || (stash_index[e] == read_pair[1]));
    end
  end

  assign victim_match = victim_valid && (victim_fp == read_fp)
      && ((victim_index == read_pair[0]) || (victim_index == read_pair[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_valid <= 1'b0;
    else word_valid <= read_valid;
  end

  // The banks hold garbage until the reset flush has swept them, so hits stay masked until then.
  always_ff @(posedge clk) begin
    word_repeat <= read_repeat;
    word_trusted <= trusted && (read_fp != '0);
    word_side_hit <= (stash_match != '0) || victim_match;
    word_fp <= read_fp;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      word_bank[g] <= read_pair[g][BANK_SEL_W-1:0];
      word_half[g] <= read_pair[g][3];
    end
  end

  // bucket select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_valid <= 1'b0;
    else cmp_valid <= word_valid;
  end

  always_ff @(posedge clk) begin
    cmp_repeat <= word_repeat;
    cmp_trusted <= word_trusted;
    cmp_side_hit <= word_side_hit;
    cmp_fp <= word_fp;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      cmp_bucket[g] <= word_half[g] ? rd_data[g][word_bank[g]][WORD_W-1:BUCKET_W]
          : rd_data[g][word_bank[g]][BUCKET_W-1:0];
    end
  end

  // slot compare
  always_comb begin
    slot_hit = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (cmp_bucket[g][s*FP_W+:FP_W] == cmp_fp) slot_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid <= '0;
      tail_hit   <= '0;
    end else begin
      tail_valid <= {tail_valid[TAIL-2:0], cmp_valid};
      tail_hit <= {
        tail_hit[TAIL-2:0],
        cmp_valid && (cmp_repeat ? tail_hit[0] : cmp_trusted && (slot_hit || cmp_side_hit))
      };
    end
  end

  assign hit_valid = tail_valid[TAIL-1];

  always_comb begin
    hit_rsp = '0;
    hit_rsp.hit = tail_hit[TAIL-1];
  end

  if (TAIL < 2) begin : g_latency_check
    $error("wt_cuckoo_lookup needs L_LOOKUP of 6 or more");
  end

  // answer timing
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##(wt_synp_pkg::L_LOOKUP) hit_valid);
  a_repeat_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_repeat && cmp_valid |-> tail_valid[0]);
  a_hit_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hit_rsp.hit |-> hit_valid);

endmodule
