// Command opcodes, completion statuses and the filter's command corner cases
module wt_cov_command #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type cmd_t = wt_synp_pkg::wt_cmd_t,
    parameter type cpl_t = wt_synp_pkg::wt_cpl_t,
    localparam int unsigned INDEX_W = wt_synp_pkg::INDEX_W,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input cmd_t cmd,
    input logic cpl_push,
    input cpl_t cpl_data,
    input logic stash_full,
    input logic chain_start,
    input logic chain_busy
);

  import wt_synp_pkg::*;

  localparam logic [INDEX_W-1:0] GROUP_BIT = INDEX_W'(1) << (CFG.index_w - 1);
  localparam logic [INDEX_W-1:0] INDEX_MASK = INDEX_W'((1 << CFG.index_w) - 1);

  // the member of the bucket pair with the group bit clear names the pair
  function automatic logic [INDEX_W-1:0] pair_name(input logic [INDEX_W-1:0] index,
                                                   input logic [FP_W-1:0] fp);
    logic [INDEX_W-1:0] masked;
    masked = index & INDEX_MASK;
    return (masked & GROUP_BIT) != '0 ? wt_alt_index(masked, fp, CFG.index_w) : masked;
  endfunction

  // flow whose insert started the running chain
  logic owner_valid;
  logic [INDEX_W-1:0] owner_pair;
  logic [FP_W-1:0] owner_fp;
  logic busy_q;

  logic accepted;
  logic completed;
  logic full_with_stash_full;
  logic owner_deleted;

  assign accepted = cmd_valid && cmd_ready && !cmd.internal;
  assign completed = cpl_push && !cpl_data.internal;
  assign full_with_stash_full = completed && (cpl_data.opcode == OP_INSERT)
      && (cpl_data.status == STATUS_FULL) && stash_full;
  assign owner_deleted = completed && owner_valid && chain_busy
      && (cpl_data.opcode == OP_DELETE) && (cpl_data.status == STATUS_DONE)
      && (cpl_data.fp == owner_fp) && (pair_name(
      cpl_data.index, cpl_data.fp
  ) == owner_pair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= chain_busy;
      if (chain_start && cpl_push) begin
        owner_valid <= 1'b1;
        owner_pair <= pair_name(cpl_data.index, cpl_data.fp);
        owner_fp <= cpl_data.fp;
      end else if (busy_q && !chain_busy) begin
        owner_valid <= 1'b0;
      end
    end
  end

  covergroup command_cg;
    opcode_cp: coverpoint cmd.opcode {
      bins nop = {OP_NOP};
      bins insert = {OP_INSERT};
      bins delete = {OP_DELETE};
      bins flush = {OP_FLUSH};
      bins other = {[4 : 15]};
    }
  endgroup

  covergroup completion_cg;
    status_cp: coverpoint cpl_data.status {
      bins done = {STATUS_DONE};
      bins full = {STATUS_FULL};
      bins not_found = {STATUS_NOT_FOUND};
      bins bad_command = {STATUS_BAD_COMMAND};
    }
  endgroup

  covergroup command_corner_cg;
    full_stash_cp: coverpoint full_with_stash_full {bins insert_failed = {1'b1};}
    delete_relocating_cp: coverpoint owner_deleted {bins deleted = {1'b1};}
  endgroup

  command_cg command_cov = new;
  completion_cg completion_cov = new;
  command_corner_cg command_corner_cov = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (accepted) command_cov.sample();
      if (completed) begin
        completion_cov.sample();
        command_corner_cov.sample();
      end
    end
  end

endmodule
