// Flush sweep, clearing the same word of every bank each cycle while lookups stay off the banks
module wt_cuckoo_sweep #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    localparam int unsigned WORD_AW = CFG.index_w - 5
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    output logic [WORD_AW-1:0] wr_addr,
    output logic               active,
    output logic               done
);

  logic [WORD_AW-1:0] position;

  assign wr_addr = position;
  assign done = active && (position == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      position <= '0;
    end else if (start) begin
      active   <= 1'b1;
      position <= '0;
    end else if (active) begin
      if (done) active <= 1'b0;
      position <= position + WORD_AW'(1'b1);
    end
  end

  // sweep bounds
  a_done_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);

endmodule
