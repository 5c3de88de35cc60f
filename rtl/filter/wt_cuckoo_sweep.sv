// Flush sweep, clearing every bank word around the lookup reads
module wt_cuckoo_sweep #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    localparam int unsigned GROUPS = 2,
    localparam int unsigned BANKS = wt_synp_pkg::BANKS_PER_GROUP,
    localparam int unsigned WORD_AW = CFG.index_w - 5
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic [GROUPS-1:0][BANKS-1:0]              lookup_busy,
    output logic [GROUPS-1:0][BANKS-1:0]              wr_valid,
    output logic [GROUPS-1:0][BANKS-1:0][WORD_AW-1:0] wr_addr,
    output logic                                      active,
    output logic                                      done
);

  // each bank runs its own address, so a lookup delays only the bank it holds
  logic [GROUPS-1:0][BANKS-1:0][WORD_AW:0] position;
  logic [GROUPS-1:0][BANKS-1:0] finished;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        finished[g][b] = position[g][b][WORD_AW];
        wr_valid[g][b] = active && !finished[g][b] && !lookup_busy[g][b];
        wr_addr[g][b]  = position[g][b][WORD_AW-1:0];
      end
    end
  end

  assign done = active && (&finished);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      position <= '0;
    end else if (start) begin
      active   <= 1'b1;
      position <= '0;
    end else begin
      if (done) active <= 1'b0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (wr_valid[g][b]) position[g][b] <= position[g][b] + (WORD_AW + 1)'(1'b1);
        end
      end
    end
  end

  // sweep bounds
  a_done_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);

endmodule
