// Register file checker

module cw_reg_chk (
    clk,
    rst_n,
    s_reg_awaddr,
    s_reg_awvalid,
    s_reg_awready,
    s_reg_wdata,
    s_reg_wstrb,
    s_reg_wvalid,
    s_reg_wready,
    s_reg_bresp,
    s_reg_bvalid,
    s_reg_bready,
    s_reg_araddr,
    s_reg_arvalid,
    s_reg_arready,
    s_reg_rdata,
    s_reg_rresp,
    s_reg_rvalid,
    s_reg_rready,
    ctx_teardown,
    req_err_valid,
    req_err_code,
    trk_err_valid,
    trk_err_code,
    nack_rx_valid,
    ntf_err_valid,
    nack_tx,
    rsp_nack_tx,
    m_inv_valid,
    inv_busy,
    inv_done,
    m_rop_valid,
    m_rop_ready,
    m_rop_write,
    m_rop_ctx,
    m_rop_index,
    m_rop_wdata,
    m_rop_wstrb,
    s_rop_valid,
    m_rcvop_valid,
    m_rcvop_ready,
    m_rcvop_write,
    m_rcvop_ctx,
    m_rcvop_index,
    m_rcvop_wdata,
    m_rcvop_wstrb,
    s_rcvop_valid,
    recv_full,
    td_begin,
    s_mw_valid,
    s_mw_ready,
    s_mw_addr,
    s_mw_data,
    s_mw_strb,
    m_mw_done,
    m_mw_err,
    s_mr_valid,
    s_mr_ready,
    s_mr_addr,
    m_mr_valid,
    m_mr_data,
    m_mr_err,
    td_mark_valid,
    td_mark_ready,
    td_mark_ctx,
    td_marker_done,
    td_ctx,
    td_tags_clear,
    inb_epoch,
    cmp_inb_open,
    rsp_inb_open,
    td_ntf_idle
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_REG_ADDR_W-1:0] s_reg_awaddr;
  input wire s_reg_awvalid;
  input wire s_reg_awready;
  input wire [CW_REG_DATA_W-1:0] s_reg_wdata;
  input wire [CW_REG_STRB_W-1:0] s_reg_wstrb;
  input wire s_reg_wvalid;
  input wire s_reg_wready;
  input wire [CW_AXI_RESP_W-1:0] s_reg_bresp;
  input wire s_reg_bvalid;
  input wire s_reg_bready;
  input wire [CW_REG_ADDR_W-1:0] s_reg_araddr;
  input wire s_reg_arvalid;
  input wire s_reg_arready;
  input wire [CW_REG_DATA_W-1:0] s_reg_rdata;
  input wire [CW_AXI_RESP_W-1:0] s_reg_rresp;
  input wire s_reg_rvalid;
  input wire s_reg_rready;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire req_err_valid;
  input wire [CW_ERR_W-1:0] req_err_code;
  input wire trk_err_valid;
  input wire [CW_ERR_W-1:0] trk_err_code;
  input wire nack_rx_valid;
  input wire ntf_err_valid;
  input wire nack_tx;
  input wire rsp_nack_tx;
  input wire m_inv_valid;
  input wire inv_busy;
  input wire inv_done;
  input wire m_rop_valid;
  input wire m_rop_ready;
  input wire m_rop_write;
  input wire [CW_CTX_W-1:0] m_rop_ctx;
  input wire [CW_ROP_INDEX_W-1:0] m_rop_index;
  input wire [CW_REG_DATA_W-1:0] m_rop_wdata;
  input wire [CW_REG_STRB_W-1:0] m_rop_wstrb;
  input wire s_rop_valid;
  input wire m_rcvop_valid;
  input wire m_rcvop_ready;
  input wire m_rcvop_write;
  input wire [CW_CTX_W-1:0] m_rcvop_ctx;
  input wire [CW_RCVOP_INDEX_W-1:0] m_rcvop_index;
  input wire [CW_REG_DATA_W-1:0] m_rcvop_wdata;
  input wire [CW_REG_STRB_W-1:0] m_rcvop_wstrb;
  input wire s_rcvop_valid;
  input wire recv_full;
  input wire td_begin;
  input wire s_mw_valid;
  input wire s_mw_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mw_addr;
  input wire [CW_REG_DATA_W-1:0] s_mw_data;
  input wire [CW_REG_STRB_W-1:0] s_mw_strb;
  input wire m_mw_done;
  input wire m_mw_err;
  input wire s_mr_valid;
  input wire s_mr_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mr_addr;
  input wire m_mr_valid;
  input wire [CW_REG_DATA_W-1:0] m_mr_data;
  input wire m_mr_err;
  input wire td_mark_valid;
  input wire td_mark_ready;
  input wire [CW_CTX_W-1:0] td_mark_ctx;
  input wire td_marker_done;
  input wire [CW_CTX_W-1:0] td_ctx;
  input wire td_tags_clear;
  input wire inb_epoch;
  input wire [CW_INB_EPOCHS-1:0] cmp_inb_open;
  input wire [CW_INB_EPOCHS-1:0] rsp_inb_open;
  input wire td_ntf_idle;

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
      s_reg_bvalid |-> (s_reg_bresp == CW_AXI_RESP_OKAY) || (s_reg_bresp == CW_AXI_RESP_SLVERR));
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid |-> (s_reg_rresp == CW_AXI_RESP_OKAY) || (s_reg_rresp == CW_AXI_RESP_SLVERR));
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid && (s_reg_rresp == CW_AXI_RESP_SLVERR) |-> s_reg_rdata == 32'h0);

  // Global registers answer exactly two cycles after the access is held
  // Context words 1 to 8 go to the notification engine and 9 to 15 to the receive unit.
  function automatic bit ring_reg(logic [1:0] region, logic [3:0] word);
    return region == 2'b01 && word >= 4'd1;
  endfunction

  // Track the write until its B
  wire aw_ring = ring_reg(s_reg_awaddr[15:14], s_reg_awaddr[5:2]);
  logic aw_seen;
  logic w_seen;
  logic aw_seen_ring;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      w_seen  <= 1'b0;
    end else if (b_hs) begin
      aw_seen <= 1'b0;
      w_seen  <= 1'b0;
    end else begin
      if (aw_hs) aw_seen <= 1'b1;
      if (w_hs) w_seen <= 1'b1;
    end
    if (aw_hs) aw_seen_ring <= aw_ring;
  end

  wire wr_held = (aw_hs || aw_seen) && (w_hs || w_seen) && (aw_hs || w_hs);
  wire ar_local = !ring_reg(s_reg_araddr[15:14], s_reg_araddr[5:2]);
  wire aw_local = aw_hs ? !aw_ring : !aw_seen_ring;

  a_r_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_hs && ar_local |=> !s_reg_rvalid ##1 s_reg_rvalid);
  a_b_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_held && aw_local |=> !s_reg_bvalid ##1 s_reg_bvalid);

  // Management accesses take the register bus only in a cycle the slave leaves free
  a_mgmt_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.mw_issue || u_issue.mr_issue |->
      !u_issue.axi_wr_issue && !u_issue.axi_rd_issue && !(u_issue.mw_issue && u_issue.mr_issue));

  // Capture the requester's error first, then the tracker's, then a NACK,
  // then a notification write error
  a_capture_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && req_err_valid |=>
      u_err.err_code_reg == $past(
      req_err_code
  ) && !u_err.err_remote_reg);
  a_capture_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && !req_err_valid && trk_err_valid |=>
      u_err.err_code_reg == $past(
      trk_err_code
  ) && !u_err.err_remote_reg);
  a_capture_nack :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && !req_err_valid && !trk_err_valid && nack_rx_valid |=> u_err.err_remote_reg);
  a_capture_ntf :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.capture && !req_err_valid && !trk_err_valid && !nack_rx_valid |->
      ntf_err_valid ##1 (u_err.err_code_reg == CW_ERR_NTF_WRITE && !u_err.err_remote_reg &&
                         u_err.err_node_reg == '0));

  // Count both origin error sources and both NACK senders in one cycle
  localparam int LocalErr = 1;
  localparam int NackTx = 2;
  localparam int NtfErr = 9;
  localparam int RecvFull = 10;

  logic [31:0] local_err_count;
  logic [31:0] nack_tx_count;

  assign local_err_count = u_err.count_value[LocalErr*32+:32];
  assign nack_tx_count   = u_err.count_value[NackTx*32+:32];

  logic [31:0] ntf_err_count;
  assign ntf_err_count = u_err.count_value[NtfErr*32+:32];

  a_ntf_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[NtfErr] && ntf_err_count < 32'hffff_fff0 |=>
      ntf_err_count == $past(
      ntf_err_count
  ) + 32'($past(
      ntf_err_valid
  )));

  logic [31:0] recv_full_count;
  assign recv_full_count = u_err.count_value[RecvFull*32+:32];

  a_recv_full_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[RecvFull] && recv_full_count < 32'hffff_fff0 |=>
      recv_full_count == $past(
      recv_full_count
  ) + 32'($past(
      recv_full
  )));
  a_recv_full_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_err.count_clear[RecvFull] |=> recv_full_count == 32'($past(
      recv_full
  )));

  a_local_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[LocalErr] && local_err_count < 32'hffff_fff0 |=>
      local_err_count ==
      $past(
      local_err_count
  ) + 32'($past(
      req_err_valid
  )) + 32'($past(
      trk_err_valid
  )));
  a_nack_tx_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_err.count_clear[NackTx] && nack_tx_count < 32'hffff_fff0 |=>
      nack_tx_count == $past(
      nack_tx_count
  ) + 32'($past(
      nack_tx
  )) + 32'($past(
      rsp_nack_tx
  )));

  // Invalidation commands only to an idle unit, one pulse each
  a_inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) m_inv_valid |-> !inv_busy);
  a_inv_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_inv_valid |=> !m_inv_valid);

  // A pulse counts as busy until the unit shows busy or done
  logic inv_unseen;
  always @(posedge clk) begin
    if (!rst_n) inv_unseen <= 1'b0;
    else if (m_inv_valid) inv_unseen <= 1'b1;
    else if (inv_busy || inv_done) inv_unseen <= 1'b0;
  end
  a_inv_unseen :
  assert property (@(posedge clk) disable iff (!rst_n) m_inv_valid |-> !inv_unseen);

  // One ring operation at a time, each answered once
  int unsigned rop_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      rop_open <= 0;
    end else begin
      rop_open <= rop_open + ((m_rop_valid && m_rop_ready) ? 1 : 0) - (s_rop_valid ? 1 : 0);
    end
  end

  a_rop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rop_valid && !m_rop_ready |=> m_rop_valid && $stable(
      {m_rop_write, m_rop_ctx, m_rop_index, m_rop_wdata, m_rop_wstrb}
  ));
  a_rop_single :
  assert property (@(posedge clk) disable iff (!rst_n) m_rop_valid |-> rop_open == 0);
  a_rop_answer :
  assert property (@(posedge clk) disable iff (!rst_n) s_rop_valid |-> rop_open == 1);

  // One engine operation at a time across both engines
  int unsigned rcvop_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      rcvop_open <= 0;
    end else begin
      rcvop_open <= rcvop_open + ((m_rcvop_valid && m_rcvop_ready) ? 1 : 0) -
          (s_rcvop_valid ? 1 : 0);
    end
  end

  a_rcvop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcvop_valid && !m_rcvop_ready |=> m_rcvop_valid && $stable(
      {m_rcvop_write, m_rcvop_ctx, m_rcvop_index, m_rcvop_wdata, m_rcvop_wstrb}
  ));
  a_rcvop_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcvop_valid |-> rcvop_open == 0 && rop_open == 0 && !m_rop_valid);
  a_rcvop_answer :
  assert property (@(posedge clk) disable iff (!rst_n) s_rcvop_valid |-> rcvop_open == 1);
  a_rcvop_index :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcvop_valid |-> m_rcvop_index <= 3'd6);
  a_rop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) m_rop_valid |-> rcvop_open == 0);

  // Receive registers answer within 16 cycles of the held access
  int unsigned engine_wait;
  always @(posedge clk) begin
    if (!rst_n || !u_issue.busy_reg || !u_issue.rop_rcv_reg) engine_wait <= 0;
    else engine_wait <= engine_wait + 1;
  end
  a_engine_latency :
  assert property (@(posedge clk) disable iff (!rst_n) engine_wait < 16);

  // Signal each teardown start once, as td_ctx shows its context
  a_td_begin_start :
  assert property (@(posedge clk) disable iff (!rst_n) td_begin == $past(
      u_td.start
  ));
  a_td_begin_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) td_begin |-> td_ctx == u_td.ctx_reg &&
      ctx_teardown[td_ctx]);

  // Management handshakes and one answer per access
  int unsigned mw_open;
  int unsigned mr_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      mw_open <= 0;
      mr_open <= 0;
    end else begin
      mw_open <= mw_open + ((s_mw_valid && s_mw_ready) ? 1 : 0) - (m_mw_done ? 1 : 0);
      mr_open <= mr_open + ((s_mr_valid && s_mr_ready) ? 1 : 0) - (m_mr_valid ? 1 : 0);
    end
  end

  a_mw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mw_valid && !s_mw_ready |=> s_mw_valid && $stable(
      {s_mw_addr, s_mw_data, s_mw_strb}
  ));
  a_mr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mr_valid && !s_mr_ready |=> s_mr_valid && $stable(
      s_mr_addr
  ));
  a_mw_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_mw_done |-> mw_open == 1);
  a_mr_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_mr_valid |-> mr_open == 1);
  a_mw_single :
  assert property (@(posedge clk) disable iff (!rst_n) mw_open <= 1);
  a_mr_single :
  assert property (@(posedge clk) disable iff (!rst_n) mr_open <= 1);
  a_mw_err_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_mw_err |-> m_mw_done);
  a_mr_err_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_mr_err |-> m_mr_valid && m_mr_data == 32'h0);

  // Teardown of one context at a time, the epoch flips as it starts
  wire  td_running = |ctx_teardown;
  logic td_marker_seen;
  always @(posedge clk) begin
    if (!rst_n || !td_running) td_marker_seen <= 1'b0;
    else if (td_marker_done) td_marker_seen <= 1'b1;
  end

  wire td_old_epoch = !inb_epoch;
  wire td_can_end = (td_marker_seen || td_marker_done) && td_tags_clear &&
      !cmp_inb_open[td_old_epoch] && !rsp_inb_open[td_old_epoch] && td_ntf_idle;

  a_td_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_teardown));
  a_td_flag_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) td_running |-> ctx_teardown[td_ctx]);
  a_td_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      td_running
  ) == (inb_epoch != $past(
      inb_epoch
  )));
  a_td_end_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) td_running && td_can_end |=> !td_running);
  a_td_end_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) td_running && !td_can_end |=> td_running);
  a_td_end_disables :
  assert property (@(posedge clk) disable iff (!rst_n)
      td_running && td_can_end |=> !u_ctx.enable_reg[$past(
      td_ctx
  )]);
  a_td_mark_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      td_mark_valid && !td_mark_ready |=> td_mark_valid && $stable(
      td_mark_ctx
  ));
  a_td_mark_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) td_mark_valid |-> td_running && td_mark_ctx == td_ctx);

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_reg_awready && !s_reg_wready && !s_reg_arready && !s_reg_bvalid && !s_reg_rvalid &&
      !s_mw_ready && !s_mr_ready && !m_rop_valid && !m_rcvop_valid && !td_begin && !td_mark_valid);

