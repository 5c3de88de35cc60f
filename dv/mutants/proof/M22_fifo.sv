// Four-beat wt_host_fifo with its write side brought out, read once from each copy of the RTL
// The configuration is the product's with only host_fifo_beats set to four, so the
// proof covers the four-beat instance. The fault changes only the reset value of
// frame_cut_q, whose width, load at a frame's first beat and use by the later beats
// of an open frame do not depend on the depth, which is why four beats stand for
// 256 here. That step is argued, not checked by the tool. At four beats the room
// check sees the frame limit's beat count cut to four bits, so long frames can be
// admitted that 256 beats would refuse, but the two copies differ only until the
// first load, so the loaded values do not matter.
module wt_m22_fifo #(
    localparam int unsigned BEATS = 4,
    localparam wt_synp_pkg::wt_synp_cfg_t CFG = '{
        index_w: wt_synp_pkg::WT_CFG_FULL.index_w,
        stash_entries: wt_synp_pkg::WT_CFG_FULL.stash_entries,
        max_relocations: wt_synp_pkg::WT_CFG_FULL.max_relocations,
        stash_drain_level: wt_synp_pkg::WT_CFG_FULL.stash_drain_level,
        pending_entries: wt_synp_pkg::WT_CFG_FULL.pending_entries,
        pending_clear_delay: wt_synp_pkg::WT_CFG_FULL.pending_clear_delay,
        fwd_latency: wt_synp_pkg::WT_CFG_FULL.fwd_latency,
        host_fifo_beats: BEATS,
        synack_queue_frames: wt_synp_pkg::WT_CFG_FULL.synack_queue_frames,
        htx_fifo_beats: wt_synp_pkg::WT_CFG_FULL.htx_fifo_beats,
        cmd_fifo_depth: wt_synp_pkg::WT_CFG_FULL.cmd_fifo_depth,
        cpl_fifo_depth: wt_synp_pkg::WT_CFG_FULL.cpl_fifo_depth
    },
    localparam int unsigned ENTRY_W = wt_synp_pkg::META_W - wt_synp_pkg::INDEX_W
        - wt_synp_pkg::FP_W + 1 + wt_synp_pkg::KEEP_W + wt_synp_pkg::DATA_W
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                fwd_valid,
    input  logic                                                                fwd_sof,
    input  wt_synp_pkg::wt_beat_t                                               fwd_beat,
    input  wt_synp_pkg::wt_host_meta_t                                          fwd_meta,
    input  logic                         [                   14:0]              max_frame_len,
    output logic                                                                host_rx_tvalid,
    input  logic                                                                host_rx_tready,
    output logic                         [                  511:0]              host_rx_tdata,
    output logic                         [                   63:0]              host_rx_tkeep,
    output logic                                                                host_rx_tlast,
    output logic                         [wt_synp_pkg::META_W-1:0]              host_rx_tuser,
    output wt_synp_pkg::wt_host_events_t                                        events,
    output logic                                                                accept,
    output logic                                                                write_last,
    output logic                         [                   63:0]              write_keep,
    output logic                         [wt_synp_pkg::META_W-1:0]              write_meta,
    output logic                         [                   50:0]              control,
    output logic                         [                   14:0]              frame_cut,
    output logic                                                                frame_open,
    output logic                         [                    2:0]              write_ptr,
    output logic                         [                    2:0]              read_ptr,
    output logic                         [                    1:0][        2:0] hold,
    output logic                         [                    3:0][ENTRY_W-1:0] words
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

  // write side
  assign accept = u_fifo.accept;
  assign write_last = u_fifo.write_entry.last;
  assign write_keep = u_fifo.write_entry.keep;
  assign write_meta = wt_synp_pkg::META_W'(u_fifo.write_meta);

  // registers and RAM words
  assign control = {
    u_fifo.max_beats_q,
    u_fifo.cut_q,
    u_fifo.used_q,
    u_fifo.frame_open_q,
    u_fifo.beat_index_q,
    u_fifo.write_ptr_q,
    u_fifo.g_hold.hold_q,
    u_fifo.read_ptr_q,
    u_fifo.out_valid_q,
    u_fifo.read_half_q
  };
  assign frame_cut = u_fifo.frame_cut_q;
  assign frame_open = u_fifo.frame_open_q;
  assign write_ptr = u_fifo.write_ptr_q;
  assign read_ptr = u_fifo.read_ptr_q;
  assign hold = u_fifo.g_hold.hold_q;
  assign words = {
    u_fifo.g_half[1].u_ram.mem[1],
    u_fifo.g_half[1].u_ram.mem[0],
    u_fifo.g_half[0].u_ram.mem[1],
    u_fifo.g_half[0].u_ram.mem[0]
  };

endmodule
