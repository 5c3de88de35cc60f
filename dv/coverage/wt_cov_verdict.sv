// Classification rows against the mode columns
module wt_cov_verdict (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          valid,
    input logic                    [1:0] column,
    input wt_synp_pkg::wt_action_e       action,
    input wt_synp_pkg::wt_class_e        class_id,
    input wt_synp_pkg::wt_drop_e         drop
);

  import wt_synp_pkg::*;

  // column encoding of the classifier
  localparam logic [1:0] COLUMN_OFF = 2'd0;
  localparam logic [1:0] COLUMN_MONITOR = 2'd1;
  localparam logic [1:0] COLUMN_ENGAGED = 2'd2;
  localparam logic [1:0] COLUMN_IDLE = 2'd3;

  typedef enum logic [3:0] {
    ROW_NOT_TCP,
    ROW_EXCEPTION,
    ROW_EXCEPTION_SYN,
    ROW_MALFORMED,
    ROW_SYN,
    ROW_SYN_FLAGS,
    ROW_HIT,
    ROW_PENDING,
    ROW_TAGGED,
    ROW_GRACE,
    ROW_NO_COOKIE,
    ROW_OTHER
  } row_e;

  // The engaged column's result names the row, whatever column the frame is in.
  row_e row;

  always_comb begin
    row = ROW_OTHER;
    case (action)
      ACT_ANSWER: row = ROW_SYN;
      ACT_DROP: begin
        case (drop)
          DROP_EXC_SYN: row = ROW_EXCEPTION_SYN;
          DROP_MALFORMED: row = ROW_MALFORMED;
          DROP_SYN_FLAGS: row = ROW_SYN_FLAGS;
          DROP_NO_COOKIE: row = ROW_NO_COOKIE;
          default: row = ROW_OTHER;
        endcase
      end
      ACT_FORWARD: begin
        case (class_id)
          CLASS_PASS: row = ROW_NOT_TCP;
          CLASS_EXCEPTION: row = ROW_EXCEPTION;
          CLASS_HIT: row = ROW_HIT;
          CLASS_PENDING: row = ROW_PENDING;
          CLASS_TAGGED: row = ROW_TAGGED;
          CLASS_GRACE: row = ROW_GRACE;
          default: row = ROW_OTHER;
        endcase
      end
      default: row = ROW_OTHER;
    endcase
  end

  covergroup classify_cg;
    row_cp: coverpoint row {
      bins not_tcp = {ROW_NOT_TCP};
      bins exception = {ROW_EXCEPTION};
      bins exception_syn = {ROW_EXCEPTION_SYN};
      bins malformed = {ROW_MALFORMED};
      bins syn = {ROW_SYN};
      bins syn_flags = {ROW_SYN_FLAGS};
      bins hit = {ROW_HIT};
      bins pending = {ROW_PENDING};
      bins cookie_tagged = {ROW_TAGGED};
      bins grace = {ROW_GRACE};
      bins no_cookie = {ROW_NO_COOKIE};
    }
    column_cp: coverpoint column {
      bins off = {COLUMN_OFF};
      bins monitor = {COLUMN_MONITOR};
      bins engaged = {COLUMN_ENGAGED};
      bins idle = {COLUMN_IDLE};
    }
    row_x_column: cross row_cp, column_cp;
  endgroup

  classify_cg classify_cov = new;

  always @(posedge clk) begin
    if (rst_n && valid) classify_cov.sample();
  end

endmodule