endmodule

bind cw_reg cw_reg_chk u_cw_reg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_reg_awaddr  (s_reg_awaddr),
    .s_reg_awvalid (s_reg_awvalid),
    .s_reg_awready (s_reg_awready),
    .s_reg_wdata   (s_reg_wdata),
    .s_reg_wstrb   (s_reg_wstrb),
    .s_reg_wvalid  (s_reg_wvalid),
    .s_reg_wready  (s_reg_wready),
    .s_reg_bresp   (s_reg_bresp),
    .s_reg_bvalid  (s_reg_bvalid),
    .s_reg_bready  (s_reg_bready),
    .s_reg_araddr  (s_reg_araddr),
    .s_reg_arvalid (s_reg_arvalid),
    .s_reg_arready (s_reg_arready),
    .s_reg_rdata   (s_reg_rdata),
    .s_reg_rresp   (s_reg_rresp),
    .s_reg_rvalid  (s_reg_rvalid),
    .s_reg_rready  (s_reg_rready),
    .ctx_teardown  (ctx_teardown),
    .req_err_valid (req_err_valid),
    .req_err_code  (req_err_code),
    .trk_err_valid (trk_err_valid),
    .trk_err_code  (trk_err_code),
    .nack_rx_valid (nack_rx_valid),
    .ntf_err_valid (ntf_err_valid),
    .nack_tx       (nack_tx),
    .rsp_nack_tx   (rsp_nack_tx),
    .m_inv_valid   (m_inv_valid),
    .inv_busy      (inv_busy),
    .inv_done      (inv_done),
    .m_rop_valid   (m_rop_valid),
    .m_rop_ready   (m_rop_ready),
    .m_rop_write   (m_rop_write),
    .m_rop_ctx     (m_rop_ctx),
    .m_rop_index   (m_rop_index),
    .m_rop_wdata   (m_rop_wdata),
    .m_rop_wstrb   (m_rop_wstrb),
    .s_rop_valid   (s_rop_valid),
    .m_rcvop_valid (m_rcvop_valid),
    .m_rcvop_ready (m_rcvop_ready),
    .m_rcvop_write (m_rcvop_write),
    .m_rcvop_ctx   (m_rcvop_ctx),
    .m_rcvop_index (m_rcvop_index),
    .m_rcvop_wdata (m_rcvop_wdata),
    .m_rcvop_wstrb (m_rcvop_wstrb),
    .s_rcvop_valid (s_rcvop_valid),
    .recv_full     (recv_full),
    .td_begin      (td_begin),
    .s_mw_valid    (s_mw_valid),
    .s_mw_ready    (s_mw_ready),
    .s_mw_addr     (s_mw_addr),
    .s_mw_data     (s_mw_data),
    .s_mw_strb     (s_mw_strb),
    .m_mw_done     (m_mw_done),
    .m_mw_err      (m_mw_err),
    .s_mr_valid    (s_mr_valid),
    .s_mr_ready    (s_mr_ready),
    .s_mr_addr     (s_mr_addr),
    .m_mr_valid    (m_mr_valid),
    .m_mr_data     (m_mr_data),
    .m_mr_err      (m_mr_err),
    .td_mark_valid (td_mark_valid),
    .td_mark_ready (td_mark_ready),
    .td_mark_ctx   (td_mark_ctx),
    .td_marker_done(td_marker_done),
    .td_ctx        (td_ctx),
    .td_tags_clear (td_tags_clear),
    .inb_epoch     (inb_epoch),
    .cmp_inb_open  (cmp_inb_open),
    .rsp_inb_open  (rsp_inb_open),
    .td_ntf_idle   (td_ntf_idle)
);
