// Notification rules seen at the pins

  localparam int RULES_OPEN_LIMIT = 508;

  // Engine writes of node 1 at the host pins, entries (0) and MSIs (1) apart
  bit ntf_rules_watch = 0;
  int ntf_rules_open[2];
  int ntf_rules_open_max[2];
  int ntf_rules_issued[2];
  bit ntf_rules_open_kind[16][$];
  int ntf_rules_entry_ctx[$];
  longint ntf_rules_entry_aw[$];
  longint unsigned ntf_rules_msi_addr[$];
  logic [31:0] ntf_rules_msi_data[$];

  function automatic bit ntf_rules_in_rings(longint unsigned addr);
    return addr >= RING_REGION && addr < RING_REGION + RING_STRIDE * CW_NUM_CTX;
  endfunction

  always @(negedge clk) begin
    if (ntf_rules_watch && rst_n[1]) begin
      // Open a write at its AW handshake
      if (g_node[1].axi_awvalid && g_node[1].axi_awready &&
          g_node[1].axi_awid[6:4] == 3'(CW_WR_CLIENT_NTF)) begin
        automatic int kind = ntf_rules_in_rings(g_node[1].axi_awaddr) ? 0 : 1;
        ntf_rules_open_kind[g_node[1].axi_awid[3:0]].push_back(kind[0]);
        ntf_rules_open[kind]++;
        ntf_rules_issued[kind]++;
        if (ntf_rules_open[kind] > ntf_rules_open_max[kind]) ntf_rules_open_max[kind] = ntf_rules_open[kind];
        if (kind == 0) begin
          ntf_rules_entry_ctx.push_back(int'((g_node[1].axi_awaddr - RING_REGION) / RING_STRIDE));
          ntf_rules_entry_aw.push_back(cycle);
        end
      end

      // Close the oldest open write of the B's ID
      if (g_node[1].axi_bvalid && g_node[1].axi_bready &&
          g_node[1].axi_bid[6:4] == 3'(CW_WR_CLIENT_NTF)) begin
        if (ntf_rules_open_kind[g_node[1].axi_bid[3:0]].size() == 0)
          tb_error($sformatf("node 1 notification B with ID %h and no open write",
                             g_node[1].axi_bid));
        else ntf_rules_open[ntf_rules_open_kind[g_node[1].axi_bid[3:0]].pop_front()]--;
      end

      // Take each MSI's address and data from its W beat
      if (g_node[1].log_valid && g_node[1].log_id[6:4] == 3'(CW_WR_CLIENT_NTF) &&
          $countones(g_node[1].log_strb) == CW_MSI_DATA_W / 8) begin
        automatic int lane = 0;
        while (!g_node[1].log_strb[lane]) lane++;
        ntf_rules_msi_addr.push_back(g_node[1].log_addr + lane);
        ntf_rules_msi_data.push_back(g_node[1].log_data[lane*8+:32]);
      end
    end
  end

  function automatic void ntf_rules_clear();
    ntf_rules_open = '{0, 0};
    ntf_rules_open_max = '{0, 0};
    ntf_rules_issued = '{0, 0};
    foreach (ntf_rules_open_kind[i]) ntf_rules_open_kind[i].delete();
    ntf_rules_entry_ctx.delete();
    ntf_rules_entry_aw.delete();
    ntf_rules_msi_addr.delete();
    ntf_rules_msi_data.delete();
  endfunction

  // Entries at the pins of one context, and the AW cycle of the last of them
  function automatic int ntf_rules_entries_of(int ctx, output longint last_aw);
    int count = 0;
    last_aw = -1;
    foreach (ntf_rules_entry_ctx[i])
      if (ntf_rules_entry_ctx[i] == ctx) begin
        count++;
        last_aw = ntf_rules_entry_aw[i];
      end
    return count;
  endfunction

  // Send entries to node 1 one at a time and compare the context's MSIs after them
  task automatic ntf_rules_entries(int ctx, int count, bit irq, int msis, string what);
    ring_entries(count, ctx, irq);
    expect_msis(1, ctx, msis, what);
  endtask

  // Wait for a context's MSI count to reach a value, returning the cycle or -1
  task automatic ntf_rules_wait_msi(int ctx, int count, longint limit, output longint seen);
    seen = -1;
    while (model.rings[1][ctx].msi_seen < count && cycle < limit) tick(4);
    if (model.rings[1][ctx].msi_seen >= count) seen = cycle;
  endtask

  // Check the MSIs written since a mark, all to one address
  function automatic void ntf_rules_msis_at(int mark, int count, longint unsigned addr, string what);
    int seen = ntf_rules_msi_addr.size() - mark;
    if (seen != count)
      tb_error($sformatf("%s: %0d MSI writes at the pins, expected %0d", what, seen, count));
    for (int i = mark; i < ntf_rules_msi_addr.size(); i++)
      if (ntf_rules_msi_addr[i] != addr)
        tb_error($sformatf("%s: MSI data %h written at %h, expected at %h", what,
                           ntf_rules_msi_data[i], ntf_rules_msi_addr[i], addr));
      else $display("[%0d] %s: MSI data %h at %h", cycle, what, ntf_rules_msi_data[i], addr);
  endfunction

  // Write MSI_ADDR at node 1 without telling the model
  task automatic ntf_rules_msi_register(longint unsigned addr);
    $display("[%0d] node 1 MSI_ADDR set to %h", cycle, addr);
    reg_write(1, reg_offset("CW_REG_MSI_ADDR_LO"), addr[31:0]);
    reg_write(1, reg_offset("CW_REG_MSI_ADDR_HI"), 32'(addr[47:32]));
  endtask

  // Move the model to a new MSI address, keeping the MSI words already written at the old one
  function automatic void ntf_rules_msi_model(longint unsigned addr);
    model.msi_addr_past[1].push_back(model.msi_addr[1]);
    model.msi_addr[1] = addr;
  endfunction

  task automatic ntf_rules_hold_b(longint unsigned lo, longint unsigned hi);
    g_node[1].u_mem.b_hold_lo = lo;
    g_node[1].u_mem.b_hold_hi = hi;
    g_node[1].u_mem.b_hold = 1;
  endtask

  task automatic ntf_rules_release_b();
    $display("[%0d] node 1 B responses released", cycle);
    g_node[1].u_mem.b_hold = 0;
  endtask

  // Wait for the B of every engine write seen at the pins
  task automatic ntf_rules_wait_closed();
    for (int i = 0; i < 20000 && ntf_rules_open[0] + ntf_rules_open[1] > 0; i++) tick(1);
  endtask

  // A lowered count threshold takes effect at the next interrupting entry. The threshold is
  // compared when an interrupting entry is written, so neither the register write nor an entry
  // without the interrupt bit sends the MSI.
  task automatic test_ntf_threshold_lowered();
    int ctx = 5;
    mem_timing(4, 10, 4, 12, 0);
    setup_ring(1, ctx, 8, 8, 0);

    // Lower the threshold below the pending count
    $display("[%0d] node 1 ctx %0d: 5 interrupting entries under threshold 8, then threshold 3",
             cycle, ctx);
    ntf_rules_entries(ctx, 5, 1, 0, "5 entries under threshold 8");
    set_irq_mod(1, ctx, 3, 0);
    expect_msis(1, ctx, 0, "threshold lowered to 3 with 5 pending");
    ntf_rules_entries(ctx, 1, 0, 0, "entry without the interrupt bit");
    ntf_rules_entries(ctx, 1, 1, 1, "next interrupting entry");

    // Lower it to a value the count has not reached
    $display("[%0d] 2 entries under threshold 8, then threshold 4", cycle);
    set_irq_mod(1, ctx, 8, 0);
    ntf_rules_entries(ctx, 2, 1, 1, "2 entries under threshold 8");
    set_irq_mod(1, ctx, 4, 0);
    expect_msis(1, ctx, 1, "threshold lowered to 4 with 2 pending");
    ntf_rules_entries(ctx, 1, 1, 1, "third entry under threshold 4");
    ntf_rules_entries(ctx, 1, 1, 2, "fourth entry under threshold 4");

    // Turn the count on over entries counted while it was off
    $display("[%0d] 3 entries with the count off, then threshold 2", cycle);
    set_irq_mod(1, ctx, 0, 0);
    ntf_rules_entries(ctx, 3, 1, 2, "3 entries with the count off");
    set_irq_mod(1, ctx, 2, 0);
    expect_msis(1, ctx, 2, "threshold 2 with 3 pending");
    ntf_rules_entries(ctx, 1, 1, 3, "next interrupting entry under threshold 2");
    ntf_rules_entries(ctx, 1, 1, 3, "first entry after the restart");
    ntf_rules_entries(ctx, 1, 1, 4, "second entry after the restart");
  endtask

  // A holdoff of 0 cancels the running timer without an MSI. The entries stay pending, the timer
  // set again does not start for them, and the count still sees them.
  task automatic test_ntf_holdoff_cancel();
    int ctx = 4;
    int holdoff = 4;
    longint period = longint'(holdoff) << CW_IRQ_UNIT_LOG2;
    longint first_aw;
    longint last_aw;
    longint seen;
    int entries_before;
    mem_timing(4, 10, 4, 12, 0);
    ntf_rules_clear();
    ntf_rules_watch = 1;
    setup_ring(1, ctx, 8, 0, holdoff);

    // Let the timer run out once, so the cancelled one would have sent an MSI
    $display("[%0d] node 1 ctx %0d: 2 interrupting entries under a holdoff of %0d cycles", cycle,
             ctx, period);
    entries_before = ntf_rules_entries_of(ctx, last_aw);
    ring_entries(2, ctx, 1);
    first_aw = ntf_rules_entry_aw[ntf_rules_entry_aw.size() - 2];
    ntf_rules_wait_msi(ctx, 1, first_aw + period + 2000, seen);
    if (seen < 0) tb_error("no holdoff MSI with the timer left running");
    else $display("[%0d] holdoff MSI %0d cycles after the first entry's AWVALID", cycle,
                  seen - first_aw);
    tick(500);

    // Cancel the timer well before its earliest deadline
    $display("[%0d] 2 entries, then the holdoff set to 0", cycle);
    ring_entries(2, ctx, 1);
    first_aw = ntf_rules_entry_aw[ntf_rules_entry_aw.size() - 2];
    set_irq_mod(1, ctx, 0, 0);
    $display("[%0d] IRQ_MOD written %0d cycles after the first entry's AWVALID", cycle,
             cycle - first_aw);
    if (cycle > first_aw - NTF_COUNT_LEAD + period - (1 << CW_IRQ_UNIT_LOG2))
      tb_error("test setup: the holdoff was cancelled after its earliest deadline");
    while (cycle < first_aw + period + 1500) tick(16);
    expect_msis(1, ctx, 1, "cancelled timer");

    // A holdoff set again with entries pending waits for the next restart of the count
    $display("[%0d] holdoff set again with 2 entries pending, one more entry", cycle);
    set_irq_mod(1, ctx, 0, holdoff);
    ring_entries(1, ctx, 1);
    last_aw = ntf_rules_entry_aw[ntf_rules_entry_aw.size() - 1];
    while (cycle < last_aw + period + 1500) tick(16);
    expect_msis(1, ctx, 1, "holdoff set while entries were pending");

    // The count sees the three pending entries, and its MSI restarts the count and the timer
    $display("[%0d] threshold 4 and one more entry", cycle);
    set_irq_mod(1, ctx, 4, holdoff);
    ntf_rules_entries(ctx, 1, 1, 2, "fourth pending entry under threshold 4");
    $display("[%0d] one entry after the restart starts the timer", cycle);
    ring_entries(1, ctx, 1);
    first_aw = ntf_rules_entry_aw[ntf_rules_entry_aw.size() - 1];
    ntf_rules_wait_msi(ctx, 3, first_aw + period + 2000, seen);
    if (seen < 0) tb_error("no holdoff MSI for the first entry after the restart");
    else $display("[%0d] holdoff MSI %0d cycles after the entry's AWVALID", cycle,
                  seen - first_aw);
    if (ntf_rules_entries_of(ctx, last_aw) != entries_before + 7)
      tb_error($sformatf("%0d entries of ctx %0d at the pins, expected 7",
                         ntf_rules_entries_of(ctx, last_aw) - entries_before, ctx));
    expect_msis(1, ctx, 3, "end of the test");
  endtask

  // The pending count stops at 0xffff. After 65,536 interrupting entries a count that wraps holds
  // 0 and one that saturates holds 0xffff, so the next entry under a threshold of 0xffff sends an
  // MSI only if the count saturates. Notification puts from node 0 and zero-length puts, which fail
  // at node 1's requester with BAD_LENGTH, put completer and error entries into the ring at up to
  // one a cycle without a second network packet, and software empties the ring after each batch.
  task automatic test_ntf_pending_saturate();
    int ctx = 3;
    int total = 1 << 16;
    int batch = 1 << 13;
    int first_entry;
    longint start = cycle;
    mem_timing(2, 4, 2, 4, 0, 0);
    setup_ring(1, ctx, 15, 0, 0);
    first_entry = model.rings[1][ctx].irq_entries;
    for (int sent = 0; sent < total; sent += batch) begin
      $display("[%0d] entries %0d to %0d into node 1 ctx %0d, moderation off", cycle, sent,
               sent + batch - 1, ctx);
      for (int i = 0; i < batch / 2; i++) begin
        random_ntf_put(0, 1, ctx, ctx, 0, 1);
        put_ntf(1, 0, ctx, ctx, src_page(0), DST_BASE, 0, 0, 1);
      end
      wait_done(200000, 20);
      ring_read_write(1, ctx, model.rings[1][ctx].write_index);
    end
    $display("[%0d] %0d interrupting entries in %0d cycles", cycle,
             model.rings[1][ctx].irq_entries - first_entry, cycle - start);
    if (model.rings[1][ctx].irq_entries - first_entry != total)
      tb_error($sformatf("%0d interrupting entries counted by the model, expected %0d",
                         model.rings[1][ctx].irq_entries - first_entry, total));
    expect_msis(1, ctx, 0, "entries with moderation off");

    // The saturated count meets the largest threshold at the next entry
    set_irq_mod(1, ctx, 16'hffff, 0);
    expect_msis(1, ctx, 0, "threshold 0xffff written");
    ntf_rules_entries(ctx, 1, 1, 1, "next entry under threshold 0xffff");

    // The MSI restarts the count from the saturated value
    set_irq_mod(1, ctx, 2, 0);
    ntf_rules_entries(ctx, 1, 1, 1, "first entry after the restart, threshold 2");
    ntf_rules_entries(ctx, 1, 1, 2, "second entry after the restart");
  endtask

  // MSI_ADDR is sampled when the MSI is decided. A count MSI is decided when its entry is
  // counted, which is before the entry's AWVALID, and written after the entry's B.
  task automatic test_ntf_msi_addr_sampled();
    int ctx = 6;
    int mark;
    longint last_aw;
    int entries;
    longint unsigned first = model.msi_addr[1];
    longint unsigned second = first + 48'h1000 + 4;
    longint unsigned third = first + 48'h2000 + 8;
    longint unsigned fourth = first + 48'h0100_0000_000c;
    mem_timing(4, 10, 4, 12, 0);
    ntf_rules_clear();
    ntf_rules_watch = 1;
    setup_ring(1, ctx, 8, 1, 0);
    model.msi_slack = 4000;

    // Move MSI_ADDR between the decision and the MSI write, with the entry's B held
    $display("[%0d] node 1 ctx %0d, threshold 1: entry B held, MSI_ADDR moved before the B",
             cycle, ctx);
    mark = ntf_rules_msi_addr.size();
    entries = ntf_rules_entries_of(ctx, last_aw);
    ntf_rules_hold_b(model.rings[1][ctx].base, model.rings[1][ctx].base + model.ring_bytes(1, ctx));
    imm_ntf(0, 1, ctx, ctx, random_word(), dst_page(1), 8, CMP_NTF, 1);
    for (int i = 0; i < 5000 && ntf_rules_entries_of(ctx, last_aw) == entries; i++) tick(1);
    if (ntf_rules_entries_of(ctx, last_aw) == entries) tb_error("entry not written");
    tick(20);
    $display("[%0d] entry AWVALID at %0d, its B held", cycle, last_aw);
    ntf_rules_msi_register(second);
    tick(300);
    if (ntf_rules_msi_addr.size() != mark) tb_error("MSI written while its entry's B was held");
    ntf_rules_release_b();
    wait_done(20000, 300);
    ntf_rules_msis_at(mark, 1, first, "MSI_ADDR moved after the decision");
    ntf_rules_msi_model(second);

    // The next MSI is decided after the move
    mark = ntf_rules_msi_addr.size();
    ntf_rules_entries(ctx, 1, 1, 2, "entry after the move");
    ntf_rules_msis_at(mark, 1, second, "entry after the move");

    // Move MSI_ADDR between the first pending entry and the decision
    $display("[%0d] threshold 2: MSI_ADDR moved between the two entries", cycle);
    set_irq_mod(1, ctx, 2, 0);
    mark = ntf_rules_msi_addr.size();
    ntf_rules_entries(ctx, 1, 1, 2, "first of two entries");
    ntf_rules_msi_register(third);
    ntf_rules_msi_model(third);
    ntf_rules_entries(ctx, 1, 1, 3, "second of two entries");
    ntf_rules_msis_at(mark, 1, third, "MSI_ADDR moved before the decision");

    // Move MSI_ADDR after the MSI write, with its B held, and the MSI stays where it was
    $display("[%0d] MSI B held, MSI_ADDR moved after the MSI write", cycle);
    set_irq_mod(1, ctx, 1, 0);
    mark = ntf_rules_msi_addr.size();
    ntf_rules_hold_b(third & ~longint'(31), (third & ~longint'(31)) + 32);
    imm_ntf(0, 1, ctx, ctx, random_word(), dst_page(1), 8, CMP_NTF, 1);
    for (int i = 0; i < 5000 && ntf_rules_msi_addr.size() == mark; i++) tick(1);
    ntf_rules_msi_register(fourth);
    tick(100);
    ntf_rules_release_b();
    wait_done(20000, 300);
    ntf_rules_msis_at(mark, 1, third, "MSI_ADDR moved after the MSI write");
    ntf_rules_msi_model(fourth);
    mark = ntf_rules_msi_addr.size();
    ntf_rules_entries(ctx, 1, 1, 5, "entry after the second move");
    ntf_rules_msis_at(mark, 1, fourth, "entry after the second move");
    model.msi_slack = MSI_SLACK;
  endtask

  // Walks of node 1 that read the table beat holding a page's entry
  function automatic int ntf_rules_page_walks(longint unsigned page_nla);
    longint unsigned beat = model.xlat.entry_addr(TT_ADDR, page_nla >> 12) & ~longint'(31);
    int count = 0;
    foreach (cw_tb_xlat_pkg::access_log[1][i])
      if (!cw_tb_xlat_pkg::access_log[1][i].write &&
          (cw_tb_xlat_pkg::access_log[1][i].addr & ~longint'(31)) == beat)
        count++;
    return count;
  endfunction

  function automatic int ntf_rules_frame_writes(longint unsigned frame, output longint last_end);
    int count = 0;
    last_end = -1;
    foreach (cw_tb_xlat_pkg::access_log[1][i])
      if (cw_tb_xlat_pkg::access_log[1][i].write &&
          (cw_tb_xlat_pkg::access_log[1][i].addr >> 12) == frame) begin
        count++;
        last_end = cw_tb_xlat_pkg::access_log[1][i].finish;
      end
    return count;
  endfunction

  // Write every page once, and compare the walks each one took with the expected number
  task automatic ntf_rules_page_round(ref longint unsigned pages[$], ref int owners[$], input int walks,
                                  input int offset, input string what);
    int walks_before[$];
    foreach (pages[p]) walks_before.push_back(ntf_rules_page_walks(pages[p]));
    foreach (pages[p]) ximm(0, 1, owners[p], owners[p], random_word(), pages[p] + offset, 8);
    wait_done(20000, 20);
    foreach (pages[p]) begin
      int taken = ntf_rules_page_walks(pages[p]) - walks_before[p];
      if (taken != walks)
        tb_error($sformatf("%s: page %h of ctx %0d took %0d walks, expected %0d", what, pages[p],
                           owners[p], taken, walks));
    end
    $display("[%0d] %s: %0d pages written, %0d walks each expected", cycle, what, pages.size(),
             walks);
  endtask

  // INV_CMD kind 3 invalidates every entry, whatever its context and page fields say
  task automatic test_inv_cmd_kind3();
    longint unsigned pages[$];
    int owners[$] = '{2, 2, 3, 3, 4, 4};
    longint unsigned old_frames[$];
    longint unsigned held_frame;
    longint done_cycle;
    longint held_end;
    int held_writes;
    int polls = 0;
    logic [31:0] status;
    logic [31:0] unused;
    logic [1:0] resp;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);

    // One page to a table beat, so each walk reads a beat of its own
    foreach (owners[p]) begin
      next_xlat_page[1] = (next_xlat_page[1] + 3) & ~longint'(3);
      pages.push_back(xlat_page(1, owners[p], 0, 1));
    end
    ntf_rules_page_round(pages, owners, 1, 0, "cold TLB");
    ntf_rules_page_round(pages, owners, 0, 8, "warm TLB");

    // Hold a write through the first page's old translation
    held_frame = model.xlat.frame_of(1, pages[0] >> 12);
    held_writes = ntf_rules_frame_writes(held_frame, held_end);
    g_node[1].u_mem.slow_write_lo = held_frame << 12;
    g_node[1].u_mem.slow_write_hi = (held_frame + 1) << 12;
    g_node[1].u_mem.slow_write_latency = 1500;
    ximm(0, 1, owners[0], owners[0], 64'h3333_0000_0000_0003, pages[0] + 1024, 8);
    for (int i = 0; i < 2000 && ntf_rules_frame_writes(held_frame, held_end) == held_writes; i++)
      tick(1);
    if (ntf_rules_frame_writes(held_frame, held_end) == held_writes)
      tb_error("the held write never reached its frame");

    // Move every page to a new frame, then kind 3 with the first page and context in its fields
    foreach (pages[p]) old_frames.push_back(remap(1, pages[p], 0));
    $display("[%0d] INV_CMD kind 3, context %0d, page %h, with a write held", cycle, owners[0],
             pages[0] >> 12);
    reg_write(1, reg_offset("CW_REG_INV_PAGE_LO"), 32'(pages[0] >> 12));
    reg_write(1, reg_offset("CW_REG_INV_PAGE_HI"), 32'(pages[0] >> 44));
    inv_done_shown[1] = -1;
    inv_clear_shown[1] = -1;
    reg_write(1, reg_offset("CW_REG_INV_CMD"), 3 | (owners[0] << INV_CTX_SHIFT));
    reg_expect(1, "CW_REG_INV_STATUS", 32'h1, 32'h3);
    reg_expect(1, "CW_REG_STATUS", 32'h2, 32'h2);
    reg_expect(1, "CW_REG_INV_CMD", 0);
    reg_try(1, 1, reg_offset("CW_REG_INV_CMD"), 3, CW_AXI_RESP_SLVERR, unused, resp);

    // Done only after the held write's B
    do begin
      reg_read(1, reg_offset("CW_REG_INV_STATUS"), status);
      polls++;
    end while (!status[1] && polls < 5000);
    done_cycle = inv_done_shown[1] < 0 ? cycle : inv_done_shown[1] - 1;
    void'(ntf_rules_frame_writes(held_frame, held_end));
    $display("[%0d] INV_STATUS %h after %0d polls, done shown at cycle %0d, held write ended at cycle %0d",
             cycle, status, polls, inv_done_shown[1], held_end);
    if (!status[1]) tb_error("kind 3 invalidation never done");
    if (status[0]) tb_error($sformatf("INV_STATUS %h busy with done", status));
    if (held_end < 0 || held_end > done_cycle)
      tb_error($sformatf("kind 3 invalidation done at cycle %0d before the held write's B (%0d)",
                         done_cycle, held_end));
    reg_expect(1, "CW_REG_STATUS", 32'h0, 32'h2);
    reg_write(1, reg_offset("CW_REG_INV_STATUS"), 32'h1);
    reg_expect(1, "CW_REG_INV_STATUS", 32'h2, 32'h3);
    reg_write(1, reg_offset("CW_REG_INV_STATUS"), 32'h2);
    reg_expect(1, "CW_REG_INV_STATUS", 32'h0, 32'h3);
    g_node[1].u_mem.slow_write_latency = 0;
    foreach (old_frames[p])
      model.xlat.retire_frame(1, old_frames[p] << 12, done_cycle, "INV_CMD kind 3",
                              inv_clear_shown[1]);

    // Every page walks again and writes its new frame
    ntf_rules_page_round(pages, owners, 1, 16, "after kind 3");
    ntf_rules_page_round(pages, owners, 0, 24, "warm again");
    xlat_scoreboard();
  endtask

  // Wait until node 1's engine issues no write for a while
  task automatic ntf_rules_wait_still(string what);
    int issued;
    longint start = cycle;
    do begin
      issued = ntf_rules_issued[0] + ntf_rules_issued[1];
      tick(1000);
      $display("[%0d] %s: %0d entries and %0d MSIs open", cycle, what, ntf_rules_open[0],
               ntf_rules_open[1]);
    end while (issued != ntf_rules_issued[0] + ntf_rules_issued[1] && cycle - start < 100000);
    $display("[%0d] %s: no engine write for 1000 cycles, %0d entries and %0d MSIs issued, %0d and %0d open",
             cycle, what, ntf_rules_issued[0], ntf_rules_issued[1], ntf_rules_open[0], ntf_rules_open[1]);
  endtask

  // Offer one notification to node 1 for each context in turn. Completer entries come from
  // notification puts of node 0, the others from node 1's requester: immediate puts with the
  // requester entry and zero-length puts that fail with BAD_LENGTH.
  function automatic void ntf_rules_offer(bit completer, int total, int contexts, bit irq);
    longint unsigned page = 0;
    for (int i = 0; i < total; i++) begin
      int ctx = 1 + i % contexts;
      if (i % 512 == 0) page = dst_page(0);
      if (completer) random_ntf_put(0, 1, ctx, ctx, 0, irq);
      else if (i % 2)
        imm_ntf(1, 0, ctx, ctx, random_word(), page + 8 * (i % 512), 8, REQ_NTF, irq);
      else put_ntf(1, 0, ctx, ctx, src_page(0), page, 0, 0, irq);
    end
  endfunction

  // Hold the B of every entry write and check the intake stops at 508 open entry writes
  task automatic ntf_rules_entry_stop(bit completer, int total, int contexts);
    int first_index[$];
    int taken = 0;
    longint start;
    logic [31:0] value;
    string source = "requester and error";
    if (completer) source = "completer";
    ntf_rules_clear();
    for (int c = 1; c <= contexts; c++) first_index.push_back(model.rings[1][c].write_index);
    $display("[%0d] %0d %s entries for node 1 contexts 1 to %0d, entry B held", cycle, total,
             source, contexts);
    ntf_rules_hold_b(RING_REGION, RING_REGION + RING_STRIDE * CW_NUM_CTX);
    ntf_rules_offer(completer, total, contexts, 0);
    ntf_rules_wait_still("entry B held");
    $display("PERF ntf_open_entries_max %0d (limit %0d)", ntf_rules_open_max[0], RULES_OPEN_LIMIT);
    if (ntf_rules_open_max[0] > RULES_OPEN_LIMIT)
      tb_error($sformatf("%0d entry writes open at once, limit %0d", ntf_rules_open_max[0],
                         RULES_OPEN_LIMIT));
    if (ntf_rules_open[0] < RULES_OPEN_LIMIT)
      tb_error($sformatf("intake stopped with %0d entry writes open, before the limit of %0d",
                         ntf_rules_open[0], RULES_OPEN_LIMIT));

    // The ring registers still answer, and every written entry has moved its write index
    start = cycle;
    for (int c = 1; c <= contexts; c++) begin
      reg_read(1, ctx_offset(c, "CW_CTX_RING_WRITE"), value);
      taken += (int'(value[15:0]) - first_index[c-1]) & 16'hffff;
    end
    $display("[%0d] %0d RING_WRITE reads in %0d cycles during the stop, %0d entries taken",
             cycle, contexts, cycle - start, taken);
    if (taken < ntf_rules_issued[0])
      tb_error($sformatf("write indices moved by %0d, but %0d entries were written", taken,
                         ntf_rules_issued[0]));
    tick(2000);
    if (ntf_rules_issued[0] != ntf_rules_open_max[0])
      tb_error($sformatf("%0d entries written while %0d were open", ntf_rules_issued[0],
                         ntf_rules_open_max[0]));

    // Every entry is written once the B responses come back
    ntf_rules_release_b();
    wait_done(100000, 200);
    ntf_rules_wait_closed();
    $display("[%0d] %0d entries at the pins after the release, %0d open", cycle, ntf_rules_issued[0],
             ntf_rules_open[0]);
    if (ntf_rules_issued[0] != total || ntf_rules_open[0] != 0)
      tb_error($sformatf("%0d entries written and %0d open at the end, expected %0d and 0",
                         ntf_rules_issued[0], ntf_rules_open[0], total));
  endtask

  // The engine stops taking notifications while 508 entry writes wait for their B
  task automatic test_ntf_open_write_limit();
    mem_timing(4, 10, 4, 12, 0);
    ntf_rules_watch = 1;
    ntf_rules_entry_stop(0, 640, 8);
  endtask

  // The engine stops taking notifications while 508 MSIs wait for their B. Every entry sends an
  // MSI under a threshold of 1, and the host holds the B of the MSI address only.
  task automatic test_ntf_open_msi_limit();
    int total = 640;
    int contexts = 8;
    int msis[$];
    int issued;
    mem_timing(4, 10, 4, 12, 0);
    ntf_rules_watch = 1;
    ntf_rules_clear();
    for (int c = 1; c <= contexts; c++) begin
      set_irq_mod(1, c, 1, 0);
      msis.push_back(model.rings[1][c].msi_seen);
    end
    model.msi_slack = 200000;
    $display("[%0d] %0d interrupting requester and error entries, threshold 1, MSI B held", cycle,
             total);
    ntf_rules_hold_b(model.msi_addr[1] & ~longint'(31), (model.msi_addr[1] & ~longint'(31)) + 32);
    ntf_rules_offer(0, total, contexts, 1);
    ntf_rules_wait_still("MSI B held");
    $display("PERF ntf_open_msis_max %0d (limit %0d)", ntf_rules_open_max[1], RULES_OPEN_LIMIT);
    $display("[%0d] at most %0d entry writes and %0d MSIs open", cycle, ntf_rules_open_max[0],
             ntf_rules_open_max[1]);
    if (ntf_rules_open_max[0] > RULES_OPEN_LIMIT || ntf_rules_open_max[1] > RULES_OPEN_LIMIT)
      tb_error($sformatf("%0d entry writes and %0d MSIs open at once, limit %0d each",
                         ntf_rules_open_max[0], ntf_rules_open_max[1], RULES_OPEN_LIMIT));
    if (ntf_rules_open[0] < RULES_OPEN_LIMIT && ntf_rules_open[1] < RULES_OPEN_LIMIT)
      tb_error($sformatf("intake stopped with %0d entry writes and %0d MSIs open, before either limit",
                         ntf_rules_open[0], ntf_rules_open[1]));

    // Nothing more is written while the MSIs stay held
    issued = ntf_rules_issued[0] + ntf_rules_issued[1];
    tick(2000);
    if (ntf_rules_issued[0] + ntf_rules_issued[1] != issued)
      tb_error($sformatf("%0d engine writes while the intake was stopped",
                         ntf_rules_issued[0] + ntf_rules_issued[1] - issued));

    // Every entry and MSI is written once the B responses come back
    ntf_rules_release_b();
    wait_done(100000, 200);
    tick(500);
    ntf_rules_wait_closed();
    model.msi_slack = MSI_SLACK;
    for (int c = 1; c <= contexts; c++)
      if (model.rings[1][c].msi_seen - msis[c-1] != total / contexts)
        tb_error($sformatf("node 1 ctx %0d: %0d MSIs, expected %0d", c,
                           model.rings[1][c].msi_seen - msis[c-1], total / contexts));
    $display("[%0d] %0d entries and %0d MSIs written after the release, %0d and %0d open", cycle,
             ntf_rules_issued[0], ntf_rules_issued[1], ntf_rules_open[0], ntf_rules_open[1]);
    if (ntf_rules_issued[0] != total || ntf_rules_issued[1] != total || ntf_rules_open[0] != 0 ||
        ntf_rules_open[1] != 0)
      tb_error($sformatf("%0d entries and %0d MSIs written, %0d and %0d open, expected %0d each and none open",
                         ntf_rules_issued[0], ntf_rules_issued[1], ntf_rules_open[0], ntf_rules_open[1], total));
  endtask

  // The same stop with completer entries, which back up into the completer's request lane
  task automatic test_ntf_open_write_limit_cmp();
    mem_timing(4, 10, 4, 12, 0);
    ntf_rules_watch = 1;
    ntf_rules_entry_stop(1, 640, 8);
  endtask

  // Count threshold and holdoff together on contexts of both nodes under steady traffic
  task automatic test_ntf_count_holdoff_load();
    int contexts = 4;
    int threshold = 4;
    int holdoff = 2;
    int rounds = 24;
    int count_total = 0;
    int holdoff_total = 0;
    int either_total = 0;
    longint limit[NODES];
    model.msi_slack = 2000;
    mem_timing(4, 20, 4, 20, 0);
    switch_delays(2, 2);

    // Set both moderation fields on every context in use
    for (int n = 0; n < NODES; n++) begin
      holdoff_measure_start(n);
      model.msi_by_count[n] = 0;
      model.msi_by_holdoff[n] = 0;
      model.msi_by_either[n] = 0;
      for (int c = 0; c < contexts; c++) set_irq_mod(n, c, threshold, holdoff);
    end
    $display("[%0d] ctx 0 to %0d of both nodes with threshold %0d and a holdoff of %0d units",
             cycle, contexts - 1, threshold, holdoff);

    // Send bursts of interrupting commands both ways, with gaps long enough for the timer
    for (int round = 0; round < rounds; round++) begin
      int burst = $urandom_range(8, 48);
      int gap = $urandom_range(0, 1200);
      for (int i = 0; i < burst; i++) begin
        int src = $urandom_range(1);
        int dst = $urandom_range(1);
        int ctx = $urandom_range(contexts - 1);
        bit irq = $urandom_range(7) != 0;
        int kind = $urandom_range(2);
        int page = $urandom_range(255);
        int len = $urandom_range(1, 2048);
        int ntf = $urandom_range(1, 7);
        logic [63:0] value = random_word();
        case (kind)
          0: put_ntf(src, dst, ctx, ctx, src_page(page), dst_page(dst), len, ntf, irq);
          1: get(src, dst, ctx, ctx, src_page(page), dst_page(src), (len + 1) / 2, ntf, DB_TOGETHER,
                 0, 0, irq);
          default: imm_ntf(src, dst, ctx, ctx, value, dst_page(dst) + 8, 8, ntf, irq);
        endcase
        if ($urandom_range(3) == 0) tick($urandom_range(1, 40));
      end
      tick(gap);
      $display("[%0d] round %0d: %0d commands, then %0d idle cycles, %0d count and %0d holdoff MSIs so far",
               cycle, round, burst, gap, model.msi_by_count[0] + model.msi_by_count[1],
               model.msi_by_holdoff[0] + model.msi_by_holdoff[1]);
    end
    wait_done(400000, 3000);

    // Wait out every running period, then no context may still owe an MSI
    for (int n = 0; n < NODES; n++) begin
      while (model.holdoff_due(n) >= cycle) tick(16);
      if (model.holdoff_due(n) >= 0)
        tb_error($sformatf("holdoff MSI missing on node %0d, due by cycle %0d", n,
                           model.holdoff_due(n)));
      for (int c = 0; c < contexts; c++)
        if (model.rings[n][c].msi_due)
          tb_error($sformatf("node %0d ctx %0d count MSI still missing at the end", n, c));
    end

    // Compare every holdoff MSI with the bound of its node
    for (int n = 0; n < NODES; n++) begin
      int worst;
      int over;
      limit[n] = holdoff_check(n, worst, over);
      $display("[%0d] node %0d: %0d count MSIs, %0d holdoff MSIs, %0d of either kind, %0d entries",
               cycle, n, model.msi_by_count[n], model.msi_by_holdoff[n], model.msi_by_either[n],
               model.entry_total[n]);
      $display("[%0d] node %0d: latest holdoff MSI %0d cycles after its deadline (bound %0d = 32 + %0d x (%0d + 4) + 16 x %0d), closest %0d cycles after its earliest deadline",
               cycle, n, worst, limit[n], model.armed_max[n], model.ntf_b_wait_max[n],
               model.ntf_b_wait_max[n], model.holdoff_margin[n]);
      if (over > 0)
        tb_error($sformatf("node %0d: %0d holdoff MSIs later than %0d cycles after their deadline",
                           n, over, limit[n]));
      if (limit[n] > model.msi_slack)
        tb_error($sformatf("node %0d: holdoff bound %0d is beyond the missing-MSI check", n,
                           limit[n]));
      count_total += model.msi_by_count[n];
      holdoff_total += model.msi_by_holdoff[n];
      either_total += model.msi_by_either[n];
    end

    // Require both kinds many times
    $display("[%0d] %0d count MSIs, %0d holdoff MSIs and %0d of either kind in all", cycle,
             count_total, holdoff_total, either_total);
    if (count_total < 40 || holdoff_total < 40)
      tb_error($sformatf("%0d count and %0d holdoff MSIs, expected at least 40 of each",
                         count_total, holdoff_total));
    model.msi_slack = MSI_SLACK;
  endtask

  `CW_TB_TEST("ntf_threshold_lowered", test_ntf_threshold_lowered())
  `CW_TB_TEST("ntf_holdoff_cancel", test_ntf_holdoff_cancel())
  `CW_TB_TEST("ntf_pending_saturate", test_ntf_pending_saturate())
  `CW_TB_TEST("ntf_msi_addr_sampled", test_ntf_msi_addr_sampled())
  `CW_TB_TEST("inv_cmd_kind3", test_inv_cmd_kind3())
  `CW_TB_TEST("ntf_open_write_limit", test_ntf_open_write_limit())
  `CW_TB_TEST("ntf_open_write_limit_cmp", test_ntf_open_write_limit_cmp())
  `CW_TB_TEST("ntf_open_msi_limit", test_ntf_open_msi_limit())
  `CW_TB_TEST("ntf_count_holdoff_load", test_ntf_count_holdoff_load())
