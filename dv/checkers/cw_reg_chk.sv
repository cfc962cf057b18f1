// Register file checker

module cw_reg_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [ 15:0] s_reg_awaddr,
    input wire         s_reg_awvalid,
    input wire         s_reg_awready,
    input wire [ 31:0] s_reg_wdata,
    input wire [  3:0] s_reg_wstrb,
    input wire         s_reg_wvalid,
    input wire         s_reg_wready,
    input wire [  1:0] s_reg_bresp,
    input wire         s_reg_bvalid,
    input wire         s_reg_bready,
    input wire [ 15:0] s_reg_araddr,
    input wire         s_reg_arvalid,
    input wire         s_reg_arready,
    input wire [ 31:0] s_reg_rdata,
    input wire [  1:0] s_reg_rresp,
    input wire         s_reg_rvalid,
    input wire         s_reg_rready,
    input wire [255:0] ctx_teardown,
    input wire         req_err_valid,
    input wire [  3:0] req_err_code,
    input wire         trk_err_valid,
    input wire [  3:0] trk_err_code,
    input wire         nack_rx_valid,
    input wire         nack_tx,
    input wire         rsp_nack_tx
);

  wire aw_hs = s_reg_awvalid && s_reg_awready;
  wire w_hs = s_reg_wvalid && s_reg_wready;
  wire b_hs = s_reg_bvalid && s_reg_bready;
  wire ar_hs = s_reg_arvalid && s_reg_arready;
  wire r_hs = s_reg_rvalid && s_reg_rready;

  // Count transfers on each channel
  // The model updates in program order within an edge, so blocking
  // assignments are intended here.
  /* verilator lint_off BLKSEQ */
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count = 0;
      w_count  = 0;
      b_count  = 0;
      ar_count = 0;
      r_count  = 0;
    end else begin
      if (s_reg_bvalid) begin
        assert ((aw_count > b_count) && (w_count > b_count))
        else $error("cw_reg_chk: B before both AW and W");
      end
      if (s_reg_rvalid) begin
        assert (ar_count > r_count)
        else $error("cw_reg_chk: R before AR");
      end
      aw_count = aw_count + (aw_hs ? 1 : 0);
      w_count  = w_count + (w_hs ? 1 : 0);
      b_count  = b_count + (b_hs ? 1 : 0);
      ar_count = ar_count + (ar_hs ? 1 : 0);
      r_count  = r_count + (r_hs ? 1 : 0);
      assert ((aw_count - b_count <= 1) && (w_count - b_count <= 1))
      else $error("cw_reg_chk: more than one write outstanding");
      assert (ar_count - r_count <= 1)
      else $error("cw_reg_chk: more than one read outstanding");
    end
  end
  /* verilator lint_on BLKSEQ */

  // Environment handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_awvalid && !s_reg_awready |=> s_reg_awvalid && $stable(
      s_reg_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_wvalid && !s_reg_wready |=> s_reg_wvalid && $stable(
      {s_reg_wdata, s_reg_wstrb}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_arvalid && !s_reg_arready |=> s_reg_arvalid && $stable(
      s_reg_araddr
  ));

  // Slave handshakes
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_bvalid && !s_reg_bready |=> s_reg_bvalid && $stable(
      s_reg_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid && !s_reg_rready |=> s_reg_rvalid && $stable(
      {s_reg_rdata, s_reg_rresp}
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_bvalid |-> (s_reg_bresp == 2'b00) || (s_reg_bresp == 2'b10));
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid |-> (s_reg_rresp == 2'b00) || (s_reg_rresp == 2'b10));
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid && (s_reg_rresp == 2'b10) |-> s_reg_rdata == 32'h0);
  a_r_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> ##2 s_reg_rvalid);
  a_b_latency :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs && w_hs |-> ##2 s_reg_bvalid);
  a_no_teardown :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_teardown == '0);

  // Capture the requester's error first, then the tracker's, then a NACK
  a_capture_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && req_err_valid |=>
      u_err.err_code_reg == $past(req_err_code) && !u_err.err_remote_reg);
  a_capture_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && !req_err_valid && trk_err_valid |=>
      u_err.err_code_reg == $past(trk_err_code) && !u_err.err_remote_reg);
  a_capture_nack :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && !req_err_valid && !trk_err_valid |-> nack_rx_valid ##1 u_err.err_remote_reg);

  // Count both origin error sources and both NACK senders in one cycle
  localparam int LocalErr = 1;
  localparam int NackTx = 2;

  logic [31:0] local_err_count;
  logic [31:0] nack_tx_count;

  assign local_err_count = u_err.count_value[LocalErr*32+:32];
  assign nack_tx_count   = u_err.count_value[NackTx*32+:32];

  a_local_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[LocalErr] && local_err_count < 32'hffff_fff0 |=>
      local_err_count ==
      $past(local_err_count) + 32'($past(req_err_valid)) + 32'($past(trk_err_valid)));
  a_nack_tx_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[NackTx] && nack_tx_count < 32'hffff_fff0 |=>
      nack_tx_count == $past(nack_tx_count) + 32'($past(nack_tx)) + 32'($past(rsp_nack_tx)));

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_reg_awready && !s_reg_wready && !s_reg_arready && !s_reg_bvalid && !s_reg_rvalid);

endmodule

bind cw_reg cw_reg_chk u_cw_reg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_reg_awaddr (s_reg_awaddr),
    .s_reg_awvalid(s_reg_awvalid),
    .s_reg_awready(s_reg_awready),
    .s_reg_wdata  (s_reg_wdata),
    .s_reg_wstrb  (s_reg_wstrb),
    .s_reg_wvalid (s_reg_wvalid),
    .s_reg_wready (s_reg_wready),
    .s_reg_bresp  (s_reg_bresp),
    .s_reg_bvalid (s_reg_bvalid),
    .s_reg_bready (s_reg_bready),
    .s_reg_araddr (s_reg_araddr),
    .s_reg_arvalid(s_reg_arvalid),
    .s_reg_arready(s_reg_arready),
    .s_reg_rdata  (s_reg_rdata),
    .s_reg_rresp  (s_reg_rresp),
    .s_reg_rvalid (s_reg_rvalid),
    .s_reg_rready (s_reg_rready),
    .ctx_teardown (ctx_teardown),
    .req_err_valid(req_err_valid),
    .req_err_code (req_err_code),
    .trk_err_valid(trk_err_valid),
    .trk_err_code (trk_err_code),
    .nack_rx_valid(nack_rx_valid),
    .nack_tx      (nack_tx),
    .rsp_nack_tx  (rsp_nack_tx)
);
