// Cookie checks across an epoch rollover and sequence numbers that wrap
module wt_cov_cookie #(
    parameter type req_t = wt_synp_pkg::wt_cookie_req_t,
    parameter type rsp_t = wt_synp_pkg::wt_cookie_rsp_t,
    parameter type cfg_t = wt_synp_pkg::wt_cookie_cfg_t
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input req_t in_req,
    input cfg_t cfg,
    input logic out_valid,
    input rsp_t out_rsp
);

  import wt_synp_pkg::*;

  localparam int unsigned PARITY_BIT = OPTION_FIELD_W - 1;

  typedef struct packed {
    logic check;
    logic previous;
    logic isn_wraps;
    logic cookie_wraps;
    logic synack_ack_wraps;
  } request_t;

  // requests wait here for their result, which comes a fixed time later
  request_t waiting[$];
  request_t request;
  request_t result;
  logic valid;

  logic [COOKIE_W-1:0] ack_cookie;

  assign ack_cookie = in_req.ack - 1'b1;

  always_comb begin
    request = '0;
    request.check = in_req.check_cookie;
    request.previous = in_req.check_cookie && (ack_cookie[PARITY_BIT] != cfg.epoch[0]);
    request.isn_wraps = in_req.check_cookie && (in_req.seq == '0);
    request.cookie_wraps = in_req.check_cookie && (in_req.ack == '0);
    request.synack_ack_wraps = in_req.generate_cookie && (in_req.seq == '1);
  end

  covergroup cookie_cg;
    epoch_cp: coverpoint {
      result.check, result.previous, valid
    } {
      bins current_valid = {3'b101}; bins previous_valid = {3'b111};
    }
    isn_wrap_cp: coverpoint {result.isn_wraps, valid} {bins valid = {2'b11};}
    cookie_wrap_cp: coverpoint result.cookie_wraps {bins checked = {1'b1};}
    synack_wrap_cp: coverpoint result.synack_ack_wraps {bins answered = {1'b1};}
  endgroup

  cookie_cg cookie_cov = new;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
    end else begin
      if (out_valid && (waiting.size() != 0)) begin
        result = waiting.pop_front();
        valid  = out_rsp.valid;
        cookie_cov.sample();
      end
      if (in_valid) waiting.push_back(request);
    end
  end

endmodule
