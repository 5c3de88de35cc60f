// Transaction-level reference model and scoreboard

typedef enum int {
  KIND_FORWARD,
  KIND_ANSWER,
  KIND_DROP
} wt_kind_e;

typedef enum int {
  COLUMN_ENGAGED,
  COLUMN_IDLE,
  COLUMN_OFF
} wt_column_e;

typedef enum int {
  SEEN_NONE,
  SEEN_HOST,
  SEEN_SYNACK
} wt_seen_e;

typedef struct packed {
  bit valid;
  bit ip6;
  bit any_port;
  bit [7:0] prefix;
  bit [127:0] addr;
  bit [15:0] port;
  bit [1:0] mode;
  bit [23:0] high;
  bit [23:0] low;
} wt_policy_entry_t;

typedef wt_policy_entry_t [POLICY_ENTRIES:0] wt_policy_table_t;

// Host metadata as bits, in the order of the register header's field positions
typedef struct packed {
  bit [3:0] class_id;
  bit [1:0] monitor_action;
  bit [3:0] monitor_class;
  bit [2:0] monitor_drop;
  bit [4:0] policy_index;
  bit [63:0] digest;
  bit [15:0] index;
  bit [11:0] fp;
  bit cookie_valid;
  bit [9:0] option_field;
  bit [15:0] mss;
  bit ip_csum_bad;
  bit tcp_csum_bad;
  bit mac_error;
  bit cut;
} wt_meta_bits_t;

// Counter indexes, checked against the register header in the model self-test
localparam int CNT_RX_FRAMES = 0;
localparam int CNT_FWD_FRAMES = 1;
localparam int CNT_HOST_DROP = 2;
localparam int CNT_SYNACK_SENT = 3;
localparam int CNT_SYNACK_TX_DROP = 4;
localparam int CNT_DROP_BAD_SYN = 5;
localparam int CNT_DROP_EXC_SYN = 6;
localparam int CNT_DROP_MALFORMED = 7;
localparam int CNT_DROP_SYN_FLAGS = 8;
localparam int CNT_DROP_NO_COOKIE = 9;
localparam int NUM_COUNTERS = 10;
localparam bit [23:0] RATE_MAX = 24'hFF_FFFF;

// Cycle windows after a frame's first beat, from the unit interface table. The
// policy match starts when the header record reaches the policy unit.
localparam int AT_POLICY = T_HDR;
localparam int WIN_LOOKUP_LO = T_DIGEST;
localparam int WIN_LOOKUP_HI = T_HIT;
localparam int WIN_COOKIE_LO = T_DIGEST - 2;
localparam int WIN_COOKIE_HI = T_DIGEST + 2;
localparam int AT_VERDICT = T_DECISION;
localparam int TIME_SLACK = 3;

// Host FIFO admission. A frame's first beat reaches the host unit at T_STEER,
// and the host unit adds D - T_STEER = 4 cycles. The model does not take the
// admission cycle from the specification. The pipeline is fixed, so one write
// offset (-3 to 0 from T_STEER) and one take offset (-3 to +4) hold for every
// frame, and the model keeps the pairs of offsets that no decided admission
// has ruled out. A frame is sure of room only when every pair left gives it.
localparam int HOST_FIFO_BEATS = 256;
localparam int AT_HOST = T_STEER;
localparam int HOST_UNIT_SLACK = 3;
localparam int HOST_WRITE_OFFSETS = HOST_UNIT_SLACK + 1;
localparam int HOST_TAKE_OFFSETS = 2 * HOST_UNIT_SLACK + 2;
localparam int HOST_OFFSETS = HOST_WRITE_OFFSETS * HOST_TAKE_OFFSETS;
typedef bit [HOST_OFFSETS-1:0] host_offsets_t;

typedef enum int {
  ROOM_SURE,
  ROOM_NONE,
  ROOM_EITHER
} wt_room_e;

// One outcome the specification allows for a frame
class wt_outcome;
  wt_kind_e kind;
  wt_class_e class_id;
  wt_drop_e drop;
  bit pending_write;
  bit bad_syn;
  bit [31:0] cookie;
  bit [4:0] epoch;
  bit [127:0] cookie_key;
  wt_meta_bits_t meta;
  wt_meta_bits_t care;

  function string text();
    return $sformatf(
        "%s class %0d drop %0d pw %0d cookie %08x cv %0d mss %0d",
        kind.name(),
        class_id,
        drop,
        pending_write,
        cookie,
        meta.cookie_valid,
        meta.mss
    );
  endfunction

  function string signature();
    return {text(), $sformatf(" %x %x", meta, care)};
  endfunction
endclass

// A frame accepted on MAC RX, with what was seen of it
class wt_frame_rec;
  int serial;
  bytes_t data;
  bit mac_error;
  longint start_cycle;
  wt_parsed parsed;
  bit processed;
  wt_outcome alternatives[$];
  wt_outcome final_outcome;
  wt_seen_e seen = SEEN_NONE;
  bytes_t seen_data;
  bit [META_W-1:0] seen_meta;
  longint seen_cycle;
  bit checked;
  int policy_index;
  bit [63:0] digest;
  int max_len;
  wt_room_e room;
  int room_margin;
  bit room_known;
  host_offsets_t room_offsets;
  wt_outcome open_choices[$];
endclass

// Filter command as accepted, with its predicted and actual result
class wt_cmd_rec;
  int opcode;
  int tag;
  bit [15:0] index;
  bit [11:0] fp;
  bit [27:0] key;
  bit bad;
  bit flow_key_flush;
  longint accept_cycle;
  longint complete_cycle = -1;
  int status = -1;
  bit allow_full;
  int effect;
endclass

// Pending-table entry written by a TAGGED frame
class wt_pending_rec;
  bit [27:0] key;
  longint written;
  int order;
  bit maybe;
endclass

