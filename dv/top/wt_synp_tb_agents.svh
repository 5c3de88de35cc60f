// Device models around the DUT

int unsigned seed = 1;
int serial_counter = 0;
longint last_activity = 0;

function automatic int unsigned next_random(int unsigned range);
  seed = seed * 32'd1103515245 + 32'd12345;
  return (range == 0) ? 0 : ((seed >> 8) % range);
endfunction

// ------------------------------------------------------------------ MAC RX

wt_frame_rec rx_queue[$];
int rx_gap_queue[$];
longint rx_earliest_queue[$];
longint rx_earliest;
wt_frame_rec rx_current;
wt_frame_rec rx_next;
int rx_beat;
int rx_gap;
bit rx_start_driven;
bit rx_prev_idle_or_last = 1'b1;
bit rx_prev_reset_high = 1'b0;
bit rx_current_accepted;
longint rx_beat_cycles[int][$];
int rx_not_accepted;

function automatic wt_frame_rec make_frame(wt_packet p);
  wt_frame_rec f = new();
  p.serial = serial_counter++;
  f.serial = p.serial;
  f.data = p.to_bytes();
  f.mac_error = p.mac_error;
  return f;
endfunction

// a frame starts after its gap and never before cycle earliest
function automatic void send_frame(wt_frame_rec f, int gap = 0, longint earliest = 0);
  rx_queue.push_back(f);
  rx_gap_queue.push_back(gap);
  rx_earliest_queue.push_back(earliest);
endfunction

function automatic wt_frame_rec send(wt_packet p, int gap = 0, longint earliest = 0);
  wt_frame_rec f = make_frame(p);
  send_frame(f, gap, earliest);
  return f;
endfunction

always @(posedge clk) begin
  // what the DUT samples on this edge
  if (mac_rx_tvalid) begin
    last_activity = cycle;
    if (rx_start_driven) begin
      rx_current_accepted = rst_n && rx_prev_reset_high && rx_prev_idle_or_last;
      if (rx_current_accepted) begin
        rx_current.start_cycle = cycle;
        model.frame_accepted(rx_current);
        rx_beat_cycles[rx_current.serial] = {};
      end else begin
        rx_not_accepted++;
      end
    end
    if (rx_current_accepted && !rst_n) rx_current_accepted = 0;
    if (rx_current_accepted) rx_beat_cycles[rx_current.serial].push_back(cycle);
  end
  rx_prev_idle_or_last = !mac_rx_tvalid || mac_rx_tlast;
  rx_prev_reset_high   = rst_n;

  // next beat
  if (mac_rx_tvalid && mac_rx_tlast) rx_current = null;
  if (rx_current == null && rx_next == null && rx_queue.size() > 0) begin
    rx_next = rx_queue.pop_front();
    rx_gap = rx_gap_queue.pop_front();
    rx_earliest = rx_earliest_queue.pop_front();
  end
  if (rx_current == null && rx_next != null) begin
    if (rx_gap > 0) begin
      rx_gap--;
    end else if (cycle + 1 < rx_earliest) begin
      rx_gap--;
    end else begin
      rx_current = rx_next;
      rx_next = null;
      rx_beat = 0;
    end
  end
  if (rx_current != null) begin
    automatic logic [DATA_W-1:0] data = '0;
    automatic logic [KEEP_W-1:0] keep = '0;
    automatic int base = 64 * rx_beat;
    automatic int total = rx_current.data.size();
    for (int i = 0; i < 64 && base + i < total; i++) begin
      data[8*i+:8] = rx_current.data[base+i];
      keep[i] = 1'b1;
    end
    mac_rx_tvalid <= 1'b1;
    mac_rx_tdata <= data;
    mac_rx_tkeep <= keep;
    mac_rx_tlast <= base + 64 >= total;
    mac_rx_tuser <= (base + 64 >= total) ? rx_current.mac_error : 1'b0;
    rx_start_driven <= rx_beat == 0;
    rx_beat++;
  end else begin
    mac_rx_tvalid <= 1'b0;
    mac_rx_tdata <= '0;
    mac_rx_tkeep <= '0;
    mac_rx_tlast <= 1'b0;
    mac_rx_tuser <= 1'b0;
    rx_start_driven <= 1'b0;
  end
