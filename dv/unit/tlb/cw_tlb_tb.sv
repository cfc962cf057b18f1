// Translation unit testbench

module cw_tlb_tb;
  import cw_tlb_tb_pkg::*;
  import cw_tlb_ref_pkg::*;

  localparam int Clients = CW_TLB_CLIENTS;
  localparam longint WatchdogCycles = 5000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = ~clk;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Design under test
  logic [CW_ADDR_W-1:0] tt_base;
  logic [CW_TT_SIZE_W-1:0] tt_size;
  wire [Clients-1:0] s_lk_valid;
  wire [Clients-1:0] s_lk_ready;
  wire [Clients*CW_PAGE_NUM_W-1:0] s_lk_page;
  wire [Clients*CW_CTX_W-1:0] s_lk_ctx;
  wire [Clients-1:0] s_lk_read;
  wire [Clients-1:0] s_lk_write;
  wire [Clients-1:0] m_res_valid;
  wire [Clients-1:0] m_res_ready;
  wire [Clients*CW_FRAME_W-1:0] m_res_frame;
  wire [Clients-1:0] m_res_fault;
  wire [Clients-1:0] m_res_epoch;
  wire [Clients-1:0] s_rel_valid;
  wire [Clients-1:0] s_rel_epoch;
  wire m_rd_valid;
  wire m_rd_ready;
  wire [CW_ADDR_W-1:0] m_rd_addr;
  wire [CW_AXI_LEN_W-1:0] m_rd_len;
  wire [CW_RD_TAG_W-1:0] m_rd_tag;
  wire s_rd_valid;
  wire [CW_BEAT_W-1:0] s_rd_data;
  wire [1:0] s_rd_resp;
  wire s_rd_last;
  wire [CW_RD_TAG_W-1:0] s_rd_tag;
  logic s_inv_valid;
  logic [CW_INV_KIND_W-1:0] s_inv_kind;
  logic [CW_CTX_W-1:0] s_inv_ctx;
  logic [CW_PAGE_NUM_W-1:0] s_inv_page;
  wire inv_busy;
  wire inv_done;

  cw_tlb dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_base    (tt_base),
      .tt_size    (tt_size),
      .s_lk_valid (s_lk_valid),
      .s_lk_ready (s_lk_ready),
      .s_lk_page  (s_lk_page),
      .s_lk_ctx   (s_lk_ctx),
      .s_lk_read  (s_lk_read),
      .s_lk_write (s_lk_write),
      .m_res_valid(m_res_valid),
      .m_res_ready(m_res_ready),
      .m_res_frame(m_res_frame),
      .m_res_fault(m_res_fault),
      .m_res_epoch(m_res_epoch),
      .s_rel_valid(s_rel_valid),
      .s_rel_epoch(s_rel_epoch),
      .m_rd_valid (m_rd_valid),
      .m_rd_ready (m_rd_ready),
      .m_rd_addr  (m_rd_addr),
      .m_rd_len   (m_rd_len),
      .m_rd_tag   (m_rd_tag),
      .s_rd_valid (s_rd_valid),
      .s_rd_data  (s_rd_data),
      .s_rd_resp  (s_rd_resp),
      .s_rd_last  (s_rd_last),
      .s_rd_tag   (s_rd_tag),
      .s_inv_valid(s_inv_valid),
      .s_inv_kind (s_inv_kind),
      .s_inv_ctx  (s_inv_ctx),
      .s_inv_page (s_inv_page),
      .inv_busy   (inv_busy),
      .inv_done   (inv_done)
  );

  for (genvar i = 0; i < Clients; i++) begin : gen_client
    cw_tlb_client #(
        .Index(i)
    ) client (
        .clk      (clk),
        .rst_n    (rst_n),
        .lk_valid (s_lk_valid[i]),
        .lk_ready (s_lk_ready[i]),
        .lk_page  (s_lk_page[i*CW_PAGE_NUM_W+:CW_PAGE_NUM_W]),
        .lk_ctx   (s_lk_ctx[i*CW_CTX_W+:CW_CTX_W]),
        .lk_read  (s_lk_read[i]),
        .lk_write (s_lk_write[i]),
        .res_valid(m_res_valid[i]),
        .res_ready(m_res_ready[i]),
        .res_frame(m_res_frame[i*CW_FRAME_W+:CW_FRAME_W]),
        .res_fault(m_res_fault[i]),
        .res_epoch(m_res_epoch[i]),
        .rel_valid(s_rel_valid[i]),
        .rel_epoch(s_rel_epoch[i])
    );
  end

  cw_tlb_mem memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (m_rd_valid),
      .rd_ready  (m_rd_ready),
      .rd_addr   (m_rd_addr),
      .rd_len    (m_rd_len),
      .rd_tag    (m_rd_tag),
      .beat_valid(s_rd_valid),
      .beat_data (s_rd_data),
      .beat_resp (s_rd_resp),
      .beat_last (s_rd_last),
      .beat_tag  (s_rd_tag)
  );

  // Invalidation state
  invalidation_t inv_requests[$];
  invalidation_t running;
  bit inv_running = 0;
  longint done_cycle = -1;
  longint inv_commands = 0;
  longint inv_completed = 0;
  longint inv_longest = 0;
  int inv_reset_edges = 0;
  bit inv_reset_flagged = 0;

  string test_name = "random";
  int unsigned seed = 1;
  bit traffic_on = 0;
  bit software_on = 0;
  page_t pool[$];
  page_t used_beats[longint unsigned];

  // Check an invalidation at the cycle it completes
  function automatic void complete_invalidation();
    int old_epoch;
    old_epoch = known_epoch;
    model.complete(running);
    for (int c = 0; c < Clients; c++) begin
      foreach (held[c][i]) begin
        record_t h;
        string   allowed;
        h = held[c][i];
        if (h.released >= 0 && h.released <= cycle_count) continue;
        if (h.accepted < running.command_cycle)
          report_error($sformatf(
                       "inv_done (command at %0d) while client %0d holds page 0x%09h accepted at %0d",
                       running.command_cycle,
                       c,
                       h.lookup.page,
                       h.accepted
                       ));
        else if (old_epoch >= 0 && int'(h.epoch) == old_epoch)
          report_error($sformatf(
                       "inv_done while client %0d holds page 0x%09h charged to the old epoch %0d",
                       c,
                       h.lookup.page,
                       old_epoch
                       ));
        else if (!model.acceptable(h.lookup, h.accepted, h.fault, h.frame, allowed))
          report_error(
              $sformatf(
              "inv_done while client %0d holds removed translation of page 0x%09h", c, h.lookup.page
              ));
      end
      foreach (outstanding[c][i]) begin
        if (outstanding[c][i].accepted < running.command_cycle)
          report_error($sformatf(
                       "inv_done (command at %0d) before client %0d lookup of page 0x%09h accepted at %0d was answered",
                       running.command_cycle,
                       c,
                       outstanding[c][i].lookup.page,
                       outstanding[c][i].accepted
                       ));
      end
    end
    if (known_epoch >= 0) known_epoch = 1 - known_epoch;
    if (cycle_count - running.command_cycle > inv_longest)
      inv_longest = cycle_count - running.command_cycle;
    inv_running = 0;
    inv_in_progress = 0;
    done_cycle = cycle_count;
    inv_completed++;
  endfunction

  // Invalidation driver and monitor
  always @(posedge clk) begin
    inv_reset_edges = rst_n ? 0 : inv_reset_edges + 1;
    if (!rst_n) begin
      s_inv_valid <= 1'b0;
      inv_running = 0;
      inv_in_progress = 0;
      known_epoch = -1;
      if (inv_reset_edges > 1 && inv_done !== 1'b0 && !inv_reset_flagged) begin
        report_error("inv_done during reset");
        inv_reset_flagged = 1;
      end
    end else begin
      inv_reset_flagged = 0;

      // Check busy covers the whole invalidation
      if (inv_running && cycle_count > running.command_cycle && !inv_done && inv_busy !== 1'b1)
        report_error($sformatf(
                     "inv_busy low before inv_done (command at %0d)", running.command_cycle));
      if (!inv_running && cycle_count != done_cycle && inv_busy !== 1'b0)
        report_error("inv_busy high with no invalidation running");

      // Complete the running invalidation
      if (inv_done === 1'b1) begin
        last_progress = cycle_count;
        if (!inv_running || cycle_count <= running.command_cycle)
          report_error("inv_done with no invalidation running");
        else complete_invalidation();
      end else if (inv_done !== 1'b0) report_error("inv_done unknown");

      // Send the next command while the unit is idle
      s_inv_valid <= 1'b0;
      s_inv_kind  <= CW_INV_KIND_W'($urandom);
      s_inv_ctx   <= ctx_t'($urandom);
      s_inv_page  <= page_t'({$urandom, $urandom});
      if (!inv_running && inv_busy === 1'b0 && cycle_count != done_cycle
          && inv_requests.size() != 0 && inv_requests[0].at_cycle <= cycle_count + 1) begin
        running = inv_requests.pop_front();
        model.command(running, cycle_count + 1);
        last_command_cycle = cycle_count + 1;
        resident_from.delete();
        s_inv_valid <= 1'b1;
        s_inv_kind  <= running.kind;
        s_inv_ctx   <= running.ctx;
        s_inv_page  <= running.page;
        inv_running = 1;
        inv_in_progress = 1;
        inv_commands++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && !(results_idle() && !inv_running && inv_requests.size() == 0)
        && cycle_count - last_progress > WatchdogCycles) begin
      report_error($sformatf(
                   "watchdog: no progress for %0d cycles, %0d walk reads outstanding, inv_busy %b",
                   WatchdogCycles,
                   reads_outstanding,
                   inv_busy
                   ));
      for (int c = 0; c < Clients; c++) begin
        $display("  client %0d: %0d queued, offering %0d, %0d outstanding, %0d held", c,
                 lookup_queue[c].size(), offering[c], outstanding[c].size(), held[c].size());
      end
      finish_test();
    end
  end

  // Helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_results();
    do @(posedge clk); while (!(results_idle() && reads_outstanding == 0));
    wait_cycles(2);
  endtask

  task automatic wait_quiet();
    do
      @(posedge clk);
    while (!(clients_idle() && reads_outstanding == 0 && !inv_running && inv_requests.size() == 0));
    wait_cycles(4);
  endtask

  task automatic wait_inv_idle();
    do @(posedge clk); while (inv_running || inv_requests.size() != 0);
    wait_cycles(2);
  endtask

  task automatic configure_memory(input int latency, input int jitter, input int ready,
                                  input int gap, input bit reorder);
    mem_latency = latency;
    mem_jitter = jitter;
    mem_ready_percent = ready;
    mem_gap_percent = gap;
    mem_reorder = reorder;
  endtask

  task automatic configure_clients(input int ready, input int gap, input int hold_low,
                                   input int hold_high);
    for (int c = 0; c < Clients; c++) begin
      res_ready_percent[c] = ready;
      lookup_gap_percent[c] = gap;
      hold_min[c] = hold_low;
      hold_max[c] = hold_high;
    end
  endtask

  function automatic ctx_t owner(input page_t page);
    entry_t e;
    e = model.entry(page);
    return e[CW_TTE_OWNER_LSB+:CW_CTX_W];
  endfunction

  // Return an in-range page in a given set whose table beat no other page of the test uses
  function automatic page_t fresh_page(input int set);
    page_t page;
    longint unsigned beat_index;
    do begin
      page = page_t'({$urandom, $urandom}) % page_t'(model.size);
      if (set >= 0) page[CW_TLB_SET_W-1:0] = CW_TLB_SET_W'(set);
      if (!model.in_range(page)) page[CW_TLB_SET_W+:4] = '0;
      beat_index = model.beat_of(page);
    end while (!model.in_range(
        page
    ) || used_beats.exists(
        beat_index
    ) || used_beats.exists(
        beat_index + 1
    ) || used_beats.exists(
        beat_index - 1
    ));
    used_beats[beat_index] = page;
    return page;
  endfunction

  function automatic entry_t good_entry(input ctx_t ctx);
    entry_t e;
    e = {$urandom, $urandom};
    e[CW_TTE_VALID_BIT] = 1'b1;
    e[CW_TTE_READ_BIT] = 1'b1;
    e[CW_TTE_WRITE_BIT] = 1'b1;
    e[CW_TTE_OWNER_LSB+:CW_CTX_W] = ctx;
    return e;
  endfunction

  // Return a fresh page that translates for its owner
  function automatic page_t good_page(input int set);
    page_t page;
    page = fresh_page(set);
    model.preset(page, good_entry(model.owners[0]));
    return page;
  endfunction

  // Replace an entry with a new frame, keeping the owner
  function automatic void move_frame(input page_t page);
    entry_t e;
    e = model.entry(page);
    e[CW_TTE_FRAME_LSB+:CW_FRAME_W] = frame_t'({$urandom, $urandom});
    model.write(page, e);
  endfunction

  task automatic lookup(input int client, input page_t page, input ctx_t ctx, input bit read,
                        input bit write, input int hold = -1, input bit expect_hit = 0,
                        input longint offer_at = 0);
    lookup_t l;
    l = make_lookup(page, ctx, read, write);
    l.hold = hold;
    l.expect_hit = expect_hit;
    l.offer_at = offer_at;
    lookup_queue[client].push_back(l);
  endtask

  // Look a page up as its owner with both permissions
  task automatic lookup_owner(input int client, input page_t page, input int hold = -1,
                              input bit expect_hit = 0, input longint offer_at = 0);
    lookup(client, page, owner(page), 1'b1, 1'b0, hold, expect_hit, offer_at);
  endtask

  task automatic invalidate(input logic [CW_INV_KIND_W-1:0] kind, input ctx_t ctx,
                            input page_t page, input longint at_cycle = 0);
    invalidation_t inv;
    inv.kind = kind;
    inv.ctx = ctx;
    inv.page = page;
    inv.at_cycle = at_cycle;
    inv.changes = 0;
    inv.command_cycle = -1;
    inv_requests.push_back(inv);
  endtask

  function automatic int reads_of(input page_t page);
    longint unsigned beat_index;
    beat_index = model.beat_of(page);
    return reads_of_beat.exists(beat_index) ? reads_of_beat[beat_index] : 0;
  endfunction

  function automatic void expect_reads(input page_t page, input int count, input string label);
    if (reads_of(page) != count)
      report_error(
          $sformatf(
          "%s: %0d walk reads of page 0x%09h, expected %0d", label, reads_of(page), page, count));
  endfunction

  function automatic void expect_frame(input int client, input page_t page, input string label);
    entry_t e;
    e = model.entry(page);
    if (last_result[client].lookup.page != page || last_result[client].fault
        || last_result[client].frame != e[CW_TTE_FRAME_LSB+:CW_FRAME_W])
      report_error($sformatf(
                   "%s: client %0d page 0x%09h gave %s, expected the new frame 0x%09h",
                   label,
                   client,
                   page,
                   last_result[client].fault ? "a fault" : $sformatf(
                       "frame 0x%09h", last_result[client].frame
                   ),
                   e[CW_TTE_FRAME_LSB+:CW_FRAME_W]
                   ));
  endfunction

  task automatic reset_unit(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model.forget();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  `include "cw_tlb_cases.svh"

  task automatic finish_test();
    $display(
        "lookups %0d, results %0d (faults %0d), walk reads %0d (errors %0d, peak outstanding %0d), invalidations %0d of %0d done, longest %0d cycles",
        lookups_accepted, results_delivered, faults_delivered, reads_accepted,
        read_errors_returned, reads_peak, inv_completed, inv_commands, inv_longest);
    if (hit_checks > 0)
      $display(
          "hit latency %0d to %0d cycles over %0d checked hits",
          hit_latency_min,
          hit_latency_max,
          hit_checks
      );
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, error_count);
      $fatal(1, "test failed");
    end
  endtask

  // Test sequence
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    model = new({$urandom, $urandom});
    model.base = CW_ADDR_W'({$urandom, $urandom}) & 48'h3fff_ffff_fff8;
    model.size = random_range(32'h0010_0000, 32'h7fff_ffff);
    tt_base = model.base;
    tt_size = model.size;
    s_inv_valid = 1'b0;
    $display("[%0d] test %s, seed %0d, TT_BASE 0x%012h, TT_SIZE 0x%08h", cycle_count, test_name,
             seed, tt_base, tt_size);

    reset_unit(8);
    last_progress = cycle_count;
    run_case(test_name);
    wait_quiet();
    finish_test();
  end

endmodule
