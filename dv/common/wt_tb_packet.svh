// Frame building and parsing

localparam bit [47:0] NIC_MAC = 48'h02_00_00_00_00_01;
localparam bit [15:0] CLIENT_MAC_PREFIX = 16'h02_5E;
localparam bit [15:0] HOST_TX_MAC_PREFIX = 16'h02_11;

// byte helpers
function automatic void put16(ref bytes_t data, input int offset, input bit [15:0] value);
  data[offset]   = value[15:8];
  data[offset+1] = value[7:0];
endfunction

function automatic void put32(ref bytes_t data, input int offset, input bit [31:0] value);
  for (int i = 0; i < 4; i++) data[offset+i] = value[31-8*i-:8];
endfunction

function automatic bit [15:0] get16(const ref bytes_t data, input int offset);
  if (offset + 1 >= data.size()) return '0;
  return {data[offset], data[offset+1]};
endfunction

function automatic bit [31:0] get32(const ref bytes_t data, input int offset);
  if (offset + 3 >= data.size()) return '0;
  return {data[offset], data[offset+1], data[offset+2], data[offset+3]};
endfunction

function automatic bit [31:0] ones_sum(const ref bytes_t data, input int offset, input int length,
                                       input bit [31:0] start);
  bit [31:0] sum = start;
  for (int i = 0; i < length; i += 2) begin
    bit [7:0] high = (offset + i < data.size()) ? data[offset+i] : 8'h00;
    bit [7:0] low = (i + 1 < length && offset + i + 1 < data.size()) ? data[offset+i+1] : 8'h00;
    sum += {16'h0, high, low};
    sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  end
  return sum;
endfunction

function automatic bit [15:0] fold(input bit [31:0] sum);
  sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  return ~sum[15:0];
endfunction

function automatic string hex_bytes(const ref bytes_t data);
  string text = "";
  foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
  return text;
endfunction

// A TCP or other frame described by fields; to_bytes() lays it out
class wt_packet;
  bit [31:0] serial;
  bit [47:0] dst_mac = NIC_MAC;
  bit [15:0] mac_prefix = CLIENT_MAC_PREFIX;
  int vlans = 0;
  bit [15:0] vlan_tpid[2] = '{16'h8100, 16'h88A8};
  bit ip6 = 0;
  bit not_ip = 0;
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
  bit [7:0] protocol = 8'd6;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit [31:0] seq;
  bit [31:0] ack;
  bit [7:0] flags;
  bit [15:0] window = 16'd29200;
  bytes_t options;
  int payload_length = 0;
  int pad_to = 60;
  int ip4_option_words = 0;
  bit more_fragments = 0;
  bit [12:0] fragment_offset = 0;
  bit [7:0] ip6_ext = 8'd0;
  bit use_ip6_ext = 0;
  int doff_override = -1;
  int ip_length_adjust = 0;
  bit bad_ip_csum = 0;
  bit bad_tcp_csum = 0;
  bit mac_error = 0;

  function bytes_t to_bytes();
    bytes_t data;
    int l3;
    int l4;
    int ip_header;
    int tcp_header;
    int segment;
    bit [31:0] sum;
    bit [15:0] checksum;

    // Ethernet and VLAN tags
    for (int i = 0; i < 12; i++) data.push_back(8'h00);
    for (int i = 0; i < 6; i++) data[i] = dst_mac[47-8*i-:8];
    put16(data, 6, mac_prefix);
    put32(data, 8, serial);
    for (int v = 0; v < vlans; v++) begin
      data.push_back(vlan_tpid[v][15:8]);
      data.push_back(vlan_tpid[v][7:0]);
      data.push_back(8'h00);
      data.push_back(8'(10 + v));
    end
    if (not_ip) begin
      data.push_back(8'h88);
      data.push_back(8'hB5);
      for (int i = 0; i < 46 + payload_length; i++) data.push_back(8'(serial + i));
      while (data.size() < pad_to) data.push_back(8'h00);
      return data;
    end
    data.push_back(ip6 ? 8'h86 : 8'h08);
    data.push_back(ip6 ? 8'hDD : 8'h00);
    l3 = data.size();

    // TCP segment first, so the IP length is known
    tcp_header = 20 + options.size();
    segment = tcp_header + payload_length;
    ip_header = ip6 ? 40 + (use_ip6_ext ? 8 : 0) : 20 + 4 * ip4_option_words;
    for (int i = 0; i < ip_header + segment; i++) data.push_back(8'h00);
    l4 = l3 + ip_header;

    if (ip6) begin
      put32(data, l3, 32'h6000_0000 | (serial & 32'hFFFFF));
      put16(data, l3 + 4, 16'(segment + (use_ip6_ext ? 8 : 0) + ip_length_adjust));
      data[l3+6] = use_ip6_ext ? ip6_ext : protocol;
      data[l3+7] = 8'd64;
      for (int i = 0; i < 16; i++) data[l3+8+i] = src_addr[127-8*i-:8];
      for (int i = 0; i < 16; i++) data[l3+24+i] = dst_addr[127-8*i-:8];
      if (use_ip6_ext) begin
        data[l3+40] = protocol;
        data[l3+41] = 8'd0;
        data[l3+42] = 8'd1;
        data[l3+43] = 8'd4;
      end
    end else begin
      data[l3] = 8'(8'h40 | (5 + ip4_option_words));
      put16(data, l3 + 2, 16'(ip_header + segment + ip_length_adjust));
      put16(data, l3 + 4, serial[15:0]);
      put16(data, l3 + 6, {2'b00, more_fragments, fragment_offset});
      data[l3+8] = 8'd64;
      data[l3+9] = protocol;
      put32(data, l3 + 12, src_addr[31:0]);
      put32(data, l3 + 16, dst_addr[31:0]);
      for (int i = 0; i < 4 * ip4_option_words; i++) data[l3+20+i] = 8'h01;
      checksum = fold(ones_sum(data, l3, ip_header, 0));
      if (bad_ip_csum) checksum = checksum ^ 16'h0100;
      put16(data, l3 + 10, checksum);
    end

    put16(data, l4, src_port);
    put16(data, l4 + 2, dst_port);
    put32(data, l4 + 4, seq);
    put32(data, l4 + 8, ack);
    data[l4+12] = 8'((doff_override >= 0 ? doff_override : tcp_header / 4) << 4);
    data[l4+13] = flags;
    put16(data, l4 + 14, window);
    foreach (options[i]) data[l4+20+i] = options[i];
    for (int i = 0; i < payload_length; i++) data[l4+tcp_header+i] = 8'(serial * 7 + i);
    sum = pseudo_sum(data, l3, ip6, segment);
    checksum = fold(ones_sum(data, l4, segment, sum));
    if (bad_tcp_csum) checksum = checksum ^ 16'h0001;
    put16(data, l4 + 16, checksum);

    while (data.size() < pad_to) data.push_back(8'h00);
    return data;
  endfunction
endclass

function automatic bit [31:0] pseudo_sum(const ref bytes_t data, input int l3, input bit ip6,
                                         input int segment);
  bit [31:0] sum;
  if (ip6) begin
    sum = ones_sum(data, l3 + 8, 32, 0);
    sum += 32'(segment[15:0]);
    sum += 32'd6;
  end else begin
    sum = ones_sum(data, l3 + 12, 8, 0);
    sum += 32'(segment[15:0]);
    sum += 32'd6;
  end
  return sum;
endfunction

// option layouts
function automatic bytes_t opt_mss(input bit [15:0] mss);
  bytes_t o = '{8'd2, 8'd4, mss[15:8], mss[7:0]};
  return o;
endfunction

function automatic bytes_t opt_ws(input bit [7:0] shift);
  bytes_t o = '{8'd3, 8'd3, shift};
  return o;
endfunction

function automatic bytes_t opt_sackp();
  bytes_t o = '{8'd4, 8'd2};
  return o;
endfunction

function automatic bytes_t opt_ts(input bit [31:0] tsval, input bit [31:0] tsecr);
  bytes_t o = '{8'd8, 8'd10};
  for (int i = 0; i < 4; i++) o.push_back(tsval[31-8*i-:8]);
  for (int i = 0; i < 4; i++) o.push_back(tsecr[31-8*i-:8]);
  return o;
endfunction

function automatic bytes_t opt_nops(input int count);
  bytes_t o;
  for (int i = 0; i < count; i++) o.push_back(8'd1);
  return o;
endfunction

function automatic bytes_t opt_unknown(input bit [7:0] kind, input int length);
  bytes_t o = '{kind, 8'(length)};
  for (int i = 2; i < length; i++) o.push_back(8'(i));
  return o;
endfunction

function automatic bytes_t opt_pad4(input bytes_t o);
  while (o.size() % 4 != 0) o.push_back(8'd0);
  return o;
endfunction

// IPv4 address as the mapped IPv6 address
function automatic bit [127:0] ip4(input bit [7:0] a, input bit [7:0] b, input bit [7:0] c,
                                   input bit [7:0] d);
  return {80'h0, 16'hFFFF, a, b, c, d};
endfunction

// Fields the specification defines for a received frame
class wt_parsed;
  int length;
  bit is_ip;
  bit ip6;
  bit is_tcp;
  bit exception;
  bit exc_fragment;
  bit exc_ip4_options;
  bit exc_ip6_ext;
  bit possible_syn;
  bit ports_valid;
  bit malformed;
  int vlan_count;
  int l3;
  int l4;
  int ihl;
  int l4_length;
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit [31:0] seq;
  bit [31:0] ack;
  bit [7:0] flags;
  int doff;
  bit ip_checked;
  bit ip_bad;
  bit tcp_checked;
  bit tcp_bad;
  bit mss_present;
  bit [15:0] mss;
  int mss_offset;
  bit ws_present;
  bit [7:0] ws_shift;
  int ws_offset;
  bit sackp_present;
  bit ts_present;
  bit [31:0] tsval;
  bit [31:0] tsecr;
  int ts_offset;

  function bit syn();
    return flags[TCP_SYN];
  endfunction

  function bit plain_syn();
    return is_tcp && flags[TCP_SYN] && !flags[TCP_ACK] && !flags[TCP_RST] && !flags[TCP_FIN];
  endfunction

  function bit check_cookie();
    return is_tcp && flags[TCP_ACK] && !flags[TCP_SYN] && !flags[TCP_RST];
  endfunction

  function bit [287:0] flow_message();
    return {src_addr, dst_addr, src_port, dst_port};
  endfunction
endclass

function automatic wt_parsed parse_frame(const ref bytes_t data);
  wt_parsed p = new();
  bit [15:0] ethertype;
  int offset = 12;
  p.length = data.size();
  p.ports_valid = 0;

  // layer 2
  ethertype = get16(data, offset);
  while ((ethertype == 16'h8100 || ethertype == 16'h88A8) && p.vlan_count < 2) begin
    p.vlan_count++;
    offset += 4;
    ethertype = get16(data, offset);
  end
  p.l3 = offset + 2;
  if (ethertype == 16'h0800) begin
    bit [15:0] fragment;
    bit [ 7:0] protocol;
    bit [15:0] total;
    if (data[p.l3][7:4] != 4 || data[p.l3][3:0] < 5) return p;
    p.is_ip = 1;
    p.ihl = data[p.l3][3:0];
    total = get16(data, p.l3 + 2);
    fragment = get16(data, p.l3 + 6);
    protocol = data[p.l3+9];
    p.src_addr = {80'h0, 16'hFFFF, get32(data, p.l3 + 12)};
    p.dst_addr = {80'h0, 16'hFFFF, get32(data, p.l3 + 16)};
    p.ip_checked = 1;
    p.ip_bad = fold(ones_sum(data, p.l3, 4 * p.ihl, 0)) != 16'h0000;
    if (protocol != 6) return p;
    p.l4 = p.l3 + 4 * p.ihl;
    p.l4_length = int'(total) - 4 * p.ihl;
    if (p.ihl > 5 || fragment[13] || fragment[12:0] != 0) begin
      p.exception = 1;
      p.exc_ip4_options = p.ihl > 5;
      p.exc_fragment = fragment[13] || fragment[12:0] != 0;
      if (fragment[12:0] == 0) begin
        p.ports_valid = 1;
        p.src_port = get16(data, p.l4);
        p.dst_port = get16(data, p.l4 + 2);
        p.flags = data[p.l4+13];
        p.possible_syn = p.flags[TCP_SYN];
        // a first fragment too short for the flags leaves them to a later one
        if (fragment[13] && p.l4_length < 20) p.possible_syn = 1;
      end else begin
        // offset 8 can overwrite the flags of an overlapping first fragment
        p.possible_syn = fragment[12:0] == 1;
      end
      return p;
    end
  end else if (ethertype == 16'h86DD) begin
    bit [7:0] next;
    if (data[p.l3][7:4] != 6) return p;
    p.is_ip = 1;
    p.ip6 = 1;
    next = data[p.l3+6];
    for (int i = 0; i < 16; i++) begin
      p.src_addr[127-8*i-:8] = data[p.l3+8+i];
      p.dst_addr[127-8*i-:8] = data[p.l3+24+i];
    end
    if (next inside {0, 43, 44, 60, 50, 51, 135, 139, 140, 253, 254}) begin
      walk_ip6(data, p, next);
      return p;
    end
    if (next != 6) return p;
    p.l4 = p.l3 + 40;
    p.l4_length = int'(get16(data, p.l3 + 4));
  end else begin
    return p;
  end

  // TCP header
  p.is_tcp = 1;
  p.ports_valid = 1;
  p.src_port = get16(data, p.l4);
  p.dst_port = get16(data, p.l4 + 2);
  p.seq = get32(data, p.l4 + 4);
  p.ack = get32(data, p.l4 + 8);
  p.doff = (p.l4 + 12 < data.size()) ? data[p.l4+12][7:4] : 0;
  p.flags = (p.l4 + 13 < data.size()) ? data[p.l4+13] : 8'h00;
  p.tcp_checked = 1;
  if (p.l3 + (p.ip6 ? 40 : 4 * p.ihl) + p.l4_length > data.size()) begin
    p.tcp_bad = 1;
  end else begin
    bit [31:0] sum = pseudo_sum(data, p.l3, p.ip6, p.l4_length);
    p.tcp_bad = fold(ones_sum(data, p.l4, p.l4_length, sum)) != 16'h0000;
  end
  if (p.doff < 5 || p.l4 + 4 * p.doff > data.size() || 4 * p.doff > p.l4_length) begin
    p.malformed = 1;
    return p;
  end

  // options
  begin
    int position = 20;
    int stop = 4 * p.doff;
    while (position < stop) begin
      bit [7:0] kind = data[p.l4+position];
      int length;
      if (kind == 0) break;
      if (kind == 1) begin
        position++;
        continue;
      end
      if (position + 1 >= stop) begin
        p.malformed = 1;
        break;
      end
      length = data[p.l4+position+1];
      if (length < 2 || position + length > stop) begin
        p.malformed = 1;
        break;
      end
      if ((kind == 2 && length != 4) || (kind == 3 && length != 3) ||
          (kind == 4 && length != 2) || (kind == 8 && length != 10)) begin
        p.malformed = 1;
        break;
      end
      if (kind == 2 && !p.mss_present) begin
        p.mss_present = 1;
        p.mss = get16(data, p.l4 + position + 2);
        p.mss_offset = position;
      end else if (kind == 3 && !p.ws_present) begin
        p.ws_present = 1;
        p.ws_shift   = data[p.l4+position+2];
        p.ws_offset  = position;
      end else if (kind == 4) begin
        p.sackp_present = 1;
      end else if (kind == 8 && !p.ts_present) begin
        p.ts_present = 1;
        p.tsval = get32(data, p.l4 + position + 2);
        p.tsecr = get32(data, p.l4 + position + 6);
        p.ts_offset = position;
      end
      position += length;
    end
  end
  return p;
endfunction

// IPv6 extension headers inside the 128-byte window: up to two of hop-by-hop,
// routing, destination options and fragment, then TCP at most at byte 114
function automatic void walk_ip6(const ref bytes_t data, input wt_parsed p, input bit [7:0] first);
  bit [7:0] next = first;
  int offset = p.l3 + 40;
  int headers = 0;
  bit first_fragment = 0;
  p.exception = 1;
  p.exc_ip6_ext = 1;
  while (next inside {0, 43, 44, 60}) begin
    bit [7:0] after;
    // Every byte the walk reads must lie in the window. For a fragment header
    // that includes its offset field, which the specification does not list.
    if (headers == 2 || offset + ((next == 44) ? 3 : 1) > 127) begin
      p.possible_syn = 1;
      return;
    end
    after = data[offset];
    headers++;
    if (next == 44) begin
      bit [12:0] fragment_offset = 13'(get16(data, offset + 2) >> 3);
      p.exc_fragment = 1;
      if (fragment_offset != 0) begin
        // a later fragment ends the walk and carries no TCP header
        if (after == 6) p.possible_syn = fragment_offset == 1;
        else if (after inside {0, 43, 44, 60, 50, 51, 135, 139, 140, 253, 254}) p.possible_syn = 1;
        else begin
          p.exception = 0;
          p.exc_ip6_ext = 0;
          p.exc_fragment = 0;
        end
        return;
      end
      first_fragment = 1;
      offset += 8;
    end else begin
      offset += 8 * (int'(data[offset+1]) + 1);
    end
    next = after;
  end
  if (next != 6) begin
    if (next inside {50, 51, 135, 139, 140, 253, 254}) p.possible_syn = 1;
    else begin
      p.exception = 0;
      p.exc_ip6_ext = 0;
      p.exc_fragment = 0;
    end
    return;
  end
  if (offset + 13 > 127) begin
    p.possible_syn = 1;
    return;
  end
  p.l4 = offset;
  p.ports_valid = 1;
  p.src_port = get16(data, p.l4);
  p.dst_port = get16(data, p.l4 + 2);
  p.flags = data[p.l4+13];
  p.possible_syn = p.flags[TCP_SYN];
  // a first fragment too short for the flags leaves them to a later one
  if (first_fragment && int'(get16(data, p.l3 + 4)) - (offset - p.l3 - 40) < 20) p.possible_syn = 1;
endfunction

// Plain SipHash-2-4 in SystemVerilog, checked against OpenSSL in the model self-test
function automatic bit [63:0] rotl64(input bit [63:0] value, input int amount);
  return (value << amount) | (value >> (64 - amount));
endfunction

function automatic bit [63:0] siphash_sv(input bit [127:0] key, input bytes_t message);
  bit [63:0] k0 = key[63:0];
  bit [63:0] k1 = key[127:64];
  bit [63:0] v[4];
  bit [63:0] m;
  int blocks = message.size() / 8;
  v[0] = k0 ^ 64'h736f6d6570736575;
  v[1] = k1 ^ 64'h646f72616e646f6d;
  v[2] = k0 ^ 64'h6c7967656e657261;
  v[3] = k1 ^ 64'h7465646279746573;
  for (int b = 0; b <= blocks; b++) begin
    m = '0;
    if (b < blocks) begin
      for (int i = 0; i < 8; i++) m[8*i+:8] = message[8*b+i];
    end else begin
      for (int i = 0; i < message.size() % 8; i++) m[8*i+:8] = message[8*b+i];
      m[63:56] = 8'(message.size());
    end
    v[3] ^= m;
    for (int r = 0; r < 2; r++) sip_round(v);
    v[0] ^= m;
  end
  v[2] ^= 64'hff;
  for (int r = 0; r < 4; r++) sip_round(v);
  return v[0] ^ v[1] ^ v[2] ^ v[3];
endfunction

function automatic void sip_round(ref bit [63:0] v[4]);
  v[0] += v[1];
  v[1] = rotl64(v[1], 13);
  v[1] ^= v[0];
  v[0] = rotl64(v[0], 32);
  v[2] += v[3];
  v[3] = rotl64(v[3], 16);
  v[3] ^= v[2];
  v[0] += v[3];
  v[3] = rotl64(v[3], 21);
  v[3] ^= v[0];
  v[2] += v[1];
  v[1] = rotl64(v[1], 17);
  v[1] ^= v[2];
  v[2] = rotl64(v[2], 32);
endfunction

// A TCP client and the frames of its connection
class wt_client;
  bit ip6;
  int vlans;
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit [31:0] isn;
  bit [31:0] cookie;
  bit [31:0] next_seq;
  bytes_t syn_options;
  bit [31:0] tsval = 32'h0100_0000;
  bit have_synack;
  int data_segments = 1;
  int ack_delay = 20;

  function new(bit ip6, int vlans, int id, bit [15:0] dst_port = 16'd443);
    this.ip6 = ip6;
    this.vlans = vlans;
    this.src_port = 16'(1024 + (id * 7919) % 60000);
    this.dst_port = dst_port;
    this.isn = 32'(id) * 32'h9E37_79B9 + 32'h1234_5678;
    if (ip6) begin
      src_addr = {32'h2001_0db8, 32'h0000_0001, 32'h0, 32'(id)};
      dst_addr = {32'h2001_0db8, 32'h0000_0000, 32'h0, 32'h443};
    end else begin
      src_addr = ip4(8'd172, 8'(16 + id[15:12]), 8'(id[11:4]), 8'(id[3:0] + 1));
      dst_addr = ip4(8'd10, 8'd0, 8'd0, 8'd80);
    end
    syn_options = opt_mss(16'd1460);
    syn_options = {syn_options, opt_sackp(), opt_ts(tsval, 0), opt_nops(1), opt_ws(8'd7)};
  endfunction

  function wt_packet packet(bit [7:0] flags, bit [31:0] seq, bit [31:0] ack, int payload);
    wt_packet p = new();
    p.ip6 = ip6;
    p.vlans = vlans;
    p.src_addr = src_addr;
    p.dst_addr = dst_addr;
    p.src_port = src_port;
    p.dst_port = dst_port;
    p.seq = seq;
    p.ack = ack;
    p.flags = flags;
    p.payload_length = payload;
    return p;
  endfunction

  function wt_packet syn();
    wt_packet p = packet(8'h02, isn, 0, 0);
    p.options = opt_pad4(syn_options);
    return p;
  endfunction

  // the handshake ACK answers the cookie
  function wt_packet ack();
    wt_packet p = packet(8'h10, isn + 1, cookie + 1, 0);
    next_seq = isn + 1;
    return p;
  endfunction

  function wt_packet data(int length);
    wt_packet p = packet(8'h18, next_seq, cookie + 1, length);
    next_seq += length;
    return p;
  endfunction

  function wt_packet fin();
    wt_packet p = packet(8'h11, next_seq, cookie + 1, 0);
    return p;
  endfunction
endclass
