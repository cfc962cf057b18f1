// Completer response lane write engine

module cw_cmp_rwrite #(
    parameter integer SEQ_W = 5
) (
    clk,
    rst_n,
    mon_rsp_valid,
    mon_rsp_head,
    mon_rsp_tail,
    mon_rsp_abort,
    beat_valid,
    beat_room,
    beat_data,
    beat_end,
    beat_phantom,
    job_valid,
    job_ok,
    job_seq,
    job_drain,
    job_tag,
    job_gen,
    job_len,
    job_dst_low,
    job_addr,
    job_xlat,
    job_done,
    s_rres_valid,
    s_rres_ready,
    s_rres_frame,
    s_rres_fault,
    s_rres_epoch,
    rel_now_valid,
    rel_now_epoch,
    rel_b_valid,
    rel_b_epoch,
    m_rw_awvalid,
    m_rw_awready,
    m_rw_awaddr,
    m_rw_awlen,
    m_rw_awid,
    m_rw_wvalid,
    m_rw_wready,
    m_rw_wdata,
    m_rw_wstrb,
    m_rw_wlast,
    s_rw_bvalid,
    s_rw_bid,
    s_rw_bresp,
    m_wdone_valid,
    m_wdone_tag,
    m_wdone_gen,
    m_wdone_bytes,
    m_wdone_err
);

  `include "cw_rma_defs.vh"

  localparam integer SEQ_COUNT = 1 << SEQ_W;
  localparam integer LANE_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_LSB = $clog2(CW_CHUNK_BYTES);
  localparam integer BEAT_ADDR_W = CW_ADDR_W - LANE_W;
  localparam integer BEAT_INDEX_W = CHUNK_LSB - LANE_W;
  localparam integer PKT_BEATS_W = 4;
  localparam [PKT_BEATS_W-1:0] HEADER_BEATS = 2;
  localparam integer SLOT_W = CW_WR_SUB_ID_W;
  localparam integer SLOT_INDEX_W = $clog2(CW_CMPRSP_WSLOTS);
  localparam integer BEAT_FIFO_DEPTH = CW_CMPRSP_BEATS;
  localparam integer JOB_FIFO_DEPTH = 4;
  localparam integer BEAT_ENTRY_W = CW_BEAT_W + 2;
  localparam integer W_PAYLOAD_W = CW_BEAT_W + CW_STRB_W + 1;
  localparam integer AW_PAYLOAD_W = CW_ADDR_W + CW_AXI_LEN_W + SLOT_W;

  // Job entry layout
  localparam integer JOB_OK_BIT = 0;
  localparam integer JOB_FORMED_BIT = 1;
  localparam integer JOB_DRAIN_BIT = 2;
  localparam integer JOB_XLAT_BIT = 3;
  localparam integer JOB_SEQ_LSB = 4;
  localparam integer JOB_TAG_LSB = JOB_SEQ_LSB + SEQ_W;
  localparam integer JOB_GEN_LSB = JOB_TAG_LSB + CW_TAG_W;
  localparam integer JOB_LEN_LSB = JOB_GEN_LSB + CW_GEN_W;
  localparam integer JOB_BEAT_ADDR_LSB = JOB_LEN_LSB + CW_LEN_W;
  localparam integer JOB_LAST_BEAT_LSB = JOB_BEAT_ADDR_LSB + BEAT_ADDR_W;
  localparam integer JOB_FIRST_LANE_LSB = JOB_LAST_BEAT_LSB + BEAT_INDEX_W;
  localparam integer JOB_LAST_LANE_LSB = JOB_FIRST_LANE_LSB + LANE_W;
  localparam integer JOB_EXPECT_LSB = JOB_LAST_LANE_LSB + LANE_W;
  localparam integer JOB_W = JOB_EXPECT_LSB + PKT_BEATS_W;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_STREAM = 2'd1;
  localparam [STATE_W-1:0] S_DRAIN = 2'd2;

  input wire clk;
  input wire rst_n;

  // Response VC ingress monitor
  input wire mon_rsp_valid;
  input wire mon_rsp_head;
  input wire mon_rsp_tail;
  input wire mon_rsp_abort;

  // Payload beats of claimed chunks
  input wire beat_valid;
  output wire beat_room;
  input wire [CW_BEAT_W-1:0] beat_data;
  input wire beat_end;
  input wire beat_phantom;

  // Claimed chunks in packet order
  input wire job_valid;
  input wire job_ok;
  input wire [SEQ_W-1:0] job_seq;
  input wire job_drain;
  input wire [CW_TAG_W-1:0] job_tag;
  input wire [CW_GEN_W-1:0] job_gen;
  input wire [CW_LEN_W-1:0] job_len;
  input wire [CHUNK_LSB-1:0] job_dst_low;
  input wire [CW_ADDR_W-1:0] job_addr;
  input wire job_xlat;
  output wire job_done;

  // Translation results in job order
  input wire s_rres_valid;
  output wire s_rres_ready;
  input wire [CW_FRAME_W-1:0] s_rres_frame;
  input wire s_rres_fault;
  input wire s_rres_epoch;

  // Translation releases
  output wire rel_now_valid;
  output wire rel_now_epoch;
  output wire rel_b_valid;
  output wire rel_b_epoch;

  // Memory writes (sub-ID is the write slot)
  output wire m_rw_awvalid;
  input wire m_rw_awready;
  output wire [CW_ADDR_W-1:0] m_rw_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_rw_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_rw_awid;
  output wire m_rw_wvalid;
  input wire m_rw_wready;
  output wire [CW_BEAT_W-1:0] m_rw_wdata;
  output wire [CW_STRB_W-1:0] m_rw_wstrb;
  output wire m_rw_wlast;
  input wire s_rw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_rw_bid;
  input wire [CW_AXI_RESP_W-1:0] s_rw_bresp;

  // Write completions
  output wire m_wdone_valid;
  output wire [CW_TAG_W-1:0] m_wdone_tag;
  output wire [CW_GEN_W-1:0] m_wdone_gen;
  output wire [CW_LEN_W-1:0] m_wdone_bytes;
  output wire [CW_ERR_W-1:0] m_wdone_err;

  integer pick;
  integer slot;

  // Record packet ends
  // A record is reused after SEQ_COUNT heads. The lane takes no head that could let the monitor
  // reach the record of an undecided chunk, which bounds the heads in the ingress buffer.
  reg mon_open_reg;
  reg [SEQ_W-1:0] mon_seq_reg;
  reg [SEQ_W-1:0] mon_cur_reg;
  reg [SEQ_COUNT-1:0] ended_reg;
  reg [SEQ_COUNT-1:0] cut_reg;
  reg [PKT_BEATS_W-1:0] count_reg[0:SEQ_COUNT-1];

  wire mon_end = mon_rsp_tail || mon_rsp_abort;
  wire mon_head = mon_rsp_valid && mon_rsp_head;
  wire mon_body = mon_rsp_valid && !mon_rsp_head && mon_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_open_reg <= 1'b0;
      mon_seq_reg <= {SEQ_W{1'b0}};
      mon_cur_reg <= {SEQ_W{1'b0}};
      ended_reg <= {SEQ_COUNT{1'b0}};
      cut_reg <= {SEQ_COUNT{1'b0}};
    end else if (mon_head) begin
      // End an open packet at a new head
      if (mon_open_reg) begin
        ended_reg[mon_cur_reg] <= 1'b1;
        cut_reg[mon_cur_reg]   <= 1'b1;
      end
      ended_reg[mon_seq_reg] <= mon_end;
      cut_reg[mon_seq_reg] <= mon_end;
      mon_open_reg <= !mon_end;
      mon_cur_reg <= mon_seq_reg;
      mon_seq_reg <= mon_seq_reg + 1'b1;
    end else if (mon_body && mon_end) begin
      ended_reg[mon_cur_reg] <= 1'b1;
      cut_reg[mon_cur_reg] <= mon_rsp_abort;
      mon_open_reg <= 1'b0;
    end
  end

  // Count beats per packet, saturating
  always @(posedge clk) begin
    if (mon_head) begin
      count_reg[mon_seq_reg] <= {{(PKT_BEATS_W - 1) {1'b0}}, 1'b1};
    end else if (mon_body && (count_reg[mon_cur_reg] != {PKT_BEATS_W{1'b1}})) begin
      count_reg[mon_cur_reg] <= count_reg[mon_cur_reg] + 1'b1;
    end
  end

  // Payload beat buffer
  wire buffered_valid;
  wire buffered_pop;
  wire [BEAT_ENTRY_W-1:0] buffered_entry;

  // The FIFO level is unused because the lane pops the ingress buffer only while there is room.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(BEAT_FIFO_DEPTH+1)-1:0] buffered_level;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(BEAT_ENTRY_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_valid),
      .s_ready(beat_room),
      .s_data ({beat_phantom, beat_end, beat_data}),
      .m_valid(buffered_valid),
      .m_ready(buffered_pop),
      .m_data (buffered_entry),
      .count  (buffered_level)
  );

  wire [CW_BEAT_W-1:0] buffered_data = buffered_entry[CW_BEAT_W-1:0];
  wire buffered_end = buffered_entry[CW_BEAT_W];

  // The phantom flag marks the end entry of a cut packet and is kept for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire buffered_phantom = buffered_entry[CW_BEAT_W+1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Size the burst from the claimed address
  // A chunk that would leave its 256-byte block, or whose header disagrees with the tracker
  // on the low address bits, is written like a cut packet because its beats do not line up.
  wire [CHUNK_LSB:0] chunk_end = {1'b0, job_addr[CHUNK_LSB-1:0]} + job_len[CHUNK_LSB:0];
  wire len_fits = (job_len != {CW_LEN_W{1'b0}}) &&
      (job_len <= CW_CHUNK_BYTES[CW_LEN_W-1:0]) && (chunk_end <= CW_CHUNK_BYTES[CHUNK_LSB:0]);
  wire formed = len_fits && (job_addr[CHUNK_LSB-1:0] == job_dst_low);

  // Only the beat count of the span is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHUNK_LSB:0] span = {{(CHUNK_LSB - LANE_W + 1) {1'b0}}, job_addr[LANE_W-1:0]} +
      job_len[CHUNK_LSB:0] + {{(CHUNK_LSB - LANE_W + 1) {1'b0}}, {LANE_W{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_INDEX_W:0] payload_beats = span[CHUNK_LSB:LANE_W];
  wire [BEAT_INDEX_W-1:0] last_beat = payload_beats[BEAT_INDEX_W-1:0] - 1'b1;
  wire [LANE_W-1:0] last_lane = job_addr[LANE_W-1:0] + job_len[LANE_W-1:0] - 1'b1;
  wire [PKT_BEATS_W-1:0] expect_beats = HEADER_BEATS + payload_beats +
      {{(PKT_BEATS_W - 1) {1'b0}}, payload_beats[0]};

  wire [JOB_W-1:0] job_in;

  assign job_in[JOB_OK_BIT] = job_ok;
  assign job_in[JOB_FORMED_BIT] = formed;
  assign job_in[JOB_DRAIN_BIT] = job_drain;
  assign job_in[JOB_XLAT_BIT] = job_xlat;
  assign job_in[JOB_SEQ_LSB+:SEQ_W] = job_seq;
  assign job_in[JOB_TAG_LSB+:CW_TAG_W] = job_tag;
  assign job_in[JOB_GEN_LSB+:CW_GEN_W] = job_gen;
  assign job_in[JOB_LEN_LSB+:CW_LEN_W] = job_len;
  assign job_in[JOB_BEAT_ADDR_LSB+:BEAT_ADDR_W] = job_addr[CW_ADDR_W-1:LANE_W];
  assign job_in[JOB_LAST_BEAT_LSB+:BEAT_INDEX_W] = last_beat;
  assign job_in[JOB_FIRST_LANE_LSB+:LANE_W] = job_addr[LANE_W-1:0];
  assign job_in[JOB_LAST_LANE_LSB+:LANE_W] = last_lane;
  assign job_in[JOB_EXPECT_LSB+:PKT_BEATS_W] = expect_beats;

  // Queue jobs in packet order
  wire job_head_valid;
  wire [JOB_W-1:0] job_head;

  // The push ignores ready because the lane claims no more chunks than the queue holds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire job_push_ready;
  wire [$clog2(JOB_FIFO_DEPTH+1)-1:0] job_level;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_FIFO_DEPTH)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(job_valid),
      .s_ready(job_push_ready),
      .s_data (job_in),
      .m_valid(job_head_valid),
      .m_ready(job_done),
      .m_data (job_head),
      .count  (job_level)
  );

  wire head_ok = job_head[JOB_OK_BIT];
  wire head_formed = job_head[JOB_FORMED_BIT];
  wire head_drain = job_head[JOB_DRAIN_BIT];
  wire head_xlat = job_head[JOB_XLAT_BIT];
  wire [SEQ_W-1:0] head_seq = job_head[JOB_SEQ_LSB+:SEQ_W];
  wire [CW_TAG_W-1:0] head_tag = job_head[JOB_TAG_LSB+:CW_TAG_W];
  wire [CW_GEN_W-1:0] head_gen = job_head[JOB_GEN_LSB+:CW_GEN_W];
  wire [CW_LEN_W-1:0] head_len = job_head[JOB_LEN_LSB+:CW_LEN_W];
  wire [BEAT_ADDR_W-1:0] head_beat_addr = job_head[JOB_BEAT_ADDR_LSB+:BEAT_ADDR_W];
  wire [BEAT_INDEX_W-1:0] head_last_beat = job_head[JOB_LAST_BEAT_LSB+:BEAT_INDEX_W];
  wire [LANE_W-1:0] head_first_lane = job_head[JOB_FIRST_LANE_LSB+:LANE_W];
  wire [LANE_W-1:0] head_last_lane = job_head[JOB_LAST_LANE_LSB+:LANE_W];
  wire [PKT_BEATS_W-1:0] head_expect = job_head[JOB_EXPECT_LSB+:PKT_BEATS_W];

  // Find the head job's packet
  wire rec_ended = ended_reg[head_seq];
  wire rec_whole = !cut_reg[head_seq] && (count_reg[head_seq] == head_expect);

  // Pick a free write slot
  reg [CW_CMPRSP_WSLOTS-1:0] busy_reg;
  reg [SLOT_W-1:0] free_slot;
  reg slot_avail;

  always @(*) begin
    free_slot  = {SLOT_W{1'b0}};
    slot_avail = 1'b0;
    for (pick = CW_CMPRSP_WSLOTS - 1; pick >= 0; pick = pick - 1) begin
      if (!busy_reg[pick]) begin
        free_slot  = pick[SLOT_W-1:0];
        slot_avail = 1'b1;
      end
    end
  end

  // Index the slot arrays
  wire [SLOT_INDEX_W-1:0] free_index = free_slot[SLOT_INDEX_W-1:0];
  wire [SLOT_INDEX_W-1:0] b_index = s_rw_bid[SLOT_INDEX_W-1:0];

  // Decide the head job
  // A decision needs only an empty plan register, not an idle stream, so the next packet's AW
  // goes out while the previous packet's beats are still streaming.
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  wire aw_room;
  reg cut_pending_reg;
  reg plan_valid_reg;

  wire in_idle = (state_reg == S_IDLE);
  wire in_stream = (state_reg == S_STREAM);
  wire in_drain = (state_reg == S_DRAIN);
  wire decide = job_head_valid && !plan_valid_reg;
  wire refused_go = decide && !head_ok;
  wire checked = decide && head_ok && rec_ended && (!head_xlat || s_rres_valid);
  wire fault = head_xlat && s_rres_fault;
  wire write_go = checked && !fault && head_formed && rec_whole && slot_avail && aw_room;
  wire cut_go = checked && (fault || !(head_formed && rec_whole)) && !cut_pending_reg;

  // A fault ranks ahead of a cut or malformed packet
  wire [CW_ERR_W-1:0] cut_err = fault ? CW_ERR_XLAT_FAULT : CW_ERR_READ;
  wire [BEAT_ADDR_W-1:0] write_beat_addr = head_xlat ?
      {s_rres_frame, head_beat_addr[CW_PAGE_W-LANE_W-1:0]} : head_beat_addr;

  assign s_rres_ready = (write_go || cut_go) && head_xlat;
  assign rel_now_valid = cut_go && head_xlat;
  assign rel_now_epoch = s_rres_epoch;

  assign job_done = refused_go || write_go || cut_go;

  // Plan the packet's beats
  wire plan_push = write_go || ((refused_go || cut_go) && head_drain);
  reg plan_write_reg;
  reg [BEAT_INDEX_W-1:0] plan_last_beat_reg;
  reg [LANE_W-1:0] plan_first_lane_reg;
  reg [LANE_W-1:0] plan_last_lane_reg;

  // Stream the burst, drop the rest
  reg [BEAT_INDEX_W-1:0] beats_left_reg;
  reg first_reg;
  reg [LANE_W-1:0] first_lane_reg;
  reg [LANE_W-1:0] last_lane_reg;

  wire w_in_ready;
  wire stream = in_stream && buffered_valid && w_in_ready;
  wire stream_last = (beats_left_reg == {BEAT_INDEX_W{1'b0}});
  wire drain = in_drain && buffered_valid;
  wire packet_over = in_idle || (stream && stream_last && buffered_end) || (drain && buffered_end);
  wire plan_take = plan_valid_reg && packet_over;

  // Start a plan in its own cycle when the stream is idle
  wire plan_direct = plan_push && in_idle;
  wire start = plan_take || plan_direct;
  wire start_write = plan_take ? plan_write_reg : write_go;

  assign buffered_pop = stream || drain;

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_valid_reg <= 1'b0;
    end else if (plan_push && !plan_direct) begin
      plan_valid_reg <= 1'b1;
    end else if (plan_take) begin
      plan_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (plan_push) begin
      plan_write_reg <= write_go;
      plan_last_beat_reg <= head_last_beat;
      plan_first_lane_reg <= head_first_lane;
      plan_last_lane_reg <= head_last_lane;
    end
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = start_write ? S_STREAM : S_DRAIN;
        end
      end
      S_STREAM: begin
        if (plan_take) begin
          state_next = plan_write_reg ? S_STREAM : S_DRAIN;
        end else if (stream && stream_last) begin
          state_next = buffered_end ? S_IDLE : S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (plan_take) begin
          state_next = plan_write_reg ? S_STREAM : S_DRAIN;
        end else if (drain && buffered_end) begin
          state_next = S_IDLE;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (plan_take) begin
      beats_left_reg <= plan_last_beat_reg;
      first_reg <= 1'b1;
      first_lane_reg <= plan_first_lane_reg;
      last_lane_reg <= plan_last_lane_reg;
    end else if (plan_direct) begin
      beats_left_reg <= head_last_beat;
      first_reg <= 1'b1;
      first_lane_reg <= head_first_lane;
      last_lane_reg <= head_last_lane;
    end else if (stream) begin
      beats_left_reg <= beats_left_reg - 1'b1;
      first_reg <= 1'b0;
    end
  end

  // Buffer two AWs
  // The AW is held stable until accepted, because the hazard gate can mask it. Its second
  // place takes the next packet's AW while one waits at the gate or the write arbiter, and
  // both the output and the ready stay registered.
  wire [CW_AXI_LEN_W-1:0] write_len = {{(CW_AXI_LEN_W - BEAT_INDEX_W) {1'b0}}, head_last_beat};
  wire [AW_PAYLOAD_W-1:0] aw_in = {write_beat_addr, {LANE_W{1'b0}}, write_len, free_slot};
  wire [AW_PAYLOAD_W-1:0] aw_out;
  wire aw_out_valid;

  cw_skid #(
      .WIDTH(AW_PAYLOAD_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_go),
      .s_ready(aw_room),
      .s_data (aw_in),
      .m_valid(aw_out_valid),
      .m_ready(m_rw_awready),
      .m_data (aw_out)
  );

  assign m_rw_awvalid = aw_out_valid && rst_n;
  assign m_rw_awaddr  = aw_out[AW_PAYLOAD_W-1-:CW_ADDR_W];
  assign m_rw_awlen   = aw_out[SLOT_W+:CW_AXI_LEN_W];
  assign m_rw_awid    = aw_out[SLOT_W-1:0];

  // Build write beats and strobes
  wire [CW_STRB_W-1:0] strb_first = first_reg ? ({CW_STRB_W{1'b1}} << first_lane_reg) :
      {CW_STRB_W{1'b1}};
  wire [CW_STRB_W-1:0] strb_last = stream_last ?
      ({CW_STRB_W{1'b1}} >> ({LANE_W{1'b1}} - last_lane_reg)) : {CW_STRB_W{1'b1}};
  wire [W_PAYLOAD_W-1:0] w_out;
  wire w_out_valid;

  cw_skid #(
      .WIDTH(W_PAYLOAD_W)
  ) u_w_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stream),
      .s_ready(w_in_ready),
      .s_data ({buffered_data, strb_first & strb_last, stream_last}),
      .m_valid(w_out_valid),
      .m_ready(m_rw_wready),
      .m_data (w_out)
  );

  assign m_rw_wvalid = w_out_valid && rst_n;

  assign m_rw_wdata  = w_out[W_PAYLOAD_W-1-:CW_BEAT_W];
  assign m_rw_wstrb  = w_out[CW_STRB_W:1];
  assign m_rw_wlast  = w_out[0];

  // Track write slots
  reg [CW_TAG_W-1:0] slot_tag_reg[0:CW_CMPRSP_WSLOTS-1];
  reg [CW_GEN_W-1:0] slot_gen_reg[0:CW_CMPRSP_WSLOTS-1];
  reg [CW_LEN_W-1:0] slot_bytes_reg[0:CW_CMPRSP_WSLOTS-1];
  reg [CW_CMPRSP_WSLOTS-1:0] slot_xlat_reg;
  reg [CW_CMPRSP_WSLOTS-1:0] slot_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {CW_CMPRSP_WSLOTS{1'b0}};
      slot_xlat_reg <= {CW_CMPRSP_WSLOTS{1'b0}};
      slot_epoch_reg <= {CW_CMPRSP_WSLOTS{1'b0}};
    end else begin
      if (write_go) begin
        slot_xlat_reg[free_index]  <= head_xlat;
        slot_epoch_reg[free_index] <= s_rres_epoch;
      end
      for (slot = 0; slot < CW_CMPRSP_WSLOTS; slot = slot + 1) begin
        if (write_go && (free_slot == slot[SLOT_W-1:0])) begin
          busy_reg[slot] <= 1'b1;
        end else if (s_rw_bvalid && (s_rw_bid == slot[SLOT_W-1:0])) begin
          busy_reg[slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (write_go) begin
      slot_tag_reg[free_index]   <= head_tag;
      slot_gen_reg[free_index]   <= head_gen;
      slot_bytes_reg[free_index] <= head_len;
    end
  end

  // Release translations at the B
  assign rel_b_valid = s_rw_bvalid && slot_xlat_reg[b_index];
  assign rel_b_epoch = slot_epoch_reg[b_index];

  // Report completions
  // A B is reported ahead of a cut chunk.
  reg [CW_TAG_W-1:0] cut_tag_reg;
  reg [CW_GEN_W-1:0] cut_gen_reg;
  reg [CW_ERR_W-1:0] cut_err_reg;
  reg wdone_valid_reg;
  reg [CW_TAG_W-1:0] wdone_tag_reg;
  reg [CW_GEN_W-1:0] wdone_gen_reg;
  reg [CW_LEN_W-1:0] wdone_bytes_reg;
  reg [CW_ERR_W-1:0] wdone_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_pending_reg <= 1'b0;
    end else if (cut_go) begin
      cut_pending_reg <= 1'b1;
    end else if (!s_rw_bvalid) begin
      cut_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cut_go) begin
      cut_tag_reg <= head_tag;
      cut_gen_reg <= head_gen;
      cut_err_reg <= cut_err;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_valid_reg <= 1'b0;
    end else begin
      wdone_valid_reg <= s_rw_bvalid || cut_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (s_rw_bvalid) begin
      wdone_tag_reg   <= slot_tag_reg[b_index];
      wdone_gen_reg   <= slot_gen_reg[b_index];
      wdone_bytes_reg <= slot_bytes_reg[b_index];
      wdone_err_reg   <= (s_rw_bresp == CW_AXI_RESP_OKAY) ? CW_ERR_NONE : CW_ERR_WRITE;
    end else begin
      wdone_tag_reg   <= cut_tag_reg;
      wdone_gen_reg   <= cut_gen_reg;
      wdone_bytes_reg <= {CW_LEN_W{1'b0}};
      wdone_err_reg   <= cut_err_reg;
    end
  end

  assign m_wdone_valid = wdone_valid_reg && rst_n;
  assign m_wdone_tag   = wdone_tag_reg;
  assign m_wdone_gen   = wdone_gen_reg;
  assign m_wdone_bytes = wdone_bytes_reg;
  assign m_wdone_err   = wdone_err_reg;

endmodule
