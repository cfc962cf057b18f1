// Design review cases

  // Replace the error that the model predicts for a NACKed command
  function automatic void expect_nack_code(int id, int code);
    int node = model.commands[id].src_node;
    for (int i = model.error_events[node].size() - 1; i >= 0; i--)
      if (model.error_events[node][i].remote &&
          model.error_events[node][i].code == model.commands[id].err &&
          model.error_events[node][i].ctx == model.commands[id].src_ctx &&
          model.error_events[node][i].addr == model.commands[id].dst_addr) begin
        model.error_events[node][i].code = code;
        break;
      end
    model.commands[id].err = code;
    model.commands[id].ntf_err = code;
  endfunction

  function automatic int error_entries();
    int total = 0;
    foreach (model.err_seen[code]) total += model.err_seen[code];
    return total;
  endfunction

  // A 4 KB put poisoned after its header left, with a destination fault ahead of the abort.
  // Whether the write error's B reaches the destination before the abort flit is set by the
  // memory latencies only (chunk 1 completes about 100 cycles ahead of the last chunk).
  task automatic test_dr4_poison_second_fault();
    int ids[2];
    int codes[2] = '{CW_ERR_WRITE, CW_ERR_XLAT_FAULT};
    mem_timing(40, 40, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);

    // Write error on chunk 1, translation bypassed
    begin
      longint unsigned source = src_page(5);
      longint unsigned target = dst_page(1);
      read_error_range(0, source + 3840, source + 3872);
      write_error_range(1, target + 256, target + 288);
      $display("[%0d] 4 KB put, last source burst fails, destination chunk 1 write fails", cycle);
      put_ntf(0, 1, 1, 1, source, target, 4096, CMP_NTF);
      ids[0] = last_command();
      if (!model.commands[ids[0]].abort)
        tb_error("the put is not predicted to end with an abort flit");
      expect_nack_code(ids[0], CW_ERR_WRITE);
      wait_done(40000, 100);
    end

    // Destination page without write permission, translated at both ends
    begin
      longint unsigned source = xlat_page(0, 2, 1, 0);
      longint unsigned target = xlat_page(1, 2, 1, 0);
      longint unsigned frame = model.xlat.frame_of(0, source >> 12) << 12;
      read_error_range(0, frame + 3840, frame + 3872);
      $display("[%0d] 4 KB put, last source burst fails, destination page not writable", cycle);
      db_store(0, db_addr(1, 2, 2, CW_CMD_PUT, 0, 0, 0, CMP_NTF), put_data(source, target, 4096));
      ids[1] = last_command();
      if (!model.commands[ids[1]].abort || !model.commands[ids[1]].dst_fault)
        tb_error("the translated put is not predicted to abort and fault at the destination");
      expect_nack_code(ids[1], CW_ERR_XLAT_FAULT);
      wait_done(40000, 100);
    end

    // Check one outcome each, from the destination's single NACK
    foreach (ids[i]) begin
      if (model.commands[ids[i]].ntf_seen != 1)
        tb_error($sformatf("put %0d has %0d outcomes, expected one %s entry", ids[i],
                           model.commands[ids[i]].ntf_seen, err_name(codes[i])));
      if (!model.commands[ids[i]].packet_seen)
        tb_error($sformatf("put %0d never left node 0", ids[i]));
    end
    if (model.err_seen[CW_ERR_READ] != 0)
      tb_error($sformatf("%0d READ error entries at the origin", model.err_seen[CW_ERR_READ]));
    if (model.kind_seen[1][CW_NE_KIND_CMP] != 0)
      tb_error($sformatf("%0d completer entries at node 1", model.kind_seen[1][CW_NE_KIND_CMP]));
    reg_expect(0, "CW_REG_CNT_NACK_RX", 2);
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 0);
    reg_expect(1, "CW_REG_CNT_NACK_TX", 2);
    reg_expect(1, "CW_REG_CNT_ABORT_RX", 2);
    reg_expect(0, "CW_REG_ERR_INFO", reg_offset("CW_ERR_INFO_VALID") | 32'h8000 | (1 << 4) |
               (CW_CMD_PUT << 12) | CW_ERR_WRITE);

    // Run a clean put on each path afterwards
    put(0, 1, 3, 3, src_page(9), dst_page(1), 4096);
    xput(0, 1, 2, 2, xlat_page(0, 2, 1, 0), xlat_page(1, 2, 0, 1) + 64, 2048);
  endtask

  // A context torn down and enabled again while a NACK of its old incarnation is held in the
  // switch. The test cannot choose the tag a new command takes, so it sends loopback commands one
  // at a time until one takes the old tag, and holds that one while the stale NACK arrives.
  task automatic test_dr2_reenable_nack_in_flight();
    int ctx = 5;
    int stale_id;
    int reuse_id = -1;
    int tag;
    int errors_before;
    int later[$];
    longint done_cycle;
    longint unsigned loop_page = dst_page(0);
    switch_delays(0, 0);
    set_timeout(0, 4);

    // Send a put to a disabled context and hold its NACK
    u_switch.hold[1] = 1;
    put(0, 1, ctx, 40, src_page(3), dst_page(1), 64);
    stale_id = last_command();
    model.expect_aborted(stale_id, 2);
    $display("[%0d] put from node 0 ctx %0d to a disabled context, NACK held in the switch", cycle,
             ctx);
    for (int i = 0; i < 5000 && u_switch.queued_beats(1, 1) < 2; i++) tick(1);
    if (u_switch.queued_beats(1, 1) < 2) tb_error("the NACK never reached the switch");
    tag = model.commands[stale_id].tag;

    // Tear the context down, which ends the busy tag long before its timeout
    start_teardown(0, ctx);
    wait_teardown(0, ctx, 20000, done_cycle);
    if (model.commands[stale_id].ntf_seen != 1)
      tb_error($sformatf("put has %0d outcomes after the teardown, expected one ABORTED",
                         model.commands[stale_id].ntf_seen));
    if (u_switch.queued_beats(1, 1) < 2) tb_error("the NACK left the switch during the teardown");

    // Stop timeouts, because replies stay held behind the NACK for the rest of the test
    set_timeout(0, 0);

    // Enable the context again under a new incarnation
    setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h40);
    $display("[%0d] ctx %0d enabled again with incarnation %h, old tag %0d", cycle, ctx,
             model.ctx_inc[0][ctx], tag);
    errors_before = error_entries();
    put_ntf(0, 1, ctx, 2, src_page(4), dst_page(1), 300, CMP_NTF);
    later.push_back(last_command());
    get(0, 1, ctx, 2, src_page(6), dst_page(0), 200);
    later.push_back(last_command());

    // Send loopback puts until one takes the old tag, and keep that one in the switch
    for (int i = 0; i < 300 && reuse_id < 0; i++) begin
      int id;
      u_switch.hold[0] = 1;
      imm_put(0, 0, ctx, ctx, random_word(), loop_page + 8 * i, 8);
      id = last_command();
      wait_sent(id);
      if (model.commands[id].tag_seen && model.commands[id].tag == tag) begin
        reuse_id = id;
      end else begin
        u_switch.hold[0] = 0;
        for (int k = 0; k < 500 && !(model.commands[id].done && u_switch.queued_beats(0, 0) == 0 &&
                                     u_switch.queued_beats(0, 1) == 0); k++)
          tick(1);
      end
    end
    if (reuse_id < 0) begin
      tb_error($sformatf("tag %0d was not taken again in 300 commands", tag));
      u_switch.hold[0] = 0;
    end else begin
      $display("[%0d] command %0d holds tag %0d generation %0d, releasing the stale NACK", cycle,
               reuse_id, tag, model.commands[reuse_id].gen);
    end

    // Deliver the stale NACK while the new owner of the tag waits
    u_switch.hold[1] = 0;
    for (int i = 0; i < 2000 && u_switch.queued_beats(1, 1) > 0; i++) tick(1);
    tick(200);
    reg_expect(0, "CW_REG_CNT_STALE_DROP", 1);
    reg_expect(0, "CW_REG_CNT_LATE_DROP", 0);
    reg_expect(0, "CW_REG_CNT_NACK_RX", 0);
    if (error_entries() != errors_before)
      tb_error("an error entry was written when the stale NACK arrived");
    u_switch.hold[0] = 0;
    wait_done(20000);

    // Check the new commands ended normally and no error reached the context
    if (error_entries() != errors_before)
      tb_error($sformatf("%0d error entries after the context was enabled again",
                         error_entries() - errors_before));
    if (reuse_id >= 0) later.push_back(reuse_id);
    foreach (later[i])
      if (!model.commands[later[i]].done || model.commands[later[i]].failed)
        tb_error($sformatf("command %0d did not end normally", later[i]));
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 1);
    reg_expect(0, "CW_REG_ERR_INFO", reg_offset("CW_ERR_INFO_VALID") | (ctx << 4) |
               (CW_CMD_PUT << 12) | CW_ERR_ABORTED);
    put(0, 1, ctx, 2, src_page(7), dst_page(1), 1024);
  endtask

  // A get whose only chunk misses in the origin TLB, with the timeout firing during the walk.
  // The timeout cycle is not visible at the pins. It is bounded by TIMEOUT units plus one scan,
  // and the walk is held far beyond that bound. The filler gets cannot be made to reach the
  // reserved tag: their replies queue behind the walk, so only as many take tags as the network
  // buffers hold. A tag freed early therefore shows as an early TIMEOUT entry, which is checked.
  task automatic test_dr3_timeout_walk_in_flight();
    localparam int WALK_LATENCY = 6000;
    localparam int TIMEOUT_UNITS = 2;
    int id;
    int tag;
    int reuse_id = -1;
    int fillers_tagged = 0;
    longint sent_cycle;
    longint entry_cycle;
    longint chunk_b = -1;
    bit chunk_written = 0;
    longint unsigned local_frame;
    longint walk_cycle;
    longint walk_end;
    longint unsigned remote;
    longint unsigned local_page;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    remote = xlat_page(1, 6, 1, 0);
    local_page = xlat_page(0, 6, 0, 1);
    local_frame = model.xlat.frame_of(0, local_page >> 12) << 12;
    slow_walks(0, WALK_LATENCY);
    set_timeout(0, TIMEOUT_UNITS);

    // Send the get and wait for the walk of its local page
    $display("[%0d] 200-byte get, origin table reads held %0d cycles, timeout %0d", cycle,
             WALK_LATENCY, TIMEOUT_UNITS);
    xget(0, 1, 6, 6, remote + 40, local_page + 16, 200);
    id = last_command();
    model.expect_timeout(id, 0);
    wait_sent(id);
    sent_cycle = cycle;
    tag = model.commands[id].tag;
    wait_walk(0);
    walk_cycle = cycle;
    $display("[%0d] tag %0d: chunk claimed and walking since %0d cycles after the request", cycle,
             tag, walk_cycle - sent_cycle);

    // Let the timeout pass, then stop further timeouts so the fillers cannot time out
    while (cycle < sent_cycle + 256 * (TIMEOUT_UNITS + 4)) tick(8);
    set_timeout(0, 0);
    if (walks_seen(0, 1) == 0) tb_error("the walk returned before the timeout had passed");
    if (model.commands[id].ntf_seen != 0) tb_error("the get ended while its walk was in flight");

    // Send fillers while the write is reserved
    $display("[%0d] 300 gets while the first one's chunk waits for its translation", cycle);
    for (int i = 0; i < 300; i++)
      get(0, 1, 7 + i % 4, 7 + i % 4, src_page(20 + i % 200), dst_page(0), 32, CMP_NTF);
    while (!drivers_idle() && walks_seen(0, 1) > 0) tick(4);
    if (walks_seen(0, 1) == 0) tb_error("the walk returned before every filler was accepted");
    if (model.commands[id].ntf_seen != 0) tb_error("the get ended while its walk was in flight");
    while (walks_seen(0, 1) > 0) tick(4);
    walk_end = cycle;
    for (int c = id + 1; c < model.commands.size(); c++)
      if (model.commands[c].tag_seen) fillers_tagged++;
    $display("[%0d] %0d fillers took a tag while the write was reserved", cycle, fillers_tagged);
    $display("[%0d] walk done %0d cycles after the request, timeout bound %0d", cycle,
             walk_end - sent_cycle, 256 * (TIMEOUT_UNITS + 1));

    // Check the TIMEOUT entry follows the B of the reserved write
    for (int i = 0; i < 40000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    entry_cycle = cycle;
    foreach (cw_tb_xlat_pkg::access_log[0][i])
      if (cw_tb_xlat_pkg::access_log[0][i].write &&
          (cw_tb_xlat_pkg::access_log[0][i].addr & ~longint'(4095)) == local_frame) begin
        chunk_written = 1;
        chunk_b = cw_tb_xlat_pkg::access_log[0][i].finish;
      end
    $display("[%0d] chunk written %0d, its B at %0d, TIMEOUT entry at %0d", cycle, chunk_written,
             chunk_b, entry_cycle);
    if (chunk_written && (chunk_b < 0 || entry_cycle <= chunk_b))
      tb_error("TIMEOUT entry written before the B of the reserved chunk");
    wait_model(40000);
    if (model.commands[id].ntf_seen != 1) tb_error("the get did not end with TIMEOUT once");

    // A new get takes the freed tag
    for (int i = 0; i < 300 && reuse_id < 0; i++) begin
      get(0, 0, 8, 8, src_page(100 + i % 100), dst_page(0), 64, CMP_NTF);
      wait_sent(last_command());
      if (model.commands[last_command()].tag == tag) reuse_id = last_command();
    end
    if (reuse_id < 0) begin
      tb_error($sformatf("tag %0d was not taken again in 300 gets", tag));
    end else begin
      wait_model(20000);
      $display("[%0d] command %0d took tag %0d with generation %0d and had %0d outcome", cycle,
               reuse_id, tag, model.commands[reuse_id].gen, model.commands[reuse_id].ntf_seen);
      if (model.commands[reuse_id].ntf_seen != 1 || model.commands[reuse_id].failed)
        tb_error("the get on the reused tag did not complete once");
    end
    slow_walks(0, 0);
    cw_tb_xlat_pkg::access_log_on = 0;
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("dr4_poison_second_fault", test_dr4_poison_second_fault())
  `CW_TB_TEST("dr2_reenable_nack_in_flight", test_dr2_reenable_nack_in_flight())
  `CW_TB_TEST("dr3_timeout_walk_in_flight", test_dr3_timeout_walk_in_flight())
