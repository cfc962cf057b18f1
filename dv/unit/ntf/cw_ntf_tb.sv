// Notification engine unit testbench

`timescale 1ns / 1ps

module cw_ntf_tb;

  `include "cw_rma_defs.vh"

  localparam int SRCS = CW_NTF_SRCS;
  localparam int LATE_SLACK = 300;
  localparam int ROP_ANSWER_LIMIT = 16;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic [SRCS-1:0] s_ntf_valid;
  logic [SRCS-1:0] s_ntf_ready;
  logic [SRCS*CW_CTX_W-1:0] s_ntf_ctx;
  logic [SRCS-1:0] s_ntf_irq;
  logic [SRCS*CW_NE_W-1:0] s_ntf_entry;
  logic s_cmp_rec;
  logic [CW_ADDR_W-1:0] s_cmp_rec_addr;
  logic m_recb_valid;
  logic [CW_CTX_W-1:0] m_recb_ctx;
  logic s_rop_valid;
  logic s_rop_ready;
  logic s_rop_write;
  logic [CW_CTX_W-1:0] s_rop_ctx;
  logic [CW_ROP_INDEX_W-1:0] s_rop_index;
  logic [CW_REG_DATA_W-1:0] s_rop_wdata;
  logic [CW_REG_STRB_W-1:0] s_rop_wstrb;
  logic m_rop_valid;
  logic [CW_REG_DATA_W-1:0] m_rop_rdata;
  logic [CW_ADDR_W-1:0] msi_addr;
  logic overflow;
  logic write_err_valid;
  logic [CW_CTX_W-1:0] write_err_ctx;
  logic [CW_CMD_W-1:0] write_err_cmd;
  logic [CW_ADDR_W-1:0] write_err_addr;
  logic [CW_CTX_W-1:0] td_ctx;
  logic td_idle;
  logic m_wr_awvalid;
  logic m_wr_awready;
  logic [CW_ADDR_W-1:0] m_wr_awaddr;
  logic [CW_AXI_LEN_W-1:0] m_wr_awlen;
  logic [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  logic m_wr_wvalid;
  logic m_wr_wready;
  logic [CW_BEAT_W-1:0] m_wr_wdata;
  logic [CW_STRB_W-1:0] m_wr_wstrb;
  logic m_wr_wlast;
  logic s_wr_bvalid;
  logic [CW_WR_SUB_ID_W-1:0] s_wr_bid;
  logic [1:0] s_wr_bresp;

  cw_ntf dut (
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
      .msi_addr       (msi_addr),
      .overflow       (overflow),
      .write_err_valid(write_err_valid),
      .write_err_ctx  (write_err_ctx),
      .write_err_cmd  (write_err_cmd),
      .write_err_addr (write_err_addr),
      .td_ctx         (td_ctx),
      .td_idle        (td_idle),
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
      .s_wr_bresp     (s_wr_bresp)
  );

  // Test settings
  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  int ntf_rate = 50;  // percent chance a source raises a request
  int irq_rate = 50;
  int aw_ready_rate = 100;
  int w_ready_rate = 100;
  int b_lat_min = 4;
  int b_lat_max = 20;
  int ctx_pool = 4;
  int size_min = 0;
  int thr_max = 6;
  int hold_max = 3;
  bit sources_on = 1'b0;
  int rop_period = 0;  // cycles between random register operations, 0 for none
  int rop_outstanding_max = 1;
  bit random_mod_writes = 1'b0;
  bit read_follow = 1'b0;
  bit td_random = 1'b1;
  bit late_check = 1'b1;
  int b_error_rate = 5;  // percent of B answered SLVERR
  bit b_fail_plan[$];  // outcomes of the next B, 1 for SLVERR, ahead of the random rate
  bit check_bound = 1'b0;
  int rec_rate = 0;  // percent of completer requests that are receive records

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL %s: too many errors", test_name);
      $finish;
    end
  endfunction

  // Reference model of the ring state, written from the specification
  typedef struct {
    logic [CW_ADDR_W-1:0] base;
    int unsigned size;
    logic [15:0] widx;
    logic [15:0] ridx;
    bit ovf;
    int unsigned count;
    bit armed;
    longint due_lo;
    longint due_hi;
    logic [31:0] mod;
    logic [31:0] msi;
    bit write_err;
    bit owed;
    bit force_msi;
  } ring_t;

  ring_t ring[CW_NUM_CTX];

  typedef struct {
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_NE_W-1:0] data;
    int ctx;
    bit with_msi;
    bit rec;
  } entry_exp_t;

  typedef struct {
    logic [31:0] data;
    logic [CW_ADDR_W-1:0] addr;
    longint need;
    int ctx;
  } msi_exp_t;

  entry_exp_t entry_exp[$];
  msi_exp_t msi_exp[$];
  logic [31:0] rop_exp[$];
  longint rop_accept_cycle[$];
  longint entries_expected = 0;
  longint entry_bs = 0;
  longint entries_written = 0;
  longint msis_written = 0;
  longint drops_expected = 0;
  longint drops_seen = 0;
  longint accepted = 0;
  longint last_accept[CW_NUM_CTX];
  int open_writes[CW_NUM_CTX];
  int recb_pending[CW_NUM_CTX];
  longint records_expected = 0;
  longint records_written = 0;
  longint recb_reports = 0;

  function automatic void ring_clear();
    for (int c = 0; c < CW_NUM_CTX; c++) begin
      ring[c] = '{
          base: '0,
          size: 0,
          widx: '0,
          ridx: '0,
          ovf: 0,
          count: 0,
          armed: 0,
          due_lo: 0,
          due_hi: 0,
          mod: '0,
          msi: '0,
          write_err: 0,
          owed: 0,
          force_msi: 0
      };
      last_accept[c] = -100;
      open_writes[c] = 0;
      recb_pending[c] = 0;
    end
  endfunction

  function automatic logic [31:0] reg_read(input int c, input int index);
    case (index)
      CW_ROP_RING_BASE_LO: return {ring[c].base[31:4], 4'b0};
      CW_ROP_RING_BASE_HI: return {16'b0, ring[c].base[47:32]};
      CW_ROP_RING_SIZE: return ring[c].size;
      CW_ROP_RING_WRITE: return {16'b0, ring[c].widx};
      CW_ROP_RING_READ: return {16'b0, ring[c].ridx};
      CW_ROP_RING_STATUS: return {30'b0, ring[c].write_err, ring[c].ovf};
      CW_ROP_IRQ_MOD: return ring[c].mod;
      default: return ring[c].msi;
    endcase
  endfunction

  // Apply one register operation in acceptance order
  function automatic void model_rop(input int c, input bit write, input int index,
                                    input logic [31:0] wdata, input logic [3:0] wstrb);
    logic [31:0] view;
    logic [31:0] mask;
    logic [31:0] merged;
    view = reg_read(c, index);
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{wstrb[b]}};
    merged = (view & ~mask) | (wdata & mask);
    if (!write) begin
      rop_exp.push_back(view);
      return;
    end
    rop_exp.push_back(32'h0);
    case (index)
      CW_ROP_RING_BASE_LO: ring[c].base[31:4] = merged[31:4];
      CW_ROP_RING_BASE_HI: ring[c].base[47:32] = merged[15:0];
      CW_ROP_RING_SIZE: ring[c].size = (merged[4:0] > 15) ? 15 : merged[4:0];
      CW_ROP_RING_READ: ring[c].ridx = merged[15:0];
      CW_ROP_RING_STATUS: begin
        if (wstrb[0] && wdata[0]) ring[c].ovf = 0;
        if (wstrb[0] && wdata[1]) ring[c].write_err = 0;
      end
      CW_ROP_IRQ_MOD: ring[c].mod = merged;
      CW_ROP_MSI_DATA: ring[c].msi = merged;
      default: ;
    endcase
  endfunction

  function automatic void queue_msi(input int c);
    msi_exp_t m;
    m.data = ring[c].msi;
    m.addr = {msi_addr[47:2], 2'b00};
    m.need = entries_expected;
    m.ctx  = c;
    msi_exp.push_back(m);
    open_writes[c]++;
    ring[c].count = 0;
    ring[c].armed = 0;
    ring[c].owed = 0;
    ring[c].force_msi = 0;
  endfunction

  // Apply one notification in acceptance order
  // A receive record is written as given at its own address. It leaves the ring's write index
  // alone, is never dropped, and otherwise counts as an entry of the context.
  function automatic void model_ntf(input int c, input bit irq, input logic [127:0] entry,
                                    input bit rec, input logic [CW_ADDR_W-1:0] rec_addr);
    logic [15:0] used;
    logic [15:0] slot;
    entry_exp_t e;
    int unsigned threshold;
    int unsigned holdoff;
    // An armed context is also checked for its holdoff as a notification
    // passes, unless this notification raises the count MSI
    if (ring[c].armed) begin
      scan_pending_ctx = c;
      scan_pending_cycle = cycle;
      scan_pending_by_scanner = 0;
      scan_pending_entry = 0;
    end
    used = ring[c].widx - ring[c].ridx;
    if (!rec && used == (17'd1 << ring[c].size)) begin
      ring[c].ovf = 1;
      drops_expected++;
      if (ring[c].force_msi) begin
        scan_pending_ctx = -1;
        queue_msi(c);
      end
      return;
    end
    slot = ring[c].widx & ((17'd1 << ring[c].size) - 1);
    e.addr = ring[c].base + 48'(slot) * 16;
    e.data = entry;
    e.data[127] = !ring[c].widx[ring[c].size];
    e.ctx = c;
    e.with_msi = 0;
    e.rec = rec;
    if (rec) begin
      e.addr = rec_addr;
      e.data = entry;
      records_expected++;
    end else begin
      ring[c].widx++;
    end
    scan_pending_entry = 1;
    entries_expected++;
    open_writes[c]++;
    threshold = ring[c].mod[15:0];
    holdoff   = ring[c].mod[31:16];
    if (irq) begin
      if (ring[c].count < 16'hffff) ring[c].count++;
      if (threshold != 0 && ring[c].count >= threshold) begin
        e.with_msi = 1;
      end else if (ring[c].count == 1 && holdoff != 0) begin
        ring[c].armed  = 1;
        ring[c].due_lo = cycle + longint'(holdoff - 1) * 256;
        ring[c].due_hi = cycle + longint'(holdoff) * 256;
      end
    end
    // A failed write owes an MSI that this entry sends whatever the moderation
    if (ring[c].force_msi || ring[c].owed) e.with_msi = 1;
    entry_exp.push_back(e);
    if (e.with_msi) begin
      scan_pending_ctx = -1;
      queue_msi(c);
    end
  endfunction

  // Failed writes, applied when the engine's flags see them
  typedef struct {
    longint apply;
    int ctx;
    bit is_msi;
    bit with_msi;
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_CMD_W-1:0] cmd;
  } fail_t;
  fail_t fail_q[$];
  longint write_errors = 0;
  longint forced_msis = 0;

  function automatic int apply_failures();
    int applied;
    applied = 0;
    while (fail_q.size() > 0 && fail_q[0].apply <= cycle) begin
      fail_t f;
      f = fail_q.pop_front();
      if (f.apply != cycle) fail("write error applied late");
      if (!write_err_valid) begin
        fail($sformatf("no write error report for context %0d", f.ctx));
      end else if (write_err_ctx != f.ctx || write_err_cmd != f.cmd ||
                   write_err_addr != f.addr) begin
        fail($sformatf(
             "write error report context %0d cmd %0d addr %h, expected %0d %0d %h",
             write_err_ctx,
             write_err_cmd,
             write_err_addr,
             f.ctx,
             f.cmd,
             f.addr
             ));
      end
      ring[f.ctx].write_err = 1;
      if (f.is_msi) ring[f.ctx].owed = 1;
      else if (!f.with_msi) ring[f.ctx].force_msi = 1;
      write_errors++;
      applied++;
    end
    return applied;
  endfunction

  // The holdoff timer counts whole units of 256 cycles, so a scanner visit
  // may fire from (holdoff - 1) x 256 cycles after the first pending entry
  // and must fire from holdoff x 256. In between the engine's choice is taken.
  int scan_pending_ctx = -1;
  bit scan_pending_by_scanner = 0;
  bit scan_pending_entry = 0;
  longint holdoff_msis = 0;
  longint scan_pending_cycle = 0;

  function automatic void model_scan(input int c, input longint at, input bit engine_fired,
                                     input bit by_scanner);
    bit fire;
    if (ring[c].force_msi) begin
      if (!engine_fired) fail($sformatf("no MSI for context %0d after a failed entry", c));
      forced_msis++;
      queue_msi(c);
      return;
    end
    if (!ring[c].armed) begin
      if (engine_fired) fail($sformatf("holdoff MSI for context %0d that is not armed", c));
      return;
    end
    if (ring[c].mod[31:16] == 0 || ring[c].count == 0) begin
      if (by_scanner) ring[c].armed = 0;
      if (engine_fired) fail($sformatf("holdoff MSI for context %0d with timer off", c));
      return;
    end
    if (at < ring[c].due_lo) fire = 0;
    else if (at >= ring[c].due_hi) fire = 1;
    else fire = engine_fired;
    if (fire != engine_fired) begin
      fail($sformatf(
           "holdoff scan of context %0d at %0d (due %0d..%0d): engine %0d model %0d",
           c,
           at,
           ring[c].due_lo,
           ring[c].due_hi,
           engine_fired,
           fire
           ));
    end
    if (fire) begin
      holdoff_msis++;
      // The MSI decided as an entry passes belongs to that entry
      if (!by_scanner && scan_pending_entry) entry_exp[$].with_msi = 1;
      queue_msi(c);
    end
  endfunction

  // Source drivers
  logic [CW_CTX_W-1:0] ctx_list[$];

  // With a split pool the traffic moves between the two halves of the
  // contexts, leaving the armed contexts of the other half to the scanner.
  bit split_pool = 0;

  function automatic logic [CW_CTX_W-1:0] pick_ctx();
    int half;
    if (!split_pool || ctx_list.size() < 2) return ctx_list[$urandom_range(ctx_list.size()-1)];
    half = ctx_list.size() / 2;
    if ((cycle / 700) % 2 == 0) return ctx_list[$urandom_range(half-1)];
    return ctx_list[$urandom_range(ctx_list.size()-1, half)];
  endfunction

  function automatic logic [127:0] random_entry();
    logic [127:0] e;
    e = {$urandom, $urandom, $urandom, $urandom};
    e[127] = 1'b0;
    return e;
  endfunction

  // Records come with their phase, and sit at byte 64 of a 128-byte slot
  function automatic logic [127:0] random_record();
    logic [127:0] e;
    e = {$urandom, $urandom, $urandom, $urandom};
    e[CW_NE_CMD_LSB+:CW_CMD_W] = CW_CMD_SEND;
    return e;
  endfunction

  function automatic logic [CW_ADDR_W-1:0] random_slot();
    logic [CW_ADDR_W-1:0] a;
    a = {16'($urandom), $urandom};
    return {a[CW_ADDR_W-1:CW_RECV_SLOT_LOG2], 7'(CW_RECV_REC_OFS)};
  endfunction

  // Register operation driver
  typedef struct {
    bit write;
    int ctx;
    int index;
    logic [31:0] wdata;
    logic [3:0] wstrb;
    longint hand;
  } rop_t;
  rop_t rop_q[$];

  // Read values worked out by hand in a directed case, -1 where the model alone decides
  longint hand_driven[$];
  longint hand_exp[$];

  typedef struct {
    int ctx;
    bit irq;
    logic [127:0] entry;
    bit rec;
    logic [CW_ADDR_W-1:0] rec_addr;
  } req_t;
  req_t directed_q[SRCS][$];
  int rop_wait = 0;
  longint rop_valid_since = 0;

  task automatic rop_write(input int c, input int index, input logic [31:0] data);
    rop_q.push_back('{write: 1, ctx: c, index: index, wdata: data, wstrb: 4'hf, hand: -1});
  endtask

  task automatic rop_read(input int c, input int index);
    rop_q.push_back('{write: 0, ctx: c, index: index, wdata: '0, wstrb: 4'h0, hand: -1});
  endtask

  task automatic expect_read(input int c, input int index, input logic [31:0] value);
    rop_q.push_back('{write: 0, ctx: c, index: index, wdata: '0, wstrb: 4'h0, hand: value});
  endtask

  // AXI write slave
  typedef struct {
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_WR_SUB_ID_W-1:0] id;
    longint need_seen;
  } aw_t;
  typedef struct {
    logic [CW_BEAT_W-1:0] data;
    logic [CW_STRB_W-1:0] strb;
  } w_t;
  typedef struct {
    longint due;
    logic [CW_WR_SUB_ID_W-1:0] id;
    int ctx;
    bit with_msi;
    logic [CW_ADDR_W-1:0] addr;
    logic [CW_CMD_W-1:0] cmd;
    bit rec;
  } b_t;

  // Record B reports owed to the receive unit
  typedef struct {
    int ctx;
    longint first;
    longint last;
  } recb_t;
  recb_t recb_exp[$];
  aw_t aw_q[$];
  w_t  w_q [$];
  b_t  b_q [$];

  // Check one complete write against the expected queues
  function automatic void check_write(input aw_t aw, input w_t w);
    int ctx;
    bit with_msi;
    bit rec;
    logic [CW_CMD_W-1:0] cmd;
    ctx = -1;
    with_msi = 0;
    rec = 0;
    cmd = '0;
    if (aw.id == CW_NTF_SUB_ENTRY) begin
      entry_exp_t e;
      logic [CW_STRB_W-1:0] strb;
      logic [127:0] data;
      if (entry_exp.size() == 0) begin
        fail($sformatf("unexpected entry write at %h", aw.addr));
        return;
      end
      e = entry_exp.pop_front();
      strb = e.addr[4] ? {16'hffff, 16'h0} : {16'h0, 16'hffff};
      data = e.addr[4] ? w.data[255:128] : w.data[127:0];
      if (aw.addr != e.addr || w.strb != strb || data != e.data) begin
        fail($sformatf(
             "entry %0d: wrote %h strb %h data %h, expected %h data %h (context %0d)",
             entries_written,
             aw.addr,
             w.strb,
             data,
             e.addr,
             e.data,
             e.ctx
             ));
      end
      entries_written++;
      if (e.rec) records_written++;
      ctx = e.ctx;
      with_msi = e.with_msi;
      rec = e.rec;
      cmd = e.data[CW_NE_CMD_LSB+:CW_CMD_W];
    end else if (aw.id == CW_NTF_SUB_MSI) begin
      msi_exp_t m;
      logic [CW_STRB_W-1:0] strb;
      logic [31:0] data;
      if (msi_exp.size() == 0) begin
        fail($sformatf("unexpected MSI at %h", aw.addr));
        return;
      end
      m = msi_exp.pop_front();
      strb = 32'hf << (m.addr[4:2] * 4);
      data = w.data[m.addr[4:2]*32+:32];
      if (aw.addr != m.addr || w.strb != strb || data != m.data) begin
        fail($sformatf(
             "MSI %0d: wrote %h strb %h data %h, expected %h data %h (context %0d)",
             msis_written,
             aw.addr,
             w.strb,
             data,
             m.addr,
             m.data,
             m.ctx
             ));
      end
      if (aw.need_seen < m.need) begin
        fail($sformatf(
             "MSI of context %0d issued after %0d entry B, needs %0d", m.ctx, aw.need_seen, m.need
             ));
      end
      msis_written++;
      ctx = m.ctx;
    end else begin
      fail($sformatf("write with sub-ID %0d", aw.id));
    end
    b_q.push_back('{due: cycle + $urandom_range(b_lat_max, b_lat_min), id: aw.id, ctx: ctx,
                  with_msi: with_msi, addr: aw.addr, cmd: cmd, rec: rec});
  endfunction

  // Match record B reports in B order
  // The report follows the B by one cycle, seen here two cycles after the B was driven. Two
  // more cycles are allowed before a missing report is called.
  function automatic void check_recb();
    if (m_recb_valid) begin
      if (recb_exp.size() == 0) begin
        fail($sformatf("record B report for context %0d without a record B", m_recb_ctx));
      end else begin
        recb_t r;
        r = recb_exp.pop_front();
        if (m_recb_ctx != r.ctx) begin
          fail($sformatf("record B report for context %0d, expected %0d", m_recb_ctx, r.ctx));
        end
        if (cycle < r.first) fail("record B report ahead of its B");
        recb_pending[r.ctx]--;
        recb_reports++;
      end
    end
    if (recb_exp.size() > 0 && cycle > recb_exp[0].last) begin
      fail($sformatf("record B of context %0d not reported", recb_exp[0].ctx));
      recb_pending[recb_exp[0].ctx]--;
      void'(recb_exp.pop_front());
    end
  endfunction

  // Per-cycle stimulus and checking
  longint awvalid_first = -1;
  longint ntf_accepts_window = 0;
  bit latency_probe = 0;
  longint latency_valid_cycle = -1;

  task automatic drive_cycle();
    int granted;
    bit engine_msi;

    // Resolve a scanner visit from the previous cycle
    if (scan_pending_ctx >= 0) begin
      engine_msi = dut.u_pipe.msi_push;
      model_scan(scan_pending_ctx, scan_pending_cycle, engine_msi, scan_pending_by_scanner);
      scan_pending_ctx = -1;
    end

    // Failed writes reported two cycles after their B was driven
    if (apply_failures() == 0 && write_err_valid) fail("write error report without a failed B");
    check_recb();

    // Operations accepted in this cycle, at most one
    granted = 0;
    for (int s = 0; s < SRCS; s++) begin
      if (s_ntf_valid[s] && s_ntf_ready[s]) begin
        int c;
        c = s_ntf_ctx[s*CW_CTX_W+:CW_CTX_W];
        granted++;
        model_ntf(c, s_ntf_irq[s], s_ntf_entry[s*CW_NE_W+:CW_NE_W],
                  s == CW_NTF_SRC_CMP && s_cmp_rec, s_cmp_rec_addr);
        last_accept[c] = cycle;
        accepted++;
      end
    end
    if (s_rop_valid && s_rop_ready) begin
      granted++;
      model_rop(s_rop_ctx, s_rop_write, s_rop_index, s_rop_wdata, s_rop_wstrb);
      rop_accept_cycle.push_back(rop_valid_since);
      hand_exp.push_back(hand_driven.pop_front());
      if (s_rop_index == CW_ROP_RING_STATUS && !s_rop_write && test_name == "failed_writes")
        $display(
            "[%0d] RING_STATUS of context %0d read as %h",
            cycle,
            s_rop_ctx,
            reg_read(
                s_rop_ctx, CW_ROP_RING_STATUS
            )
        );
      last_accept[s_rop_ctx] = cycle;
      rop_wait++;
    end
    if (dut.u_arb.scan_grant) begin
      granted++;
      scan_pending_ctx = dut.u_arb.scan_ctx;
      scan_pending_cycle = cycle;
      scan_pending_by_scanner = 1;
      scan_pending_entry = 0;
      last_accept[dut.u_arb.scan_ctx] = cycle;
    end
    if (granted > 1) fail($sformatf("%0d operations accepted in one cycle", granted));

    // Register answers in order and in time
    if (m_rop_valid) begin
      if (rop_exp.size() == 0) begin
        fail("register answer without an operation");
      end else begin
        logic [31:0] want;
        longint at;
        longint hand;
        want = rop_exp.pop_front();
        at   = rop_accept_cycle.pop_front();
        hand = hand_exp.pop_front();
        if (m_rop_rdata !== want) begin
          fail($sformatf("register answer %h, expected %h", m_rop_rdata, want));
        end
        if (hand >= 0 && m_rop_rdata !== hand[31:0]) begin
          fail($sformatf("register answer %h, worked out as %h", m_rop_rdata, hand[31:0]));
        end
        if (cycle - at > ROP_ANSWER_LIMIT) fail("register answer later than 16 cycles after valid");
        rop_wait--;
      end
    end

    // Overflow pulses
    if (overflow) drops_seen++;

    // B responses
    s_wr_bvalid <= 1'b0;
    if (b_q.size() > 0 && b_q[0].due <= cycle) begin
      b_t b;
      bit b_fail;
      b = b_q.pop_front();
      s_wr_bvalid <= 1'b1;
      s_wr_bid <= b.id;
      b_fail = (b_fail_plan.size() > 0) ?
          b_fail_plan.pop_front() : ($urandom_range(99) < b_error_rate);
      if (b_fail && b.ctx >= 0) begin
        s_wr_bresp <= CW_AXI_RESP_SLVERR;
        fail_q.push_back('{apply: cycle + 2, ctx: b.ctx, is_msi: b.id == CW_NTF_SUB_MSI,
                         with_msi: b.with_msi, addr: b.addr, cmd: b.cmd});
      end else begin
        s_wr_bresp <= CW_AXI_RESP_OKAY;
      end
      if (b.ctx >= 0) open_writes[b.ctx]--;
      if (b.rec) begin
        recb_exp.push_back('{ctx: b.ctx, first: cycle + 2, last: cycle + 4});
        recb_pending[b.ctx]++;
      end
    end

    // AW and W handshakes
    if (m_wr_awvalid && m_wr_awready) begin
      if (m_wr_awlen != 0) fail("burst longer than one beat");
      aw_q.push_back('{addr: m_wr_awaddr, id: m_wr_awid, need_seen: entry_bs});
    end
    if (latency_probe && latency_valid_cycle < 0 && s_ntf_valid[CW_NTF_SRC_CMP])
      latency_valid_cycle = cycle;
    if (latency_probe && m_wr_awvalid && awvalid_first < 0) awvalid_first = cycle;
    if (m_wr_wvalid && m_wr_wready) begin
      if (!m_wr_wlast) fail("W without WLAST");
      w_q.push_back('{data: m_wr_wdata, strb: m_wr_wstrb});
    end
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      check_write(aw_q.pop_front(), w_q.pop_front());
    end
    if (s_wr_bvalid && s_wr_bid == CW_NTF_SUB_ENTRY) entry_bs++;
    m_wr_awready <= ($urandom_range(99) < aw_ready_rate);
    m_wr_wready  <= ($urandom_range(99) < w_ready_rate);

    // Teardown view: no accepted operation of td_ctx may be in flight
    if (rst_n && td_idle) begin
      if (cycle - last_accept[td_ctx] <= 2) begin
        fail($sformatf("td_idle with context %0d accepted at %0d", td_ctx, last_accept[td_ctx]));
      end
      if (open_writes[td_ctx] != 0) begin
        fail($sformatf("td_idle with %0d writes of context %0d open", open_writes[td_ctx], td_ctx));
      end
      if (recb_pending[td_ctx] != 0) begin
        fail($sformatf("td_idle with a record B of context %0d not reported", td_ctx));
      end
    end
    if (td_random && ctx_list.size() > 0 && $urandom_range(99) < 3) td_ctx <= pick_ctx();

    // New requests from the sources
    for (int s = 0; s < SRCS; s++) begin
      if (!s_ntf_valid[s] || s_ntf_ready[s] || !rst_n) begin
        if (directed_q[s].size() > 0) begin
          req_t r;
          r = directed_q[s].pop_front();
          s_ntf_valid[s] <= 1'b1;
          s_ntf_ctx[s*CW_CTX_W+:CW_CTX_W] <= r.ctx;
          s_ntf_irq[s] <= r.irq;
          s_ntf_entry[s*CW_NE_W+:CW_NE_W] <= r.entry;
          if (s == CW_NTF_SRC_CMP) begin
            s_cmp_rec <= r.rec;
            s_cmp_rec_addr <= r.rec ? r.rec_addr : random_slot();
          end
        end else if (sources_on && $urandom_range(99) < ntf_rate) begin
          bit rec;
          rec = (s == CW_NTF_SRC_CMP) && ($urandom_range(99) < rec_rate);
          s_ntf_valid[s] <= 1'b1;
          s_ntf_ctx[s*CW_CTX_W+:CW_CTX_W] <= pick_ctx();
          s_ntf_irq[s] <= ($urandom_range(99) < irq_rate);
          s_ntf_entry[s*CW_NE_W+:CW_NE_W] <= rec ? random_record() : random_entry();
          if (s == CW_NTF_SRC_CMP) begin
            s_cmp_rec <= rec;
            s_cmp_rec_addr <= random_slot();
          end
        end else begin
          s_ntf_valid[s] <= 1'b0;
        end
      end
    end

    // Random register operations
    if (rop_period != 0 && $urandom_range(rop_period - 1) == 0 && rop_q.size() < 4) begin
      int c;
      int index;
      c = pick_ctx();
      index = $urandom_range(7);
      if (read_follow || $urandom_range(1) == 0) begin
        rop_q.push_back('{write: 1, ctx: c, index: CW_ROP_RING_READ,
                        wdata: ring[c].widx - $urandom_range(1), wstrb: 4'hf, hand: -1});
      end else if ($urandom_range(1) == 0) begin
        rop_read(c, index);
      end else if (index == CW_ROP_IRQ_MOD && !random_mod_writes) begin
        rop_read(c, index);
      end else begin
        rop_q.push_back('{write: 1, ctx: c, index: index, wdata: $urandom,
                        wstrb: 4'($urandom_range(15)), hand: -1});
      end
    end
    if (!s_rop_valid || s_rop_ready) begin
      if (rop_q.size() > 0 && rop_wait < rop_outstanding_max) begin
        rop_t r;
        r = rop_q.pop_front();
        s_rop_valid <= 1'b1;
        rop_valid_since = cycle + 1;
        hand_driven.push_back(r.hand);
        s_rop_write <= r.write;
        s_rop_ctx   <= r.ctx;
        s_rop_index <= r.index;
        s_rop_wdata <= r.wdata;
        s_rop_wstrb <= r.wstrb;
      end else begin
        s_rop_valid <= 1'b0;
      end
    end

    // Holdoff deadlines missed by far
    for (int i = 0; i < ctx_list.size(); i++) begin
      int c;
      c = ctx_list[i];
      if (late_check && ring[c].armed && cycle == ring[c].due_hi + LATE_SLACK) begin
        fail($sformatf("holdoff MSI of context %0d not issued by %0d", c, cycle));
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) drive_cycle();
  end

  task automatic idle_inputs();
    s_ntf_valid  = '0;
    s_ntf_ctx    = '0;
    s_ntf_irq    = '0;
    s_ntf_entry  = '0;
    s_cmp_rec    = 1'b0;
    s_cmp_rec_addr = '0;
    s_rop_valid  = 1'b0;
    s_rop_write  = 1'b0;
    s_rop_ctx    = '0;
    s_rop_index  = '0;
    s_rop_wdata  = '0;
    s_rop_wstrb  = '0;
    m_wr_awready = 1'b0;
    m_wr_wready  = 1'b0;
    s_wr_bvalid  = 1'b0;
    s_wr_bid     = '0;
    s_wr_bresp   = '0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit forced_any();
    foreach (ctx_list[i]) if (ring[ctx_list[i]].force_msi) return 1;
    return 0;
  endfunction

  function automatic bit armed_any();
    foreach (ctx_list[i]) if (ring[ctx_list[i]].armed) return 1;
    return 0;
  endfunction

  // Wait until every operation has been answered and written
  task automatic drain(input int limit);
    int waited;
    bit sources_were_on;
    int rop_period_was;
    sources_were_on = sources_on;
    rop_period_was = rop_period;
    sources_on = 0;
    rop_period = 0;
    waited = 0;
    while ((rop_q.size() > 0 || rop_wait > 0 || s_ntf_valid != 0 || s_rop_valid ||
            entry_exp.size() > 0 || msi_exp.size() > 0 || b_q.size() > 0 || aw_q.size() > 0 ||
            fail_q.size() > 0 || recb_exp.size() > 0 || armed_any() || forced_any()) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("drain timed out");
    sources_on = sources_were_on;
    rop_period = rop_period_was;
  endtask

  // Program a ring through register operations
  task automatic setup_ring(input int c, input logic [47:0] base, input int size,
                            input logic [31:0] mod, input logic [31:0] msi);
    rop_write(c, CW_ROP_RING_BASE_LO, base[31:0]);
    rop_write(c, CW_ROP_RING_BASE_HI, {16'b0, base[47:32]});
    rop_write(c, CW_ROP_RING_SIZE, size);
    rop_write(c, CW_ROP_IRQ_MOD, mod);
    rop_write(c, CW_ROP_MSI_DATA, msi);
  endtask

  task automatic setup_pool(input int count, input int size_max, input int thr_max,
                            input int hold_max);
    ctx_list.delete();
    while (ctx_list.size() < count) begin
      logic [CW_CTX_W-1:0] c;
      bit dup;
      c   = $urandom_range(CW_NUM_CTX - 1);
      dup = 0;
      foreach (ctx_list[i]) if (ctx_list[i] == c) dup = 1;
      if (!dup) ctx_list.push_back(c);
    end
    foreach (ctx_list[i]) begin
      setup_ring(ctx_list[i], {$urandom_range(65535), $urandom} & 48'hffff_ffff_fff0,
                 $urandom_range(size_max, size_min), {
                 16'($urandom_range(hold_max)), 16'($urandom_range(thr_max))}, $urandom);
    end
    drain(2000);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    entry_exp.delete();
    msi_exp.delete();
    rop_exp.delete();
    rop_accept_cycle.delete();
    hand_driven.delete();
    hand_exp.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    rop_q.delete();
    foreach (directed_q[s]) directed_q[s].delete();
    rop_wait = 0;
    scan_pending_ctx = -1;
    fail_q.delete();
    recb_exp.delete();
    ring_clear();
    wait_cycles(5);
    // Drops still in the pipeline at reset are lost with it
    drops_expected = drops_seen;
    entries_expected = 0;
    entry_bs = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_latency();
    ctx_list = '{8'd7};
    setup_ring(7, 48'h1000, 4, 32'h0, 32'h1234);
    drain(500);
    wait_cycles(10);
    for (int n = 0; n < 8; n++) begin
      awvalid_first = -1;
      latency_valid_cycle = -1;
      latency_probe = 1;
      directed_q[CW_NTF_SRC_CMP].push_back('{ctx: 7, irq: 0, entry: random_entry(), rec: 0, rec_addr: '0});
      wait_cycles(30);
      $display("request valid to m_wr_awvalid: %0d cycles", awvalid_first - latency_valid_cycle);
      if (awvalid_first < 0 || awvalid_first - latency_valid_cycle != 1) begin
        fail($sformatf(
             "entry AWVALID %0d cycles after the request, limit 1",
             awvalid_first - latency_valid_cycle
             ));
      end
      latency_probe = 0;
    end
    latency_probe = 0;
  endtask

  task automatic test_rate();
    longint start_accepted;
    longint start_written;
    longint start_cycle;
    size_min = 10;
    setup_pool(16, 12, 0, 0);
    ntf_rate   = 100;
    irq_rate   = 0;
    sources_on = 1;
    wait_cycles(100);
    start_accepted = accepted;
    start_written = entries_written;
    start_cycle = cycle;
    wait_cycles(2000);
    sources_on = 0;
    $display("accepted %0.3f requests per cycle, wrote %0.3f entries per cycle",
             real'(accepted - start_accepted) / real'(cycle - start_cycle),
             real'(entries_written - start_written) / real'(cycle - start_cycle));
    if (accepted - start_accepted < cycle - start_cycle - 2) begin
      fail("engine took fewer than one request per cycle");
    end
    if (entries_written - start_written < cycle - start_cycle - 8) begin
      fail("engine wrote fewer than one entry per cycle");
    end
    drain(5000);
  endtask

  // Send one entry with the given B outcomes and count the MSIs it leads to
  task automatic failed_step(input string what, input bit irq, input bit plan[$],
                             input int msis_expected);
    longint msis_before;
    msis_before = msis_written;
    b_fail_plan = plan;
    directed_q[CW_NTF_SRC_CMP].push_back('{ctx: 5, irq: irq, entry: random_entry(), rec: 0, rec_addr: '0});
    wait_cycles(5);
    drain(2000);
    wait_cycles(20);
    $display("[%0d] %s: %0d MSI", cycle, what, msis_written - msis_before);
    if (msis_written - msis_before != msis_expected) begin
      fail($sformatf("%s: %0d MSIs, expected %0d", what, msis_written - msis_before, msis_expected
           ));
    end
    if (b_fail_plan.size() != 0)
      fail($sformatf("%s: %0d planned B left", what, b_fail_plan.size()));
  endtask

  // Failed entry and MSI writes on a ring without moderation
  task automatic test_failed_writes();
    b_error_rate = 0;
    ctx_list = '{8'd5};
    setup_ring(5, 48'h2000, 4, 32'h0, 32'h5555);
    drain(500);
    failed_step("entry without interrupt, answered OKAY", 0, '{0}, 0);
    failed_step("entry without interrupt, failed", 0, '{1, 0}, 1);
    failed_step("entry with interrupt, failed, MSI failed", 1, '{1, 1}, 1);
    failed_step("next entry, MSI failed again", 0, '{0, 1}, 1);
    failed_step("next entry, MSI answered OKAY", 0, '{0, 0}, 1);
    failed_step("next entry, nothing owed", 0, '{0}, 0);
    if (!ring[5].write_err) fail("write-error flag clear after failed writes");
    rop_read(5, CW_ROP_RING_STATUS);
    rop_write(5, CW_ROP_RING_STATUS, 32'h2);
    rop_read(5, CW_ROP_RING_STATUS);
    drain(500);
    if (ring[5].write_err) fail("write-error flag set after its clear");
    if (write_errors != 4) fail($sformatf("%0d write errors, expected 4", write_errors));
  endtask

  // Receive records
  task automatic send_entry(input int c, input bit irq);
    directed_q[CW_NTF_SRC_CMP].push_back('{ctx: c, irq: irq, entry: random_entry(), rec: 0,
                                         rec_addr: '0});
  endtask

  task automatic send_record(input int c, input bit irq);
    directed_q[CW_NTF_SRC_CMP].push_back('{ctx: c, irq: irq, entry: random_record(), rec: 1,
                                         rec_addr: random_slot()});
  endtask

  task automatic expect_count(input string what, input longint seen, input longint want);
    $display("[%0d] %s: %0d, expected %0d", cycle, what, seen, want);
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", what, seen, want));
  endtask

  task automatic settle();
    wait_cycles(5);
    drain(3000);
    wait_cycles(20);
  endtask

  task automatic test_rec_latency();
    ctx_list = '{8'd7};
    setup_ring(7, 48'h1000, 4, 32'h0, 32'h1234);
    drain(500);
    wait_cycles(10);
    for (int n = 0; n < 8; n++) begin
      awvalid_first = -1;
      latency_valid_cycle = -1;
      latency_probe = 1;
      send_record(7, 0);
      wait_cycles(30);
      $display("record request valid to m_wr_awvalid: %0d cycles",
               awvalid_first - latency_valid_cycle);
      if (awvalid_first < 0 || awvalid_first - latency_valid_cycle != 1) begin
        fail($sformatf(
             "record AWVALID %0d cycles after the request, limit 1",
             awvalid_first - latency_valid_cycle
             ));
      end
      latency_probe = 0;
    end
    expect_count("records written", records_written, 8);
    expect_count("record B reports", recb_reports, 8);
  endtask

  // Records and entries interleaved on one four-entry ring, threshold 3
  task automatic test_rec_mix();
    b_error_rate = 0;
    ctx_list = '{8'd9};
    setup_ring(9, 48'h0003_0000_4000, 2, 32'h0000_0003, 32'h9999);
    drain(500);
    for (int n = 0; n < 5; n++) begin
      send_entry(9, 1);
      send_record(9, 1);
    end
    settle();

    // Count by hand: four entries fit, the fifth is dropped and not counted,
    // so nine writes are counted and make three MSIs.
    expect_count("entries and records written", entries_written, 9);
    expect_count("records written", records_written, 5);
    expect_count("record B reports", recb_reports, 5);
    expect_count("entries dropped", drops_seen, 1);
    expect_count("MSIs", msis_written, 3);
    expect_read(9, CW_ROP_RING_WRITE, 32'd4);
    expect_read(9, CW_ROP_RING_STATUS, 32'd1);
    drain(500);

    // Free the ring and mix again from the new read index
    rop_write(9, CW_ROP_RING_READ, 32'd4);
    rop_write(9, CW_ROP_RING_STATUS, 32'd1);
    for (int n = 0; n < 3; n++) begin
      send_record(9, 1);
      send_record(9, 0);
      send_entry(9, 0);
    end
    settle();
    expect_count("entries and records written", entries_written, 18);
    expect_count("records written", records_written, 11);
    expect_count("MSIs", msis_written, 4);
    expect_read(9, CW_ROP_RING_WRITE, 32'd7);
    expect_read(9, CW_ROP_RING_STATUS, 32'd0);
    drain(500);
  endtask

  // Records to a full one-entry ring are all written
  task automatic test_rec_full();
    b_error_rate = 0;
    ctx_list = '{8'd3};
    setup_ring(3, 48'h0000_0008_0000, 0, 32'h0, 32'h3333);
    drain(500);
    send_entry(3, 0);
    for (int n = 0; n < 4; n++) begin
      send_record(3, 0);
      send_record(3, 0);
      send_entry(3, 0);
    end
    settle();
    expect_count("entries and records written", entries_written, 9);
    expect_count("records written", records_written, 8);
    expect_count("record B reports", recb_reports, 8);
    expect_count("entries dropped", drops_seen, 4);
    expect_read(3, CW_ROP_RING_WRITE, 32'd1);
    expect_read(3, CW_ROP_RING_STATUS, 32'd1);
    drain(500);
  endtask

  // Send one record with the given B outcomes and count the MSIs it leads to
  task automatic failed_record(input string what, input bit irq, input bit plan[$],
                               input int msis_expected);
    longint msis_before;
    msis_before = msis_written;
    b_fail_plan = plan;
    send_record(5, irq);
    settle();
    expect_count({what, ", MSIs"}, msis_written - msis_before, msis_expected);
    if (b_fail_plan.size() != 0)
      fail($sformatf("%s: %0d planned B left", what, b_fail_plan.size()));
  endtask

  // Failed record writes on a ring without moderation
  task automatic test_rec_error();
    b_error_rate = 0;
    ctx_list = '{8'd5};
    setup_ring(5, 48'h2000, 4, 32'h0, 32'h5555);
    drain(500);
    failed_record("record without interrupt, answered OKAY", 0, '{0}, 0);
    failed_record("record without interrupt, failed", 0, '{1, 0}, 1);
    expect_read(5, CW_ROP_RING_STATUS, 32'd2);
    failed_record("record with interrupt, failed, MSI failed", 1, '{1, 1}, 1);
    failed_record("next record, MSI answered OKAY", 0, '{0, 0}, 1);
    failed_record("next record, nothing owed", 0, '{0}, 0);
    expect_count("write errors", write_errors, 3);
    expect_count("record B reports", recb_reports, 5);
    expect_read(5, CW_ROP_RING_WRITE, 32'd0);
    rop_write(5, CW_ROP_RING_STATUS, 32'h2);
    expect_read(5, CW_ROP_RING_STATUS, 32'd0);
    drain(500);
  endtask

  // Count and holdoff moderation fed by records, threshold 4, holdoff 2 units
  task automatic test_rec_irq();
    longint start;
    b_error_rate = 0;
    ctx_list = '{8'd4};
    setup_ring(4, 48'h0000_0100_0000, 3, 32'h0002_0004, 32'h4444);
    drain(500);

    for (int n = 0; n < 3; n++) send_record(4, 1);
    start = cycle;
    wait_cycles(5);
    drain(3000);
    expect_count("holdoff MSIs after three records", holdoff_msis, 1);
    $display("[%0d] holdoff MSI decided by %0d cycles after the first record", cycle,
             cycle - start);

    for (int n = 0; n < 4; n++) send_record(4, 1);
    settle();
    expect_count("MSIs after four more records", msis_written, 2);

    send_record(4, 0);
    send_record(4, 0);
    settle();
    expect_count("MSIs after two records without interrupt", msis_written, 2);

    send_entry(4, 1);
    send_record(4, 1);
    send_entry(4, 1);
    send_record(4, 1);
    settle();
    expect_count("MSIs after two entries and two records", msis_written, 3);
    expect_count("holdoff MSIs", holdoff_msis, 1);
    expect_read(4, CW_ROP_RING_WRITE, 32'd2);
    drain(500);
  endtask

  task automatic test_random(input int cycles);
    setup_pool(ctx_pool, 4, thr_max, hold_max);
    sources_on = 1;
    wait_cycles(cycles);
    sources_on = 0;
    rop_period = 0;
    drain(20000);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    msi_addr = 48'h0000_fee0_0000 | 48'($urandom_range(7) * 4);
    td_ctx   = '0;
    $display("running %s seed %0d", test_name, seed);
    do_reset();

    case (test_name)
      "latency": begin
        b_error_rate = 0;
        test_latency();
      end
      "rate": begin
        b_error_rate = 0;
        test_rate();
      end
      "failed_writes": test_failed_writes();
      "rec_latency": begin
        b_error_rate = 0;
        test_rec_latency();
      end
      "rec_mix": test_rec_mix();
      "rec_full": test_rec_full();
      "rec_error": test_rec_error();
      "rec_irq": test_rec_irq();
      "rec_random": begin
        // Records from the completer source among entries, with failed writes
        rec_rate = 50;
        b_error_rate = 10;
        ctx_pool = 6;
        ntf_rate = 20;
        irq_rate = 60;
        rop_period = 4;
        read_follow = 0;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        test_random(20000);
        if (records_written == 0) fail("no record was written");
      end
      "rec_busy": begin
        // Records while every source stays busy on small rings that overflow
        rec_rate = 70;
        b_error_rate = 5;
        ctx_pool = 8;
        split_pool = 1;
        size_min = 0;
        thr_max = 3;
        ntf_rate = 100;
        irq_rate = 40;
        rop_period = 6;
        aw_ready_rate = 50;
        w_ready_rate = 60;
        b_lat_max = 60;
        test_random(20000);
        if (drops_seen == 0) fail("no entry was dropped");
      end
      "write_error": begin
        // Many failed writes over every moderation setting
        b_error_rate = 30;
        ctx_pool = 8;
        ntf_rate = 20;
        irq_rate = 50;
        rop_period = 4;
        read_follow = 0;
        test_random(20000);
        if (write_errors == 0) fail("no write error was reported");
        if (forced_msis == 0) fail("no MSI after a failed entry came from the scanner");
      end
      "random": begin
        ntf_rate = 10;
        rop_period = 5;
        rop_outstanding_max = 2;
        aw_ready_rate = 80;
        w_ready_rate = 80;
        test_random(30000);
      end
      "backpressure": begin
        ntf_rate = 20;
        rop_period = 6;
        aw_ready_rate = 30;
        w_ready_rate = 40;
        b_lat_max = 200;
        test_random(30000);
      end
      "read_index": begin
        // Software read-index writes every few cycles into busy rings
        ctx_pool = 2;
        ntf_rate = 15;
        rop_period = 3;
        read_follow = 1;
        test_random(30000);
      end
      "holdoff": begin
        ctx_pool = 6;
        ntf_rate = 3;
        irq_rate = 100;
        rop_period = 8;
        read_follow = 1;
        test_random(40000);
      end
      "holdoff_busy": begin
        // Sources never idle, so the scanner lives on its forced slots
        ctx_pool = 8;
        split_pool = 1;
        size_min = 8;
        thr_max = 0;
        ntf_rate = 100;
        irq_rate = 30;
        rop_period = 4;
        read_follow = 1;
        test_random(20000);
      end
      "write_error_busy": begin
        // Failed writes while the sources never idle, so owed MSIs wait for
        // the scanner's forced slots or a passing notification
        b_error_rate = 20;
        ctx_pool = 8;
        split_pool = 1;
        size_min = 8;
        thr_max = 0;
        ntf_rate = 100;
        irq_rate = 30;
        rop_period = 4;
        read_follow = 1;
        test_random(20000);
        if (forced_msis == 0) fail("no MSI after a failed entry came from the scanner");
      end
      "holdoff_many": begin
        // Many armed contexts at once, spread over the scanner's groups
        ctx_pool = 64;
        size_min = 6;
        thr_max = 0;
        hold_max = 2;
        ntf_rate = 40;
        irq_rate = 100;
        rop_period = 2;
        read_follow = 1;
        test_random(20000);
      end
      "stall": begin
        // Register operations keep their answer time while writes are held.
        // A held engine cannot issue holdoff MSIs, so their time is not checked.
        late_check = 0;
        setup_pool(4, 4, 6, 3);
        ntf_rate = 30;
        rop_period = 4;
        aw_ready_rate = 0;
        sources_on = 1;
        wait_cycles(3000);
        aw_ready_rate = 100;
        wait_cycles(3000);
      end
      "reset": begin
        ntf_rate   = 60;
        rop_period = 10;
        test_random(3000);
        sources_on = 1;
        ntf_rate   = 60;
        wait_cycles(500);
        do_reset();
        // Every context reads zero after reset, those used before it too
        foreach (ctx_list[k]) begin
          for (int i = 0; i < 8; i++) rop_read(ctx_list[k], i);
        end
        for (int c = 0; c < CW_NUM_CTX; c += 17) begin
          for (int i = 0; i < 8; i++) rop_read(c, i);
        end
        drain(5000);
        ctx_pool = 4;
        test_random(3000);
      end
      default: fail({"unknown test ", test_name});
    endcase

    sources_on = 0;
    rop_period = 0;
    drain(20000);
    wait_cycles(50);

    // Final checks
    if (entry_exp.size() != 0) fail($sformatf("%0d entries never written", entry_exp.size()));
    if (msi_exp.size() != 0) fail($sformatf("%0d MSIs never written", msi_exp.size()));
    if (drops_seen != drops_expected) begin
      fail($sformatf("overflow pulses %0d, expected %0d", drops_seen, drops_expected));
    end
    td_random = 0;
    foreach (ctx_list[i]) begin
      td_ctx <= ctx_list[i];
      wait_cycles(4);
      if (!td_idle) fail($sformatf("td_idle low for idle context %0d", ctx_list[i]));
    end
    $display("entries %0d, MSIs %0d (holdoff %0d), drops %0d, accepted %0d", entries_written,
             msis_written, holdoff_msis, drops_seen, accepted);
    $display("write errors %0d, MSIs after a failed entry by scanner %0d", write_errors,
             forced_msis);
    $display("records %0d of %0d, record B reports %0d", records_written, records_expected,
             recb_reports);
    if (records_written != records_expected || recb_reports != records_written) begin
      fail("records not all written and reported");
    end
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
