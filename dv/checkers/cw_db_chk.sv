// Doorbell decoder checker

module cw_db_chk #(
    parameter integer DB_ID_W  = 8,
    parameter integer AW_DEPTH = 4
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
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    cmdq_space,
    cmdq_space_send,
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

  localparam integer DATA_W = CW_CQ_NTF_EN_LSB;
  localparam integer FIELD_W = CW_CQ_KIND_LSB - CW_CQ_NTF_EN_LSB;
  localparam integer TRACK = 16;
  localparam integer TRACK_PTR_W = $clog2(TRACK);
  localparam integer SRC_CTX_LSB = CW_DB_SRC_CTX_LSB - CW_DB_NTF_EN_LSB;
  localparam integer MGMT_BIT = CW_DB_MGMT_BIT - CW_DB_NTF_EN_LSB;
  localparam integer BYPASS_BIT = CW_DB_BYPASS_BIT - CW_DB_NTF_EN_LSB;
  localparam [CW_AXI_SIZE_W-1:0] SEND_AWSIZE = 3'd5;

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
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire cmdq_space;
  input wire cmdq_space_send;
  input wire [2:0] cmdq_reserve;
  input wire [2:0] cmdq_release;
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
  wire [CW_CQ_KIND_W-1:0] cmd_kind = m_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];
  wire [DATA_W-1:0] cmd_entry_data = m_cmd_data[DATA_W-1:0];
  wire [FIELD_W-1:0] cmd_fields = m_cmd_data[CW_CQ_KIND_LSB-1:DATA_W];

  // Judge the doorbell shape at AW
  wire [CW_CMD_W-1:0] aw_cmd = s_db_awaddr[CW_DB_CMD_LSB+:CW_CMD_W];
  wire aw_rsvd_zero = (s_db_awaddr[CW_DB_RSVD_LSB+:CW_DB_RSVD_W] == '0);
  wire aw_send_legal = aw_rsvd_zero && (aw_cmd == CW_CMD_SEND) &&
      (s_db_awlen == CW_DB_SEND_AWLEN) && (s_db_awsize == SEND_AWSIZE) &&
      (s_db_awburst == CW_AXI_BURST_INCR) && !s_db_awaddr[CW_DB_MGMT_BIT] &&
      !s_db_awaddr[CW_DB_BYPASS_BIT];
  wire aw_single_legal = aw_rsvd_zero && (aw_cmd != CW_CMD_SEND) && (s_db_awlen == '0) &&
      (s_db_awsize == CW_DB_AWSIZE) && (s_db_awburst != 2'b11) &&
      (!s_db_awaddr[CW_DB_MGMT_BIT] || (aw_cmd == CW_CMD_IMM_PUT) || (aw_cmd == CW_CMD_GET));

  // Follow accepted addresses until their last beat
  logic [TRACK-1:0] track_send_reg;
  logic [TRACK-1:0] track_legal_reg;
  logic [CW_AXI_LEN_W-1:0] track_len_reg[0:TRACK-1];
  logic [FIELD_W-1:0] track_fields_reg[0:TRACK-1];
  logic [TRACK_PTR_W-1:0] track_wr_reg;
  logic [TRACK_PTR_W-1:0] track_rd_reg;
  logic [TRACK_PTR_W:0] track_count_reg;
  logic [CW_AXI_LEN_W-1:0] beat_reg;
  logic rest_held_reg;
  logic first_ok_reg;
  logic [CW_BEAT_W-1:0] first_data_reg;

  wire head_live = (track_count_reg != '0);
  wire head_send = head_live && track_send_reg[track_rd_reg];
  wire head_legal = track_legal_reg[track_rd_reg];
  wire head_end = w_hs && head_live && (beat_reg == track_len_reg[track_rd_reg]);
  wire beat_legal = head_send ?
      ((s_db_wstrb == CW_DB_SEND_WSTRB) && s_db_wlast && first_ok_reg) :
      ((s_db_wstrb == CW_DB_WSTRB) && s_db_wlast);

  // Outcome of each burst, two cycles after its last beat
  logic [1:0] done_valid_reg;
  logic [1:0] done_send_reg;
  logic [1:0] done_legal_reg;
  logic [FIELD_W-1:0] done_fields_reg[0:1];
  logic [CW_SEND_W-1:0] done_data_reg[0:1];

  logic done_context_reg;

  // Context flags seen in the check cycle
  wire [FIELD_W-1:0] check_fields = done_fields_reg[0];
  wire [CW_CTX_W-1:0] check_src = check_fields[SRC_CTX_LSB+:CW_CTX_W];
  wire check_rights = check_fields[MGMT_BIT] || check_fields[BYPASS_BIT];
  wire check_context = global_enable && ctx_enable[check_src] && !ctx_teardown[check_src] &&
      (!check_rights || ctx_priv[check_src]);
  wire [CW_SEND_W-1:0] done_data = done_data_reg[1];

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

      if (m_cmd_valid || (cmdq_release != 3'd0)) begin
        assert (reserved >= 32'(cmdq_release) + (m_cmd_valid ? 1 : 0))
        else $error("cw_db_chk: push or release without a reservation");
      end
      reserved = reserved + 32'(cmdq_reserve) - (m_cmd_valid ? 1 : 0) - 32'(cmdq_release);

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

  // Track each burst and its beats
  always @(posedge clk) begin
    if (!rst_n) begin
      track_wr_reg    <= '0;
      track_rd_reg    <= '0;
      track_count_reg <= '0;
      beat_reg        <= '0;
      rest_held_reg   <= 1'b0;
      done_valid_reg  <= '0;
    end else begin
      if (aw_hs) begin
        track_wr_reg <= track_wr_reg + 1'b1;
      end
      if (head_end) begin
        track_rd_reg <= track_rd_reg + 1'b1;
      end
      track_count_reg <= track_count_reg + {{TRACK_PTR_W{1'b0}}, aw_hs} - {{TRACK_PTR_W{1'b0}}, head_end};
      if (w_hs) begin
        beat_reg <= head_end ? '0 : beat_reg + 1'b1;
      end
      if (head_end) begin
        rest_held_reg <= 1'b0;
      end else if (cmdq_reserve == 3'd3) begin
        rest_held_reg <= 1'b1;
      end
      done_valid_reg <= {done_valid_reg[0], head_end};
    end
  end

  // Record the attributes and data of each burst
  always @(posedge clk) begin
    if (aw_hs) begin
      track_send_reg[track_wr_reg]   <= aw_send_legal;
      track_legal_reg[track_wr_reg]  <= aw_send_legal || aw_single_legal;
      track_len_reg[track_wr_reg]    <= s_db_awlen;
      track_fields_reg[track_wr_reg] <= s_db_awaddr[CW_DB_NTF_EN_LSB+:FIELD_W];
    end
    if (w_hs && !head_end) begin
      first_ok_reg   <= (s_db_wstrb == CW_DB_SEND_WSTRB) && !s_db_wlast;
      first_data_reg <= s_db_wdata;
    end
    done_send_reg      <= {done_send_reg[0], head_send};
    done_legal_reg     <= {done_legal_reg[0], head_legal && beat_legal};
    done_fields_reg[0] <= track_fields_reg[track_rd_reg];
    done_fields_reg[1] <= done_fields_reg[0];
    done_data_reg[0]   <= head_send ? {s_db_wdata, first_data_reg} : {256'h0, s_db_wdata};
    done_data_reg[1]   <= done_data_reg[0];
    done_context_reg   <= check_context;
  end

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

  // Queue entries, one at AW and three more for a send
  a_reserve_one :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_hs || mark_hs) == (cmdq_reserve == 3'd1));
  a_reserve_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmdq_reserve == 3'd0) || (cmdq_reserve == 3'd1) || (cmdq_reserve == 3'd3));
  a_reserve_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmdq_reserve == 3'd3 |-> cmdq_space_send && head_send && !rest_held_reg);
  a_release_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmdq_release == 3'd0) || (cmdq_release == 3'd1) || (cmdq_release == 3'd4));
  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(track_count_reg) <= AW_DEPTH);

  // Take no beat of a send before its other three entries are reserved
  a_send_wready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_db_wready && head_send |-> rest_held_reg || (cmdq_reserve == 3'd3));

  // Hold AWREADY low only for a full queue, a full address FIFO, a marker or a send reservation
  a_aw_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && cmdq_space && (32'(track_count_reg) < AW_DEPTH) && !td_mark_valid &&
      (cmdq_reserve != 3'd3) |-> s_db_awready);

  // Queue or refuse every burst two cycles after its last beat
  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] |-> (m_cmd_valid && (cmd_kind == CW_CQ_KIND_CMD)) ||
      (cmdq_release == (done_send_reg[1] ? 3'd4 : 3'd1)));
  a_outcome_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_cmd_valid && (cmd_kind == CW_CQ_KIND_CMD)) || (cmdq_release != 3'd0) |->
      done_valid_reg[1]);
  a_refuse_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] && !done_legal_reg[1] |-> !m_cmd_valid);
  a_push_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] && m_cmd_valid |-> (cmd_fields == done_fields_reg[1]) &&
      (cmd_entry_data == done_data[DATA_W-1:0]));
  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] && done_legal_reg[1] && done_context_reg |-> m_cmd_valid);
  a_push_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] && m_cmd_valid |-> done_context_reg);

  // Write a send's message bytes [63:16] in the next three cycles
  a_send_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_reg[1] && done_send_reg[1] && m_cmd_valid |=>
      m_cmd_valid && (cmd_kind == CW_CQ_KIND_SEND_DATA) &&
      (cmd_entry_data == $past(
      done_data[2*DATA_W-1:DATA_W]
  )) ##1 m_cmd_valid && (cmd_kind == CW_CQ_KIND_SEND_DATA) && (cmd_entry_data == $past(
      done_data[3*DATA_W-1:2*DATA_W], 2
  )) ##1 m_cmd_valid && (cmd_kind == CW_CQ_KIND_SEND_DATA) && (cmd_entry_data == $past(
      done_data[4*DATA_W-1:3*DATA_W], 3
  )));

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
  assert property (@(posedge clk) disable iff (!rst_n) !(m_cmd_valid && (cmdq_release != 3'd0)));
  a_reject :
  assert property (@(posedge clk) disable iff (!rst_n) reject == (cmdq_release != 3'd0));
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_reg |-> b_fifo_ready);

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_db_awready && !s_db_wready && !s_db_arready && !s_db_bvalid && !s_db_rvalid &&
      !m_cmd_valid && (cmdq_release == 3'd0));

endmodule

bind cw_db cw_db_chk #(
    .DB_ID_W (DB_ID_W),
    .AW_DEPTH(AW_DEPTH)
) u_cw_db_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_db_awid      (s_db_awid),
    .s_db_awaddr    (s_db_awaddr),
    .s_db_awlen     (s_db_awlen),
    .s_db_awsize    (s_db_awsize),
    .s_db_awburst   (s_db_awburst),
    .s_db_awvalid   (s_db_awvalid),
    .s_db_awready   (s_db_awready),
    .s_db_wdata     (s_db_wdata),
    .s_db_wstrb     (s_db_wstrb),
    .s_db_wlast     (s_db_wlast),
    .s_db_wvalid    (s_db_wvalid),
    .s_db_wready    (s_db_wready),
    .s_db_bid       (s_db_bid),
    .s_db_bresp     (s_db_bresp),
    .s_db_bvalid    (s_db_bvalid),
    .s_db_bready    (s_db_bready),
    .s_db_arid      (s_db_arid),
    .s_db_arlen     (s_db_arlen),
    .s_db_arvalid   (s_db_arvalid),
    .s_db_arready   (s_db_arready),
    .s_db_rid       (s_db_rid),
    .s_db_rresp     (s_db_rresp),
    .s_db_rlast     (s_db_rlast),
    .s_db_rvalid    (s_db_rvalid),
    .s_db_rready    (s_db_rready),
    .global_enable  (global_enable),
    .ctx_enable     (ctx_enable),
    .ctx_priv       (ctx_priv),
    .ctx_teardown   (ctx_teardown),
    .cmdq_space     (cmdq_space),
    .cmdq_space_send(cmdq_space_send),
    .cmdq_reserve   (cmdq_reserve),
    .cmdq_release   (cmdq_release),
    .m_cmd_valid    (m_cmd_valid),
    .m_cmd_data     (m_cmd_data),
    .td_mark_valid  (td_mark_valid),
    .td_mark_ready  (td_mark_ready),
    .td_mark_ctx    (td_mark_ctx),
    .reject         (reject),
    .resp_valid_reg (resp_valid_reg),
    .b_fifo_ready   (b_fifo_ready)
);