// Rate meters of every policy index for one assumed window phase. A window
// starts at next_boundary, so its last cycle is next_boundary - 1.
class wt_meter;
  bit phase_unknown;
  longint phase;
  longint window;
  longint next_boundary;
  longint count[POLICY_ENTRIES+1];
  bit engaged[POLICY_ENTRIES+1];
  longint grace_end_early[POLICY_ENTRIES+1];
  longint grace_end_late[POLICY_ENTRIES+1];

  function new(longint phase, longint window);
    this.phase = phase;
    this.window = (window == 0) ? 1 : window;
    next_boundary = phase;
    foreach (count[i]) begin
      count[i] = 0;
      engaged[i] = 0;
      grace_end_early[i] = -1;
      grace_end_late[i] = -1;
    end
  endfunction

  function void advance(longint now, input wt_policy_table_t table_entries);
    while (next_boundary <= now) begin
      foreach (count[i]) begin
        if (engaged[i] && count[i] <= longint'(table_entries[i].low)) begin
          engaged[i] = 0;
          grace_end_early[i] = -1;
          grace_end_late[i] = -1;
        end
        count[i] = 0;
      end
      next_boundary += window;
    end
  endfunction

  // a commit without KEEP_METER starts the meter afresh
  function void clear(int index);
    count[index] = 0;
    engaged[index] = 0;
    grace_end_early[index] = -1;
    grace_end_late[index] = -1;
  endfunction

  // a RATE_WINDOW write ends the window in the cycle after it and starts the new length
  function void restart(longint at, longint new_window, input wt_policy_table_t table_entries);
    advance(at - 1, table_entries);
    next_boundary = at;
    advance(at, table_entries);
    window = new_window;
    next_boundary = at + window;
  endfunction

  // first cycle after the grace period of an entry engaging at a cycle of [early, late]
  function longint grace_end(longint engaged_at, int grace_windows);
    longint first = next_boundary;
    if (grace_windows == 0) return -1;
    // a window end in the cycle of engaging does not count
    while (first - 1 <= engaged_at) first += window;
    return first + longint'(grace_windows - 1) * window;
  endfunction

  // the SYN of a frame that started at cycle start reaches the meter inside [early, late]
  function void count_syn(int index, longint early, longint late, int grace_windows,
                          input wt_policy_table_t table_entries);
    if (count[index] < longint'(RATE_MAX)) count[index]++;
    if (!engaged[index] && table_entries[index].mode == MODE_THRESHOLD &&
        count[index] > longint'(table_entries[index].high)) begin
      engaged[index] = 1;
      grace_end_early[index] = grace_end(early, grace_windows);
      grace_end_late[index] = grace_end(late, grace_windows);
    end
  endfunction
endclass

class wt_model;
  // registers as programmed
  bit [127:0] flow_key;
  bit [127:0] cookie_key_shadow;
  bit [15:0] mss_shadow[MSS_ENTRIES];
  bit cookie_armed;
  bit mss_armed;
  wt_cookie_cfg_t cookie_state;
  bit [7:0] ttl;
  bit [7:0] hop_limit;
  bit [15:0] window;
  bit [3:0] adv_wscale;
  bit [15:0] adv_mss;
  int max_frame_len;
  longint pending_age;
  int grace_windows;
  longint rate_window;
  wt_policy_entry_t staged;

  // timestamp counter: each restart of the prescaler opens a segment
  longint stamp_from_early[$];
  longint stamp_from_late[$];
  longint stamp_period[$];
  longint stamp_base_low[$];
  longint stamp_base_high[$];
  int tsval_checked;
  int tsval_exact;

  // values with the cycle window in which each took effect
  wt_policy_table_t policy_values[$];
  longint policy_from[$];
  longint policy_until[$];
  wt_cookie_cfg_t epoch_values[$];
  longint epoch_from[$];
  longint epoch_until[$];
  bit [127:0] flow_key_values[$];
  longint flow_key_from[$];
  longint flow_key_until[$];

  // rate meters, one per assumed window phase, and the commits and window
  // restarts they have yet to see (index -1 for a restart)
  wt_meter meters[$];
  longint meter_event_cycle[$];
  int meter_event_index[$];
  longint meter_event_window[$];

  // filter and pending table
  wt_cmd_rec commands[$];
  int key_commands[bit [27:0]][$];
  int flush_commands[$];
  int live[bit [27:0]];
  int live_total;
  wt_pending_rec pending[$];
  int pending_order;

  // frames and what was seen
  wt_frame_rec frames[$];
  wt_frame_rec by_serial[int];
  int next_process;
  int last_host_serial = -1;
  int last_synack_serial = -1;
  bit tx_drops_allowed;

  // host FIFO: cycles at which beats of admitted frames reach the host unit,
  // and cycles of Host RX transfers, both in order
  longint host_writes[$];
  longint host_takes[$];

  // frames not seen whose disposition counter is left open, settled by the
  // counters once the block is idle
  wt_frame_rec unsettled[$];
  bit settle_by_counters;
  int settle_pick[$];

  // offset pairs of the host FIFO admission still possible, kept across resets
  // because they belong to the pipeline
  host_offsets_t host_offsets = '1;

  // admission statistics, kept across resets
  longint host_room_sure = 0;
  longint host_room_none = 0;
  longint host_room_either = 0;
  longint host_decided_later = 0;
  longint host_admission_open = 0;
  longint host_dropped = 0;
  longint settled_frames = 0;
  longint host_admitted_without_room = 0;
  longint host_dropped_hits_none = 0;
  longint host_dropped_hits_either = 0;
  longint counters[NUM_COUNTERS];
  bit [31:0] synack_tsvals[$];

  // outcomes the counters no longer show, for the tests' own expectations
  longint forwarded[CLASS_MONITOR+1];
  longint would_answer;
  longint would_drop;
  longint frames_cut;
  longint inserts_done;
  longint inserts_failed;
  longint deletes_done;
  longint deletes_missing;

  function new();
    reset(0);
  endfunction

  // everything returns to its reset value
  function void reset(longint now);
    wt_policy_table_t table_entries;
    flow_key = '0;
    cookie_key_shadow = '0;
    cookie_armed = 0;
    mss_armed = 0;
    for (int i = 0; i < MSS_ENTRIES; i++) begin
      mss_shadow[i] = 16'(wt_dpi_const($sformatf("MSS%0d_RESET", i)));
    end
    cookie_state = '0;
    for (int i = 0; i < MSS_ENTRIES; i++) begin
      cookie_state.mss_current[i]  = mss_shadow[i];
      cookie_state.mss_previous[i] = mss_shadow[i];
    end
    begin
      bit [31:0] ttl_reset = 32'(wt_dpi_const("TTL_RESET"));
      bit [31:0] window_reset = 32'(wt_dpi_const("WINDOW_RESET"));
      ttl = ttl_reset[7:0];
      hop_limit = ttl_reset[15:8];
      window = window_reset[15:0];
      adv_wscale = window_reset[19:16];
    end
    adv_mss = 16'(wt_dpi_const("ADV_MSS_RESET"));
    max_frame_len = int'(wt_dpi_const("MAX_FRAME_LEN_RESET"));
    pending_age = wt_dpi_const("PENDING_AGE_RESET");
    grace_windows = int'(wt_dpi_const("GRACE_WINDOWS_RESET"));
    rate_window = wt_dpi_const("RATE_WINDOW_RESET");
    staged = '0;
    staged.high = 24'(wt_dpi_const("POLICY_RATE_HIGH_RESET"));
    for (int i = 0; i <= POLICY_ENTRIES; i++) table_entries[i] = staged;
    stamp_from_early = '{now - 2};
    stamp_from_late = '{now + 2};
    stamp_period = '{wt_dpi_const("EPOCH_PRESCALE_RESET") + 1};
    stamp_base_low = '{0};
    stamp_base_high = '{0};
    tsval_checked = 0;
    tsval_exact = 0;
    policy_values.delete();
    policy_from.delete();
    policy_until.delete();
    policy_values.push_back(table_entries);
    policy_from.push_back(now);
    policy_until.push_back(now);
    epoch_values = '{cookie_state};
    epoch_from = '{now};
    epoch_until = '{now};
    flow_key_values = '{128'h0};
    flow_key_from = '{now};
    flow_key_until = '{now};
    meters.delete();
    begin
      wt_meter meter = new(now + rate_window, rate_window);
      meters.push_back(meter);
    end
    meter_event_cycle.delete();
    meter_event_index.delete();
    meter_event_window.delete();
    commands.delete();
    key_commands.delete();
    flush_commands.delete();
    live.delete();
    live_total = 0;
    pending.delete();
    pending_order = 0;
    frames.delete();
    by_serial.delete();
    next_process = 0;
    last_host_serial = -1;
    last_synack_serial = -1;
    tx_drops_allowed = 0;
    host_writes.delete();
    host_takes.delete();
    unsettled.delete();
    foreach (counters[i]) counters[i] = 0;
    synack_tsvals.delete();
    foreach (forwarded[i]) forwarded[i] = 0;
    would_answer = 0;
    would_drop = 0;
    frames_cut = 0;
    inserts_done = 0;
    inserts_failed = 0;
    deletes_done = 0;
    deletes_missing = 0;
  endfunction

  // ---------------------------------------------------------------- register writes

  function void write_register(int address, bit [31:0] data, longint accepted, longint responded,
                               bit [1:0] response, bit [3:0] strobe = 4'hF);
    bit [31:0] old_value;
    if (response != 2'(wt_dpi_const("RESP_OKAY"))) return;

    // commits act only with byte 0, registers keep the bytes whose strobe is low
    if (address == wt_dpi_reg("POLICY_COMMIT", 0) || address == wt_dpi_reg("KEY_COMMIT", 0)) begin
      if (!strobe[0]) return;
      data = {23'h0, strobe[1] && address == wt_dpi_reg("POLICY_COMMIT", 0) && data[8], data[7:0]};
    end else if (address != wt_dpi_reg("FLOW_KEY_COMMIT", 0) && strobe != 4'hF) begin
      old_value = register_value(address);
      for (int b = 0; b < 4; b++) if (!strobe[b]) data[8*b+:8] = old_value[8*b+:8];
    end
    for (int w = 0; w < 4; w++) begin
      if (address == wt_dpi_reg("FLOW_KEY", w)) flow_key[32*w+:32] = data;
      if (address == wt_dpi_reg("COOKIE_KEY", w)) cookie_key_shadow[32*w+:32] = data;
    end
    for (int i = 0; i < MSS_ENTRIES; i++) begin
      if (address == wt_dpi_reg("MSS", i)) mss_shadow[i] = data[15:0];
    end
    if (address == wt_dpi_reg("FLOW_KEY_COMMIT", 0)) begin
      flow_key_values.push_back(flow_key);
      flow_key_from.push_back(accepted);
      flow_key_until.push_back(responded);
      void'(add_command(3, 0, 0, 0, 0, 1, responded));
    end
    if (address == wt_dpi_reg("KEY_COMMIT", 0)) begin
      if ((data & 32'(wt_dpi_const("KEY_COMMIT_COOKIE_KEY_MASK"))) != 0) cookie_armed = 1;
      if ((data & 32'(wt_dpi_const("KEY_COMMIT_MSS_MASK"))) != 0) mss_armed = 1;
    end
    if (address == wt_dpi_reg("TTL", 0)) begin
      ttl = data[7:0];
      hop_limit = data[15:8];
    end
    if (address == wt_dpi_reg("WINDOW", 0)) begin
      window = data[15:0];
      adv_wscale = data[19:16];
    end
    if (address == wt_dpi_reg("ADV_MSS", 0)) adv_mss = data[15:0];
    if (address == wt_dpi_reg("MAX_FRAME_LEN", 0)) begin
      max_frame_len = int'(data[14:0]);
      if (max_frame_len < 64) max_frame_len = 64;
      if (max_frame_len > 16384) max_frame_len = 16384;
    end
    if (address == wt_dpi_reg("PENDING_AGE", 0)) pending_age = longint'(data);
    if (address == wt_dpi_reg("GRACE_WINDOWS", 0)) grace_windows = int'(data[15:0]);
    if (address == wt_dpi_reg("RATE_WINDOW", 0)) begin
      rate_window = (data == 0) ? 1 : longint'(data);
      meter_event_cycle.push_back(responded + 1);
      meter_event_index.push_back(-1);
      meter_event_window.push_back(rate_window);
    end
    if (address == wt_dpi_reg("EPOCH_PRESCALE", 0)) restart_stamp(data, accepted, responded);
    if (address == wt_dpi_reg("POLICY_ADDR0", 0)) staged.addr[127:96] = data;
    if (address == wt_dpi_reg("POLICY_ADDR1", 0)) staged.addr[95:64] = data;
    if (address == wt_dpi_reg("POLICY_ADDR2", 0)) staged.addr[63:32] = data;
    if (address == wt_dpi_reg("POLICY_ADDR3", 0)) staged.addr[31:0] = data;
    if (address == wt_dpi_reg("POLICY_MATCH", 0)) begin
      staged.prefix = data[7:0];
      staged.ip6 = data[8];
      staged.any_port = data[9];
      staged.valid = data[10];
      staged.port = data[31:16];
    end
    if (address == wt_dpi_reg("POLICY_MODE", 0)) staged.mode = data[1:0];
    if (address == wt_dpi_reg("POLICY_RATE_HIGH", 0)) staged.high = data[23:0];
    if (address == wt_dpi_reg("POLICY_RATE_LOW", 0)) staged.low = data[23:0];
    if (address == wt_dpi_reg("POLICY_COMMIT", 0))
      commit_policy(int'(data[7:0]), data[8], accepted, responded);
  endfunction

  // what a register holds, for writes with byte strobes; keys hold what they do not show
  function bit [31:0] register_value(int address);
    if (address == wt_dpi_reg("POLICY_ADDR0", 0)) return staged.addr[127:96];
    if (address == wt_dpi_reg("POLICY_ADDR1", 0)) return staged.addr[95:64];
    if (address == wt_dpi_reg("POLICY_ADDR2", 0)) return staged.addr[63:32];
    if (address == wt_dpi_reg("POLICY_ADDR3", 0)) return staged.addr[31:0];
    if (address == wt_dpi_reg("POLICY_MATCH", 0)) begin
      return {staged.port, 5'h0, staged.valid, staged.any_port, staged.ip6, staged.prefix};
    end
    if (address == wt_dpi_reg("POLICY_MODE", 0)) return {30'h0, staged.mode};
    if (address == wt_dpi_reg("POLICY_RATE_HIGH", 0)) return {8'h0, staged.high};
    if (address == wt_dpi_reg("POLICY_RATE_LOW", 0)) return {8'h0, staged.low};
    if (address == wt_dpi_reg("TTL", 0)) return {16'h0, hop_limit, ttl};
    if (address == wt_dpi_reg("WINDOW", 0)) return {12'h0, adv_wscale, window};
    if (address == wt_dpi_reg("ADV_MSS", 0)) return {16'h0, adv_mss};
    if (address == wt_dpi_reg("GRACE_WINDOWS", 0)) return 32'(grace_windows);
    if (address == wt_dpi_reg("RATE_WINDOW", 0)) return 32'(rate_window);
    if (address == wt_dpi_reg("PENDING_AGE", 0)) return 32'(pending_age);
    if (address == wt_dpi_reg("EPOCH_PRESCALE", 0))
      return 32'(stamp_period[stamp_period.size()-1] - 1);
    for (int w = 0; w < 4; w++) begin
      if (address == wt_dpi_reg("FLOW_KEY", w)) return flow_key[32*w+:32];
      if (address == wt_dpi_reg("COOKIE_KEY", w)) return cookie_key_shadow[32*w+:32];
    end
    for (int i = 0; i < MSS_ENTRIES; i++) begin
      if (address == wt_dpi_reg("MSS", i)) return {16'h0, mss_shadow[i]};
    end
    return '0;
  endfunction

  // the staging entry replaces one table entry; the default takes mode and thresholds only
  function void commit_policy(int index, bit keep_meter, longint accepted, longint responded);
    wt_policy_table_t table_entries;
    if (index > POLICY_ENTRIES) return;
    table_entries = policy_values[policy_values.size()-1];

    // a commit without KEEP_METER starts the meter afresh
    if (!keep_meter) begin
      meter_event_cycle.push_back(accepted);
      meter_event_index.push_back(index);
      meter_event_window.push_back(0);
    end
    if (index == POLICY_DEFAULT) begin
      table_entries[index].mode = staged.mode;
      table_entries[index].high = staged.high;
      table_entries[index].low  = staged.low;
    end else begin
      table_entries[index] = staged;
    end
    policy_values.push_back(table_entries);
    policy_from.push_back(accepted);
    policy_until.push_back(responded);
  endfunction

  // ---------------------------------------------------------------- timestamp counter

  // A prescaler write restarts the prescaler in the cycle after the write takes
  // effect. The counter keeps its value; two cycles of slack cover the tick phase.
  function void restart_stamp(bit [31:0] prescale, longint accepted, longint responded);
    longint low;
    longint high;
    stamp_bounds(accepted, low, high);
    stamp_base_low.push_back(low);
    stamp_bounds(responded + 1, low, high);
    stamp_base_high.push_back(high);
    stamp_from_early.push_back(accepted - 1);
    stamp_from_late.push_back(responded + 3);
    stamp_period.push_back(longint'(prescale) + 1);
  endfunction

  // lowest and highest value the timestamp counter can hold in a cycle
  function void stamp_bounds(longint at, output longint low, output longint high);
    low  = 64'h7FFF_FFFF_FFFF_FFFF;
    high = -1;
    for (int i = 0; i < stamp_period.size(); i++) begin
      longint next_late = (i + 1 < stamp_period.size()) ? stamp_from_late[i+1] : 64'h7FFF_FFFF_FFFF_FFFF;
      longint ticks_low;
      longint ticks_high;
      if (at < stamp_from_early[i] && i > 0) continue;
      if (at > next_late) continue;
      ticks_low  = (at > stamp_from_late[i]) ? (at - stamp_from_late[i]) / stamp_period[i] : 0;
      ticks_high = (at > stamp_from_early[i]) ? (at - stamp_from_early[i]) / stamp_period[i] : 0;
      if (stamp_base_low[i] + ticks_low < low) low = stamp_base_low[i] + ticks_low;
      if (stamp_base_high[i] + ticks_high > high) high = stamp_base_high[i] + ticks_high;
    end
  endfunction

  // a flow-key commit is refused while any service could be proxied
  function bit flow_key_commit_allowed();
    wt_policy_table_t table_entries;
    table_entries = policy_values[policy_values.size()-1];
    if (table_entries[POLICY_DEFAULT].mode >= 2'(MODE_PROXY)) return 0;
    for (int n = 0; n < POLICY_ENTRIES; n++) begin
      if (table_entries[n].valid && table_entries[n].mode >= 2'(MODE_PROXY)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------- epochs

  // rollover observed or predicted inside [from, until]
  function void rollover(longint from, longint to);
    wt_cookie_cfg_t next = epoch_values[epoch_values.size()-1];
    next.epoch = next.epoch + 1;
    next.key_previous = next.key_current;
    next.mss_previous = next.mss_current;
    if (cookie_armed) next.key_current = cookie_key_shadow;
    if (mss_armed) begin
      for (int i = 0; i < MSS_ENTRIES; i++) next.mss_current[i] = mss_shadow[i];
    end
    cookie_armed = 0;
    mss_armed = 0;
    epoch_values.push_back(next);
    epoch_from.push_back(from);
    epoch_until.push_back(to);
  endfunction

  // values that may be current at some cycle of [low, high]
  function void epoch_candidates(longint low, longint high, ref wt_cookie_cfg_t result[$]);
    result.delete();
    for (int i = 0; i < epoch_values.size(); i++) begin
      longint next_until = (i + 1 < epoch_values.size()) ? epoch_until[i+1] : 64'h7FFF_FFFF_FFFF;
      if (epoch_from[i] <= high && next_until >= low) result.push_back(epoch_values[i]);
    end
    if (result.size() == 0) result.push_back(epoch_values[epoch_values.size()-1]);
  endfunction

  function void policy_candidates(longint low, longint high, ref int result[$]);
    result.delete();
    for (int i = 0; i < policy_values.size(); i++) begin
      longint next_until = (i + 1 < policy_values.size()) ? policy_until[i+1] : 64'h7FFF_FFFF_FFFF;
      if (policy_from[i] <= high && next_until >= low) result.push_back(i);
    end
    if (result.size() == 0) result.push_back(policy_values.size() - 1);
  endfunction

  function bit [127:0] flow_key_at(longint cycle, output bit ambiguous);
    bit [127:0] key = flow_key_values[0];
    ambiguous = 0;
    for (int i = 1; i < flow_key_values.size(); i++) begin
      if (flow_key_until[i] < cycle) key = flow_key_values[i];
      else if (flow_key_from[i] <= cycle) ambiguous = 1;
    end
    return key;
  endfunction

  // ---------------------------------------------------------------- hashes and cookies

  static function bit [63:0] digest_of(bit [127:0] key, bit [287:0] message);
    bit [511:0] bytes_le = '0;
    for (int i = 0; i < 36; i++) bytes_le[8*i+:8] = message[287-8*i-:8];
    return wt_dpi_siphash(key, bytes_le, 36);
  endfunction

  static function bit [21:0] cookie_mac(bit [127:0] key, bit [63:0] digest, bit [31:0] isn,
                                        bit [4:0] epoch, bit [9:0] option_field);
    bit [511:0] message = '0;
    bit [ 63:0] hash;
    message[63:0] = digest;
    message[95:64] = isn;
    message[103:96] = {3'b000, epoch};
    message[119:104] = {6'b0, option_field};
    hash = wt_dpi_siphash(key, message, 15);
    return hash[63:42];
  endfunction

  static function bit [15:0] index_of(bit [63:0] digest);
    return digest[15:0];
  endfunction

  static function bit [11:0] fp_of(bit [63:0] digest);
    return (digest[27:16] == 0) ? 12'd1 : digest[27:16];
  endfunction

  static function bit [15:0] alt_index(bit [15:0] index, bit [11:0] fp);
    bit [31:0] product = 32'(fp) * 32'(wt_dpi_const("FP_HASH_MULTIPLIER"));
    bit [14:0] hash = 15'(product >> wt_dpi_const("FP_HASH_SHIFT"));
    return index ^ {1'b1, hash};
  endfunction

  static function bit [27:0] pair_key(bit [15:0] index, bit [11:0] fp);
    bit [15:0] other = alt_index(index, fp);
    return {fp, (index < other) ? index : other};
  endfunction

  static function bit [2:0] mss_index(input wt_cookie_cfg_t state, bit present, bit [15:0] mss);
    int best = -1;
    if (!present) return 0;
    for (int i = 0; i < MSS_ENTRIES; i++) begin
      if (state.mss_current[i] <= mss && (best < 0 || state.mss_current[i] > state.mss_current[best]))
        best = i;
    end
    return (best < 0) ? 3'd0 : 3'(best);
  endfunction

  static function bit [9:0] option_field_of(input wt_cookie_cfg_t state, wt_parsed p);
    bit [3:0] wscale = !p.ws_present ? 4'd15 : (p.ws_shift > 14) ? 4'd14 : 4'(p.ws_shift);
    return {
      state.epoch[0], mss_index(state, p.mss_present, p.mss), wscale, p.sackp_present, p.ts_present
    };
  endfunction

  static function bit [31:0] syn_cookie(input wt_cookie_cfg_t state, wt_parsed p,
                                        bit [63:0] digest);
    bit [9:0] field = option_field_of(state, p);
    return {cookie_mac(state.key_current, digest, p.seq, state.epoch, field), field};
  endfunction

  static function void check_ack(input wt_cookie_cfg_t state, wt_parsed p, bit [63:0] digest,
                                 output bit valid, output bit [15:0] mss, output bit [9:0] field);
    bit [31:0] cookie = p.ack - 1;
    bit [31:0] isn = p.seq - 1;
    bit current = cookie[9] == state.epoch[0];
    bit [4:0] epoch = current ? state.epoch : state.epoch - 1;
    bit [127:0] key = current ? state.key_current : state.key_previous;
    field = cookie[9:0];
    valid = cookie_mac(key, digest, isn, epoch, field) == cookie[31:10];
    mss   = current ? state.mss_current[cookie[8:6]] : state.mss_previous[cookie[8:6]];
  endfunction

  // ---------------------------------------------------------------- policy

  // With unknown ports the lowest engaged address match wins, so that a possible
  // SYN cannot reach an idle entry of another port ahead of an engaged one.
  static function int match_policy(input wt_policy_table_t table_entries, wt_parsed p,
                                   wt_meter rates);
    int lowest_match = -1;
    if (!p.is_tcp && !p.exception) return 31;
    if (!p.ports_valid) begin
      for (int n = 0; n < POLICY_ENTRIES; n++) begin
        if (match_address(table_entries[n], p)) begin
          if (lowest_match < 0) lowest_match = n;
          if (table_entries[n].mode == MODE_PROXY ||
              (table_entries[n].mode == MODE_THRESHOLD && rates.engaged[n]))
            return n;
        end
      end
      return (lowest_match >= 0) ? lowest_match : POLICY_DEFAULT;
    end
    for (int n = 0; n < POLICY_ENTRIES; n++) begin
      if (match_address(
              table_entries[n], p
          ) && (table_entries[n].any_port || p.dst_port == table_entries[n].port))
        return n;
    end
    return POLICY_DEFAULT;
  endfunction

  static function bit match_address(input wt_policy_entry_t e, wt_parsed p);
    int prefix;
    bit [127:0] mask;
    if (!e.valid || e.ip6 != p.ip6) return 0;
    if (p.ip6) begin
      prefix = (e.prefix > 128) ? 128 : int'(e.prefix);
      mask   = (prefix == 0) ? '0 : ~((128'h1 << (128 - prefix)) - 1);
      return (p.dst_addr & mask) == (e.addr & mask);
    end
    prefix = (e.prefix > 32) ? 32 : int'(e.prefix);
    mask   = (prefix == 0) ? '0 : {96'h0, ~((32'h1 << (32 - prefix)) - 1)};
    if (prefix == 32) mask = {96'h0, 32'hFFFF_FFFF};
    return (p.dst_addr[31:0] & mask[31:0]) == (e.addr[31:0] & mask[31:0]);
  endfunction

  // ---------------------------------------------------------------- filter commands

  function int add_command(int opcode, int tag, bit [11:0] fp, bit [15:0] index, bit bad,
                           bit flow_key_flush, longint accepted);
    wt_cmd_rec c = new();
    c.opcode = opcode;
    c.tag = tag;
    c.fp = fp;
    c.index = index;
    c.bad = bad || opcode > 3 || ((opcode == 1 || opcode == 2) && fp == 0);
    c.flow_key_flush = flow_key_flush;
    c.accept_cycle = accepted;
    c.key = pair_key(index, fp);
    c.effect = 0;
    if (c.bad) begin
      c.status = -1;
    end else if (opcode == 1) begin
      int touching = 0;
      bit [15:0] other = alt_index(index, fp);
      foreach (live[k]) begin
        bit [15:0] a = k[15:0];
        bit [15:0] b = alt_index(a, k[27:16]);
        if (a == index || b == index || a == other || b == other) touching += live[k];
      end
      c.allow_full = touching >= 2 * SLOTS;
      c.effect = 1;
    end else if (opcode == 2) begin
      c.effect = (live.exists(c.key) && live[c.key] > 0) ? -1 : 0;
    end
    commands.push_back(c);
    if (opcode == 3 && !c.bad) begin
      flush_commands.push_back(commands.size() - 1);
      live.delete();
      live_total = 0;
    end else if (!c.bad && (opcode == 1 || opcode == 2)) begin
      key_commands[c.key].push_back(commands.size() - 1);
      if (!live.exists(c.key)) live[c.key] = 0;
      live[c.key] += c.effect;
      live_total += c.effect;
    end
    return commands.size() - 1;
  endfunction

  // index of the oldest command still without a completion
  function int first_open_command();
    foreach (commands[i]) begin
      if (!commands[i].flow_key_flush && commands[i].complete_cycle < 0) return i;
    end
    return -1;
  endfunction

  function void complete_command(longint cycle, bit [63:0] completion);
    int i = first_open_command();
    int status = wt_dpi_cpl_status(completion);
    int tag = wt_dpi_cpl_tag(completion);
    int expected;
    wt_cmd_rec c;
    if (i < 0) begin
      tb_error($sformatf("completion %016x with no command outstanding", completion));
      return;
    end
    c = commands[i];
    c.complete_cycle = cycle;
    c.status = status;
    // a flow-key flush has no completion of its own, so it ends with the next command
    for (int j = 0; j < i; j++) begin
      if (commands[j].flow_key_flush && commands[j].complete_cycle < 0)
        commands[j].complete_cycle = cycle;
    end
    if (tag != c.tag || completion[63:60] != 4'(c.opcode) || completion[27:0] != {c.fp, c.index}) begin
      tb_error($sformatf(
               "completion %016x does not echo command op %0d tag %0d fp %03x index %04x",
               completion,
               c.opcode,
               c.tag,
               c.fp,
               c.index
               ));
    end
    if (completion[55:48] != 0 || completion[31:28] != 0) begin
      tb_error($sformatf("completion %016x has reserved bits set", completion));
    end
    expected = c.bad ? 3 : (c.opcode == 2 && c.effect == 0) ? 2 : 0;
    if (c.opcode == 1 && !c.bad && status == 1 && c.allow_full) begin
      live[c.key] -= 1;
      live_total -= 1;
      c.effect = 0;
      inserts_failed++;
      return;
    end
    if (status != expected) begin
      tb_error($sformatf(
               "command op %0d tag %0d fp %03x index %04x completed %0d, expected %0d",
               c.opcode,
               c.tag,
               c.fp,
               c.index,
               status,
               expected
               ));
    end
    if (c.opcode == 1 && status == 0) inserts_done++;
    if (c.opcode == 2 && status == 0) deletes_done++;
    if (c.opcode == 2 && status == 2) deletes_missing++;
  endfunction

  function bit commands_idle();
    return first_open_command() < 0;
  endfunction

  // Hit values a lookup inside [low, high] can see, one per applied prefix of the
  // commands whose effect may fall inside the window
  function void lookup_scenarios(bit [27:0] key, longint low, longint high, ref int effects[$],
                                 ref int applied_insert_list[$][$]);
    int list[$];
    int count = 0;
    int inserts[$];
    int i_key = 0;
    int i_flush = 0;
    effects.delete();
    applied_insert_list.delete();
    if (key_commands.exists(key)) list = key_commands[key];
    // merge key commands and flushes in command order
    begin
      int merged[$];
      while (i_key < list.size() || i_flush < flush_commands.size()) begin
        if (i_flush >= flush_commands.size() ||
            (i_key < list.size() && list[i_key] < flush_commands[i_flush])) begin
          merged.push_back(list[i_key]);
          i_key++;
        end else begin
          merged.push_back(flush_commands[i_flush]);
          i_flush++;
        end
      end
      foreach (merged[m]) begin
        wt_cmd_rec c = commands[merged[m]];
        bit applied_early = c.complete_cycle >= 0 && c.complete_cycle < low;
        bit applied_late = c.accept_cycle > high;
        if (applied_late) break;
        if (!applied_early) begin
          effects.push_back(count);
          applied_insert_list.push_back(inserts);
        end
        if (c.opcode == 3) begin
          count = 0;
          inserts.delete();
        end else begin
          count += c.effect;
          if (c.opcode == 1 && c.effect > 0) inserts.push_back(merged[m]);
        end
      end
      effects.push_back(count);
      applied_insert_list.push_back(inserts);
    end
  endfunction

  // pending hit values at the verdict of a frame, given the inserts its lookup saw
  function void pending_values(bit [27:0] key, longint start, input int inserts[$],
                               output bit may_hit, output bit may_miss);
    longint verdict = start + AT_VERDICT;
    bit certain = 0;
    bit possible = 0;
    int newer;
    foreach (pending[i]) begin
      wt_pending_rec e = pending[i];
      bit removed_surely = 0;
      bit removed_maybe = 0;
      int newer_maybe;
      if (e.key != key || e.written >= verdict) continue;
      newer = 0;
      newer_maybe = 0;
      foreach (pending[j]) begin
        if (pending[j].order > e.order && pending[j].written < verdict) begin
          if (pending[j].maybe) newer_maybe++;
          else newer++;
        end
      end
      if (newer >= 32) continue;
      if (newer + newer_maybe >= 32 || e.maybe) removed_maybe = 1;
      // ages count ticks of ceil(PENDING_AGE / 4) cycles and end at the fifth tick
      begin
        longint tick = (pending_age <= 0) ? 1 : (pending_age + 3) / 4;
        if (verdict - e.written > 5 * tick + TIME_SLACK) continue;
        if (verdict - e.written > 4 * tick - TIME_SLACK) removed_maybe = 1;
      end
      foreach (inserts[n]) begin
        wt_cmd_rec c = commands[inserts[n]];
        longint last = (c.complete_cycle < 0) ? 64'h7FFF_FFFF_FFFF : c.complete_cycle;
        if (e.written > last) continue;
        if (c.accept_cycle + 32 <= verdict + TIME_SLACK) removed_maybe = 1;
        if (c.complete_cycle >= 0 && c.complete_cycle + 32 < verdict - TIME_SLACK &&
            e.written < c.accept_cycle)
          removed_surely = 1;
      end
      foreach (flush_commands[n]) begin
        wt_cmd_rec c = commands[flush_commands[n]];
        // A flush clears the table before its completion is sent, and the completion can
        // then wait on cpl_tready, so the clear lies anywhere from acceptance to the
        // completion seen.
        if (c.accept_cycle > verdict || (c.complete_cycle >= 0 && c.complete_cycle < e.written))
          continue;
        if (c.complete_cycle >= 0 && c.complete_cycle < verdict - TIME_SLACK &&
            e.written < c.accept_cycle)
          removed_surely = 1;
        else removed_maybe = 1;
      end
      if (removed_surely) continue;
      if (removed_maybe) possible = 1;
      else certain = 1;
    end
    may_hit  = certain || possible;
    may_miss = !certain;
  endfunction

  // ---------------------------------------------------------------- classification

  static function void column(wt_parsed p, wt_column_e col, bit hit, bit pend, bit cookie_valid,
                              bit grace, output wt_kind_e kind, output wt_class_e class_id,
                              output wt_drop_e drop);
    kind = KIND_FORWARD;
    class_id = CLASS_PASS;
    drop = DROP_NONE;
    if (!p.is_tcp && !p.exception) return;
    if (p.exception) begin
      if (col != COLUMN_ENGAGED) return;
      if (p.possible_syn) begin
        kind = KIND_DROP;
        drop = DROP_EXC_SYN;
      end else begin
        class_id = CLASS_EXCEPTION;
      end
      return;
    end
    if (p.malformed) begin
      if (col == COLUMN_ENGAGED) begin
        kind = KIND_DROP;
        drop = DROP_MALFORMED;
      end
      return;
    end
    if (p.syn()) begin
      if (col != COLUMN_ENGAGED) return;
      if (p.plain_syn()) begin
        kind = KIND_ANSWER;
      end else begin
        kind = KIND_DROP;
        drop = DROP_SYN_FLAGS;
      end
      return;
    end
    if (col == COLUMN_OFF) return;
    if (hit) class_id = CLASS_HIT;
    else if (pend) class_id = CLASS_PENDING;
    else if (p.check_cookie() && cookie_valid) class_id = CLASS_TAGGED;
    else if (col == COLUMN_ENGAGED && grace) class_id = CLASS_GRACE;
    else if (col == COLUMN_ENGAGED) begin
      kind = KIND_DROP;
      drop = DROP_NO_COOKIE;
    end
  endfunction

  function wt_outcome outcome_for(wt_frame_rec f, int policy_index, bit [1:0] mode, bit engaged,
                                  bit grace, bit hit, bit pend, input wt_cookie_cfg_t state,
                                  bit [63:0] digest);
    wt_outcome o = new();
    wt_parsed p = f.parsed;
    wt_column_e col;
    wt_kind_e kind;
    wt_class_e class_id;
    wt_drop_e drop;
    bit cookie_valid = 0;
    bit [15:0] mss = 0;
    bit [9:0] field = 0;

    if (p.check_cookie() && !p.malformed) check_ack(state, p, digest, cookie_valid, mss, field);
    if (policy_index == 31 || mode == MODE_OFF) col = COLUMN_OFF;
    else if (mode == MODE_MONITOR || mode == MODE_PROXY) col = COLUMN_ENGAGED;
    else col = engaged ? COLUMN_ENGAGED : COLUMN_IDLE;
    column(p, col, hit, pend, cookie_valid, grace && mode == MODE_THRESHOLD, kind, class_id, drop);

    o.meta = '0;
    o.care = '0;
    if (mode == MODE_MONITOR && policy_index != 31) begin
      o.kind = KIND_FORWARD;
      o.class_id = CLASS_MONITOR;
      o.drop = DROP_NONE;
      o.meta.monitor_action = (kind == KIND_FORWARD) ? ACT_FORWARD :
                              (kind == KIND_ANSWER) ? ACT_ANSWER : ACT_DROP;
      o.meta.monitor_class = (kind == KIND_FORWARD) ? class_id : CLASS_PASS;
      o.meta.monitor_drop = 3'(drop);
      o.care.monitor_action = '1;
      o.care.monitor_drop = '1;
      if (kind == KIND_FORWARD) o.care.monitor_class = '1;
    end else begin
      o.kind = kind;
      o.class_id = class_id;
      o.drop = drop;
      o.pending_write = kind == KIND_FORWARD && class_id == CLASS_TAGGED;
    end
    o.bad_syn = kind == KIND_ANSWER && (p.ip_bad || p.tcp_bad || f.mac_error);
    if (o.kind == KIND_ANSWER) begin
      o.cookie = syn_cookie(state, p, digest);
      o.epoch = state.epoch;
      o.cookie_key = state.key_current;
    end

    // metadata
    o.meta.class_id = o.class_id;
    o.care.class_id = '1;
    o.meta.policy_index = 5'(policy_index);
    o.care.policy_index = '1;
    if (p.is_tcp) begin
      o.meta.digest = digest;
      o.meta.index = index_of(digest);
      o.meta.fp = fp_of(digest);
      o.care.digest = '1;
      o.care.index = '1;
      o.care.fp = '1;
      if (!p.malformed) o.care.cookie_valid = 1;
      o.meta.cookie_valid = cookie_valid;
      if (p.check_cookie() && !p.malformed) begin
        o.meta.mss = mss;
        o.meta.option_field = field;
        o.care.mss = '1;
        o.care.option_field = '1;
      end
    end else if (!p.exception) begin
      o.care.cookie_valid = 1;
    end
    o.meta.ip_csum_bad = p.ip_checked && p.ip_bad;
    o.meta.tcp_csum_bad = p.tcp_checked && p.tcp_bad && !p.exception;
    o.meta.mac_error = f.mac_error;
    o.meta.cut = f.data.size() > max_frame_len;
    o.care.ip_csum_bad = 1;
    o.care.tcp_csum_bad = 1;
    o.care.mac_error = 1;
    o.care.cut = 1;
    return o;
  endfunction

  // ---------------------------------------------------------------- frames

  function void frame_accepted(wt_frame_rec f);
    f.parsed  = parse_frame(f.data);
    f.max_len = max_frame_len;
    frames.push_back(f);
    by_serial[f.serial] = f;
    counters[CNT_RX_FRAMES]++;
  endfunction

  function void process(wt_frame_rec f);
    wt_parsed p = f.parsed;
    longint k = f.start_cycle;
    int tables[$];
    wt_cookie_cfg_t states[$];
    bit [127:0] key;
    bit key_ambiguous;
    bit [63:0] digest = 0;
    bit [27:0] filter_key = 0;
    int effects[$];
    int applied[$][$];
    bit engaged_values[$];
    bit grace_values[$];
    string seen[string];

    policy_candidates(k + AT_POLICY, k + AT_POLICY, tables);
    epoch_candidates(k + WIN_COOKIE_LO, k + WIN_COOKIE_HI, states);
    key = flow_key_at(k + T_HDR, key_ambiguous);
    if (key_ambiguous)
      tb_error($sformatf("frame %0d: flow key commit too close to decide", f.serial));
    if (p.is_tcp) begin
      digest = digest_of(key, p.flow_message());
      filter_key = pair_key(index_of(digest), fp_of(digest));
    end
    f.digest = digest;
    lookup_scenarios(filter_key, k + WIN_LOOKUP_LO, k + WIN_LOOKUP_HI, effects, applied);

    // commits and window restarts that come before this frame's match
    while (meter_event_cycle.size() > 0 && meter_event_cycle[0] <= k + AT_POLICY) begin
      longint at = meter_event_cycle.pop_front();
      int index = meter_event_index.pop_front();
      longint window = meter_event_window.pop_front();
      wt_policy_table_t table_entries;
      table_entries = policy_values[policy_values.size()-1];
      foreach (meters[m]) begin
        if (index < 0) meters[m].restart(at, window, table_entries);
        else begin
          meters[m].advance(at, table_entries);
          meters[m].clear(index);
        end
      end
    end

    foreach (tables[t]) begin
      wt_policy_table_t table_entries;
      table_entries = policy_values[tables[t]];
      foreach (meters[m]) begin
        int index;
        bit [1:0] mode;
        meters[m].advance(k, table_entries);
        index = match_policy(table_entries, p, meters[m]);
        mode = (index == 31) ? 2'd0 : table_entries[index].mode;
        f.policy_index = index;

        // meter state before this frame's own SYN
        engaged_values.delete();
        grace_values.delete();
        if (index != 31 && meters[m].phase_unknown) begin
          engaged_values.push_back(0);
          grace_values.push_back(0);
          engaged_values.push_back(1);
          grace_values.push_back(0);
        end else if (index != 31) begin
          // the frame looks at the meter somewhere inside its policy stage
          bit engaged = meters[m].engaged[index];
          engaged_values.push_back(engaged);
          if (!engaged || k + 1 >= meters[m].grace_end_late[index]) grace_values.push_back(0);
          else if (k + T_POLICY + 2 < meters[m].grace_end_early[index]) grace_values.push_back(1);
          else begin
            grace_values.push_back(0);
            engaged_values.push_back(engaged);
            grace_values.push_back(1);
          end
        end else begin
          engaged_values.push_back(0);
          grace_values.push_back(0);
        end

        foreach (engaged_values[e]) begin
          foreach (states[s]) begin
            foreach (effects[x]) begin
              bit may_hit;
              bit may_miss;
              bit hit = effects[x] > 0;
              pending_values(filter_key, k, applied[x], may_hit, may_miss);
              for (int pend = 0; pend < 2; pend++) begin
                wt_outcome o;
                string signature;
                if (pend == 1 && !may_hit) continue;
                if (pend == 0 && !may_miss) continue;
                o = outcome_for(
                    f,
                    index,
                    mode,
                    engaged_values[e],
                    grace_values[e],
                    hit,
                    pend == 1,
                    states[s],
                    digest
                );
                signature = o.signature();
                if (!seen.exists(signature)) begin
                  seen[signature] = 1;
                  f.alternatives.push_back(o);
                end
              end
            end
          end
        end
      end
    end

    // count this frame's SYN after it has seen the meter
    if ((p.plain_syn() || (p.exception && p.possible_syn)) && f.policy_index != 31) begin
      wt_policy_table_t table_entries;
      table_entries = policy_values[tables[0]];
      foreach (meters[m]) begin
        int index = match_policy(table_entries, p, meters[m]);
        meters[m].count_syn(index, k + 1, k + T_POLICY + 2, grace_windows, table_entries);
      end
    end
    f.processed = 1;
  endfunction

  // ---------------------------------------------------------------- what was seen

  function bit outcome_matches_host(wt_frame_rec f, wt_outcome o, output string why);
    wt_meta_bits_t seen_meta = f.seen_meta;
    bytes_t expected = f.data;
    if (o.kind != KIND_FORWARD) begin
      why = "not forwarded";
      return 0;
    end
    if (expected.size() > max_frame_len) expected = expected[0:max_frame_len-1];
    if (f.seen_data != expected) begin
      why = $sformatf("bytes differ (%0d seen, %0d expected)", f.seen_data.size(), expected.size());
      return 0;
    end
    if (((seen_meta ^ o.meta) & o.care) != 0) begin
      why = $sformatf("metadata %x, expected %x under mask %x", seen_meta, o.meta, o.care);
      return 0;
    end
    return 1;
  endfunction

  function bit outcome_matches_synack(wt_frame_rec f, wt_outcome o, output string why);
    bytes_t expected;
    if (o.kind != KIND_ANSWER || o.bad_syn) begin
      why = "not answered";
      return 0;
    end
    expected = expected_synack(f, o);
    if (f.parsed.ts_present && f.seen_data.size() == expected.size()) begin
      // The TSval is the timestamp counter at a cycle the specification leaves
      // open, so it is checked against the counter's range from the SYN's first
      // beat to the SYN-ACK's last.
      int at = f.parsed.l4 + f.parsed.ts_offset + 2;
      bit [31:0] tsval = get32(f.seen_data, at);
      longint low;
      longint high;
      longint ignored;
      stamp_bounds(f.start_cycle, low, ignored);
      stamp_bounds(f.seen_cycle, ignored, high);
      if (longint'(tsval) < low || longint'(tsval) > high) begin
        why = $sformatf("TSval %0d outside the timestamp counter's range %0d to %0d", tsval, low,
                        high);
        return 0;
      end
      put32(expected, at, tsval);
      fix_tcp_checksum(expected, f.parsed);
    end
    if (f.seen_data != expected) begin
      why = $sformatf(
          "SYN-ACK bytes differ\n  seen     %s\n  expected %s",
          hex_bytes(
              f.seen_data
          ),
          hex_bytes(
              expected
          )
      );
      return 0;
    end
    return 1;
  endfunction

  // check the frame once both its expectation and what was seen are known
  function void check_frame(wt_frame_rec f, bit final_pass);
    string why;
    string reasons = "";
    if (!f.processed || f.checked) return;
    if (f.seen == SEEN_NONE && !final_pass) return;
    if (f.seen == SEEN_HOST) begin
      foreach (f.alternatives[i]) begin
        if (outcome_matches_host(f, f.alternatives[i], why)) begin
          f.final_outcome = f.alternatives[i];
          break;
        end
        reasons = {reasons, "\n  ", f.alternatives[i].text(), ": ", why};
      end
      note_room(f);
      if (f.final_outcome != null && !host_evidence(f, 1)) begin
        host_admitted_without_room++;
        if (host_admitted_without_room == 1) begin
          tb_error($sformatf(
                   "frame %0d (start %0d) admitted to the host FIFO without room: %s",
                   f.serial,
                   f.start_cycle,
                   room_text(
                       f
                   )
                   ));
        end
      end
    end else if (f.seen == SEEN_SYNACK) begin
      foreach (f.alternatives[i]) begin
        if (outcome_matches_synack(f, f.alternatives[i], why)) begin
          f.final_outcome = f.alternatives[i];
          break;
        end
        reasons = {reasons, "\n  ", f.alternatives[i].text(), ": ", why};
      end
    end else begin
      // a forwarded frame that never arrived was dropped at the host FIFO, which
      // is legal only when the FIFO may have lacked room at its admission
      bit forward_missing = 0;
      note_room(f);
      foreach (f.alternatives[i]) begin
        wt_outcome o = f.alternatives[i];
        bit open_choice = 1;
        if (o.kind == KIND_DROP || (o.kind == KIND_ANSWER && (o.bad_syn || tx_drops_allowed)) ||
            (o.kind == KIND_FORWARD && f.room != ROOM_SURE)) begin
          foreach (f.open_choices[j]) begin
            if (disposition(f.open_choices[j]) == disposition(o)) open_choice = 0;
          end
          if (open_choice) f.open_choices.push_back(o);
          continue;
        end
        if (o.kind == KIND_FORWARD) begin
          forward_missing = 1;
          reasons = {reasons, "\n  ", o.text(), ": not seen, and the host FIFO had room"};
        end else begin
          reasons = {reasons, "\n  ", o.text(), ": not seen"};
        end
      end
      if (f.open_choices.size() > 0) f.final_outcome = f.open_choices[0];

      // a frame that can only have been forwarded was dropped for want of room
      if (f.open_choices.size() == 1 && f.final_outcome.kind == KIND_FORWARD) begin
        void'(host_evidence(f, 0));
      end
      if (f.open_choices.size() == 1 && f.final_outcome.kind == KIND_FORWARD &&
          f.final_outcome.class_id == CLASS_HIT) begin
        if (f.room == ROOM_NONE) host_dropped_hits_none++;
        else host_dropped_hits_either++;
        if ($test$plusargs("host_fifo_trace"))
          $display(
              "host fifo: HIT frame %0d dropped, %s%s", f.serial, room_text(f), key_history(f)
          );
      end
      if (forward_missing) reasons = {reasons, "\n  host FIFO: ", room_text(f), key_history(f)};
    end
    f.checked = 1;
    if (f.final_outcome == null && f.seen == SEEN_HOST) reasons = {reasons, flow_history(f)};
    if (f.final_outcome == null) begin
      tb_error($sformatf(
               "frame %0d (start %0d, %0d bytes) seen %s matches no allowed outcome:%s",
               f.serial,
               f.start_cycle,
               f.data.size(),
               f.seen.name(),
               reasons
               ));

      // what was seen is counted all the same, so that one wrong frame is reported once
      if (f.seen == SEEN_HOST) counters[CNT_FWD_FRAMES]++;
      if (f.seen == SEEN_SYNACK) counters[CNT_SYNACK_SENT]++;
      return;
    end
    if (f.seen == SEEN_NONE && f.open_choices.size() > 1) begin
      unsettled.push_back(f);
      return;
    end
    tally(f);
  endfunction

  // the counter a frame that was not seen goes to
  static function int disposition(wt_outcome o);
    if (o.kind == KIND_FORWARD) return CNT_HOST_DROP;
    if (o.kind == KIND_ANSWER && o.bad_syn) return CNT_DROP_BAD_SYN;
    if (o.kind == KIND_ANSWER) return CNT_SYNACK_TX_DROP;
    return CNT_DROP_EXC_SYN - 1 + int'(o.drop);
  endfunction

  // ---------------------------------------------------------------- host FIFO

  function void host_beat_taken(longint cycle);
    host_takes.push_back(cycle);
  endfunction

  // entries of an ordered queue below a value
  static function longint count_below(const ref longint values[$], input longint limit);
    int low = 0;
    int high = values.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (values[middle] < limit) low = middle + 1;
      else high = middle;
    end
    return longint'(low);
  endfunction

  // Free beats seen by the frame's admission, at least and at most. Every
  // earlier admitted frame has been seen on Host RX by the time this is asked,
  // because Host RX keeps frame order.
  function void host_free(wt_frame_rec f, output longint free_low, output longint free_high,
                          output longint free_nominal);
    longint at = f.start_cycle + AT_HOST;
    longint written = count_below(host_writes, at);
    longint written_low = count_below(host_writes, at - HOST_UNIT_SLACK);
    longint taken = count_below(host_takes, at);
    longint taken_low = count_below(host_takes, at - HOST_UNIT_SLACK);
    longint taken_high = count_below(host_takes, at + HOST_UNIT_SLACK + 1);
    free_low = HOST_FIFO_BEATS - (written - taken_low);
    free_high = HOST_FIFO_BEATS - (written_low - taken_high);
    free_nominal = HOST_FIFO_BEATS - (written - taken);
  endfunction

  static function int beats_needed(int max_len);
    return (max_len + 63) / 64;
  endfunction

  // which pairs of offsets give the frame's admission room for MAX_FRAME_LEN
  function host_offsets_t room_under_offsets(wt_frame_rec f);
    longint at = f.start_cycle + AT_HOST;
    int need = beats_needed(f.max_len);
    host_offsets_t room;
    for (int h = 0; h < HOST_OFFSETS; h++) begin
      int write_offset = -(h / HOST_TAKE_OFFSETS);
      int take_offset = h % HOST_TAKE_OFFSETS - HOST_UNIT_SLACK;
      longint used = count_below(host_writes, at + write_offset) -
          count_below(host_takes, at + take_offset);
      room[h] = HOST_FIFO_BEATS - used >= need;
    end
    return room;
  endfunction

  function wt_room_e room_of(wt_frame_rec f);
    host_offsets_t room = f.room_offsets & host_offsets;
    if (room == host_offsets) return ROOM_SURE;
    if (room == 0) return ROOM_NONE;
    return ROOM_EITHER;
  endfunction

  // A frame known to be admitted, or dropped at the host FIFO, rules out every
  // pair of offsets that says otherwise. A frame that no pair left explains is
  // an error of that frame and rules out nothing.
  function bit host_evidence(wt_frame_rec f, bit admitted);
    host_offsets_t left = host_offsets & (admitted ? f.room_offsets : ~f.room_offsets);
    if (left == 0) return 0;
    host_offsets = left;
    return 1;
  endfunction

  function void note_room(wt_frame_rec f);
    longint free_low;
    longint free_high;
    longint free_nominal;
    int need = beats_needed(f.max_len);
    bit admitted = f.seen == SEEN_HOST;
    if (f.room_known) begin
      f.room = room_of(f);
      return;
    end
    f.room_known = 1;
    f.room_offsets = room_under_offsets(f);
    host_free(f, free_low, free_high, free_nominal);
    if ($test$plusargs("host_fifo_trace"))
      $display(
          "host fifo: frame %0d start %0d seen %s free %0d %0d %0d need %0d",
          f.serial,
          f.start_cycle,
          f.seen.name(),
          free_low,
          free_nominal,
          free_high,
          beats_needed(
              f.max_len
          )
      );
    f.room_margin = int'(free_nominal) - need;
    f.room = room_of(f);

    // statistics only for frames that reached the FIFO or may have
    if (!admitted && f.seen != SEEN_NONE) return;
    if (!admitted) begin
      bit forwards = 0;
      foreach (f.alternatives[i]) if (f.alternatives[i].kind == KIND_FORWARD) forwards = 1;
      if (!forwards) return;
    end
    case (f.room)
      ROOM_SURE: host_room_sure++;
      ROOM_NONE: host_room_none++;
      default: host_room_either++;
    endcase
  endfunction

  function string room_text(wt_frame_rec f);
    longint free_low;
    longint free_high;
    longint free_nominal;
    host_free(f, free_low, free_high, free_nominal);
    return $sformatf(
        "%0d to %0d beats free at cycle %0d, %0d needed for MAX_FRAME_LEN %0d, room under offset pairs %x of %x left",
        free_low,
        free_high,
        f.start_cycle + AT_HOST,
        beats_needed(
            f.max_len
        ),
        f.max_len,
        f.room_offsets & host_offsets,
        host_offsets
    );
  endfunction

  // earlier frames and pending entries of the frame's flow, for a frame that went wrong
  function string flow_history(wt_frame_rec f);
    bit [27:0] key = pair_key(index_of(f.digest), fp_of(f.digest));
    string text = "";
    int shown = 0;
    if (!f.parsed.is_tcp) return text;
    for (int i = frames.size() - 1; i >= 0 && shown < 6; i--) begin
      wt_frame_rec g = frames[i];
      if (g.serial >= f.serial || !g.processed || g.digest != f.digest) continue;
      shown++;
      text = {
        text,
        $sformatf(
            "\n  earlier frame %0d start %0d seen %s room %s margin %0d: %s",
            g.serial,
            g.start_cycle,
            g.seen.name(),
            g.room.name(),
            g.room_margin,
            g.final_outcome == null ? "open" : g.final_outcome.text()
        )
      };
    end
    foreach (pending[i]) begin
      if (pending[i].key != key) continue;
      text = {
        text,
        $sformatf(
            "\n  pending entry written %0d order %0d maybe %0d",
            pending[i].written,
            pending[i].order,
            pending[i].maybe
        )
      };
    end

    // flushes and inserts that may clear some pending entry near this frame's verdict
    foreach (flush_commands[i]) begin
      wt_cmd_rec c = commands[flush_commands[i]];
      longint verdict = f.start_cycle + AT_VERDICT;
      if (c.accept_cycle > verdict || (c.complete_cycle >= 0 && c.complete_cycle < verdict - 200))
        continue;
      text = {
        text,
        $sformatf(
            "\n  flush accepted %0d completed %0d%s",
            c.accept_cycle,
            c.complete_cycle,
            c.flow_key_flush ? " (flow-key commit)" : ""
        )
      };
    end
    foreach (commands[i]) begin
      wt_cmd_rec c = commands[i];
      longint verdict = f.start_cycle + AT_VERDICT;
      if (c.opcode != 1 || c.complete_cycle < verdict - 64 || c.accept_cycle > verdict) continue;
      text = {
        text,
        $sformatf(
            "\n  insert of key %07x accepted %0d completed %0d status %0d",
            c.key,
            c.accept_cycle,
            c.complete_cycle,
            c.status
        )
      };
      foreach (pending[j]) begin
        if (pending[j].key != c.key) continue;
        text = {
          text,
          $sformatf(
              ", its pending entry written %0d order %0d maybe %0d",
              pending[j].written,
              pending[j].order,
              pending[j].maybe
          )
        };
      end
    end
    return {text, key_history(f)};
  endfunction

  // commands of the frame's bucket pair and fingerprint, for a missing frame
  function string key_history(wt_frame_rec f);
    bit [27:0] key = pair_key(index_of(f.digest), fp_of(f.digest));
    string text = $sformatf("\n  key %07x", key);
    if (!f.parsed.is_tcp || !key_commands.exists(key)) return text;
    foreach (key_commands[key][j]) begin
      wt_cmd_rec c = commands[key_commands[key][j]];
      text = {
        text,
        $sformatf(
            "\n    op %0d tag %0d accepted %0d completed %0d status %0d",
            c.opcode,
            c.tag,
            c.accept_cycle,
            c.complete_cycle,
            c.status
        )
      };
    end
    return text;
  endfunction

  // Frames left open between a host drop and a verdict drop are given the
  // dispositions that make the model's counters equal those read back. This is
  // an assignment of frames to counters with a quota each, found exactly by
  // augmenting paths. No such assignment means a frame went where the model
  // allows it nowhere.
  function void settle(longint values[NUM_COUNTERS]);
    longint quota[NUM_COUNTERS];
    longint filled[NUM_COUNTERS];
    bit used[NUM_COUNTERS];
    longint open_total = 0;
    bit found = 1;
    if (unsettled.size() == 0) return;
    foreach (quota[k]) begin
      quota[k]  = values[k] - counters[k];
      filled[k] = 0;
      used[k]   = 0;
    end
    settle_pick.delete();
    foreach (unsettled[u]) begin
      wt_frame_rec f = unsettled[u];
      settle_pick.push_back(-1);
      foreach (f.open_choices[i]) used[disposition(f.open_choices[i])] = 1;
    end
    foreach (quota[k]) begin
      if (used[k] && quota[k] < 0) found = 0;
      if (used[k]) open_total += quota[k];
    end
    if (open_total != longint'(unsettled.size())) found = 0;

    // each frame in turn, moving earlier frames along a path of counters when needed
    foreach (unsettled[u]) begin
      int via_frame[NUM_COUNTERS];
      int via_counter[NUM_COUNTERS];
      int queue[$];
      int reached = -1;
      wt_frame_rec f = unsettled[u];
      if (!found) break;
      foreach (via_frame[k]) via_frame[k] = -1;
      foreach (f.open_choices[i]) begin
        int k = disposition(f.open_choices[i]);
        if (via_frame[k] >= 0) continue;
        via_frame[k]   = u;
        via_counter[k] = -1;
        queue.push_back(k);
      end
      while (queue.size() > 0 && reached < 0) begin
        int k = queue.pop_front();
        if (filled[k] < quota[k]) begin
          reached = k;
          break;
        end
        for (int v = 0; v < u; v++) begin
          wt_frame_rec g = unsettled[v];
          if (disposition(g.open_choices[settle_pick[v]]) != k) continue;
          foreach (g.open_choices[i]) begin
            int next = disposition(g.open_choices[i]);
            if (via_frame[next] >= 0) continue;
            via_frame[next]   = v;
            via_counter[next] = k;
            queue.push_back(next);
          end
        end
      end
      if (reached < 0) begin
        found = 0;
        break;
      end
      filled[reached]++;
      while (reached >= 0) begin
        wt_frame_rec g = unsettled[via_frame[reached]];
        foreach (g.open_choices[i]) begin
          if (disposition(g.open_choices[i]) == reached) settle_pick[via_frame[reached]] = i;
        end
        reached = via_counter[reached];
      end
    end

    if (!found) begin
      string text = "";
      foreach (unsettled[u]) begin
        wt_frame_rec f = unsettled[u];
        text = {text, $sformatf("\n  frame %0d start %0d:", f.serial, f.start_cycle)};
        foreach (f.open_choices[i]) text = {text, " ", f.open_choices[i].text(), ";"};
      end
      tb_error($sformatf(
               "no disposition of the %0d frames left open matches the counters%s",
               unsettled.size(),
               text
               ));
    end
    foreach (unsettled[u]) begin
      if (found) unsettled[u].final_outcome = unsettled[u].open_choices[settle_pick[u]];
      tally(unsettled[u]);
    end
    settled_frames += unsettled.size();
    unsettled.delete();
  endfunction

  // Frames left open between a host drop and another disposition for want of a
  // known admission are taken again with the offset pairs that the whole
  // interval left. Room under every pair left means the frame was not dropped
  // at the host FIFO. Frames that the pairs left still disagree on are counted
  // and stay open.
  function void decide_admissions();
    wt_frame_rec open[$];
    foreach (unsettled[u]) begin
      wt_frame_rec f = unsettled[u];
      bit host_drop = 0;
      foreach (f.open_choices[i]) if (disposition(f.open_choices[i]) == CNT_HOST_DROP) host_drop = 1;
      if (host_drop && f.room == ROOM_EITHER) begin
        f.room = room_of(f);
        if (f.room == ROOM_EITHER) host_admission_open++;
        else host_decided_later++;
      end
      if (host_drop && f.room == ROOM_SURE) begin
        wt_outcome kept[$];
        foreach (f.open_choices[i]) begin
          if (disposition(f.open_choices[i]) != CNT_HOST_DROP) kept.push_back(f.open_choices[i]);
        end
        f.open_choices = kept;
        f.final_outcome = kept[0];
      end
      if (f.open_choices.size() == 1) tally(f);
      else open.push_back(f);
    end
    unsettled = open;
  endfunction

  function void tally(wt_frame_rec f);
    wt_outcome o = f.final_outcome;
    if (o.class_id == CLASS_MONITOR && o.meta.monitor_action == ACT_ANSWER) would_answer++;
    if (o.class_id == CLASS_MONITOR && o.meta.monitor_action == ACT_DROP) would_drop++;
    case (f.seen)
      SEEN_HOST: begin
        counters[CNT_FWD_FRAMES]++;
        forwarded[o.class_id]++;
        if (f.data.size() > max_frame_len) frames_cut++;
      end
      SEEN_SYNACK: counters[CNT_SYNACK_SENT]++;
      default: begin
        if (o.kind == KIND_FORWARD) host_dropped++;
        if (o.kind == KIND_FORWARD) counters[CNT_HOST_DROP]++;
        else if (o.kind == KIND_ANSWER && o.bad_syn) counters[CNT_DROP_BAD_SYN]++;
        else if (o.kind == KIND_ANSWER) counters[CNT_SYNACK_TX_DROP]++;
        else counters[CNT_DROP_EXC_SYN-1+int'(o.drop)]++;
      end
    endcase
  endfunction

  // frames are taken in order; a frame whose outcomes differ in the pending write
  // waits until Host RX shows whether it was TAGGED
  function void step(longint now, bit final_pass);
    while (next_process < frames.size()) begin
      wt_frame_rec f = frames[next_process];
      bit writes = 0;
      bit skips = 0;
      bit do_write;
      bit maybe_write = 0;
      if (!f.processed) begin
        if (!final_pass && now < f.start_cycle + T_HIT + 2) return;
        process(f);
      end
      foreach (f.alternatives[i]) begin
        if (f.alternatives[i].pending_write) writes = 1;
        else skips = 1;
      end
      check_frame(f, final_pass);
      if (writes && skips) begin
        if (f.seen == SEEN_HOST) begin
          do_write = f.final_outcome != null && f.final_outcome.pending_write;
        end else if (f.seen == SEEN_SYNACK) begin
          do_write = 0;
        end else if (last_host_serial > f.serial || final_pass) begin
          // a TAGGED frame writes its entry at the verdict, before the host FIFO drops it
          note_room(f);
          do_write = 0;
          maybe_write = f.room != ROOM_SURE;
        end else begin
          return;
        end
      end else begin
        do_write = writes;
      end
      if (do_write || maybe_write) begin
        wt_pending_rec e = new();
        e.key = pair_key(index_of(f.digest), fp_of(f.digest));
        e.written = f.start_cycle + AT_VERDICT;
        e.order = pending_order++;
        e.maybe = maybe_write;
        pending.push_back(e);
        trim_pending();
      end
      next_process++;
    end
  endfunction

  // an entry with 32 entries surely written after it has left the ring
  function void trim_pending();
    while (pending.size() > 32) begin
      int newer = 0;
      foreach (pending[j]) if (j > 0 && !pending[j].maybe) newer++;
      if (newer < 32) break;
      void'(pending.pop_front());
    end
  endfunction

  // every frame is checked once the block is idle; frames left open take their
  // first disposition unless the caller settles them by the counters
  function void finish(longint now);
    step(now, 1);
    foreach (frames[i]) check_frame(frames[i], 1);
    decide_admissions();
    if (host_admitted_without_room > 1) begin
      tb_error(
          $sformatf(
          "%0d more frames admitted to the host FIFO without room", host_admitted_without_room - 1
          ));
    end
    host_admitted_without_room = 0;
    if (!settle_by_counters) begin
      foreach (unsettled[u]) tally(unsettled[u]);
      unsettled.delete();
    end
  endfunction

  function void seen_on_host(int serial, bytes_t data, bit [META_W-1:0] meta, longint cycle);
    wt_frame_rec f;
    if (!by_serial.exists(serial)) begin
      tb_error($sformatf("Host RX frame with unknown serial %0d: %s", serial, hex_bytes(data)));
      return;
    end
    f = by_serial[serial];
    if (serial <= last_host_serial) tb_error($sformatf("Host RX frame %0d out of order", serial));
    if (f.seen != SEEN_NONE) tb_error($sformatf("frame %0d seen twice", serial));
    last_host_serial = serial;
    f.seen = SEEN_HOST;
    f.seen_data = data;
    f.seen_meta = meta;
    f.seen_cycle = cycle;
    check_frame(f, 0);
    for (int b = 0; b < (data.size() + 63) / 64; b++)
    host_writes.push_back(f.start_cycle + AT_HOST + b);
  endfunction

  function void seen_synack(int serial, bytes_t data, longint cycle);
    wt_frame_rec f;
    if (!by_serial.exists(serial)) begin
      tb_error($sformatf("SYN-ACK for unknown serial %0d: %s", serial, hex_bytes(data)));
      return;
    end
    f = by_serial[serial];
    if (serial <= last_synack_serial) tb_error($sformatf("SYN-ACK %0d out of order", serial));
    if (f.seen != SEEN_NONE) tb_error($sformatf("frame %0d seen twice", serial));
    last_synack_serial = serial;
    if (f.parsed.ts_present && f.parsed.l4 + f.parsed.ts_offset + 6 <= data.size()) begin
      synack_tsvals.push_back(get32(data, f.parsed.l4 + f.parsed.ts_offset + 2));
    end
    f.seen = SEEN_SYNACK;
    f.seen_data = data;
    f.seen_cycle = cycle;
    if (f.parsed.ts_present) begin
      longint low;
      longint high;
      longint ignored;
      stamp_bounds(f.start_cycle, low, ignored);
      stamp_bounds(cycle, ignored, high);
      tsval_checked++;
      if (low == high) tsval_exact++;
    end
    check_frame(f, 0);
  endfunction

  // ---------------------------------------------------------------- SYN-ACK

  function bytes_t expected_synack(wt_frame_rec f, wt_outcome o);
    wt_parsed p = f.parsed;
    bytes_t d = f.data;
    int l3 = p.l3;
    int l4 = p.l4;
    int header = 4 * p.doff;
    bytes_t result;

    // Ethernet
    for (int i = 0; i < 6; i++) begin
      byte unsigned b = d[i];
      d[i]   = d[6+i];
      d[6+i] = b;
    end

    // IP
    if (p.ip6) begin
      for (int i = 0; i < 16; i++) begin
        byte unsigned b = d[l3+8+i];
        d[l3+8+i]  = d[l3+24+i];
        d[l3+24+i] = b;
      end
      d[l3+7] = hop_limit;
      put16(d, l3 + 4, 16'(header));
    end else begin
      for (int i = 0; i < 4; i++) begin
        byte unsigned b = d[l3+12+i];
        d[l3+12+i] = d[l3+16+i];
        d[l3+16+i] = b;
      end
      d[l3+8] = ttl;
      put16(d, l3 + 2, 16'(20 + header));
      put16(d, l3 + 10, 16'h0000);
      put16(d, l3 + 10, fold(ones_sum(d, l3, 20, 0)));
    end

    // TCP header
    begin
      bit [15:0] sport = get16(d, l4);
      put16(d, l4, get16(d, l4 + 2));
      put16(d, l4 + 2, sport);
    end
    put32(d, l4 + 4, o.cookie);
    put32(d, l4 + 8, p.seq + 1);
    d[l4+12] = 8'(p.doff << 4);
    d[l4+13] = 8'h12;
    put16(d, l4 + 14, window);
    put16(d, l4 + 18, 16'h0000);

    // options in place
    begin
      int position = 20;
      while (position < header) begin
        bit [7:0] kind = d[l4+position];
        int length;
        if (kind == 0) break;
        if (kind == 1) begin
          position++;
          continue;
        end
        length = d[l4+position+1];
        if (kind == 2 && position == p.mss_offset) put16(d, l4 + position + 2, adv_mss);
        else if (kind == 3 && position == p.ws_offset) d[l4+position+2] = 8'(adv_wscale);
        else if (kind == 8 && position == p.ts_offset) put32(d, l4 + position + 6, p.tsval);
        else if (!(kind inside {8'd2, 8'd3, 8'd4, 8'd8})) begin
          for (int i = 0; i < length; i++) d[l4+position+i] = 8'd1;
        end
        position += length;
      end
    end

    // cut after the TCP header and pad
    for (int i = 0; i < l4 + header; i++) result.push_back(d[i]);
    fix_tcp_checksum(result, p);
    while (result.size() < 60) result.push_back(8'h00);
    return result;
  endfunction

  static function void fix_tcp_checksum(ref bytes_t d, input wt_parsed p);
    int header = 4 * p.doff;
    put16(d, p.l4 + 16, 16'h0000);
    put16(d, p.l4 + 16, fold(ones_sum(d, p.l4, header, pseudo_sum(d, p.l3, p.ip6, header))));
  endfunction
endclass
