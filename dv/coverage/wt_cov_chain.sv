// How each relocation chain or stash drain of the filter ends
module wt_cov_chain #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    localparam int unsigned STEP_W = $clog2(CFG.max_relocations + 1),
    localparam int unsigned SEL_W = $clog2(CFG.stash_entries)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              busy,
    input logic              kill,
    input logic              victim_removed,
    input logic              entry_removed,
    input logic [ SEL_W-1:0] entry_removed_sel,
    input logic [ SEL_W-1:0] drain_sel,
    input logic              draining,
    input logic              place,
    input logic              drain_place,
    input logic              park,
    input logic              commit,
    input logic [       1:0] action,
    input logic [STEP_W-1:0] steps
);

  // action encoding of the chain's decision
  localparam logic [1:0] ACTION_QUIT = 2'd3;

  typedef enum logic [2:0] {
    END_NONE,
    END_FREE_SLOT,
    END_LIMIT,
    END_WAITING_INSERT,
    END_DELETE,
    END_FLUSH
  } end_e;

  end_e reason;

  always_comb begin
    reason = END_NONE;
    if (busy && kill) reason = END_FLUSH;
    else if (busy && (victim_removed
        || (draining && entry_removed && (entry_removed_sel == drain_sel))))
      reason = END_DELETE;
    else if (place || drain_place) reason = END_FREE_SLOT;
    else if (park && (steps == STEP_W'(CFG.max_relocations))) reason = END_LIMIT;
    else if (park || (commit && (action == ACTION_QUIT))) reason = END_WAITING_INSERT;
  end

  covergroup chain_end_cg;
    reason_cp: coverpoint reason {
      bins free_slot = {END_FREE_SLOT};
      bins relocation_limit = {END_LIMIT};
      bins waiting_insert = {END_WAITING_INSERT};
      bins deleted = {END_DELETE};
      bins flushed = {END_FLUSH};
    }
  endgroup

  chain_end_cg chain_end_cov = new;

  always @(posedge clk) begin
    if (rst_n && (reason != END_NONE)) chain_end_cov.sample();
  end

endmodule
