// Completion order of the command path, seen on the command and completion streams.
// The filter side completes one command at a time in order, which the filter proofs show, and
// internal flushes come in as flow-key commits do.
module wt_host_cmd_formal #(
    parameter int unsigned CMD_DEPTH = 4,
    parameter int unsigned CPL_DEPTH = 4,
    localparam int unsigned CMD_W = wt_synp_pkg::CMD_W
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cmd_tvalid,
    input logic                      [CMD_W-1:0] cmd_tdata,
    input logic                                  cpl_tready,
    input logic                                  flush_request,
    input logic                                  filter_take,
    input logic                                  filter_done,
    input wt_synp_pkg::wt_cpl_status_e           filter_status,
    input logic                                  track_now
);

  import wt_synp_pkg::*;

  localparam int unsigned COUNT_W = $clog2(CMD_DEPTH + CPL_DEPTH + 4) + 1;
  localparam int unsigned OUTSTANDING = CMD_DEPTH + CPL_DEPTH + 1;

  logic cmd_tready;
  logic cpl_tvalid;
  logic [CMD_W-1:0] cpl_tdata;
  logic flush_req_valid;
  logic flush_req_ready;
  logic filt_cmd_valid;
  logic filt_cmd_ready;
  wt_cmd_t filt_cmd;
  logic filt_cpl_valid;
  logic filt_cpl_ready;
  wt_cpl_t filt_cpl;

  // In the proof the DUT is an extern module and takes its depths from the same -G settings.
`ifdef FORMAL
  wt_host_cmd_formal_dut u_dut (
`else
  wt_host_cmd_formal_dut #(
      .CMD_DEPTH(CMD_DEPTH),
      .CPL_DEPTH(CPL_DEPTH)
  ) u_dut (
`endif
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_tvalid     (cmd_tvalid),
      .cmd_tready     (cmd_tready),
      .cmd_tdata      (cmd_tdata),
      .cpl_tvalid     (cpl_tvalid),
      .cpl_tready     (cpl_tready),
      .cpl_tdata      (cpl_tdata),
      .flush_req_valid(flush_req_valid),
      .flush_req_ready(flush_req_ready),
      .filt_cmd_valid (filt_cmd_valid),
      .filt_cmd_ready (filt_cmd_ready),
      .filt_cmd       (filt_cmd),
      .filt_cpl_valid (filt_cpl_valid),
      .filt_cpl_ready (filt_cpl_ready),
      .filt_cpl       (filt_cpl)
  );

  // flush requests held until taken
  logic flush_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_hold <= 1'b0;
    else flush_hold <= flush_req_valid && !flush_req_ready;
  end

  assign flush_req_valid = flush_hold || flush_request;

  // filter, one command at a time, echoed in its completion
  logic busy;
  logic offered;
  wt_cmd_t held;
  wt_cpl_status_e held_status;

  assign filt_cmd_ready = filter_take && !busy;
  assign filt_cpl_valid = busy && (offered || filter_done);

  always_comb begin
    filt_cpl = '0;
    filt_cpl.opcode = held.opcode;
    filt_cpl.status = held_status;
    filt_cpl.tag = held.tag;
    filt_cpl.index = held.index;
    filt_cpl.fp = held.fp;
    filt_cpl.internal = held.internal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      offered <= 1'b0;
      held <= '0;
      held_status <= STATUS_DONE;
    end else begin
      if (filt_cmd_valid && filt_cmd_ready) begin
        busy <= 1'b1;
        held <= filt_cmd;
        held_status <= filter_status;
      end else if (filt_cpl_valid && filt_cpl_ready) busy <= 1'b0;
      offered <= filt_cpl_valid && !filt_cpl_ready;
    end
  end

  // host commands and completions
  logic accept;
  logic complete;
  logic [COUNT_W-1:0] outstanding;

  assign accept   = cmd_tvalid && cmd_tready;
  assign complete = cpl_tvalid && cpl_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + COUNT_W'(accept) - COUNT_W'(complete);
  end

  // external commands counted at the filter, to find the tracked one's status
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] filtered;
  logic filter_external;

  assign filter_external = filt_cpl_valid && filt_cpl_ready && !filt_cpl.internal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      filtered <= '0;
    end else begin
      accepted <= accepted + COUNT_W'(accept);
      filtered <= filtered + COUNT_W'(filter_external);
    end
  end

  // tracked command
  logic tracking;
  logic [COUNT_W-1:0] tracked_number;
  logic [3:0] tracked_status;
  logic [CMD_W-1:0] tracked_word;
  logic [COUNT_W-1:0] ahead;
  logic tracked_out;
  logic echo_ok;
  logic format_ok;

  assign tracked_out = tracking && complete && (ahead == '0);
  assign echo_ok = (cpl_tdata[63:60] == tracked_word[63:60])
      && (cpl_tdata[59:56] == tracked_status)
      && (cpl_tdata[47:32] == tracked_word[47:32]) && (cpl_tdata[27:0] == tracked_word[27:0]);
  assign format_ok = (cpl_tdata[55:48] == '0) && (cpl_tdata[31:28] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_word <= '0;
      tracked_number <= '0;
      tracked_status <= '0;
      ahead <= '0;
    end else begin
      if (tracking && filter_external && (filtered == tracked_number)) begin
        tracked_status <= 4'(filt_cpl.status);
      end
      if (tracked_out) tracking <= 1'b0;
      else if (tracking && complete) ahead <= ahead - COUNT_W'(1);
      if (accept && track_now && !tracking) begin
        tracking <= 1'b1;
        tracked_word <= cmd_tdata;
        tracked_number <= accepted;
        ahead <= outstanding - COUNT_W'(complete);
      end
    end
  end

  // command bits that the completion does not return, and the filter's own bad flag
  logic unused_bits;

  assign unused_bits = ^{tracked_word[59:48], tracked_word[31:28], held.bad};

`ifdef FORMAL
  logic past_valid = 1'b0;
  logic cmd_stall_q;
  logic [CMD_W-1:0] cmd_tdata_q;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    cmd_stall_q <= rst_n && cmd_tvalid && !cmd_tready;
    cmd_tdata_q <= cmd_tdata;
  end

  // Two bits each of tag, fingerprint and index stand for the rest, because every bit takes the
  // same path. A bad command needs no free bits here, since the filter side gives the status.
  always_comb begin
    if (!past_valid)
      assume (!rst_n);
      else assume (rst_n);
    if (cmd_stall_q) assume (cmd_tvalid && (cmd_tdata == cmd_tdata_q));
    assume (cmd_tdata[59:34] == '0);
    assume (cmd_tdata[31:18] == '0);
    assume (cmd_tdata[15:2] == '0);
  end

  always_comb begin
    if (rst_n) begin
      assert (int'(outstanding) <= OUTSTANDING);
      if (complete) begin
        assert (outstanding != '0);
        assert (format_ok);
      end
      if (tracked_out) assert (echo_ok);
      if (tracking) assert (ahead < outstanding);
    end
  end
`else
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= OUTSTANDING);
  a_completion_expected :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> outstanding != '0);
  a_completion_format :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> format_ok);
  a_completion_order :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_out |-> echo_ok);
  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < outstanding);
`endif

endmodule