end

// ------------------------------------------------------------------ Host RX sink

int host_ready_percent = 100;
longint host_ready_low_last = -1;
bytes_t host_bytes;
longint host_beat_cycles[$];
int latency_min = 1 << 30;
int latency_max = 0;
int latency_checked = 0;
int host_frames = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    host_bytes = {};
    host_beat_cycles = {};
  end else if (host_rx_tvalid && host_rx_tready) begin
    automatic bit gap = 0;
    last_activity = cycle;
    for (int i = 0; i < KEEP_W; i++) begin
      if (host_rx_tkeep[i]) begin
        if (gap) tb_error("Host RX tkeep is not contiguous");
        host_bytes.push_back(host_rx_tdata[8*i+:8]);
      end else begin
        gap = 1;
      end
    end
    if (!host_rx_tlast && host_rx_tkeep != '1) tb_error("Host RX beat before TLAST is not full");
    host_beat_cycles.push_back(cycle);
    if (host_rx_tlast) begin
      host_frame_done(host_bytes, host_rx_tuser, host_beat_cycles);
      host_bytes = {};
      host_beat_cycles = {};
    end
  end
  if (!host_rx_tready) host_ready_low_last = cycle;
  host_rx_tready <= next_random(100) < host_ready_percent;
end

function automatic int frame_serial(const ref bytes_t data, input int at);
  if (data.size() < at + 4) return -1;
  return int'(get32(data, at));
endfunction

function automatic void host_frame_done(bytes_t data, bit [META_W-1:0] meta, longint beats[$]);
  int serial;
  host_frames++;
  serial = (data.size() >= 12 && get16(data, 6) == CLIENT_MAC_PREFIX) ? frame_serial(data, 8) : -1;
  if (serial < 0 || !rx_beat_cycles.exists(serial)) begin
    tb_error($sformatf("Host RX frame not from MAC RX: %s", hex_bytes(data)));
    return;
  end

  // fixed latency while the sink has been ready
  foreach (beats[b]) begin
    if (b < rx_beat_cycles[serial].size()) begin
      int latency = int'(beats[b] - rx_beat_cycles[serial][b]);
      if (host_ready_low_last < 0) begin
        latency_checked++;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency != FWD_LATENCY) begin
          tb_error($sformatf(
                   "frame %0d beat %0d left after %0d cycles, expected %0d",
                   serial,
                   b,
                   latency,
                   FWD_LATENCY
                   ));
        end
      end else if (latency < FWD_LATENCY) begin
        tb_error($sformatf("frame %0d beat %0d left early, after %0d cycles", serial, b, latency));
      end
    end
  end

  // no SYN in front of an engaged service reaches the host
  begin
    wt_parsed p = parse_frame(data);
    bit [3:0] class_id = meta_field(meta, "META_CLASS_SHIFT", 4);
    if ((p.syn() && p.is_tcp || p.possible_syn) &&
        !(class_id inside {CLASS_PASS, CLASS_MONITOR})) begin
      tb_error($sformatf("SYN frame %0d reached the host as class %0d", serial, class_id));
    end
  end

  model.seen_on_host(serial, data, meta, cycle);
  agent_host_frame(serial, data, meta);
endfunction

function automatic longint unsigned meta_field(bit [META_W-1:0] meta, string name, int width);
  int shift = int'(wt_dpi_const(name));
  return longint'((meta >> shift) & ((META_W'(1) << width) - 1));
endfunction

// ------------------------------------------------------------------ MAC TX sink

