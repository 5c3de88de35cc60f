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
  localparam logic [INDEX_W-1:0] GROUP_BIT = INDEX_W'(1) << (IW - 1);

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
  logic [INDEX_W-1:0] last_pair;
  logic [FP_W-1:0] last_fp;

  // word stage
  logic word_valid;
  logic word_repeat;
  logic word_trusted;
  logic word_side_hit;
  logic [FP_W-1:0] word_fp;
  logic [GROUPS-1:0][BANKS-1:0][1:0] word_select;

  logic [GROUPS-1:0][BUCKET_W-1:0] word_bucket;
  logic word_slot_hit;

  // compare stage
  logic cmp_valid;
  logic cmp_repeat;
  logic cmp_trusted;
  logic cmp_side_hit;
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
  wt_cuckoo_alt #(
      .CFG(CFG)
  ) u_alt (
      .index(req_index),
      .fp   (req_fp),
      .alt  (req_alt)
  );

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
  // banks only every other cycle, and maintenance and the flush sweep get through. The group 1
  // bucket follows from the group 0 bucket and the fingerprint, so we compare only those two.
  assign read_repeat = read_valid && last_read && (read_pair[0] == last_pair)
      && (read_fp == last_fp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_read <= 1'b0;
    else last_read <= read_valid && !read_repeat;
  end

  always_ff @(posedge clk) begin
    last_pair <= read_pair[0];
    last_fp   <= read_fp;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_read
    assign rd_valid[g] = read_valid && !read_repeat;
    assign rd_bank[g]  = read_pair[g][BANK_SEL_W-1:0];
    assign rd_addr[g]  = WORD_AW'(read_pair[g] >> 4);
  end

  // Stash and victim are compared in the cycle of the bank reads. A stash entry holds its group 0
  // bucket, and the victim index can only equal the pair member of its own group.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      stash_match[e] = stash_used[e] && (stash_fp[e] == read_fp)
          && ((stash_index[e] & ~GROUP_BIT) == read_pair[0]);
    end
  end

  assign victim_match = victim_valid && (victim_fp == read_fp)
      && (victim_index == read_pair[victim_index[IW-1]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_valid <= 1'b0;
    else word_valid <= read_valid;
  end

  // Hits stay masked while a flush runs, because the banks hold garbage until the reset flush
  // has swept them and every flow is on its way out during any other flush.
  always_ff @(posedge clk) begin
    word_repeat <= read_repeat;
    word_trusted <= trusted && (read_fp != '0);
    word_side_hit <= (stash_match != '0) || victim_match;
    word_fp <= read_fp;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          word_select[g][b][h] <= (read_pair[g][BANK_SEL_W-1:0] == BANK_SEL_W'(b))
              && (read_pair[g][3] == 1'(h));
        end
      end
    end
  end

  // bucket select and slot compare
  always_comb begin
    word_slot_hit = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      word_bucket[g] = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          word_bucket[g] = word_bucket[g]
              | ({BUCKET_W{word_select[g][b][h]}} & rd_data[g][b][h*BUCKET_W+:BUCKET_W]);
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (word_bucket[g][s*FP_W+:FP_W] == word_fp) word_slot_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_valid <= 1'b0;
    else cmp_valid <= word_valid;
  end

  always_ff @(posedge clk) begin
    cmp_repeat <= word_repeat;
    cmp_trusted <= word_trusted;
    cmp_side_hit <= word_side_hit;
    slot_hit <= word_slot_hit;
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
