// Get, atomic and tag tests

  localparam longint unsigned AMO_BASE = 48'h0400_0000_0000;
  localparam int AMO_POOL = 32;
  localparam int CMP_NTF = 1 << CW_NTF_EN_CMP;

  longint unsigned next_amo_word[NODES] = '{0, 0};

  // Hand out a fresh word for atomics
  function automatic longint unsigned amo_word(int node);
    return AMO_BASE + 8 * next_amo_word[node]++;
  endfunction

  // Hand out a word at the start of a 256-byte block of its own
  function automatic longint unsigned amo_block(int node);
    next_amo_word[node] = (next_amo_word[node] + 32) & ~32'd31;
    next_amo_word[node] += 32;
    return AMO_BASE + 8 * (next_amo_word[node] - 32);
  endfunction

  // Wait for the model's owed items only, leaving held packets in the switch
  task automatic wait_model(int timeout = 50000, int except = -1);
    longint start = cycle;
    while (!(drivers_idle() && model.pending() <= (except >= 0 &&
             (model.commands[except].ntf_seen == 0 || !model.commands[except].done)))) begin
      tick(8);
      if (cycle - start > timeout) begin
        tb_error($sformatf("traffic did not finish within %0d cycles (%0d items owed)", timeout,
                           model.pending()));
        model.report_pending();
        break;
      end
    end
  endtask

  function automatic longint unsigned pool_word(int index);
    return AMO_BASE + 48'h0010_0000 + 8 * index;
  endfunction

  function automatic int last_command();
    return model.commands.size() - 1;
  endfunction

  // Queue one random get between random alignments
  function automatic void random_get(int src_node, int dst_node, int contexts, int gap_max);
    int kind = $urandom_range(99);
    int len = (kind < 40) ? $urandom_range(64, 1) :
        (kind < 80) ? $urandom_range(768, 65) : $urandom_range(4096, 769);
    int lead;
    db_mode_e mode = random_mode(lead);
    int src_ctx = $urandom_range(contexts - 1);
    int dst_ctx = $urandom_range(contexts - 1);
    longint unsigned remote_page = src_page($urandom);
    int remote_offset = $urandom_range(4096 - len);
    int local_offset = $urandom_range(4096 - len);
    int ntf = $urandom_range(1) ? CMP_NTF : 0;
    int gap = $urandom_range(gap_max);
    bit irq = $urandom_range(1);
    get(src_node, dst_node, src_ctx, dst_ctx, remote_page + remote_offset,
        dst_page(src_node) + local_offset, len, ntf, mode, lead, gap, irq);
  endfunction

  // Queue one random atomic on the shared word pool of a node
  function automatic void random_atomic(int src_node, int dst_node, int contexts, int gap_max);
    int pick = $urandom_range(2);
    longint unsigned word = pool_word($urandom_range(AMO_POOL - 1));
    int src_ctx = $urandom_range(contexts - 1);
    int dst_ctx = $urandom_range(contexts - 1);
    if (pick == 0) begin
      logic [63:0] operand = random_word();
      int gap = $urandom_range(gap_max);
      atomic(src_node, dst_node, src_ctx, dst_ctx, CW_CMD_FADD, operand, word, DB_TOGETHER, 0, gap);
    end else if (pick == 1) begin
      logic [63:0] operand = random_word();
      int gap = $urandom_range(gap_max);
      atomic(src_node, dst_node, src_ctx, dst_ctx, CW_CMD_SWAP, operand, word, DB_TOGETHER, 0, gap);
    end else begin
      int half = $urandom_range(1);
      logic [63:0] current = init_word(dst_node, word);
      logic [31:0] compare = $urandom_range(1) ? current[half*32+:32] : $urandom;
      logic [31:0] swap = $urandom;
      int gap = $urandom_range(gap_max);
      cas(src_node, dst_node, src_ctx, dst_ctx, compare, swap, word + 4 * half, DB_TOGETHER, 0,
          gap);
    end
  endfunction

  // Queue one command of any kind
  function automatic void random_any(int src_node, int dst_node, int contexts, int gap_max);
    int kind = $urandom_range(99);
    if (kind < 40) random_command(src_node, dst_node, contexts, gap_max);
    else if (kind < 75) random_get(src_node, dst_node, contexts, gap_max);
    else if (kind < 92) random_atomic(src_node, dst_node, contexts, gap_max);
    else begin
      int src_ctx = $urandom_range(contexts - 1);
      int dst_ctx = $urandom_range(contexts - 1);
      logic [63:0] value = random_word();
      longint unsigned word = pool_word($urandom_range(AMO_POOL - 1));
      int gap = $urandom_range(gap_max);
      imm_put(src_node, dst_node, src_ctx, dst_ctx, value, word, 8, DB_TOGETHER, 0, gap);
    end
  endfunction

  // Gets of every size class over source and destination alignments
  task automatic test_get_sizes();
    int count = 0;
    track_replies = 1;
    mem_timing(10, 40, 4, 20, 0);
    foreach (SIZES[s]) begin
      int len = SIZES[s];
      $display("[%0d] get size %0d", cycle, len);
      for (int a = 0; a < 32; a++)
        for (int variant = 0; variant < 3; variant++) begin
          int b = (variant == 0) ? a : (variant == 1) ? (a + 13) % 32 : 31 - a;
          int src_offset = page_offset(a, len, (a + variant) % 2 == 1);
          int dst_offset = page_offset(b, len, (a + variant) % 4 >= 2);
          int src_node = count % 2;
          int dst_node = (count / 2) % 2;
          if (src_offset < 0 || dst_offset < 0) continue;

          // Move some destinations off the 256-byte grid of the source
          if (variant == 1 && dst_offset + 96 + len <= 4096) dst_offset += 96;
          get(src_node, dst_node, count % 16, (count * 7) % 16, src_page(count) + src_offset,
              dst_page(src_node) + dst_offset, len, (count % 3 == 2) ? 0 : CMP_NTF,
              db_mode_e'(count % 3), count % 3 == 2 ? 2 : 0, 0, count % 5 == 0);
          count++;
        end
      wait_done(2_000_000, 20);
    end
    $display("[%0d] %0d gets queued", cycle, count);
  endtask

  // Each atomic kind, compare-and-swap both ways and in both halves
  task automatic test_atomics();
    int routes[3][2] = '{'{0, 1}, '{1, 0}, '{0, 0}};
    for (int r = 0; r < 3; r++) begin
      int src = routes[r][0];
      int dst = routes[r][1];
      longint unsigned word[8];
      logic [63:0] start[8];
      logic [63:0] operand[8];
      int ids[8];
      logic [63:0] expected_old[8];
      logic [63:0] expected_final[8];
      $display("[%0d] atomics node %0d to node %0d", cycle, src, dst);
      for (int i = 0; i < 8; i++) begin
        word[i] = amo_word(dst);
        start[i] = init_word(dst, word[i]);
        operand[i] = random_word();
      end

      // Fetch-add and swap
      atomic(src, dst, 1, 2, CW_CMD_FADD, operand[0], word[0]);
      ids[0] = last_command();
      expected_old[0] = start[0];
      expected_final[0] = start[0] + operand[0];
      atomic(src, dst, 2, 3, CW_CMD_SWAP, operand[1], word[1], DB_AW_FIRST, 0, 0, 1);
      ids[1] = last_command();
      expected_old[1] = start[1];
      expected_final[1] = operand[1];

      // Compare-and-swap that succeeds, low and high half
      cas(src, dst, 3, 4, start[2][31:0], operand[2][31:0], word[2]);
      ids[2] = last_command();
      expected_old[2] = {32'h0, start[2][31:0]};
      expected_final[2] = {start[2][63:32], operand[2][31:0]};
      cas(src, dst, 4, 5, start[3][63:32], operand[3][31:0], word[3] + 4, DB_W_FIRST, 2);
      ids[3] = last_command();
      expected_old[3] = {32'h0, start[3][63:32]};
      expected_final[3] = {operand[3][31:0], start[3][31:0]};

      // Compare-and-swap that fails, low and high half
      cas(src, dst, 5, 6, ~start[4][31:0], operand[4][31:0], word[4]);
      ids[4] = last_command();
      expected_old[4] = {32'h0, start[4][31:0]};
      expected_final[4] = start[4];
      cas(src, dst, 6, 7, ~start[5][63:32], operand[5][31:0], word[5] + 4);
      ids[5] = last_command();
      expected_old[5] = {32'h0, start[5][63:32]};
      expected_final[5] = start[5];

      // Fetch-add of zero and swap with the same value leave the word unchanged
      atomic(src, dst, 7, 8, CW_CMD_FADD, 0, word[6]);
      ids[6] = last_command();
      expected_old[6] = start[6];
      expected_final[6] = start[6];
      atomic(src, dst, 8, 9, CW_CMD_SWAP, start[7], word[7]);
      ids[7] = last_command();
      expected_old[7] = start[7];
      expected_final[7] = start[7];

      // Misaligned targets end at the origin
      atomic(src, dst, 9, 9, CW_CMD_FADD, 1, word[0] + 4);
      atomic(src, dst, 9, 9, CW_CMD_SWAP, 1, word[1] + 1);
      cas(src, dst, 9, 9, 0, 1, word[2] + 2);
      wait_done();

      // Compare with values worked out from the initial words
      for (int i = 0; i < 8; i++) begin
        logic [63:0] seen = mem_word(dst, word[i]);
        if (!model.commands[ids[i]].old_seen)
          tb_error($sformatf("atomic %0d (command %0d) returned no old value", i, ids[i]));
        else if (model.commands[ids[i]].old_value != expected_old[i])
          tb_error($sformatf("atomic %0d old value %h, expected %h", i,
                             model.commands[ids[i]].old_value, expected_old[i]));
        if (seen != expected_final[i])
          tb_error($sformatf("atomic %0d word %h holds %h, expected %h", i, word[i], seen,
                             expected_final[i]));
      end
    end

    // A chain on one word from one context
    begin
      longint unsigned word = amo_word(1);
      $display("[%0d] chain of atomics on one word", cycle);
      for (int i = 0; i < 6; i++) atomic(0, 1, 3, 3, CW_CMD_FADD, i + 1, word);
      atomic(1, 1, 4, 4, CW_CMD_SWAP, 64'h0123_4567_89ab_cdef, word);
      cas(0, 1, 5, 5, 32'h89ab_cdef, 32'h5555_aaaa, word);
      cas(0, 1, 5, 5, 32'h0123_4567, 32'h7777_8888, word + 4);
    end
  endtask

  // Puts, gets and atomics together with backpressure everywhere
  task automatic test_random_mixed();
    int commands = 1500;
    random_mem_timing();
    random_switch_delays(40, 60);
    g_node[0].u_db.bready_gap_percent = 20;
    g_node[1].u_db.bready_gap_percent = 20;
    for (int i = 0; i < commands; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 3);
      if (i % 50 == 49) begin
        $display("[%0d] %0d commands queued", cycle, i + 1);
        tick($urandom_range(400));
      end
    end
  endtask

  // Mixed traffic with read and write errors, disabled contexts and a disabled node
  task automatic test_random_mixed_errors();
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(8, 12);
    for (int n = 0; n < NODES; n++) read_error_range(n, src_page(250), src_page(250) + 4096 * 6);
    for (int phase = 0; phase < 3; phase++) begin
      if (phase == 1) begin
        $display("[%0d] node 1 global enable cleared", cycle);
        set_global_enable(1, 0);
      end
      for (int i = 0; i < 300; i++) begin
        int kind = $urandom_range(99);
        int src_node = $urandom_range(1);
        int dst_node = $urandom_range(1);
        int ctx = $urandom_range(15);
        longint unsigned page = dst_page(src_node);
        if (kind < 45) begin
          random_any(src_node, dst_node, 16, 2);
        end else if (kind < 55) begin
          int page_index = 250 + $urandom_range(5);
          int offset = $urandom_range(2000);
          int len = $urandom_range(2000, 1);
          get(src_node, dst_node, ctx, ctx, src_page(page_index) + offset, page, len);
        end else if (kind < 63) begin
          int block = $urandom_range(15);
          write_error_range(src_node, page + 256 * block, page + 256 * block + 256);
          get(src_node, dst_node, ctx, ctx, src_page(i), page, $urandom_range(4096, 256 * block + 1),
              CMP_NTF);
        end else if (kind < 70) begin
          get(src_node, dst_node, ctx, 40 + ctx, src_page(i), page, $urandom_range(600, 1));
        end else if (kind < 75) begin
          get(src_node, dst_node, ctx, ctx, src_page(i) + 4000, page, $urandom_range(500, 97));
        end else if (kind < 78) begin
          get(src_node, dst_node, ctx, ctx, src_page(i), page, $urandom_range(1) ? 0 : 5000);
        end else if (kind < 83) begin
          atomic(src_node, dst_node, ctx, 40 + ctx, CW_CMD_FADD, 1, amo_word(dst_node));
        end else if (kind < 87) begin
          longint unsigned word = amo_block(dst_node);
          read_error_range(dst_node, word, word + 256);
          atomic(src_node, dst_node, ctx, ctx, CW_CMD_SWAP, random_word(), word);
        end else if (kind < 91) begin
          longint unsigned word = amo_block(dst_node);
          write_error_range(dst_node, word, word + 256);
          atomic(src_node, dst_node, ctx, ctx, CW_CMD_FADD, random_word(), word);
        end else if (kind < 95) begin
          atomic(src_node, dst_node, ctx, ctx, CW_CMD_FADD, 1, amo_word(dst_node) + 4);
        end else begin
          int offset = 32 * $urandom_range(60);
          longint unsigned put_page = dst_page(dst_node);
          write_error_range(dst_node, put_page + offset, put_page + offset + 32);
          put(src_node, dst_node, ctx, ctx, src_page(i), put_page, $urandom_range(4096, offset + 1));
        end
        if (i % 50 == 49) begin
          $display("[%0d] phase %0d: %0d commands queued", cycle, phase, i + 1);
          tick($urandom_range(300));
        end
      end
      wait_done();
      if (phase == 1) begin
        $display("[%0d] node 1 enabled again", cycle);
        set_global_enable(1, 1);
      end
    end
  endtask

  // Compare-and-swaps with one compare value from both nodes in consecutive cycles
  task automatic test_cas_race();
    int first_wins = 0;
    int second_wins = 0;
    mem_timing(10, 10, 4, 4, 0, 0);
    for (int trial = 0; trial < 32; trial++) begin
      longint unsigned word = amo_word(1);
      int half = (trial / 16) % 2;
      logic [63:0] start = init_word(1, word);
      logic [31:0] compare = start[half*32+:32];
      logic [31:0] swap[2];
      int ids[2];
      int winner = -1;
      swap[0] = compare ^ 32'h0f0f_0001;
      swap[1] = compare ^ 32'hf0f0_0002;
      cas(0, 1, 1, 1, compare, swap[0], word + 4 * half, DB_TOGETHER, 0, trial % 4);
      ids[0] = last_command();
      cas(1, 1, 2, 2, compare, swap[1], word + 4 * half, DB_TOGETHER, 0, (trial / 4) % 4);
      ids[1] = last_command();
      wait_done(20000, 10);

      // Exactly one sees the compare value, the other sees the winner's swap value
      for (int k = 0; k < 2; k++)
        if (model.commands[ids[k]].old_seen &&
            model.commands[ids[k]].old_value == {32'h0, compare}) begin
          if (winner >= 0) tb_error($sformatf("trial %0d: both compare-and-swaps succeeded", trial));
          winner = k;
        end
      if (winner < 0) begin
        tb_error($sformatf("trial %0d: neither compare-and-swap succeeded", trial));
      end else begin
        logic [63:0] seen = mem_word(1, word);
        if (model.commands[ids[1-winner]].old_value != {32'h0, swap[winner]})
          tb_error($sformatf("trial %0d: loser saw %h, expected the winner's %h", trial,
                             model.commands[ids[1-winner]].old_value, swap[winner]));
        if (seen[half*32+:32] != swap[winner] || seen[(1-half)*32+:32] != start[(1-half)*32+:32])
          tb_error($sformatf("trial %0d: word holds %h after node %0d won", trial, seen, winner));
        if (winner == 0) first_wins++;
        else second_wins++;
      end
    end
    $display("[%0d] node 0 won %0d races, node 1 won %0d", cycle, first_wins, second_wins);
  endtask

  // A get whose responses come back after its timeout, then reuse of the tag
  task automatic test_get_after_timeout();
    int id;
    int reused = -1;
    longint release_cycle;
    set_timeout(0, 2);
    u_switch.response_delay_from[1] = 20000;
    $display("[%0d] 512-byte get from node 1 with its responses held 20000 cycles, timeout 2",
             cycle);
    get(0, 1, 3, 3, src_page(1), dst_page(0), 512);
    id = last_command();
    release_cycle = cycle + 20000;
    model.expect_timeout(id);

    // A put's ACK and an atomic's response held the same way
    put(0, 1, 4, 4, src_page(2), dst_page(1), 200);
    model.expect_timeout(last_command());
    atomic(0, 1, 5, 5, CW_CMD_FADD, 64'h33, amo_word(1));
    model.expect_timeout(last_command());
    for (int i = 0; i < 4000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    if (model.commands[id].ntf_seen == 0) tb_error("no TIMEOUT outcome within 4000 cycles");
    $display("[%0d] get timed out on tag %0d generation %0d", cycle, model.commands[id].tag,
             model.commands[id].gen);

    // Cycle through every tag with loopback gets, whose responses are not held
    for (int i = 0; i < 300; i++) begin
      get(0, 0, 4 + i % 8, 4 + i % 8, src_page(10 + i), dst_page(0), 64, (i % 2) ? CMP_NTF : 0);
      if (i % 10 == 9) wait_model(50000, id);
    end
    wait_model(50000, id);
    for (int c = id + 1; c < model.commands.size(); c++)
      if (model.commands[c].tag_seen && model.commands[c].tag == model.commands[id].tag &&
          model.commands[c].src_node == 0 && reused < 0)
        reused = c;
    if (reused < 0) tb_error($sformatf("tag %0d was not used again in 300 gets", model.commands[id].tag));
    else
      $display("[%0d] tag %0d used again by command %0d with generation %0d", cycle,
               model.commands[id].tag, reused, model.commands[reused].gen);
    u_switch.response_delay_from[1] = 0;

    // Keep gets in flight while the late responses arrive and are dropped
    while (cycle < release_cycle - 300) tick(16);
    $display("[%0d] loopback gets around the arrival of the late responses", cycle);
    for (int i = 0; i < 60; i++) begin
      get(0, 0, 4 + i % 8, 4 + i % 8, src_page(100 + i), dst_page(0), 300, CMP_NTF);
      if (i % 6 == 5) wait_model(50000, id);
    end
  endtask

  // A put to a node reset while the put's payload sits in its ingress buffer
  task automatic test_put_dest_reset_timeout();
    int id;
    set_timeout(0, 4);
    g_node[1].u_mem.gap_percent = 100;
    $display("[%0d] node 1 host port stalled, 2 KB put from node 0", cycle);
    put(0, 1, 2, 2, src_page(0), dst_page(1), 2048);
    id = last_command();
    for (int i = 0; i < 4000 && !(model.commands[id].packet_seen && u_switch.idle()); i++) tick(1);
    tick(50);
    if (!model.commands[id].packet_seen) tb_error("the put never left node 0");
    reset_node(1, 10);
    g_node[1].u_mem.gap_percent = 0;
    model.expect_exact_timeout(id);
    tick(20);
    setup_node(1, 16, 90);
    for (int i = 0; i < 6000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    if (model.commands[id].ntf_seen == 0) tb_error("put did not end with TIMEOUT within 6000 cycles");
    wait_done();
    check_counters(0);
    clear_counters(0);
    clear_counters(1);
    $display("[%0d] traffic after the reset", cycle);
    for (int i = 0; i < 40; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 1);
    end
  endtask

  // A 4 KB put whose payload leaves over more than the shortest timeout
  task automatic test_gtrk_put_timeout_during_payload();
    set_timeout(0, 1);
    mem_timing(10, 10, 4, 4, 0, 0);
    for (int trial = 0; trial < 3; trial++) begin
      longint span;
      g_node[0].u_mem.read_latency_ramp = 60;
      g_node[0].u_mem.ramp_reads = 0;
      clear_events();
      record_events = 1;
      $display("[%0d] trial %0d: 4 KB put with reads landing 60 cycles apart, timeout 1", cycle,
               trial);
      put(0, 1, 1 + trial, 1, src_page(trial), dst_page(1) + 32 * trial, 4096 - 32 * trial);
      wait_done(40000, 100);
      record_events = 0;
      g_node[0].u_mem.read_latency_ramp = 0;
      if (egress_head_cycles[0].size() != 1 || egress_tail_cycles[0].size() != 1) begin
        tb_error("put packet not seen once");
      end else begin
        span = egress_tail_cycles[0][0] - egress_head_cycles[0][0];
        $display("[%0d] header to last beat %0d cycles", cycle, span);
        if (span < 600) tb_error($sformatf("payload left in %0d cycles, not longer than the timeout", span));
      end
    end
    imm_put(0, 1, 5, 5, 64'h1234, dst_page(1), 8);
  endtask

  // A get whose second burst fails at the responder while the first chunk's write is held
  task automatic test_gtrk_get_nack_after_chunk();
    mem_timing(10, 10, 4, 4, 0, 1);
    read_error_range(1, src_page(60) + 256, src_page(60) + 512);
    g_node[1].u_mem.read_latency_ramp = 300;
    for (int trial = 0; trial < 2; trial++) begin
      int id;
      longint unsigned local_addr = dst_page(0) + 64 * trial;
      g_node[1].u_mem.ramp_reads = 0;
      g_node[0].u_mem.slow_write_lo = local_addr;
      g_node[0].u_mem.slow_write_hi = local_addr + 4096;
      g_node[0].u_mem.slow_write_latency = 800;
      $display("[%0d] trial %0d: 512-byte get, second source burst fails, first write B held 800 cycles",
               cycle, trial);
      get(0, 1, 2, 2, src_page(60) + 64 * trial, local_addr, 512 - 64 * trial, trial ? 0 : CMP_NTF);
      id = last_command();
      wait_done(20000, 100);
      if (model.commands[id].next_offset == 0)
        tb_error("no chunk was sent before the NACK, so the case was not exercised");
      if (model.commands[id].ntf_seen != 1)
        tb_error($sformatf("get ended %0d times", model.commands[id].ntf_seen));
    end
    g_node[0].u_mem.slow_write_latency = 0;
    g_node[1].u_mem.read_latency_ramp = 0;
  endtask

  // An immediate put and a fetch-add to one word, swept across the hazard check
  task automatic test_rsp_amo_put_same_word_race();
    int put_ids[$];
    int add_ids[$];
    logic [63:0] values[$];
    longint unsigned words[$];
    int orders[2] = '{0, 0};
    mem_timing(6, 6, 3, 3, 0, 0);
    for (int order = 0; order < 2; order++)
      for (int route = 0; route < 2; route++)
        for (int delay = 0; delay < 12; delay++) begin
          longint unsigned word = amo_word(1);
          logic [63:0] value = random_word();
          int adder = route;
          words.push_back(word);
          values.push_back(value);
          if (order == 0) begin
            imm_put(0, 1, 1, 1, value, word, 8);
            put_ids.push_back(last_command());
            atomic(adder, 1, 2, 2, CW_CMD_FADD, 64'h100 + delay, word, DB_TOGETHER, 0, delay);
            add_ids.push_back(last_command());
          end else begin
            atomic(adder, 1, 2, 2, CW_CMD_FADD, 64'h100 + delay, word);
            add_ids.push_back(last_command());
            imm_put(0, 1, 1, 1, value, word, 8, DB_TOGETHER, 0, delay);
            put_ids.push_back(last_command());
          end
          wait_done(20000, 5);
        end

    // Memory and the old value must match one order of the two
    foreach (words[i]) begin
      logic [63:0] seen = mem_word(1, words[i]);
      logic [63:0] start = init_word(1, words[i]);
      logic [63:0] addend = model.commands[add_ids[i]].data[63:0];
      logic [63:0] old = model.commands[add_ids[i]].old_value;
      if (old == values[i] && seen == values[i] + addend) orders[0]++;
      else if (old == start && seen == values[i]) orders[1]++;
      else
        tb_error($sformatf("word %h holds %h with old value %h, neither put then add (%h, %h) nor add then put (%h, %h)",
                           words[i], seen, old, values[i], values[i] + addend, start, values[i]));
    end
    $display("[%0d] %0d words: put first %0d, fetch-add first %0d", cycle, words.size(), orders[0],
             orders[1]);
  endtask

  // A get chunk whose write is in flight when the timeout fires
  task automatic test_dr3_timeout_reserved();
    int id;
    longint unsigned local_addr = dst_page(0);
    set_timeout(0, 4);
    mem_timing(10, 10, 4, 4, 0, 1);
    g_node[0].u_mem.slow_write_lo = local_addr;
    g_node[0].u_mem.slow_write_hi = local_addr + 4096;
    g_node[0].u_mem.slow_write_latency = 30000;
    $display("[%0d] 200-byte get, its write B held 30000 cycles, timeout 4", cycle);
    get(0, 1, 6, 6, src_page(3) + 40, local_addr + 16, 200);
    id = last_command();
    model.expect_timeout(id, 0);

    // Take every other tag while the B is held, so a tag freed early would be taken again
    tick(2500);
    $display("[%0d] 300 gets while the first one's write waits for its B", cycle);
    for (int i = 0; i < 300; i++) begin
      get(0, 1, 7 + i % 4, 7 + i % 4, src_page(20 + i % 200), dst_page(0), 32, CMP_NTF);
      if (i % 10 == 9) wait_model(5000, id);
    end
    $display("[%0d] first get %s", cycle, model.commands[id].ntf_seen ? "already ended" :
             "still waiting for its B");
    for (int i = 0; i < 40000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    if (model.commands[id].ntf_seen != 1) tb_error("first get did not end with TIMEOUT once");
    g_node[0].u_mem.slow_write_latency = 0;
  endtask

  // Atomics, immediate puts and puts on a few words from both nodes
  task automatic test_dr10_amo_put_word();
    longint unsigned words[12];
    mem_timing(4, 30, 2, 20, 10);
    switch_delays(6, 6);
    for (int w = 0; w < 12; w++) words[w] = amo_word(w % 2);

    // Spread the operations over two rounds, so no word needs a long serial order search
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        wait_done();
        for (int w = 0; w < 12; w++) words[w] = amo_word(w % 2);
      end
      for (int i = 0; i < 120; i++) begin
        int w = $urandom_range(11);
        int dst = w % 2;
        int src = $urandom_range(1);
        int pick = $urandom_range(7);
        int gap = $urandom_range(3);
        case (pick)
          0, 6: atomic(src, dst, 1, 1, CW_CMD_FADD, $urandom_range(1000, 1), words[w], DB_TOGETHER, 0, gap);
          1, 7: atomic(src, dst, 2, 2, CW_CMD_SWAP, random_word(), words[w], DB_TOGETHER, 0, gap);
          2: begin
            logic [63:0] now = mem_word(dst, words[w]);
            int half = $urandom_range(1);
            cas(src, dst, 3, 3, now[half*32+:32], $urandom, words[w] + 4 * half, DB_TOGETHER, 0, gap);
          end
          3: imm_put(src, dst, 4, 4, random_word(), words[w], 8, DB_TOGETHER, 0, gap);
          4: begin
            int offset = $urandom_range(7);
            int len = $urandom_range(8 - offset, 1);
            imm_put(src, dst, 5, 5, random_word(), words[w] + offset, len, DB_TOGETHER, 0, gap);
          end
          default: put(src, dst, 6, 6, src_page(i), words[w], 8, DB_TOGETHER, 0, gap);
        endcase
        if (i % 20 == 19) tick($urandom_range(100));
      end
    end
  endtask

  // Reset one node with gets and atomics in flight at both ends
  task automatic test_reset_gets(int node);
    int peer = 1 - node;

    // Keep the timeout well above the queueing delay of the traffic below
    for (int n = 0; n < NODES; n++) set_timeout(n, 40);
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    $display("[%0d] gets, atomics and puts both ways", cycle);
    for (int i = 0; i < 200; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      if (i % 3 == 0) random_atomic(src_node, dst_node, 16, 4);
      else if (i % 3 == 1) random_get(src_node, dst_node, 16, 4);
      else random_command(src_node, dst_node, 16, 4);
    end
    tick($urandom_range(400, 150));
    $display("[%0d] %0d gets and atomics from node 0 and %0d from node 1 in flight", cycle,
             model.in_flight(0), model.in_flight(1));
    if (model.in_flight(0) == 0 || model.in_flight(1) == 0)
      tb_error("no gets or atomics in flight at one end when the reset came");
    reset_node(node, 6);

    // The peer's commands end by reply, NACK or timeout
    $display("[%0d] draining", cycle);
    wait_done(200000, 0);
    for (int i = 0; i < 60000 && model.unended(peer, 0) > 0; i += 16) tick(16);
    if (model.unended(peer, 1) > 0) tb_error($sformatf("node %0d commands left without an outcome", peer));
    tick(25000);
    setup_node(node, 16, 140);
    for (int n = 0; n < NODES; n++) set_timeout(n, 40);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    $display("[%0d] traffic after reset", cycle);
    for (int i = 0; i < 120; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 2);
    end
  endtask

  // Accesses in the first cycle after each node's reset, then gets and atomics at once
  task automatic test_first_cycle_get();
    logic [255:0] beats[$];
    logic [255:0] header;
    for (int i = 0; i < 10; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 1);
    end
    wait_done();
    for (int node = 0; node < NODES; node++) begin
      logic [31:0] id_value;
      $display("[%0d] reset node %0d, get doorbell and stale get response in its first cycle",
               cycle, node);
      rst_n[node] = 1'b0;
      model.node_reset(node);
      tick(8);

      // A get response for a context that the reset disabled
      header = '0;
      header[CW_HDR_TYPE_LSB+:4] = CW_PKT_GET_RSP;
      header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = model.node_numbers[node];
      header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = model.node_numbers[1 - node];
      header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = 3;
      header[CW_HDR_INC_LSB+:CW_INC_W] = 8'h44;
      header[CW_HDR_CMD_LSB+:CW_CMD_W] = CW_CMD_GET;
      header[CW_HDR_LEN_LSB+:CW_LEN_W] = 32;
      header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = dst_page(node);
      beats = '{header, 256'h0, random_beat(), 256'h0};
      u_switch.inject_in_reset = 1;
      u_switch.inject(node, 1, beats, u_switch.cycle);
      tick(1);
      u_switch.inject_in_reset = 0;
      if (!(in_valid[node] && in_head[node]))
        tb_error($sformatf("injected head not on node %0d ingress for the first cycle", node));
      rst_n[node] = 1'b1;
      get(node, 1 - node, 0, 0, src_page(0), dst_page(node), 64);
      reg_read(node, reg_offset("CW_REG_ID"), id_value);
      if (id_value != reg_offset("CW_REG_ID_VALUE"))
        tb_error($sformatf("node %0d ID read in the first cycle gave %h", node, id_value));
      wait_done();
      model.counts[node].stale_drop = 1;
      check_counters(node);
      clear_counters(node);
      setup_node(node, 16, 60 + node);

      // Gets and atomics from the node as soon as it is up
      get(node, 1 - node, 1, 1, src_page(1), dst_page(node), 300);
      atomic(node, 1 - node, 2, 2, CW_CMD_FADD, 5, amo_word(1 - node));
      get(1 - node, node, 3, 3, src_page(2), dst_page(1 - node), 700);
      atomic(1 - node, node, 4, 4, CW_CMD_SWAP, 64'h77, amo_word(node));
      wait_done();
    end
    $display("[%0d] traffic after the resets", cycle);
    for (int i = 0; i < 40; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 1);
    end
  endtask

  // 4 KB get bandwidth with 77-cycle host reads at the responder
  task automatic test_perf_get_bandwidth();
    int total = 24;
    real bytes_per_cycle;
    longint span;
    mem_timing(77, 77, 10, 10, 0, 0);
    clear_events();
    record_events = 1;
    for (int i = 0; i < total; i++) get(0, 1, i % 16, i % 16, src_page(i), dst_page(0), 4096);
    wait_done(200000, 100);
    record_events = 0;
    if (ingress_rsp_head_cycles[0].size() != 16 * total || ingress_rsp_tail_cycles[0].size() == 0)
    begin
      tb_error($sformatf("%0d get response packets seen at node 0, expected %0d",
                         ingress_rsp_head_cycles[0].size(), 16 * total));
    end else begin
      span = ingress_rsp_tail_cycles[0][$] - ingress_rsp_head_cycles[0][0] + 1;
      bytes_per_cycle = real'(ingress_rsp_bytes[0]) / real'(span);
      $display("PERF get_bandwidth %0.2f bytes per cycle, %0.1f%% of 32 (limit 90%%)",
               bytes_per_cycle, bytes_per_cycle * 100.0 / 32.0);
      if (bytes_per_cycle < 28.8)
        tb_error($sformatf("4 KB get bandwidth %0.2f bytes per cycle below 28.8", bytes_per_cycle));
    end
  endtask

  // Get and atomic replies that reach the origin after its context changed
  task automatic test_stale_get();
    switch_delays(0, 0);
    for (int variant = 0; variant < 2; variant++) begin
      int ctx = 5 + variant;
      int get_id;
      int amo_id;
      u_switch.response_delay_from[1] = 3000;
      get(0, 1, ctx, 2, src_page(variant), dst_page(0), 512);
      get_id = last_command();
      atomic(0, 1, ctx, 2, CW_CMD_FADD, 9, amo_word(1));
      amo_id = last_command();
      model.expect_stale(get_id);
      model.expect_stale(amo_id);
      $display("[%0d] get and fetch-add from node 0 context %0d, replies held in the switch", cycle,
               ctx);
      for (int i = 0; i < 5000 && !(model.commands[get_id].done && model.commands[amo_id].done); i++)
        tick(1);
      if (!model.commands[get_id].done || !model.commands[amo_id].done)
        tb_error("node 1 did not send every reply");

      // Disable the context, and for the first variant enable it with a new incarnation
      setup_ctx(0, ctx, 0, 1, model.ctx_inc[0][ctx]);
      if (variant == 0) begin
        setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h40);
        $display("[%0d] context %0d enabled again with incarnation %h", cycle, ctx,
                 model.ctx_inc[0][ctx]);
      end else begin
        $display("[%0d] context %0d left disabled", cycle, ctx);
      end
      if (u_switch.queued_beats(1, 1) < 2) tb_error("replies delivered before the context changed");
      u_switch.response_delay_from[1] = 0;
      wait_done();
      reg_expect(0, "CW_REG_CNT_STALE_DROP", 3 * (variant + 1));
      reg_expect(0, "CW_REG_CNT_LATE_DROP", 0);
    end

    // Run context 5 with its new incarnation
    $display("[%0d] get from context 5 after the change", cycle);
    get(0, 1, 5, 2, src_page(9), dst_page(0), 300);
    atomic(0, 1, 5, 2, CW_CMD_SWAP, 64'h5, amo_word(1));
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("get_sizes", test_get_sizes())
  `CW_TB_TEST("atomics", test_atomics())
  `CW_TB_TEST("random_mixed", test_random_mixed())
  `CW_TB_TEST("random_mixed_errors", test_random_mixed_errors())
  `CW_TB_TEST("cas_race", test_cas_race())
  `CW_TB_TEST("get_after_timeout", test_get_after_timeout())
  `CW_TB_TEST("put_dest_reset_timeout", test_put_dest_reset_timeout())
  `CW_TB_TEST("gtrk_put_timeout_during_payload", test_gtrk_put_timeout_during_payload())
  `CW_TB_TEST("gtrk_get_nack_after_chunk", test_gtrk_get_nack_after_chunk())
  `CW_TB_TEST("rsp_amo_put_same_word_race", test_rsp_amo_put_same_word_race())
  `CW_TB_TEST("dr3_timeout_reserved", test_dr3_timeout_reserved())
  `CW_TB_TEST("dr10_amo_put_word", test_dr10_amo_put_word())
  `CW_TB_TEST("reset_gets0", test_reset_gets(0))
  `CW_TB_TEST("reset_gets1", test_reset_gets(1))
  `CW_TB_TEST("first_cycle_get", test_first_cycle_get())
  `CW_TB_TEST("perf_get_bandwidth", test_perf_get_bandwidth())
  `CW_TB_TEST("stale_get", test_stale_get())
