// Write error, holdoff, write gate and get bandwidth tests

  // Address of a ring slot by running index
  function automatic longint unsigned ring_slot_addr(int node, int ctx, int index);
    return model.rings[node][ctx].base + CW_NE_BYTES * (index & (model.ring_size(node, ctx) - 1));
  endfunction

  // Drop the newest write error range of a node
  function automatic void pop_write_error(int node);
    void'(model.write_error_lo[node].pop_back());
    void'(model.write_error_hi[node].pop_back());
    if (node == 0) begin
      void'(g_node[0].u_mem.write_error_lo.pop_back());
      void'(g_node[0].u_mem.write_error_hi.pop_back());
    end else begin
      void'(g_node[1].u_mem.write_error_lo.pop_back());
      void'(g_node[1].u_mem.write_error_hi.pop_back());
    end
  endfunction

  // Check the first-error registers hold one notification write error
  task automatic expect_ntf_capture(int node, int ctx, int cmd, longint unsigned addr);
    logic [31:0] info;
    logic [31:0] peer;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    reg_read(node, reg_offset("CW_REG_ERR_INFO"), info);
    reg_read(node, reg_offset("CW_REG_ERR_NODE"), peer);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_LO"), addr_lo);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_HI"), addr_hi);
    $display("[%0d] node %0d ERR_INFO %h ERR_NODE %h ERR_ADDR %h_%h", cycle, node, info, peer,
             addr_hi[15:0], addr_lo);
    if (!info[31] || info[3:0] != CW_ERR_NTF_WRITE || info[11:4] != ctx[7:0] ||
        info[14:12] != cmd[2:0] || info[15] || peer[11:0] != 0 || {addr_hi[15:0], addr_lo} != addr)
      tb_error($sformatf("node %0d capture %h/%h/%h_%h, expected NTF_WRITE ctx %0d cmd %0d addr %h",
                         node, info, peer, addr_hi[15:0], addr_lo, ctx, cmd, addr));
  endtask

  // Free the first-error registers for the next capture
  task automatic release_capture(int node);
    reg_write(node, reg_offset("CW_REG_ERR_INFO"), reg_offset("CW_ERR_INFO_VALID"));
    reg_expect(node, "CW_REG_ERR_INFO", 0, reg_offset("CW_ERR_INFO_VALID"));
  endtask

  task automatic expect_ring_status(int node, int ctx, logic [31:0] expected);
    logic [31:0] value;
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_STATUS"), value);
    if (value[1:0] != expected[1:0])
      tb_error($sformatf("node %0d ctx %0d RING_STATUS %h, expected %h", node, ctx, value,
                         expected));
  endtask

  // Wait for the MSIs of a context to settle and compare their number
  task automatic expect_msis(int node, int ctx, int expected, string what);
    tick(300);
    if (model.rings[node][ctx].msi_seen != expected)
      tb_error($sformatf("%s: node %0d ctx %0d saw %0d MSIs, expected %0d", what, node, ctx,
                         model.rings[node][ctx].msi_seen, expected));
    else
      $display("[%0d] %s: %0d MSIs as expected", cycle, what, expected);
  endtask

  // Resynchronize a ring as a polling consumer does after a write error
  task automatic resync_ring(int node, int ctx, ref int failed[$]);
    logic [31:0] value;
    int write_index;
    int skipped = 0;
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
    model.rings[node][ctx].write_error = 0;
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_WRITE"), value);
    write_index = int'(value[15:0]);
    if (write_index != (model.rings[node][ctx].write_index & 16'hffff))
      tb_error($sformatf("node %0d ctx %0d RING_WRITE %0d, model wrote %0d entries", node, ctx,
                         write_index, model.rings[node][ctx].write_index));

    // Skip slots with a stale phase, which only a failed slot may hold
    for (int index = model.rings[node][ctx].read_index; index != write_index;
         index = (index + 1) & 16'hffff) begin
      bit phase = !index[model.rings[node][ctx].log_size];
      bit is_failed = 0;
      foreach (failed[i]) if (failed[i] == index) is_failed = 1;
      if (ring_slot(node, ctx, index)[CW_NE_PHASE_BIT] != phase) begin
        skipped++;
        if (!is_failed)
          tb_error($sformatf("node %0d ctx %0d slot %0d has a stale phase, its write succeeded",
                             node, ctx, index));
      end
    end
    ring_read_write(node, ctx, write_index);
    $display("[%0d] node %0d ctx %0d resynchronized at index %0d, %0d stale slots skipped", cycle,
             node, ctx, write_index, skipped);
    expect_ring_status(node, ctx, 0);
    failed.delete();
  endtask

  // Entries of one context, each waited for
  task automatic ring_entries(int count, int ctx, bit irq);
    for (int i = 0; i < count; i++) begin
      imm_ntf(0, 1, ctx, ctx, random_word(), dst_page(1) + 8 * (i % 32), 8, CMP_NTF, irq);
      wait_done(20000, 20);
    end
  endtask

  // Entry and MSI writes answered SLVERR, then normal traffic
  task automatic test_ntf_write_error();
    int ctx = 3;
    int failed[$];
    int msis;
    longint unsigned slot;
    longint unsigned msi = model.msi_addr[1];
    mem_timing(4, 10, 4, 12, 0);
    clear_counters(1);
    setup_ring(1, ctx, 4, 4, 0);

    // Fail one entry without the interrupt bit, count threshold 4
    $display("[%0d] node 1 ctx %0d: entry 2 answered SLVERR, threshold 4, interrupt bit clear",
             cycle, ctx);
    ring_entries(2, ctx, 0);
    failed.push_back(model.rings[1][ctx].write_index);
    slot = ring_slot_addr(1, ctx, model.rings[1][ctx].write_index);
    write_error_range(1, slot, slot + CW_NE_BYTES);
    msis = model.rings[1][ctx].msi_seen;
    ring_entries(1, ctx, 0);
    expect_msis(1, ctx, msis + 1, "failed entry");
    pop_write_error(1);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, CW_CMD_IMM_PUT, slot);
    ring_entries(2, ctx, 0);
    expect_msis(1, ctx, msis + 1, "entries after the failed one");
    resync_ring(1, ctx, failed);

    // Keep the ring moving past its size after the resynchronization
    $display("[%0d] 24 entries through the 16-entry ring, read index following", cycle);
    for (int i = 0; i < 24; i++) begin
      ring_entries(1, ctx, 0);
      ring_read_write(1, ctx, model.rings[1][ctx].write_index);
    end
    reg_expect(1, "CW_REG_CNT_OVERFLOW", 0);

    // Fail the MSI that the count threshold sends, and its first retry
    $display("[%0d] node 1 MSI address answered SLVERR", cycle);
    release_capture(1);
    msis = model.rings[1][ctx].msi_seen;
    write_error_range(1, msi, msi + 4);
    ring_entries(4, ctx, 1);
    expect_msis(1, ctx, msis + 1, "count MSI");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 2);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, 0, msi);
    ring_entries(1, ctx, 0);
    expect_msis(1, ctx, msis + 2, "first retry, failing again");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 3);
    pop_write_error(1);
    ring_entries(1, ctx, 0);
    expect_msis(1, ctx, msis + 3, "second retry, answered OKAY");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 3);
    ring_entries(2, ctx, 0);
    expect_msis(1, ctx, msis + 3, "entries once the interrupt is delivered");
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
    model.rings[1][ctx].write_error = 0;
    expect_ring_status(1, ctx, 0);

    // Fail the entry that also reaches the count threshold: one MSI
    $display("[%0d] the fourth interrupting entry answered SLVERR", cycle);
    msis = model.rings[1][ctx].msi_seen;
    ring_entries(3, ctx, 1);
    expect_msis(1, ctx, msis, "three interrupting entries");
    failed.push_back(model.rings[1][ctx].write_index);
    slot = ring_slot_addr(1, ctx, model.rings[1][ctx].write_index);
    write_error_range(1, slot, slot + CW_NE_BYTES);
    ring_entries(1, ctx, 1);
    expect_msis(1, ctx, msis + 1, "failed entry at the threshold");
    pop_write_error(1);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 4);
    resync_ring(1, ctx, failed);

    // Mixed traffic with moderation afterwards
    $display("[%0d] traffic with notifications and interrupts both ways", cycle);
    for (int c = 0; c < 4; c++) set_irq_mod(1, c, 2, 0);
    ntf_traffic(120, 8, 1);
  endtask

  // Start the holdoff time base of each node when its reset ends
  logic [NODES-1:0] reset_before = '0;

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++)
      if (rst_n[n] && !reset_before[n]) model.holdoff_time_base[n] = cycle;
    reset_before <= rst_n;
  end

  // Four notification sources saturated with the holdoff set on many contexts.
  // The test takes A and W over the whole run, W from each AW handshake to its B (without the 32
  // cycles of arbitration and the wait for AWREADY that the specification counts), and places
  // each deadline from the AWVALID of the latest entry that may have started the period, which
  // comes after the entry was counted.
  // Clear the holdoff measurements of a node
  function automatic void holdoff_measure_start(int node);
    model.holdoff_lateness[node].delete();
    model.ntf_b_wait_max[node] = 0;
    model.armed_max[node] = 0;
    model.holdoff_margin[node] = 64'h7fff_ffff_ffff_ffff;
  endfunction

  // Return the holdoff bound of a node from its measurements, with its latest holdoff MSI and the
  // number of MSIs past the bound
  function automatic longint holdoff_check(int node, output int worst, output int over);
    longint bound = 32 + longint'(model.armed_max[node]) * (model.ntf_b_wait_max[node] + 4) +
        16 * longint'(model.ntf_b_wait_max[node]);
    worst = -1000000;
    over = 0;
    foreach (model.holdoff_lateness[node][i]) begin
      if (model.holdoff_lateness[node][i] > worst) worst = int'(model.holdoff_lateness[node][i]);
      if (model.holdoff_lateness[node][i] > bound) over++;
    end
    return bound;
  endfunction

  task automatic test_ntf_holdoff_bound();
    int contexts = 12;
    int holdoff = 2;
    int worst;
    int over;
    int armed;
    int wait_b;
    longint bound;
    mem_timing(4, 20, 4, 20, 0);
    switch_delays(2, 2);
    model.msi_slack = 100000;
    holdoff_measure_start(1);
    for (int c = 0; c < contexts; c++) set_irq_mod(1, c, 0, holdoff);
    $display("[%0d] node 1 ctx 0 to %0d with a holdoff of %0d units, every source busy", cycle,
             contexts - 1, holdoff);

    // Requester, responder, completer and get tracker entries all land at node 1
    for (int i = 0; i < 800; i++) begin
      int ctx = $urandom_range(contexts - 1);
      case ($urandom_range(5))
        0: put_ntf(1, 0, ctx, ctx, src_page($urandom_range(200)), dst_page(0), 512, REQ_NTF, 1);
        1: get(0, 1, ctx, ctx, src_page($urandom_range(200)), dst_page(0), 256, RSP_NTF,
               DB_TOGETHER, 0, 0, 1);
        2: imm_ntf(0, 1, ctx, ctx, random_word(), dst_page(1) + 8, 8, CMP_NTF, 1);
        3: get(1, 0, ctx, ctx, src_page($urandom_range(200)), dst_page(1), 512, CMP_NTF,
               DB_TOGETHER, 0, 0, 1);
        4: imm_ntf(1, 0, ctx, 40, random_word(), dst_page(0), 8, 0, 1);
        default: amo_ntf(1, 0, ctx, ctx, CW_CMD_FADD, 64'(i), amo_word(0), 0, 1);
      endcase
      if (i % 100 == 99) tick($urandom_range(600));
    end
    wait_done(400000, 3000);

    // Wait out the bound of every period still running, then none may still owe its MSI
    while (model.holdoff_due(1) >= cycle) tick(16);
    if (model.holdoff_due(1) >= 0)
      tb_error($sformatf("holdoff MSI missing on node 1, due by cycle %0d", model.holdoff_due(1)));

    // Compare every holdoff MSI with the bound
    armed = model.armed_max[1];
    wait_b = model.ntf_b_wait_max[1];
    bound = holdoff_check(1, worst, over);
    $display("[%0d] %0d holdoff MSIs, at most %0d contexts armed, write response at most %0d cycles",
             cycle, model.holdoff_lateness[1].size(), armed, wait_b);
    $display("PERF holdoff_lateness %0d cycles after the deadline (bound %0d = 32 + %0d x (%0d + 4) + 16 x %0d)",
             worst, bound, armed, wait_b, wait_b);
    $display("[%0d] closest holdoff MSI came %0d cycles after its earliest deadline", cycle,
             model.holdoff_margin[1]);
    if (over > 0) tb_error($sformatf("%0d holdoff MSIs later than %0d cycles after their deadline",
                                     over, bound));
    if (model.holdoff_lateness[1].size() < 20)
      tb_error($sformatf("only %0d holdoff MSIs measured", model.holdoff_lateness[1].size()));
    model.msi_slack = MSI_SLACK;
  endtask

  // Serial fetch-adds from node 0 on fresh words of node 1, doorbell to response
  task automatic amo_latency(int count, output int worst, output real mean);
    longint total = 0;
    worst = 0;
    for (int i = 0; i < count; i++) begin
      int id;
      longint start = cycle;
      atomic(0, 1, 2, 2, CW_CMD_FADD, 64'(i + 1), amo_word(1));
      id = last_command();
      while (!model.commands[id].done && cycle - start < 20000) tick(1);
      if (!model.commands[id].done) begin
        tb_error($sformatf("atomic %0d not answered within 20000 cycles", id));
        return;
      end
      total += model.commands[id].reply_cycle - start;
      if (model.commands[id].reply_cycle - start > worst)
        worst = int'(model.commands[id].reply_cycle - start);
      tick($urandom_range(20));
    end
    mean = real'(total) / real'(count);
  endtask

  // Atomic latency with and without a get stream landing at the atomics' node
  task automatic test_gate_get_stream();
    int worst_idle;
    int worst_busy;
    real mean_idle;
    real mean_busy;
    int gets = 96;
    int first_get;
    longint span;
    mem_timing(20, 20, 8, 8, 0, 0);
    $display("[%0d] 30 fetch-adds from node 0 on node 1, idle", cycle);
    amo_latency(30, worst_idle, mean_idle);
    wait_done();

    $display("[%0d] %0d gets of 4 KB landing at node 1 while the fetch-adds run", cycle, gets);
    clear_events();
    record_events = 1;
    first_get = model.commands.size();
    for (int i = 0; i < gets; i++) get(1, 0, 4 + i % 8, 4 + i % 8, src_page(i), dst_page(1), 4096);
    while (ingress_rsp_head_cycles[1].size() < 16) tick(4);
    amo_latency(30, worst_busy, mean_busy);
    if (model.commands[first_get + gets - 1].done)
      tb_error("the get stream ended before the fetch-adds, so they did not run under it");
    wait_done(200000, 100);
    record_events = 0;
    span = ingress_rsp_tail_cycles[1][$] - ingress_rsp_head_cycles[1][0] + 1;
    $display("PERF amo_latency_idle mean %0.1f max %0d cycles (no limit)", mean_idle, worst_idle);
    $display("PERF amo_latency_get_stream mean %0.1f max %0d cycles (no limit)", mean_busy,
             worst_busy);
    $display("PERF gate_get_stream %0.2f bytes per cycle into node 1 with the fetch-adds (no limit)",
             real'(ingress_rsp_bytes[1]) / real'(span));
  endtask

  // Atomics, puts, immediate puts and get data on the same words from both nodes
  task automatic test_gate_same_word();
    longint unsigned words[6];
    bit get_taken[6];
    mem_timing(4, 20, 20, 60, 0);
    g_node[1].u_mem.aw_gap_percent = 70;
    switch_delays(4, 4);
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] round %0d: 48 operations on 6 words of node 1, AWREADY low 70%% of cycles",
               cycle, round);
      foreach (words[w]) words[w] = amo_block(1);
      get_taken = '{default: 0};
      for (int i = 0; i < 48; i++) begin
        int w = $urandom_range(5);
        int src = $urandom_range(1);
        int gap = $urandom_range(6);
        int pick = $urandom_range(6);

        // Land one get per word and round, so the model can tell whose write a B answers
        if (pick >= 5 && get_taken[w]) pick = 4;
        if (pick >= 5) get_taken[w] = 1;
        case (pick)
          0: atomic(src, 1, 1, 1, CW_CMD_FADD, $urandom_range(1000, 1), words[w], DB_TOGETHER, 0,
                    gap);
          1: atomic(src, 1, 2, 2, CW_CMD_SWAP, random_word(), words[w], DB_TOGETHER, 0, gap);
          2: begin
            logic [63:0] now = mem_word(1, words[w]);
            int half = $urandom_range(1);
            cas(src, 1, 3, 3, now[half*32+:32], $urandom, words[w] + 4 * half, DB_TOGETHER, 0, gap);
          end
          3: put(src, 1, 4, 4, src_page(i) + 40, words[w] - 200, 216, DB_TOGETHER, 0, gap);
          4: imm_put(src, 1, 5, 5, random_word(), words[w], 8, DB_TOGETHER, 0, gap);
          5: get(1, src, 6, 6, src_page(64 + i) + 8, words[w] - 100, 116, CMP_NTF, DB_TOGETHER, 0,
                 gap);
          default: get(1, src, 7, 7, src_page(128 + i), words[w], 8, CMP_NTF, DB_TOGETHER, 0, gap);
        endcase
      end
      wait_done();
    end
    g_node[1].u_mem.aw_gap_percent = 0;
  endtask

  // A put or get chunk on a word and a fetch-add on it, swept around the gate's check and B.
  // The pins cannot place an insert in the exact cycle of a check or of a slot's B, so the delay
  // of the atomic's doorbell and the first chunk's B latency are swept instead, while node 1's
  // AWREADY is held low in long stretches so that a chunk past its check waits for the master.
  // Get data makes a round trip before it lands, so its sweep takes steps of 6 cycles. The second
  // pass lands two 4 KB gets at node 1 around every pair, so the master's write port is also busy.
  task automatic test_gate_sweep();
    bit stop = 0;
    int orders[3][2];
    mem_timing(4, 4, 6, 6, 0, 0);
    orders = '{default: 0};
    fork
      while (!stop) begin
        g_node[1].u_mem.aw_hold = 1;
        tick(16 + $urandom_range(16));
        g_node[1].u_mem.aw_hold = 0;
        tick(4 + $urandom_range(8));
      end
    join_none
    for (int load = 0; load < 2; load++)
    for (int kind = 0; kind < 3; kind++)
      for (int route = 0; route < 2; route++)
        for (int delay = 0; delay < 16; delay++) begin
          longint unsigned word = amo_block(1);
          int adder;
          logic [63:0] start = init_word(1, word);
          if (delay == 0)
            $display("[%0d] %s, fetch-add from node %0d, delay swept%s", cycle,
                     kind == 0 ? "put with the word in its second chunk" :
                     kind == 1 ? "get data on the word" : "put with a slow first chunk B", route,
                     load ? ", 4 KB gets landing alongside" : "");
          if (load) begin
            get(1, 0, 9, 9, src_page(100 + delay), dst_page(1), 4096);
            get(1, 0, 10, 10, src_page(120 + delay), dst_page(1), 4096);
            tick(40);
          end
          while (!drivers_idle()) tick(1);
          case (kind)
            0: put(0, 1, 1, 1, src_page(delay) + 16, word - 120, 136);
            1: get(1, 0, 1, 1, src_page(32 + delay) + 24, word - 88, 104, CMP_NTF);
            default: begin
              g_node[1].u_mem.slow_write_lo = word - 256;
              g_node[1].u_mem.slow_write_hi = word;
              g_node[1].u_mem.slow_write_latency = 4 + 3 * delay;
              put(1, 1, 1, 1, src_page(64 + delay), word - 256, 264);
            end
          endcase
          tick((kind == 1) ? 6 * delay : (kind == 2) ? 4 : delay);
          atomic(route, 1, 2, 2, CW_CMD_FADD, 64'h100 + delay, word);
          adder = last_command();
          wait_done(20000, 5);

          // Count which of the two came first
          if (model.commands[adder].old_value == start) orders[kind][1]++;
          else orders[kind][0]++;
        end
    stop = 1;
    tick(40);
    g_node[1].u_mem.aw_hold = 0;
    g_node[1].u_mem.slow_write_latency = 0;
    for (int kind = 0; kind < 3; kind++) begin
      $display("[%0d] kind %0d: write first %0d, fetch-add first %0d", cycle, kind,
               orders[kind][0], orders[kind][1]);
      if (orders[kind][0] == 0 || orders[kind][1] == 0)
        tb_error($sformatf("kind %0d sweep saw only one order, so it missed the race window",
                           kind));
    end
  endtask

  // One run of the last-B sweep. A write of the given kind lands at node 1 with its B held, a
  // fetch-add follows on the word, and the B is released a given number of cycles after the
  // fetch-add's header reaches node 1. Returns the cycles from that header to the write's last B
  // and to the atomic's read, the latter -1 when the run failed.
  task automatic last_b_run(int kind, int route, int offset, output int b_delay,
                            output int read_delay);
    longint unsigned word = amo_block(1);
    longint unsigned beat = word & ~longint'(31);
    logic [63:0] start = mem_word(1, word);
    logic [63:0] operand = 64'h100 + offset;
    logic [63:0] written;
    logic [63:0] expected;
    longint unsigned source;
    longint unsigned target;
    int length;
    int chunks;
    int client;
    int id;
    int wlasts = 0;
    int b_count = 0;
    int landed_wrong = 0;
    longint arrival = -1;
    longint last_b = -1;
    longint read = -1;
    longint begin_cycle;
    b_delay = -1;
    read_delay = -1;

    case (kind)
      0: begin
        source = src_page(offset) + 8;
        target = word;
        length = 40;
        chunks = 1;
        client = CW_WR_CLIENT_CMP_REQ;
      end
      1: begin
        source = src_page(40 + offset) + 16;
        target = word - 120;
        length = 136;
        chunks = 2;
        client = CW_WR_CLIENT_CMP_REQ;
      end
      2: begin
        source = src_page(80 + offset) + 24;
        target = word;
        length = 40;
        chunks = 1;
        client = CW_WR_CLIENT_CMP_RSP;
      end
      default: begin
        source = src_page(120 + offset) + 8;
        target = word + 128;
        length = 40;
        chunks = 1;
        client = CW_WR_CLIENT_CMP_REQ;
      end
    endcase

    // Hold the B of the write at node 1. Its first AW starts at the beat below the target.
    g_node[1].u_mem.b_hold_lo = target & ~longint'(31);
    g_node[1].u_mem.b_hold_hi = target + length;
    g_node[1].u_mem.b_hold = 1;
    if (kind == 2) get(1, 0, 1, 1, source, target, length, CMP_NTF);
    else put(0, 1, 1, 1, source, target, length);

    // Wait until every data beat of the write has been taken at node 1
    begin_cycle = cycle;
    while (wlasts < chunks && cycle - begin_cycle < 2000) begin
      tick(1);
      if (g_node[1].axi_wvalid && g_node[1].axi_wready && g_node[1].axi_wlast) wlasts++;
      if (g_node[1].axi_bvalid && g_node[1].axi_bready && g_node[1].axi_bid[6:4] == 3'(client))
        b_count++;
    end
    tick(4);
    if (wlasts < chunks || b_count > 0) begin
      tb_error($sformatf("kind %0d offset %0d: %0d of %0d write bursts reached node 1, %0d B responses not held",
                         kind, offset, wlasts, chunks, b_count));
      g_node[1].u_mem.b_hold = 0;
      return;
    end

    // Send the fetch-add and release the held B a set number of cycles after its header
    atomic(route, 1, 2, 2, CW_CMD_FADD, operand, word);
    id = last_command();
    begin_cycle = cycle;
    while (!model.commands[id].done && cycle - begin_cycle < 4000) begin
      tick(1);
      if (arrival < 0 && in_valid[1] && in_head[1] && in_vc[1] == CW_VC_REQ &&
          in_data[1][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_AMO_REQ)
        arrival = cycle;
      if (arrival >= 0 && cycle == arrival + offset) g_node[1].u_mem.b_hold = 0;
      if (g_node[1].axi_bvalid && g_node[1].axi_bready &&
          g_node[1].axi_bid[6:4] == 3'(client) && ++b_count == chunks)
        last_b = cycle;
      if (read < 0 && g_node[1].axi_arvalid && g_node[1].axi_arready &&
          longint'(g_node[1].axi_araddr) == beat)
        read = cycle;
    end
    g_node[1].u_mem.b_hold = 0;
    if (!model.commands[id].done) begin
      tb_error($sformatf("kind %0d route %0d offset %0d: fetch-add not answered %0d cycles after its doorbell (header at %0d, last B at %0d)",
                         kind, route, offset, cycle - begin_cycle, arrival, last_b));
      return;
    end
    wait_done(5000, 4);

    // Check the order from the values: the write passed before the atomic arrived
    written = mem_word(0, source + (word - target));
    expected = (kind == 3) ? start : written;
    if (model.commands[id].old_value != expected)
      tb_error($sformatf("kind %0d route %0d offset %0d: fetch-add returned %h, expected %h",
                         kind, route, offset, model.commands[id].old_value, expected));
    if (mem_word(1, word) != expected + operand)
      tb_error($sformatf("kind %0d route %0d offset %0d: word holds %h, expected %h", kind, route,
                         offset, mem_word(1, word), expected + operand));
    for (longint unsigned addr = target; addr < target + length; addr++)
      if ((addr < word || addr >= word + 8) && mem_byte(1, addr) != mem_byte(0, source + addr - target))
        landed_wrong++;
    if (landed_wrong > 0)
      tb_error($sformatf("kind %0d route %0d offset %0d: %0d bytes of the write did not land",
                         kind, route, offset, landed_wrong));
    if (arrival < 0 || last_b < 0 || read < 0) begin
      tb_error($sformatf("kind %0d route %0d offset %0d: header %0d, last B %0d, read %0d not all seen",
                         kind, route, offset, arrival, last_b, read));
      return;
    end

    // An atomic waits for every write that passed by its insert, overlapping or not
    if (read < last_b)
      tb_error($sformatf("kind %0d route %0d offset %0d: word read in cycle %0d before the write's last B in cycle %0d",
                         kind, route, offset, read, last_b));
    b_delay = int'(last_b - arrival);
    read_delay = int'(read - arrival);
    $display("[%0d] offset %2d: header at %0d, last B +%0d, read +%0d, reply +%0d, old %h",
             cycle, offset, arrival, b_delay, read_delay,
             model.commands[id].reply_cycle - arrival, model.commands[id].old_value);
  endtask

  // A write's last B released one cycle later on every run, across the insert of a fetch-add on
  // the word. An atomic inserted in the cycle of that B must take it as already answered.
  task automatic test_gate_last_b_sweep();
    string kind_names[4] = '{"one-chunk put on the word", "two-chunk put, word in the second chunk",
                             "get data on the word", "one-chunk put beside the word"};
    int offsets = 24;
    mem_timing(4, 4, 2, 2, 0);
    switch_delays(0, 0);
    g_node[1].u_mem.commit_on_b = 1;
    $display("[%0d] node 1 memory commits each burst at its B", cycle);

    for (int kind = 0; kind < 4; kind++)
      for (int route = 0; route < 2; route++) begin
        int flat = -1;
        int free_runs = 0;
        int held_runs = 0;
        int latest_free_b = -1;
        $display("[%0d] %s, fetch-add from node %0d, B released 0 to %0d cycles after its header",
                 cycle, kind_names[kind], route, offsets - 1);
        for (int offset = 0; offset < offsets; offset++) begin
          int b_delay;
          int read_delay;
          last_b_run(kind, route, offset, b_delay, read_delay);
          if (read_delay < 0) begin
            g_node[1].u_mem.commit_on_b = 0;
            return;
          end
          if (offset == 0) flat = read_delay;
          if (read_delay == flat) begin
            free_runs++;
            latest_free_b = b_delay;
          end else begin
            held_runs++;
          end
        end

        // Require the sweep to cross the insert, seen as reads that stop following the B
        $display("[%0d] %0d runs read at +%0d without waiting, the latest with its last B at +%0d, and %0d waited for the B",
                 cycle, free_runs, flat, latest_free_b, held_runs);
        if (free_runs < 2 || held_runs < 2)
          tb_error($sformatf("%s from node %0d: %0d runs unheld and %0d held, so the sweep missed the insert",
                             kind_names[kind], route, free_runs, held_runs));
      end
    g_node[1].u_mem.commit_on_b = 0;
    $display("[%0d] sweep finished at cycle %0d, watchdog at %0d", cycle, cycle, cycle_limit);
  endtask

  // Put payload arriving at each node's request ingress
  bit put_rx_record = 0;
  bit put_rx_open[NODES];
  longint put_rx_first[NODES];
  longint put_rx_last[NODES];
  longint put_rx_bytes[NODES];

  always @(negedge clk)
    for (int n = 0; n < NODES; n++)
      if (put_rx_record && rst_n[n] && in_valid[n] && in_vc[n] == CW_VC_REQ) begin
        if (in_head[n]) begin
          put_rx_open[n] = in_data[n][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_PUT;
          if (put_rx_open[n]) begin
            if (put_rx_first[n] < 0) put_rx_first[n] = cycle;
            put_rx_bytes[n] += model.field(in_data[n], CW_HDR_LEN_LSB, CW_LEN_W);
          end
        end
        if (in_tail[n] && put_rx_open[n]) put_rx_last[n] = cycle;
      end

  // Get stream into node 0 and put stream into node 1 at the same time
  task automatic test_perf_get_put_bandwidth();
    int total = 24;
    real get_rate;
    real put_rate;
    longint span;
    mem_timing(77, 77, 10, 10, 0, 0);
    for (int n = 0; n < NODES; n++) begin
      put_rx_first[n] = -1;
      put_rx_last[n] = -1;
      put_rx_bytes[n] = 0;
      put_rx_open[n] = 0;
    end
    clear_events();
    record_events = 1;
    put_rx_record = 1;
    $display("[%0d] %0d gets of 4 KB from node 0 and %0d puts of 4 KB from node 0 to node 1",
             cycle, total, total);
    for (int i = 0; i < total; i++) begin
      get(0, 1, i % 8, i % 8, src_page(i), dst_page(0), 4096);
      put(0, 1, 8 + i % 8, 8 + i % 8, src_page(100 + i), dst_page(1), 4096);
    end
    wait_done(200000, 100);
    record_events = 0;
    put_rx_record = 0;
    if (ingress_rsp_head_cycles[0].size() != 16 * total || put_rx_bytes[1] != 4096 * total) begin
      tb_error($sformatf("%0d get response packets and %0d put bytes seen, expected %0d and %0d",
                         ingress_rsp_head_cycles[0].size(), put_rx_bytes[1], 16 * total,
                         4096 * total));
      return;
    end
    span = ingress_rsp_tail_cycles[0][$] - ingress_rsp_head_cycles[0][0] + 1;
    get_rate = real'(ingress_rsp_bytes[0]) / real'(span);
    span = put_rx_last[1] - put_rx_first[1] + 1;
    put_rate = real'(put_rx_bytes[1]) / real'(span);
    $display("PERF get_bandwidth_with_puts %0.2f bytes per cycle, %0.1f%% of 32 (limit 90%%)",
             get_rate, get_rate * 100.0 / 32.0);
    $display("PERF put_bandwidth_with_gets %0.2f bytes per cycle, %0.1f%% of 32 (limit 90%%)",
             put_rate, put_rate * 100.0 / 32.0);
    if (get_rate < 28.8)
      tb_error($sformatf("4 KB get bandwidth %0.2f bytes per cycle below 28.8 with puts", get_rate));
    if (put_rate < 28.8)
      tb_error($sformatf("4 KB put bandwidth %0.2f bytes per cycle below 28.8 with gets", put_rate));
  endtask

  `CW_TB_TEST("ntf_write_error", test_ntf_write_error())
  `CW_TB_TEST("ntf_holdoff_bound", test_ntf_holdoff_bound())
  `CW_TB_TEST("gate_get_stream", test_gate_get_stream())
  `CW_TB_TEST("gate_same_word", test_gate_same_word())
  `CW_TB_TEST("gate_sweep", test_gate_sweep())
  `CW_TB_TEST("gate_last_b_sweep", test_gate_last_b_sweep())
  `CW_TB_TEST("perf_get_put_bandwidth", test_perf_get_put_bandwidth())
