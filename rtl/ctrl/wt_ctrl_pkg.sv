// Register map and policy table formats of the control unit
package wt_ctrl_pkg;

  localparam int unsigned REG_ADDR_W = wt_synp_pkg::AXIL_ADDR_W;
  localparam int unsigned REG_DATA_W = wt_synp_pkg::AXIL_DATA_W;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned KEY_WORDS = wt_synp_pkg::KEY_W / REG_DATA_W;
  localparam int unsigned ADDR_WORDS = wt_synp_pkg::ADDR_W / REG_DATA_W;
  localparam int unsigned TIMER_W = 32;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned GRACE_W = 16;
  localparam int unsigned COUNT_HALF_W = 32;

  // AXI4-Lite responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // register addresses
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_TIMESTAMP = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_FLOW_KEY0 = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_FLOW_KEY_COMMIT = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_COOKIE_KEY0 = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_KEY_COMMIT = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_MSS0 = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_PRESCALE = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_EPOCH_LENGTH = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_RATE_WINDOW = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_GRACE_WINDOWS = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_TTL = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_WINDOW = 12'h094;
  localparam logic [REG_ADDR_W-1:0] REG_ADV_MSS = 12'h098;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_FRAME_LEN = 12'h09C;
  localparam logic [REG_ADDR_W-1:0] REG_ARB_WEIGHT = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_PENDING_AGE = 12'h0A4;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_COMMIT = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_ADDR0 = 12'h200;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_MATCH = 12'h210;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_MODE = 12'h214;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_RATE_HIGH = 12'h218;
  localparam logic [REG_ADDR_W-1:0] REG_POLICY_RATE_LOW = 12'h21C;
  localparam logic [REG_ADDR_W-1:0] REG_COUNTER_BASE = 12'h400;
  localparam logic [REG_ADDR_W-1:0] REG_STASH_COUNT = 12'h600;
  localparam logic [REG_ADDR_W-1:0] REG_FILTER_COUNT = 12'h604;

  // reset values
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h5754_5350;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [TIMER_W-1:0] EPOCH_PRESCALE_RESET = 32'd424_999;
  localparam logic [TIMER_W-1:0] EPOCH_LENGTH_RESET = 32'd60_000;
  localparam logic [TIMER_W-1:0] RATE_WINDOW_RESET = 32'd425_000;
  localparam logic [GRACE_W-1:0] GRACE_WINDOWS_RESET = 16'd0;
  localparam logic [7:0] TTL_RESET = 8'h40;
  localparam logic [7:0] HOP_LIMIT_RESET = 8'h40;
  localparam logic [15:0] WINDOW_RESET = 16'hFFFF;
  localparam logic [3:0] ADV_WSCALE_RESET = 4'd7;
  localparam logic [15:0] ADV_MSS_RESET = 16'd1460;
  localparam logic [14:0] MAX_FRAME_LEN_RESET = 15'd1522;
  localparam logic [7:0] ARB_WEIGHT_RESET = 8'd4;
  localparam logic [TIMER_W-1:0] PENDING_AGE_RESET = 32'd425_000;
  localparam logic [RATE_W-1:0] RATE_HIGH_RESET = 24'hFF_FFFF;
  localparam logic [RATE_W-1:0] RATE_LOW_RESET = 24'd0;

  typedef logic [wt_synp_pkg::MSS_ENTRIES-1:0][15:0] wt_mss_table_t;

  localparam wt_mss_table_t MSS_TABLE_RESET = {
    16'd1460, 16'd1452, 16'd1440, 16'd1400, 16'd1360, 16'd1300, 16'd1220, 16'd536
  };

  // POLICY_MATCH fields
  localparam int unsigned MATCH_PREFIX_LSB = 0;
  localparam int unsigned PREFIX_LEN_W = 8;
  localparam int unsigned MATCH_IP6_BIT = 8;
  localparam int unsigned MATCH_ANY_PORT_BIT = 9;
  localparam int unsigned MATCH_VALID_BIT = 10;
  localparam int unsigned MATCH_PORT_LSB = 16;
  localparam int unsigned PORT_W = 16;

  // match fields and mode of one entry, as written to the staging registers
  typedef struct packed {
    logic [wt_synp_pkg::ADDR_W-1:0] addr;
    logic [PREFIX_LEN_W-1:0] prefix_len;
    logic ip6;
    logic any_port;
    logic [PORT_W-1:0] port;
    wt_synp_pkg::wt_mode_e mode;
  } wt_policy_match_t;

  typedef struct packed {
    logic [RATE_W-1:0] high;
    logic [RATE_W-1:0] low;
  } wt_policy_rates_t;

  // POLICY_COMMIT fields
  localparam int unsigned COMMIT_INDEX_W = 8;
  localparam int unsigned COMMIT_KEEP_METER_BIT = 8;

  // commit of the staging entry into one table index
  typedef struct packed {
    logic [wt_synp_pkg::POLICY_IDX_W-1:0] index;
    logic keep_meter;
    wt_policy_match_t entry;
    logic valid;
    wt_policy_rates_t rates;
  } wt_policy_commit_t;

  // counters in map order
  localparam int unsigned COUNTERS = 10;
  localparam int unsigned COUNTER_IDX_W = 4;
  localparam int unsigned CNT_RX_FRAMES = 0;
  localparam int unsigned CNT_FWD_FRAMES = 1;
  localparam int unsigned CNT_HOST_DROP = 2;
  localparam int unsigned CNT_SYNACK_SENT = 3;
  localparam int unsigned CNT_SYNACK_TX_DROP = 4;
  localparam int unsigned CNT_DROP_BAD_SYN = 5;
  localparam int unsigned CNT_DROP_EXC_SYN = 6;
  localparam int unsigned CNT_DROP_MALFORMED = 7;
  localparam int unsigned CNT_DROP_SYN_FLAGS = 8;
  localparam int unsigned CNT_DROP_NO_COOKIE = 9;

endpackage
