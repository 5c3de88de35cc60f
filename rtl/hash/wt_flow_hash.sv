// Keyed SipHash-2-4 of the 36-byte flow message, one flow every cycle.
//
// The load stage turns key and flow into the initial state, 28 half-round
// stages follow (four per message word, then eight for finalization) and a
// last stage folds the four lanes into the digest. Each message word rides
// along only until the half-round that absorbs it into v0.
module wt_flow_hash #(
    parameter type flow_t = wt_synp_pkg::wt_flow_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  flow_t                             in_flow,
    input  logic  [   wt_synp_pkg::KEY_W-1:0] key,
    output logic                              out_valid,
    output logic  [wt_synp_pkg::DIGEST_W-1:0] out_digest
);

  import wt_synp_pkg::*;
  import wt_siphash_pkg::*;

  localparam int unsigned MESSAGE_BYTES = $bits(flow_t) / 8;
  localparam int unsigned WORDS = wt_siphash_words(MESSAGE_BYTES);
  localparam int unsigned COMPRESS_STAGES = WORDS * HALF_ROUNDS_PER_WORD;
  localparam int unsigned STAGES = COMPRESS_STAGES + FINAL_HALF_ROUNDS;
  localparam int unsigned LATENCY = STAGES + 2;

  logic [MESSAGE_BYTES*8-1:0] message;
  logic [WORDS-1:0][LANE_W-1:0] words;
  wt_siphash_state_t state[STAGES+1];
  logic stage_valid[STAGES+1];

  // message words, first byte on the wire lowest
  assign message = in_flow;

  always_comb begin
    words = '0;
    for (int b = 0; b < MESSAGE_BYTES; b++) begin
      words[b/WORD_BYTES][(b%WORD_BYTES)*8+:8] = message[(MESSAGE_BYTES-1-b)*8+:8];
    end
    words[WORDS-1][LANE_W-1-:8] = 8'(MESSAGE_BYTES);
  end

  // load
  always_ff @(posedge clk) begin
    state[0] <= wt_siphash_init(key, words[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid[0] <= 1'b0;
    else stage_valid[0] <= in_valid;
  end

  // word w is absorbed into v0 by half-round HALF_ROUNDS_PER_WORD * (w + 1)
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam int unsigned HOLD = (w + 1) * HALF_ROUNDS_PER_WORD;
    logic [HOLD-1:0][LANE_W-1:0] line;

    always_ff @(posedge clk) begin
      line[0] <= words[w];
      for (int s = 1; s < HOLD; s++) line[s] <= line[s-1];
    end
  end

  // half-rounds
  for (genvar h = 1; h <= STAGES; h++) begin : g_round
    localparam int unsigned WORD = h / HALF_ROUNDS_PER_WORD - 1;
    wt_siphash_state_t mix;

    if (h % HALF_ROUNDS_PER_WORD != 0 || h > COMPRESS_STAGES) begin : g_plain
      assign mix = '0;
    end else if (h < COMPRESS_STAGES) begin : g_next_word
      assign mix = '{v0: g_word[WORD].line[h-1], v1: '0, v2: '0, v3: g_word[WORD+1].line[h-1]};
    end else begin : g_finalize
      assign mix = '{v0: g_word[WORD].line[h-1], v1: '0, v2: FINAL_MARK, v3: '0};
    end

    wt_siphash_round #(
        .SECOND_HALF(h % 2 == 0)
    ) u_round (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stage_valid[h-1]),
        .in_state (state[h-1]),
        .in_mix   (mix),
        .out_valid(stage_valid[h]),
        .out_state(state[h])
    );
  end

  // output
  always_ff @(posedge clk) begin
    out_digest <= wt_siphash_fold(state[STAGES]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= stage_valid[STAGES];
  end

  if (LATENCY != L_HASH) begin : g_latency_check
    $error("wt_flow_hash latency %0d does not match L_HASH", LATENCY);
  end

  // latency and known values
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##L_HASH out_valid);
  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##L_HASH !out_valid);
  a_known_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_flow, key}));
  a_known_digest :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_digest));

endmodule
