// Requester packet sequencer

module cw_req_seq (
    clk,
    rst_n,
    node_id,
    s_build_valid,
    s_build_ready,
    s_build_kind,
    s_build_dst_node,
    s_build_dst_ctx,
    s_build_src_ctx,
    s_build_inc,
    s_build_flags,
    s_build_ntf_en,
    s_build_cmd,
    s_build_data,
    s_build_lead,
    s_build_rot,
    s_build_src_beats,
    s_build_dst_beats,
    s_build_bursts,
    s_build_err_code,
    s_build_err_addr,
    s_build_xlat,
    xlat_valid,
    xlat_pop,
    xlat_fault,
    landed,
    failed,
    slot_free,
    slot_free_id,
    rd_en,
    rd_addr,
    op_beat,
    op_read,
    op_second,
    op_tail,
    op_abort,
    op_rot,
    head_push,
    head_first,
    head_tail,
    head_flit,
    flit_credit,
    pipe_empty,
    sent_empty,
    ntf_valid,
    ntf_ready,
    ntf_marker,
    ntf_wait,
    ntf_ctx,
    ntf_irq,
    ntf_entry,
    head_ntf,
    tag_avail,
    tag_id,
    tag_gen,
    tag_take,
    tag_ctx,
    tag_cmd,
    tag_node,
    tag_peer_ctx,
    tag_addr,
    tag_len,
    tag_msg,
    tag_irq,
    tag_ntf_en,
    tag_bypass,
    err_valid,
    err_code,
    err_ctx,
    err_node,
    err_cmd,
    err_addr,
    ctx_teardown
);

  `include "cw_rma_defs.vh"

  localparam integer KIND_W = 4;
  localparam integer FLAGS_W = 4;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer PAGE_CHUNK_W = PAGE_BEAT_W - CHUNK_BEAT_W;
  localparam integer SLOTS = CW_REQ_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ROB_ADDR_W = SLOT_W + CHUNK_BEAT_W;

  input wire clk;
  input wire rst_n;

  input wire [CW_NODE_W-1:0] node_id;

  // Decoded commands
  input wire s_build_valid;
  output wire s_build_ready;
  input wire [KIND_W-1:0] s_build_kind;
  input wire [CW_NODE_W-1:0] s_build_dst_node;
  input wire [CW_CTX_W-1:0] s_build_dst_ctx;
  input wire [CW_CTX_W-1:0] s_build_src_ctx;
  input wire [CW_INC_W-1:0] s_build_inc;
  input wire [FLAGS_W-1:0] s_build_flags;
  input wire [CW_NTF_EN_W-1:0] s_build_ntf_en;
  input wire [CW_CMD_W-1:0] s_build_cmd;
  input wire [CW_CD_W-1:0] s_build_data;
  input wire s_build_lead;
  input wire [BEAT_BYTES_W-1:0] s_build_rot;
  input wire [PAGE_BEAT_W-1:0] s_build_src_beats;
  input wire [PAGE_BEAT_W-1:0] s_build_dst_beats;
  input wire [PAGE_CHUNK_W-1:0] s_build_bursts;
  input wire [CW_ERR_W-1:0] s_build_err_code;
  input wire [CW_ADDR_W-1:0] s_build_err_addr;
  input wire s_build_xlat;

  // Translation outcome of translated puts
  input wire xlat_valid;
  output wire xlat_pop;
  input wire xlat_fault;

  // Reorder buffer
  input wire [SLOTS-1:0] landed;
  input wire [SLOTS-1:0] failed;
  output wire slot_free;
  output wire [SLOT_W-1:0] slot_free_id;
  output wire rd_en;
  output wire [ROB_ADDR_W-1:0] rd_addr;

  // Output stage beat operations
  output wire op_beat;
  output wire op_read;
  output wire op_second;
  output wire op_tail;
  output wire op_abort;
  output wire [BEAT_BYTES_W-1:0] op_rot;
  output wire head_push;
  output wire head_first;
  output wire head_tail;
  output wire [CW_FLIT_W-1:0] head_flit;
  input wire flit_credit;
  input wire pipe_empty;
  input wire sent_empty;

  // Notification requests
  output wire ntf_valid;
  input wire ntf_ready;
  output wire ntf_marker;
  output wire ntf_wait;
  output wire [CW_CTX_W-1:0] ntf_ctx;
  output wire ntf_irq;
  output wire [CW_NE_BODY_W-1:0] ntf_entry;
  output wire head_ntf;

  // Tag allocation
  input wire tag_avail;
  input wire [CW_TAG_W-1:0] tag_id;
  input wire [CW_GEN_W-1:0] tag_gen;
  output wire tag_take;
  output wire [CW_CTX_W-1:0] tag_ctx;
  output wire [CW_CMD_W-1:0] tag_cmd;
  output wire [CW_NODE_W-1:0] tag_node;
  output wire [CW_CTX_W-1:0] tag_peer_ctx;
  output wire [CW_ADDR_W-1:0] tag_addr;
  output wire [CW_LEN_W-1:0] tag_len;
  output wire [CW_WORD_W-1:0] tag_msg;
  output wire tag_irq;
  output wire [CW_NTF_EN_W-1:0] tag_ntf_en;
  output wire tag_bypass;

  output wire err_valid;
  output wire [CW_ERR_W-1:0] err_code;
  output wire [CW_CTX_W-1:0] err_ctx;
  output wire [CW_NODE_W-1:0] err_node;
  output wire [CW_CMD_W-1:0] err_cmd;
  output wire [CW_ADDR_W-1:0] err_addr;

  input wire [CW_NUM_CTX-1:0] ctx_teardown;

  localparam [KIND_W-1:0] KIND_IMM = 4'd1;
  localparam [KIND_W-1:0] KIND_PUT = 4'd2;
  localparam [KIND_W-1:0] KIND_GET = 4'd3;
  localparam [KIND_W-1:0] KIND_AMO = 4'd4;
  localparam [KIND_W-1:0] KIND_NTF = 4'd5;
  localparam [KIND_W-1:0] KIND_MARK = 4'd6;
  localparam [KIND_W-1:0] KIND_SEND = 4'd7;
  localparam [KIND_W-1:0] KIND_SEND_DATA = 4'd8;

  // Decoder header flag bits
  localparam integer FLAG_BYPASS = 0;
  localparam integer FLAG_IRQ = 1;
  localparam integer FLAG_PRIV = 2;
  localparam integer FLAG_MGMT = 3;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_PAYLOAD = 3'd1;
  localparam [STATE_W-1:0] STATE_LAST = 3'd2;
  localparam [STATE_W-1:0] STATE_DRAIN = 3'd3;
  localparam [STATE_W-1:0] STATE_SEND = 3'd4;
  localparam [STATE_W-1:0] STATE_SKIP = 3'd5;

  // Send data entries after the command entry
  localparam integer PART_W = 2;
  localparam [PART_W-1:0] FIRST_PART = 2'd1;
  localparam [PART_W-1:0] LAST_PART = 2'd3;
  localparam integer HELD_W = CW_CD_W * (CW_SEND_ENTRIES - 1);

  // Beat and burst counters
  localparam integer LEFT_W = PAGE_BEAT_W + 1;
  localparam integer SLOTS_LEFT_W = PAGE_CHUNK_W + 1;
  localparam [LEFT_W-1:0] ONE_BEAT_LEFT = 1;
  localparam [SLOTS_LEFT_W-1:0] ONE_SLOT_LEFT = 1;
  localparam [CHUNK_BEAT_W-1:0] LAST_BEAT = {CHUNK_BEAT_W{1'b1}};

  // Atomic lengths, a 64-bit word or a 32-bit compare-and-swap
  localparam [CW_LEN_W-1:0] ATOMIC_LEN = 8;
  localparam [CW_LEN_W-1:0] CAS_LEN = 4;
  localparam [CW_LEN_W-1:0] SEND_LEN = CW_SEND_BYTES[CW_LEN_W-1:0];

  // Notification word padding
  localparam integer ADDR_PAD_W = CW_WORD_W - CW_ADDR_W;

  localparam integer CMD_DEPTH = CW_REQ_CMD_DEPTH;
  localparam integer CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam integer CMD_W = KIND_W + CW_NODE_W + 2 * CW_CTX_W + CW_INC_W + FLAGS_W + CW_NTF_EN_W +
      CW_CMD_W + CW_CD_W + 1 + BEAT_BYTES_W + 2 * PAGE_BEAT_W + PAGE_CHUNK_W + CW_ERR_W +
      CW_ADDR_W + 1;

  // Command queue entry
  wire                   cmd_valid;
  wire [      CMD_W-1:0] cmd_entry;
  wire                   cmd_pop;
  wire [CMD_COUNT_W-1:0] cmd_count_unused;

  cw_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_build_valid),
      .s_ready(s_build_ready),
      .s_data({
        s_build_kind,
        s_build_dst_node,
        s_build_dst_ctx,
        s_build_src_ctx,
        s_build_inc,
        s_build_flags,
        s_build_ntf_en,
        s_build_cmd,
        s_build_data,
        s_build_lead,
        s_build_rot,
        s_build_src_beats,
        s_build_dst_beats,
        s_build_bursts,
        s_build_err_code,
        s_build_err_addr,
        s_build_xlat
      }),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_entry),
      .count(cmd_count_unused)
  );

  wire [      KIND_W-1:0] kind;
  wire [   CW_NODE_W-1:0] dst_node;
  wire [    CW_CTX_W-1:0] dst_ctx;
  wire [    CW_CTX_W-1:0] src_ctx;
  wire [    CW_INC_W-1:0] inc;
  wire [     FLAGS_W-1:0] flags;
  wire [ CW_NTF_EN_W-1:0] ntf_en;
  wire [    CW_CMD_W-1:0] cmd;
  wire [     CW_CD_W-1:0] data;
  wire                    lead;
  wire [BEAT_BYTES_W-1:0] rot;
  wire [ PAGE_BEAT_W-1:0] src_beats;
  wire [ PAGE_BEAT_W-1:0] dst_beats;
  wire [PAGE_CHUNK_W-1:0] bursts;
  wire [    CW_ERR_W-1:0] entry_err_code;
  wire [   CW_ADDR_W-1:0] entry_err_addr;
  wire                    xlat;

  assign {
    kind,
    dst_node,
    dst_ctx,
    src_ctx,
    inc,
    flags,
    ntf_en,
    cmd,
    data,
    lead,
    rot,
    src_beats,
    dst_beats,
    bursts,
    entry_err_code,
    entry_err_addr,
    xlat
  } = cmd_entry;

  wire [CW_ADDR_W-1:0] put_src = data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W];

  // Pick the header fields
  wire is_put = (kind == KIND_PUT);
  wire is_get = (kind == KIND_GET);
  wire is_amo = (kind == KIND_AMO);
  wire is_ntf = (kind == KIND_NTF);
  wire is_send = (kind == KIND_SEND);
  wire is_move = is_put || is_get;
  reg [CW_PKT_TYPE_W-1:0] pkt_type;
  wire [CW_LEN_W-1:0] amo_len = (cmd == CW_CMD_CAS) ? CAS_LEN : ATOMIC_LEN;
  wire [CW_LEN_W-1:0] imm_len = {
    {(CW_LEN_W - CW_CD_IMM_LEN_W) {1'b0}}, data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W]
  };
  wire [CW_LEN_W-1:0] hdr_len =
      is_move ? data[CW_CD_LEN_LSB+:CW_LEN_W] :
      (is_amo ? amo_len : (is_ntf ? {CW_LEN_W{1'b0}} : (is_send ? SEND_LEN : imm_len)));
  wire [CW_ADDR_W-1:0] hdr_dst =
      is_move ? data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W] :
      ((is_ntf || is_send) ? {CW_ADDR_W{1'b0}} : data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W]);
  wire [CW_ADDR_W-1:0] hdr_src = is_move ? put_src : {CW_ADDR_W{1'b0}};

  always @(*) begin
    case (kind)
      KIND_PUT:  pkt_type = CW_PKT_PUT;
      KIND_GET:  pkt_type = CW_PKT_GET_REQ;
      KIND_AMO:  pkt_type = CW_PKT_AMO_REQ;
      KIND_NTF:  pkt_type = CW_PKT_NTF_PUT;
      KIND_SEND: pkt_type = CW_PKT_SEND;
      default:   pkt_type = CW_PKT_IMM_PUT;
    endcase
  end

  // Build the header flit
  wire [CW_BEAT_W-1:0] header;

  assign header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = pkt_type;
  assign header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = dst_node;
  assign header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
  assign header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = dst_ctx;
  assign header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = src_ctx;
  assign header[CW_HDR_INC_LSB+:CW_INC_W] = inc;
  assign header[CW_HDR_MGMT_BIT] = flags[FLAG_MGMT];
  assign header[CW_HDR_PRIV_BIT] = flags[FLAG_PRIV];
  assign header[CW_HDR_IRQ_BIT] = flags[FLAG_IRQ];
  assign header[CW_HDR_BYPASS_BIT] = flags[FLAG_BYPASS];
  assign header[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = ntf_en;
  assign header[CW_HDR_CMD_LSB+:CW_CMD_W] = cmd;
  assign header[CW_HDR_LEN_LSB+:CW_LEN_W] = hdr_len;
  assign header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = hdr_dst;
  assign header[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = hdr_src;
  assign header[CW_HDR_TAG_LSB+:CW_TAG_W] = tag_id;
  assign header[CW_HDR_GEN_LSB+:CW_GEN_W] = tag_gen;
  assign header[CW_BEAT_W-1:CW_HDR_OFS_LSB] = {(CW_BEAT_W - CW_HDR_OFS_LSB) {1'b0}};

  // Leave the second header beat of a send zero
  wire [CW_CD_W-1:0] header_data = is_send ? {CW_CD_W{1'b0}} : data;
  wire [CW_FLIT_W-1:0] header_flit = {
    {(CW_FLIT_W - CW_BEAT_W - CW_CD_W) {1'b0}}, header_data, header
  };

  // Doorbell destination and length
  reg [CW_ADDR_W-1:0] cmd_dst;
  reg [CW_LEN_W-1:0] cmd_len;

  always @(*) begin
    case (cmd)
      CW_CMD_PUT, CW_CMD_GET: begin
        cmd_dst = data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W];
        cmd_len = data[CW_CD_LEN_LSB+:CW_LEN_W];
      end
      CW_CMD_IMM_PUT: begin
        cmd_dst = data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W];
        cmd_len = imm_len;
      end
      CW_CMD_FADD, CW_CMD_SWAP: begin
        cmd_dst = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];
        cmd_len = ATOMIC_LEN;
      end
      CW_CMD_CAS: begin
        cmd_dst = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];
        cmd_len = CAS_LEN;
      end
      CW_CMD_SEND: begin
        cmd_dst = {CW_ADDR_W{1'b0}};
        cmd_len = SEND_LEN;
      end
      default: begin
        cmd_dst = {CW_ADDR_W{1'b0}};
        cmd_len = {CW_LEN_W{1'b0}};
      end
    endcase
  end

  // Fill notification entry fields
  wire is_ntf_put = (cmd == CW_CMD_NTF_PUT);
  wire is_send_cmd = (cmd == CW_CMD_SEND);
  wire [CW_WORD_W-1:0] message_word = data[0+:CW_WORD_W];
  wire [CW_WORD_W-1:0] req_data =
      is_put ? {{ADDR_PAD_W{1'b0}}, put_src} :
      (is_ntf_put ? data[CW_CD_NTF_VALUE_LSB+:CW_WORD_W] :
       (is_send_cmd ? message_word : {{ADDR_PAD_W{1'b0}}, hdr_dst}));
  wire [CW_AUX_W-1:0] req_aux =
      is_ntf_put ? data[CW_CD_NTF_VALUE8_LSB+:CW_AUX_W] : {CW_AUX_W{1'b0}};
  wire [CW_NE_BODY_W-1:0] req_entry = {
    cmd_len, CW_NE_KIND_REQ, cmd, dst_ctx, dst_node, req_aux, req_data
  };

  // Sequencer state
  reg [STATE_W-1:0] state_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [CHUNK_BEAT_W-1:0] beat_reg;
  reg [LEFT_W-1:0] src_left_reg;
  reg [LEFT_W-1:0] dst_left_reg;
  reg [SLOTS_LEFT_W-1:0] slots_left_reg;
  reg second_reg;
  reg pad_reg;
  reg abort_reg;
  reg [BEAT_BYTES_W-1:0] rot_reg;
  reg [PART_W-1:0] part_reg;

  reg [STATE_W-1:0] state_next;
  reg [SLOT_W-1:0] slot_next;
  reg [CHUNK_BEAT_W-1:0] beat_next;
  reg [LEFT_W-1:0] src_left_next;
  reg [LEFT_W-1:0] dst_left_next;
  reg [SLOTS_LEFT_W-1:0] slots_left_next;
  reg second_next;
  reg pad_next;
  reg abort_next;
  reg [BEAT_BYTES_W-1:0] rot_next;
  reg [PART_W-1:0] part_next;

  reg pop;
  reg mark;
  reg xlat_take;
  reg free;
  reg read;
  reg [CHUNK_BEAT_W-1:0] read_beat;
  reg beat;
  reg beat_tail;
  reg beat_abort;
  reg push;
  reg body_push;
  reg hold;
  reg report;
  reg [CW_ERR_W-1:0] report_code;
  reg [CW_ADDR_W-1:0] report_addr;

  // Notification of the current put
  reg put_ntf_en_reg;
  reg [CW_NE_BODY_W-1:0] put_ntf_entry_reg;
  reg [CW_CTX_W-1:0] put_ntf_ctx_reg;
  reg put_ntf_irq_reg;

  wire slot_landed = landed[slot_reg];
  wire slot_failed = failed[slot_reg];
  wire need_read = (src_left_reg != {LEFT_W{1'b0}});
  wire slot_done = (beat_reg == LAST_BEAT) || (src_left_reg == ONE_BEAT_LEFT);
  wire prime_done =
      (put_src[BEAT_BYTES_W+:CHUNK_BEAT_W] == LAST_BEAT) || (src_beats == {PAGE_BEAT_W{1'b0}});
  wire room = second_reg || flit_credit;
  wire req_en = ntf_en[CW_NTF_EN_REQ];
  wire last_read = need_read && (src_left_reg == ONE_BEAT_LEFT);
  wire ntf_hold = put_ntf_en_reg && last_read && !ntf_ready;
  wire put_fails = (xlat && xlat_valid && xlat_fault) || (slot_landed && slot_failed);
  wire sends = is_put || (kind == KIND_IMM) || is_get || is_amo || is_ntf || is_send;
  wire data_valid = cmd_valid && (kind == KIND_SEND_DATA);
  wire last_part = (part_reg == LAST_PART);

  // A command that passed the decoder before its context's teardown started
  // ends here instead of taking a tag, so the teardown never waits on a peer.
  wire aborted = sends && ctx_teardown[src_ctx];
  wire ntf_free = !req_en && sends && !(is_put && put_fails) && !aborted;

  // Push a header only while no payload beat is in the rotation stages, so a
  // header that skips them cannot overtake the packet before it.
  wire head_room = pipe_empty && flit_credit && tag_avail;

  always @(*) begin
    state_next      = state_reg;
    slot_next       = slot_reg;
    beat_next       = beat_reg;
    src_left_next   = src_left_reg;
    dst_left_next   = dst_left_reg;
    slots_left_next = slots_left_reg;
    second_next     = second_reg;
    pad_next        = pad_reg;
    abort_next      = abort_reg;
    rot_next        = rot_reg;
    part_next       = part_reg;
    pop             = 1'b0;
    mark            = 1'b0;
    xlat_take       = 1'b0;
    free            = 1'b0;
    read            = 1'b0;
    read_beat       = beat_reg;
    beat            = 1'b0;
    beat_tail       = 1'b0;
    beat_abort      = 1'b0;
    push            = 1'b0;
    body_push       = 1'b0;
    hold            = 1'b0;
    report          = 1'b0;
    report_code     = entry_err_code;
    report_addr     = entry_err_addr;

    case (state_reg)
      STATE_IDLE: begin
        // Wait for notification room unless the command cannot raise one
        if (cmd_valid && (ntf_ready || ntf_free) && aborted) begin
          // Abort without a packet. A put's bursts are read ahead, so drain
          // them once the first one has landed, unless translation faulted
          // and none were read.
          report_code = CW_ERR_ABORTED;
          report_addr = cmd_dst;
          if (is_send) begin
            pop        = 1'b1;
            report     = 1'b1;
            part_next  = FIRST_PART;
            state_next = STATE_SKIP;
          end else if (!is_put) begin
            pop    = 1'b1;
            report = 1'b1;
          end else if (xlat && xlat_valid && xlat_fault) begin
            pop       = 1'b1;
            xlat_take = 1'b1;
            report    = 1'b1;
          end else if (slot_landed) begin
            xlat_take       = xlat;
            pop             = 1'b1;
            report          = 1'b1;
            slots_left_next = {1'b0, bursts} + ONE_SLOT_LEFT;
            state_next      = STATE_DRAIN;
          end
        end else if (cmd_valid && (ntf_ready || ntf_free)) begin
          case (kind)
            KIND_PUT: begin
              // End a put whose source translation faulted. A translated
              // put's first burst lands only after its outcome is queued.
              if (xlat && xlat_valid && xlat_fault) begin
                pop         = 1'b1;
                xlat_take   = 1'b1;
                report      = 1'b1;
                report_code = CW_ERR_XLAT_FAULT;
                report_addr = put_src;
              end else if (slot_landed && slot_failed) begin
                // Drop the whole put when its first burst failed
                xlat_take       = xlat;
                pop             = 1'b1;
                report          = 1'b1;
                report_code     = CW_ERR_READ;
                report_addr     = put_src;
                slots_left_next = {1'b0, bursts} + ONE_SLOT_LEFT;
                state_next      = STATE_DRAIN;
              end else if (slot_landed && head_room) begin
                xlat_take       = xlat;
                pop             = 1'b1;
                push            = 1'b1;
                rot_next        = rot;
                dst_left_next   = {1'b0, dst_beats} + ONE_BEAT_LEFT;
                pad_next        = !dst_beats[0];
                second_next     = 1'b0;
                state_next      = STATE_PAYLOAD;

                // Read the first source beat early when the payload leads
                read            = lead;
                read_beat       = put_src[BEAT_BYTES_W+:CHUNK_BEAT_W];
                beat_next       = read_beat + {{(CHUNK_BEAT_W - 1) {1'b0}}, lead};
                src_left_next   = {1'b0, src_beats} + {{PAGE_BEAT_W{1'b0}}, !lead};
                free            = lead && prime_done;
                slot_next       = slot_reg + {{(SLOT_W - 1) {1'b0}}, free};
                slots_left_next = {1'b0, bursts} + {{PAGE_CHUNK_W{1'b0}}, !free};
              end
            end
            KIND_IMM, KIND_GET, KIND_AMO, KIND_NTF: begin
              if (head_room) begin
                pop  = 1'b1;
                push = 1'b1;
              end
            end
            KIND_SEND: begin
              // Send the header and keep the first message bytes
              if (head_room) begin
                pop        = 1'b1;
                push       = 1'b1;
                hold       = 1'b1;
                part_next  = FIRST_PART;
                state_next = STATE_SEND;
              end
            end
            KIND_MARK: begin
              // Pass the marker once every packet ahead has sent its tail
              if (sent_empty) begin
                pop  = 1'b1;
                mark = 1'b1;
              end
            end
            default: begin
              // Report an error entry
              pop    = 1'b1;
              report = 1'b1;
            end
          endcase
        end
      end

      STATE_PAYLOAD: begin
        if (need_read && slot_landed && slot_failed && room) begin
          // End the packet with an abort flit where the bad burst starts
          beat       = 1'b1;
          beat_tail  = second_reg;
          beat_abort = second_reg;
          abort_next = 1'b1;
          state_next = second_reg ? STATE_DRAIN : STATE_LAST;
        end else if ((!need_read || slot_landed) && room && !ntf_hold) begin
          // Send the next payload beat
          beat          = 1'b1;
          read          = need_read;
          beat_tail     = (dst_left_reg == ONE_BEAT_LEFT) && !pad_reg;
          second_next   = !second_reg;
          dst_left_next = dst_left_reg - ONE_BEAT_LEFT;
          if (need_read) begin
            beat_next     = beat_reg + {{(CHUNK_BEAT_W - 1) {1'b0}}, 1'b1};
            src_left_next = src_left_reg - ONE_BEAT_LEFT;
            if (slot_done) begin
              free            = 1'b1;
              slot_next       = slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
              slots_left_next = slots_left_reg - ONE_SLOT_LEFT;
            end
          end
          if (dst_left_reg == ONE_BEAT_LEFT) begin
            abort_next = 1'b0;
            state_next = pad_reg ? STATE_LAST : STATE_IDLE;
          end
        end
      end

      STATE_LAST: begin
        // Pad or abort the flit
        beat       = 1'b1;
        beat_tail  = 1'b1;
        beat_abort = abort_reg;
        state_next = abort_reg ? STATE_DRAIN : STATE_IDLE;
      end

      STATE_SEND: begin
        // Keep the middle data entries and send the payload flit with the last
        if (data_valid && !last_part) begin
          pop       = 1'b1;
          hold      = 1'b1;
          part_next = part_reg + 1'b1;
        end else if (data_valid && flit_credit) begin
          pop        = 1'b1;
          body_push  = 1'b1;
          state_next = STATE_IDLE;
        end
      end

      STATE_SKIP: begin
        // Drop the data entries of an aborted send
        if (data_valid) begin
          pop       = 1'b1;
          part_next = part_reg + 1'b1;
          if (last_part) begin
            state_next = STATE_IDLE;
          end
        end
      end

      default: begin
        // Free the rest of a failed put as its bursts land
        if (slot_landed) begin
          free            = 1'b1;
          slot_next       = slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
          slots_left_next = slots_left_reg - ONE_SLOT_LEFT;
          if (slots_left_reg == ONE_SLOT_LEFT) begin
            state_next = STATE_IDLE;
          end
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      slot_reg       <= {SLOT_W{1'b0}};
      beat_reg       <= {CHUNK_BEAT_W{1'b0}};
      src_left_reg   <= {LEFT_W{1'b0}};
      dst_left_reg   <= {LEFT_W{1'b0}};
      slots_left_reg <= {SLOTS_LEFT_W{1'b0}};
      second_reg     <= 1'b0;
      pad_reg        <= 1'b0;
      abort_reg      <= 1'b0;
      rot_reg        <= {BEAT_BYTES_W{1'b0}};
      part_reg       <= {PART_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      slot_reg       <= slot_next;
      beat_reg       <= beat_next;
      src_left_reg   <= src_left_next;
      dst_left_reg   <= dst_left_next;
      slots_left_reg <= slots_left_next;
      second_reg     <= second_next;
      pad_reg        <= pad_next;
      abort_reg      <= abort_next;
      rot_reg        <= rot_next;
      part_reg       <= part_next;
    end
  end

  // Shift in the message entries, the oldest ends lowest
  reg [HELD_W-1:0] held_reg;

  always @(posedge clk) begin
    if (hold) begin
      held_reg <= {data, held_reg[HELD_W-1:CW_CD_W]};
    end
  end

  // Send the payload with the last entry
  assign head_flit = body_push ? {data, held_reg} : header_flit;

  // Raise requester and error notifications
  wire put_ntf_first = push && is_put && lead && (src_beats == {PAGE_BEAT_W{1'b0}}) && req_en;
  wire put_ntf_last = (state_reg == STATE_PAYLOAD) && beat && read && last_read && put_ntf_en_reg;
  wire tail_ntf = push && !is_put && req_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      put_ntf_en_reg <= 1'b0;
    end else if (push && is_put) begin
      put_ntf_en_reg <= req_en && !put_ntf_first;
    end else if (put_ntf_last) begin
      put_ntf_en_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push && is_put) begin
      put_ntf_entry_reg <= req_entry;
      put_ntf_ctx_reg   <= src_ctx;
      put_ntf_irq_reg   <= flags[FLAG_IRQ];
    end
  end

  wire [CW_WORD_W-1:0] err_data = is_send_cmd ? message_word : {{ADDR_PAD_W{1'b0}}, cmd_dst};
  wire [CW_NE_BODY_W-1:0] err_entry = {
    cmd_len,
    CW_NE_KIND_ERR,
    cmd,
    dst_ctx,
    dst_node,
    {{(CW_AUX_W - CW_ERR_W) {1'b0}}, report_code},
    err_data
  };

  assign ntf_valid    = report || put_ntf_first || put_ntf_last || tail_ntf || mark;
  assign ntf_marker   = mark;
  assign ntf_wait     = tail_ntf;
  assign ntf_ctx      = put_ntf_last ? put_ntf_ctx_reg : src_ctx;
  assign ntf_irq      = put_ntf_last ? put_ntf_irq_reg : flags[FLAG_IRQ];
  assign ntf_entry    = put_ntf_last ? put_ntf_entry_reg : (report ? err_entry : req_entry);
  assign head_ntf     = tail_ntf;

  assign cmd_pop      = pop;
  assign xlat_pop     = xlat_take;
  assign slot_free    = free;
  assign slot_free_id = slot_reg;
  assign rd_en        = read;
  assign rd_addr      = {slot_reg, read_beat};

  assign op_beat      = beat;
  assign op_read      = read;
  assign op_second    = (state_reg == STATE_LAST) || second_reg;
  assign op_tail      = beat_tail;
  assign op_abort     = beat_abort;
  assign op_rot       = rot_reg;
  assign head_push    = push || body_push;
  assign head_first   = !body_push;
  assign head_tail    = body_push || !(is_put || is_send);

  // Take the tag at the header
  assign tag_take     = push;
  assign tag_ctx      = src_ctx;
  assign tag_cmd      = cmd;
  assign tag_node     = dst_node;
  assign tag_peer_ctx = dst_ctx;
  assign tag_addr     = hdr_dst;
  assign tag_len      = hdr_len;
  assign tag_msg      = is_send ? message_word : {CW_WORD_W{1'b0}};
  assign tag_irq      = flags[FLAG_IRQ];
  assign tag_ntf_en   = ntf_en;
  assign tag_bypass   = flags[FLAG_BYPASS];

  // Report origin errors
  reg                 err_valid_reg;
  reg [ CW_ERR_W-1:0] err_code_reg;
  reg [ CW_CTX_W-1:0] err_ctx_reg;
  reg [CW_NODE_W-1:0] err_node_reg;
  reg [ CW_CMD_W-1:0] err_cmd_reg;
  reg [CW_ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= report;
    end
  end

  always @(posedge clk) begin
    if (report) begin
      err_code_reg <= report_code;
      err_ctx_reg  <= src_ctx;
      err_node_reg <= dst_node;
      err_cmd_reg  <= cmd;
      err_addr_reg <= report_addr;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = err_code_reg;
  assign err_ctx   = err_ctx_reg;
  assign err_node  = err_node_reg;
  assign err_cmd   = err_cmd_reg;
  assign err_addr  = err_addr_reg;

endmodule
