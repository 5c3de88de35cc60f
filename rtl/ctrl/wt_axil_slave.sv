// AXI4-Lite slave front end of the register unit
//
// We hold one write address, one write data and one read address, so the
// channels run independently and AW and W may come in either order. A held
// write goes to the register file once both halves are in and the B channel
// is free, and it may take several cycles to finish (a flow-key commit waits
// for its flush). Reads finish in the cycle they are issued.
module wt_axil_slave #(
    parameter  int unsigned ADDR_W = wt_ctrl_pkg::REG_ADDR_W,
    parameter  int unsigned DATA_W = wt_ctrl_pkg::REG_DATA_W,
    localparam int unsigned STRB_W = DATA_W / 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [STRB_W-1:0] s_axil_wstrb,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    output logic [       1:0] s_axil_bresp,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    input  logic [ADDR_W-1:0] s_axil_araddr,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              wr_valid,
    input  logic              wr_ready,
    output logic [ADDR_W-1:0] wr_addr,
    output logic [DATA_W-1:0] wr_data,
    output logic [STRB_W-1:0] wr_strb,
    input  logic              wr_error,
    output logic              rd_valid,
    input  logic              rd_ready,
    output logic [ADDR_W-1:0] rd_addr,
    input  logic [DATA_W-1:0] rd_data,
    input  logic              rd_error
);

  import wt_ctrl_pkg::RESP_OKAY;
  import wt_ctrl_pkg::RESP_SLVERR;

  logic active;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic wr_done;
  logic rd_done;

  // channels stay closed until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  assign s_axil_awready = active && !aw_held;
  assign s_axil_wready = active && !w_held;
  assign s_axil_arready = active && !ar_held;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // write path
  assign wr_valid = aw_held && w_held && !s_axil_bvalid;
  assign wr_done = wr_valid && wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      if (aw_take) aw_held <= 1'b1;
      else if (wr_done) aw_held <= 1'b0;

      if (w_take) w_held <= 1'b1;
      else if (wr_done) w_held <= 1'b0;

      if (wr_done) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= '0;
      wr_data <= '0;
      wr_strb <= '0;
    end else begin
      if (aw_take) wr_addr <= s_axil_awaddr;
      if (w_take) begin
        wr_data <= s_axil_wdata;
        wr_strb <= s_axil_wstrb;
      end
    end
  end

  // read path
  assign rd_valid = ar_held && !s_axil_rvalid;
  assign rd_done  = rd_valid && rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      rd_addr <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= '0;
      s_axil_rresp <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_held <= 1'b1;
        rd_addr <= s_axil_araddr;
      end else if (rd_done) begin
        ar_held <= 1'b0;
      end

      if (rd_done) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= rd_data;
        s_axil_rresp  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // master side of the handshakes
  a_aw_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // slave side of the handshakes
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {RESP_OKAY, RESP_SLVERR});
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> !s_axil_bvalid);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> !s_axil_rvalid);

endmodule
