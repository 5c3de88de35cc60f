// Epoch, policy, rate meter and register unit
//
// The AXI4-Lite front end feeds the register file, which holds the settings,
// the policy staging entry and the flow key. The epoch block versions the
// cookie key and MSS table, the policy match keeps the active table and
// answers one request a cycle with its rate meters, and the counters count
// the event pulses of the other units.
module wt_ctrl #(
    // No size of this unit depends on the configuration, but the unit takes it like every other.
    /* verilator lint_off UNUSEDPARAM */
    parameter wt_synp_pkg::wt_synp_cfg_t CFG = wt_synp_pkg::WT_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type policy_req_t = wt_synp_pkg::wt_policy_req_t,
    parameter type policy_rsp_t = wt_synp_pkg::wt_policy_rsp_t,
    parameter type cookie_cfg_t = wt_synp_pkg::wt_cookie_cfg_t,
    parameter type synack_cfg_t = wt_synp_pkg::wt_synack_cfg_t,
    parameter type rt_cfg_t = wt_synp_pkg::wt_rt_cfg_t,
    parameter type verdict_events_t = wt_synp_pkg::wt_verdict_events_t,
    parameter type host_events_t = wt_synp_pkg::wt_host_events_t,
    parameter type synack_events_t = wt_synp_pkg::wt_synack_events_t,
    parameter type filter_status_t = wt_synp_pkg::wt_filter_status_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic            [11:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic            [31:0] s_axil_wdata,
    input  logic            [ 3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic            [ 1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic            [11:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic            [31:0] s_axil_rdata,
    output logic            [ 1:0] s_axil_rresp,
    input  logic                   policy_req_valid,
    input  policy_req_t            policy_req,
    output logic                   policy_rsp_valid,
    output policy_rsp_t            policy_rsp,
    output cookie_cfg_t            cookie_cfg,
    output synack_cfg_t            synack_cfg,
    output rt_cfg_t                rt_cfg,
    output logic                   flush_req_valid,
    input  logic                   flush_req_ready,
    input  verdict_events_t        verdict_events,
    input  host_events_t           host_events,
    input  synack_events_t         synack_events,
    input  filter_status_t         filter_status
);

  import wt_ctrl_pkg::*;

  localparam int unsigned ADDR_W = REG_ADDR_W;
  localparam int unsigned DATA_W = REG_DATA_W;
  localparam int unsigned STRB_W = REG_STRB_W;

  // register access
  logic wr_valid;
  logic wr_ready;
  logic [ADDR_W-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic [STRB_W-1:0] wr_strb;
  logic wr_error;
  logic rd_valid;
  logic rd_ready;
  logic [ADDR_W-1:0] rd_addr;
  logic [DATA_W-1:0] rd_data;
  logic rd_error;

  wt_axil_slave #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  // register file
  logic [wt_synp_pkg::EPOCH_W-1:0] epoch;
  logic [TIMER_W-1:0] timestamp;
  logic key_armed;
  logic mss_armed;
  logic [wt_synp_pkg::KEY_W-1:0] cookie_key_shadow;
  wt_mss_table_t mss_shadow;
  logic key_commit;
  logic mss_commit;
  logic [TIMER_W-1:0] epoch_prescale;
  logic prescale_restart;
  logic [TIMER_W-1:0] epoch_length;
  logic length_restart;
  logic [TIMER_W-1:0] rate_window;
  logic window_restart;
  logic [GRACE_W-1:0] grace_windows;
  logic policy_commit_valid;
  wt_policy_commit_t policy_commit;
  logic policy_can_proxy;
  logic [COUNTER_IDX_W-1:0] counter_index;
  logic counter_capture;
  logic [DATA_W-1:0] counter_low;
  logic [DATA_W-1:0] counter_high;

  wt_regs #(
      .synack_cfg_t   (synack_cfg_t),
      .rt_cfg_t       (rt_cfg_t),
      .filter_status_t(filter_status_t)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (wr_valid),
      .wr_ready           (wr_ready),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .wr_strb            (wr_strb),
      .wr_error           (wr_error),
      .rd_valid           (rd_valid),
      .rd_ready           (rd_ready),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data),
      .rd_error           (rd_error),
      .epoch              (epoch),
      .timestamp          (timestamp),
      .key_armed          (key_armed),
      .mss_armed          (mss_armed),
      .cookie_key_shadow  (cookie_key_shadow),
      .mss_shadow         (mss_shadow),
      .key_commit         (key_commit),
      .mss_commit         (mss_commit),
      .epoch_prescale     (epoch_prescale),
      .prescale_restart   (prescale_restart),
      .epoch_length       (epoch_length),
      .length_restart     (length_restart),
      .rate_window        (rate_window),
      .window_restart     (window_restart),
      .grace_windows      (grace_windows),
      .policy_commit_valid(policy_commit_valid),
      .policy_commit      (policy_commit),
      .policy_can_proxy   (policy_can_proxy),
      .synack_cfg         (synack_cfg),
      .rt_cfg             (rt_cfg),
      .flush_req_valid    (flush_req_valid),
      .flush_req_ready    (flush_req_ready),
      .filter_status      (filter_status),
      .counter_index      (counter_index),
      .counter_capture    (counter_capture),
      .counter_low        (counter_low),
      .counter_high       (counter_high)
  );

  // epoch and key versions
  wt_epoch #(
      .cookie_cfg_t(cookie_cfg_t)
  ) u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch_prescale  (epoch_prescale),
      .prescale_restart(prescale_restart),
      .epoch_length    (epoch_length),
      .length_restart  (length_restart),
      .key_shadow      (cookie_key_shadow),
      .key_commit      (key_commit),
      .mss_shadow      (mss_shadow),
      .mss_commit      (mss_commit),
      .cookie_cfg      (cookie_cfg),
      .epoch           (epoch),
      .timestamp       (timestamp),
      .key_armed       (key_armed),
      .mss_armed       (mss_armed)
  );

  // policy match and rate meters
  wt_policy_match #(
      .policy_req_t(policy_req_t),
      .policy_rsp_t(policy_rsp_t)
  ) u_policy_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .policy_req_valid   (policy_req_valid),
      .policy_req         (policy_req),
      .policy_rsp_valid   (policy_rsp_valid),
      .policy_rsp         (policy_rsp),
      .policy_commit_valid(policy_commit_valid),
      .policy_commit      (policy_commit),
      .policy_can_proxy   (policy_can_proxy),
      .rate_window        (rate_window),
      .window_restart     (window_restart),
      .grace_windows      (grace_windows)
  );

  // counter events in map order
  logic [COUNTERS-1:0] events;

  always_comb begin
    events = '0;
    events[CNT_RX_FRAMES] = verdict_events.rx_frame;
    events[CNT_FWD_FRAMES] = host_events.fwd_frame;
    events[CNT_HOST_DROP] = host_events.host_drop;
    events[CNT_SYNACK_SENT] = synack_events.synack_sent;
    events[CNT_SYNACK_TX_DROP] = synack_events.synack_tx_drop;
    events[CNT_DROP_BAD_SYN] = synack_events.drop_bad_syn;
    events[CNT_DROP_EXC_SYN] = verdict_events.drop_exc_syn;
    events[CNT_DROP_MALFORMED] = verdict_events.drop_malformed;
    events[CNT_DROP_SYN_FLAGS] = verdict_events.drop_syn_flags;
    events[CNT_DROP_NO_COOKIE] = verdict_events.drop_no_cookie;
  end

  wt_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .events       (events),
      .read_index   (counter_index),
      .capture      (counter_capture),
      .read_low     (counter_low),
      .captured_high(counter_high)
  );

  // flush request handshake
  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_req_valid && !flush_req_ready |=> flush_req_valid);
  a_policy_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_req_valid |-> ##(wt_synp_pkg::L_POLICY) policy_rsp_valid);

endmodule
