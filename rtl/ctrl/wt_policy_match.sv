// Policy table match with the rate meters
//
// A request is compared against all 16 active entries in the cycle after it
// arrives, which is the only cycle that reads the table, and the entry modes
// are captured there too. The next stage picks the lowest matching index or
// the default, and the third reads and updates that index's rate meter. The
// response leaves exactly L_POLICY cycles after the request.
module wt_policy_match #(
    parameter type policy_req_t = wt_synp_pkg::wt_policy_req_t,
    parameter type policy_rsp_t = wt_synp_pkg::wt_policy_rsp_t,
    parameter type policy_table_t = wt_ctrl_pkg::wt_policy_table_t,
    localparam int unsigned ENTRIES = wt_synp_pkg::POLICY_ENTRIES,
    localparam int unsigned INDEX_W = wt_synp_pkg::POLICY_IDX_W,
    localparam int unsigned RATE_W = wt_ctrl_pkg::RATE_W,
    localparam int unsigned TIMER_W = wt_ctrl_pkg::TIMER_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        policy_req_valid,
    input  policy_req_t                 policy_req,
    output logic                        policy_rsp_valid,
    output policy_rsp_t                 policy_rsp,
    input  policy_table_t               policy_table,
    input  logic          [TIMER_W-1:0] rate_window,
    input  logic                        window_restart,
    input  logic          [TIMER_W-1:0] grace_cycles
);

  import wt_synp_pkg::wt_mode_e;
  import wt_synp_pkg::MODE_PROXY;
  import wt_synp_pkg::MODE_THRESHOLD;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = wt_synp_pkg::ADDR_W / WORD_W;
  localparam int unsigned OFFSET_W = $clog2(WORD_W);
  localparam int unsigned PREFIX_W = wt_ctrl_pkg::PREFIX_LEN_W;
  localparam logic [PREFIX_W-1:0] IP4_BITS = PREFIX_W'(WORD_W);

  // address word w (0 holds bits 127:96) lies wholly inside the prefix
  function automatic logic word_full(input logic [PREFIX_W-1:0] prefix_len, input logic ip6,
                                     input int unsigned w);
    if (!ip6) return w == WORDS - 1 && prefix_len >= IP4_BITS;
    return prefix_len >= PREFIX_W'(WORD_W * (w + 1));
  endfunction

  // the prefix ends inside address word w
  function automatic logic word_partial(input logic [PREFIX_W-1:0] prefix_len, input logic ip6,
                                        input int unsigned w);
    if (!ip6) return w == WORDS - 1 && prefix_len < IP4_BITS;
    return int'(prefix_len[PREFIX_W-1:OFFSET_W]) == w;
  endfunction

  // Every word starts on a multiple of 32 bits, so one mask from the low bits
  // of the prefix length serves whichever word the prefix ends in.
  function automatic logic [WORD_W-1:0] partial_mask(input logic [OFFSET_W-1:0] bits);
    return ~({WORD_W{1'b1}} >> bits);
  endfunction

  // stage 1, request in
  logic s1_valid;
  policy_req_t s1_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_req   <= '0;
    end else begin
      s1_valid <= policy_req_valid;
      if (policy_req_valid) s1_req <= policy_req;
    end
  end

  // stage 1, compare against every entry
  logic [ENTRIES-1:0] entry_hit;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [WORD_W-1:0] partial;
      logic [WORD_W-1:0] mask;
      logic [WORD_W-1:0] diff;
      logic address_equal;
      logic port_equal;
      partial = partial_mask(policy_table[e].prefix_len[OFFSET_W-1:0]);
      address_equal = 1'b1;
      for (int w = 0; w < WORDS; w++) begin
        mask = '0;
        if (word_full(policy_table[e].prefix_len, policy_table[e].ip6, w)) mask = '1;
        else if (word_partial(policy_table[e].prefix_len, policy_table[e].ip6, w)) mask = partial;
        diff = s1_req.dst_addr[WORD_W*(WORDS-1-w)+:WORD_W]
            ^ policy_table[e].addr[WORD_W*(WORDS-1-w)+:WORD_W];
        if ((diff & mask) != '0) address_equal = 1'b0;
      end
      port_equal = policy_table[e].any_port || !s1_req.port_valid
          || s1_req.dst_port == policy_table[e].port;
      entry_hit[e] = policy_table[e].valid && policy_table[e].ip6 == s1_req.ip6
          && address_equal && port_equal;
    end
  end

  logic s2_valid;
  logic s2_count;
  logic [ENTRIES-1:0] s2_hit;
  wt_mode_e [ENTRIES:0] s2_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_count <= 1'b0;
      s2_hit   <= '0;
      s2_mode  <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_count <= s1_valid && s1_req.count_syn;
      s2_hit   <= entry_hit;
      for (int e = 0; e <= ENTRIES; e++) s2_mode[e] <= policy_table[e].mode;
    end
  end

  // stage 2, lowest index wins
  logic [INDEX_W-1:0] winner;

  always_comb begin
    winner = INDEX_W'(wt_synp_pkg::POLICY_DEFAULT);
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (s2_hit[e]) winner = INDEX_W'(e);
    end
  end

  logic s3_valid;
  logic s3_count;
  logic [INDEX_W-1:0] s3_index;
  wt_mode_e s3_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_count <= 1'b0;
      s3_index <= '0;
      s3_mode  <= wt_synp_pkg::MODE_OFF;
    end else begin
      s3_valid <= s2_valid;
      s3_count <= s2_count;
      s3_index <= winner;
      s3_mode  <= s2_mode[winner];
    end
  end

  // stage 3, rate meter
  logic [ENTRIES:0][RATE_W-1:0] rate_high;
  logic [ENTRIES:0][RATE_W-1:0] rate_low;
  logic meter_engaged;
  logic meter_grace;

  always_comb begin
    for (int e = 0; e <= ENTRIES; e++) begin
      rate_high[e] = policy_table[e].rate_high;
      rate_low[e]  = policy_table[e].rate_low;
    end
  end

  wt_rate_meter #(
      .METERS(ENTRIES + 1)
  ) u_rate_meter (
      .clk           (clk),
      .rst_n         (rst_n),
      .rate_high     (rate_high),
      .rate_low      (rate_low),
      .rate_window   (rate_window),
      .window_restart(window_restart),
      .grace_cycles  (grace_cycles),
      .hit_valid     (s3_valid),
      .hit_index     (s3_index),
      .hit_count     (s3_count),
      .hit_engaged   (meter_engaged),
      .hit_grace     (meter_grace)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_rsp_valid <= 1'b0;
      policy_rsp <= '0;
    end else begin
      policy_rsp_valid <= s3_valid;
      policy_rsp.index <= s3_index;
      policy_rsp.mode <= s3_mode;
      policy_rsp.engaged <= s3_mode == MODE_PROXY || (s3_mode == MODE_THRESHOLD && meter_engaged);
      policy_rsp.grace <= s3_mode == MODE_THRESHOLD && meter_grace;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_req_valid |-> ##(wt_synp_pkg::L_POLICY) policy_rsp_valid);
  a_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      !policy_req_valid |-> ##(wt_synp_pkg::L_POLICY) !policy_rsp_valid);
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_rsp_valid |-> policy_rsp.index <= INDEX_W'(wt_synp_pkg::POLICY_DEFAULT));
  a_grace_engaged :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_rsp_valid && policy_rsp.grace |-> policy_rsp.engaged);

endmodule
