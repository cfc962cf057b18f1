// Requester checker

module cw_req_chk (
    clk,
    rst_n,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_data,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_tag,
    s_rd_valid,
    s_rd_tag,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    tag_avail,
    tag_id,
    tag_gen,
    tag_take,
    tag_sent_valid,
    tag_sent_tag,
    slot_alloc,
    slot_alloc_id,
    slot_free,
    slot_free_id,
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
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    td_marker_done,
    tag_ctx,
    ctx_teardown,
    tag_cmd,
    tag_msg,
    err_valid,
    err_code,
    err_cmd,
    err_addr,
    dec_build_valid,
    dec_build_kind,
    dec_fetch_valid,
    dec_lookup_push
);

  `include "cw_rma_defs.vh"

  localparam int Slots = 32;
  localparam integer SLOT_W = $clog2(Slots);
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);

  input logic clk;
  input logic rst_n;

  input logic s_cmd_valid;
  input logic s_cmd_ready;
  input logic [CW_CQ_W-1:0] s_cmd_data;

  input logic m_rd_valid;
  input logic m_rd_ready;
  input logic [CW_ADDR_W-1:0] m_rd_addr;
  input logic [CW_AXI_LEN_W-1:0] m_rd_len;
  input logic [CW_RD_TAG_W-1:0] m_rd_tag;
  input logic s_rd_valid;
  input logic [CW_RD_TAG_W-1:0] s_rd_tag;

  input logic m_pkt_valid;
  input logic m_pkt_ready;
  input logic [CW_BEAT_W-1:0] m_pkt_data;
  input logic m_pkt_head;
  input logic m_pkt_tail;
  input logic m_pkt_abort;

  input logic tag_avail;
  input logic [CW_TAG_W-1:0] tag_id;
  input logic [CW_GEN_W-1:0] tag_gen;
  input logic tag_take;
  input logic tag_sent_valid;
  input logic [CW_TAG_W-1:0] tag_sent_tag;

  input logic slot_alloc;
  input logic [SLOT_W-1:0] slot_alloc_id;
  input logic slot_free;
  input logic [SLOT_W-1:0] slot_free_id;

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

  input logic m_ntf_valid;
  input logic m_ntf_ready;
  input logic [CW_CTX_W-1:0] m_ntf_ctx;
  input logic m_ntf_irq;
  input logic [CW_NE_W-1:0] m_ntf_entry;
  input logic td_marker_done;
  input logic [CW_CTX_W-1:0] tag_ctx;
  input logic [CW_NUM_CTX-1:0] ctx_teardown;
  input logic [CW_CMD_W-1:0] tag_cmd;
  input logic [CW_WORD_W-1:0] tag_msg;
  input logic err_valid;
  input logic [CW_ERR_W-1:0] err_code;
  input logic [CW_CMD_W-1:0] err_cmd;
  input logic [CW_ADDR_W-1:0] err_addr;
  input logic dec_build_valid;
  input logic [3:0] dec_build_kind;
  input logic dec_fetch_valid;
  input logic dec_lookup_push;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold valid and payload until ready
  cmd_stable :
  assert property (s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(s_cmd_data));

  rd_stable :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_addr, m_rd_len, m_rd_tag}
  ));

  pkt_stable :
  assert property (m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
      {m_pkt_data, m_pkt_head, m_pkt_tail, m_pkt_abort}
  ));

  // Split the queue entry
  wire [CW_CQ_KIND_W-1:0] cmd_kind = s_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W];
  wire cmd_taken = s_cmd_valid && s_cmd_ready;
  wire send_taken = cmd_taken && cmd_kind == CW_CQ_KIND_CMD &&
      s_cmd_data[CW_CQ_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND;
  wire send_data_taken = cmd_taken && cmd_kind == CW_CQ_KIND_SEND_DATA;

  // Take at most one command every two cycles, except the entries of a send
  cmd_pace :
  assert property (cmd_taken && !send_taken && !send_data_taken |=> !s_cmd_ready);

  // Follow the data entries of each send
  logic [1:0] data_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) data_owed <= '0;
    else if (send_taken) data_owed <= 2'd3;
    else if (send_data_taken) data_owed <= data_owed - 2'd1;
  end

  send_data_in_send :
  assert property (send_data_taken |-> data_owed != '0);

  send_data_complete :
  assert property (cmd_taken && !send_data_taken |-> data_owed == '0);

  // A send data entry is never decoded as a command or a marker
  localparam logic [3:0] BuildSendData = 4'd8;

  send_data_not_command :
  assert property (send_data_taken |-> !dec_fetch_valid && !dec_lookup_push &&
                   (!dec_build_valid || dec_build_kind == BuildSendData));

  send_data_kind_only :
  assert property (dec_build_valid && dec_build_kind == BuildSendData |-> send_data_taken);

  // Keep the ready low through reset
  cmd_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_cmd_ready);

  // Read bursts stay inside one 256-byte chunk
  rd_burst_shape :
  assert property (m_rd_valid |-> m_rd_addr[BEAT_BYTES_W-1:0] == '0 && m_rd_len < 8'd8 &&
                   {1'b0, m_rd_addr[BEAT_BYTES_W+:CHUNK_BEAT_W]} +
                   m_rd_len[CHUNK_BEAT_W:0] < 4'd8 &&
                   m_rd_tag[CW_RD_TAG_W-1:SLOT_W] == '0);

  // Track slots in use
  logic        [Slots-1:0] slot_busy;
  int unsigned             slot_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slot_count <= 0;
    end else begin
      if (slot_alloc) slot_busy[slot_alloc_id] <= 1'b1;
      if (slot_free) slot_busy[slot_free_id] <= 1'b0;
      slot_count <= slot_count + (slot_alloc ? 1 : 0) - (slot_free ? 1 : 0);
    end
  end

  slot_limit :
  assert property (slot_count <= Slots);

  slot_alloc_unused :
  assert property (slot_alloc |-> !slot_busy[slot_alloc_id]);

  slot_free_used :
  assert property (slot_free |-> slot_busy[slot_free_id]);

  slot_free_not_reused :
  assert property (slot_alloc && slot_free |-> slot_alloc_id != slot_free_id);

  rd_tag_allocated :
  assert property (m_rd_valid |-> slot_busy[m_rd_tag[SLOT_W-1:0]]);

  rd_return_allocated :
  assert property (s_rd_valid |-> s_rd_tag[CW_RD_TAG_W-1:SLOT_W] == '0 &&
                   slot_busy[s_rd_tag[SLOT_W-1:0]]);

  // Count read beats still owed to each slot
  int unsigned beats_owed                          [Slots];
  wire         rd_taken = m_rd_valid && m_rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Slots; i++) beats_owed[i] <= 0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        beats_owed[i] <= beats_owed[i] +
            ((rd_taken && m_rd_tag[SLOT_W-1:0] == SLOT_W'(i)) ? 32'(m_rd_len) + 1 : 0) -
            ((s_rd_valid && s_rd_tag[SLOT_W-1:0] == SLOT_W'(i)) ? 1 : 0);
      end
    end
  end

  // A slot reused before its last beat returned would take the stale beat
  rd_return_owed :
  assert property (s_rd_valid |-> beats_owed[s_rd_tag[SLOT_W-1:0]] != 0);

  slot_free_drained :
  assert property (slot_free |-> beats_owed[slot_free_id] == 0);

  // Track packet framing
  logic in_packet;
  logic second_beat;
  wire  beat_taken = m_pkt_valid && m_pkt_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      second_beat <= 1'b0;
    end else if (beat_taken) begin
      in_packet   <= !m_pkt_tail;
      second_beat <= !second_beat;
    end
  end

  head_first :
  assert property (m_pkt_valid && !in_packet |-> m_pkt_head);

  head_only_first :
  assert property (m_pkt_valid && in_packet |-> !m_pkt_head);

  head_on_first_beat :
  assert property (m_pkt_valid && m_pkt_head |-> !second_beat);

  tail_on_second_beat :
  assert property (m_pkt_valid && m_pkt_tail |-> second_beat);

  abort_with_tail :
  assert property (m_pkt_valid && m_pkt_abort |-> m_pkt_tail);

  flit_contiguous :
  assert property (beat_taken && !second_beat |=> m_pkt_valid);

  // Take a tag only while one is offered
  tag_take_avail :
  assert property (tag_take |-> tag_avail);

  tag_offer_stable :
  assert property (tag_avail && !tag_take |=> tag_avail && $stable({tag_id, tag_gen}));

  // Report a tag sent exactly on each accepted tail beat
  tag_sent_on_tail :
  assert property (tag_sent_valid == (beat_taken && m_pkt_tail));

  // Follow taken tags to their header and tail beats
  localparam int TagsInFlight = 8;
  localparam int TagRing = 16;

  logic        [CW_TAG_W+CW_GEN_W-1:0] taken_ring[TagRing];
  int unsigned                         taken_wr;
  int unsigned                         header_rd;
  int unsigned                         sent_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_wr  <= 0;
      header_rd <= 0;
      sent_rd   <= 0;
    end else begin
      if (tag_take) begin
        taken_ring[taken_wr%TagRing] <= {tag_gen, tag_id};
        taken_wr <= taken_wr + 1;
      end
      if (beat_taken && m_pkt_head) header_rd <= header_rd + 1;
      if (tag_sent_valid) sent_rd <= sent_rd + 1;
    end
  end

  tag_in_flight_limit :
  assert property (taken_wr - sent_rd <= TagsInFlight);

  tag_header_taken :
  assert property (beat_taken && m_pkt_head |-> header_rd < taken_wr);

  tag_header_fields :
  assert property (beat_taken && m_pkt_head && header_rd < taken_wr |->
      m_pkt_data[CW_HDR_TAG_LSB+:CW_TAG_W+CW_GEN_W] == taken_ring[header_rd%TagRing]);

  tag_sent_order :
  assert property (tag_sent_valid |->
      sent_rd < header_rd && tag_sent_tag == taken_ring[sent_rd%TagRing][CW_TAG_W-1:0]);

  // Source lookups ask for read permission only
  lk_stable :
  assert property (m_lk_valid && !m_lk_ready |=> m_lk_valid && $stable(
      {m_lk_page, m_lk_ctx, m_lk_read, m_lk_write}
  ));

  lk_read_only :
  assert property (m_lk_valid |-> m_lk_read && !m_lk_write);

  res_stable :
  assert property (s_res_valid && !s_res_ready |=> s_res_valid && $stable(
      {s_res_frame, s_res_fault, s_res_epoch}
  ));

  // Release each result once, in the epoch it was charged to
  longint unsigned lookups;
  longint unsigned results;
  longint unsigned charged [2];
  longint unsigned released[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups     <= 0;
      results     <= 0;
      charged[0]  <= 0;
      charged[1]  <= 0;
      released[0] <= 0;
      released[1] <= 0;
    end else begin
      if (m_lk_valid && m_lk_ready) lookups <= lookups + 1;
      if (s_res_valid && s_res_ready) begin
        results <= results + 1;
        charged[s_res_epoch] <= charged[s_res_epoch] + 1;
      end
      if (m_rel_valid) released[m_rel_epoch] <= released[m_rel_epoch] + 1;
    end
  end

  result_after_lookup :
  assert property (s_res_valid && s_res_ready |-> results < lookups);

  release_after_result :
  assert property (m_rel_valid |-> released[m_rel_epoch] < charged[m_rel_epoch]);

  // Notification requests
  ntf_stable :
  assert property (m_ntf_valid && !m_ntf_ready |=> m_ntf_valid && $stable(
      {m_ntf_ctx, m_ntf_irq, m_ntf_entry}
  ));

  ntf_phase_clear :
  assert property (m_ntf_valid |-> m_ntf_entry[CW_NE_W-1:CW_NE_BODY_W] == '0);

  ntf_kind_known :
  assert property (m_ntf_valid |-> m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_REQ ||
                   m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_ERR);

  // Markers finish in order, each after it was taken from the queue
  longint unsigned markers_taken;
  longint unsigned markers_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      markers_taken <= 0;
      markers_done  <= 0;
    end else begin
      if (s_cmd_valid && s_cmd_ready && s_cmd_data[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] == CW_CQ_KIND_MARKER)
        markers_taken <= markers_taken + 1;
      if (td_marker_done) markers_done <= markers_done + 1;
    end
  end

  marker_after_taken :
  assert property (td_marker_done |-> markers_done < markers_taken);

  marker_no_request :
  assert property (td_marker_done |-> !$past(m_ntf_valid && !m_ntf_ready));

  // A context in teardown sends no new packet and takes no tag
  td_no_packet :
  assert property (tag_take |-> !ctx_teardown[tag_ctx]);

  // A send is a header and one payload flit, without an abort
  logic in_send;
  logic [1:0] send_beat;
  wire send_head = beat_taken && m_pkt_head &&
      m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_SEND;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_send   <= 1'b0;
      send_beat <= '0;
    end else if (beat_taken) begin
      if (send_head) begin
        in_send   <= 1'b1;
        send_beat <= 2'd1;
      end else if (in_send) begin
        in_send   <= !m_pkt_tail;
        send_beat <= send_beat + 2'd1;
      end
    end
  end

  send_header_fields :
  assert property (send_head |->
      m_pkt_data[CW_HDR_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND &&
      m_pkt_data[CW_HDR_LEN_LSB+:CW_LEN_W] == CW_LEN_W'(CW_SEND_BYTES) &&
      m_pkt_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] == '0 &&
      m_pkt_data[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] == '0 &&
      m_pkt_data[CW_HDR_OFS_LSB+:CW_OFS_W] == '0 && m_pkt_data[CW_HDR_ERR_LSB+:CW_ERR_W] == '0 &&
      !m_pkt_data[CW_HDR_MGMT_BIT] && !m_pkt_data[CW_HDR_PRIV_BIT] &&
      !m_pkt_data[CW_HDR_BYPASS_BIT]);

  send_header_beat1_zero :
  assert property (beat_taken && in_send && send_beat == 2'd1 |-> m_pkt_data == '0);

  send_two_flits :
  assert property (beat_taken && in_send |->
      !m_pkt_abort && !m_pkt_head && (m_pkt_tail == (send_beat == 2'd3)));

  // Commands other than a send carry no message word to the tracker
  tag_msg_send_only :
  assert property (tag_take && tag_cmd != CW_CMD_SEND |-> tag_msg == '0);

  // Each send ends once, with its packet or one ABORTED entry
  longint unsigned sends_taken;
  longint unsigned send_outcomes;
  longint unsigned commands_taken;
  longint unsigned outcomes;
  longint unsigned sends_at_marker[$];
  wire send_aborted = err_valid && err_cmd == CW_CMD_SEND;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sends_taken    <= 0;
      send_outcomes  <= 0;
      commands_taken <= 0;
      outcomes       <= 0;
      sends_at_marker.delete();
    end else begin
      sends_taken <= sends_taken + (send_taken ? 1 : 0);
      send_outcomes <= send_outcomes + (send_head ? 1 : 0) + (send_aborted ? 1 : 0);
      commands_taken <= commands_taken + ((cmd_taken && !send_data_taken) ? 1 : 0);
      outcomes <= outcomes + (tag_take ? 1 : 0) + (err_valid ? 1 : 0) + (td_marker_done ? 1 : 0);
      if (cmd_taken && cmd_kind == CW_CQ_KIND_MARKER) sends_at_marker.push_back(sends_taken);
      if (td_marker_done && sends_at_marker.size() > 0) void'(sends_at_marker.pop_front());
    end
  end

  send_one_outcome :
  assert property (send_outcomes <= sends_taken);

  command_one_outcome :
  assert property (outcomes <= commands_taken);

  send_ended_before_marker :
  assert property (td_marker_done && sends_at_marker.size() > 0 |->
      send_outcomes >= sends_at_marker[0]);

  send_error_fields :
  assert property (err_valid && err_cmd == CW_CMD_SEND |->
      err_code == CW_ERR_ABORTED && err_addr == '0);

endmodule

bind cw_req cw_req_chk u_cw_req_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_cmd_valid    (s_cmd_valid),
    .s_cmd_ready    (s_cmd_ready),
    .s_cmd_data     (s_cmd_data),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .m_rd_addr      (m_rd_addr),
    .m_rd_len       (m_rd_len),
    .m_rd_tag       (m_rd_tag),
    .s_rd_valid     (s_rd_valid),
    .s_rd_tag       (s_rd_tag),
    .m_pkt_valid    (m_pkt_valid),
    .m_pkt_ready    (m_pkt_ready),
    .m_pkt_data     (m_pkt_data),
    .m_pkt_head     (m_pkt_head),
    .m_pkt_tail     (m_pkt_tail),
    .m_pkt_abort    (m_pkt_abort),
    .tag_avail      (tag_avail),
    .tag_id         (tag_id),
    .tag_gen        (tag_gen),
    .tag_take       (tag_take),
    .tag_sent_valid (tag_sent_valid),
    .tag_sent_tag   (tag_sent_tag),
    .slot_alloc     (slot_alloc),
    .slot_alloc_id  (slot_alloc_id),
    .slot_free      (slot_free),
    .slot_free_id   (slot_free_id),
    .m_lk_valid     (m_lk_valid),
    .m_lk_ready     (m_lk_ready),
    .m_lk_page      (m_lk_page),
    .m_lk_ctx       (m_lk_ctx),
    .m_lk_read      (m_lk_read),
    .m_lk_write     (m_lk_write),
    .s_res_valid    (s_res_valid),
    .s_res_ready    (s_res_ready),
    .s_res_frame    (s_res_frame),
    .s_res_fault    (s_res_fault),
    .s_res_epoch    (s_res_epoch),
    .m_rel_valid    (m_rel_valid),
    .m_rel_epoch    (m_rel_epoch),
    .m_ntf_valid    (m_ntf_valid),
    .m_ntf_ready    (m_ntf_ready),
    .m_ntf_ctx      (m_ntf_ctx),
    .m_ntf_irq      (m_ntf_irq),
    .m_ntf_entry    (m_ntf_entry),
    .td_marker_done (td_marker_done),
    .tag_ctx        (tag_ctx),
    .ctx_teardown   (ctx_teardown),
    .tag_cmd        (tag_cmd),
    .tag_msg        (tag_msg),
    .err_valid      (err_valid),
    .err_code       (err_code),
    .err_cmd        (err_cmd),
    .err_addr       (err_addr),
    .dec_build_valid(u_dec.m_build_valid),
    .dec_build_kind (u_dec.m_build_kind),
    .dec_fetch_valid(u_dec.m_fetch_valid),
    .dec_lookup_push(u_dec.u_lookup_fifo.s_valid)
);
