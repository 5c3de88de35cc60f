// Reduced wt_host_cmd for the completion order proof
module wt_host_cmd_formal_dut #(
    parameter int unsigned CMD_DEPTH = 4,
    parameter int unsigned CPL_DEPTH = 4,
    localparam wt_synp_pkg::wt_synp_cfg_t CFG = '{
        index_w: wt_synp_pkg::WT_CFG_SMALL.index_w,
        stash_entries: wt_synp_pkg::WT_CFG_SMALL.stash_entries,
        max_relocations: wt_synp_pkg::WT_CFG_SMALL.max_relocations,
        stash_drain_level: wt_synp_pkg::WT_CFG_SMALL.stash_drain_level,
        pending_entries: wt_synp_pkg::WT_CFG_SMALL.pending_entries,
        pending_clear_delay: wt_synp_pkg::WT_CFG_SMALL.pending_clear_delay,
        fwd_latency: wt_synp_pkg::WT_CFG_SMALL.fwd_latency,
        host_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.host_fifo_beats,
        synack_queue_frames: wt_synp_pkg::WT_CFG_SMALL.synack_queue_frames,
        htx_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.htx_fifo_beats,
        cmd_fifo_depth: CMD_DEPTH,
        cpl_fifo_depth: CPL_DEPTH
    }
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          cmd_tvalid,
    output logic                                          cmd_tready,
    input  logic                 [wt_synp_pkg::CMD_W-1:0] cmd_tdata,
    output logic                                          cpl_tvalid,
    input  logic                                          cpl_tready,
    output logic                 [wt_synp_pkg::CMD_W-1:0] cpl_tdata,
    input  logic                                          flush_req_valid,
    output logic                                          flush_req_ready,
    output logic                                          filt_cmd_valid,
    input  logic                                          filt_cmd_ready,
    output wt_synp_pkg::wt_cmd_t                          filt_cmd,
    input  logic                                          filt_cpl_valid,
    output logic                                          filt_cpl_ready,
    input  wt_synp_pkg::wt_cpl_t                          filt_cpl
);

  wt_host_cmd #(
      .CFG(CFG)
  ) u_cmd (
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

endmodule
