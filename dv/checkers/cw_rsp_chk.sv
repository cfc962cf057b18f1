// Responder checker

module cw_rsp_chk (
    input logic clk,
    input logic rst_n,

    input logic         s_req_valid,
    input logic         s_req_ready,
    input logic [255:0] s_req_data,
    input logic         s_req_head,
    input logic         s_req_tail,
    input logic         s_req_abort,

    input logic         m_pkt_valid,
    input logic         m_pkt_ready,
    input logic [255:0] m_pkt_data,
    input logic         m_pkt_head,
    input logic         m_pkt_tail,
    input logic         m_pkt_abort,
    input logic         nack_tx,

    input logic        m_rd_valid,
    input logic        m_rd_ready,
    input logic [47:0] m_rd_addr,
    input logic [ 7:0] m_rd_len,
    input logic [ 7:0] m_rd_tag,
    input logic        s_rd_valid,
    input logic [ 7:0] s_rd_tag,

    // Atomic engine input
    input logic         s_amo_valid,
    input logic         s_amo_ready,
    input logic [511:0] s_amo_request,

    // Source packet streams of the merge
    input logic [  2:0] source_valid,
    input logic [  2:0] source_ready,
    input logic [257:0] nack_beat,
    input logic [257:0] get_beat,
    input logic [257:0] amo_beat,

    // Get streamer
    input logic         s_get_valid,
    input logic         s_get_ready,
    input logic [255:0] s_get_hdr,
    input logic         get_rd_valid,
    input logic         get_rd_ready,
    input logic [ 47:0] get_rd_addr,
    input logic [  7:0] get_rd_len,
    input logic [  2:0] get_rd_slot,
    input logic         get_r_valid,
    input logic [  2:0] get_r_slot,
    input logic         get_r_last,
    input logic         slot_alloc,
    input logic [  2:0] slot_alloc_id,
    input logic         slot_free,
    input logic [  2:0] slot_free_id,
    input logic [  7:0] busy,
    input logic [  7:0] landed,
    input logic [ 23:0] fill,
    input logic         land_rd_en,
    input logic [  5:0] land_rd_addr,
    input logic [  3:0] used,

    // Builder
    input logic       flit_push,
    input logic       flit_room,
    input logic       get_start,
    input logic [7:0] src_left,
    input logic [4:0] slots_left,
    input logic       build_idle,
    input logic       plan_valid,
    input logic       reads_left,
    input logic [3:0] chunk_gap
);

  localparam int Slots = 8;
  localparam logic [3:0] PktGetRsp = 4'h8;
  localparam logic [3:0] PktNack = 4'ha;
  localparam int AmoBit = 7;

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
  assert property (m_rd_valid && !m_rd_tag[AmoBit] |-> m_rd_addr[4:0] == 5'd0 &&
                   m_rd_len < 8'd8 && {1'b0, m_rd_addr[7:5]} + m_rd_len[3:0] < 4'd8 &&
                   m_rd_tag[6:3] == 4'd0);

  amo_rd_shape :
  assert property (m_rd_valid && m_rd_tag[AmoBit] |-> m_rd_len == 8'd0);

  // Track packet framing at the port
  logic in_packet;
  logic second_beat;
  int beats;
  logic [3:0] packet_type;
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
      if (m_pkt_head) packet_type <= m_pkt_data[3:0];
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
  assert property (m_pkt_valid && m_pkt_head |-> m_pkt_data[3]);

  get_rsp_length :
  assert property (m_pkt_valid && in_packet && packet_type == PktGetRsp |-> beats < 10);

  one_flit_replies :
  assert property (m_pkt_valid && in_packet && packet_type != PktGetRsp |-> beats < 2);

  // Count NACK packets against nack_tx
  logic nack_left;

  always_ff @(posedge clk) begin
    if (!rst_n) nack_left <= 1'b0;
    else nack_left <= beat_taken && m_pkt_head && m_pkt_data[3:0] == PktNack;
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
            ((get_rd_taken && get_rd_slot == 3'(i)) ? 32'(get_rd_len) + 1 : 0) -
            ((get_r_valid && get_r_slot == 3'(i)) ? 1 : 0);
      end
      if (slot_alloc) issued[slot_alloc_id] <= 1'b0;
      if (get_rd_taken) issued[get_rd_slot] <= 1'b1;
    end
  end

  slot_limit :
  assert property (used <= 4'(Slots) && $countones(busy) == int'(used));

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
  assert property (s_rd_valid && !s_rd_tag[AmoBit] |-> s_rd_tag[6:3] == 4'd0);

  // Read only beats that have landed
  wire [2:0] read_slot = land_rd_addr[5:3];
  wire [2:0] read_beat = land_rd_addr[2:0];

  landing_read_landed :
  assert property (land_rd_en |-> busy[read_slot] &&
                   (landed[read_slot] || fill[3*read_slot+:3] > read_beat));

  // Flit credits keep the flit queue from overflowing
  flit_queue_room :
  assert property (flit_push |-> flit_room);

  // A get starts only after the one before has read and freed everything
  get_start_clean :
  assert property (get_start |-> src_left == 8'd0 && slots_left == 5'd0);

  // A packet reads from the current slot and at most the next one
  packet_two_slots :
  assert property (build_idle && plan_valid && reads_left |-> chunk_gap <= 4'd1);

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
    .s_get_hdr    (req_hdr_reg),
    .get_rd_valid (get_rd_valid),
    .get_rd_ready (get_rd_ready),
    .get_rd_addr  (get_rd_addr),
    .get_rd_len   (get_rd_len),
    .get_rd_slot  (get_rd_slot),
    .get_r_valid  (u_get.s_rd_valid),
    .get_r_slot   (u_get.s_rd_slot),
    .get_r_last   (u_get.s_rd_last),
    .slot_alloc   (u_get.slot_alloc),
    .slot_alloc_id(u_get.slot_alloc_id),
    .slot_free    (u_get.slot_free),
    .slot_free_id (u_get.slot_free_id),
    .busy         (u_get.busy_reg),
    .landed       (u_get.landed_reg),
    .fill         (u_get.fill),
    .land_rd_en   (u_get.land_rd_en),
    .land_rd_addr (u_get.land_rd_addr),
    .used         (u_get.used_reg),
    .flit_push    (u_get.u_out.flit_push),
    .flit_room    (u_get.u_out.flit_ready_unused),
    .get_start    (u_get.u_out.take && u_get.u_out.plan_first_reg),
    .src_left     (u_get.u_out.src_left_reg),
    .slots_left   (u_get.u_out.slots_left_reg),
    .build_idle   (u_get.u_out.build_state_reg == 3'd0),
    .plan_valid   (u_get.u_out.plan_valid_reg),
    .reads_left   (u_get.u_out.reads_left),
    .chunk_gap    (u_get.u_out.chunk_gap)
);
