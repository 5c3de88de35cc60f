// Classification table and decision
//
// The rows that need only the parse record and the policy entry are settled
// first, then the filter hit and the cookie result join, and the last stage
// adds the pending-table hit and picks the column for the frame's mode. We
// always work out the engaged column, because monitor mode reports it and
// the idle column keeps its HIT, PENDING and TAGGED rows.
module wt_verdict_classify #(
    parameter type flags_t = logic,
    parameter type policy_rsp_t = wt_synp_pkg::wt_policy_rsp_t,
    parameter type lookup_rsp_t = wt_synp_pkg::wt_lookup_rsp_t,
    parameter type cookie_rsp_t = wt_synp_pkg::wt_cookie_rsp_t,
    parameter type decision_t = wt_synp_pkg::wt_decision_t,
    parameter type events_t = wt_synp_pkg::wt_verdict_events_t,
    localparam int unsigned COOKIE_W = wt_synp_pkg::COOKIE_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       probe_valid,
    input  flags_t                     probe_flags,
    input  logic                       probe_opt_malformed,
    input  policy_rsp_t                probe_policy,
    input  logic                       hit_valid,
    input  lookup_rsp_t                hit_rsp,
    input  logic                       cookie_rsp_valid,
    input  cookie_rsp_t                cookie_rsp,
    input  logic                       pending_hit,
    output logic                       pending_write,
    output logic                       decision_valid,
    output decision_t                  decision,
    output logic        [COOKIE_W-1:0] decision_cookie,
    output events_t                    events
);

  import wt_synp_pkg::*;

  localparam int unsigned T_PROBE = T_DECISION - 3;
  localparam int unsigned HIT_WAIT = T_PROBE + 1 - T_HIT;
  localparam logic [POLICY_IDX_W-1:0] UNMATCHED_INDEX = '1;

  typedef enum logic [1:0] {
    COLUMN_OFF,
    COLUMN_MONITOR,
    COLUMN_ENGAGED,
    COLUMN_IDLE
  } column_e;

  typedef struct packed {
    wt_action_e action;
    wt_class_e  class_id;
    wt_drop_e   drop;
  } result_t;

  localparam result_t FORWARD_PASS = '{
      action: ACT_FORWARD,
      class_id: CLASS_PASS,
      drop: DROP_NONE
  };

  typedef struct packed {
    column_e column;
    logic settled;
    result_t early;
    logic ack;
    logic rst;
    logic check;
    logic grace;
    logic [POLICY_IDX_W-1:0] policy_index;
  } frame_t;

  function automatic result_t outcome(input wt_action_e action, input wt_class_e class_id,
                                      input wt_drop_e drop);
    return '{action: action, class_id: class_id, drop: drop};
  endfunction

  // record rows
  logic   syn;
  logic   ack;
  logic   rst;
  logic   fin;
  logic   exception;
  logic   matched;
  logic   malformed;
  frame_t frame_s0;

  assign syn = probe_flags.tcp_flags[TCP_SYN];
  assign ack = probe_flags.tcp_flags[TCP_ACK];
  assign rst = probe_flags.tcp_flags[TCP_RST];
  assign fin = probe_flags.tcp_flags[TCP_FIN];
  assign exception = probe_flags.exc_fragment || probe_flags.exc_ip4_options || probe_flags.exc_ip6_ext;
  assign matched = probe_flags.is_tcp || exception;
  assign malformed = probe_flags.malformed || probe_opt_malformed;

  always_comb begin
    frame_s0 = '0;
    frame_s0.ack = ack;
    frame_s0.rst = rst;
    frame_s0.grace = probe_policy.grace;
    frame_s0.check = probe_flags.is_tcp && ack && !syn && !rst;
    frame_s0.policy_index = matched ? probe_policy.index : UNMATCHED_INDEX;

    // frames outside the policy table behave as in mode off
    if (!matched) frame_s0.column = COLUMN_OFF;
    else begin
      unique case (probe_policy.mode)
        MODE_OFF: frame_s0.column = COLUMN_OFF;
        MODE_MONITOR: frame_s0.column = COLUMN_MONITOR;
        MODE_PROXY: frame_s0.column = COLUMN_ENGAGED;
        MODE_THRESHOLD: frame_s0.column = probe_policy.engaged ? COLUMN_ENGAGED : COLUMN_IDLE;
      endcase
    end

    frame_s0.settled = 1'b1;
    if (!matched) frame_s0.early = FORWARD_PASS;
    else if (exception && probe_flags.possible_syn)
      frame_s0.early = outcome(ACT_DROP, CLASS_PASS, DROP_EXC_SYN);
    else if (exception) frame_s0.early = outcome(ACT_FORWARD, CLASS_EXCEPTION, DROP_NONE);
    else if (malformed) frame_s0.early = outcome(ACT_DROP, CLASS_PASS, DROP_MALFORMED);
    else if (syn && !ack && !rst && !fin)
      frame_s0.early = outcome(ACT_ANSWER, CLASS_PASS, DROP_NONE);
    else if (syn) frame_s0.early = outcome(ACT_DROP, CLASS_PASS, DROP_SYN_FLAGS);
    else frame_s0.settled = 1'b0;
  end

  // filter hit and cookie result join
  logic hit_late_valid;
  lookup_rsp_t hit_late;
  logic valid_s1;
  logic valid_s2;
  frame_t frame_s1;
  frame_t frame_s2;
  logic hit_s2;
  cookie_rsp_t cookie_s2;

  wt_delay_pipe #(
      .T              (lookup_rsp_t),
      .LATENCY        (HIT_WAIT),
      .RAM_MIN_LATENCY(HIT_WAIT + 1)
  ) u_hit_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid),
      .in_data  (hit_rsp),
      .out_valid(hit_late_valid),
      .out_data (hit_late)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= probe_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    frame_s1  <= frame_s0;
    frame_s2  <= frame_s1;
    hit_s2    <= hit_late.hit;
    cookie_s2 <= cookie_rsp;
  end

  // pending hit and column
  logic cookie_tag;
  logic kept_when_idle;
  result_t engaged;
  result_t chosen;
  result_t monitor;

  assign cookie_tag = frame_s2.ack && !frame_s2.rst && cookie_s2.valid;
  assign kept_when_idle = !frame_s2.settled && (hit_s2 || pending_hit || cookie_tag);

  always_comb begin
    if (frame_s2.settled) engaged = frame_s2.early;
    else if (hit_s2) engaged = outcome(ACT_FORWARD, CLASS_HIT, DROP_NONE);
    else if (pending_hit) engaged = outcome(ACT_FORWARD, CLASS_PENDING, DROP_NONE);
    else if (cookie_tag) engaged = outcome(ACT_FORWARD, CLASS_TAGGED, DROP_NONE);
    else if (frame_s2.grace) engaged = outcome(ACT_FORWARD, CLASS_GRACE, DROP_NONE);
    else engaged = outcome(ACT_DROP, CLASS_PASS, DROP_NO_COOKIE);

    chosen  = FORWARD_PASS;
    monitor = FORWARD_PASS;
    unique case (frame_s2.column)
      COLUMN_OFF: chosen = FORWARD_PASS;
      COLUMN_MONITOR: begin
        chosen  = outcome(ACT_FORWARD, CLASS_MONITOR, DROP_NONE);
        monitor = engaged;
      end
      COLUMN_ENGAGED: chosen = engaged;
      COLUMN_IDLE: chosen = kept_when_idle ? engaged : FORWARD_PASS;
    endcase
  end

  assign pending_write = valid_s2 && (frame_s2.column inside {COLUMN_ENGAGED, COLUMN_IDLE}) &&
      (chosen.class_id == CLASS_TAGGED);

  // decision and counter events
  decision_t decision_next;
  events_t events_next;

  always_comb begin
    decision_next = '0;
    decision_next.action = chosen.action;
    decision_next.drop = chosen.drop;
    decision_next.class_id = chosen.class_id;
    decision_next.monitor_action = monitor.action;
    decision_next.monitor_class = monitor.class_id;
    decision_next.monitor_drop = monitor.drop;
    decision_next.policy_index = frame_s2.policy_index;
    decision_next.cookie_valid = frame_s2.check && cookie_s2.valid;
    decision_next.option_field = cookie_s2.option_field;
    decision_next.mss = cookie_s2.mss;

    events_next = '0;
    events_next.rx_frame = valid_s2;
    if (valid_s2 && frame_s2.column == COLUMN_ENGAGED && chosen.action == ACT_DROP) begin
      events_next.drop_exc_syn   = (chosen.drop == DROP_EXC_SYN);
      events_next.drop_malformed = (chosen.drop == DROP_MALFORMED);
      events_next.drop_syn_flags = (chosen.drop == DROP_SYN_FLAGS);
      events_next.drop_no_cookie = (chosen.drop == DROP_NO_COOKIE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid <= 1'b0;
      events <= '0;
    end else begin
      decision_valid <= valid_s2;
      events <= events_next;
    end
  end

  always_ff @(posedge clk) begin
    decision <= decision_next;
    decision_cookie <= cookie_s2.cookie;
  end

  logic unused_epoch;
  assign unused_epoch = ^cookie_s2.epoch;

  // arrival order
  a_hit_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) hit_late_valid == valid_s1);
  a_cookie_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) cookie_rsp_valid == valid_s1);
  a_write_needs_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_write |-> cookie_tag && !pending_hit && !hit_s2);
  a_answer_engaged :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && chosen.action != ACT_FORWARD |-> frame_s2.column == COLUMN_ENGAGED);

endmodule
