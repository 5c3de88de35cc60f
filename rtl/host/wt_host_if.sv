// Host command and tag unit
module wt_host_if #(
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    parameter type beat_t = wt_synp_pkg::wt_beat_t,
    parameter type meta_t = wt_synp_pkg::wt_host_meta_t,
    parameter type cmd_t = wt_synp_pkg::wt_cmd_t,
    parameter type cpl_t = wt_synp_pkg::wt_cpl_t,
    parameter type events_t = wt_synp_pkg::wt_host_events_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fwd_valid,
    input  logic                              fwd_sof,
    input  beat_t                             fwd_beat,
    input  meta_t                             fwd_meta,
    input  logic    [                   14:0] max_frame_len,
    output logic                              host_rx_tvalid,
    input  logic                              host_rx_tready,
    output logic    [                  511:0] host_rx_tdata,
    output logic    [                   63:0] host_rx_tkeep,
    output logic                              host_rx_tlast,
    output logic    [wt_synp_pkg::META_W-1:0] host_rx_tuser,
    input  logic                              cmd_tvalid,
    output logic                              cmd_tready,
    input  logic    [                   63:0] cmd_tdata,
    output logic                              cpl_tvalid,
    input  logic                              cpl_tready,
    output logic    [                   63:0] cpl_tdata,
    input  logic                              flush_req_valid,
    output logic                              flush_req_ready,
    output logic                              filt_cmd_valid,
    input  logic                              filt_cmd_ready,
    output cmd_t                              filt_cmd,
    input  logic                              filt_cpl_valid,
    output logic                              filt_cpl_ready,
    input  cpl_t                              filt_cpl,
    output events_t                           events
);

  wt_host_fifo #(
      .CFG     (CFG),
      .beat_t  (beat_t),
      .meta_t  (meta_t),
      .events_t(events_t)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_valid     (fwd_valid),
      .fwd_sof       (fwd_sof),
      .fwd_beat      (fwd_beat),
      .fwd_meta      (fwd_meta),
      .max_frame_len (max_frame_len),
      .host_rx_tvalid(host_rx_tvalid),
      .host_rx_tready(host_rx_tready),
      .host_rx_tdata (host_rx_tdata),
      .host_rx_tkeep (host_rx_tkeep),
      .host_rx_tlast (host_rx_tlast),
      .host_rx_tuser (host_rx_tuser),
      .events        (events)
  );

  wt_host_cmd #(
      .CFG  (CFG),
      .cmd_t(cmd_t),
      .cpl_t(cpl_t)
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

  // assertions
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rx_tvalid && !host_rx_tready |=> host_rx_tvalid && $stable(
      host_rx_tdata
  ) && $stable(
      host_rx_tkeep
  ) && $stable(
      host_rx_tlast
  ) && $stable(
      host_rx_tuser
  ));

endmodule
