// Doorbell decoder checker

module cw_db_chk #(
    parameter integer DB_ID_W = 8
) (
    clk,
    rst_n,
    s_db_awid,
    s_db_awaddr,
    s_db_awlen,
    s_db_awsize,
    s_db_awburst,
    s_db_awvalid,
    s_db_awready,
    s_db_wdata,
    s_db_wstrb,
    s_db_wlast,
    s_db_wvalid,
    s_db_wready,
    s_db_bid,
    s_db_bresp,
    s_db_bvalid,
    s_db_bready,
    s_db_arid,
    s_db_arlen,
    s_db_arvalid,
    s_db_arready,
    s_db_rid,
    s_db_rresp,
    s_db_rlast,
    s_db_rvalid,
    s_db_rready,
    cmdq_space,
    cmdq_reserve,
    cmdq_release,
    m_cmd_valid,
    m_cmd_data,
    td_mark_valid,
    td_mark_ready,
    td_mark_ctx,
    reject,
    resp_valid_reg,
    b_fifo_ready
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DB_ID_W-1:0] s_db_awid;
  input wire [CW_ADDR_W-1:0] s_db_awaddr;
  input wire [CW_AXI_LEN_W-1:0] s_db_awlen;
  input wire [CW_AXI_SIZE_W-1:0] s_db_awsize;
  input wire [CW_AXI_BURST_W-1:0] s_db_awburst;
  input wire s_db_awvalid;
  input wire s_db_awready;
  input wire [CW_BEAT_W-1:0] s_db_wdata;
  input wire [CW_STRB_W-1:0] s_db_wstrb;
  input wire s_db_wlast;
  input wire s_db_wvalid;
  input wire s_db_wready;
  input wire [DB_ID_W-1:0] s_db_bid;
  input wire [CW_AXI_RESP_W-1:0] s_db_bresp;
  input wire s_db_bvalid;
  input wire s_db_bready;
  input wire [DB_ID_W-1:0] s_db_arid;
  input wire [CW_AXI_LEN_W-1:0] s_db_arlen;
  input wire s_db_arvalid;
  input wire s_db_arready;
  input wire [DB_ID_W-1:0] s_db_rid;
  input wire [CW_AXI_RESP_W-1:0] s_db_rresp;
  input wire s_db_rlast;
  input wire s_db_rvalid;
  input wire s_db_rready;
  input wire cmdq_space;
  input wire cmdq_reserve;
  input wire cmdq_release;
  input wire m_cmd_valid;
  input wire [CW_CQ_W-1:0] m_cmd_data;
  input wire td_mark_valid;
  input wire td_mark_ready;
  input wire [CW_CTX_W-1:0] td_mark_ctx;
  input wire reject;
  input wire resp_valid_reg;
  input wire b_fifo_ready;

  wire aw_hs = s_db_awvalid && s_db_awready;
  wire w_hs = s_db_wvalid && s_db_wready;
  wire b_hs = s_db_bvalid && s_db_bready;
  wire ar_hs = s_db_arvalid && s_db_arready;
  wire r_hs = s_db_rvalid && s_db_rready;
  wire mark_hs = td_mark_valid && td_mark_ready;

  // Queue entry fields
  wire [CW_CMD_W-1:0] cmd_code = m_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W];
  wire cmd_mgmt = m_cmd_data[CW_CQ_MGMT_BIT];
  wire [CW_CTX_W-1:0] cmd_src_ctx = m_cmd_data[CW_CQ_SRC_CTX_LSB+:CW_CTX_W];

  // Track bursts from AW to B
  // The model updates in program order within an edge, so blocking
  // assignments are intended here.
  /* verilator lint_off BLKSEQ */
  logic [DB_ID_W-1:0] b_order[$];
  logic [CW_AXI_LEN_W-1:0] w_len[$];
  int unsigned w_beat;
  int unsigned reserved;
  int unsigned r_left;
  logic r_busy;
  logic [DB_ID_W-1:0] r_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_order.delete();
      w_len.delete();
      w_beat   = 0;
      reserved = 0;
      r_busy   = 1'b0;
      r_left   = 0;
    end else begin
      if (s_db_wready) begin
        assert (w_len.size() > 0)
        else $error("cw_db_chk: WREADY without an accepted AW");
      end
      if (w_hs && (w_len.size() > 0)) begin
        if (w_beat == 32'(w_len[0])) begin
          void'(w_len.pop_front());
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      if (b_hs) begin
        assert (b_order.size() > 0)
        else $error("cw_db_chk: B without an AW");
        if (b_order.size() > 0) begin
          assert (s_db_bid == b_order[0])
          else $error("cw_db_chk: B ID %0h out of AW order, expected %0h", s_db_bid, b_order[0]);
          void'(b_order.pop_front());
        end
      end
      if (mark_hs) begin
        assert (w_len.size() == 0)
        else
          $error(
              "cw_db_chk: marker queued ahead of %0d doorbells still waiting for W", w_len.size()
          );
      end
      if (aw_hs) begin
        b_order.push_back(s_db_awid);
        w_len.push_back(s_db_awlen);
      end

      if (m_cmd_valid || cmdq_release) begin
        assert (reserved > 0)
        else $error("cw_db_chk: push or release without a reservation");
      end
      reserved = reserved + (cmdq_reserve ? 1 : 0) - (m_cmd_valid ? 1 : 0) - (cmdq_release ? 1 : 0);

      if (r_hs) begin
        assert (r_busy)
        else $error("cw_db_chk: R beat without an AR");
        assert (s_db_rid == r_id)
        else $error("cw_db_chk: RID %0h, AR had %0h", s_db_rid, r_id);
        assert (s_db_rlast == (r_left == 0))
        else $error("cw_db_chk: RLAST wrong, %0d beats left", r_left);
        if (r_left == 0) begin
          r_busy = 1'b0;
        end else begin
          r_left = r_left - 1;
        end
      end
      if (ar_hs) begin
        r_busy = 1'b1;
        r_left = 32'(s_db_arlen);
        r_id   = s_db_arid;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Environment handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_awvalid && !s_db_awready |=> s_db_awvalid &&
      $stable(
      {s_db_awid, s_db_awaddr, s_db_awlen, s_db_awsize, s_db_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_wvalid && !s_db_wready |=> s_db_wvalid &&
      $stable(
      {s_db_wdata, s_db_wstrb, s_db_wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_arvalid && !s_db_arready |=> s_db_arvalid && $stable(
      {s_db_arid, s_db_arlen}
  ));

  // Decoder handshakes
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_bvalid && !s_db_bready |=> s_db_bvalid && $stable(
      {s_db_bid, s_db_bresp}
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_rvalid && !s_db_rready |=> s_db_rvalid &&
      $stable(
      {s_db_rid, s_db_rresp, s_db_rlast}
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_bvalid |-> (s_db_bresp == CW_AXI_RESP_OKAY) || (s_db_bresp == CW_AXI_RESP_SLVERR));
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_rvalid |-> s_db_rresp == CW_AXI_RESP_SLVERR);

  // Queue slots
  a_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) cmdq_reserve == (aw_hs || mark_hs));

  // Teardown markers
  a_mark_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      td_mark_valid && !td_mark_ready |=> td_mark_valid && $stable(
      td_mark_ctx
  ));
  a_mark_ready :
  assert property (@(posedge clk) disable iff (!rst_n) td_mark_ready |-> td_mark_valid);
  a_mark_blocks_aw :
  assert property (@(posedge clk) disable iff (!rst_n) td_mark_valid |-> !s_db_awready);
  a_mark_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_hs |=> m_cmd_valid && (m_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] == CW_CQ_KIND_MARKER) &&
      (cmd_src_ctx == $past(
      td_mark_ctx
  )) && (m_cmd_data[CW_CQ_MGMT_BIT:0] == '0) &&
      (m_cmd_data[CW_CQ_KIND_LSB-1:CW_CQ_DST_CTX_LSB] == '0));
  a_marker_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmd_valid && (m_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] == CW_CQ_KIND_MARKER) |-> $past(
      mark_hs
  ));

  // Management only on immediate puts and gets
  a_mgmt_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmd_valid && cmd_mgmt |-> (cmd_code == CW_CMD_IMM_PUT) || (cmd_code == CW_CMD_GET));
  a_aw_space :
  assert property (@(posedge clk) disable iff (!rst_n) s_db_awready |-> cmdq_space);
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_cmd_valid && cmdq_release));
  a_reject :
  assert property (@(posedge clk) disable iff (!rst_n) reject == cmdq_release);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_reg |-> b_fifo_ready);

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_db_awready && !s_db_wready && !s_db_arready && !s_db_bvalid && !s_db_rvalid &&
      !m_cmd_valid && !cmdq_release);

