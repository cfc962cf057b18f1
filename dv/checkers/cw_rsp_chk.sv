// Responder checker

module cw_rsp_chk (
    clk,
    rst_n,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    nack_tx,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_tag,
    s_rd_valid,
    s_rd_tag,
    s_amo_valid,
    s_amo_ready,
    s_amo_request,
    source_valid,
    source_ready,
    nack_beat,
    get_beat,
    amo_beat,
    s_get_valid,
    s_get_ready,
    s_get_hdr,
    get_rd_valid,
    get_rd_ready,
    get_rd_addr,
    get_rd_len,
    get_rd_slot,
    get_r_valid,
    get_r_slot,
    get_r_last,
    slot_alloc,
    slot_alloc_id,
    slot_free,
    slot_free_id,
    busy,
    landed,
    fill,
    land_rd_en,
    land_rd_addr,
    used,
    flit_push,
    flit_room,
    get_start,
    src_left,
    slots_left,
    build_idle,
    plan_valid,
    reads_left,
    chunk_gap,
    m_lk_valid,
    m_lk_ready,
    m_lk_page,
    m_lk_ctx,
    m_lk_read,
    m_lk_write,
    s_res_valid,
    s_res_ready,
    s_res_frame,
    s_res_fault,
    s_res_epoch,
    m_rel_valid,
    m_rel_epoch,
    rel_idle,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    m_mr_valid,
    m_mr_ready,
    m_mr_addr,
    s_mr_valid,
    mr_taken,
    mr_slot,
    inb_epoch,
    inb_open,
    req_emit,
    end_sent,
    out_end,
    rec_valid,
    get_end_take,
    get_rec_valid
);

  `include "cw_rma_defs.vh"

  localparam integer SOURCES = 3;
  localparam integer PKT_W = CW_BEAT_W + 2;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BYTES_W = $clog2(CW_CHUNK_BYTES);
  localparam integer CHUNK_BEAT_W = CHUNK_BYTES_W - BEAT_BYTES_W;
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer PAGE_CHUNK_W = CW_PAGE_W - CHUNK_BYTES_W;
  localparam integer SLOT_COUNT_W = CW_LAND_SLOT_W + 1;
  localparam integer SRC_BEATS_W = PAGE_BEAT_W + 1;
  localparam integer GET_SLOTS_W = PAGE_CHUNK_W + 1;

  input logic clk;
  input logic rst_n;

  input logic s_req_valid;
  input logic s_req_ready;
  input logic [CW_BEAT_W-1:0] s_req_data;
  input logic s_req_head;
  input logic s_req_tail;
  input logic s_req_abort;

  input logic m_pkt_valid;
  input logic m_pkt_ready;
  input logic [CW_BEAT_W-1:0] m_pkt_data;
  input logic m_pkt_head;
  input logic m_pkt_tail;
  input logic m_pkt_abort;
  input logic nack_tx;

  input logic m_rd_valid;
  input logic m_rd_ready;
  input logic [CW_ADDR_W-1:0] m_rd_addr;
  input logic [CW_AXI_LEN_W-1:0] m_rd_len;
  input logic [CW_RD_TAG_W-1:0] m_rd_tag;
  input logic s_rd_valid;
  input logic [CW_RD_TAG_W-1:0] s_rd_tag;

  // Atomic engine input
  input logic s_amo_valid;
  input logic s_amo_ready;
  input logic [CW_FLIT_W-1:0] s_amo_request;

  // Source packet streams of the merge
  input logic [SOURCES-1:0] source_valid;
  input logic [SOURCES-1:0] source_ready;
  input logic [PKT_W-1:0] nack_beat;
  input logic [PKT_W-1:0] get_beat;
  input logic [PKT_W-1:0] amo_beat;

  // Get streamer
  input logic s_get_valid;
  input logic s_get_ready;
  input logic [CW_BEAT_W-1:0] s_get_hdr;
  input logic get_rd_valid;
  input logic get_rd_ready;
  input logic [CW_ADDR_W-1:0] get_rd_addr;
  input logic [CW_AXI_LEN_W-1:0] get_rd_len;
  input logic [CW_LAND_SLOT_W-1:0] get_rd_slot;
  input logic get_r_valid;
  input logic [CW_LAND_SLOT_W-1:0] get_r_slot;
  input logic get_r_last;
  input logic slot_alloc;
  input logic [CW_LAND_SLOT_W-1:0] slot_alloc_id;
  input logic slot_free;
  input logic [CW_LAND_SLOT_W-1:0] slot_free_id;
  input logic [CW_LAND_SLOTS-1:0] busy;
  input logic [CW_LAND_SLOTS-1:0] landed;
  input logic [CW_LAND_SLOTS*CHUNK_BEAT_W-1:0] fill;
  input logic land_rd_en;
  input logic [CW_LAND_SLOT_W+CHUNK_BEAT_W-1:0] land_rd_addr;
  input logic [SLOT_COUNT_W-1:0] used;

  // Builder
  input logic flit_push;
  input logic flit_room;
  input logic get_start;
  input logic [SRC_BEATS_W-1:0] src_left;
  input logic [GET_SLOTS_W-1:0] slots_left;
  input logic build_idle;
  input logic plan_valid;
  input logic reads_left;
  input logic [PAGE_CHUNK_W-1:0] chunk_gap;

  // Translation client
  input logic m_lk_valid;
  input logic m_lk_ready;
  input logic [CW_PAGE_NUM_W-1:0] m_lk_page;
  input logic [CW_CTX_W-1:0] m_lk_ctx;
  input logic m_lk_read;
  input logic m_lk_write;
  input logic s_res_valid;
  input logic s_res_ready;
  input logic [CW_FRAME_W-1:0] s_res_frame;
  input logic s_res_fault;
  input logic s_res_epoch;
  input logic m_rel_valid;
  input logic m_rel_epoch;
  input logic rel_idle;

  // Notification requests
  input logic m_ntf_valid;
  input logic m_ntf_ready;
  input logic [CW_CTX_W-1:0] m_ntf_ctx;
  input logic m_ntf_irq;
  input logic [CW_NE_W-1:0] m_ntf_entry;

  // Management reads
  input logic m_mr_valid;
  input logic m_mr_ready;
  input logic [CW_REG_ADDR_W-1:0] m_mr_addr;
  input logic s_mr_valid;
  input logic mr_taken;
  input logic [CW_LAND_SLOT_W-1:0] mr_slot;

  // Inbound accounting
  input logic inb_epoch;
  input logic [CW_INB_EPOCHS-1:0] inb_open;
  input logic req_emit;
  input logic end_sent;
  input logic out_end;
  input logic rec_valid;
  input logic get_end_take;
  input logic get_rec_valid;

  localparam int Slots = CW_LAND_SLOTS;
  localparam logic [CW_PKT_TYPE_W-1:0] PktGetRsp = CW_PKT_GET_RSP;
  localparam logic [CW_PKT_TYPE_W-1:0] PktNack = CW_PKT_NACK;
  localparam int AmoBit = CW_RSP_RD_AMO_BIT;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold valid and payload until ready
  req_stable :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(
      {s_req_data, s_req_head, s_req_tail, s_req_abort}
  ));

  pkt_stable :
  assert property (m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
      {m_pkt_data, m_pkt_head, m_pkt_tail, m_pkt_abort}
  ));

  rd_stable :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_addr, m_rd_len, m_rd_tag}
  ));

  amo_stable :
  assert property (s_amo_valid && !s_amo_ready |=> s_amo_valid && $stable(s_amo_request));

  get_stable :
  assert property (s_get_valid && !s_get_ready |=> s_get_valid && $stable(s_get_hdr));

  get_rd_stable :
  assert property (get_rd_valid && !get_rd_ready |=> get_rd_valid && $stable(
      {get_rd_addr, get_rd_len, get_rd_slot}
  ));

  nack_source_stable :
  assert property (source_valid[0] && !source_ready[0] |=> source_valid[0] && $stable(nack_beat));

  get_source_stable :
  assert property (source_valid[1] && !source_ready[1] |=> source_valid[1] && $stable(get_beat));

  amo_source_stable :
  assert property (source_valid[2] && !source_ready[2] |=> source_valid[2] && $stable(amo_beat));

  // Grant one source at a time
  one_source :
  assert property ($onehot0(source_ready));

  // Keep the ready low through reset
  ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_req_ready && !m_pkt_valid &&
                   !m_rd_valid);

  // Read bursts stay inside one 256-byte chunk, atomic reads are one beat
  rd_burst_shape :
  assert property (m_rd_valid && !m_rd_tag[AmoBit] |-> m_rd_addr[BEAT_BYTES_W-1:0] == '0 &&
                   m_rd_len < 8'd8 &&
                   {1'b0, m_rd_addr[BEAT_BYTES_W+:CHUNK_BEAT_W]} + m_rd_len[CHUNK_BEAT_W:0] < 4'd8 &&
                   m_rd_tag[AmoBit-1:CW_LAND_SLOT_W] == '0);

  amo_rd_shape :
  assert property (m_rd_valid && m_rd_tag[AmoBit] |-> m_rd_len == 8'd0);

  // Track packet framing at the port
  logic in_packet;
  logic second_beat;
  int beats;
  logic [CW_PKT_TYPE_W-1:0] packet_type;
  wire beat_taken = m_pkt_valid && m_pkt_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      second_beat <= 1'b0;
      beats       <= 0;
      packet_type <= 4'd0;
    end else if (beat_taken) begin
      in_packet   <= !m_pkt_tail;
      second_beat <= !second_beat;
      beats       <= m_pkt_tail ? 0 : beats + 1;
      if (m_pkt_head) packet_type <= m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
    end
  end

  head_first :
  assert property (m_pkt_valid && !in_packet |-> m_pkt_head);

  head_only_first :
  assert property (m_pkt_valid && in_packet |-> !m_pkt_head);

  tail_on_second_beat :
  assert property (m_pkt_valid && m_pkt_tail |-> second_beat);

  no_abort :
  assert property (m_pkt_valid |-> !m_pkt_abort);

  flit_contiguous :
  assert property (beat_taken && !second_beat |=> m_pkt_valid);

  response_vc :
  assert property (m_pkt_valid && m_pkt_head |-> m_pkt_data[CW_HDR_TYPE_LSB+CW_PKT_VC_BIT]);

  get_rsp_length :
  assert property (m_pkt_valid && in_packet && packet_type == PktGetRsp |-> beats < 10);

  one_flit_replies :
  assert property (m_pkt_valid && in_packet && packet_type != PktGetRsp |-> beats < 2);

  // Count NACK packets against nack_tx
  logic nack_left;

  always_ff @(posedge clk) begin
    if (!rst_n) nack_left <= 1'b0;
    else
      nack_left <= beat_taken && m_pkt_head &&
          m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == PktNack;
  end

  nack_count :
  assert property (nack_tx == nack_left);

  // Track landing slots
  int unsigned beats_owed[Slots];
  logic [Slots-1:0] issued;
  wire get_rd_taken = get_rd_valid && get_rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Slots; i++) beats_owed[i] <= 0;
      issued <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        beats_owed[i] <= beats_owed[i] +
            ((get_rd_taken && get_rd_slot == CW_LAND_SLOT_W'(i)) ? 32'(get_rd_len) + 1 : 0) +
            ((mr_taken && mr_slot == CW_LAND_SLOT_W'(i)) ? 1 : 0) -
            ((get_r_valid && get_r_slot == CW_LAND_SLOT_W'(i)) ? 1 : 0);
      end
      if (slot_alloc) issued[slot_alloc_id] <= 1'b0;
      if (get_rd_taken) issued[get_rd_slot] <= 1'b1;
      if (mr_taken) issued[mr_slot] <= 1'b1;
    end
  end

  slot_limit :
  assert property (used <= SLOT_COUNT_W'(Slots) && $countones(busy) == int'(used));

  slot_alloc_unused :
  assert property (slot_alloc |-> !busy[slot_alloc_id]);

  slot_free_used :
  assert property (slot_free |-> busy[slot_free_id]);

  slot_free_drained :
  assert property (slot_free |-> landed[slot_free_id] && beats_owed[slot_free_id] == 0);

  rd_for_busy_slot :
  assert property (get_rd_valid |-> busy[get_rd_slot]);

  r_for_issued_slot :
  assert property (get_r_valid |-> busy[get_r_slot] && issued[get_r_slot] &&
                   beats_owed[get_r_slot] != 0 && !landed[get_r_slot]);

  r_last_matches :
  assert property (get_r_valid |-> get_r_last == (beats_owed[get_r_slot] == 1));

  r_tag_known :
  assert property (s_rd_valid && !s_rd_tag[AmoBit] |-> s_rd_tag[AmoBit-1:CW_LAND_SLOT_W] == '0);

  // Read only beats that have landed
  wire [CW_LAND_SLOT_W-1:0] read_slot = land_rd_addr[CHUNK_BEAT_W+:CW_LAND_SLOT_W];
  wire [  CHUNK_BEAT_W-1:0] read_beat = land_rd_addr[CHUNK_BEAT_W-1:0];

  landing_read_landed :
  assert property (land_rd_en |-> busy[read_slot] &&
                   (landed[read_slot] || fill[CHUNK_BEAT_W*read_slot+:CHUNK_BEAT_W] > read_beat));

  // Flit credits keep the flit queue from overflowing
  flit_queue_room :
  assert property (flit_push |-> flit_room);

  // A get starts only after the one before has read and freed everything
  get_start_clean :
  assert property (get_start |-> src_left == 8'd0 && slots_left == 5'd0);

  // A packet reads from the current slot and at most the next one
  packet_two_slots :
  assert property (build_idle && plan_valid && reads_left |-> chunk_gap <= 4'd1);

  // Keep the new clients quiet through reset
  clients_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_lk_valid && !s_res_ready &&
                   !m_ntf_valid && !m_mr_valid);

  // Lookup and result handshakes
  lk_stable :
  assert property (m_lk_valid && !m_lk_ready |=> m_lk_valid && $stable(
      {m_lk_page, m_lk_ctx, m_lk_read, m_lk_write}
  ));

  lk_read :
  assert property (m_lk_valid |-> m_lk_read);

  res_stable :
  assert property (s_res_valid && !s_res_ready |=> s_res_valid && $stable(
      {s_res_frame, s_res_fault, s_res_epoch}
  ));

  // One lookup per accepted request at most, one result per lookup, and one
  // release per result, the releases never ahead of the results
  int requests;
  int lookups;
  int results[2];
  int releases[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requests <= 0;
      lookups <= 0;
      results <= '{0, 0};
      releases <= '{0, 0};
    end else begin
      requests <= requests + int'(req_emit);
      lookups <= lookups + int'(m_lk_valid && m_lk_ready);
      if (s_res_valid && s_res_ready) results[s_res_epoch] <= results[s_res_epoch] + 1;
      if (m_rel_valid) releases[m_rel_epoch] <= releases[m_rel_epoch] + 1;
    end
  end

  lookup_per_request :
  assert property (lookups <= requests);

  result_per_lookup :
  assert property (results[0] + results[1] <= lookups);

  release_after_result :
  assert property (releases[0] <= results[0] && releases[1] <= results[1]);

  // Once nothing is open every translation taken has been released
  release_all :
  assert property (inb_open == 2'b00 && rel_idle && !s_res_valid && !m_lk_valid &&
                   lookups == results[0] + results[1] |->
                   releases[0] == results[0] && releases[1] == results[1]);

  // Notification requests are stable, responder kind, phase and reserved clear
  ntf_stable :
  assert property (m_ntf_valid && !m_ntf_ready |=> m_ntf_valid && $stable(
      {m_ntf_ctx, m_ntf_irq, m_ntf_entry}
  ));

  ntf_shape :
  assert property (m_ntf_valid |-> m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_RSP &&
                   m_ntf_entry[CW_NE_W-1:CW_NE_BODY_W] == '0 &&
                   m_ntf_entry[CW_NE_AUX_LSB+:CW_AUX_W] == '0);

  // Management reads: stable, aligned, and one outstanding at a time
  logic mr_open;

  always_ff @(posedge clk) begin
    if (!rst_n) mr_open <= 1'b0;
    else if (m_mr_valid && m_mr_ready) mr_open <= 1'b1;
    else if (s_mr_valid) mr_open <= 1'b0;
  end

  mr_stable :
  assert property (m_mr_valid && !m_mr_ready |=> m_mr_valid && $stable(m_mr_addr));

  mr_aligned :
  assert property (m_mr_valid |-> m_mr_addr[1:0] == 2'b00);

  mr_single :
  assert property (m_mr_valid |-> !mr_open);

  // Every packet and notification belongs to an open operation, and a request
  // is open from the cycle after it is accepted
  pkt_open :
  assert property (m_pkt_valid |-> inb_open != 2'b00);

  ntf_open :
  assert property (m_ntf_valid |-> inb_open != 2'b00);

  accept_open :
  assert property (req_emit |=> inb_open[$past(inb_epoch)]);

  // Records are there when their tails are taken and sent
  end_record :
  assert property (end_sent |-> rec_valid);

  get_end_record :
  assert property (get_end_take |-> get_rec_valid);

  end_is_tail :
  assert property (m_pkt_valid && out_end |-> m_pkt_tail);

endmodule

bind cw_rsp cw_rsp_chk u_cw_rsp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_data   (s_req_data),
    .s_req_head   (s_req_head),
    .s_req_tail   (s_req_tail),
    .s_req_abort  (s_req_abort),
    .m_pkt_valid  (m_pkt_valid),
    .m_pkt_ready  (m_pkt_ready),
    .m_pkt_data   (m_pkt_data),
    .m_pkt_head   (m_pkt_head),
    .m_pkt_tail   (m_pkt_tail),
    .m_pkt_abort  (m_pkt_abort),
    .nack_tx      (nack_tx),
    .m_rd_valid   (m_rd_valid),
    .m_rd_ready   (m_rd_ready),
    .m_rd_addr    (m_rd_addr),
    .m_rd_len     (m_rd_len),
    .m_rd_tag     (m_rd_tag),
    .s_rd_valid   (s_rd_valid),
    .s_rd_tag     (s_rd_tag),
    .s_amo_valid  (amo_valid),
    .s_amo_ready  (amo_ready),
    .s_amo_request(amo_request),
    .source_valid (source_valid),
    .source_ready (source_ready),
    .nack_beat    (source_beats[257:0]),
    .get_beat     (source_beats[515:258]),
    .amo_beat     (source_beats[773:516]),
    .s_get_valid  (to_get),
    .s_get_ready  (get_ready),
    .s_get_hdr    (req_hdr),
    .get_rd_valid (get_rd_valid),
    .get_rd_ready (get_rd_ready),
    .get_rd_addr  (get_rd_addr),
    .get_rd_len   (get_rd_len),
    .get_rd_slot  (get_rd_slot),
    .get_r_valid  (u_get.land_valid),
    .get_r_slot   (u_get.land_slot),
    .get_r_last   (u_get.land_last),
    .slot_alloc   (u_get.slot_alloc),
    .slot_alloc_id(u_get.slot_alloc_id),
    .slot_free    (u_get.slot_free),
    .slot_free_id (u_get.slot_free_id),
    .busy         (u_get.busy),
    .landed       (u_get.landed),
    .fill         (u_get.fill),
    .land_rd_en   (u_get.land_rd_en),
    .land_rd_addr (u_get.land_rd_addr),
    .used         (u_get.u_slots.used_reg),
    .flit_push    (u_get.u_out.u_flit.queue_push),
    .flit_room    (u_get.u_out.u_flit.queue_ready_unused),
    .get_start    (u_get.u_out.take && u_get.u_out.plan_first_reg),
    .src_left     (u_get.u_out.src_left_reg),
    .slots_left   (u_get.u_out.slots_left_reg),
    .build_idle   (u_get.u_out.build_state_reg == 3'd0),
    .plan_valid   (u_get.u_out.plan_valid_reg),
    .reads_left   (u_get.u_out.reads_left),
    .chunk_gap    (u_get.u_out.chunk_gap),
    .m_lk_valid   (m_lk_valid),
    .m_lk_ready   (m_lk_ready),
    .m_lk_page    (m_lk_page),
    .m_lk_ctx     (m_lk_ctx),
    .m_lk_read    (m_lk_read),
    .m_lk_write   (m_lk_write),
    .s_res_valid  (s_res_valid),
    .s_res_ready  (s_res_ready),
    .s_res_frame  (s_res_frame),
    .s_res_fault  (s_res_fault),
    .s_res_epoch  (s_res_epoch),
    .m_rel_valid  (m_rel_valid),
    .m_rel_epoch  (m_rel_epoch),
    .rel_idle     (rel_pending0_reg == 0 && rel_pending1_reg == 0 && !u_get.rel_valid &&
                   u_amo.rel_count == 4'd0),
    .m_ntf_valid  (m_ntf_valid),
    .m_ntf_ready  (m_ntf_ready),
    .m_ntf_ctx    (m_ntf_ctx),
    .m_ntf_irq    (m_ntf_irq),
    .m_ntf_entry  (m_ntf_entry),
    .m_mr_valid   (m_mr_valid),
    .m_mr_ready   (m_mr_ready),
    .m_mr_addr    (m_mr_addr),
    .s_mr_valid   (s_mr_valid),
    .mr_taken     (m_mr_valid && m_mr_ready),
    .mr_slot      (u_get.ar_slot_reg),
    .inb_epoch    (inb_epoch),
    .inb_open     (inb_open),
    .req_emit     (req_accept),
    .end_sent     (end_sent),
    .out_end      (out_end),
    .rec_valid    (rec_valid),
    .get_end_take (get_rec_ready),
    .get_rec_valid(get_rec_valid)
);
