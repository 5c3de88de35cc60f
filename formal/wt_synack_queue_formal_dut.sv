// Reduced wt_synack_queue with the byte split of the SYN-ACK builder
module wt_synack_queue_formal_dut #(
    parameter int unsigned FRAMES = 2,
    localparam wt_synp_pkg::wt_synp_cfg_t CFG = '{
        index_w: wt_synp_pkg::WT_CFG_SMALL.index_w,
        stash_entries: wt_synp_pkg::WT_CFG_SMALL.stash_entries,
        max_relocations: wt_synp_pkg::WT_CFG_SMALL.max_relocations,
        stash_drain_level: wt_synp_pkg::WT_CFG_SMALL.stash_drain_level,
        pending_entries: wt_synp_pkg::WT_CFG_SMALL.pending_entries,
        pending_clear_delay: wt_synp_pkg::WT_CFG_SMALL.pending_clear_delay,
        fwd_latency: wt_synp_pkg::WT_CFG_SMALL.fwd_latency,
        host_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.host_fifo_beats,
        synack_queue_frames: FRAMES,
        htx_fifo_beats: wt_synp_pkg::WT_CFG_SMALL.htx_fifo_beats,
        cmd_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cmd_fifo_depth,
        cpl_fifo_depth: wt_synp_pkg::WT_CFG_SMALL.cpl_fifo_depth
    },
    localparam int unsigned ENTRY_W = $clog2(FRAMES),
    localparam int unsigned WINDOW_BYTES = 2 * wt_synp_pkg::KEEP_W,
    localparam int unsigned LENGTH_W = 7
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       alloc_valid,
    output logic                  [       ENTRY_W-1:0] alloc_entry,
    output logic                                       full,
    input  logic                                       status_valid,
    input  logic                  [       ENTRY_W-1:0] status_entry,
    input  logic                                       status_good,
    input  logic                                       early_valid,
    input  logic                  [       ENTRY_W-1:0] early_entry,
    input  logic                  [8*WINDOW_BYTES-1:0] early_window,
    input  logic                  [      LENGTH_W-1:0] early_length,
    input  logic                                       write_valid,
    input  logic                  [       ENTRY_W-1:0] write_entry,
    input  logic                  [8*WINDOW_BYTES-1:0] write_window,
    output logic                                       out_valid,
    input  logic                                       out_ready,
    output wt_synp_pkg::wt_beat_t                      out_beat,
    output logic                  [  WINDOW_BYTES-1:0] late_bytes
);

  // checksum bytes of every layout, as the builder splits them
  function automatic logic [WINDOW_BYTES-1:0] checksum_bytes();
    logic [WINDOW_BYTES-1:0] mask = '0;
    for (int vlan = 0; vlan <= 2; vlan++) begin
      int l3;
      l3 = 14 + 4 * vlan;
      mask[l3+10+:2] = 2'b11;
      mask[l3+20+16+:2] = 2'b11;
      mask[l3+40+16+:2] = 2'b11;
    end
    return mask;
  endfunction

  localparam logic [WINDOW_BYTES-1:0] LATE_BYTES = checksum_bytes();

  assign late_bytes = LATE_BYTES;

  wt_synack_queue #(
      .CFG       (CFG),
      .LATE_BYTES(LATE_BYTES)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_entry (alloc_entry),
      .full        (full),
      .status_valid(status_valid),
      .status_entry(status_entry),
      .status_good (status_good),
      .early_valid (early_valid),
      .early_entry (early_entry),
      .early_window(early_window),
      .early_length(early_length),
      .write_valid (write_valid),
      .write_entry (write_entry),
      .write_window(write_window),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_beat    (out_beat)
  );

endmodule
