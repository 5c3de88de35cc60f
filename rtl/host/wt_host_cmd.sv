// Command decode, command and completion FIFOs
module wt_host_cmd #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type cmd_t = wt_synp_pkg::wt_cmd_t,
    parameter type cpl_t = wt_synp_pkg::wt_cpl_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cmd_tvalid,
    output logic                          cmd_tready,
    input  logic [wt_synp_pkg::CMD_W-1:0] cmd_tdata,
    output logic                          cpl_tvalid,
    input  logic                          cpl_tready,
    output logic [wt_synp_pkg::CMD_W-1:0] cpl_tdata,
    input  logic                          flush_req_valid,
    output logic                          flush_req_ready,
    output logic                          filt_cmd_valid,
    input  logic                          filt_cmd_ready,
    output cmd_t                          filt_cmd,
    input  logic                          filt_cpl_valid,
    output logic                          filt_cpl_ready,
    input  cpl_t                          filt_cpl
);

  import wt_synp_pkg::*;

  localparam int unsigned STATUS_LSB = 56;
  localparam int unsigned TAG_LSB = 32;
  localparam int unsigned FP_LSB = 16;
  localparam logic [INDEX_W-1:0] INDEX_OVER = INDEX_W'({32'hFFFF_FFFF, 32'h0} >> (32 - CFG.index_w));

  typedef struct packed {
    logic [3:0] opcode;
    logic [11:0] zero_high;
    logic [TAG_W-1:0] tag;
    logic [3:0] zero_low;
    logic [FP_W-1:0] fp;
    logic [INDEX_W-1:0] index;
  } cmd_word_t;

  // Ports stay closed for the first cycle after reset because the FIFO
  // counters look ready while rst_n is low.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // decode
  cmd_word_t word;
  cmd_t decoded;
  cmd_t flush_cmd;
  logic targeted;

  assign word = cmd_word_t'(cmd_tdata);
  assign targeted = (word.opcode == OP_INSERT) || (word.opcode == OP_DELETE);

  always_comb begin
    decoded = '0;
    decoded.opcode = wt_opcode_e'(word.opcode);
    decoded.tag = word.tag;
    decoded.index = word.index;
    decoded.fp = word.fp;
    decoded.internal = 1'b0;
    decoded.bad = (word.opcode > OP_FLUSH) || (word.zero_high != '0) || (word.zero_low != '0) ||
        (targeted && (word.fp == '0)) || (targeted && ((word.index & INDEX_OVER) != '0));

    flush_cmd = '0;
    flush_cmd.opcode = OP_FLUSH;
    flush_cmd.internal = 1'b1;
  end

  // command order, internal flush first
  localparam int unsigned CMD_COUNT_W = $clog2(CFG.cmd_fifo_depth + 1);
  localparam int unsigned CPL_COUNT_W = $clog2(CFG.cpl_fifo_depth + 1);

  logic cmd_in_valid;
  logic cmd_in_ready;
  logic [CMD_COUNT_W-1:0] cmd_count;
  cmd_t cmd_in;

  assign cmd_in_valid = active_q && (flush_req_valid || cmd_tvalid);
  assign cmd_in = flush_req_valid ? flush_cmd : decoded;
  assign flush_req_ready = active_q && cmd_in_ready;
  assign cmd_tready = active_q && cmd_in_ready && !flush_req_valid;

  wt_fifo #(
      .T    (cmd_t),
      .DEPTH(CFG.cmd_fifo_depth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_in_valid),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .out_valid(filt_cmd_valid),
      .out_ready(filt_cmd_ready),
      .out_data (filt_cmd),
      .count    (cmd_count)
  );

  // completions, internal ones dropped
  typedef struct packed {
    logic [3:0] opcode;
    logic [3:0] status;
    logic [TAG_W-1:0] tag;
    logic [FP_W-1:0] fp;
    logic [INDEX_W-1:0] index;
  } cpl_entry_t;

  logic cpl_in_ready;
  logic [CPL_COUNT_W-1:0] cpl_count;
  cpl_entry_t cpl_in;
  cpl_entry_t cpl_entry;
  cmd_word_t cpl_word;

  assign filt_cpl_ready = cpl_in_ready;

  assign cpl_in = '{
          opcode: filt_cpl.opcode,
          status: filt_cpl.status,
          tag: filt_cpl.tag,
          fp: filt_cpl.fp,
          index: filt_cpl.index
      };

  wt_fifo #(
      .T    (cpl_entry_t),
      .DEPTH(CFG.cpl_fifo_depth)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (filt_cpl_valid && !filt_cpl.internal),
      .in_ready (cpl_in_ready),
      .in_data  (cpl_in),
      .out_valid(cpl_tvalid),
      .out_ready(cpl_tready),
      .out_data (cpl_entry),
      .count    (cpl_count)
  );

  always_comb begin
    cpl_word = '0;
    cpl_word.opcode = cpl_entry.opcode;
    cpl_word.zero_high[11:8] = cpl_entry.status;
    cpl_word.tag = cpl_entry.tag;
    cpl_word.fp = cpl_entry.fp;
    cpl_word.index = cpl_entry.index;
  end

  assign cpl_tdata = CMD_W'(cpl_word);

  // assertions
  a_cmd_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !cmd_tready && !flush_req_valid |-> int'(cmd_count) == CFG.cmd_fifo_depth);
  a_cpl_level :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_tvalid == (cpl_count != '0));
  a_flush_first :
  assert property (@(posedge clk) disable iff (!rst_n) flush_req_valid |-> !cmd_tready);
  a_flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_req_valid && !flush_req_ready |=> flush_req_valid);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_cmd_valid && !filt_cmd_ready |=> filt_cmd_valid && $stable(
      filt_cmd
  ));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_tvalid && !cpl_tready |=> cpl_tvalid && $stable(
      cpl_tdata
  ));
  a_cpl_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_tvalid |-> cpl_tdata[STATUS_LSB-1:TAG_LSB+TAG_W] == '0 &&
      cpl_tdata[TAG_LSB-1:FP_LSB+FP_W] == '0);

endmodule