endmodule

bind cw_db cw_db_chk #(
    .DB_ID_W(DB_ID_W)
) u_cw_db_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_db_awid     (s_db_awid),
    .s_db_awaddr   (s_db_awaddr),
    .s_db_awlen    (s_db_awlen),
    .s_db_awsize   (s_db_awsize),
    .s_db_awburst  (s_db_awburst),
    .s_db_awvalid  (s_db_awvalid),
    .s_db_awready  (s_db_awready),
    .s_db_wdata    (s_db_wdata),
    .s_db_wstrb    (s_db_wstrb),
    .s_db_wlast    (s_db_wlast),
    .s_db_wvalid   (s_db_wvalid),
    .s_db_wready   (s_db_wready),
    .s_db_bid      (s_db_bid),
    .s_db_bresp    (s_db_bresp),
    .s_db_bvalid   (s_db_bvalid),
    .s_db_bready   (s_db_bready),
    .s_db_arid     (s_db_arid),
    .s_db_arlen    (s_db_arlen),
    .s_db_arvalid  (s_db_arvalid),
    .s_db_arready  (s_db_arready),
    .s_db_rid      (s_db_rid),
    .s_db_rresp    (s_db_rresp),
    .s_db_rlast    (s_db_rlast),
    .s_db_rvalid   (s_db_rvalid),
    .s_db_rready   (s_db_rready),
    .cmdq_space    (cmdq_space),
    .cmdq_reserve  (cmdq_reserve),
    .cmdq_release  (cmdq_release),
    .m_cmd_valid   (m_cmd_valid),
    .m_cmd_data    (m_cmd_data),
    .td_mark_valid (td_mark_valid),
    .td_mark_ready (td_mark_ready),
    .td_mark_ctx   (td_mark_ctx),
    .reject        (reject),
    .resp_valid_reg(resp_valid_reg),
    .b_fifo_ready  (b_fifo_ready)
);