int tx_ready_percent = 100;
bytes_t tx_bytes;
wt_frame_rec host_tx_expected[$];
int synacks_seen = 0;
int host_tx_seen = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    tx_bytes = {};
  end else if (mac_tx_tvalid && mac_tx_tready) begin
    automatic bit gap = 0;
    last_activity = cycle;
    for (int i = 0; i < KEEP_W; i++) begin
      if (mac_tx_tkeep[i]) begin
        if (gap) tb_error("MAC TX tkeep is not contiguous");
        tx_bytes.push_back(mac_tx_tdata[8*i+:8]);
      end else begin
        gap = 1;
      end
    end

    // beats are packed
    if (!mac_tx_tlast && mac_tx_tkeep != '1) begin
      tb_error($sformatf(
               "MAC TX beat before TLAST is not full at cycle %0d, tkeep %016x", cycle, mac_tx_tkeep
               ));
    end
    if (mac_tx_tlast && !mac_tx_tkeep[0]) begin
      tb_error($sformatf("MAC TX TLAST beat keeps no byte 0 at cycle %0d", cycle));
    end
    if (mac_tx_tlast) begin
      tx_frame_done(tx_bytes);
      tx_bytes = {};
    end
  end
  mac_tx_tready <= next_random(100) < tx_ready_percent;
end

function automatic void tx_frame_done(bytes_t data);
  bit [47:0] source = {get16(data, 6), get32(data, 8)};
  if (source == NIC_MAC) begin
    int serial = frame_serial(data, 2);
    synacks_seen++;
    model.seen_synack(serial, data, cycle);
    dump_synack(serial, data);
    client_synack(serial, data);
  end else begin
    wt_frame_rec expected;
    host_tx_seen++;
    if (host_tx_expected.size() == 0) begin
      int serial = frame_serial(data, 8);
      tb_error($sformatf(
               "unexpected MAC TX frame %0d at cycle %0d, Host TX beats %0d to %0d, reset from %0d to %0d: %s",
               serial,
               cycle,
               host_tx_first_beat.exists(serial) ? host_tx_first_beat[serial] : -1,
               host_tx_last_beat.exists(serial) ? host_tx_last_beat[serial] : -1,
               reset_asserted,
               reset_released,
               hex_bytes(data)
               ));
      return;
    end
    expected = host_tx_expected.pop_front();
    if (data != expected.data) begin
      tb_error($sformatf(
               "host TX frame %0d changed on the way: %s", expected.serial, hex_bytes(data)));
    end
  end
endfunction

// SYN and SYN-ACK pairs for the offline check
int pcap_open = 0;
int sidecar = 0;

function automatic void dump_synack(int serial, bytes_t synack);
  wt_frame_rec f;
  if (!model.by_serial.exists(serial)) return;
  f = model.by_serial[serial];
  if (pcap_open == 0 || f.final_outcome == null) return;
  void'(pcap_write(f.data, int'(cycle)));
  void'(pcap_write(synack, int'(cycle)));
  $fdisplay(sidecar, "%0d %032x %032x %0d %0d %0d %0d %0d %0d", serial,
            model.flow_key_values[model.flow_key_values.size()-1], f.final_outcome.cookie_key,
            f.final_outcome.epoch, model.ttl, model.hop_limit, model.window, model.adv_wscale,
            model.adv_mss);
endfunction

// ------------------------------------------------------------------ Host TX source

wt_frame_rec host_tx_queue[$];
wt_frame_rec host_tx_current;
int host_tx_beat;
int host_tx_pause_percent = 0;
bit host_tx_discard_next = 1;
longint host_tx_hold_until = 0;

