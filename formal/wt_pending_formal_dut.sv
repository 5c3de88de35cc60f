// Reduced wt_pending for the ownership proof
module wt_pending_formal_dut #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned CLEAR_DELAY = 8,
    localparam wt_synp_pkg::wt_synp_cfg_t CFG = '{
        index_w: wt_synp_pkg::WT_CFG_SMALL.index_w,
        stash_entries: wt_synp_pkg::WT_CFG_SMALL.stash_entries,
        max_relocations: wt_synp_pkg::WT_CFG_SMALL.max_relocations,
        stash_drain_level: wt_synp_pkg::WT_CFG_SMALL.stash_drain_level,
        pending_entries: ENTRIES,
        pending_clear_delay: CLEAR_DELAY,
        fwd_latency: wt_synp_pkg::WT_CFG_SMALL.fwd_latency,
        host_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.host_fifo_beats,
        synack_queue_frames: wt_synp_pkg::WT_CFG_SMALL.synack_queue_frames,
        htx_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.htx_fifo_beats,
        cmd_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cmd_fifo_depth,
        cpl_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cpl_fifo_depth
    }
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  probe_valid,
    input  logic                       [wt_synp_pkg::INDEX_W-1:0] probe_index,
    input  logic                       [   wt_synp_pkg::FP_W-1:0] probe_fp,
    output logic                                                  hit,
    input  logic                                                  write_valid,
    input  logic                                                  insert_valid,
    input  wt_synp_pkg::wt_insert_ev_t                            insert_ev,
    input  logic                                                  flush_done,
    input  logic                       [                    31:0] pending_age
);

  wt_pending #(
      .CFG(CFG)
  ) u_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .probe_valid (probe_valid),
      .probe_index (probe_index),
      .probe_fp    (probe_fp),
      .hit         (hit),
      .write_valid (write_valid),
      .insert_valid(insert_valid),
      .insert_ev   (insert_ev),
      .flush_done  (flush_done),
      .pending_age (pending_age)
  );

endmodule
