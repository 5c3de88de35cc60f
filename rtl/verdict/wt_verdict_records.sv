// Parse records held in RAM between the parser and the verdict
//
// Every record RAM is written in the cycle its record arrives and read a
// fixed number of cycles later, with one free-running slot counter as the
// write address for all of them. The header and option records come out
// together with the digest, and a second RAM written then holds what the
// classification stage reads.
module wt_verdict_records #(
    parameter type hdr_t = wt_synp_pkg::wt_hdr_t,
    parameter type opt_t = wt_synp_pkg::wt_opt_t,
    parameter type policy_rsp_t = wt_synp_pkg::wt_policy_rsp_t,
    parameter type frame_hdr_t = logic,
    parameter type flags_t = logic,
    localparam int unsigned DIGEST_W = wt_synp_pkg::DIGEST_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       hdr_valid,
    input  hdr_t                       hdr,
    input  logic                       policy_valid,
    input  policy_rsp_t                policy,
    input  logic                       opt_valid,
    input  opt_t                       opt,
    input  logic                       digest_valid,
    input  logic        [DIGEST_W-1:0] digest,
    output frame_hdr_t                 frame_hdr,
    output opt_t                       frame_opt,
    output logic                       probe_valid,
    output logic        [DIGEST_W-1:0] probe_digest,
    output flags_t                     probe_flags,
    output logic                       probe_opt_malformed,
    output policy_rsp_t                probe_policy
);

  import wt_synp_pkg::*;

  localparam int unsigned DEPTH = 64;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned T_PROBE = T_DECISION - 3;
  localparam int unsigned HDR_LAG = T_DIGEST - 1 - T_HDR;
  localparam int unsigned OPT_LAG = T_DIGEST - 1 - T_OPT;
  localparam int unsigned PROBE_LAG = T_PROBE - 1 - T_DIGEST;
  localparam int unsigned POLICY_WAIT = T_OPT - T_POLICY;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    opt_t opt;
    policy_rsp_t policy;
  } opt_word_t;

  typedef struct packed {
    logic [DIGEST_W-1:0] digest;
    policy_rsp_t policy;
    flags_t flags;
    logic opt_malformed;
  } probe_word_t;

  slot_t slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + slot_t'(1);
  end

  // header record
  frame_hdr_t hdr_in;

  assign hdr_in = '{
          is_tcp: hdr.is_tcp,
          exc_fragment: hdr.exc_fragment,
          exc_ip4_options: hdr.exc_ip4_options,
          exc_ip6_ext: hdr.exc_ip6_ext,
          possible_syn: hdr.possible_syn,
          malformed: hdr.malformed,
          tcp_flags: hdr.tcp_flags,
          seq: hdr.seq,
          ack: hdr.ack,
          ip6: hdr.ip6,
          vlan_count: hdr.vlan_count,
          l3_offset: hdr.l3_offset,
          l4_offset: hdr.l4_offset,
          data_offset: hdr.data_offset,
          l4_length: hdr.l4_length
      };

  wt_ram_1r1w #(
      .WIDTH($bits(frame_hdr_t)),
      .DEPTH(DEPTH)
  ) u_hdr_ram (
      .clk    (clk),
      .wr_en  (hdr_valid),
      .wr_addr(slot),
      .wr_data(hdr_in),
      .rd_en  (1'b1),
      .rd_addr(slot - slot_t'(HDR_LAG)),
      .rd_data(frame_hdr)
  );

  // policy waits for the option record and shares its RAM
  logic policy_late_valid;
  policy_rsp_t policy_late;
  opt_word_t opt_out;

  wt_delay_pipe #(
      .T              (policy_rsp_t),
      .LATENCY        (POLICY_WAIT),
      .RAM_MIN_LATENCY(POLICY_WAIT + 1)
  ) u_policy_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (policy_valid),
      .in_data  (policy),
      .out_valid(policy_late_valid),
      .out_data (policy_late)
  );

  wt_ram_1r1w #(
      .WIDTH($bits(opt_word_t)),
      .DEPTH(DEPTH)
  ) u_opt_ram (
      .clk    (clk),
      .wr_en  (opt_valid),
      .wr_addr(slot),
      .wr_data({opt, policy_late}),
      .rd_en  (1'b1),
      .rd_addr(slot - slot_t'(OPT_LAG)),
      .rd_data(opt_out)
  );

  assign frame_opt = opt_out.opt;

  // classification record
  probe_word_t probe_in;
  probe_word_t probe_out;
  logic [T_PROBE-T_DIGEST-1:0] probe_line;

  assign probe_in = '{
          digest: digest,
          policy: opt_out.policy,
          flags: '{
              is_tcp: frame_hdr.is_tcp,
              exc_fragment: frame_hdr.exc_fragment,
              exc_ip4_options: frame_hdr.exc_ip4_options,
              exc_ip6_ext: frame_hdr.exc_ip6_ext,
              possible_syn: frame_hdr.possible_syn,
              malformed: frame_hdr.malformed,
              tcp_flags: frame_hdr.tcp_flags
          },
          opt_malformed: opt_out.opt.malformed
      };

  wt_ram_1r1w #(
      .WIDTH($bits(probe_word_t)),
      .DEPTH(DEPTH)
  ) u_probe_ram (
      .clk    (clk),
      .wr_en  (digest_valid),
      .wr_addr(slot),
      .wr_data(probe_in),
      .rd_en  (1'b1),
      .rd_addr(slot - slot_t'(PROBE_LAG)),
      .rd_data(probe_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_line <= '0;
    else probe_line <= {probe_line[T_PROBE-T_DIGEST-2:0], digest_valid};
  end

  assign probe_valid = probe_line[T_PROBE-T_DIGEST-1];
  assign probe_digest = probe_out.digest;
  assign probe_policy = probe_out.policy;
  assign probe_opt_malformed = probe_out.opt_malformed;
  assign probe_flags = probe_out.flags;

  logic unused_hdr;
  assign unused_hdr = ^{hdr.is_ip, hdr.ports_valid, hdr.src_addr, hdr.dst_addr, hdr.src_port,
                        hdr.dst_port};

  // record order
  a_policy_after_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid |-> ##(T_POLICY - T_HDR) policy_valid);
  a_opt_after_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> ##(T_OPT-T_HDR) opt_valid);
  a_digest_after_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid |-> ##(T_DIGEST - T_HDR) digest_valid);
  a_policy_with_opt :
  assert property (@(posedge clk) disable iff (!rst_n) policy_late_valid == opt_valid);

endmodule