function automatic void host_tx_send(int length);
  wt_frame_rec f = new();
  f.serial = serial_counter++;
  for (int i = 0; i < 6; i++) f.data.push_back(8'hFF);
  f.data.push_back(HOST_TX_MAC_PREFIX[15:8]);
  f.data.push_back(HOST_TX_MAC_PREFIX[7:0]);
  for (int i = 0; i < 4; i++) f.data.push_back(8'(f.serial >> (24 - 8 * i)));
  f.data.push_back(8'h08);
  f.data.push_back(8'h00);
  while (f.data.size() < length) f.data.push_back(8'(f.data.size() + f.serial));
  host_tx_queue.push_back(f);
  // the input drops everything up to its first TLAST after reset
  if (host_tx_discard_next) host_tx_discard_next = 0;
  else host_tx_expected.push_back(f);
endfunction

// first and last accepted beat of each Host TX frame, and reset edges, for reports
longint host_tx_first_beat[int];
longint host_tx_last_beat[int];
longint reset_asserted = -1;
longint reset_released = -1;

always @(posedge clk) begin
  if (host_tx_tvalid && host_tx_tready && rst_n) begin
    last_activity = cycle;
    if (host_tx_beat == 0) host_tx_first_beat[host_tx_current.serial] = cycle;
    host_tx_beat++;
    if (host_tx_tlast) begin
      host_tx_last_beat[host_tx_current.serial] = cycle;
      host_tx_current = null;
    end
  end
  if (host_tx_current == null && host_tx_queue.size() > 0 && cycle + 1 >= host_tx_hold_until) begin
    host_tx_current = host_tx_queue.pop_front();
    host_tx_beat = 0;
  end
  if (host_tx_current != null && !(host_tx_tvalid && !host_tx_tready) && next_random(
          100
      ) < host_tx_pause_percent) begin
    host_tx_tvalid <= 1'b0;
  end else if (host_tx_current != null) begin
    automatic logic [DATA_W-1:0] data = '0;
    automatic logic [KEEP_W-1:0] keep = '0;
    automatic int base = 64 * host_tx_beat;
    for (int i = 0; i < 64 && base + i < host_tx_current.data.size(); i++) begin
      data[8*i+:8] = host_tx_current.data[base+i];
      keep[i] = 1'b1;
    end
    host_tx_tvalid <= 1'b1;
    host_tx_tdata  <= data;
    host_tx_tkeep  <= keep;
    host_tx_tlast  <= base + 64 >= host_tx_current.data.size();
  end else begin
    host_tx_tvalid <= 1'b0;
  end
end

// ------------------------------------------------------------------ commands

longint unsigned cmd_queue[$];
int cmd_tag = 0;
int cpl_ready_percent = 100;
int cmds_accepted = 0;
longint cmd_hold_until = 0;
int cpls_seen = 0;

function automatic void command(int opcode, bit [11:0] fp, bit [15:0] index);
  cmd_queue.push_back(wt_dpi_command(opcode, cmd_tag, int'(fp), int'(index)));
  cmd_tag = (cmd_tag + 1) % 65536;
endfunction

always @(posedge clk) begin
  if (cmd_tvalid && cmd_tready && rst_n) begin
    automatic bit [63:0] word = cmd_tdata;
    automatic bit bad = word[59:48] != 0 || word[31:28] != 0;
    last_activity = cycle;
    cmds_accepted++;
    void'(model.add_command(
        int'(word[63:60]), int'(word[47:32]), word[27:16], word[15:0], bad, 0, cycle
    ));
    void'(cmd_queue.pop_front());
  end
  if (cpl_tvalid && cpl_tready && rst_n) begin
    last_activity = cycle;
    cpls_seen++;
    model.complete_command(cycle, cpl_tdata);
  end
  if (cmd_queue.size() > 0 && cycle + 1 >= cmd_hold_until) begin
    cmd_tvalid <= 1'b1;
    cmd_tdata  <= cmd_queue[0];
  end else begin
    cmd_tvalid <= 1'b0;
  end
  cpl_tready <= next_random(100) < cpl_ready_percent;
end

// ------------------------------------------------------------------ AXI4-Lite

typedef struct {
  bit write;
  int address;
  bit [31:0] data;
  bit [3:0] strobe;
  int id;
} axil_request_t;

axil_request_t write_queue[$];
axil_request_t read_queue[$];
axil_request_t write_active;
axil_request_t read_active;
bit write_busy;
bit read_busy;
bit aw_done;
bit w_done;
int aw_delay;
int w_delay;
longint write_accepted;
int axil_id = 0;
bit [31:0] axil_read_data[int];
bit [1:0] axil_response[int];
bit axil_done[int];
bit axil_skew = 1'b1;
longint axil_hold_until = 0;
// the next write goes out once address and data are taken, without waiting for the response
bit axil_pipelined = 0;
axil_request_t write_waiting[$];
longint write_waiting_accepted[$];

// Register transfers of the tests wait in a class task. A module task would be inlined
// at each of its call sites into the test coroutine, which then takes most of the build.
class wt_axil_client;
  virtual wt_tb_clock_if clock;
  axil_request_t posted[$];
  bit done[int];
  bit [1:0] response[int];
  bit [31:0] read_data[int];
  int next_id = 1 << 30;

  function new(virtual wt_tb_clock_if source);
    clock = source;
  endfunction

  task automatic transfer(bit write, int address, bit [31:0] data, bit [3:0] strobe,
                          output bit [31:0] value, output bit [1:0] answer);
    axil_request_t r;
    int waited = 0;
    r.write = write;
    r.address = address;
    r.data = data;
    r.strobe = strobe;
    r.id = next_id++;
    done[r.id] = 0;
    posted.push_back(r);
    while (!done[r.id]) begin
      @(posedge clock.clk);
      waited++;
      if (waited > 2001) begin
        tb_error($sformatf("register %s %03x hangs", write ? "write to" : "read of", address));
        break;
      end
    end
    value  = read_data.exists(r.id) ? read_data[r.id] : 32'hDEAD_BEEF;
    answer = response.exists(r.id) ? response[r.id] : 2'b11;
    done.delete(r.id);
    response.delete(r.id);
    read_data.delete(r.id);
  endtask

  task automatic write_named(string name, int n, bit [31:0] data, bit expect_error,
                             bit [3:0] strobe);
    bit [31:0] unused;
    bit [ 1:0] answer;
    transfer(1, wt_dpi_reg(name, n), data, strobe, unused, answer);
    if (answer != (expect_error ? 2'b10 : 2'b00)) begin
      tb_error($sformatf("write of %s(%0d) answered %0d", name, n, answer));
    end
  endtask

  task automatic read_named(string name, int n, output bit [31:0] data);
    bit [1:0] answer;
    transfer(0, wt_dpi_reg(name, n), 32'h0, 4'h0, data, answer);
    if (answer != 2'b00) tb_error($sformatf("read of %s(%0d) answered %0d", name, n, answer));
  endtask
endclass

wt_axil_client axil = new(clock_if);

// a request is done, and a class waiter sees it
function automatic void axil_complete(int id);
  axil_done[id] = 1;
  if (axil.done.exists(id)) begin
    axil.done[id] = 1;
    if (axil_response.exists(id)) axil.response[id] = axil_response[id];
    if (axil_read_data.exists(id)) axil.read_data[id] = axil_read_data[id];
  end
endfunction

always @(posedge clk) begin
  // requests of class waiters join the queues
  while (axil.posted.size() > 0) begin
    automatic axil_request_t r = axil.posted.pop_front();
    axil_done[r.id] = 0;
    if (r.write) write_queue.push_back(r);
    else read_queue.push_back(r);
  end

  if (!rst_n) begin
    // requests in flight are lost
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    if (write_busy) axil_complete(write_active.id);
    if (read_busy) axil_complete(read_active.id);
    write_busy = 0;
    read_busy  = 0;
    // a read held for the first cycle after reset goes out on the releasing edge
    if (read_queue.size() > 0 && cycle + 1 == axil_hold_until) begin
      read_active = read_queue.pop_front();
      read_busy   = 1;
      s_axil_arvalid <= 1'b1;
      s_axil_araddr  <= AXIL_ADDR_W'(read_active.address);
    end
  end else begin
    // write channels
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      write_accepted = cycle;
      s_axil_awvalid <= 1'b0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      if (cycle > write_accepted || !aw_done) write_accepted = cycle;
      s_axil_wvalid <= 1'b0;
    end
    if (s_axil_bvalid && s_axil_bready && write_waiting.size() > 0) begin
      automatic axil_request_t answered = write_waiting.pop_front();
      automatic longint answered_accepted = write_waiting_accepted.pop_front();
      axil_response[answered.id] = s_axil_bresp;
      axil_complete(answered.id);
      model.write_register(answered.address, answered.data, answered_accepted, cycle,
                           s_axil_bresp, answered.strobe);
    end else if (s_axil_bvalid && s_axil_bready) begin
      if (!write_busy || !aw_done || !w_done) begin
        tb_error("write response without a complete write");
      end else begin
        axil_response[write_active.id] = s_axil_bresp;
        axil_complete(write_active.id);
        model.write_register(write_active.address, write_active.data, write_accepted, cycle,
                             s_axil_bresp, write_active.strobe);
        write_busy = 0;
      end
    end
    if (axil_pipelined && write_busy && aw_done && w_done) begin
      write_waiting.push_back(write_active);
      write_waiting_accepted.push_back(write_accepted);
      write_busy = 0;
    end
    if (!write_busy && write_queue.size() > 0 && cycle + 1 >= axil_hold_until) begin
      write_active = write_queue.pop_front();
      write_busy = 1;
      aw_done = 0;
      w_done = 0;
      aw_delay = axil_skew ? next_random(3) : 0;
      w_delay = axil_skew ? next_random(3) : 0;
    end
    if (write_busy && !aw_done && aw_delay == 0 && !s_axil_awvalid) begin
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr  <= AXIL_ADDR_W'(write_active.address);
      aw_delay = -1;
    end else if (write_busy && !aw_done && aw_delay > 0) begin
      aw_delay--;
    end
    if (write_busy && !w_done && w_delay == 0 && !s_axil_wvalid) begin
      s_axil_wvalid <= 1'b1;
      s_axil_wdata  <= write_active.data;
      s_axil_wstrb  <= write_active.strobe;
      w_delay = -1;
    end else if (write_busy && !w_done && w_delay > 0) begin
      w_delay--;
    end
    // read channels
    if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 1'b0;
    if (s_axil_rvalid && s_axil_rready) begin
      if (!read_busy) begin
        tb_error("read data without a read");
      end else begin
        axil_read_data[read_active.id] = s_axil_rdata;
        axil_response[read_active.id]  = s_axil_rresp;
        axil_complete(read_active.id);
        read_busy = 0;
      end
    end
    if (!read_busy && read_queue.size() > 0 && cycle + 1 >= axil_hold_until) begin
      read_active = read_queue.pop_front();
      read_busy   = 1;
      s_axil_arvalid <= 1'b1;
      s_axil_araddr  <= AXIL_ADDR_W'(read_active.address);
    end
  end
  s_axil_bready <= !axil_skew || next_random(4) != 0;
  s_axil_rready <= !axil_skew || next_random(4) != 0;
end

task automatic axil_write(int address, bit [31:0] data, output bit [1:0] response,
                          input bit [3:0] strobe = 4'hF);
  bit [31:0] unused;
  axil.transfer(1, address, data, strobe, unused, response);
endtask

task automatic axil_read(int address, output bit [31:0] data, output bit [1:0] response);
  axil.transfer(0, address, 32'h0, 4'h0, data, response);
endtask

// register access by name through the register header
task automatic reg_write(string name, int n, bit [31:0] data, bit expect_error = 0);
  axil.write_named(name, n, data, expect_error, 4'hF);
endtask

task automatic reg_read(string name, int n, output bit [31:0] data);
  axil.read_named(name, n, data);
endtask

// ------------------------------------------------------------------ clients and host agent

wt_client clients_by_serial[int];
int agent_delay = 40;
bit agent_enabled = 1;
bit clients_auto_ack = 1;
longint agent_due[$];
bit [27:0] agent_command[$];
int agent_opcode[$];
int agent_inserted[bit [27:0]];
int agent_tagged = 0;
int agent_revalidated = 0;
int client_acks_sent = 0;

function automatic wt_frame_rec client_syn(wt_client c, int gap = 0);
  wt_frame_rec f = send(c.syn(), gap);
  clients_by_serial[f.serial] = c;
  return f;
endfunction

// the client answers its SYN-ACK with the ACK and its data
function automatic void client_synack(int serial, bytes_t synack);
  wt_client c;
  wt_parsed p;
  if (!clients_by_serial.exists(serial)) return;
  c = clients_by_serial[serial];
  p = parse_frame(synack);
  c.cookie = p.seq;
  c.have_synack = 1;
  if (p.ack != c.isn + 1) tb_error($sformatf("SYN-ACK %0d acknowledges %08x", serial, p.ack));
  if (!clients_auto_ack) return;
  begin
    wt_frame_rec f = send(c.ack(), c.ack_delay);
    clients_by_serial[f.serial] = c;
    client_acks_sent++;
    for (int i = 0; i < c.data_segments; i++) begin
      f = send(c.data(100 + 50 * i), 0);
      clients_by_serial[f.serial] = c;
    end
  end
endfunction

// the host agent revalidates what reaches it and maintains the filter
function automatic void agent_host_frame(int serial, bytes_t data, bit [META_W-1:0] meta);
  wt_parsed p = parse_frame(data);
  bit [3:0] class_id = 4'(meta_field(meta, "META_CLASS_SHIFT", 4));
  bit [63:0] digest = meta_field(meta, "META_DIGEST_SHIFT", 64);
  bit cookie_valid = meta_field(meta, "META_COOKIE_VALID_SHIFT", 1) != 0;
  bit [27:0] key;
  if (!p.is_tcp) return;
  if (p.check_cookie() && !p.malformed) begin
    wt_cookie_cfg_t states[$];
    bit any_valid = 0;
    bit [63:0] own = wt_model::digest_of(
        model.flow_key_values[model.flow_key_values.size()-1], p.flow_message()
    );
    agent_revalidated++;
    if (own != digest) begin
      tb_error($sformatf("frame %0d digest %016x, host agent computes %016x", serial, digest, own));
    end
    // the keys of the frame's own cookie check, which may lie far back when Host RX stalls
    if (!model.by_serial.exists(serial)) begin
      tb_error($sformatf("frame %0d reached the host agent unknown to the model", serial));
      return;
    end
    model.epoch_candidates(model.by_serial[serial].start_cycle + WIN_COOKIE_LO,
                           model.by_serial[serial].start_cycle + WIN_COOKIE_HI, states);
    foreach (states[s]) begin
      bit valid;
      bit [15:0] mss;
      bit [9:0] field;
      wt_model::check_ack(states[s], p, own, valid, mss, field);
      any_valid |= valid;
    end
    if (cookie_valid && !any_valid)
      tb_error($sformatf("frame %0d cookie_valid set for a bad cookie", serial));
    if (class_id == CLASS_TAGGED && !cookie_valid)
      tb_error($sformatf("frame %0d TAGGED without cookie_valid", serial));
  end
  if (!agent_enabled) return;
  key = {digest[27:16] == 0 ? 12'd1 : digest[27:16], digest[15:0]};
  if (class_id == CLASS_TAGGED) begin
    agent_tagged++;
    if (!agent_inserted.exists(key) || agent_inserted[key] == 0) begin
      agent_inserted[key] = 1;
      agent_due.push_back(cycle + agent_delay);
      agent_command.push_back(key);
      agent_opcode.push_back(1);
    end
  end
  if (p.flags[TCP_FIN] && class_id == CLASS_HIT && agent_inserted.exists(
          key
      ) && agent_inserted[key] > 0) begin
    agent_inserted[key] = 0;
    agent_due.push_back(cycle + agent_delay);
    agent_command.push_back(key);
    agent_opcode.push_back(2);
  end
endfunction

always @(posedge clk) begin
  while (agent_due.size() > 0 && agent_due[0] <= cycle) begin
    automatic bit [27:0] key = agent_command.pop_front();
    void'(agent_due.pop_front());
    command(agent_opcode.pop_front(), key[27:16], key[15:0]);
  end
  if (rst_n) model.step(cycle, 0);
end

// ------------------------------------------------------------------ test helpers

longint watchdog_limit = 3_000_000;

always @(posedge clk) begin
  if (cycle > watchdog_limit) begin
    tb_error($sformatf("watchdog: test still running at cycle %0d", cycle));
    finish_test();
  end
end

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

function automatic void clear_traffic();
  rx_queue.delete();
  rx_gap_queue.delete();
  rx_earliest_queue.delete();
  rx_next = null;
  cmd_queue.delete();
  agent_due.delete();
  agent_command.delete();
  agent_opcode.delete();
  agent_inserted.delete();
  host_tx_queue.delete();
  host_tx_expected.delete();
  clients_by_serial.delete();
  foreach (axil.posted[i]) axil_complete(axil.posted[i].id);
  axil.posted.delete();
  foreach (write_queue[i]) axil_complete(write_queue[i].id);
  foreach (read_queue[i]) axil_complete(read_queue[i].id);
  write_queue.delete();
  read_queue.delete();
endfunction

// the block is idle when nothing moved for a while and every queue is empty
task automatic wait_idle(int quiet = 300);
  longint start = cycle;
  forever begin
    @(posedge clk);
    if (rx_queue.size() == 0 && rx_current == null && rx_next == null && cmd_queue.size() == 0 &&
        agent_due.size() == 0 && host_tx_queue.size() == 0 && host_tx_current == null &&
        !write_busy && !read_busy && model.commands_idle() && cycle - last_activity > quiet) begin
      break;
    end
    if (cycle - start > 1_000_000) begin
      tb_error("block never became idle");
      break;
    end
  end
endtask

task automatic apply_reset(int cycles = 10);
  rst_n <= 1'b0;
  reset_asserted = cycle;

  // Transfers still complete on the edge that asserts reset, and a sink may take its
  // frame after this task has run, so what is expected is dropped one edge later.
  @(posedge clk);
  clear_traffic();
  repeat (cycles - 1) @(posedge clk);
  rst_n <= 1'b1;
  reset_released = cycle;

  // the input discards up to its first TLAST, which ends a frame cut by the reset if there is one
  host_tx_discard_next = host_tx_current == null;
  model.reset(cycle + 1);
  rx_beat_cycles.delete();
  host_ready_low_last = (host_ready_percent < 100) ? cycle : -1;
endtask

// counters read back against the model, and frame conservation
task automatic check_counters();
  bit [31:0] low;
  bit [31:0] high;
  longint value[NUM_COUNTERS];
  longint disposed = 0;
  model.finish(cycle);
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    reg_read("COUNTER_LO", k, low);
    reg_read("COUNTER_HI", k, high);
    value[k] = {high, low};
  end
  for (int k = CNT_FWD_FRAMES; k < NUM_COUNTERS; k++) disposed += value[k];
  if (value[CNT_RX_FRAMES] != disposed) begin
    tb_error($sformatf(
             "conservation: RX_FRAMES %0d, dispositions %0d", value[CNT_RX_FRAMES], disposed));
  end
  $display(
      "counters: rx %0d fwd %0d hostdrop %0d sent %0d txdrop %0d badsyn %0d drops %0d/%0d/%0d/%0d; classes %0d/%0d/%0d/%0d/%0d/%0d/%0d; inserts %0d/%0d deletes %0d/%0d; TSval %0d checked, %0d exact",
      value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7], value[8],
      value[9], model.forwarded[0], model.forwarded[1], model.forwarded[2], model.forwarded[3],
      model.forwarded[4], model.forwarded[5], model.forwarded[6], model.inserts_done,
      model.inserts_failed, model.deletes_done, model.deletes_missing, model.tsval_checked,
      model.tsval_exact);
  if ($test$plusargs("verbose")) begin
    foreach (model.frames[i]) begin
      wt_frame_rec f = model.frames[i];
      $display("frame %0d start %0d len %0d seen %s %s", f.serial, f.start_cycle, f.data.size(),
               f.seen.name(), f.final_outcome == null ? "-" : f.final_outcome.text());
    end
  end
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    if (value[k] != model.counters[k]) begin
      tb_error($sformatf("counter %0d reads %0d, model %0d", k, value[k], model.counters[k]));
    end
  end
  begin
    bit [31:0] filter_count;
    bit [31:0] stash_count;
    reg_read("FILTER_COUNT", 0, filter_count);
    reg_read("STASH_COUNT", 0, stash_count);
    if (filter_count != 32'(model.live_total)) begin
      tb_error($sformatf("FILTER_COUNT %0d, model %0d", filter_count, model.live_total));
    end
    if (stash_count > 16) tb_error($sformatf("STASH_COUNT %0d", stash_count));
  end
  foreach (model.synack_tsvals[i]) begin
    if (i > 0 && model.synack_tsvals[i] < model.synack_tsvals[i-1]) begin
      tb_error("SYN-ACK TSval went backwards");
    end
  end
endtask

bit test_finished = 0;
string test_name;

function automatic void finish_test();
  if (test_finished) return;
  test_finished = 1;
  if (pcap_open != 0) begin
    wt_dpi_pcap_close();
    $fclose(sidecar);
  end
  if (error_count == 0) $display("PASS %s", test_name);
  else $display("FAIL %s (%0d errors)", test_name, error_count);
  $finish;
endfunction
