// Notification engine checker

module cw_ntf_chk #(
    parameter int SRCS = 4
) (
    clk,
    rst_n,
    s_ntf_valid,
    s_ntf_ready,
    s_ntf_ctx,
    s_ntf_irq,
    s_ntf_entry,
    s_cmp_rec,
    s_cmp_rec_addr,
    m_recb_valid,
    m_recb_ctx,
    s_rop_valid,
    s_rop_ready,
    s_rop_write,
    s_rop_ctx,
    s_rop_index,
    s_rop_wdata,
    s_rop_wstrb,
    m_rop_valid,
    m_rop_rdata,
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
    s_wr_bid,
    scan_grant,
    ex_valid,
    ex_ctx,
    ex_write_index,
    ex_new_write_index,
    entry_push,
    entry_room,
    msi_push,
    msi_room,
    ex_new_armed,
    ex_new_dead,
    ex_new_count,
    ex_new_holdoff,
    now,
    scan_wanted,
    s_wr_bresp,
    write_err_valid,
    ex_rec,
    entry_rec,
    entry_ctx,
    entry_addr,
    entry_data
);

  `include "cw_rma_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic [CW_NTF_SRCS-1:0] s_ntf_valid;
  input logic [CW_NTF_SRCS-1:0] s_ntf_ready;
  input logic [CW_NTF_SRCS*CW_CTX_W-1:0] s_ntf_ctx;
  input logic [CW_NTF_SRCS-1:0] s_ntf_irq;
  input logic [CW_NTF_SRCS*CW_NE_W-1:0] s_ntf_entry;
  input logic s_cmp_rec;
  input logic [CW_ADDR_W-1:0] s_cmp_rec_addr;
  input logic m_recb_valid;
  input logic [CW_CTX_W-1:0] m_recb_ctx;

  input logic s_rop_valid;
  input logic s_rop_ready;
  input logic s_rop_write;
  input logic [CW_CTX_W-1:0] s_rop_ctx;
  input logic [CW_ROP_INDEX_W-1:0] s_rop_index;
  input logic [CW_REG_DATA_W-1:0] s_rop_wdata;
  input logic [CW_REG_STRB_W-1:0] s_rop_wstrb;
  input logic m_rop_valid;
  input logic [CW_REG_DATA_W-1:0] m_rop_rdata;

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
  input logic [CW_WR_SUB_ID_W-1:0] s_wr_bid;

  input logic scan_grant;
  input logic ex_valid;
  input logic [CW_CTX_W-1:0] ex_ctx;
  input logic [CW_RING_IDX_W-1:0] ex_write_index;
  input logic [CW_RING_IDX_W-1:0] ex_new_write_index;
  input logic entry_push;
  input logic entry_room;
  input logic msi_push;
  input logic msi_room;
  input logic ex_new_armed;
  input logic [CW_IRQ_HOLDOFF_W:0] ex_new_dead;
  input logic [CW_IRQ_COUNT_W-1:0] ex_new_count;
  input logic [CW_IRQ_HOLDOFF_W-1:0] ex_new_holdoff;
  input logic [CW_IRQ_HOLDOFF_W:0] now;
  input logic [CW_NUM_CTX-1:0] scan_wanted;
  input logic [CW_AXI_RESP_W-1:0] s_wr_bresp;
  input logic write_err_valid;
  input logic ex_rec;
  input logic entry_rec;
  input logic [CW_CTX_W-1:0] entry_ctx;
  input logic [CW_ADDR_W-CW_RING_BASE_LSB-1:0] entry_addr;
  input logic [CW_NE_W-1:0] entry_data;

  localparam logic [CW_WR_SUB_ID_W-1:0] SUB_ENTRY = CW_NTF_SUB_ENTRY;
  localparam logic [CW_WR_SUB_ID_W-1:0] SUB_MSI = CW_NTF_SUB_MSI;
  localparam int OPEN_LIMIT = 508;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold source requests until taken
  for (genvar s = 0; s < SRCS; s++) begin : g_src
    a_ntf_hold :
    assert property (s_ntf_valid[s] && !s_ntf_ready[s] |=> s_ntf_valid[s] && $stable(
        s_ntf_ctx[s*8+:8]
    ) && $stable(
        s_ntf_irq[s]
    ) && $stable(
        s_ntf_entry[s*128+:128]
    ));
    a_ntf_ready_valid :
    assert property (s_ntf_ready[s] |-> s_ntf_valid[s]);
    a_ntf_phase_clear :
    assert property (s_ntf_valid[s] && !(s == CW_NTF_SRC_CMP && s_cmp_rec) |->
                     !s_ntf_entry[s*128+127]);
  end

  // Hold a record's qualifiers with its request
  wire cmp_valid = s_ntf_valid[CW_NTF_SRC_CMP];
  wire cmp_taken = cmp_valid && s_ntf_ready[CW_NTF_SRC_CMP];
  a_rec_hold :
  assert property (cmp_valid && !s_ntf_ready[CW_NTF_SRC_CMP] |=> $stable(
      s_cmp_rec
  ) && $stable(
      s_cmp_rec_addr
  ));
  a_rec_addr_aligned :
  assert property (cmp_valid && s_cmp_rec |-> s_cmp_rec_addr[CW_RING_BASE_LSB-1:0] == '0);

  // Hold register operations until taken
  a_rop_hold :
  assert property (s_rop_valid && !s_rop_ready |=> s_rop_valid && $stable(
      s_rop_write
  ) && $stable(
      s_rop_ctx
  ) && $stable(
      s_rop_index
  ) && $stable(
      s_rop_wdata
  ) && $stable(
      s_rop_wstrb
  ));

  // Take at most one operation per cycle
  wire [SRCS+1:0] taken = {scan_grant, s_rop_valid && s_rop_ready, s_ntf_valid & s_ntf_ready};
  a_one_taken :
  assert property ($onehot0(taken));

  // Answer every register operation two cycles after it is taken, in order
  wire rop_taken = s_rop_valid && s_rop_ready;
  a_rop_answer :
  assert property (rop_taken |-> ##2 m_rop_valid);
  a_rop_owed :
  assert property (m_rop_valid |-> $past(rop_taken, 2));
  a_rop_write_zero :
  assert property (rop_taken && s_rop_write |-> ##2 m_rop_rdata == 32'd0);

  // Hold AXI writes until accepted, one beat each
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
  a_aw_single :
  assert property (m_wr_awvalid |-> m_wr_awlen == 8'd0);
  a_aw_sub_id :
  assert property (m_wr_awvalid |-> m_wr_awid == SUB_ENTRY || m_wr_awid == SUB_MSI);
  a_entry_aligned :
  assert property (m_wr_awvalid && m_wr_awid == SUB_ENTRY |-> m_wr_awaddr[$clog2(
      CW_NE_BYTES
  )-1:0] == '0);
  a_msi_aligned :
  assert property (m_wr_awvalid && m_wr_awid == SUB_MSI |-> m_wr_awaddr[CW_MSI_ADDR_LSB-1:0] == '0);
  a_w_last :
  assert property (m_wr_wvalid |-> m_wr_wlast);
  a_w_strobe :
  assert property (m_wr_wvalid |-> m_wr_wstrb == 32'h0000_ffff || m_wr_wstrb == 32'hffff_0000 ||
                   $countones(
      m_wr_wstrb
  ) == 4);

  // Take nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready : assert (s_ntf_ready == '0 && !s_rop_ready);
      a_reset_quiet : assert (!m_wr_awvalid && !m_wr_wvalid && !m_rop_valid);
    end
  end

  // Queue room
  a_entry_room :
  assert property (entry_push |-> entry_room);
  a_msi_room :
  assert property (msi_push |-> msi_room);

  // Advance the write index by one per ring entry written
  a_widx_step :
  assert property (ex_valid |-> ex_new_write_index == ex_write_index + {
      15'd0, entry_push && !ex_rec
  });

  // Records leave the ring alone, are never dropped and are written as taken
  a_rec_widx :
  assert property (ex_valid && ex_rec |-> ex_new_write_index == ex_write_index);
  a_rec_kept :
  assert property (ex_valid && ex_rec |-> entry_push && entry_rec);
  a_rec_taken :
  assert property (ex_valid && ex_rec |-> $past(cmp_taken && s_cmp_rec));
  a_rec_as_given :
  assert property (ex_valid && ex_rec |-> entry_addr == $past(
      s_cmp_rec_addr[CW_ADDR_W-1:CW_RING_BASE_LSB]
  ) && entry_data == $past(
      s_ntf_entry[CW_NTF_SRC_CMP*128+:128]
  ) && entry_ctx == $past(
      s_ntf_ctx[CW_NTF_SRC_CMP*8+:8]
  ));

  // MSIs wait for the B of every entry queued up to them
  int entries_queued;
  int entry_bs;
  int msis_queued;
  int msi_bs;
  int msi_need[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      entries_queued <= 0;
      entry_bs <= 0;
      msis_queued <= 0;
      msi_bs <= 0;
      msi_need.delete();
    end else begin
      if (m_wr_awvalid && m_wr_awready && m_wr_awid == SUB_MSI) begin
        a_msi_owed : assert (msi_need.size() > 0);
        if (msi_need.size() > 0) begin
          a_msi_after_b : assert (entry_bs >= msi_need[0]);
          void'(msi_need.pop_front());
        end
      end
      if (msi_push) msi_need.push_back(entries_queued + int'(entry_push));
      entries_queued <= entries_queued + int'(entry_push);
      entry_bs <= entry_bs + int'(s_wr_bvalid && s_wr_bid == SUB_ENTRY);
      msis_queued <= msis_queued + int'(msi_push);
      msi_bs <= msi_bs + int'(s_wr_bvalid && s_wr_bid == SUB_MSI);
    end
  end

  // Follow records from their push to their B report
  typedef struct {
    bit rec;
    logic [CW_CTX_W-1:0] ctx;
    logic [CW_ADDR_W-CW_RING_BASE_LSB-1:0] addr;
    logic [CW_NE_W-1:0] data;
  } pushed_t;
  pushed_t aw_order[$];
  pushed_t w_order[$];
  pushed_t b_order[$];
  int recs_pushed;
  int rec_bs;
  int msi_rec_need[$];
  logic recb_due;
  logic [CW_CTX_W-1:0] recb_due_ctx;
  logic msi_rec_head_valid;
  int msi_rec_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_order.delete();
      w_order.delete();
      b_order.delete();
      msi_rec_need.delete();
      recs_pushed <= 0;
      rec_bs <= 0;
      recb_due <= 1'b0;
    end else begin
      recb_due <= 1'b0;

      // Queue each push first, because an entry meeting an idle client is presented in the
      // cycle of its push.
      if (entry_push) begin
        pushed_t p;
        p = '{rec: entry_rec, ctx: entry_ctx, addr: entry_addr, data: entry_data};
        aw_order.push_back(p);
        w_order.push_back(p);
        b_order.push_back(p);
      end

      // Check the record at the AXI port
      if (m_wr_awvalid && m_wr_awready && m_wr_awid == SUB_ENTRY && aw_order.size() > 0) begin
        pushed_t p;
        p = aw_order.pop_front();
        if (p.rec) begin
          a_rec_aw_addr :
          assert (m_wr_awaddr == {p.addr, {CW_RING_BASE_LSB{1'b0}}})
          else $error("record written at %h, taken for %h0", m_wr_awaddr, p.addr);
        end
      end
      if (m_wr_wvalid && m_wr_wready && m_wr_awid == SUB_ENTRY && w_order.size() > 0) begin
        pushed_t p;
        p = w_order.pop_front();
        if (p.rec) begin
          a_rec_w_data :
          assert ((p.addr[0] ? m_wr_wdata[255:128] : m_wr_wdata[127:0]) == p.data &&
                  m_wr_wstrb == (p.addr[0] ? 32'hffff_0000 : 32'h0000_ffff))
          else $error("record data or strobes differ from the request");
        end
      end

      // Owe one report per record B
      if (s_wr_bvalid && s_wr_bid == SUB_ENTRY && b_order.size() > 0) begin
        pushed_t p;
        p = b_order.pop_front();
        recb_due <= p.rec;
        recb_due_ctx <= p.ctx;
        rec_bs <= rec_bs + int'(p.rec);
      end

      // MSIs wait for every record pushed up to them
      if (m_wr_awvalid && m_wr_awready && m_wr_awid == SUB_MSI && msi_rec_need.size() > 0)
        void'(msi_rec_need.pop_front());
      if (msi_push) msi_rec_need.push_back(recs_pushed + int'(entry_push && entry_rec));
      recs_pushed <= recs_pushed + int'(entry_push && entry_rec);
    end
  end

  always_comb begin
    msi_rec_head_valid = msi_rec_need.size() > 0;
    msi_rec_head = msi_rec_head_valid ? msi_rec_need[0] : 0;
  end

  a_recb_report :
  assert property (recb_due |-> m_recb_valid && m_recb_ctx == recb_due_ctx);
  a_recb_owed :
  assert property (m_recb_valid |-> recb_due);
  a_rec_msi_after_b :
  assert property (m_wr_awvalid && m_wr_awready && m_wr_awid == SUB_MSI && msi_rec_head_valid |->
                   rec_bs >= msi_rec_head);

  // Open writes, counted from the push to the B
  a_entry_open_limit :
  assert property (entries_queued - entry_bs <= OPEN_LIMIT);
  a_msi_open_limit :
  assert property (msis_queued - msi_bs <= OPEN_LIMIT);

  // Report every failed write once, one cycle after its B
  wire b_failed = s_wr_bvalid && s_wr_bresp != CW_AXI_RESP_OKAY;
  a_fail_report :
  assert property (b_failed |=> write_err_valid);
  a_fail_owed :
  assert property (write_err_valid |-> $past(b_failed));

  // Holdoff bound: 32 + A x (W + 4) + 16 x W cycles from the deadline to the
  // MSI's AWVALID, with A and W the largest values seen in that interval
  logic [CW_NUM_CTX-1:0] timer_on;
  logic [CW_IRQ_HOLDOFF_W:0] deadline[CW_NUM_CTX];
  longint due_since[CW_NUM_CTX];
  int due_armed[CW_NUM_CTX];
  longint due_write[CW_NUM_CTX];

  typedef struct {
    longint since;
    int armed;
    longint write_time;
  } late_t;
  late_t late_q[$];

  longint tick;
  longint aw_start;
  bit aw_presented;
  longint entry_start_q[$];
  longint msi_start_q[$];
  longint b_time;
  longint open_age;
  int armed_now;
  longint holdoff_msis_checked;
  longint holdoff_late_max;
  longint holdoff_late_bound;

  // The interval maxima are kept in the queue entries, updated in place
  /* verilator lint_off BLKSEQ */
  function automatic longint bound(input int armed, input longint write_time);
    return 32 + longint'(armed) * (write_time + 4) + 16 * write_time;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_on <= '0;
      late_q.delete();
      entry_start_q.delete();
      msi_start_q.delete();
      aw_presented <= 1'b0;
      tick <= 0;
      holdoff_msis_checked <= 0;
      holdoff_late_max <= 0;
      holdoff_late_bound <= 0;
      for (int c = 0; c < CW_NUM_CTX; c++) due_since[c] <= -1;
    end else begin
      tick <= tick + 1;

      // Time each write from its first AWVALID to its B
      if (m_wr_awvalid && !aw_presented) aw_start = tick;
      if (m_wr_awvalid && m_wr_awready) begin
        if (m_wr_awid == SUB_MSI) msi_start_q.push_back(aw_presented ? aw_start : tick);
        else entry_start_q.push_back(aw_presented ? aw_start : tick);
      end
      aw_presented <= m_wr_awvalid && !m_wr_awready;
      if (m_wr_awvalid && !aw_presented) aw_start <= tick;
      b_time = 0;
      if (s_wr_bvalid && s_wr_bid == SUB_MSI && msi_start_q.size() > 0)
        b_time = tick - msi_start_q.pop_front();
      else if (s_wr_bvalid && s_wr_bid == SUB_ENTRY && entry_start_q.size() > 0)
        b_time = tick - entry_start_q.pop_front();
      open_age = (m_wr_awvalid || aw_presented) ? tick - (aw_presented ? aw_start : tick) : 0;
      if (entry_start_q.size() > 0 && tick - entry_start_q[0] > open_age)
        open_age = tick - entry_start_q[0];
      if (msi_start_q.size() > 0 && tick - msi_start_q[0] > open_age)
        open_age = tick - msi_start_q[0];
      if (b_time > open_age) open_age = b_time;
      armed_now = $countones(scan_wanted);

      // Follow each context's timer from the execute stage
      if (ex_valid) begin
        timer_on[ex_ctx] <= ex_new_armed && ex_new_count != '0 && ex_new_holdoff != '0;
        deadline[ex_ctx] <= ex_new_dead;
      end

      // Start the clock at the deadline, hand it to the MSI when one is decided
      if (msi_push) begin
        late_q.push_back('{since: due_since[ex_ctx], armed: due_armed[ex_ctx],
                         write_time: due_write[ex_ctx]});
      end
      for (int c = 0; c < CW_NUM_CTX; c++) begin
        bit due;
        logic [CW_IRQ_HOLDOFF_W:0] since;
        since = now - deadline[c];
        due   = timer_on[c] && !since[CW_IRQ_HOLDOFF_W];
        if (ex_valid && ex_ctx == c[CW_CTX_W-1:0] && !ex_new_armed) begin
          due_since[c] <= -1;
        end else if (due && due_since[c] < 0) begin
          due_since[c] <= tick;
          due_armed[c] <= armed_now;
          due_write[c] <= open_age;
        end else if (due_since[c] >= 0) begin
          if (armed_now > due_armed[c]) due_armed[c] <= armed_now;
          if (open_age > due_write[c]) due_write[c] <= open_age;
          a_holdoff_decided :
          assert (tick - due_since[c] <= bound(due_armed[c], due_write[c]))
          else $error("context %0d due since %0d has no MSI at %0d", c, due_since[c], tick);
        end
      end

      // Check the MSI at its first AWVALID
      foreach (late_q[i]) begin
        if (late_q[i].since >= 0) begin
          if (armed_now > late_q[i].armed) late_q[i].armed = armed_now;
          if (open_age > late_q[i].write_time) late_q[i].write_time = open_age;
        end
      end
      if (m_wr_awvalid && !aw_presented && m_wr_awid == SUB_MSI && late_q.size() > 0) begin
        late_t late;
        late = late_q.pop_front();
        if (late.since >= 0) begin
          holdoff_msis_checked <= holdoff_msis_checked + 1;
          if (tick - late.since > holdoff_late_max) begin
            holdoff_late_max   <= tick - late.since;
            holdoff_late_bound <= bound(late.armed, late.write_time);
          end
          a_holdoff_bound :
          assert (tick - late.since <= bound(late.armed, late.write_time))
          else
            $error(
                "holdoff MSI %0d cycles after its deadline, bound %0d (A %0d, W %0d)",
                tick - late.since,
                bound(
                    late.armed, late.write_time
                ),
                late.armed,
                late.write_time
            );
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  final begin
    if (holdoff_msis_checked > 0)
      $display(
          "holdoff MSIs checked %0d, latest %0d cycles after the deadline (bound %0d)",
          holdoff_msis_checked,
          holdoff_late_max,
          holdoff_late_bound
      );
  end

endmodule

bind cw_ntf cw_ntf_chk #(
    .SRCS(CW_NTF_SRCS)
) u_cw_ntf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_ntf_valid    (s_ntf_valid),
    .s_ntf_ready    (s_ntf_ready),
    .s_ntf_ctx      (s_ntf_ctx),
    .s_ntf_irq      (s_ntf_irq),
    .s_ntf_entry    (s_ntf_entry),
    .s_cmp_rec      (s_cmp_rec),
    .s_cmp_rec_addr (s_cmp_rec_addr),
    .m_recb_valid   (m_recb_valid),
    .m_recb_ctx     (m_recb_ctx),
    .s_rop_valid    (s_rop_valid),
    .s_rop_ready    (s_rop_ready),
    .s_rop_write    (s_rop_write),
    .s_rop_ctx      (s_rop_ctx),
    .s_rop_index    (s_rop_index),
    .s_rop_wdata    (s_rop_wdata),
    .s_rop_wstrb    (s_rop_wstrb),
    .m_rop_valid    (m_rop_valid),
    .m_rop_rdata    (m_rop_rdata),
    .m_wr_awvalid   (m_wr_awvalid),
    .m_wr_awready   (m_wr_awready),
    .m_wr_awaddr    (m_wr_awaddr),
    .m_wr_awlen     (m_wr_awlen),
    .m_wr_awid      (m_wr_awid),
    .m_wr_wvalid    (m_wr_wvalid),
    .m_wr_wready    (m_wr_wready),
    .m_wr_wdata     (m_wr_wdata),
    .m_wr_wstrb     (m_wr_wstrb),
    .m_wr_wlast     (m_wr_wlast),
    .s_wr_bvalid    (s_wr_bvalid),
    .s_wr_bid       (s_wr_bid),
    .scan_grant     (u_arb.scan_grant),
    .ex_valid       (u_pipe.ex_valid),
    .ex_ctx         (u_pipe.ex_ctx),
    .ex_write_index (u_pipe.cur_write_index),
    .ex_new_write_index(u_pipe.new_write_index),
    .entry_push     (u_pipe.entry_push),
    .entry_room     (u_out.u_entry_q.s_ready),
    .msi_push       (u_pipe.msi_push),
    .msi_room       (u_out.u_msi_q.s_ready),
    .ex_new_armed   (u_pipe.new_armed),
    .ex_new_dead    (u_pipe.new_dead_state),
    .ex_new_count   (u_pipe.new_count),
    .ex_new_holdoff (u_pipe.new_moderation[CW_REG_DATA_W-1-:CW_IRQ_HOLDOFF_W]),
    .now            (u_pipe.now_reg),
    .scan_wanted    (u_scan.wanted),
    .s_wr_bresp     (s_wr_bresp),
    .write_err_valid(write_err_valid),
    .ex_rec         (u_pipe.ex_rec_reg),
    .entry_rec      (u_pipe.entry_rec),
    .entry_ctx      (u_pipe.entry_ctx),
    .entry_addr     (u_pipe.entry_addr),
    .entry_data     (u_pipe.entry_data)
);
