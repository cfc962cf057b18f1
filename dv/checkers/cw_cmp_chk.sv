// Completer checker

module cw_cmp_chk (
    clk,
    rst_n,
    mon_req_valid,
    mon_req_type,
    mon_req_head,
    mon_req_tail,
    s_req_valid,
    s_req_ready,
    s_req_head,
    s_req_abort,
    s_rsp_ready,
    m_wr_awvalid,
    m_wr_awready,
    m_wr_awaddr,
    m_wr_awlen,
    m_wr_awid,
    m_wr_wvalid,
    m_wr_wready,
    m_wr_wdata,
    m_wr_wstrb,
    m_wr_wlast,
    s_wr_bvalid,
    s_wr_bresp,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    op_count,
    op_pop,
    op_err,
    slot_next,
    issue_valid,
    issue_slot,
    issue_beats,
    b_slot,
    b_queued,
    b_level,
    retire_pick,
    retire_slot,
    pair_pick,
    pair_slot,
    raise_slot,
    fail_valid,
    fail_slot,
    close_valid,
    close_slot,
    close_cut,
    w_take,
    w_imm,
    m_qlk_valid,
    m_qlk_ready,
    m_qlk_page,
    m_qlk_ctx,
    m_qlk_read,
    m_qlk_write,
    s_qres_valid,
    s_qres_ready,
    s_qres_epoch,
    m_qrel_valid,
    m_qrel_epoch,
    lookup_push,
    lookup_ready,
    start_hold,
    rel_pending0,
    rel_pending1,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    ntf_load,
    pick_notify,
    m_mw_valid,
    m_mw_ready,
    m_mw_addr,
    m_mw_data,
    m_mw_strb,
    s_mw_done,
    mw_busy,
    charge_valid,
    charge_epoch,
    ntf_epoch,
    reply_epoch,
    inb_open,
    inb_count0,
    inb_count1,
    m_ntf_rec,
    m_ntf_rec_addr,
    m_slot_valid,
    m_slot_ready,
    m_slot_ctx,
    s_ans_valid,
    s_ans_code,
    s_ans_addr,
    s_ans_slot,
    s_ans_phase,
    op_slot,
    op_dst_ctx,
    op_src_node,
    op_src_ctx,
    start_rec,
    pick_record,
    ans_open
);

  `include "cw_rma_defs.vh"

  localparam integer SLOTS = 64;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer B_FIFO_DEPTH = 64;
  localparam integer B_LEVEL_W = $clog2(B_FIFO_DEPTH + 1);
  localparam integer QUEUE_DEPTH = 64;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam integer CHUNK_COUNT_W = $clog2(CW_CHUNK_BEATS) + 1;
  localparam integer RELEASE_COUNT_W = 8;
  localparam integer INBOUND_COUNT_W = 8;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);

  input logic clk;
  input logic rst_n;

  input logic mon_req_valid;
  input logic [CW_PKT_TYPE_W-1:0] mon_req_type;
  input logic mon_req_head;
  input logic mon_req_tail;

  input logic s_req_valid;
  input logic s_req_ready;
  input logic s_req_head;
  input logic s_req_abort;

  input logic s_rsp_ready;

  input logic m_wr_awvalid;
  input logic m_wr_awready;
  input logic [CW_ADDR_W-1:0] m_wr_awaddr;
  input logic [CW_AXI_LEN_W-1:0] m_wr_awlen;
  input logic [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  input logic m_wr_wvalid;
  input logic m_wr_wready;
  input logic [CW_BEAT_W-1:0] m_wr_wdata;
  input logic [CW_STRB_W-1:0] m_wr_wstrb;
  input logic m_wr_wlast;
  input logic s_wr_bvalid;
  input logic [CW_AXI_RESP_W-1:0] s_wr_bresp;

  input logic m_pkt_valid;
  input logic m_pkt_ready;
  input logic [CW_BEAT_W-1:0] m_pkt_data;
  input logic m_pkt_head;
  input logic m_pkt_tail;
  input logic m_pkt_abort;

  input logic [QUEUE_COUNT_W-1:0] op_count;
  input logic op_pop;
  input logic [CW_ERR_W-1:0] op_err;
  input logic [SLOT_W-1:0] slot_next;
  input logic issue_valid;
  input logic [SLOT_W-1:0] issue_slot;
  input logic [CHUNK_COUNT_W-1:0] issue_beats;
  input logic [SLOT_W-1:0] b_slot;
  input logic b_queued;
  input logic [B_LEVEL_W-1:0] b_level;
  input logic retire_pick;
  input logic [SLOT_W-1:0] retire_slot;
  input logic pair_pick;
  input logic [SLOT_W-1:0] pair_slot;
  input logic [SLOT_W-1:0] raise_slot;
  input logic fail_valid;
  input logic [SLOT_W-1:0] fail_slot;
  input logic close_valid;
  input logic [SLOT_W-1:0] close_slot;
  input logic close_cut;
  input logic w_take;
  input logic w_imm;

  input logic m_qlk_valid;
  input logic m_qlk_ready;
  input logic [CW_PAGE_NUM_W-1:0] m_qlk_page;
  input logic [CW_CTX_W-1:0] m_qlk_ctx;
  input logic m_qlk_read;
  input logic m_qlk_write;
  input logic s_qres_valid;
  input logic s_qres_ready;
  input logic s_qres_epoch;
  input logic m_qrel_valid;
  input logic m_qrel_epoch;
  input logic lookup_push;
  input logic lookup_ready;
  input logic start_hold;
  input logic [RELEASE_COUNT_W-1:0] rel_pending0;
  input logic [RELEASE_COUNT_W-1:0] rel_pending1;

  input logic m_ntf_valid;
  input logic m_ntf_ready;
  input logic [CW_CTX_W-1:0] m_ntf_ctx;
  input logic m_ntf_irq;
  input logic [CW_NE_W-1:0] m_ntf_entry;
  input logic ntf_load;
  input logic pick_notify;

  input logic m_mw_valid;
  input logic m_mw_ready;
  input logic [CW_REG_ADDR_W-1:0] m_mw_addr;
  input logic [CW_REG_DATA_W-1:0] m_mw_data;
  input logic [CW_REG_STRB_W-1:0] m_mw_strb;
  input logic s_mw_done;
  input logic mw_busy;

  input logic charge_valid;
  input logic charge_epoch;
  input logic ntf_epoch;
  input logic reply_epoch;
  input logic [CW_INB_EPOCHS-1:0] inb_open;
  input logic [INBOUND_COUNT_W-1:0] inb_count0;
  input logic [INBOUND_COUNT_W-1:0] inb_count1;

  input logic m_ntf_rec;
  input logic [CW_ADDR_W-1:0] m_ntf_rec_addr;
  input logic m_slot_valid;
  input logic m_slot_ready;
  input logic [CW_CTX_W-1:0] m_slot_ctx;
  input logic s_ans_valid;
  input logic [CW_ERR_W-1:0] s_ans_code;
  input logic [CW_ADDR_W-1:0] s_ans_addr;
  input logic [CW_NE_SLOT_W-1:0] s_ans_slot;
  input logic s_ans_phase;
  input logic op_slot;
  input logic [CW_CTX_W-1:0] op_dst_ctx;
  input logic [CW_NODE_W-1:0] op_src_node;
  input logic [CW_CTX_W-1:0] op_src_ctx;
  input logic start_rec;
  input logic pick_record;
  input logic [2:0] ans_open;

  localparam logic [CW_PKT_TYPE_W-1:0] PKT_PUT = CW_PKT_PUT;
  localparam logic [CW_PKT_TYPE_W-1:0] PKT_IMM_PUT = CW_PKT_IMM_PUT;
  localparam logic [CW_PKT_TYPE_W-1:0] PKT_NTF_PUT = CW_PKT_NTF_PUT;
  localparam logic [CW_PKT_TYPE_W-1:0] PKT_SEND = CW_PKT_SEND;
  localparam int ANS_DEPTH = 4;
  localparam longint ANS_TIMEOUT = 1024;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold AXI write requests until accepted
  a_aw_hold :
  assert property (m_wr_awvalid && !m_wr_awready |=> m_wr_awvalid && $stable(
      m_wr_awaddr
  ) && $stable(
      m_wr_awlen
  ) && $stable(
      m_wr_awid
  ));
  a_w_hold :
  assert property (m_wr_wvalid && !m_wr_wready |=> m_wr_wvalid && $stable(
      m_wr_wdata
  ) && $stable(
      m_wr_wstrb
  ) && $stable(
      m_wr_wlast
  ));
  a_aw_aligned :
  assert property (m_wr_awvalid |-> m_wr_awaddr[BEAT_BYTES_W-1:0] == '0);
  a_aw_in_chunk :
  assert property (m_wr_awvalid |-> {1'b0, m_wr_awaddr[BEAT_BYTES_W+:CHUNK_BEAT_W]} +
                   {1'b0, m_wr_awlen[CHUNK_BEAT_W-1:0]} <= 4'd7 &&
                   m_wr_awlen[CW_AXI_LEN_W-1:CHUNK_BEAT_W] == '0);
  a_awid_fixed :
  assert property (m_wr_awvalid |-> m_wr_awid == 4'd0);
  a_w_strobe :
  assert property (m_wr_wvalid |-> m_wr_wstrb != 32'd0);

  // Hold reply beats and keep the two beats of a flit together
  a_pkt_hold :
  assert property (m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
      m_pkt_data
  ) && $stable(
      m_pkt_head
  ) && $stable(
      m_pkt_tail
  ));
  a_pkt_second :
  assert property (m_pkt_valid && m_pkt_ready && m_pkt_head |=> m_pkt_valid && m_pkt_tail);
  a_pkt_shape :
  assert property (m_pkt_valid |-> (m_pkt_head != m_pkt_tail) && !m_pkt_abort);

  // Hold lookups, notification requests and register writes until taken
  a_qlk_hold :
  assert property (m_qlk_valid && !m_qlk_ready |=> m_qlk_valid && $stable(
      m_qlk_page
  ) && $stable(
      m_qlk_ctx
  ));
  a_qlk_write :
  assert property (m_qlk_valid |-> m_qlk_write && !m_qlk_read);
  a_qres_taken_valid :
  assert property (s_qres_ready |-> s_qres_valid);
  a_lookup_room :
  assert property (lookup_push |-> lookup_ready);
  a_ntf_hold :
  assert property (m_ntf_valid && !m_ntf_ready |=> m_ntf_valid && $stable(
      m_ntf_ctx
  ) && $stable(
      m_ntf_irq
  ) && $stable(
      m_ntf_entry
  ));
  a_ntf_kind :
  assert property (m_ntf_valid && !m_ntf_rec |-> m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_CMP &&
                   m_ntf_entry[CW_NE_W-1:CW_NE_BODY_W] == '0);
  a_mw_hold :
  assert property (m_mw_valid && !m_mw_ready |=> m_mw_valid && $stable(
      m_mw_addr
  ) && $stable(
      m_mw_data
  ) && $stable(
      m_mw_strb
  ));
  a_mw_done_owed :
  assert property (s_mw_done |-> mw_busy);

  // Take nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready : assert (!s_rsp_ready && !s_req_ready);
    end
  end

  // Bound the queues and FIFOs
  // The operation queue may fill, because each queued operation still holds its header flit in
  // the request ingress buffer. The FIFO checker's refused-push check catches an overflow.
  a_op_queue :
  assert property (32'(op_count) <= QUEUE_DEPTH);
  a_b_fifo :
  assert property (issue_valid |-> b_level < 7'd64);
  a_b_expected :
  assert property (s_wr_bvalid |-> b_queued);

  // Track shadow state
  logic put_open;
  int buffered;
  int aw_count;
  int w_bursts;
  int w_beat;
  int w_owed;
  int unsigned aw_queued[$];
  int retired;
  int replies;
  logic [SLOT_W-1:0] alloc_expect;
  logic [SLOT_W-1:0] retire_expect;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] failed;
  int outstanding[SLOTS];
  int unsigned burst_len[$];
  int held[2];
  logic [SLOTS-1:0] hold_slot;
  logic [SLOTS-1:0] hold_epoch;
  int inbound[2];
  logic ntf_owed_epoch;

  wire [CW_PKT_TYPE_W-1:0] mon_type = mon_req_type;
  wire mon_put = (mon_type == PKT_PUT) || (mon_type == PKT_IMM_PUT) || (mon_type == PKT_NTF_PUT) ||
      (mon_type == PKT_SEND);
  wire mon_counted = mon_req_valid && (mon_req_head ? mon_put : put_open);
  wire req_pop = s_req_valid && s_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      put_open <= 1'b0;
      buffered <= 0;
      aw_count <= 0;
      w_bursts <= 0;
      w_beat <= 0;
      w_owed <= 0;
      aw_queued.delete();
      retired <= 0;
      replies <= 0;
      alloc_expect <= 6'd0;
      retire_expect <= 6'd0;
      live <= 64'd0;
      failed <= 64'd0;
      for (int i = 0; i < SLOTS; i++) outstanding[i] <= 0;
      burst_len.delete();
      held[0] <= 0;
      held[1] <= 0;
      hold_slot <= 64'd0;
      hold_epoch <= 64'd0;
      inbound[0] <= 0;
      inbound[1] <= 0;
      ntf_owed_epoch <= 1'b0;
    end else begin
      // Count put beats in the ingress buffer
      if (mon_req_valid) begin
        put_open <= mon_req_head ? (mon_put && !mon_req_tail) : (put_open && !mon_req_tail);
      end
      buffered <= buffered + (mon_counted ? 1 : 0) - (req_pop ? 1 : 0);
      a_buffered_positive : assert (buffered >= 0);

      // Issue a burst only for data already in the buffer, behind the beats of bursts issued
      // earlier and not yet streamed
      if (issue_valid) begin
        a_data_in : assert (buffered >= w_owed + int'(issue_beats));
      end

      // Stream only beats of issued bursts, and every one of them before the packet closes
      if (w_take) begin
        a_w_issued : assert (w_owed > 0 || (issue_valid && !w_imm));
      end
      if (w_imm) begin
        a_imm_issued : assert (issue_valid && issue_beats == 4'd1 && !w_take && w_owed == 0);
      end
      w_owed <= w_owed + ((issue_valid && !w_imm) ? int'(issue_beats) : 0) - (w_take ? 1 : 0);
      if (close_valid || fail_valid) begin
        a_w_owed_closed : assert (w_owed + ((issue_valid && !w_imm) ? int'(issue_beats) : 0) -
                                  (w_take ? 1 : 0) == 0);
      end

      // Keep issued AWs in order in the two-place AW buffer, the oldest one offered
      a_aw_offered : assert (m_wr_awvalid == (aw_queued.size() != 0));
      if (issue_valid) aw_queued.push_back(int'(issue_beats));
      if (m_wr_awvalid && m_wr_awready && aw_queued.size() != 0) begin
        a_aw_order : assert (int'(m_wr_awlen) + 1 == int'(aw_queued[0]));
        void'(aw_queued.pop_front());
      end
      a_aw_places : assert (aw_queued.size() <= 2);

      // Match W bursts against AW
      if (m_wr_awvalid && m_wr_awready) begin
        aw_count <= aw_count + 1;
        burst_len.push_back(int'(m_wr_awlen) + 1);
      end
      if (m_wr_wvalid) begin
        a_w_after_aw : assert (aw_count + (m_wr_awvalid ? 1 : 0) > w_bursts);
      end
      if (m_wr_wvalid && m_wr_wready) begin
        if (burst_len.size() != 0) begin
          a_wlast : assert (m_wr_wlast == (w_beat + 1 == int'(burst_len[0])));
        end
        if (m_wr_wlast) begin
          w_bursts <= w_bursts + 1;
          w_beat   <= 0;
          if (burst_len.size() != 0) void'(burst_len.pop_front());
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // Allocate and retire slots in order
      if (op_pop) begin
        a_alloc_order : assert (slot_next == alloc_expect);
        a_alloc_free : assert (!live[slot_next]);
        alloc_expect <= alloc_expect + 6'd1;
      end
      if (retire_pick) begin
        a_retire_order : assert (retire_slot == retire_expect);
        a_retire_live : assert (live[retire_slot]);
        a_retire_drained :
        assert (outstanding[retire_slot] == ((s_wr_bvalid && b_slot == retire_slot) ? 1 : 0));
      end

      // Retire the next slot in the same cycle only behind the oldest
      if (pair_pick) begin
        a_pair_with_oldest : assert (retire_pick);
        a_pair_order : assert (pair_slot == retire_expect + 6'd1);
        a_pair_live : assert (live[pair_slot]);
        a_pair_drained :
        assert (outstanding[pair_slot] == ((s_wr_bvalid && b_slot == pair_slot) ? 1 : 0));
      end
      retire_expect <= retire_expect + (retire_pick ? 6'd1 : 6'd0) + (pair_pick ? 6'd1 : 6'd0);

      // Notify only a successful slot whose writes, and those of every older
      // slot, have their B. Older slots retire with it or before it.
      if (pick_notify) begin
        a_notify_retire :
        assert (retire_pick && (raise_slot == retire_slot || (pair_pick && raise_slot == pair_slot)));
        a_notify_drained :
        assert (outstanding[raise_slot] == ((s_wr_bvalid && b_slot == raise_slot) ? 1 : 0));
        a_notify_ok :
        assert (!failed[raise_slot] &&
                              !(s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY &&
                                b_slot == raise_slot));
        for (int i = 0; i < SLOTS; i++) begin
          if (outstanding[i] - ((s_wr_bvalid && b_slot == SLOT_W'(i)) ? 1 : 0) > 0) begin
            a_notify_older :
            assert (live[i] && SLOT_W'(i) != retire_slot && SLOT_W'(i) != raise_slot);
          end
        end
      end

      // Match each translation taken to exactly one release
      if (m_qrel_valid) begin
        a_release_owed : assert (held[m_qrel_epoch] > 0);
      end
      for (int e = 0; e < 2; e++) begin
        held[e] <= held[e] + ((s_qres_valid && s_qres_ready && int'(s_qres_epoch) == e) ? 1 : 0) -
            ((m_qrel_valid && int'(m_qrel_epoch) == e) ? 1 : 0);
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (op_pop && slot_next == SLOT_W'(i)) begin
          hold_slot[i]  <= start_hold;
          hold_epoch[i] <= s_qres_epoch;
        end else if ((retire_pick && retire_slot == SLOT_W'(i)) ||
                     (pair_pick && pair_slot == SLOT_W'(i))) begin
          hold_slot[i] <= 1'b0;
        end
      end
      begin
        int slot_holds[2];
        slot_holds[0] = 0;
        slot_holds[1] = 0;
        for (int i = 0; i < SLOTS; i++) begin
          if (hold_slot[i]) slot_holds[hold_epoch[i]]++;
        end
        a_release_balance0 : assert (held[0] == slot_holds[0] + int'(rel_pending0));
        a_release_balance1 : assert (held[1] == slot_holds[1] + int'(rel_pending1));
      end

      // Count inbound work per epoch from its own events
      // One notification request waits at a time, so its epoch is the one given at its load.
      if (ntf_load) ntf_owed_epoch <= ntf_epoch;
      for (int e = 0; e < 2; e++) begin
        inbound[e] <= inbound[e] + ((charge_valid && int'(charge_epoch) == e) ? 1 : 0) +
            ((ntf_load && int'(ntf_epoch) == e) ? 1 : 0) -
            ((m_pkt_valid && m_pkt_ready && m_pkt_tail && int'(reply_epoch) == e) ? 1 : 0) -
            ((m_ntf_valid && m_ntf_ready && int'(ntf_owed_epoch) == e) ? 1 : 0);
        a_inbound_positive : assert (inbound[e] >= 0);
      end
      a_inbound_count0 : assert (inbound[0] == int'(inb_count0));
      a_inbound_count1 : assert (inbound[1] == int'(inb_count1));
      a_inbound_open : assert (inb_open == {inb_count1 != 8'd0, inb_count0 != 8'd0});
      for (int i = 0; i < SLOTS; i++) begin
        if (op_pop && slot_next == SLOT_W'(i)) live[i] <= 1'b1;
        else if (retire_pick && retire_slot == SLOT_W'(i)) live[i] <= 1'b0;
        else if (pair_pick && pair_slot == SLOT_W'(i)) live[i] <= 1'b0;
      end

      // Issue nothing more for an operation once its slot holds an error
      if (issue_valid) begin
        a_no_aw_after_error : assert (!failed[issue_slot]);
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (op_pop && slot_next == SLOT_W'(i)) begin
          failed[i] <= (op_err != CW_ERR_NONE);
        end else if ((fail_valid && fail_slot == SLOT_W'(i)) ||
                     (close_valid && close_cut && close_slot == SLOT_W'(i)) ||
                     (s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY && b_slot == SLOT_W'(i))) begin
          failed[i] <= 1'b1;
        end
      end

      // Keep B counters from going negative
      if (s_wr_bvalid) begin
        a_b_slot_owes : assert (outstanding[b_slot] > 0);
      end
      for (int i = 0; i < SLOTS; i++) begin
        outstanding[i] <= outstanding[i] + ((issue_valid && issue_slot == SLOT_W'(i)) ? 1 : 0) -
            ((s_wr_bvalid && b_slot == SLOT_W'(i)) ? 1 : 0);
      end

      // Send exactly one reply per retired slot
      // Two lanes and the reply builder each hold one retired slot whose reply head has not left.
      retired <= retired + (retire_pick ? 1 : 0) + (pair_pick ? 1 : 0);
      if (m_pkt_valid && m_pkt_ready && m_pkt_head) begin
        a_reply_owed : assert (retired > replies);
        replies <= replies + 1;
      end
      a_reply_bound : assert (retired - replies <= 3);
    end
  end

  // Follow slot requests, answers and records
  typedef struct packed {
    logic [CW_ERR_W-1:0] code;
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_NE_SLOT_W-1:0] index;
    logic phase;
  } answer_t;

  typedef struct packed {
    logic [SLOT_W-1:0] op_slot;
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_NE_SLOT_W-1:0] index;
    logic phase;
    logic [CW_CTX_W-1:0] ctx;
    logic [CW_NODE_W-1:0] peer_node;
    logic [CW_CTX_W-1:0] peer_ctx;
  } record_t;

  logic [CW_CTX_W-1:0] request_ctx[$];
  longint request_time[$];
  answer_t answers[$];
  record_t allocated[$];
  longint cycle;
  logic [SLOTS-1:0] rec_slot;
  logic [SLOTS-1:0] refused_slot;
  int rec_writes[SLOTS];
  logic record_owed;
  // The operation slot of the expected record is checked at the pick, not at the handover.
  /* verilator lint_off UNUSEDSIGNAL */
  record_t record_expect;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CW_ERR_W-1:0] record_err;
  logic [CW_ERR_W-1:0] first_err[SLOTS];

  typedef struct packed {
    logic record;
    logic [CW_ERR_W-1:0] err;
  } reply_t;

  reply_t reply_expect[$];
  reply_t reply_front;
  logic [CW_ERR_W-1:0] pick_code;
  logic [CW_ERR_W-1:0] pair_code;
  logic [CW_ERR_W-1:0] raise_code;

  wire slot_take = m_slot_valid && m_slot_ready;
  wire record_take = m_ntf_valid && m_ntf_ready && m_ntf_rec;
  wire retire_b_error = s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY && b_slot == retire_slot;
  wire pair_b_error = s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY && b_slot == pair_slot;
  wire raise_b_error = s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY && b_slot == raise_slot;

  answer_t answer_front;
  record_t allocated_front;
  logic [CW_CTX_W-1:0] request_front;
  longint request_age;

  always_comb begin
    answer_front = (answers.size() != 0) ? answers[0] : '{
        s_ans_code,
        s_ans_addr,
        s_ans_slot,
        s_ans_phase
    };
    allocated_front = (allocated.size() != 0) ? allocated[0] : '0;
    request_front = (request_ctx.size() != 0) ? request_ctx[0] : '0;
    request_age = (request_time.size() != 0) ? cycle - request_time[0] : 0;
    reply_front = (reply_expect.size() != 0) ? reply_expect[0] : '0;
    pick_code = (first_err[retire_slot] != CW_ERR_NONE) ? first_err[retire_slot] :
        (retire_b_error ? CW_ERR_WRITE : CW_ERR_NONE);
    pair_code = (first_err[pair_slot] != CW_ERR_NONE) ? first_err[pair_slot] :
        (pair_b_error ? CW_ERR_WRITE : CW_ERR_NONE);
    raise_code = (first_err[raise_slot] != CW_ERR_NONE) ? first_err[raise_slot] :
        (raise_b_error ? CW_ERR_WRITE : CW_ERR_NONE);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_ctx.delete();
      request_time.delete();
      answers.delete();
      allocated.delete();
      cycle <= 0;
      rec_slot <= '0;
      refused_slot <= '0;
      for (int i = 0; i < SLOTS; i++) rec_writes[i] <= 0;
      for (int i = 0; i < SLOTS; i++) first_err[i] <= CW_ERR_NONE;
      reply_expect.delete();
      record_owed <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Match requests and answers in order
      if (slot_take) begin
        request_ctx.push_back(m_slot_ctx);
        request_time.push_back(cycle);
      end
      if (s_ans_valid && request_time.size() != 0) begin
        void'(request_time.pop_front());
        answers.push_back('{s_ans_code, s_ans_addr, s_ans_slot, s_ans_phase});
      end

      // Merge each answer into its own send at the slot allocation
      if (op_pop && op_slot && answers.size() != 0 && request_ctx.size() != 0) begin
        void'(answers.pop_front());
        void'(request_ctx.pop_front());
        if (answer_front.code == CW_ERR_NONE) begin
          allocated.push_back('{slot_next, answer_front.addr, answer_front.index,
                              answer_front.phase, op_dst_ctx, op_src_node, op_src_ctx});
        end
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (op_pop && slot_next == SLOT_W'(i)) begin
          rec_slot[i] <= start_rec;
          refused_slot[i] <= op_slot && !start_rec;
          rec_writes[i] <= 0;
          first_err[i] <= CW_ERR_NONE;
        end else begin
          if (issue_valid && issue_slot == SLOT_W'(i)) rec_writes[i] <= rec_writes[i] + 1;
          if (first_err[i] == CW_ERR_NONE) begin
            if ((fail_valid && fail_slot == SLOT_W'(i)) ||
                (close_valid && close_cut && close_slot == SLOT_W'(i))) begin
              first_err[i] <= CW_ERR_READ;
            end else if (s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY &&
                         b_slot == SLOT_W'(i)) begin
              first_err[i] <= CW_ERR_WRITE;
            end
          end
        end
      end

      // Expect the reply of every retired slot in retire order
      if (retire_pick) begin
        reply_expect.push_back('{rec_slot[retire_slot], pick_code});
      end
      if (pair_pick) begin
        reply_expect.push_back('{rec_slot[pair_slot], pair_code});
      end
      if (m_pkt_valid && m_pkt_ready && m_pkt_head && reply_expect.size() != 0) begin
        void'(reply_expect.pop_front());
      end

      // Hand over each record once, in allocation order
      if (pick_record) begin
        void'(allocated.pop_front());
        record_expect <= allocated_front;
        record_err <= raise_code;
      end
      if (pick_record) begin
        record_owed <= 1'b1;
      end else if (record_take) begin
        record_owed <= 1'b0;
      end
    end
  end

  // Answer every slot request exactly once
  a_slot_ctx_hold :
  assert property (m_slot_valid && !m_slot_ready |=> m_slot_valid && $stable(m_slot_ctx));
  a_answer_owed :
  assert property (s_ans_valid |-> request_time.size() != 0);
  a_answer_late :
  assert property (request_age < ANS_TIMEOUT);
  a_answer_room :
  assert property (request_time.size() + answers.size() <= ANS_DEPTH);
  a_answer_open :
  assert property (int'(ans_open) == request_time.size() + answers.size());

  // Take each answer for the send that asked for it
  a_answer_ready :
  assert property (op_pop && op_slot |-> (answers.size() != 0 || s_ans_valid) &&
                   request_front == op_dst_ctx);
  a_answer_merge :
  assert property (op_pop && op_slot |-> start_rec == (answer_front.code == CW_ERR_NONE) &&
                   (start_rec || op_err == answer_front.code));
  a_answer_unasked :
  assert property (op_pop && !op_slot |-> !start_rec);

  // Write nothing for a refused send and one burst of both message beats for an accepted one
  a_refused_no_write :
  assert property (issue_valid |-> !refused_slot[issue_slot]);
  a_message_shape :
  assert property (issue_valid && rec_slot[issue_slot] |-> issue_beats == 4'd2 &&
                   rec_writes[issue_slot] == 0);

  // Request a record for exactly the allocated slots, after the message B
  a_record_exact :
  assert property (pick_record == ((retire_pick && rec_slot[retire_slot]) ||
                                   (pair_pick && rec_slot[pair_slot])));
  a_record_order :
  assert property (pick_record |-> allocated.size() != 0 && allocated_front.op_slot == raise_slot);
  a_record_after_b :
  assert property (pick_record && !failed[raise_slot] && !raise_b_error |->
                   rec_writes[raise_slot] == 1 &&
                   outstanding[raise_slot] == (s_wr_bvalid && b_slot == raise_slot ? 1 : 0));
  a_record_once :
  assert property (record_take |-> record_owed);
  a_record_only :
  assert property (m_ntf_valid && m_ntf_rec |-> record_owed);

  // Lay out the record for its slot
  a_record_addr :
  assert property (m_ntf_valid && m_ntf_rec |->
                   m_ntf_rec_addr == {record_expect.addr[CW_ADDR_W-1:7], 7'h40} &&
                   m_ntf_ctx == record_expect.ctx);
  a_record_fields :
  assert property (m_ntf_valid && m_ntf_rec |->
                   m_ntf_entry[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] == record_expect.index &&
                   m_ntf_entry[CW_NE_PHASE_BIT] == record_expect.phase &&
                   m_ntf_entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] == record_expect.peer_node &&
                   m_ntf_entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] == record_expect.peer_ctx &&
                   m_ntf_entry[CW_NE_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND &&
                   m_ntf_entry[CW_NE_LEN_LSB+:CW_LEN_W] == 13'd64 &&
                   m_ntf_entry[126] == 1'b0);
  a_record_kind :
  assert property (m_ntf_valid && m_ntf_rec |->
                   (record_err == CW_ERR_NONE) ?
                   (m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_CMP &&
                    m_ntf_entry[CW_NE_AUX_LSB+:CW_AUX_W] == '0) :
                   (m_ntf_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_ERR &&
                    m_ntf_entry[CW_NE_AUX_LSB+:CW_AUX_W] == CW_AUX_W'(record_err) &&
                    m_ntf_entry[CW_NE_DATA_LSB+:CW_WORD_W] == '0));
  a_record_hold :
  assert property (m_ntf_valid && !m_ntf_ready |=> m_ntf_valid && $stable(
      m_ntf_rec
  ) && $stable(
      m_ntf_rec_addr
  ));

  // Reply once to every allocated send, with its record's code
  a_record_reply :
  assert property (m_pkt_valid && m_pkt_ready && m_pkt_head && reply_front.record |->
                   m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] ==
                   ((reply_front.err == CW_ERR_NONE) ? CW_PKT_ACK : CW_PKT_NACK) &&
                   m_pkt_data[CW_HDR_ERR_LSB+:CW_ERR_W] == reply_front.err);
  a_reply_known :
  assert property (m_pkt_valid && m_pkt_ready && m_pkt_head |-> reply_expect.size() != 0);

  // Stream no head or abort beat into a burst
  a_burst_clean :
  assert property (w_take |-> req_pop && !s_req_head && !s_req_abort);

endmodule

bind cw_cmp cw_cmp_chk u_cw_cmp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mon_req_valid (mon_req_valid),
    .mon_req_type  (mon_req_data[3:0]),
    .mon_req_head  (mon_req_head),
    .mon_req_tail  (mon_req_tail),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_head    (s_req_head),
    .s_req_abort   (s_req_abort),
    .s_rsp_ready   (s_rsp_ready),
    .m_wr_awvalid  (m_wr_awvalid),
    .m_wr_awready  (m_wr_awready),
    .m_wr_awaddr   (m_wr_awaddr),
    .m_wr_awlen    (m_wr_awlen),
    .m_wr_awid     (m_wr_awid),
    .m_wr_wvalid   (m_wr_wvalid),
    .m_wr_wready   (m_wr_wready),
    .m_wr_wdata    (m_wr_wdata),
    .m_wr_wstrb    (m_wr_wstrb),
    .m_wr_wlast    (m_wr_wlast),
    .s_wr_bvalid   (s_wr_bvalid),
    .s_wr_bresp    (s_wr_bresp),
    .m_pkt_valid   (m_pkt_valid),
    .m_pkt_ready   (m_pkt_ready),
    .m_pkt_data    (m_pkt_data),
    .m_pkt_head    (m_pkt_head),
    .m_pkt_tail    (m_pkt_tail),
    .m_pkt_abort   (m_pkt_abort),
    .op_count      (op_count),
    .op_pop        (op_pop),
    .op_err        (start_err),
    .slot_next     (slot_next),
    .issue_valid   (issue_valid),
    .issue_slot    (issue_slot),
    .issue_beats   (issue_beats),
    .b_slot        (b_slot),
    .b_queued      (b_queued),
    .b_level       (b_level),
    .retire_pick   (retire_pick),
    .retire_slot   (retire_slot),
    .pair_pick     (u_slot.pair_pick),
    .pair_slot     (u_slot.retire_next_reg),
    .raise_slot    (u_slot.raise_slot),
    .fail_valid    (fail_valid),
    .fail_slot     (fail_slot),
    .close_valid   (pkt_finish),
    .close_slot    (finish_slot),
    .close_cut     (pkt_cut),
    .w_take        (u_write.stream),
    .w_imm         (u_write.imm_go),
    .m_qlk_valid   (m_qlk_valid),
    .m_qlk_ready   (m_qlk_ready),
    .m_qlk_page    (m_qlk_page),
    .m_qlk_ctx     (m_qlk_ctx),
    .m_qlk_read    (m_qlk_read),
    .m_qlk_write   (m_qlk_write),
    .s_qres_valid  (s_qres_valid),
    .s_qres_ready  (s_qres_ready),
    .s_qres_epoch  (s_qres_epoch),
    .m_qrel_valid  (m_qrel_valid),
    .m_qrel_epoch  (m_qrel_epoch),
    .lookup_push   (lookup_push),
    .lookup_ready  (lookup_ready),
    .start_hold    (start_hold),
    .rel_pending0  (rel_pending0),
    .rel_pending1  (rel_pending1),
    .m_ntf_valid   (m_ntf_valid),
    .m_ntf_ready   (m_ntf_ready),
    .m_ntf_ctx     (m_ntf_ctx),
    .m_ntf_irq     (m_ntf_irq),
    .m_ntf_entry   (m_ntf_entry),
    .ntf_load      (ntf_load),
    .pick_notify   (u_slot.pick_notify),
    .m_mw_valid    (m_mw_valid),
    .m_mw_ready    (m_mw_ready),
    .m_mw_addr     (m_mw_addr),
    .m_mw_data     (m_mw_data),
    .m_mw_strb     (m_mw_strb),
    .s_mw_done     (s_mw_done),
    .mw_busy       (u_slot.mw_busy_reg),
    .charge_valid  (charge_valid),
    .charge_epoch  (charge_epoch),
    .ntf_epoch     (ntf_epoch),
    .reply_epoch   (reply_epoch),
    .inb_open      (inb_open),
    .inb_count0    (inb_count0),
    .inb_count1    (inb_count1),
    .m_ntf_rec     (m_ntf_rec),
    .m_ntf_rec_addr(m_ntf_rec_addr),
    .m_slot_valid  (m_slot_valid),
    .m_slot_ready  (m_slot_ready),
    .m_slot_ctx    (m_slot_ctx),
    .s_ans_valid   (s_ans_valid),
    .s_ans_code    (s_ans_code),
    .s_ans_addr    (s_ans_addr),
    .s_ans_slot    (s_ans_slot),
    .s_ans_phase   (s_ans_phase),
    .op_slot       (op_slot),
    .op_dst_ctx    (op_dst_ctx),
    .op_src_node   (op_src_node),
    .op_src_ctx    (op_src_ctx),
    .start_rec     (start_rec),
    .pick_record   (u_slot.pick_record),
    .ans_open      (ans_open)
);
