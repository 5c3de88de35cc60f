// Four-beat wt_host_fifo with its write side brought out for the ordering proof
module wt_host_fifo_formal_dut #(
    parameter int unsigned BEATS = 4,
    localparam wt_synp_pkg::wt_synp_cfg_t CFG = '{
        index_w: wt_synp_pkg::WT_CFG_SMALL.index_w,
        stash_entries: wt_synp_pkg::WT_CFG_SMALL.stash_entries,
        max_relocations: wt_synp_pkg::WT_CFG_SMALL.max_relocations,
        stash_drain_level: wt_synp_pkg::WT_CFG_SMALL.stash_drain_level,
        pending_entries: wt_synp_pkg::WT_CFG_SMALL.pending_entries,
        pending_clear_delay: wt_synp_pkg::WT_CFG_SMALL.pending_clear_delay,
        fwd_latency: wt_synp_pkg::WT_CFG_SMALL.fwd_latency,
        host_fifo_beats: BEATS,
        synack_queue_frames: wt_synp_pkg::WT_CFG_SMALL.synack_queue_frames,
        htx_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.htx_fifo_beats,
        cmd_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cmd_fifo_depth,
        cpl_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cpl_fifo_depth
    },
    localparam int unsigned ENTRY_W = wt_synp_pkg::META_W + 1 + wt_synp_pkg::KEEP_W
        + wt_synp_pkg::DATA_W
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   fwd_valid,
    input  logic                                                   fwd_sof,
    input  wt_synp_pkg::wt_beat_t                                  fwd_beat,
    input  wt_synp_pkg::wt_host_meta_t                             fwd_meta,
    input  logic                         [                   14:0] max_frame_len,
    output logic                                                   host_rx_tvalid,
    input  logic                                                   host_rx_tready,
    output logic                         [                  511:0] host_rx_tdata,
    output logic                         [                   63:0] host_rx_tkeep,
    output logic                                                   host_rx_tlast,
    output logic                         [wt_synp_pkg::META_W-1:0] host_rx_tuser,
    output wt_synp_pkg::wt_host_events_t                           events,
    output logic                                                   accept,
    output logic                         [            ENTRY_W-1:0] write_entry
);

  wt_host_fifo #(
      .CFG(CFG)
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

  // probes
  // The RAM keeps the metadata without index and fingerprint, so the entry
  // is compared in the form Host RX shows it.
  wt_synp_pkg::wt_host_meta_t shown_meta;

  always_comb begin
    shown_meta = '0;
    if (u_fifo.write_entry.last) begin
      shown_meta = u_fifo.write_meta;
      shown_meta.index = wt_synp_pkg::wt_digest_index(u_fifo.write_meta.digest);
      shown_meta.fp = wt_synp_pkg::wt_digest_fp(u_fifo.write_meta.digest);
    end
  end

  assign accept = u_fifo.accept;
  assign write_entry = {
    shown_meta, u_fifo.write_entry.last, u_fifo.write_entry.keep, u_fifo.write_entry.data
  };

endmodule
