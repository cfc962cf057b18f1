// Completer chunk write engine

module cw_cmp_write (
    clk,
    rst_n,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
    op_valid,
    op_pop,
    op_imm,
    op_err,
    op_addr,
    op_beats,
    op_last_lane,
    op_xlat,
    op_slot,
    op_no_write,
    s_qres_valid,
    s_qres_ready,
    s_qres_frame,
    s_qres_fault,
    ans_valid,
    ans_ready,
    ans_code,
    ans_addr,
    start_err,
    start_rec,
    start_hold,
    start_drop,
    value_valid,
    value_data,
    pkt_ended,
    pkt_cut,
    pkt_avail,
    pkt_finish,
    pkt_finish_slot,
    slot_free,
    slot_next,
    issue_space,
    issue_valid,
    issue_slot,
    issue_beats,
    fail_valid,
    fail_slot,
    write_error,
    write_error_slot,
    m_wr_awvalid,
    m_wr_awready,
    m_wr_awaddr,
    m_wr_awlen,
    m_wr_wvalid,
    m_wr_wready,
    m_wr_wdata,
    m_wr_wstrb,
    m_wr_wlast
);

  `include "cw_rma_defs.vh"

  localparam integer SLOTS = CW_CMP_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer LANE_W = $clog2(CW_STRB_W);
  localparam integer BEATS_W = CW_LEN_W - LANE_W;
  localparam integer AVAIL_W = $clog2(CW_INGRESS_REQ_FLITS * (CW_FLIT_W / CW_BEAT_W) + 1);
  localparam integer BEAT_INDEX_W = $clog2(CW_CHUNK_BEATS);
  localparam integer CHUNK_COUNT_W = BEAT_INDEX_W + 1;
  localparam integer NEEDED_W = CHUNK_COUNT_W + 1;
  localparam integer SIZE_W = NEEDED_W + CHUNK_COUNT_W;
  localparam integer WORD_BYTE_W = $clog2(CW_WORD_W / 8);
  localparam integer BIT_INDEX_W = 3;
  localparam [CHUNK_COUNT_W-1:0] CHUNK_BEATS = CW_CHUNK_BEATS[CHUNK_COUNT_W-1:0];
  localparam [CHUNK_COUNT_W-1:0] CHUNK_COUNT_ONE = 1;
  localparam [BEATS_W-1:0] BEATS_ONE = 1;
  localparam [BEAT_INDEX_W-1:0] BEAT_INDEX_ONE = 1;
  localparam [LANE_W-1:0] LAST_LANE = {LANE_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Request lane input
  input wire s_req_valid;
  output wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  // Operation queue head
  input wire op_valid;
  output wire op_pop;
  input wire op_imm;
  input wire [CW_ERR_W-1:0] op_err;
  input wire [CW_ADDR_W-1:0] op_addr;
  input wire [BEATS_W-1:0] op_beats;
  input wire [LANE_W-1:0] op_last_lane;
  input wire op_xlat;
  input wire op_slot;
  input wire op_no_write;

  // Translation results in header order
  input wire s_qres_valid;
  output wire s_qres_ready;
  input wire [CW_FRAME_W-1:0] s_qres_frame;
  input wire s_qres_fault;

  // Receive slot answers in header order
  input wire ans_valid;
  output wire ans_ready;
  input wire [CW_ERR_W-1:0] ans_code;
  input wire [CW_ADDR_W-1:0] ans_addr;

  // Operation start (fault and refusal merged into the error)
  output wire [CW_ERR_W-1:0] start_err;
  output wire start_rec;
  output wire start_hold;
  output wire start_drop;

  // Second header beat
  output wire value_valid;
  output wire [CW_WORD_W+CW_AUX_W-1:0] value_data;

  // Packet progress from the monitor
  input wire pkt_ended;
  input wire pkt_cut;
  input wire [AVAIL_W-1:0] pkt_avail;
  output wire pkt_finish;
  output wire [SLOT_W-1:0] pkt_finish_slot;

  // Slot table
  input wire slot_free;
  input wire [SLOT_W-1:0] slot_next;
  input wire issue_space;
  output wire issue_valid;
  output wire [SLOT_W-1:0] issue_slot;
  output wire [CHUNK_COUNT_W-1:0] issue_beats;
  output wire fail_valid;
  output wire [SLOT_W-1:0] fail_slot;
  input wire write_error;
  input wire [SLOT_W-1:0] write_error_slot;

  // Memory writes
  output wire m_wr_awvalid;
  input wire m_wr_awready;
  output wire [CW_ADDR_W-1:0] m_wr_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_wr_awlen;
  output wire m_wr_wvalid;
  input wire m_wr_wready;
  output wire [CW_BEAT_W-1:0] m_wr_wdata;
  output wire [CW_STRB_W-1:0] m_wr_wstrb;
  output wire m_wr_wlast;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] S_HEAD = 3'd0;
  localparam [STATE_W-1:0] S_SECOND_HEADER = 3'd1;
  localparam [STATE_W-1:0] S_DATA = 3'd2;
  localparam [STATE_W-1:0] S_DRAIN = 3'd3;
  localparam [STATE_W-1:0] S_FINISH = 3'd4;

  localparam integer BEAT_ADDR_W = CW_ADDR_W - LANE_W;
  localparam integer W_PAYLOAD_W = CW_BEAT_W + CW_STRB_W + 1;
  localparam integer AW_PAYLOAD_W = CW_ADDR_W + CW_AXI_LEN_W;
  localparam [AVAIL_W-1:0] AVAIL_ONE = 1;
  localparam [BEAT_INDEX_W-1:0] LAST_INDEX = {BEAT_INDEX_W{1'b1}};

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [SLOT_W-1:0] slot_reg;
  reg imm_reg;
  reg no_write_reg;
  reg rec_reg;
  reg abandon_reg;
  reg [CW_STRB_W-1:0] head_mask_reg;
  reg [CW_STRB_W-1:0] tail_mask_reg;
  reg [WORD_BYTE_W-1:0] imm_shift_reg;

  // Track the next chunk to issue
  reg [BEAT_ADDR_W-1:0] issue_addr_reg;
  reg [BEATS_W-1:0] issue_left_reg;
  reg [CHUNK_COUNT_W-1:0] chunk_beats_reg;
  reg issue_odd_reg;
  reg [AVAIL_W-1:0] reach_reg;

  // Track the beats still to stream
  reg [BEATS_W-1:0] beats_left_reg;
  reg [BEAT_INDEX_W-1:0] beat_index_reg;
  reg [AVAIL_W-1:0] owed_reg;
  reg first_reg;

  // Load AWs into a registered two-place buffer to keep AWREADY off the ingress buffer's read
  // path. The second place takes the next AW while one waits at the write arbiter.
  wire aw_in_ready;
  wire w_in_ready;
  wire issue_room = aw_in_ready && issue_space;

  // Size the next chunk up to the 256-byte boundary
  // The chunk waits for the whole flit that holds its last beat, because an abort flag
  // arrives only on the second beat of a flit.
  function [SIZE_W-1:0] chunk_size;
    input [BEATS_W-1:0] beats_left;
    input [BEAT_INDEX_W-1:0] addr_low;
    input odd;
    reg [CHUNK_COUNT_W-1:0] room;
    reg [CHUNK_COUNT_W-1:0] beats;
    begin
      room = CHUNK_BEATS - {1'b0, addr_low};
      beats = (beats_left < {{(BEATS_W - CHUNK_COUNT_W) {1'b0}}, room}) ?
          beats_left[CHUNK_COUNT_W-1:0] : room;
      chunk_size = {{1'b0, beats} + {{(NEEDED_W - 1) {1'b0}}, odd == !beats[0]}, beats};
    end
  endfunction

  wire [CHUNK_COUNT_W-1:0] chunk_beats = chunk_beats_reg;
  wire chunk_ready = pkt_ended ? !pkt_cut : (pkt_avail >= reach_reg);
  wire chunk_cut = pkt_ended && pkt_cut;

  // Close a packet cut by a dropped head
  // No beat of it is left, and the next put may be far off.
  wire packet_gone = pkt_ended && (pkt_avail == {AVAIL_W{1'b0}});

  // Decode the current state
  wire in_head = (state_reg == S_HEAD);
  wire in_second_header = (state_reg == S_SECOND_HEADER);
  wire in_data = (state_reg == S_DATA);

  wire start = in_head && s_req_valid && s_req_head && op_valid && slot_free &&
      (!op_slot || ans_valid) &&
      (!op_xlat || s_qres_valid);

  // Rank a translation fault after the node, context and management checks
  // A send asks for its slot only after passing those checks, so a refusal needs no ranking.
  wire late_err = (op_err == CW_ERR_NONE) || (op_err == CW_ERR_BAD_LENGTH) ||
      (op_err == CW_ERR_PAGE_CROSS);
  wire fault = op_xlat && s_qres_fault && late_err;
  wire refused = op_slot && (ans_code != CW_ERR_NONE);
  wire [CW_ERR_W-1:0] op_err_final = fault ? CW_ERR_XLAT_FAULT : (refused ? ans_code : op_err);
  wire [BEAT_ADDR_W-1:0] op_beat_addr = op_xlat ? {s_qres_frame, op_addr[CW_PAGE_W-1:LANE_W]} :
      (op_slot ? ans_addr[CW_ADDR_W-1:LANE_W] : op_addr[CW_ADDR_W-1:LANE_W]);

  // Slot addresses are beat aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ans = &{1'b0, ans_addr[LANE_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the second header beat
  wire value_go = in_second_header && no_write_reg && s_req_valid && !s_req_head && !s_req_abort;
  wire stray = in_head && s_req_valid && !s_req_head;
  wire imm_go = in_second_header && imm_reg && s_req_valid && !s_req_head && !s_req_abort &&
      issue_room && w_in_ready;

  // Issue each chunk once its data is in, ahead of the beats of earlier chunks
  wire stop = chunk_cut || abandon_reg;
  wire issue_open = (issue_left_reg != {BEATS_W{1'b0}});
  wire chunk_go = in_data && issue_open && !stop && chunk_ready && issue_room;

  // Stream the beats of issued chunks
  wire owed = (owed_reg != {AVAIL_W{1'b0}});
  wire stream = in_data && (owed || chunk_go) && s_req_valid && w_in_ready;
  wire chunk_end = (beat_index_reg == LAST_INDEX);
  wire payload_end = (beats_left_reg == BEATS_ONE);

  // Pick which beats to take
  reg take;
  reg fail;
  reg leave;

  always @(*) begin
    take = 1'b0;
    fail = 1'b0;
    leave = 1'b0;
    state_next = state_reg;
    case (state_reg)
      S_HEAD: begin
        if (stray) begin
          take = 1'b1;
        end else if (start) begin
          take = 1'b1;
          if (s_req_tail) begin
            state_next = S_FINISH;
          end else if (op_err_final != CW_ERR_NONE) begin
            state_next = S_DRAIN;
          end else begin
            state_next = S_SECOND_HEADER;
          end
        end
      end
      S_SECOND_HEADER: begin
        if (s_req_valid) begin
          if (s_req_head) begin
            fail  = 1'b1;
            leave = 1'b1;
          end else if (imm_reg || no_write_reg) begin
            if (s_req_abort) begin
              take  = 1'b1;
              fail  = 1'b1;
              leave = 1'b1;
            end else if (imm_go || value_go) begin
              take = 1'b1;
              leave = s_req_tail;
              state_next = S_DRAIN;
            end
          end else begin
            take = 1'b1;
            if (s_req_tail) begin
              fail  = 1'b1;
              leave = 1'b1;
            end else begin
              state_next = S_DATA;
            end
          end
        end else if (packet_gone) begin
          fail  = 1'b1;
          leave = 1'b1;
        end
      end
      S_DATA: begin
        if (stream) begin
          take = 1'b1;
          if (payload_end) begin
            leave = s_req_tail;
            state_next = S_DRAIN;
          end
        end else if (!owed && stop) begin
          fail = chunk_cut;
          state_next = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (s_req_valid) begin
          if (s_req_head) begin
            leave = 1'b1;
          end else begin
            take  = 1'b1;
            leave = s_req_tail;
          end
        end else if (packet_gone) begin
          leave = 1'b1;
        end
      end
      S_FINISH: begin
        leave = 1'b1;
      end
      default: begin
        state_next = S_HEAD;
      end
    endcase

    // Close the packet at its end
    if (leave) begin
      state_next = pkt_ended ? S_HEAD : S_FINISH;
    end
  end

  assign pkt_finish = leave && pkt_ended;
  assign pkt_finish_slot = slot_reg;
  assign s_req_ready = take && rst_n;
  assign op_pop = start;
  assign s_qres_ready = start && op_xlat;
  assign ans_ready = start && op_slot;
  assign start_err = op_err_final;
  assign start_rec = op_slot && !refused;
  assign start_hold = op_xlat && (op_err_final == CW_ERR_NONE);
  assign start_drop = start && op_xlat && (op_err_final != CW_ERR_NONE);
  // Keep the first message word of a send for its record
  wire message_go = rec_reg && stream && first_reg;

  assign value_valid = value_go || message_go;
  assign value_data = message_go ? {{CW_AUX_W{1'b0}}, s_req_data[CW_WORD_W-1:0]} :
      s_req_data[CW_HDR1_CMD_DATA_LSB+:CW_WORD_W+CW_AUX_W];

  // Track the current operation
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_HEAD;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= slot_next;
      imm_reg <= op_imm && !op_no_write;
      no_write_reg <= op_no_write;
      rec_reg <= start_rec;
      issue_addr_reg <= op_beat_addr;
      issue_left_reg <= op_beats;
      beats_left_reg <= op_beats;
      beat_index_reg <= op_beat_addr[BEAT_INDEX_W-1:0];
      first_reg <= 1'b1;
      head_mask_reg <= {CW_STRB_W{1'b1}} << op_addr[LANE_W-1:0];
      tail_mask_reg <= {CW_STRB_W{1'b1}} >> (LAST_LANE - op_last_lane);
      imm_shift_reg <= op_addr[WORD_BYTE_W-1:0];
    end else begin
      if (chunk_go) begin
        issue_addr_reg <= issue_addr_reg + {{(BEAT_ADDR_W - CHUNK_COUNT_W) {1'b0}}, chunk_beats};
        issue_left_reg <= issue_left_reg - {{(BEATS_W - CHUNK_COUNT_W) {1'b0}}, chunk_beats};
      end
      if (stream) begin
        beat_index_reg <= beat_index_reg + BEAT_INDEX_ONE;
        beats_left_reg <= beats_left_reg - BEATS_ONE;
        first_reg <= 1'b0;
      end
    end

    if (in_second_header) begin
      issue_odd_reg <= 1'b0;
    end else if (chunk_go) begin
      issue_odd_reg <= issue_odd_reg ^ chunk_beats[0];
    end
  end

  // Size the next chunk ahead
  // A chunk after the first starts on a 256-byte boundary.
  reg [SIZE_W-1:0] size_next;

  always @(*) begin
    if (chunk_go) begin
      size_next = chunk_size(
        issue_left_reg - {{(BEATS_W - CHUNK_COUNT_W) {1'b0}}, chunk_beats},
        {BEAT_INDEX_W{1'b0}},
        issue_odd_reg ^ chunk_beats[0]
      );
    end else begin
      size_next = chunk_size(issue_left_reg, issue_addr_reg[BEAT_INDEX_W-1:0],
                             issue_odd_reg && !in_second_header);
    end
  end

  always @(posedge clk) begin
    chunk_beats_reg <= size_next[CHUNK_COUNT_W-1:0];
  end

  // Count beats issued but not yet streamed
  // The next chunk is ready once the buffer holds those beats and its own.
  wire [AVAIL_W-1:0] owed_next = owed_reg +
      (chunk_go ? {{(AVAIL_W - CHUNK_COUNT_W) {1'b0}}, chunk_beats} : {AVAIL_W{1'b0}}) -
      (stream ? AVAIL_ONE : {AVAIL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {AVAIL_W{1'b0}};
    end else begin
      owed_reg <= owed_next;
    end
  end

  always @(posedge clk) begin
    reach_reg <= owed_next + {{(AVAIL_W - NEEDED_W) {1'b0}}, size_next[SIZE_W-1:CHUNK_COUNT_W]};
  end

  // Stop after a failed write
  always @(posedge clk) begin
    if (!rst_n) begin
      abandon_reg <= 1'b0;
    end else if (start) begin
      abandon_reg <= 1'b0;
    end else if (write_error && (write_error_slot == slot_reg)) begin
      abandon_reg <= 1'b1;
    end
  end

  // Issue bursts and immediate beats
  wire aw_load = chunk_go || imm_go;
  wire [CW_AXI_LEN_W-1:0] aw_len = imm_go ? {CW_AXI_LEN_W{1'b0}} :
      {{(CW_AXI_LEN_W - CHUNK_COUNT_W) {1'b0}}, chunk_beats - CHUNK_COUNT_ONE};
  wire [AW_PAYLOAD_W-1:0] aw_out;

  cw_skid #(
      .WIDTH(AW_PAYLOAD_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_load),
      .s_ready(aw_in_ready),
      .s_data ({issue_addr_reg, {LANE_W{1'b0}}, aw_len}),
      .m_valid(m_wr_awvalid),
      .m_ready(m_wr_awready),
      .m_data (aw_out)
  );

  assign m_wr_awaddr = aw_out[AW_PAYLOAD_W-1-:CW_ADDR_W];
  assign m_wr_awlen  = aw_out[CW_AXI_LEN_W-1:0];

  assign issue_valid = aw_load;
  assign issue_slot  = slot_reg;
  assign issue_beats = imm_go ? CHUNK_COUNT_ONE : chunk_beats;
  assign fail_valid  = fail;
  assign fail_slot   = slot_reg;

  // Place the immediate value in every 8-byte word
  wire [CW_WORD_W-1:0] imm_value =
      s_req_data[CW_HDR1_CMD_DATA_LSB+:CW_WORD_W] << {imm_shift_reg, {BIT_INDEX_W{1'b0}}};

  // Build the write beat
  wire [CW_STRB_W-1:0] strb_head = first_reg ? head_mask_reg : {CW_STRB_W{1'b1}};
  wire [CW_STRB_W-1:0] strb_tail = payload_end ? tail_mask_reg : {CW_STRB_W{1'b1}};
  wire [CW_BEAT_W-1:0] w_data = imm_go ? {(CW_BEAT_W / CW_WORD_W) {imm_value}} : s_req_data;
  wire w_last = imm_go || chunk_end || payload_end;
  wire [W_PAYLOAD_W-1:0] w_in = {w_data, strb_head & strb_tail, w_last};
  wire [W_PAYLOAD_W-1:0] w_out;

  cw_skid #(
      .WIDTH(W_PAYLOAD_W)
  ) u_w_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(imm_go || stream),
      .s_ready(w_in_ready),
      .s_data (w_in),
      .m_valid(m_wr_wvalid),
      .m_ready(m_wr_wready),
      .m_data (w_out)
  );

  assign m_wr_wdata = w_out[W_PAYLOAD_W-1-:CW_BEAT_W];
  assign m_wr_wstrb = w_out[CW_STRB_W:1];
  assign m_wr_wlast = w_out[0];

endmodule
