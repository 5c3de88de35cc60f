// Keyed SipHash-2-4 of the 36-byte flow message, one flow every cycle.
//
// The load stage turns key and flow into the initial state and 28 half-round
// stages follow (four per message word, then eight for finalization). The last
// one folds the four lanes into the digest as it goes, and a plain register pads
// the digest to L_HASH. Each message word rides along only until the half-round
// that absorbs it into v0.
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
  localparam int unsigned OUTPUT_DELAY = L_HASH - STAGES - 1;

  logic [MESSAGE_BYTES*8-1:0] message;
  logic [WORDS-1:0][LANE_W-1:0] words;
  wt_siphash_state_t state[STAGES];
  logic stage_valid[STAGES];
  wt_siphash_state_t init_state;
  logic [LANE_W-1:0] load_v0;
  logic [LANE_W-1:0] load_v1;
  logic [LANE_W-1:0] load_v3;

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
  // The initial v2 is v0 with other constant bits, so one register serves both.
  assign init_state = wt_siphash_init(key, words[0]);
  assign state[0]   = '{v0: load_v0, v1: load_v1, v2: load_v0 ^ INIT_V0 ^ INIT_V2, v3: load_v3};

  always_ff @(posedge clk) begin
    load_v0 <= init_state.v0;
    load_v1 <= init_state.v1;
    load_v3 <= init_state.v3;
  end

  logic unused_init;
  assign unused_init = ^init_state.v2;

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
  for (genvar h = 1; h < STAGES; h++) begin : g_round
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

  // last half-round and fold
  logic [OUTPUT_DELAY:0][DIGEST_W-1:0] digest_line;
  logic [OUTPUT_DELAY:0] valid_line;

  always_ff @(posedge clk) begin
    digest_line[0] <= wt_siphash_last_fold(
        state[STAGES-1].v1, state[STAGES-1].v2, state[STAGES-1].v3
    );
    for (int s = 1; s <= OUTPUT_DELAY; s++) digest_line[s] <= digest_line[s-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_line <= '0;
    else valid_line <= {valid_line[OUTPUT_DELAY-1:0], stage_valid[STAGES-1]};
  end

  assign out_valid  = valid_line[OUTPUT_DELAY];
  assign out_digest = digest_line[OUTPUT_DELAY];

  // The fold assumes the last half-round is a second half.
  if (STAGES % 2 != 0 || L_HASH < STAGES + 2) begin : g_shape_check
    $error("wt_flow_hash needs an even stage count and L_HASH of at least %0d", STAGES + 2);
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
