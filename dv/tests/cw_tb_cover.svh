// Cover point tests

  // Time out one of each command whose replies node 1 holds back
  task automatic test_cover_timeouts();
    int ids[$];
    longint release_cycle;
    set_timeout(0, 2);
    u_switch.response_delay_from[1] = 6000;
    release_cycle = cycle + 6000;
    $display("[%0d] immediate put, notification put, swap and compare-and-swap with replies held",
             cycle);

    // Issue one command of each kind
    imm_put(0, 1, 3, 3, 64'h1122_3344_5566_7788, dst_page(1), 8);
    ids.push_back(last_command());
    ntf_put(0, 1, 4, 4, 64'h55aa, 8'h5a);
    ids.push_back(last_command());
    atomic(0, 1, 5, 5, CW_CMD_SWAP, 64'h77, amo_word(1));
    ids.push_back(last_command());
    cas(0, 1, 6, 6, 32'h0, 32'h99, amo_word(1));
    ids.push_back(last_command());
    foreach (ids[i]) model.expect_timeout(ids[i]);

    // Wait for one TIMEOUT outcome each
    for (int i = 0; i < 4000; i++) begin
      bit all_seen = 1;
      foreach (ids[k]) if (model.commands[ids[k]].ntf_seen == 0) all_seen = 0;
      if (all_seen) break;
      tick(1);
    end
    foreach (ids[k])
      if (model.commands[ids[k]].ntf_seen != 1)
        tb_error($sformatf("command %0d has %0d outcomes, expected one TIMEOUT", ids[k],
                           model.commands[ids[k]].ntf_seen));
    $display("[%0d] every command timed out", cycle);

    // Let the late replies arrive and be dropped
    while (cycle < release_cycle + 500) tick(16);
    u_switch.response_delay_from[1] = 0;
    $display("[%0d] late replies delivered", cycle);
  endtask

  // Tear down a context with one command of each kind queued behind a stalled put
  task automatic test_cover_aborts();
    longint done_cycle;
    mem_timing(4, 12, 2, 8, 0);
    $display("[%0d] requests withheld, one command of each kind queued on node 0 ctx 8", cycle);
    u_switch.hold[0] = 1;
    put(0, 1, 12, 12, src_page(60), dst_page(1), 4096);
    put(0, 1, 12, 12, src_page(61), dst_page(1), 4096);
    tick(400);

    // Queue every command kind on the context, several rounds so that the last ones wait in the
    // command queue when the teardown starts
    for (int round = 0; round < 6; round++) begin
      put(0, 1, 8, 8, src_page(1 + round), dst_page(1), 256);
      get(0, 1, 8, 8, src_page(10 + round), dst_page(0), 256);
      imm_put(0, 1, 8, 8, 64'h4242 + round, dst_page(1), 8);
      ntf_put(0, 1, 8, 8, 64'h1234 + round, 8'h12);
      atomic(0, 1, 8, 8, CW_CMD_FADD, 64'h3, amo_word(1));
      atomic(0, 1, 8, 8, CW_CMD_SWAP, 64'h4, amo_word(1));
      cas(0, 1, 8, 8, 32'h0, 32'h5, amo_word(1));
    end
    while (!drivers_idle()) tick(1);
    tick(20);

    // Tear down, then let the requests go
    start_teardown(0, 8);
    tick(200);
    u_switch.hold[0] = 0;
    wait_teardown(0, 8, 40000, done_cycle);
    wait_model(50000);
  endtask

  // Refuse atomics and a notification put at node 1, by a disabled context and by errors on the
  // target word
  task automatic test_cover_refusals();
    longint unsigned word;

    // Disabled destination context
    $display("[%0d] notification put, swap and compare-and-swap to disabled node 1 ctx 9", cycle);
    setup_ctx(1, 9, 0, 1, 8'd10);
    ntf_put(0, 1, 9, 9, 64'h1, 8'h1);
    atomic(0, 1, 9, 9, CW_CMD_SWAP, 64'h2, amo_word(1));
    cas(0, 1, 9, 9, 32'h0, 32'h3, amo_word(1));
    wait_done(40000, 100);

    // Read errors on the target word
    $display("[%0d] fetch-add and compare-and-swap on words that fail to read", cycle);
    word = amo_word(1);
    read_error_range(1, word, word + 8);
    atomic(0, 1, 2, 2, CW_CMD_FADD, 64'h5, word);
    word = amo_word(1);
    read_error_range(1, word, word + 8);
    cas(0, 1, 3, 3, 32'h0, 32'h6, word);
    wait_done(40000, 100);

    // Write errors on the target word, the compare value matching so the swap writes
    $display("[%0d] swap and compare-and-swap on words that fail to write", cycle);
    word = amo_word(1);
    write_error_range(1, word, word + 8);
    atomic(0, 1, 4, 4, CW_CMD_SWAP, 64'h7, word);
    word = amo_word(1);
    write_error_range(1, word, word + 8);
    cas(0, 1, 5, 5, 32'(init_word(1, word)), 32'h8, word);
    wait_done(40000, 100);
  endtask

  // Take slot requests beside record reports of the same ring. Node 1 holds the B of every
  // record, so the reports reach the receive unit in one burst when the hold ends, and the sends
  // held at the switch arrive during that burst.
  task automatic test_cover_slot_burst();
    localparam int CTX = 5;
    localparam int SRC_CTX = 6;
    localparam int RECV_LOG = 7;
    localparam int HELD = 24;
    localparam int ROUNDS = 4;
    logic [31:0] status;
    int index = 0;
    mem_timing(2, 2, 2, 2, 0);
    switch_delays(0, 0);
    setup_recv(1, CTX, RECV_LOG);

    for (int round = 0; round < ROUNDS; round++) begin
      longint start;

      // Hold the B of the next record and of every record written behind it
      $display("[%0d] round %0d: %0d sends with their record B held", cycle, round, HELD);
      g_node[1].u_mem.b_hold_lo = recv_slot_addr(1, CTX, index) + CW_RECV_REC_OFS;
      g_node[1].u_mem.b_hold_hi = recv_slot_addr(1, CTX, index) + CW_RECV_REC_OFS + 16;
      g_node[1].u_mem.b_hold = 1;
      for (int k = 0; k < HELD; k++) send(0, 1, SRC_CTX, CTX, random_message());
      start = cycle;
      do begin
        tick(32);
        reg_read(1, ctx_offset(CTX, "CW_CTX_RECV_STATUS"), status);
      end while (int'(status[31:16]) < HELD && cycle - start < 20000);
      tick(200);
      reg_read(1, ctx_offset(CTX, "CW_CTX_RECV_STATUS"), status);
      if (int'(status[31:16]) != HELD || status[1])
        tb_error($sformatf("RECV_STATUS %h with %0d records held, expected %0d owed", status, HELD,
                           HELD));

      // Queue more sends behind the switch, then let them and the held B go together
      $display("[%0d] %0d more sends held at the switch, released %0d cycles before the B",
               cycle, HELD, 8 * round);
      u_switch.hold[0] = 1;
      for (int k = 0; k < HELD; k++) send(0, 1, SRC_CTX, CTX, random_message());
      while (!drivers_idle()) tick(1);
      tick(300);
      u_switch.hold[0] = 0;
      tick(8 * round);
      g_node[1].u_mem.b_hold = 0;
      wait_done(40000, 100);

      // Every slot written in order, the ring drained, the slots returned
      check_recv(1);
      index += 2 * HELD;
      reg_read(1, ctx_offset(CTX, "CW_CTX_RECV_STATUS"), status);
      if (!status[1] || status[31:16] != 0)
        tb_error($sformatf("RECV_STATUS %h after the burst, expected drained", status));
      recv_read_write(1, CTX, index);
    end
    check_counters(0);
    check_counters(1);
    send_finish();
  endtask

  `CW_TB_TEST("cover_timeouts", test_cover_timeouts())
  `CW_TB_TEST("cover_aborts", test_cover_aborts())
  `CW_TB_TEST("cover_refusals", test_cover_refusals())
  `CW_TB_TEST("cover_slot_burst", test_cover_slot_burst())
