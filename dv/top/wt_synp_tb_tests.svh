// Named tests, selected with +test=NAME

localparam bit [127:0] TEST_FLOW_KEY = 128'h0f0e0d0c_0b0a0908_07060504_03020100;
localparam bit [127:0] TEST_COOKIE_KEY = 128'h1f1e1d1c_1b1a1918_17161514_13121110;

// ------------------------------------------------------------------ configuration

task automatic write_key(string name, bit [127:0] key);
  for (int w = 0; w < 4; w++) reg_write(name, w, key[32*w+:32]);
endtask

// policy entry n for a service
task automatic policy_entry(int n, bit ip6, bit [127:0] address, int prefix, int port,
                            bit [1:0] mode, bit [31:0] high = 32'hFFFF_FFFF,
                            bit [31:0] low = 32'h0);
  bit [31:0] match = 32'(prefix);
  match |= 32'(wt_dpi_const("POLICY_MATCH_VALID_MASK"));
  if (ip6) match |= 32'(wt_dpi_const("POLICY_MATCH_IPV6_MASK"));
  if (port < 0) match |= 32'(wt_dpi_const("POLICY_MATCH_ANY_PORT_MASK"));
  else match |= 32'(port) << wt_dpi_const("POLICY_MATCH_PORT_SHIFT");
  reg_write("POLICY_ADDR0", n, address[127:96]);
  reg_write("POLICY_ADDR1", n, address[95:64]);
  reg_write("POLICY_ADDR2", n, address[63:32]);
  reg_write("POLICY_ADDR3", n, address[31:0]);
  reg_write("POLICY_MATCH", n, match);
  reg_write("POLICY_MODE", n, 32'(mode));
  reg_write("POLICY_RATE_HIGH", n, high);
  reg_write("POLICY_RATE_LOW", n, low);
endtask

// the two services every test uses, IPv4 10.0.0.0/24 and IPv6 2001:db8::/64, port 443
task automatic services(bit [1:0] mode, bit [1:0] default_mode = MODE_OFF);
  policy_entry(0, 0, {96'h0, 32'h0A00_0000}, 24, 443, mode);
  policy_entry(1, 1, {32'h2001_0db8, 96'h0}, 64, 443, mode);
  reg_write("DEFAULT_MODE", 0, 32'(default_mode));
  reg_write("POLICY_COMMIT", 0, 32'h1);
endtask

task automatic setup(bit [1:0] mode = MODE_PROXY, bit [1:0] default_mode = MODE_OFF);
  apply_reset();
  wait_cycles(3);
  write_key("FLOW_KEY", TEST_FLOW_KEY);
  reg_write("FLOW_KEY_COMMIT", 0, 32'h1);
  command(OP_NOP, 0, 0);
  services(mode, default_mode);
  wait_idle(20);
endtask

// ------------------------------------------------------------------ handshakes

// full handshake, one data segment after the insert, then close
task automatic handshake(bit ip6, int vlans, int id, int segments = 1, bit close = 1);
  wt_client c = new(ip6, vlans, id);
  longint   start = cycle;
  c.data_segments = segments;
  void'(client_syn(c));
  while (!c.have_synack && cycle - start < 20000) @(posedge clk);
  if (!c.have_synack) begin
    tb_error($sformatf("client %0d got no SYN-ACK", id));
    return;
  end
  wait_cycles(300 + agent_delay);
  void'(send(c.data(300)));
  if (close) void'(send(c.fin()));
endtask

task automatic test_smoke();
  setup();
  handshake(0, 0, 1);
endtask

task automatic test_handshakes();
  setup();
  for (int v = 0; v <= 2; v++) begin
    handshake(0, v, 10 + v, 2);
    handshake(1, v, 20 + v, 2);
  end
endtask

// ------------------------------------------------------------------ model self-test

// the model's hashes against a plain SystemVerilog SipHash and the published vector
task automatic test_model();
  bytes_t message;
  bit [127:0] key;
  bit [511:0] packed_message = '0;
  for (int i = 0; i < 16; i++) key[8*i+:8] = 8'(i);
  for (int i = 0; i < 15; i++) begin
    message.push_back(8'(i));
    packed_message[8*i+:8] = 8'(i);
  end
  if (wt_dpi_siphash(key, packed_message, 15) != 64'ha129ca6149be45e5) begin
    tb_error($sformatf("OpenSSL SipHash vector %016x", wt_dpi_siphash(key, packed_message, 15)));
  end
  if (siphash_sv(key, message) != 64'ha129ca6149be45e5) begin
    tb_error($sformatf("SV SipHash vector %016x", siphash_sv(key, message)));
  end
  for (int n = 0; n < 200; n++) begin
    bit [287:0] flow;
    bytes_t bytes36;
    bit [63:0] digest;
    for (int i = 0; i < 9; i++) flow[32*i+:32] = next_random(32'hFFFF_FFFF) ^ (n << 20);
    for (int i = 0; i < 36; i++) bytes36.push_back(flow[287-8*i-:8]);
    digest = wt_model::digest_of(TEST_FLOW_KEY, flow);
    if (digest != siphash_sv(TEST_FLOW_KEY, bytes36)) tb_error("digest differs from SV SipHash");
    begin
      bytes_t cookie_message;
      bit [31:0] isn = next_random(32'hFFFF_FFFF);
      bit [9:0] field = 10'(n);
      bit [4:0] epoch = 5'(n);
      for (int i = 0; i < 8; i++) cookie_message.push_back(digest[8*i+:8]);
      for (int i = 0; i < 4; i++) cookie_message.push_back(isn[8*i+:8]);
      cookie_message.push_back(8'(epoch));
      cookie_message.push_back(field[7:0]);
      cookie_message.push_back(8'(field[9:8]));
      if (wt_model::cookie_mac(
              TEST_COOKIE_KEY, digest, isn, epoch, field
          ) != siphash_sv(
              TEST_COOKIE_KEY, cookie_message
          ) >> 42) begin
        tb_error("cookie MAC differs from SV SipHash");
      end
    end
  end
  // the metadata layout the model uses against the register header
  begin
    wt_meta_bits_t probe;
    probe = '0;
    probe.class_id = '1;
    if (meta_field(probe, "META_CLASS_SHIFT", 4) != 15) tb_error("metadata class position");
    probe = '0;
    probe.digest = '1;
    if (meta_field(probe, "META_DIGEST_SHIFT", 64) != 64'hFFFF_FFFF_FFFF_FFFF)
      tb_error("metadata digest position");
    probe = '0;
    probe.cookie_valid = 1;
    if (meta_field(probe, "META_COOKIE_VALID_SHIFT", 1) != 1)
      tb_error("metadata cookie_valid position");
    probe = '0;
    probe.monitor_drop = '1;
    if (meta_field(probe, "META_MONITOR_DROP_SHIFT", 3) != 7)
      tb_error("metadata monitor_drop position");
    probe = '0;
    probe.mss = '1;
    if (meta_field(probe, "META_MSS_SHIFT", 16) != 16'hFFFF) tb_error("metadata mss position");
    if ($bits(wt_meta_bits_t) != int'(wt_dpi_const("META_WIDTH"))) tb_error("metadata width");
  end

  // the specification's alternate-index example
  if (wt_model::alt_index(16'h1234, 12'd1) != 16'hDD2F) tb_error("alternate index example");
  if (wt_model::alt_index(wt_model::alt_index(16'h4321, 12'd77), 12'd77) != 16'h4321) begin
    tb_error("alternate index is not symmetric");
  end
  // packet builder against the model's parser
  begin
    wt_client c = new(1, 2, 5);
    wt_packet p = c.syn();
    bytes_t   data = p.to_bytes();
    wt_parsed parsed = parse_frame(data);
    if (!parsed.is_tcp || parsed.tcp_bad || parsed.malformed || !parsed.plain_syn() ||
        !parsed.mss_present || !parsed.ts_present || !parsed.ws_present || parsed.l4 != 62) begin
      tb_error("parser disagrees with the packet builder");
    end
  end
endtask

// ------------------------------------------------------------------ traffic makers

// a SYN from a spoofed source, nobody answers its SYN-ACK
function automatic wt_packet spoofed_syn(int id, bit ip6 = 0, int length = 64);
  wt_client c = new(ip6, 0, 100000 + id);
  wt_packet p;
  c.syn_options = opt_mss(16'd1400);
  c.syn_options = {c.syn_options, opt_nops(1), opt_ws(8'(id % 16))};
  p = c.syn();
  // pad or add payload to reach the length
  p.pad_to = length;
  if (length > 64) p.payload_length = length - 62;
  return p;
endfunction

function automatic wt_packet random_ack(int id, bit ip6 = 0);
  wt_client c = new(ip6, id % 3, 200000 + id);
  wt_packet p = c.packet(
      8'h10, next_random(32'hFFFF_FFFF), next_random(32'hFFFF_FFFF), id % 2 ? 0 : 40
  );
  return p;
endfunction

task automatic expect_counter_at_least(int k, longint minimum, string what);
  if (model.counters[k] < minimum) begin
    tb_error($sformatf(
             "%s: counter %0d is %0d, expected at least %0d", what, k, model.counters[k], minimum));
  end
endtask

// ------------------------------------------------------------------ pending table

task automatic test_pending();
  setup();
  agent_delay = 1500;
  for (int i = 0; i < 6; i++) begin
    wt_client c = new(i % 2, i % 3, 300 + i);
    c.data_segments = 2 + i;
    void'(client_syn(c, 3));
  end
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(4, 10, "segments after the ACK pass as PENDING");
endtask

// ------------------------------------------------------------------ line rate

task automatic test_syn_burst(int length);
  setup();
  for (int i = 0; i < 600; i++) void'(send(spoofed_syn(i, i % 2, length), 0));
  for (int i = 0; i < 4; i++) begin
    wt_client c = new(0, i % 3, 400 + i);
    void'(client_syn(c, 0));
  end
  for (int i = 600; i < 1200; i++) void'(send(spoofed_syn(i, i % 2, length), 0));
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(8, 1204, "every SYN answered");
endtask

task automatic test_synflood(bit backpressure);
  setup();
  if (backpressure) begin
    tx_ready_percent = 60;
    host_tx_pause_percent = 10;
    model.tx_drops_allowed = 1;
    reg_write("ARB_WEIGHT", 0, 32'd2);
    for (int i = 0; i < 150; i++) host_tx_send(60 + (i * 37) % 400);
  end
  for (int burst = 0; burst < 8; burst++) begin
    for (int i = 0; i < 400; i++) void'(send(spoofed_syn(burst * 1000 + i, i % 2, 64), 0));
    for (int i = 0; i < 3; i++) begin
      wt_client c = new(i % 2, i, 500 + 3 * burst + i);
      void'(client_syn(c, 0));
    end
  end
  wait_idle();
  model.finish(cycle);
  if (!backpressure && model.counters[9] != 0) tb_error("SYN-ACKs dropped with a ready sink");
  if (backpressure) expect_counter_at_least(9, 1, "transmit drops under backpressure");
endtask

// ------------------------------------------------------------------ floods and errors

task automatic test_ack_flood();
  setup();
  for (int i = 0; i < 800; i++) void'(send(random_ack(i, i % 2), 0));
  handshake(0, 1, 600);
  for (int i = 800; i < 1600; i++) void'(send(random_ack(i, i % 2), i % 5));
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(13, 1500, "flood dropped without a cookie");
endtask

task automatic test_checksums();
  setup(MODE_PROXY, MODE_OFF);
  for (int i = 0; i < 30; i++) begin
    wt_client c = new(i % 2, i % 3, 700 + i);
    wt_packet p = c.syn();
    p.bad_ip_csum = (i % 3 == 0) && !c.ip6;
    p.bad_tcp_csum = i % 3 == 1;
    p.mac_error = i % 3 == 2;
    void'(send(p, 1));
    // the same errors on off-mode traffic reach the host with their flags
    p = c.packet(8'h18, 32'h1000, 32'h2000, 30 + i);
    p.dst_port = 16'd8080;
    p.bad_ip_csum = i % 2 == 0 && !c.ip6;
    p.bad_tcp_csum = i % 4 == 1;
    p.mac_error = i % 5 == 2;
    void'(send(p, 0));
  end
  // a good handshake in the middle still completes
  handshake(1, 2, 750);
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(14, 25, "SYN-ACKs of bad SYNs discarded");
endtask

// every exception frame in every mode
task automatic exception_frames(int id);
  wt_client c = new(0, id % 3, 800 + id);
  wt_client c6 = new(1, id % 3, 850 + id);
  wt_packet p;
  p = c.syn();
  p.ip4_option_words = 2;
  void'(send(p, 1));
  p = c.packet(8'h10, 32'h10, 32'h20, 20);
  p.ip4_option_words = 10;
  void'(send(p, 1));
  p = c.syn();
  p.more_fragments = 1;
  void'(send(p, 1));
  p = c.packet(8'h18, 32'h10, 32'h20, 200);
  p.more_fragments = 1;
  void'(send(p, 1));
  p = c.packet(8'h02, 32'h10, 32'h20, 100);
  p.fragment_offset = 13'd185;
  void'(send(p, 1));
  p = c6.syn();
  p.use_ip6_ext = 1;
  p.ip6_ext = 8'd0;
  void'(send(p, 1));
  p = c6.packet(8'h10, 32'h10, 32'h20, 20);
  p.use_ip6_ext = 1;
  p.ip6_ext = 8'd60;
  void'(send(p, 1));
  p = c6.packet(8'h10, 32'h10, 32'h20, 20);
  p.use_ip6_ext = 1;
  p.ip6_ext = 8'd44;
  void'(send(p, 1));
  // not TCP at all
  p = c.packet(8'h00, 0, 0, 30);
  p.protocol = 8'd17;
  void'(send(p, 1));
  p = c.packet(8'h00, 0, 0, 30);
  p.not_ip = 1;
  void'(send(p, 1));
endtask

task automatic test_exceptions();
  setup();
  for (int mode = 0; mode < 4; mode++) begin
    services(2'(mode));
    wait_idle(20);
    for (int i = 0; i < 6; i++) exception_frames(10 * mode + i);
    wait_idle(100);
  end
  model.finish(cycle);
  expect_counter_at_least(10, 12, "exception SYNs dropped");
  expect_counter_at_least(2, 12, "exceptions forwarded as EXCEPTION");
endtask

// malformed TCP in proxy and monitor mode
task automatic test_malformed();
  setup();
  for (int mode = 1; mode < 3; mode++) begin
    services(2'(mode));
    wait_idle(20);
    for (int i = 0; i < 4; i++) begin
      wt_client c = new(i % 2, i % 3, 900 + 10 * mode + i);
      wt_packet p;
      p = c.syn();
      p.options = '{8'd2, 8'd1, 8'd1, 8'd1};
      void'(send(p, 1));
      p = c.syn();
      p.options = '{8'd1, 8'd1, 8'd8, 8'd12};
      void'(send(p, 1));
      p = c.syn();
      p.options = '{8'd2, 8'd3, 8'd5, 8'd1};
      void'(send(p, 1));
      p = c.packet(8'h10, 1, 2, 0);
      p.doff_override = 4;
      void'(send(p, 1));
      p = c.packet(8'h10, 1, 2, 0);
      p.doff_override = 15;
      void'(send(p, 1));
      p = c.packet(8'h03, 1, 2, 0);
      void'(send(p, 1));
      p = c.packet(8'h06, 1, 2, 0);
      void'(send(p, 1));
    end
    wait_idle(100);
  end
  model.finish(cycle);
  expect_counter_at_least(11, 10, "malformed frames dropped");
  expect_counter_at_least(28, 20, "monitor would drop");
endtask

// ------------------------------------------------------------------ lengths and latency

task automatic test_oversize();
  setup(MODE_PROXY, MODE_OFF);
  host_ready_percent = 40;
  model.host_drops_allowed = 1;
  wait_cycles(2);
  host_ready_low_last = cycle;
  for (int i = 0; i < 40; i++) begin
    wt_client c = new(i % 2, i % 3, 1000 + i);
    wt_packet p = c.packet(8'h18, 32'h1000 + i, 32'h2000, 200 + (i * 331) % 9000);
    p.dst_port = 16'd8080;
    void'(send(p, i % 4));
  end
  wait_idle();
  reg_write("MAX_FRAME_LEN", 0, 32'd9600);
  for (int i = 0; i < 20; i++) begin
    wt_client c = new(0, 0, 1100 + i);
    wt_packet p = c.packet(8'h18, 32'h1000 + i, 32'h2000, 8000 + 100 * i);
    p.dst_port = 16'd8080;
    void'(send(p, 0));
  end
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(25, 15, "frames cut at MAX_FRAME_LEN");
endtask

task automatic test_latency();
  setup(MODE_PROXY, MODE_OFF);
  for (int i = 0; i < 300; i++) begin
    wt_client c = new(i % 2, i % 3, 1200 + i);
    wt_packet p = c.packet(8'h18, 32'h1000 + i, 32'h2000, (i * 97) % 1400);
    p.dst_port = 16'd8080;
    void'(send(p, i % 3 == 0 ? 0 : i % 7));
  end
  handshake(0, 0, 1199);
  wait_idle();
  $display("latency: %0d beats checked, %0d to %0d cycles", latency_checked, latency_min,
           latency_max);
  if (latency_checked < 300 || latency_min != latency_max || latency_max > LATENCY_LIMIT) begin
    tb_error("forwarding latency is not constant or above the limit");
  end
endtask

// ------------------------------------------------------------------ sequence numbers and options

task automatic test_seq_wrap();
  setup();
  for (int i = 0; i < 6; i++) begin
    wt_client c = new(i % 2, i % 3, 1300 + i);
    c.isn = 32'hFFFF_FFFF - 32'(i);
    c.data_segments = 3;
    void'(client_syn(c, 1));
  end
  // ACK numbers of 0 check the cookie 0xFFFFFFFF
  for (int i = 0; i < 4; i++) begin
    wt_client c = new(0, 0, 1350 + i);
    void'(send(c.packet(8'h10, 32'h0, 32'h0, 0), 1));
  end
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(5, 6, "wrapped handshakes tagged");
endtask

task automatic test_straddle();
  setup();
  for (int i = 0; i < 16; i++) begin
    wt_client c = new(i % 2, 2, 1400 + i);
    bytes_t   o;
    // push the known options past the 64-byte boundary
    o = opt_nops(i % 8);
    if (i % 4 == 1) o = {o, opt_unknown(8'd30, 6)};
    o = {o, opt_mss(16'd1200 + 16'(i)), opt_sackp(), opt_ts(32'hA000 + i, 0), opt_ws(8'(i))};
    if (i % 3 == 0) o = {o, 8'd0, 8'd0};
    c.syn_options   = o;
    c.data_segments = 2;
    void'(client_syn(c, 2));
  end
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(8, 16, "SYNs with straddling options answered");
endtask

// ------------------------------------------------------------------ reset

// traffic on every input while the block is reset
task automatic reset_traffic(int round);
  for (int i = 0; i < 60; i++) begin
    wt_client c = new(i % 2, i % 3, 1500 + 100 * round + i);
    wt_packet p = (i % 3 == 0) ? c.syn() : c.packet(8'h18, 32'(i), 32'(i), 100 + (i * 211) % 3000);
    if (i % 3 != 0) p.dst_port = 16'd8080;
    void'(send(p, i % 2));
  end
  for (int i = 0; i < 10; i++) host_tx_send(300 + 97 * i);
  for (int i = 0; i < 12; i++) command(OP_INSERT, 12'(i + 1), 16'(i * 11));
  for (int i = 0; i < 8; i++) begin
    axil_request_t r;
    r.write = i % 2 == 0;
    r.address = wt_dpi_reg(r.write ? "TTL" : "ID", 0);
    r.data = 32'h1122 + i;
    r.strobe = 4'hF;
    r.id = axil_id;
    axil_id++;
    if (r.write) write_queue.push_back(r);
    else read_queue.push_back(r);
  end
endtask

// reset with a transfer open on one input, then accesses in the first cycle after it
task automatic reset_round(int round);
  bit [31:0] value;
  longint first;
  wt_client c = new(0, 0, 1990 + round);
  wt_frame_rec lost;
  axil_request_t id_read;
  longint start = cycle;

  host_tx_pause_percent = 20;
  reset_traffic(round);
  case (round)
    0: while (!(rx_current != null && rx_beat > 2) && cycle - start < 5000) @(posedge clk);
    1:
    while (!(host_tx_current != null && host_tx_beat > 1) && cycle - start < 5000) @(posedge clk);
    2: while (!cmd_tvalid && cycle - start < 5000) @(posedge clk);
    default: while (!(write_busy && (aw_done != w_done)) && cycle - start < 5000) @(posedge clk);
  endcase
  if (cycle - start >= 5000) tb_error($sformatf("reset round %0d found no open transfer", round));
  rst_n <= 1'b0;
  wait_cycles(1);
  clear_traffic();
  wait_cycles(8);

  // the first cycle after reset carries a frame, a host frame, a command and a register read
  first = cycle + 1;
  lost  = make_frame(c.syn());
  send_frame(lost, 0, first);
  host_tx_discard_next = host_tx_current == null;
  host_tx_hold_until   = first;
  host_tx_send(200);
  host_tx_send(130);
  cmd_hold_until = first;
  command(OP_NOP, 0, 0);
  axil_hold_until = first;
  id_read.write = 0;
  id_read.address = wt_dpi_reg("ID", 0);
  id_read.id = axil_id;
  axil_id++;
  axil_done[id_read.id] = 0;
  read_queue.push_back(id_read);
  rx_not_accepted = 0;
  rst_n <= 1'b1;
  model.reset(first);
  rx_beat_cycles.delete();
  while (!axil_done[id_read.id] && cycle < first + 100) @(posedge clk);
  if (!axil_done[id_read.id] || axil_read_data[id_read.id] != 32'(wt_dpi_const(
          "ID_RESET"
      )) || axil_response[id_read.id] != 0) begin
    tb_error("ID read in the first cycle after reset");
  end
  reg_read("TTL", 0, value);
  if (value != 32'(wt_dpi_const("TTL_RESET"))) tb_error("TTL did not return to its reset value");
  wait_idle(100);
  if (rx_not_accepted == 0) tb_error("the frame in the first cycle after reset was accepted");
  host_tx_pause_percent = 0;

  // normal work afterwards
  write_key("FLOW_KEY", TEST_FLOW_KEY);
  reg_write("FLOW_KEY_COMMIT", 0, 32'h1);
  command(OP_NOP, 0, 0);
  services(MODE_PROXY);
  for (int i = 0; i < 3; i++) handshake(i % 2, i, 1950 + 10 * round + i);
  wait_idle();
  check_counters();
endtask

task automatic test_reset();
  setup();
  for (int round = 0; round < 4; round++) reset_round(round);
endtask

// ------------------------------------------------------------------ epochs and keys

longint epoch_period = 0;
longint epoch_next_from = 0;
longint epoch_next_to = 0;

always @(posedge clk) begin
  if (epoch_period > 0 && rst_n && cycle == epoch_next_from) begin
    model.rollover(epoch_next_from, epoch_next_to);
    epoch_next_from += epoch_period;
    epoch_next_to += epoch_period;
  end
end

// one tick a cycle, and the first rollover located by polling EPOCH
task automatic calibrate_epoch(int length);
  bit [31:0] previous;
  bit [31:0] now;
  longint read_start;
  longint last_start;
  bit [1:0] response;
  reg_write("EPOCH_PRESCALE", 0, 32'd0);
  reg_write("EPOCH_LENGTH", 0, 32'(length));
  reg_read("EPOCH", 0, previous);
  last_start = cycle;
  for (int n = 0; n < 4 * length; n++) begin
    read_start = cycle;
    axil_read(wt_dpi_reg("EPOCH", 0), now, response);
    if (now != previous) begin
      if (5'(now) != 5'(previous + 1))
        tb_error($sformatf("EPOCH stepped from %0d to %0d", previous, now));
      model.rollover(last_start, cycle);
      epoch_period = length;
      epoch_next_from = last_start + length;
      epoch_next_to = cycle + length;
      return;
    end
    last_start = read_start;
  end
  tb_error("EPOCH never advanced");
endtask

task automatic wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

task automatic test_epoch();
  wt_client early;
  wt_client late;
  wt_client fresh;
  bit [31:0] status;
  setup();
  calibrate_epoch(4000);
  wait_until(epoch_next_to + 300);

  // new key and MSS table armed in mid-epoch, with traffic running
  for (int i = 0; i < 4; i++) handshake(i % 2, 0, 1700 + i);
  write_key("COOKIE_KEY", TEST_COOKIE_KEY);
  for (int i = 0; i < 8; i++) reg_write("MSS", i, 32'(1000 + 50 * i));
  reg_write("KEY_COMMIT", 0, 32'h3);
  reg_read("STATUS", 0, status);
  if (status[2:1] != 2'b11) tb_error($sformatf("STATUS %0x after KEY_COMMIT", status));

  // SYN-ACK just before the rollover, ACK after it
  clients_auto_ack = 0;
  early = new(0, 1, 1750);
  late = new(1, 0, 1751);
  wait_until(epoch_next_from - 250);
  void'(client_syn(early));
  void'(client_syn(late));
  wait_until(epoch_next_to + 100);
  reg_read("STATUS", 0, status);
  if (status[2:1] != 2'b00) tb_error($sformatf("STATUS %0x after the rollover", status));
  if (!early.have_synack || !late.have_synack) tb_error("no SYN-ACK before the rollover");
  void'(send(early.ack()));
  void'(send(early.data(100)));

  // after the new key is current a handshake still works
  fresh = new(0, 2, 1752);
  void'(client_syn(fresh));
  wait_cycles(300);
  if (fresh.have_synack) begin
    void'(send(fresh.ack()));
  end else begin
    tb_error("no SYN-ACK after the key change");
  end

  // two epochs late
  wait_until(epoch_next_to + epoch_period + 200);
  begin
    wt_frame_rec f = send(late.ack());
    wait_idle();
    model.finish(cycle);
    if (f.final_outcome == null || f.final_outcome.kind != KIND_DROP)
      tb_error("an ACK two epochs late was accepted");
  end
  clients_auto_ack = 1;
  expect_counter_at_least(5, 2, "ACKs across the rollover tagged");
endtask

// ------------------------------------------------------------------ policy

task automatic test_policy_change();
  setup();
  policy_entry(2, 0, {96'h0, 32'h0A00_0000}, 8, 80, MODE_PROXY);
  reg_write("POLICY_COMMIT", 0, 32'h1);
  for (int phase = 0; phase < 4; phase++) begin
    for (int i = 0; i < 200; i++) begin
      wt_packet p = (i % 2 == 0) ? spoofed_syn(
          phase * 1000 + i, 0, 64
      ) : random_ack(
          phase * 1000 + i, 0
      );
      if (i % 4 < 2) p.dst_port = 16'd80;
      void'(send(p, i % 3));
    end
    // the change lands while these frames are in flight
    wait_cycles(200);
    policy_entry(2, 0, {96'h0, 32'h0A00_0000}, 8, 80, 2'(phase % 2 == 0 ? MODE_OFF : MODE_MONITOR));
    policy_entry(0, 0, {96'h0, 32'h0A00_0000}, 24, -1,
                 2'(phase % 2 == 0 ? MODE_MONITOR : MODE_PROXY));
    reg_write("POLICY_COMMIT", 0, 32'h1);
    wait_idle(50);
  end
endtask

// window phase found with one SYN and probes: the entry engages at once and
// disengages at the end of the first window without SYNs
task automatic calibrate_rate(int window);
  wt_client probe_client = new(0, 0, 1800, 16'd9);
  longint   last_drop = -1;
  longint   first_pass = -1;
  policy_entry(3, 0, {96'h0, 32'h0A00_0000}, 24, 9, MODE_THRESHOLD, 32'd0, 32'd0);
  reg_write("RATE_WINDOW", 0, 32'(window));
  reg_write("POLICY_COMMIT", 0, 32'h1);
  foreach (model.meters[m]) model.meters[m].phase_unknown = 1;
  wait_idle(20);
  void'(send(probe_client.syn()));
  for (int i = 0; i < 3 * window / 8; i++) begin
    wt_packet p = probe_client.packet(8'h10, 32'(i), 32'(i), 0);
    void'(send(p, 7));
  end
  wait_idle(50);
  model.finish(cycle);
  foreach (model.frames[i]) begin
    wt_frame_rec f = model.frames[i];
    if (f.parsed.dst_port != 16'd9 || f.parsed.syn()) continue;
    if (f.seen == SEEN_NONE) last_drop = f.start_cycle;
    else if (first_pass < 0 && last_drop >= 0) first_pass = f.start_cycle;
  end
  if (last_drop < 0 || first_pass < 0) begin
    tb_error("rate window could not be located");
    return;
  end
  model.meters.delete();
  begin
    wt_meter early = new(last_drop + 1, window);
    wt_meter late = new(first_pass, window);
    model.meters.push_back(early);
    model.meters.push_back(late);
  end
endtask

task automatic test_threshold(bit grace);
  wt_client inflight[$];
  setup();
  calibrate_rate(3000);
  if (grace) reg_write("GRACE_CYCLES", 0, 32'd1500);
  policy_entry(4, 0, {96'h0, 32'h0A00_0000}, 16, 443, MODE_THRESHOLD, 32'd40, 32'd10);
  reg_write("POLICY_COMMIT", 0, 32'h1);

  // clients established while idle, not inserted
  agent_enabled = 0;
  for (int i = 0; i < 4; i++) begin
    wt_client c = new(0, 0, 1900 + i);
    c.dst_addr = ip4(10, 0, 9, 1);
    c.data_segments = 0;
    void'(client_syn(c, 2));
    inflight.push_back(c);
  end
  wait_idle(50);
  agent_enabled = 1;

  // flood engages the entry
  for (int i = 0; i < 600; i++) begin
    wt_packet p = spoofed_syn(5000 + i, 0, 64);
    p.dst_addr = ip4(10, 0, 9, 2);
    void'(send(p, 9));
    if (i % 100 == 50) begin
      wt_client c = new(0, 1, 1950 + i);
      c.dst_addr = ip4(10, 0, 9, 3);
      void'(client_syn(c, 0));
      void'(send(inflight[i/200].data(200)));
    end
  end

  // the last SYN-ACK before disengaging is answered after the entry goes idle
  while (rx_queue.size() > 0 || rx_next != null) @(posedge clk);
  wait_cycles(400);
  clients_auto_ack = 0;
  begin
    wt_client last = new(0, 0, 1999);
    last.dst_addr = ip4(10, 0, 9, 4);
    void'(client_syn(last));
    wait_idle(50);
    wait_cycles(2 * 3000 + 500);
    if (!last.have_synack) tb_error("no SYN-ACK while engaged");
    else void'(send(last.ack()));
  end
  clients_auto_ack = 1;

  // a SYN after the quiet windows finds the entry idle and reaches the host
  begin
    wt_client after = new(0, 0, 1998);
    wt_frame_rec f;
    after.dst_addr = ip4(10, 0, 9, 5);
    f = client_syn(after);
    wait_idle();
    model.finish(cycle);
    if (f.final_outcome == null || f.final_outcome.kind != KIND_FORWARD) begin
      tb_error("the threshold entry did not disengage");
    end
  end
  if (grace) expect_counter_at_least(6, 1, "frames forwarded in the grace period");
endtask

task automatic test_monitor();
  setup(MODE_MONITOR);
  for (int i = 0; i < 500; i++) void'(send(spoofed_syn(i, i % 2, 64), 0));
  for (int i = 0; i < 300; i++) void'(send(random_ack(i, i % 2), 0));
  for (int i = 0; i < 4; i++) exception_frames(i);
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(27, 500, "monitor would answer");
  if (model.counters[8] != 0) tb_error("SYN-ACK sent in monitor mode");
endtask

task automatic test_flow_key();
  bit [31:0] count;
  setup();
  for (int i = 0; i < 3; i++) handshake(i % 2, 0, 2000 + i, 1, 0);
  wait_idle();
  reg_read("FILTER_COUNT", 0, count);
  if (count != 3) tb_error($sformatf("FILTER_COUNT %0d before the key change", count));

  // refused while proxied
  write_key("FLOW_KEY", ~TEST_FLOW_KEY);
  reg_write("FLOW_KEY_COMMIT", 0, 32'h1, 1);
  services(MODE_OFF);
  wait_idle(20);
  reg_write("FLOW_KEY_COMMIT", 0, 32'h1);
  command(OP_NOP, 0, 0);
  wait_idle(50);
  reg_read("FILTER_COUNT", 0, count);
  if (count != 0) tb_error($sformatf("FILTER_COUNT %0d after the key change", count));

  // inserts under the new key, then proxy again
  for (int i = 0; i < 20; i++) command(OP_INSERT, 12'(i + 1), 16'(i * 977));
  command(OP_DELETE, 12'd3, 16'(2 * 977));
  command(OP_DELETE, 12'd3, 16'(2 * 977));
  command(OP_INSERT, 12'd0, 16'd5);
  services(MODE_PROXY);
  for (int i = 0; i < 3; i++) handshake(i % 2, 1, 2010 + i);
endtask

task automatic test_reconnect();
  setup();
  for (int i = 0; i < 4; i++) begin
    wt_client c = new(i % 2, i % 3, 2100 + i);
    void'(client_syn(c));
    wait_cycles(600);
    // same ports again while the old flow is still inserted
    c.isn = c.isn + 32'h0100_0000;
    c.have_synack = 0;
    void'(client_syn(c));
    wait_cycles(600);
  end
  wait_idle();
  model.finish(cycle);
  expect_counter_at_least(3, 8, "reconnect ACKs hit the filter");
endtask

// a later segment of a flow lands at every offset around its insert
task automatic test_insert_race();
  setup();
  agent_delay = 30;
  clients_auto_ack = 0;
  for (int offset = -40; offset <= 80; offset += 2) begin
    wt_client c = new(offset % 2 != 0, 0, 2300 + offset);
    longint ack_start;
    wt_frame_rec f;
    void'(client_syn(c));
    wait_cycles(200);
    if (!c.have_synack) begin
      tb_error("no SYN-ACK");
      continue;
    end
    ack_start = cycle + 5;
    void'(send(c.ack(), 0, ack_start));
    void'(c.data(100));
    // the TAGGED ACK reaches the agent at ack_start + D, its insert goes out agent_delay later
    void'(send(c.data(200), 0, ack_start + FWD_LATENCY + agent_delay + offset));
    wait_cycles(400);
  end
  clients_auto_ack = 1;
  wait_idle();
  model.finish(cycle);
  if (model.counters[13] != 0) tb_error("a segment racing its insert was dropped");
endtask

// segments of inserted flows keep hitting while relocation chains move them
task automatic test_relocation();
  wt_client flows[$];
  setup();
  for (int n = 0; n < 12; n++) begin
    wt_client c = new(n % 2, n % 3, 2500 + n);
    bit [63:0] digest;
    wt_parsed p;
    bytes_t data;
    data = c.packet(8'h10, 1, 1, 0).to_bytes();
    p = parse_frame(data);
    digest = wt_model::digest_of(TEST_FLOW_KEY, p.flow_message());
    c.isn = {wt_model::fp_of(digest), 4'h0, wt_model::index_of(digest)};
    command(OP_INSERT, wt_model::fp_of(digest), wt_model::index_of(digest));
    flows.push_back(c);
  end
  wait_idle(50);
  for (int n = 0; n < flows.size(); n++) begin
    wt_client c = flows[n];
    bit [11:0] fp = c.isn[31:20];
    bit [15:0] index = c.isn[15:0];
    bit [11:0] filler = fp ^ 12'h5A5;
    // fill both buckets of a filler pair that shares the flow's primary bucket
    for (int i = 0; i < 10 + n % 4; i++) command(OP_INSERT, filler, index);
    if (n % 3 == 2) command(OP_DELETE, fp, index);
    for (int i = 0; i < 40; i++) begin
      wt_packet p = c.packet(8'h10, 32'(i), 32'(i), 0);
      void'(send(p, 2));
    end
    if (n % 3 == 2) command(OP_INSERT, fp, index);
    wait_idle(50);
  end
  model.finish(cycle);
  expect_counter_at_least(3, 300, "inserted flows hit during relocation");
endtask

// frames built by Scapy, in every mode
task automatic test_cases();
  int file;
  string line;
  int count = 0;
  wt_frame_rec cases[$];
  string path = "dv/tests/cases/frames.txt";
  void'($value$plusargs("cases=%s", path));
  file = $fopen(path, "r");
  if (file == 0) begin
    tb_error($sformatf("%s not found", path));
    finish_test();
  end
  while ($fgets(
      line, file
  )) begin
    string name;
    int mac_error;
    string hex;
    wt_frame_rec f;
    if (line.len() < 4 || line[0] == "#") continue;
    if ($sscanf(line, "%s %d %s", name, mac_error, hex) != 3) continue;
    f = new();
    for (int i = 0; i + 1 < hex.len(); i += 2) f.data.push_back(8'(hex.substr(i, i + 1).atohex()));
    f.mac_error = mac_error != 0;
    cases.push_back(f);
    count++;
  end
  $fclose(file);
  if (count < 10) tb_error($sformatf("only %0d cases read", count));
  setup();
  for (int mode = 0; mode < 4; mode++) begin
    services(2'(mode), 2'(mode));
    wait_idle(20);
    foreach (cases[i]) begin
      wt_frame_rec f = new();
      f.data = cases[i].data;
      f.mac_error = cases[i].mac_error;
      f.serial = serial_counter++;
      put16(f.data, 6, CLIENT_MAC_PREFIX);
      put32(f.data, 8, f.serial);
      send_frame(f, i % 2);
    end
    wait_idle(100);
  end
endtask

// ------------------------------------------------------------------ selection

task automatic run_test(string name);
  case (name)
    "model": test_model();
    "smoke": test_smoke();
    "handshakes": test_handshakes();
    "pending": test_pending();
    "syn_burst_64": test_syn_burst(64);
    "syn_burst_65": test_syn_burst(65);
    "synflood_ready": test_synflood(0);
    "synflood_backpressure": test_synflood(1);
    "ack_flood": test_ack_flood();
    "checksums": test_checksums();
    "exceptions": test_exceptions();
    "malformed": test_malformed();
    "oversize": test_oversize();
    "latency": test_latency();
    "seq_wrap": test_seq_wrap();
    "straddle": test_straddle();
    "reset": test_reset();
    "epoch": test_epoch();
    "policy_change": test_policy_change();
    "threshold": test_threshold(0);
    "threshold_grace": test_threshold(1);
    "monitor": test_monitor();
    "flow_key": test_flow_key();
    "reconnect": test_reconnect();
    "insert_race": test_insert_race();
    "cases": test_cases();
    "relocation": test_relocation();
    "measure_fill_fp": test_measure_fill_fp();
    "measure_flood": test_measure_flood();
    "registers": test_register_map();
    "counters": test_counter_table();
    "soak": test_soak();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask

initial begin
  string pcap_path;
  if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
  foreach (test_name[i]) seed = seed * 31 + int'(test_name[i]);
  if ($value$plusargs("pcap=%s", pcap_path)) begin
    if (wt_dpi_pcap_open(pcap_path) != 0) tb_error($sformatf("cannot open %s", pcap_path));
    sidecar   = $fopen({pcap_path, ".txt"}, "w");
    pcap_open = 1;
  end
  run_test(test_name);
  if (test_name != "model") begin
    wait_idle();
    check_counters();
  end
  finish_test();
end
