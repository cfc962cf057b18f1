// Completer response lane checker

module cw_cmp_resp_chk (
    clk,
    rst_n,
    mon_rsp_valid,
    mon_rsp_head,
    mon_rsp_tail,
    mon_rsp_abort,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_head,
    m_clm_valid,
    m_clm_kind,
    m_clm_err,
    s_clm_res_valid,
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
    m_wdone_valid,
    m_wdone_tag,
    m_wdone_bytes,
    m_wdone_err,
    chunk_claim,
    beat_valid,
    beat_room,
    job_valid,
    job_ok,
    job_push_ready,
    job_tag,
    write_go,
    cut_go,
    refused_go,
    head_ok,
    head_tag,
    stream,
    stream_last,
    plan_valid,
    plan_push,
    plan_take,
    plan_write,
    plan_last_beat,
    aw_in,
    buffered_end,
    buffered_phantom,
    m_rlk_valid,
    m_rlk_ready,
    m_rlk_page,
    m_rlk_ctx,
    m_rlk_read,
    m_rlk_write,
    s_rres_valid,
    s_rres_ready,
    s_rres_fault,
    s_rres_epoch,
    m_rrel_valid,
    m_rrel_epoch,
    job_xlat,
    lookup_room,
    head_xlat,
    free_slot,
    rel_pending0,
    rel_pending1
);

  `include "cw_rma_defs.vh"

  localparam integer SLOT_W = CW_WR_SUB_ID_W;
  localparam integer RELEASE_COUNT_W = 8;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer AW_PAYLOAD_W = CW_ADDR_W + CW_AXI_LEN_W + CW_WR_SUB_ID_W;

  input logic clk;
  input logic rst_n;

  input logic mon_rsp_valid;
  input logic mon_rsp_head;
  input logic mon_rsp_tail;
  input logic mon_rsp_abort;

  input logic s_rsp_valid;
  input logic s_rsp_ready;
  input logic s_rsp_head;

  input logic m_clm_valid;
  input logic [CW_CLM_KIND_W-1:0] m_clm_kind;
  input logic [CW_ERR_W-1:0] m_clm_err;
  input logic s_clm_res_valid;

  input logic m_rw_awvalid;
  input logic m_rw_awready;
  input logic [CW_ADDR_W-1:0] m_rw_awaddr;
  input logic [CW_AXI_LEN_W-1:0] m_rw_awlen;
  input logic [CW_WR_SUB_ID_W-1:0] m_rw_awid;
  input logic m_rw_wvalid;
  input logic m_rw_wready;
  input logic [CW_BEAT_W-1:0] m_rw_wdata;
  input logic [CW_STRB_W-1:0] m_rw_wstrb;
  input logic m_rw_wlast;
  input logic s_rw_bvalid;
  input logic [CW_WR_SUB_ID_W-1:0] s_rw_bid;

  input logic m_wdone_valid;
  input logic [CW_TAG_W-1:0] m_wdone_tag;
  input logic [CW_LEN_W-1:0] m_wdone_bytes;
  input logic [CW_ERR_W-1:0] m_wdone_err;

  input logic chunk_claim;
  input logic beat_valid;
  input logic beat_room;
  input logic job_valid;
  input logic job_ok;
  input logic job_push_ready;
  input logic [CW_TAG_W-1:0] job_tag;
  input logic write_go;
  input logic cut_go;
  input logic refused_go;
  input logic head_ok;
  input logic [CW_TAG_W-1:0] head_tag;
  input logic stream;
  input logic stream_last;
  input logic plan_valid;
  input logic plan_push;
  input logic plan_take;
  input logic plan_write;
  input logic [CHUNK_BEAT_W-1:0] plan_last_beat;
  input logic [AW_PAYLOAD_W-1:0] aw_in;
  input logic buffered_end;
  input logic buffered_phantom;

  input logic m_rlk_valid;
  input logic m_rlk_ready;
  input logic [CW_PAGE_NUM_W-1:0] m_rlk_page;
  input logic [CW_CTX_W-1:0] m_rlk_ctx;
  input logic m_rlk_read;
  input logic m_rlk_write;
  input logic s_rres_valid;
  input logic s_rres_ready;
  input logic s_rres_fault;
  input logic s_rres_epoch;
  input logic m_rrel_valid;
  input logic m_rrel_epoch;
  input logic job_xlat;
  input logic lookup_room;
  input logic head_xlat;
  input logic [SLOT_W-1:0] free_slot;
  input logic [RELEASE_COUNT_W-1:0] rel_pending0;
  input logic [RELEASE_COUNT_W-1:0] rel_pending1;

  localparam logic [CW_CLM_KIND_W-1:0] CLM_NACK = CW_CLM_NACK;
  localparam logic [CW_ERR_W-1:0] ERR_NONE = CW_ERR_NONE;
  localparam logic [CW_ERR_W-1:0] ERR_READ = CW_ERR_READ;
  localparam logic [CW_ERR_W-1:0] ERR_WRITE = CW_ERR_WRITE;
  localparam logic [CW_ERR_W-1:0] ERR_XLAT_FAULT = CW_ERR_XLAT_FAULT;
  localparam int RECORDS = 32;
  localparam int INGRESS_HEADS = CW_INGRESS_RSP_FLITS + 2;
  localparam int LANE_WINDOW = RECORDS - INGRESS_HEADS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold write requests until accepted
  a_aw_hold :
  assert property (m_rw_awvalid && !m_rw_awready |=> m_rw_awvalid && $stable(
      m_rw_awaddr
  ) && $stable(
      m_rw_awlen
  ) && $stable(
      m_rw_awid
  ));
  a_w_hold :
  assert property (m_rw_wvalid && !m_rw_wready |=> m_rw_wvalid && $stable(
      m_rw_wdata
  ) && $stable(
      m_rw_wstrb
  ) && $stable(
      m_rw_wlast
  ));
  a_aw_aligned :
  assert property (m_rw_awvalid |-> m_rw_awaddr[BEAT_BYTES_W-1:0] == '0);
  a_aw_in_block :
  assert property (m_rw_awvalid |-> {1'b0, m_rw_awaddr[BEAT_BYTES_W+:CHUNK_BEAT_W]} +
                   {1'b0, m_rw_awlen[CHUNK_BEAT_W-1:0]} <= 4'd7 &&
                   m_rw_awlen[CW_AXI_LEN_W-1:CHUNK_BEAT_W] == '0);
  a_w_strobe :
  assert property (m_rw_wvalid |-> m_rw_wstrb != 32'd0);

  // Space claims and expect each result two cycles later
  a_claim_spacing :
  assert property (m_clm_valid |=> !m_clm_valid);
  a_claim_result :
  assert property (m_clm_valid |-> ##2 s_clm_res_valid);
  a_result_claimed :
  assert property (s_clm_res_valid |-> $past(m_clm_valid, 2));
  a_claim_err :
  assert property (m_clm_valid && m_clm_kind != CLM_NACK |-> m_clm_err == ERR_NONE);

  // Keep the lane's buffers within bounds
  a_beat_room :
  assert property (beat_valid |-> beat_room);
  a_job_room :
  assert property (job_valid |-> job_push_ready);
  a_stream_clean :
  assert property (stream |-> !buffered_phantom && (!buffered_end || stream_last));

  // Fill the plan register only when empty, and hold it until the stream takes it
  a_plan_free :
  assert property (plan_push |-> !plan_valid);
  a_plan_hold :
  assert property (plan_valid && !plan_take |=> plan_valid && $stable(
      plan_write
  ) && $stable(
      plan_last_beat
  ));
  a_plan_taken :
  assert property (plan_take |-> plan_valid);
  a_plan_write :
  assert property (write_go |-> plan_push);

  // Write only accepted chunks, and report each once
  a_write_claimed :
  assert property (write_go |-> head_ok);
  a_one_decision :
  assert property ($onehot0({write_go, cut_go, refused_go}));
  a_wdone_shape :
  assert property (m_wdone_valid |-> (m_wdone_err == ERR_NONE || m_wdone_err == ERR_WRITE ||
                                      ((m_wdone_err == ERR_READ || m_wdone_err == ERR_XLAT_FAULT) &&
                                       m_wdone_bytes == 13'd0)));

  // Hold lookups until taken, and take a result only for the job at the head
  a_rlk_hold :
  assert property (m_rlk_valid && !m_rlk_ready |=> m_rlk_valid && $stable(
      m_rlk_page
  ) && $stable(
      m_rlk_ctx
  ));
  a_rlk_write :
  assert property (m_rlk_valid |-> m_rlk_write && !m_rlk_read);
  a_rres_taken_valid :
  assert property (s_rres_ready |-> s_rres_valid && head_xlat && (write_go || cut_go));
  a_lookup_room :
  assert property (job_xlat |-> lookup_room);
  a_no_write_on_fault :
  assert property (write_go && head_xlat |-> !s_rres_fault);

  // Take nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (!s_rsp_ready && !m_clm_valid && !m_rw_awvalid && !m_wdone_valid);
    end
  end

  // Track slots, reservations and packet order
  logic [CW_CMPRSP_WSLOTS-1:0] slot_busy;
  int reserved[CW_NUM_TAGS];
  int resolved[CW_NUM_TAGS];
  int mon_heads;
  int mon_ends;
  logic mon_open;
  int lane_heads;
  int claim_index[$];
  int job_index[$];
  int burst_len[$];
  int w_beat;
  int aw_count;
  int w_bursts;
  int held[2];
  logic [AW_PAYLOAD_W-1:0] aw_waiting[$];
  logic [CW_CMPRSP_WSLOTS-1:0] hold_slot;
  logic [CW_CMPRSP_WSLOTS-1:0] hold_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= 16'd0;
      for (int i = 0; i < CW_NUM_TAGS; i++) begin
        reserved[i] <= 0;
        resolved[i] <= 0;
      end
      mon_heads  <= 0;
      mon_ends   <= 0;
      mon_open   <= 1'b0;
      lane_heads <= 0;
      claim_index.delete();
      job_index.delete();
      burst_len.delete();
      w_beat <= 0;
      aw_count <= 0;
      w_bursts <= 0;
      held[0] <= 0;
      held[1] <= 0;
      aw_waiting.delete();
      hold_slot <= 16'd0;
      hold_epoch <= 16'd0;
    end else begin
      // Match each translation taken to exactly one release, held by a write
      // slot until its B
      if (m_rrel_valid) begin
        a_release_owed : assert (held[m_rrel_epoch] > 0);
      end
      for (int e = 0; e < 2; e++) begin
        held[e] <= held[e] + ((s_rres_valid && s_rres_ready && int'(s_rres_epoch) == e) ? 1 : 0) -
            ((m_rrel_valid && int'(m_rrel_epoch) == e) ? 1 : 0);
      end
      for (int i = 0; i < CW_CMPRSP_WSLOTS; i++) begin
        if (write_go && free_slot == SLOT_W'(i)) begin
          hold_slot[i]  <= head_xlat;
          hold_epoch[i] <= s_rres_epoch;
        end else if (s_rw_bvalid && s_rw_bid == SLOT_W'(i)) begin
          hold_slot[i] <= 1'b0;
        end
      end
      begin
        int slot_holds[2];
        slot_holds[0] = 0;
        slot_holds[1] = 0;
        for (int i = 0; i < CW_CMPRSP_WSLOTS; i++) begin
          if (hold_slot[i]) slot_holds[hold_epoch[i]]++;
        end
        a_release_balance0 : assert (held[0] == slot_holds[0] + int'(rel_pending0));
        a_release_balance1 : assert (held[1] == slot_holds[1] + int'(rel_pending1));
      end

      // One write per slot between AW and B
      if (m_rw_awvalid && m_rw_awready) begin
        a_slot_free : assert (!slot_busy[m_rw_awid]);
      end
      if (s_rw_bvalid) begin
        a_b_busy : assert (slot_busy[s_rw_bid]);
      end
      for (int i = 0; i < CW_CMPRSP_WSLOTS; i++) begin
        if (m_rw_awvalid && m_rw_awready && m_rw_awid == SLOT_W'(i)) slot_busy[i] <= 1'b1;
        else if (s_rw_bvalid && s_rw_bid == SLOT_W'(i)) slot_busy[i] <= 1'b0;
      end

      // Follow packets on the monitor and at the lane
      if (mon_rsp_valid && mon_rsp_head) begin
        mon_heads <= mon_heads + 1;
        mon_open  <= !(mon_rsp_tail || mon_rsp_abort);
        mon_ends  <= mon_ends + (mon_open ? 1 : 0) + ((mon_rsp_tail || mon_rsp_abort) ? 1 : 0);
      end else if (mon_rsp_valid && mon_open && (mon_rsp_tail || mon_rsp_abort)) begin
        mon_open <= 1'b0;
        mon_ends <= mon_ends + 1;
      end
      if (s_rsp_valid && s_rsp_ready && s_rsp_head) lane_heads <= lane_heads + 1;

      // Keep the packet index of each chunk from claim to decision
      if (chunk_claim) claim_index.push_back(lane_heads - 1);
      if (job_valid) begin
        a_job_claimed : assert (claim_index.size() != 0);
        if (claim_index.size() != 0) begin
          job_index.push_back(claim_index[0]);
          void'(claim_index.pop_front());
        end
      end
      if (write_go || cut_go || refused_go) begin
        a_decision_job : assert (job_index.size() != 0);
        if (job_index.size() != 0) begin
          // Issue a write only once its packet has ended in the ingress buffer
          if (write_go) begin
            a_packet_whole : assert (mon_ends > job_index[0]);
          end
          void'(job_index.pop_front());
        end
      end
      // Keep the monitor off the record of the oldest undecided chunk, through the lane's
      // window and the credit bound of the ingress buffer (its RAM and 3-beat output stage)
      a_ingress_heads : assert (mon_heads - lane_heads <= INGRESS_HEADS);
      if (job_index.size() != 0 || claim_index.size() != 0) begin
        int oldest;
        oldest = (job_index.size() != 0) ? job_index[0] : claim_index[0];
        a_lane_window : assert (lane_heads - oldest <= LANE_WINDOW);
        a_record_window : assert (mon_heads - oldest <= RECORDS);
      end

      // Count reservations per tag
      if (write_go || cut_go) begin
        a_go_reserved : assert (reserved[head_tag] > 0);
      end
      if (m_wdone_valid) begin
        a_wdone_resolved : assert (resolved[m_wdone_tag] > 0);
      end
      for (int i = 0; i < CW_NUM_TAGS; i++) begin
        reserved[i] <= reserved[i] + ((job_valid && job_ok && job_tag == CW_TAG_W'(i)) ? 1 : 0) -
            (((write_go || cut_go) && head_tag == CW_TAG_W'(i)) ? 1 : 0);
        resolved[i] <= resolved[i] + (((write_go || cut_go) && head_tag == CW_TAG_W'(i)) ? 1 : 0) -
            ((m_wdone_valid && m_wdone_tag == CW_TAG_W'(i)) ? 1 : 0);
      end

      // Offer the oldest decided AW, in decision order, with at most two waiting
      a_aw_offered : assert (m_rw_awvalid == (aw_waiting.size() != 0));
      a_aw_buffered : assert (aw_waiting.size() <= 2);
      if (m_rw_awvalid && m_rw_awready) begin
        if (aw_waiting.size() != 0) begin
          a_aw_order : assert ({m_rw_awaddr, m_rw_awlen, m_rw_awid} == aw_waiting[0]);
          void'(aw_waiting.pop_front());
        end
      end
      if (write_go) aw_waiting.push_back(aw_in);

      // Match W bursts against AW
      if (m_rw_awvalid && m_rw_awready) begin
        aw_count <= aw_count + 1;
        burst_len.push_back(int'(m_rw_awlen) + 1);
      end
      if (m_rw_wvalid && m_rw_wready) begin
        if (burst_len.size() != 0) begin
          a_wlast : assert (m_rw_wlast == (w_beat + 1 == burst_len[0]));
        end
        if (m_rw_wlast) begin
          w_bursts <= w_bursts + 1;
          w_beat   <= 0;
          if (burst_len.size() != 0) void'(burst_len.pop_front());
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

endmodule

bind cw_cmp_resp cw_cmp_resp_chk u_cw_cmp_resp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mon_rsp_valid  (mon_rsp_valid),
    .mon_rsp_head   (mon_rsp_head),
    .mon_rsp_tail   (mon_rsp_tail),
    .mon_rsp_abort  (mon_rsp_abort),
    .s_rsp_valid    (s_rsp_valid),
    .s_rsp_ready    (s_rsp_ready),
    .s_rsp_head     (s_rsp_head),
    .m_clm_valid    (m_clm_valid),
    .m_clm_kind     (m_clm_kind),
    .m_clm_err      (m_clm_err),
    .s_clm_res_valid(s_clm_res_valid),
    .m_rw_awvalid   (m_rw_awvalid),
    .m_rw_awready   (m_rw_awready),
    .m_rw_awaddr    (m_rw_awaddr),
    .m_rw_awlen     (m_rw_awlen),
    .m_rw_awid      (m_rw_awid),
    .m_rw_wvalid    (m_rw_wvalid),
    .m_rw_wready    (m_rw_wready),
    .m_rw_wdata     (m_rw_wdata),
    .m_rw_wstrb     (m_rw_wstrb),
    .m_rw_wlast     (m_rw_wlast),
    .s_rw_bvalid    (s_rw_bvalid),
    .s_rw_bid       (s_rw_bid),
    .m_wdone_valid  (m_wdone_valid),
    .m_wdone_tag    (m_wdone_tag),
    .m_wdone_bytes  (m_wdone_bytes),
    .m_wdone_err    (m_wdone_err),
    .chunk_claim    (chunk_claim),
    .beat_valid     (beat_valid),
    .beat_room      (beat_room),
    .job_valid      (job_valid),
    .job_ok         (accepted),
    .job_push_ready (u_rwrite.job_push_ready),
    .job_tag        (wait_tag_reg),
    .write_go       (u_rwrite.write_go),
    .cut_go         (u_rwrite.cut_go),
    .refused_go     (u_rwrite.refused_go),
    .head_ok        (u_rwrite.head_ok),
    .head_tag       (u_rwrite.head_tag),
    .stream         (u_rwrite.stream),
    .stream_last    (u_rwrite.stream_last),
    .plan_valid     (u_rwrite.plan_valid_reg),
    .plan_push      (u_rwrite.plan_push),
    .plan_take      (u_rwrite.plan_take),
    .plan_write     (u_rwrite.plan_write_reg),
    .plan_last_beat (u_rwrite.plan_last_beat_reg),
    .aw_in          (u_rwrite.aw_in),
    .buffered_end   (u_rwrite.buffered_end),
    .buffered_phantom(u_rwrite.buffered_phantom),
    .m_rlk_valid    (m_rlk_valid),
    .m_rlk_ready    (m_rlk_ready),
    .m_rlk_page     (m_rlk_page),
    .m_rlk_ctx      (m_rlk_ctx),
    .m_rlk_read     (m_rlk_read),
    .m_rlk_write    (m_rlk_write),
    .s_rres_valid   (s_rres_valid),
    .s_rres_ready   (s_rres_ready),
    .s_rres_fault   (s_rres_fault),
    .s_rres_epoch   (s_rres_epoch),
    .m_rrel_valid   (m_rrel_valid),
    .m_rrel_epoch   (m_rrel_epoch),
    .job_xlat       (job_xlat),
    .lookup_room    (lookup_room),
    .head_xlat      (u_rwrite.head_xlat),
    .free_slot      (u_rwrite.free_slot),
    .rel_pending0   (rel_pending0),
    .rel_pending1   (rel_pending1)
);
