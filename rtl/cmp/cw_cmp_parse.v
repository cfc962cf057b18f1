// Completer header parse

module cw_cmp_parse (
    clk,
    rst_n,
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    inb_epoch,
    mon_req_valid,
    mon_req_data,
    mon_req_head,
    mon_req_tail,
    mon_req_abort,
    req_pop,
    pkt_finish,
    pkt_ended,
    pkt_cut,
    pkt_avail,
    lookup_push,
    lookup_page,
    lookup_ctx,
    slot_push,
    slot_ctx,
    charge_valid,
    charge_epoch,
    op_valid,
    op_pop,
    op_imm,
    op_err,
    op_addr,
    op_len,
    op_beats,
    op_last_lane,
    op_src_node,
    op_src_ctx,
    op_dst_ctx,
    op_inc,
    op_cmd,
    op_tag,
    op_gen,
    op_xlat,
    op_slot,
    op_notify,
    op_ntf_put,
    op_mgmt,
    op_irq,
    op_epoch,
    op_ntf_en,
    op_count
);

  `include "cw_rma_defs.vh"

  localparam integer QUEUE_DEPTH = CW_CMP_QUEUE_DEPTH;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam integer LANE_W = $clog2(CW_STRB_W);
  localparam integer BEATS_W = CW_LEN_W - LANE_W;
  localparam integer FLIT_BEATS = CW_FLIT_W / CW_BEAT_W;
  localparam integer AVAIL_W = $clog2(CW_INGRESS_REQ_FLITS * FLIT_BEATS + 1);
  localparam integer WORD_BYTES = CW_WORD_W / 8;
  localparam integer WORD_BYTE_W = $clog2(WORD_BYTES);
  localparam integer REG_BYTE_W = $clog2(CW_REG_STRB_W);

  input wire clk;
  input wire rst_n;

  // Configuration and context state
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire inb_epoch;

  // Request VC ingress monitor
  input wire mon_req_valid;
  input wire [CW_BEAT_W-1:0] mon_req_data;
  input wire mon_req_head;
  input wire mon_req_tail;
  input wire mon_req_abort;

  // Write engine progress
  input wire req_pop;
  input wire pkt_finish;
  output wire pkt_ended;
  output wire pkt_cut;
  output wire [AVAIL_W-1:0] pkt_avail;

  // Destination lookups in header order
  output wire lookup_push;
  output wire [CW_PAGE_NUM_W-1:0] lookup_page;
  output wire [CW_CTX_W-1:0] lookup_ctx;

  // Receive slot requests in header order
  output wire slot_push;
  output wire [CW_CTX_W-1:0] slot_ctx;

  // Inbound count charge
  output wire charge_valid;
  output wire charge_epoch;

  // Operation queue head
  output wire op_valid;
  input wire op_pop;
  output wire op_imm;
  output wire [CW_ERR_W-1:0] op_err;
  output wire [CW_ADDR_W-1:0] op_addr;
  output wire [CW_LEN_W-1:0] op_len;
  output wire [BEATS_W-1:0] op_beats;
  output wire [LANE_W-1:0] op_last_lane;
  output wire [CW_NODE_W-1:0] op_src_node;
  output wire [CW_CTX_W-1:0] op_src_ctx;
  output wire [CW_CTX_W-1:0] op_dst_ctx;
  output wire [CW_INC_W-1:0] op_inc;
  output wire [CW_CMD_W-1:0] op_cmd;
  output wire [CW_TAG_W-1:0] op_tag;
  output wire [CW_GEN_W-1:0] op_gen;
  output wire op_xlat;
  output wire op_slot;
  output wire op_notify;
  output wire op_ntf_put;
  output wire op_mgmt;
  output wire op_irq;
  output wire op_epoch;
  output wire [CW_NTF_EN_W-1:0] op_ntf_en;

  // Queue state for the checker
  output wire [QUEUE_COUNT_W-1:0] op_count;

  localparam integer SEQUENCE_W = 7;
  localparam integer SEQUENCES = 1 << SEQUENCE_W;

  // Beat and lane steps
  localparam [BEATS_W-1:0] ONE_BEAT = {{(BEATS_W - 1) {1'b0}}, 1'b1};
  localparam [BEATS_W-1:0] HEADER_BEATS = FLIT_BEATS[BEATS_W-1:0];
  localparam [LANE_W-1:0] ONE_LANE = {{(LANE_W - 1) {1'b0}}, 1'b1};
  localparam integer SEND_BEAT_COUNT = CW_SEND_BYTES / CW_STRB_W;
  localparam [BEATS_W-1:0] SEND_BEATS = SEND_BEAT_COUNT[BEATS_W-1:0];
  localparam [LANE_W-1:0] LAST_LANE = {LANE_W{1'b1}};
  localparam [CW_LEN_W-1:0] SEND_LEN = CW_SEND_BYTES[CW_LEN_W-1:0];

  // Lay out a queue entry
  localparam integer OP_IMM_BIT = 0;
  localparam integer OP_ERR_LSB = 1;
  localparam integer OP_ADDR_LSB = OP_ERR_LSB + CW_ERR_W;
  localparam integer OP_LEN_LSB = OP_ADDR_LSB + CW_ADDR_W;
  localparam integer OP_BEATS_LSB = OP_LEN_LSB + CW_LEN_W;
  localparam integer OP_LANE_LSB = OP_BEATS_LSB + BEATS_W;
  localparam integer OP_SRC_NODE_LSB = OP_LANE_LSB + LANE_W;
  localparam integer OP_SRC_CTX_LSB = OP_SRC_NODE_LSB + CW_NODE_W;
  localparam integer OP_DST_CTX_LSB = OP_SRC_CTX_LSB + CW_CTX_W;
  localparam integer OP_INC_LSB = OP_DST_CTX_LSB + CW_CTX_W;
  localparam integer OP_CMD_LSB = OP_INC_LSB + CW_INC_W;
  localparam integer OP_TAG_LSB = OP_CMD_LSB + CW_CMD_W;
  localparam integer OP_GEN_LSB = OP_TAG_LSB + CW_TAG_W;
  localparam integer OP_XLAT_BIT = OP_GEN_LSB + CW_GEN_W;
  localparam integer OP_SLOT_BIT = OP_XLAT_BIT + 1;
  localparam integer OP_NOTIFY_BIT = OP_SLOT_BIT + 1;
  localparam integer OP_NTF_PUT_BIT = OP_NOTIFY_BIT + 1;
  localparam integer OP_MGMT_BIT = OP_NTF_PUT_BIT + 1;
  localparam integer OP_IRQ_BIT = OP_MGMT_BIT + 1;
  localparam integer OP_EPOCH_BIT = OP_IRQ_BIT + 1;
  localparam integer OP_NTF_EN_LSB = OP_EPOCH_BIT + 1;
  localparam integer OP_W = OP_NTF_EN_LSB + CW_NTF_EN_W;

  // Decode raw header fields
  wire [CW_PKT_TYPE_W-1:0] mon_type = mon_req_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
  wire [CW_ADDR_W-1:0] mon_addr = mon_req_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
  wire [CW_LEN_W-1:0] mon_len = mon_req_data[CW_HDR_LEN_LSB+:CW_LEN_W];
  wire [CW_CTX_W-1:0] mon_dst_ctx = mon_req_data[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
  wire mon_is_put = (mon_type == CW_PKT_PUT);
  wire mon_is_imm = (mon_type == CW_PKT_IMM_PUT);
  wire mon_is_ntf = (mon_type == CW_PKT_NTF_PUT);
  wire mon_is_send = (mon_type == CW_PKT_SEND);
  wire mon_is_put_type = mon_is_put || mon_is_imm || mon_is_ntf || mon_is_send;
  wire mon_mgmt = mon_req_data[CW_HDR_MGMT_BIT];
  wire mon_bypass = mon_req_data[CW_HDR_BYPASS_BIT];

  // Track monitor framing
  reg put_open_reg;
  reg check_reg;
  reg [BEATS_W-1:0] remaining_reg;
  reg [AVAIL_W-1:0] avail_reg;
  reg [SEQUENCE_W-1:0] end_seq_reg;
  reg [SEQUENCE_W-1:0] finish_seq_reg;
  reg [SEQUENCES-1:0] cut_reg;
  reg head_cut_reg;

  // Payload beat count and lane span
  // Only the beat count of the sum is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW_LEN_W:0] span = {{(CW_LEN_W + 1 - LANE_W) {1'b0}}, mon_addr[LANE_W-1:0]} +
      {1'b0, mon_len} + {{(CW_LEN_W + 1 - LANE_W) {1'b0}}, {LANE_W{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  // A send always carries one full flit, whatever its length and address fields hold.
  wire [BEATS_W-1:0] payload_beats = mon_is_imm ? ONE_BEAT :
      (mon_is_send ? SEND_BEATS : span[CW_LEN_W-1:LANE_W]);
  wire [LANE_W-1:0] last_lane = mon_is_send ? LAST_LANE :
      (mon_addr[LANE_W-1:0] + mon_len[LANE_W-1:0] - ONE_LANE);
  wire [BEATS_W-1:0] packet_beats = HEADER_BEATS + (mon_is_imm ? {BEATS_W{1'b0}} :
      payload_beats + {{(BEATS_W - 1) {1'b0}}, payload_beats[0]});

  wire mon_put_head = mon_req_valid && mon_req_head && mon_is_put_type;
  wire mon_put_body = mon_req_valid && !mon_req_head && put_open_reg;
  wire mon_put_beat = mon_put_head || mon_put_body;

  // End an open put at a new head
  wire end_open = mon_req_valid && mon_req_head && put_open_reg;
  wire end_this = (mon_put_head || mon_put_body) && mon_req_tail;
  wire end_this_cut = mon_req_abort || mon_req_head || (check_reg && (remaining_reg != ONE_BEAT));
  wire [SEQUENCE_W-1:0] end_this_seq = end_seq_reg + {{(SEQUENCE_W - 1) {1'b0}}, end_open};

  // Keep the cut flag of the oldest unfinished packet in a flop, because a wide select on
  // the write engine's ready path misses timing. Both candidates are formed ahead of the
  // finish pulse, and a flag written in the same cycle is forwarded.
  wire [SEQUENCE_W-1:0] finish_seq_plus = finish_seq_reg + 1'b1;
  wire head_cut_stay = (end_this && (end_this_seq == finish_seq_reg)) ? end_this_cut :
      ((end_open && (end_seq_reg == finish_seq_reg)) || head_cut_reg);
  wire head_cut_move = (end_this && (end_this_seq == finish_seq_plus)) ? end_this_cut :
      ((end_open && (end_seq_reg == finish_seq_plus)) || cut_reg[finish_seq_plus]);

  always @(posedge clk) begin
    if (!rst_n) begin
      put_open_reg <= 1'b0;
      check_reg <= 1'b0;
      remaining_reg <= {BEATS_W{1'b0}};
      avail_reg <= {AVAIL_W{1'b0}};
      end_seq_reg <= {SEQUENCE_W{1'b0}};
      finish_seq_reg <= {SEQUENCE_W{1'b0}};
      cut_reg <= {SEQUENCES{1'b0}};
      head_cut_reg <= 1'b0;
    end else begin
      if (mon_req_valid && mon_req_head) begin
        put_open_reg <= mon_is_put_type && !mon_req_tail;
        check_reg <= mon_is_put || mon_is_imm || mon_is_send;
        remaining_reg <= packet_beats - ONE_BEAT;
      end else if (mon_put_body) begin
        put_open_reg <= !mon_req_tail;
        if (remaining_reg != {BEATS_W{1'b0}}) begin
          remaining_reg <= remaining_reg - ONE_BEAT;
        end
      end

      avail_reg <= avail_reg + {{(AVAIL_W - 1) {1'b0}}, mon_put_beat} -
          {{(AVAIL_W - 1) {1'b0}}, req_pop};

      if (end_open) begin
        cut_reg[end_seq_reg] <= 1'b1;
      end
      if (end_this) begin
        cut_reg[end_this_seq] <= end_this_cut;
      end
      end_seq_reg <= end_seq_reg + {{(SEQUENCE_W - 1) {1'b0}}, end_open} +
          {{(SEQUENCE_W - 1) {1'b0}}, end_this};

      if (pkt_finish) begin
        finish_seq_reg <= finish_seq_plus;
        head_cut_reg   <= head_cut_move;
      end else begin
        head_cut_reg <= head_cut_stay;
      end
    end
  end

  assign pkt_ended = (end_seq_reg != finish_seq_reg);
  assign pkt_cut   = head_cut_reg;
  assign pkt_avail = avail_reg;

  // Look up put destinations
  wire mon_xlat = (mon_is_put || mon_is_imm) && !mon_mgmt && !mon_bypass;

  assign lookup_push = mon_put_head && mon_xlat;
  assign lookup_page = mon_addr[CW_ADDR_W-1:CW_PAGE_W];
  assign lookup_ctx  = mon_dst_ctx;

  // Capture put-type headers
  reg hdr_valid_reg;
  reg hdr_imm_reg;
  reg hdr_ntf_reg;
  reg hdr_send_reg;
  reg [CW_ERR_W-1:0] hdr_send_err_reg;
  reg hdr_mgmt_reg;
  reg hdr_xlat_reg;
  reg hdr_priv_reg;
  reg hdr_irq_reg;
  reg hdr_notify_reg;
  reg hdr_mgmt_len_reg;
  reg hdr_epoch_reg;
  reg [CW_NTF_EN_W-1:0] hdr_ntf_en_reg;
  reg hdr_bad_len_reg;
  reg hdr_page_cross_reg;
  reg [CW_ADDR_W-1:0] hdr_addr_reg;
  reg [CW_LEN_W-1:0] hdr_len_reg;
  reg [BEATS_W-1:0] hdr_beats_reg;
  reg [LANE_W-1:0] hdr_lane_reg;
  reg [CW_NODE_W-1:0] hdr_src_node_reg;
  reg [CW_CTX_W-1:0] hdr_src_ctx_reg;
  reg [CW_CTX_W-1:0] hdr_dst_ctx_reg;
  reg [CW_INC_W-1:0] hdr_inc_reg;
  reg [CW_CMD_W-1:0] hdr_cmd_reg;
  reg [CW_TAG_W-1:0] hdr_tag_reg;
  reg [CW_GEN_W-1:0] hdr_gen_reg;

  // Apply length rules
  wire [CW_PAGE_W:0] page_end = {1'b0, mon_addr[CW_PAGE_W-1:0]} + mon_len;
  wire [WORD_BYTE_W:0] imm_end = {1'b0, mon_addr[WORD_BYTE_W-1:0]} + mon_len[WORD_BYTE_W:0];
  wire put_bad_len = (mon_len == {CW_LEN_W{1'b0}}) || (mon_len > CW_MAX_LEN[CW_LEN_W-1:0]);
  wire imm_bad_len = (mon_len == {CW_LEN_W{1'b0}}) || (mon_len > WORD_BYTES[CW_LEN_W-1:0]) ||
      (imm_end > WORD_BYTES[WORD_BYTE_W:0]);

  // Check a send at its head beat
  // Queue the slot request a cycle ahead of the other checks so that the answer overlaps the
  // payload. The result is kept for the operation, so the request and the error always agree.
  reg [CW_ERR_W-1:0] send_err;

  always @(*) begin
    if (!global_enable) begin
      send_err = CW_ERR_NODE_DISABLED;
    end else if (!ctx_enable[mon_dst_ctx] || ctx_teardown[mon_dst_ctx]) begin
      send_err = CW_ERR_CTX_DISABLED;
    end else if (mon_mgmt) begin
      send_err = CW_ERR_UNSUPPORTED;
    end else begin
      send_err = CW_ERR_NONE;
    end
  end

  assign slot_push = mon_put_head && mon_is_send && (send_err == CW_ERR_NONE);
  assign slot_ctx  = mon_dst_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid_reg <= 1'b0;
    end else begin
      hdr_valid_reg <= mon_put_head;
    end
  end

  always @(posedge clk) begin
    if (mon_put_head) begin
      hdr_imm_reg <= mon_is_imm;
      hdr_ntf_reg <= (mon_type == CW_PKT_NTF_PUT);
      hdr_send_reg <= mon_is_send;
      hdr_send_err_reg <= send_err;
      hdr_mgmt_reg <= mon_req_data[CW_HDR_MGMT_BIT];
      hdr_xlat_reg <= mon_xlat;
      hdr_priv_reg <= mon_req_data[CW_HDR_PRIV_BIT];
      hdr_irq_reg <= mon_req_data[CW_HDR_IRQ_BIT];
      hdr_notify_reg <= mon_is_ntf ||
          (!mon_is_send && mon_req_data[CW_HDR_NTF_EN_LSB+CW_NTF_EN_CMP]);
      hdr_mgmt_len_reg <= (mon_len != CW_MGMT_LEN[CW_LEN_W-1:0]) ||
          (mon_addr[REG_BYTE_W-1:0] != {REG_BYTE_W{1'b0}});
      hdr_epoch_reg <= inb_epoch;
      hdr_ntf_en_reg <= mon_req_data[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W];
      hdr_bad_len_reg <= mon_is_imm ? imm_bad_len : put_bad_len;
      hdr_page_cross_reg <= !mon_is_imm && (page_end > CW_MAX_LEN[CW_PAGE_W:0]);
      hdr_addr_reg <= mon_is_send ? {CW_ADDR_W{1'b0}} : mon_addr;
      hdr_len_reg <= mon_is_send ? SEND_LEN : mon_len;
      hdr_beats_reg <= payload_beats;
      hdr_lane_reg <= last_lane;
      hdr_src_node_reg <= mon_req_data[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
      hdr_src_ctx_reg <= mon_req_data[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
      hdr_dst_ctx_reg <= mon_req_data[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
      hdr_inc_reg <= mon_req_data[CW_HDR_INC_LSB+:CW_INC_W];
      hdr_cmd_reg <= mon_req_data[CW_HDR_CMD_LSB+:CW_CMD_W];
      hdr_tag_reg <= mon_req_data[CW_HDR_TAG_LSB+:CW_TAG_W];
      hdr_gen_reg <= mon_req_data[CW_HDR_GEN_LSB+:CW_GEN_W];
    end
  end

  // Check node, context, management and length
  // A translation fault ranks between management and length and is merged when the result
  // is taken.
  reg [CW_ERR_W-1:0] hdr_err;

  wire mgmt_imm = hdr_mgmt_reg && hdr_imm_reg;
  wire mgmt_other = hdr_mgmt_reg && !hdr_imm_reg;
  wire mgmt_allowed = hdr_priv_reg && ctx_priv[hdr_dst_ctx_reg];

  always @(*) begin
    if (hdr_send_reg) begin
      hdr_err = hdr_send_err_reg;
    end else if (!global_enable) begin
      hdr_err = CW_ERR_NODE_DISABLED;
    end else if (!ctx_enable[hdr_dst_ctx_reg] || ctx_teardown[hdr_dst_ctx_reg]) begin
      hdr_err = CW_ERR_CTX_DISABLED;
    end else if (mgmt_other) begin
      hdr_err = CW_ERR_UNSUPPORTED;
    end else if (mgmt_imm && !mgmt_allowed) begin
      hdr_err = CW_ERR_MGMT_DENIED;
    end else if (hdr_ntf_reg) begin
      hdr_err = CW_ERR_NONE;
    end else if (hdr_bad_len_reg || (mgmt_imm && hdr_mgmt_len_reg)) begin
      hdr_err = CW_ERR_BAD_LENGTH;
    end else if (hdr_page_cross_reg) begin
      hdr_err = CW_ERR_PAGE_CROSS;
    end else begin
      hdr_err = CW_ERR_NONE;
    end
  end

  // Mark a send that asked for a slot
  wire hdr_slot = hdr_send_reg && (hdr_send_err_reg == CW_ERR_NONE);

  wire [OP_W-1:0] push_data;

  assign push_data[OP_IMM_BIT] = hdr_imm_reg;
  assign push_data[OP_ERR_LSB+:CW_ERR_W] = hdr_err;
  assign push_data[OP_ADDR_LSB+:CW_ADDR_W] = hdr_addr_reg;
  assign push_data[OP_LEN_LSB+:CW_LEN_W] = hdr_len_reg;
  assign push_data[OP_BEATS_LSB+:BEATS_W] = hdr_beats_reg;
  assign push_data[OP_LANE_LSB+:LANE_W] = hdr_lane_reg;
  assign push_data[OP_SRC_NODE_LSB+:CW_NODE_W] = hdr_src_node_reg;
  assign push_data[OP_SRC_CTX_LSB+:CW_CTX_W] = hdr_src_ctx_reg;
  assign push_data[OP_DST_CTX_LSB+:CW_CTX_W] = hdr_dst_ctx_reg;
  assign push_data[OP_INC_LSB+:CW_INC_W] = hdr_inc_reg;
  assign push_data[OP_CMD_LSB+:CW_CMD_W] = hdr_cmd_reg;
  assign push_data[OP_TAG_LSB+:CW_TAG_W] = hdr_tag_reg;
  assign push_data[OP_GEN_LSB+:CW_GEN_W] = hdr_gen_reg;
  assign push_data[OP_XLAT_BIT] = hdr_xlat_reg;
  assign push_data[OP_SLOT_BIT] = hdr_slot;
  assign push_data[OP_NOTIFY_BIT] = hdr_notify_reg;
  assign push_data[OP_NTF_PUT_BIT] = hdr_ntf_reg;
  assign push_data[OP_MGMT_BIT] = hdr_mgmt_reg;
  assign push_data[OP_IRQ_BIT] = hdr_irq_reg;
  assign push_data[OP_EPOCH_BIT] = hdr_epoch_reg;
  assign push_data[OP_NTF_EN_LSB+:CW_NTF_EN_W] = hdr_ntf_en_reg;

  assign charge_valid = hdr_valid_reg;
  assign charge_epoch = hdr_epoch_reg;

  // Operation queue
  // An empty queue fills the head register directly to make a push visible in the next cycle.
  // Its ready is left open because an operation leaves the queue only when its header flit is
  // read from the ingress buffer, so the partner's request credits keep the queue from overflowing.
  // The queue can fill when the slots are all taken and the host holds its B responses.
  wire [OP_W-1:0] head;

  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (OP_W),
      .DEPTH   (QUEUE_DEPTH),
      .CNT_W   (QUEUE_COUNT_W),
      .PREFETCH(0),
      .BYPASS  (1)
  ) u_op_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (hdr_valid_reg),
      .s_ready (),
      .s_data  (push_data),
      .m_valid (op_valid),
      .m_ready (op_pop),
      .m_data  (head),
      .count   (op_count),
      .ram_read()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Present the queue head
  assign op_imm = head[OP_IMM_BIT];
  assign op_err = head[OP_ERR_LSB+:CW_ERR_W];
  assign op_addr = head[OP_ADDR_LSB+:CW_ADDR_W];
  assign op_len = head[OP_LEN_LSB+:CW_LEN_W];
  assign op_beats = head[OP_BEATS_LSB+:BEATS_W];
  assign op_last_lane = head[OP_LANE_LSB+:LANE_W];
  assign op_src_node = head[OP_SRC_NODE_LSB+:CW_NODE_W];
  assign op_src_ctx = head[OP_SRC_CTX_LSB+:CW_CTX_W];
  assign op_dst_ctx = head[OP_DST_CTX_LSB+:CW_CTX_W];
  assign op_inc = head[OP_INC_LSB+:CW_INC_W];
  assign op_cmd = head[OP_CMD_LSB+:CW_CMD_W];
  assign op_tag = head[OP_TAG_LSB+:CW_TAG_W];
  assign op_gen = head[OP_GEN_LSB+:CW_GEN_W];
  assign op_xlat = head[OP_XLAT_BIT];
  assign op_slot = head[OP_SLOT_BIT];
  assign op_notify = head[OP_NOTIFY_BIT];
  assign op_ntf_put = head[OP_NTF_PUT_BIT];
  assign op_mgmt = head[OP_MGMT_BIT];
  assign op_irq = head[OP_IRQ_BIT];
  assign op_epoch = head[OP_EPOCH_BIT];
  assign op_ntf_en = head[OP_NTF_EN_LSB+:CW_NTF_EN_W];

endmodule
