// Responder get packet builder

module cw_rsp_get_out (
    clk,
    rst_n,
    node_id,
    desc_valid,
    desc_pop,
    desc_src,
    desc_dst,
    desc_len,
    desc_tag,
    desc_gen,
    desc_cmd,
    desc_ntf_en,
    desc_irq,
    desc_inc,
    desc_src_ctx,
    desc_dst_ctx,
    desc_src_node,
    desc_xlat,
    desc_xepoch,
    desc_inb,
    busy,
    fill,
    landed,
    failed,
    slot_free,
    slot_free_id,
    land_rd_en,
    land_rd_addr,
    land_rd_data,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_end,
    m_rec_valid,
    m_rec_ready,
    m_rec_ntf,
    m_rec_ctx,
    m_rec_irq,
    m_rec_entry,
    m_rec_inb,
    rel_valid,
    rel_epoch
);

  `include "cw_rma_defs.vh"

  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BYTES_W = $clog2(CW_CHUNK_BYTES);
  localparam integer CHUNK_BEAT_W = CHUNK_BYTES_W - BEAT_BYTES_W;
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer PAGE_CHUNK_W = CW_PAGE_W - CHUNK_BYTES_W;
  localparam integer LAND_ADDR_W = CW_LAND_SLOT_W + CHUNK_BEAT_W;
  localparam integer SRC_BEATS_W = PAGE_BEAT_W + 1;
  localparam integer GET_SLOTS_W = PAGE_CHUNK_W + 1;
  localparam integer PKT_BEATS_W = CHUNK_BEAT_W + 1;
  localparam integer ROOM_W = CHUNK_BYTES_W + 1;
  localparam integer FLIT_DEPTH = CW_OUT_FLITS;
  localparam integer REC_COUNT_W = $clog2(FLIT_DEPTH + 1);
  localparam integer REC_W = 1 + CW_CTX_W + 1 + CW_NE_W + 1;
  localparam integer NE_RSVD_LSB = CW_NE_LEN_LSB + CW_LEN_W;
  localparam integer NE_RSVD_W = CW_NE_PHASE_BIT - NE_RSVD_LSB;

  // Flit side bits
  localparam integer SIDE_W = 3;
  localparam integer SIDE_TAIL = 0;
  localparam integer SIDE_HEAD = 1;
  localparam integer SIDE_END = 2;
  localparam [SIDE_W-1:0] FIRST_SIDE = 1 << SIDE_HEAD;

  localparam integer PLAN_STATE_W = 3;
  localparam [PLAN_STATE_W-1:0] PLAN_IDLE = 3'd0;
  localparam [PLAN_STATE_W-1:0] PLAN_LOAD = 3'd1;
  localparam [PLAN_STATE_W-1:0] PLAN_SIZE = 3'd2;
  localparam [PLAN_STATE_W-1:0] PLAN_SHAPE = 3'd3;
  localparam [PLAN_STATE_W-1:0] PLAN_WAIT = 3'd4;

  localparam integer BUILD_STATE_W = 3;
  localparam [BUILD_STATE_W-1:0] BUILD_IDLE = 3'd0;
  localparam [BUILD_STATE_W-1:0] BUILD_HEAD = 3'd1;
  localparam [BUILD_STATE_W-1:0] BUILD_PAYLOAD = 3'd2;
  localparam [BUILD_STATE_W-1:0] BUILD_PAD = 3'd3;
  localparam [BUILD_STATE_W-1:0] BUILD_NACK = 3'd4;
  localparam [BUILD_STATE_W-1:0] BUILD_DRAIN = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [CW_NODE_W-1:0] node_id;

  // Next started get
  input wire desc_valid;
  output wire desc_pop;
  input wire [CW_ADDR_W-1:0] desc_src;
  input wire [CW_ADDR_W-1:0] desc_dst;
  input wire [CW_LEN_W-1:0] desc_len;
  input wire [CW_TAG_W-1:0] desc_tag;
  input wire [CW_GEN_W-1:0] desc_gen;
  input wire [CW_CMD_W-1:0] desc_cmd;
  input wire [CW_NTF_EN_W-1:0] desc_ntf_en;
  input wire desc_irq;
  input wire [CW_INC_W-1:0] desc_inc;
  input wire [CW_CTX_W-1:0] desc_src_ctx;
  input wire [CW_CTX_W-1:0] desc_dst_ctx;
  input wire [CW_NODE_W-1:0] desc_src_node;
  input wire desc_xlat;
  input wire desc_xepoch;
  input wire desc_inb;

  // Landing slots
  input wire [CW_LAND_SLOTS-1:0] busy;
  input wire [CW_LAND_SLOTS*CHUNK_BEAT_W-1:0] fill;
  input wire [CW_LAND_SLOTS-1:0] landed;
  input wire [CW_LAND_SLOTS-1:0] failed;
  output wire slot_free;
  output wire [CW_LAND_SLOT_W-1:0] slot_free_id;
  output wire land_rd_en;
  output wire [LAND_ADDR_W-1:0] land_rd_addr;
  input wire [CW_BEAT_W-1:0] land_rd_data;

  // Response packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_end;

  // Operation records
  output wire m_rec_valid;
  input wire m_rec_ready;
  output wire m_rec_ntf;
  output wire [CW_CTX_W-1:0] m_rec_ctx;
  output wire m_rec_irq;
  output wire [CW_NE_W-1:0] m_rec_entry;
  output wire m_rec_inb;

  // Translation release
  output wire rel_valid;
  output wire rel_epoch;

  // Planner registers
  reg [PLAN_STATE_W-1:0] plan_state_reg;
  reg [CW_ADDR_W-1:0] get_src_reg;
  reg [CW_ADDR_W-1:0] get_dst_reg;
  reg [CW_LEN_W-1:0] get_len_reg;
  reg [CW_TAG_W-1:0] get_tag_reg;
  reg [CW_GEN_W-1:0] get_gen_reg;
  reg [CW_CMD_W-1:0] get_cmd_reg;
  reg [CW_NTF_EN_W-1:0] get_ntf_en_reg;
  reg get_irq_reg;
  reg [CW_INC_W-1:0] get_inc_reg;
  reg [CW_CTX_W-1:0] get_src_ctx_reg;
  reg [CW_CTX_W-1:0] get_dst_ctx_reg;
  reg [CW_NODE_W-1:0] get_src_node_reg;
  reg get_xlat_reg;
  reg get_xepoch_reg;
  reg get_inb_reg;
  reg get_lead_reg;
  reg [BEAT_BYTES_W-1:0] get_rot_reg;
  reg [SRC_BEATS_W-1:0] get_src_beats_reg;
  reg [GET_SLOTS_W-1:0] get_slots_reg;
  reg [ROOM_W-1:0] get_room_reg;

  reg plan_valid_reg;
  reg plan_first_reg;
  reg plan_last_reg;
  reg [CW_OFS_W-1:0] plan_ofs_reg;
  reg [CW_LEN_W-1:0] plan_rem_reg;
  reg [CW_LEN_W-1:0] plan_len_reg;
  reg [CW_ADDR_W-1:0] plan_src_reg;
  reg [CW_ADDR_W-1:0] plan_dst_reg;
  reg [PKT_BEATS_W-1:0] plan_beats_reg;
  reg plan_pad_reg;
  reg [PAGE_CHUNK_W-1:0] plan_end_chunk_reg;
  reg [CHUNK_BEAT_W-1:0] plan_end_beat_reg;

  wire plan_take;
  wire plan_nack;

  // Derive per-get constants
  localparam [CW_LEN_W-1:0] BEAT_ROUND = CW_STRB_W[CW_LEN_W-1:0] - 1'b1;
  localparam [CW_LEN_W-1:0] CHUNK_ROUND = CW_CHUNK_BYTES[CW_LEN_W-1:0] - 1'b1;
  wire [CW_LEN_W-1:0] src_beat_ofs = {
    {(CW_LEN_W - BEAT_BYTES_W) {1'b0}}, get_src_reg[BEAT_BYTES_W-1:0]
  };
  wire [CW_LEN_W-1:0] src_chunk_ofs = {
    {(CW_LEN_W - CHUNK_BYTES_W) {1'b0}}, get_src_reg[CHUNK_BYTES_W-1:0]
  };
  wire [ROOM_W-1:0] dst_chunk_ofs = {1'b0, get_dst_reg[CHUNK_BYTES_W-1:0]};
  wire [ROOM_W-1:0] first_room = CW_CHUNK_BYTES[ROOM_W-1:0] - dst_chunk_ofs;

  // Size the next packet
  wire [CW_LEN_W-1:0] first_room_wide = {{(CW_LEN_W - ROOM_W) {1'b0}}, get_room_reg};
  wire [CW_LEN_W-1:0] room = plan_first_reg ? first_room_wide : CW_CHUNK_BYTES[CW_LEN_W-1:0];
  wire size_last = (plan_rem_reg <= room);
  wire [CW_PAGE_W-1:0] size_src_low = get_src_reg[CW_PAGE_W-1:0] + plan_ofs_reg;
  wire [CW_ADDR_W-1:0] size_dst = get_dst_reg + {{(CW_ADDR_W - CW_OFS_W) {1'b0}}, plan_ofs_reg};

  // Find source and payload beats
  wire [CHUNK_BYTES_W:0] shape_dst_ofs = {
    {(CHUNK_BYTES_W - BEAT_BYTES_W + 1) {1'b0}}, plan_dst_reg[BEAT_BYTES_W-1:0]
  };

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat and chunk bits of these sums are kept.
  wire [CW_LEN_W-1:0] src_span = src_beat_ofs + get_len_reg + BEAT_ROUND;
  wire [CW_LEN_W-1:0] slot_span = src_chunk_ofs + get_len_reg + CHUNK_ROUND;
  wire [CW_PAGE_W-1:0] shape_src_end =
      plan_src_reg[CW_PAGE_W-1:0] + plan_len_reg[CW_PAGE_W-1:0] - 1'b1;
  wire [CHUNK_BYTES_W:0] shape_dst_end = shape_dst_ofs + plan_len_reg[CHUNK_BYTES_W:0] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CHUNK_BEAT_W-1:0] shape_beats_less = shape_dst_end[CHUNK_BYTES_W-1:BEAT_BYTES_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_state_reg <= PLAN_IDLE;
      plan_valid_reg <= 1'b0;
      plan_first_reg <= 1'b0;
      plan_last_reg  <= 1'b0;
    end else begin
      case (plan_state_reg)
        PLAN_IDLE: begin
          if (desc_valid) begin
            plan_state_reg <= PLAN_LOAD;
          end
        end
        PLAN_LOAD: begin
          plan_first_reg <= 1'b1;
          plan_state_reg <= PLAN_SIZE;
        end
        PLAN_SIZE: begin
          plan_last_reg  <= size_last;
          plan_state_reg <= PLAN_SHAPE;
        end
        PLAN_SHAPE: begin
          plan_valid_reg <= 1'b1;
          plan_state_reg <= PLAN_WAIT;
        end
        default: begin
          if (plan_take) begin
            plan_valid_reg <= 1'b0;
            plan_first_reg <= 1'b0;
            plan_state_reg <= (plan_last_reg || plan_nack) ? PLAN_IDLE : PLAN_SIZE;
          end
        end
      endcase
    end
  end

  assign desc_pop = (plan_state_reg == PLAN_IDLE) && desc_valid;

  // Load the get and its constants
  always @(posedge clk) begin
    if (desc_pop) begin
      get_src_reg      <= desc_src;
      get_dst_reg      <= desc_dst;
      get_len_reg      <= desc_len;
      get_tag_reg      <= desc_tag;
      get_gen_reg      <= desc_gen;
      get_cmd_reg      <= desc_cmd;
      get_ntf_en_reg   <= desc_ntf_en;
      get_irq_reg      <= desc_irq;
      get_inc_reg      <= desc_inc;
      get_src_ctx_reg  <= desc_src_ctx;
      get_dst_ctx_reg  <= desc_dst_ctx;
      get_src_node_reg <= desc_src_node;
      get_xlat_reg     <= desc_xlat;
      get_xepoch_reg   <= desc_xepoch;
      get_inb_reg      <= desc_inb;
    end
  end

  // The window starts one byte into the older beat. A source that leads the destination by
  // r bytes is rotated by r - 1, and equal alignment by 31.
  always @(posedge clk) begin
    if (plan_state_reg == PLAN_LOAD) begin
      get_lead_reg      <= (get_src_reg[BEAT_BYTES_W-1:0] > get_dst_reg[BEAT_BYTES_W-1:0]);
      get_rot_reg       <= get_src_reg[BEAT_BYTES_W-1:0] - get_dst_reg[BEAT_BYTES_W-1:0] - 1'b1;
      get_src_beats_reg <= src_span[BEAT_BYTES_W+:SRC_BEATS_W];
      get_slots_reg     <= slot_span[CHUNK_BYTES_W+:GET_SLOTS_W];
      get_room_reg      <= first_room;
    end
  end

  // Step through the packets
  always @(posedge clk) begin
    case (plan_state_reg)
      PLAN_LOAD: begin
        plan_ofs_reg <= {CW_OFS_W{1'b0}};
        plan_rem_reg <= get_len_reg;
      end
      PLAN_SIZE: begin
        plan_len_reg <= size_last ? plan_rem_reg : room;
        plan_src_reg <= {get_src_reg[CW_ADDR_W-1:CW_PAGE_W], size_src_low};
        plan_dst_reg <= size_dst;
      end
      PLAN_SHAPE: begin
        plan_end_chunk_reg <= shape_src_end[CW_PAGE_W-1:CHUNK_BYTES_W];
        plan_end_beat_reg  <= shape_src_end[CHUNK_BYTES_W-1:BEAT_BYTES_W];
        plan_beats_reg     <= {1'b0, shape_beats_less} + 1'b1;
        plan_pad_reg       <= !shape_beats_less[0];
      end
      PLAN_WAIT: begin
        if (plan_take) begin
          plan_ofs_reg <= plan_ofs_reg + plan_len_reg[CW_OFS_W-1:0];
          plan_rem_reg <= plan_rem_reg - plan_len_reg;
        end
      end
      default: begin
      end
    endcase
  end

  // Builder registers
  reg [BUILD_STATE_W-1:0] build_state_reg;
  reg [CW_LAND_SLOT_W-1:0] slot_reg;
  reg [CHUNK_BEAT_W-1:0] beat_reg;
  reg [SRC_BEATS_W-1:0] src_left_reg;
  reg [PAGE_CHUNK_W-1:0] chunk_reg;
  reg [GET_SLOTS_W-1:0] slots_left_reg;
  reg [BEAT_BYTES_W-1:0] rot_reg;
  reg [PKT_BEATS_W-1:0] dst_left_reg;
  reg pad_reg;
  reg second_reg;
  reg end_reg;
  reg xlat_reg;
  reg xepoch_reg;

  reg [BUILD_STATE_W-1:0] build_state_next;
  reg [CW_LAND_SLOT_W-1:0] slot_next;
  reg [CHUNK_BEAT_W-1:0] beat_next;
  reg [SRC_BEATS_W-1:0] src_left_next;
  reg [PAGE_CHUNK_W-1:0] chunk_next;
  reg [GET_SLOTS_W-1:0] slots_left_next;
  reg [BEAT_BYTES_W-1:0] rot_next;
  reg [PKT_BEATS_W-1:0] dst_left_next;
  reg pad_next;
  reg second_next;
  reg end_next;
  reg xlat_next;
  reg xepoch_next;

  reg take;
  reg nack;
  reg read;
  reg free;
  reg op_valid;
  reg op_header;
  reg op_second;
  reg op_blank;
  reg op_tail;
  reg op_end;

  wire flit_credit;

  // Current or reloaded cursor
  wire loading = (build_state_reg == BUILD_IDLE) && plan_first_reg;
  wire [SRC_BEATS_W-1:0] start_src_left = loading ? get_src_beats_reg : src_left_reg;
  wire [PAGE_CHUNK_W-1:0] first_chunk = get_src_reg[CW_PAGE_W-1:CHUNK_BYTES_W];
  wire [CHUNK_BEAT_W-1:0] first_beat = get_src_reg[CHUNK_BYTES_W-1:BEAT_BYTES_W];
  wire [PAGE_CHUNK_W-1:0] start_chunk = loading ? first_chunk : chunk_reg;
  wire [CHUNK_BEAT_W-1:0] start_beat = loading ? first_beat : beat_reg;
  wire [GET_SLOTS_W-1:0] start_slots_left = loading ? get_slots_reg : slots_left_reg;

  // A packet starts only once every source beat it reads has landed, so a read error never
  // shows inside a packet. Its reads end in the current slot or the next, and bursts land in
  // beat order.
  wire [PAGE_CHUNK_W-1:0] chunk_gap = plan_end_chunk_reg - start_chunk;
  wire reads_left = (start_src_left != {SRC_BEATS_W{1'b0}});
  wire need_after = reads_left && (chunk_gap == {{(PAGE_CHUNK_W - 1) {1'b0}}, 1'b1});
  wire [CW_LAND_SLOT_W-1:0] slot_after = slot_reg + 1'b1;
  wire [CW_LAND_SLOT_W-1:0] end_slot = need_after ? slot_after : slot_reg;
  wire [CHUNK_BEAT_W-1:0] end_fill = fill[end_slot*CHUNK_BEAT_W+:CHUNK_BEAT_W];
  wire end_landed = landed[end_slot] || (busy[end_slot] && (end_fill > plan_end_beat_reg));
  wire data_landed = !reads_left || (end_landed && (!need_after || landed[slot_reg]));
  wire data_failed = reads_left && (failed[slot_reg] || (need_after && failed[slot_after]));

  always @(*) begin
    build_state_next = build_state_reg;
    slot_next        = slot_reg;
    beat_next        = beat_reg;
    src_left_next    = src_left_reg;
    chunk_next       = chunk_reg;
    slots_left_next  = slots_left_reg;
    rot_next         = rot_reg;
    dst_left_next    = dst_left_reg;
    pad_next         = pad_reg;
    second_next      = second_reg;
    end_next         = end_reg;
    xlat_next        = xlat_reg;
    xepoch_next      = xepoch_reg;
    take             = 1'b0;
    nack             = 1'b0;
    read             = 1'b0;
    free             = 1'b0;
    op_valid         = 1'b0;
    op_header        = 1'b0;
    op_second        = 1'b0;
    op_blank         = 1'b0;
    op_tail          = 1'b0;
    op_end           = 1'b0;

    case (build_state_reg)
      BUILD_IDLE: begin
        if (plan_valid_reg && data_landed && flit_credit) begin
          take      = 1'b1;
          op_valid  = 1'b1;
          op_header = 1'b1;
          if (plan_first_reg) begin
            src_left_next   = get_src_beats_reg;
            chunk_next      = start_chunk;
            beat_next       = start_beat;
            slots_left_next = get_slots_reg;
            rot_next        = get_rot_reg;
            xlat_next       = get_xlat_reg;
            xepoch_next     = get_xepoch_reg;
          end
          end_next = plan_last_reg || data_failed;
          if (data_failed) begin
            nack             = 1'b1;
            src_left_next    = {SRC_BEATS_W{1'b0}};
            build_state_next = BUILD_NACK;
          end else begin
            // Read ahead when the source leads
            read             = plan_first_reg && get_lead_reg;
            dst_left_next    = plan_beats_reg;
            pad_next         = plan_pad_reg;
            build_state_next = BUILD_HEAD;
          end
        end
      end

      BUILD_HEAD: begin
        op_valid         = 1'b1;
        op_second        = 1'b1;
        op_blank         = 1'b1;
        second_next      = 1'b0;
        build_state_next = BUILD_PAYLOAD;
      end

      BUILD_PAYLOAD: begin
        if (second_reg || flit_credit) begin
          op_valid      = 1'b1;
          op_second     = second_reg;
          op_tail       = (dst_left_reg == {{(PKT_BEATS_W - 1) {1'b0}}, 1'b1}) && !pad_reg;
          op_end        = op_tail && end_reg;
          read          = reads_left;
          second_next   = !second_reg;
          dst_left_next = dst_left_reg - 1'b1;
          if (dst_left_reg == {{(PKT_BEATS_W - 1) {1'b0}}, 1'b1}) begin
            build_state_next = pad_reg ? BUILD_PAD : BUILD_IDLE;
          end
        end
      end

      BUILD_PAD, BUILD_NACK: begin
        op_valid         = 1'b1;
        op_second        = 1'b1;
        op_blank         = 1'b1;
        op_tail          = 1'b1;
        op_end           = end_reg;
        build_state_next = (build_state_reg == BUILD_PAD) ? BUILD_IDLE : BUILD_DRAIN;
      end

      default: begin
        // Free a failed get as it lands
        if (slots_left_reg == {GET_SLOTS_W{1'b0}}) begin
          build_state_next = BUILD_IDLE;
        end else if (landed[slot_reg]) begin
          free = 1'b1;
        end
      end
    endcase

    // Advance the read cursor
    if (read) begin
      beat_next     = start_beat + 1'b1;
      src_left_next = start_src_left - 1'b1;
      if ((start_beat == {CHUNK_BEAT_W{1'b1}}) ||
          (start_src_left == {{(SRC_BEATS_W - 1) {1'b0}}, 1'b1})) begin
        free = 1'b1;
      end
    end
    if (free) begin
      slot_next       = slot_after;
      chunk_next      = start_chunk + 1'b1;
      slots_left_next = start_slots_left - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      build_state_reg <= BUILD_IDLE;
      slot_reg        <= {CW_LAND_SLOT_W{1'b0}};
      beat_reg        <= {CHUNK_BEAT_W{1'b0}};
      src_left_reg    <= {SRC_BEATS_W{1'b0}};
      chunk_reg       <= {PAGE_CHUNK_W{1'b0}};
      slots_left_reg  <= {GET_SLOTS_W{1'b0}};
      rot_reg         <= {BEAT_BYTES_W{1'b0}};
      dst_left_reg    <= {PKT_BEATS_W{1'b0}};
      pad_reg         <= 1'b0;
      second_reg      <= 1'b0;
      end_reg         <= 1'b0;
      xlat_reg        <= 1'b0;
      xepoch_reg      <= 1'b0;
    end else begin
      build_state_reg <= build_state_next;
      slot_reg        <= slot_next;
      beat_reg        <= beat_next;
      src_left_reg    <= src_left_next;
      chunk_reg       <= chunk_next;
      slots_left_reg  <= slots_left_next;
      rot_reg         <= rot_next;
      dst_left_reg    <= dst_left_next;
      pad_reg         <= pad_next;
      second_reg      <= second_next;
      end_reg         <= end_next;
      xlat_reg        <= xlat_next;
      xepoch_reg      <= xepoch_next;
    end
  end

  // Release the translation when the last slot is freed, after its last R beat. A failed
  // get frees its slots as they land.
  wire last_free = free && (start_slots_left == {{(GET_SLOTS_W - 1) {1'b0}}, 1'b1});
  wire free_xlat = loading ? get_xlat_reg : xlat_reg;
  wire free_xepoch = loading ? get_xepoch_reg : xepoch_reg;

  assign rel_valid = last_free && free_xlat;
  assign rel_epoch = free_xepoch;

  // Record the get's end
  wire rec_push = take && (plan_last_reg || nack);
  wire [CW_NE_W-1:0] rec_entry;

  assign rec_entry[CW_NE_DATA_LSB+:CW_WORD_W] = {{(CW_WORD_W - CW_ADDR_W) {1'b0}}, get_src_reg};
  assign rec_entry[CW_NE_AUX_LSB+:CW_AUX_W] = {CW_AUX_W{1'b0}};
  assign rec_entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = get_src_node_reg;
  assign rec_entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = get_src_ctx_reg;
  assign rec_entry[CW_NE_CMD_LSB+:CW_CMD_W] = get_cmd_reg;
  assign rec_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = CW_NE_KIND_RSP;
  assign rec_entry[CW_NE_LEN_LSB+:CW_LEN_W] = get_len_reg;
  assign rec_entry[NE_RSVD_LSB+:NE_RSVD_W] = {NE_RSVD_W{1'b0}};
  assign rec_entry[CW_NE_PHASE_BIT] = 1'b0;

  wire rec_ntf = !nack && get_ntf_en_reg[CW_NTF_EN_RSP];
  wire [REC_W-1:0] rec_out;
  wire [REC_COUNT_W-1:0] rec_count_unused;
  // The queue cannot overflow because every record belongs to a packet that holds a flit
  // credit until its tail leaves.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rec_room;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FLIT_DEPTH)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rec_push),
      .s_ready(rec_room),
      .s_data ({get_inb_reg, rec_ntf, get_dst_ctx_reg, get_irq_reg, rec_entry}),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data (rec_out),
      .count  (rec_count_unused)
  );

  assign m_rec_entry = rec_out[0+:CW_NE_W];
  assign m_rec_irq   = rec_out[CW_NE_W];
  assign m_rec_ctx   = rec_out[CW_NE_W+1+:CW_CTX_W];
  assign m_rec_ntf   = rec_out[CW_NE_W+1+CW_CTX_W];
  assign m_rec_inb   = rec_out[CW_NE_W+2+CW_CTX_W];

  assign plan_take    = take;
  assign plan_nack    = nack;
  assign slot_free    = free;
  assign slot_free_id = slot_reg;
  assign land_rd_en   = read;
  assign land_rd_addr = {slot_reg, start_beat};

  // Build the response or NACK header
  reg [CW_BEAT_W-1:0] header;

  always @(*) begin
    header = {CW_BEAT_W{1'b0}};
    header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = nack ? CW_PKT_NACK : CW_PKT_GET_RSP;
    header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = get_src_node_reg;
    header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
    header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = get_src_ctx_reg;
    header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = get_dst_ctx_reg;
    header[CW_HDR_INC_LSB+:CW_INC_W] = get_inc_reg;
    header[CW_HDR_IRQ_BIT] = get_irq_reg;
    header[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = get_ntf_en_reg;
    header[CW_HDR_CMD_LSB+:CW_CMD_W] = get_cmd_reg;
    header[CW_HDR_LEN_LSB+:CW_LEN_W] = nack ? get_len_reg : plan_len_reg;
    header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = nack ? get_dst_reg : plan_dst_reg;
    header[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = nack ? get_src_reg : plan_src_reg;
    header[CW_HDR_TAG_LSB+:CW_TAG_W] = get_tag_reg;
    header[CW_HDR_GEN_LSB+:CW_GEN_W] = get_gen_reg;
    header[CW_HDR_OFS_LSB+:CW_OFS_W] = nack ? {CW_OFS_W{1'b0}} : plan_ofs_reg;
    header[CW_HDR_ERR_LSB+:CW_ERR_W] = nack ? CW_ERR_READ : CW_ERR_NONE;
  end

  // Rotation and output
  wire [SIDE_W-1:0] op_side;
  wire [SIDE_W-1:0] pkt_side;
  wire              pipe_empty_unused;

  assign op_side[SIDE_TAIL] = op_tail;
  assign op_side[SIDE_HEAD] = op_header;
  assign op_side[SIDE_END]  = op_end;

  cw_flit_out #(
      .SIDE_W    (SIDE_W),
      .FIRST_SIDE(FIRST_SIDE)
  ) u_flit (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_read       (read),
      .op_second     (op_second),
      .op_rot        (rot_next),
      .op_side       (op_side),
      .op_insert     (op_header),
      .op_insert_data(header),
      .op_blank      (op_blank),
      .rd_data       (land_rd_data),
      .s_flit_valid  (1'b0),
      .s_flit_data   ({CW_FLIT_W{1'b0}}),
      .s_flit_side   ({SIDE_W{1'b0}}),
      .flit_credit   (flit_credit),
      .pipe_empty    (pipe_empty_unused),
      .m_pkt_valid   (m_pkt_valid),
      .m_pkt_ready   (m_pkt_ready),
      .m_pkt_data    (m_pkt_data),
      .m_pkt_side    (pkt_side)
  );

  assign m_pkt_head = pkt_side[SIDE_HEAD];
  assign m_pkt_tail = pkt_side[SIDE_TAIL];
  assign m_pkt_end  = pkt_side[SIDE_END];

endmodule
