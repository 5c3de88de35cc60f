// Every reason for which a frame or its SYN-ACK is dropped
module wt_cov_drops #(
    parameter type verdict_events_t = wt_synp_pkg::wt_verdict_events_t,
    parameter type host_events_t = wt_synp_pkg::wt_host_events_t,
    parameter type synack_events_t = wt_synp_pkg::wt_synack_events_t
) (
    input logic            clk,
    input logic            rst_n,
    input verdict_events_t verdict_events,
    input host_events_t    host_events,
    input synack_events_t  synack_events
);

  covergroup drop_cg;
    exception_syn_cp: coverpoint verdict_events.drop_exc_syn {bins dropped = {1'b1};}
    malformed_cp: coverpoint verdict_events.drop_malformed {bins dropped = {1'b1};}
    syn_flags_cp: coverpoint verdict_events.drop_syn_flags {bins dropped = {1'b1};}
    no_cookie_cp: coverpoint verdict_events.drop_no_cookie {bins dropped = {1'b1};}
    bad_syn_cp: coverpoint synack_events.drop_bad_syn {bins dropped = {1'b1};}
    synack_queue_full_cp: coverpoint synack_events.synack_tx_drop {bins dropped = {1'b1};}
    host_fifo_full_cp: coverpoint host_events.host_drop {bins dropped = {1'b1};}
  endgroup

  drop_cg drop_cov = new;

  always @(posedge clk) begin
    if (rst_n) drop_cov.sample();
  end

endmodule
