// Directed ordering, reply and reset tests

  function automatic byte unsigned mem_byte(int node, longint unsigned addr);
    return (node == 0) ? g_node[0].u_mem.read_byte(addr) : g_node[1].u_mem.read_byte(addr);
  endfunction

  function automatic logic [63:0] mem_word(int node, longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = mem_byte(node, addr + i);
    return value;
  endfunction

  // Write one 8-byte value through the spare memory model, single beat
  task automatic check_mem_write(logic [6:0] id, longint unsigned addr, logic [63:0] value);
    bit aw_taken = 0;
    bit w_taken = 0;
    int lane = int'(addr & 24);
    check_awid = id;
    check_awaddr = addr[47:0] & ~48'd31;
    check_wdata = 256'(value) << (8 * lane);
    check_wstrb = 32'hff << lane;
    check_awvalid = 1;
    check_wvalid = 1;

    // Ready is sampled at the falling edge ahead of the rising edge that takes it
    while (!(aw_taken && w_taken)) begin
      bit aw_now = check_awvalid && check_awready;
      bit w_now = check_wvalid && check_wready;
      tick(1);
      if (aw_now) begin
        aw_taken = 1;
        check_awvalid = 0;
      end
      if (w_now) begin
        w_taken = 1;
        check_wvalid = 0;
      end
    end
  endtask

  // Show that the memory model reorders B across IDs and commits at B
  task automatic memory_self_test();
    localparam int PAIRS = 16;
    localparam longint unsigned BASE = 48'h0500_0000_0000;
    logic [63:0] first[PAIRS];
    logic [63:0] second[PAIRS];
    int first_position[PAIRS];
    int second_position[PAIRS];
    int id_count[int];
    int older_last = 0;
    int wrong = 0;
    $display("[%0d] memory self-test: %0d write pairs on IDs 1 and 2, %0d pairs on ID 3", cycle,
             PAIRS, PAIRS);
    u_mem_check.commit_on_b = 1;
    u_mem_check.out_of_order = 1;
    u_mem_check.write_latency_min = 1;
    u_mem_check.write_latency_max = 60;
    u_mem_check.gap_percent = 0;
    check_rst_n = 0;
    tick(4);
    check_rst_n = 1;
    tick(2);
    check_b_ids.delete();

    // Issue each pair back to back, letting the previous pairs drain first
    for (int k = 0; k < PAIRS; k++) begin
      tick(64);
      first[k] = random_word();
      second[k] = random_word();
      check_mem_write(7'd1, BASE + 64 * k, first[k]);
      check_mem_write(7'd2, BASE + 64 * k, second[k]);
      check_mem_write(7'd3, BASE + 64 * k + 32, ~first[k]);
      check_mem_write(7'd3, BASE + 64 * k + 32, ~second[k]);
    end
    for (int i = 0; i < 4000 && check_b_ids.size() < 4 * PAIRS; i++) tick(1);
    tick(4);
    if (check_b_ids.size() != 4 * PAIRS)
      tb_error($sformatf("memory self-test got %0d B responses, expected %0d",
                         check_b_ids.size(), 4 * PAIRS));

    // Map the n-th B of an ID to the n-th write of that ID
    foreach (check_b_ids[i]) begin
      int id = int'(check_b_ids[i]);
      int n = id_count.exists(id) ? id_count[id] : 0;
      id_count[id] = n + 1;
      if (id == 1 && n < PAIRS) first_position[n] = i;
      if (id == 2 && n < PAIRS) second_position[n] = i;
    end

    // Check each address holds the value whose B came last
    for (int k = 0; k < PAIRS && check_b_ids.size() == 4 * PAIRS; k++) begin
      logic [63:0] expected = (second_position[k] > first_position[k]) ? second[k] : first[k];
      logic [63:0] seen;
      logic [63:0] same_id;
      for (int i = 0; i < 8; i++) begin
        seen[i*8+:8] = u_mem_check.read_byte(BASE + 64 * k + i);
        same_id[i*8+:8] = u_mem_check.read_byte(BASE + 64 * k + 32 + i);
      end
      if (second_position[k] < first_position[k]) older_last++;
      if (seen != expected) begin
        tb_error($sformatf("memory self-test pair %0d holds %h, its last B was for %h", k, seen,
                           expected));
        wrong++;
      end
      if (same_id != ~second[k]) begin
        tb_error($sformatf("memory self-test ID 3 pair %0d holds %h, expected the later %h", k,
                           same_id, ~second[k]));
        wrong++;
      end
    end
    $display("[%0d] memory self-test: %0d of %0d B responses out of AW order, %0d cross-ID pairs left the older value",
             cycle, u_mem_check.b_reordered, u_mem_check.b_issued, older_last);
    if (u_mem_check.b_reordered == 0) tb_error("memory model issued no B out of AW order");
    if (older_last == 0) tb_error("memory model never committed an older write last");
    check_rst_n = 0;
  endtask

  // Puts from one context to one address land in issue order
  task automatic test_same_address_order();
    localparam int ROUNDS = 6;
    localparam int WORDS = 8;
    longint unsigned imm_page = dst_page(1);
    longint unsigned put_page = dst_page(1);
    longint unsigned free_page = dst_page(1);
    int later_wrong = 0;
    int control_first = 0;
    int control_second = 0;
    int ids = 0;
    mem_timing(10, 30, 1, 60, 10);
    g_node[1].u_mem.commit_on_b = 1;
    $display("[%0d] node 1 memory commits each burst at its B", cycle);

    for (int round = 0; round < ROUNDS; round++) begin
      logic [63:0] first[WORDS];
      logic [63:0] second[WORDS];
      logic [63:0] free_first[WORDS];
      logic [63:0] free_second[WORDS];
      longint unsigned put_dst = put_page + 224 + 512 * (round % 4);
      longint unsigned put_src[2] = '{src_page(2 * round), src_page(2 * round + 1)};
      int bad = 0;
      $display("[%0d] round %0d: %0d immediate put pairs, one 64-byte put pair, %0d free pairs",
               cycle, round, WORDS, WORDS);

      // Queue value A then value B to each word from context 1
      for (int j = 0; j < WORDS; j++) begin
        first[j] = random_word();
        second[j] = random_word();
        imm_put(0, 1, 1, 1, first[j], imm_page + 8 * j, 8);
        imm_put(0, 1, 1, 1, second[j], imm_page + 8 * j, 8);
      end

      // Queue two overlapping 64-byte puts across a chunk boundary
      put(0, 1, 1, 1, put_src[0], put_dst, 64);
      put(0, 1, 1, 1, put_src[1], put_dst + 8, 64);

      // Queue the control, two contexts on two nodes to one word each
      for (int j = 0; j < WORDS; j++) begin
        free_first[j] = random_word();
        free_second[j] = random_word();
        imm_put(0, 1, 2, 2, free_first[j], free_page + 8 * j, 8);
        imm_put(1, 1, 3, 3, free_second[j], free_page + 8 * j, 8);
      end
      wait_done(100000, 100);

      // Check the later value of each ordered pair
      for (int j = 0; j < WORDS; j++) begin
        logic [63:0] seen = mem_word(1, imm_page + 8 * j);
        if (seen != second[j]) begin
          tb_error($sformatf("round %0d word %h holds %h, expected the later %h (earlier %h)",
                             round, imm_page + 8 * j, seen, second[j], first[j]));
          later_wrong++;
        end
      end
      for (int i = 0; i < 72; i++) begin
        byte unsigned expected = (i < 8) ? init_byte(0, put_src[0] + i) :
            init_byte(0, put_src[1] + i - 8);
        if (mem_byte(1, put_dst + i) != expected) bad++;
      end
      if (bad > 0) begin
        tb_error($sformatf("round %0d 64-byte put pair at %h has %0d bytes not from the later put",
                           round, put_dst, bad));
        later_wrong++;
      end

      // Accept either order for the control
      for (int j = 0; j < WORDS; j++) begin
        logic [63:0] seen = mem_word(1, free_page + 8 * j);
        if (seen == free_first[j]) control_first++;
        else if (seen == free_second[j]) control_second++;
        else
          tb_error($sformatf("round %0d free word %h holds %h, neither %h nor %h", round,
                             free_page + 8 * j, seen, free_first[j], free_second[j]));
      end
    end
    $display("[%0d] ordered pairs: %0d rounds, %0d wrong", cycle, ROUNDS, later_wrong);
    $display("[%0d] free pairs: node 0 value last %0d times, node 1 value last %0d times", cycle,
             control_first, control_second);

    // Report reordering at node 1 and prove it with the spare model
    ids = g_node[1].u_mem.ids_seen.num();
    $display("[%0d] node 1 memory: %0d B responses, %0d out of AW order, %0d write IDs used",
             cycle, g_node[1].u_mem.b_issued, g_node[1].u_mem.b_reordered, ids);
    if (ids <= 1)
      $display("[%0d] node 1 wrote with one AXI ID only, so no B could be reordered in this run",
               cycle);
    memory_self_test();
  endtask

  // Replies that reach the origin after the source context changed are dropped
  task automatic test_stale_nack();
    switch_delays(0, 0);
    for (int variant = 0; variant < 3; variant++) begin
      int ctx = (variant == 2) ? 6 : 5;
      int id;
      bit held = 0;
      string reply = (variant == 1) ? "ACK" : "NACK";
      u_switch.response_delay = 3000;
      if (variant == 1) put(0, 1, ctx, 2, src_page(variant), dst_page(1), 64);
      else put(0, 1, ctx, 40, src_page(variant), dst_page(1), 64);
      id = model.commands.size() - 1;
      $display("[%0d] put from node 0 context %0d, its %s held in the switch", cycle, ctx, reply);

      // Wait for the reply to sit in the switch
      for (int i = 0; i < 5000 && !held; i++) begin
        tick(1);
        held = u_switch.queued_beats(1, 1) >= 2;
      end
      if (!held) tb_error($sformatf("%s from node 1 never reached the switch", reply));

      // Disable the context, and for two variants enable it with a new incarnation
      setup_ctx(0, ctx, 0, 1, model.ctx_inc[0][ctx]);
      if (variant < 2) begin
        setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h40);
        $display("[%0d] context %0d enabled again with incarnation %h", cycle, ctx,
                 model.ctx_inc[0][ctx]);
      end else begin
        $display("[%0d] context %0d left disabled", cycle, ctx);
      end
      if (u_switch.queued_beats(1, 1) < 2)
        tb_error($sformatf("%s delivered before the context changed", reply));
      model.reply_dropped(id);
      u_switch.response_delay = 0;
      wait_done();

      // Check the drop and that nothing was counted or captured
      reg_expect(0, "CW_REG_CNT_STALE_DROP", variant + 1);
      reg_expect(0, "CW_REG_CNT_NACK_RX", 0);
      reg_expect(0, "CW_REG_CNT_ACK_RX", 0);
      reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 0);
      reg_expect(0, "CW_REG_ERR_INFO", 0, reg_offset("CW_ERR_INFO_VALID"));
      $display("[%0d] stale %s done, %0d errors so far", cycle, reply, total_errors());
    end

    // Run context 5 with its new incarnation
    $display("[%0d] put from context 5 after the change", cycle);
    put(0, 1, 5, 2, src_page(5), dst_page(1), 64);
    wait_done();
    reg_expect(0, "CW_REG_CNT_ACK_RX", 1);
  endtask

  // Global enable clear at the destination
  task automatic test_node_disabled();
    logic [31:0] expected_info;
    $display("[%0d] node 1 global enable cleared", cycle);
    set_global_enable(1, 0);

    // Doorbells at node 1 are refused
    imm_put(1, 0, 1, 1, 64'h0102_0304_0506_0708, dst_page(0), 8);
    put(1, 0, 2, 2, src_page(0), dst_page(0), 100);

    // Requests to node 1 are answered NACK
    put(0, 1, 1, 1, src_page(1), dst_page(1), 300);
    imm_put(0, 1, 2, 3, 64'h1111_2222_3333_4444, dst_page(1) + 8, 8);
    put(0, 1, 3, 4, src_page(2), dst_page(1) + 4000, 96);
    wait_done();
    expected_info = reg_offset("CW_ERR_INFO_VALID") | 32'h8000 | 32'(CW_ERR_NODE_DISABLED);
    reg_expect(1, "CW_REG_CNT_DB_REJECT", 2);
    reg_expect(1, "CW_REG_CNT_NACK_TX", 3);
    reg_expect(0, "CW_REG_CNT_NACK_RX", 3);
    reg_expect(0, "CW_REG_ERR_INFO", expected_info, 32'h8000_800f);
    reg_expect(0, "CW_REG_ERR_NODE", model.node_numbers[1], 32'hfff);

    // Enable node 1 again and run both ways
    $display("[%0d] node 1 enabled again", cycle);
    set_global_enable(1, 1);
    put(0, 1, 1, 1, src_page(3), dst_page(1), 300);
    imm_put(0, 1, 2, 3, 64'h5555_6666_7777_8888, dst_page(1) + 16, 8);
    put(1, 0, 2, 2, src_page(4), dst_page(0), 100);
  endtask

  // Management immediate put
  task automatic test_mgmt_put();
    longint unsigned register_target = reg_offset("CW_REG_TIMEOUT");
    longint unsigned memory_target = dst_page(1) + 16;
    int beats_before = g_node[1].u_mem.beats_written;
    logic [31:0] expected_info;
    $display("[%0d] management immediate puts from privileged context 3 to node 1", cycle);
    model.mgmt_ok[1][int'(register_target)] = 1;
    db_store(0, db_addr(1, 3, 3, CW_CMD_IMM_PUT, 1, 1), imm_data(64'h5a5a, register_target, 4));
    db_store(0, db_addr(1, 3, 3, CW_CMD_IMM_PUT, 1, 1),
             imm_data(64'h1122_3344_5566_7788, memory_target, 8));

    // Refuse the same doorbell from an unprivileged context
    $display("[%0d] management doorbell from unprivileged context 20", cycle);
    setup_ctx(0, 20, 1, 0, 8'h77);
    db_store(0, db_addr(1, 3, 20, CW_CMD_IMM_PUT, 1, 1), imm_data(64'h99, memory_target, 8));
    wait_done();
    expected_info = reg_offset("CW_ERR_INFO_VALID") | 32'(CW_ERR_BAD_LENGTH) | (32'h3 << 4) |
        (32'(CW_CMD_IMM_PUT) << 12);
    reg_expect(0, "CW_REG_CNT_NACK_RX", 0);
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 1);
    reg_expect(0, "CW_REG_CNT_DB_REJECT", 1);
    reg_expect(1, "CW_REG_CNT_NACK_TX", 0);
    reg_expect(0, "CW_REG_ERR_INFO", expected_info, 32'h8000_ffff);
    reg_expect(1, "CW_REG_TIMEOUT", 32'h5a5a);
    if (g_node[1].u_mem.beats_written != beats_before)
      tb_error($sformatf("node 1 host saw %0d write beats for management puts",
                         g_node[1].u_mem.beats_written - beats_before));
    if (g_node[1].u_mem.written(memory_target)) tb_error("management put wrote node 1 memory");
    set_timeout(1, 0);

    // Send the same context an ordinary immediate put
    $display("[%0d] ordinary immediate put from context 3", cycle);
    imm_put(0, 1, 3, 3, 64'h1122_3344_5566_7788, memory_target, 8);
  endtask

  // Reset the destination with a write burst held mid-way by host W backpressure
  task automatic test_reset_mid_burst();
    int cut_after[3];
    cut_after[0] = 1;
    cut_after[1] = 2 + $urandom_range(4);
    cut_after[2] = 7;
    mem_timing(10, 30, 4, 20, 0);
    for (int trial = 0; trial < 3; trial++) begin
      longint unsigned page = dst_page(1);
      bit stalled = 0;
      int beats;
      int length;
      g_node[1].u_mem.w_stall_after = cut_after[trial];
      $display("[%0d] trial %0d: 256-byte put to node 1, host W held after %0d beats", cycle,
               trial, cut_after[trial]);
      put(0, 1, 1, 1, src_page(trial), page, 256);

      // Wait for the engine to hold W valid against the stall
      for (int i = 0; i < 5000 && !stalled; i++) begin
        tick(1);
        stalled = g_node[1].u_mem.w_stall_after == 0 && g_node[1].axi_wvalid;
      end
      tick(3);
      beats = g_node[1].u_mem.open_burst_beats();
      length = g_node[1].u_mem.open_burst_length();
      if (!stalled || beats <= 0 || beats >= length) begin
        tb_error($sformatf("burst not held mid-way (W valid %0d, %0d of %0d beats)", stalled,
                           beats, length));
      end
      $display("[%0d] reset node 1 with %0d of %0d W beats of its burst sent", cycle, beats,
               length);
      g_node[1].u_mem.w_stall_after = -1;
      reset_node(1, 10);
      tick(20);

      // Bring node 1 back and write to it again
      setup_node(1, 16, 100 + 10 * trial);
      for (int n = 0; n < NODES; n++) clear_counters(n);
      $display("[%0d] puts to node 1 after reset", cycle);
      put(0, 1, 1, 1, src_page(10 + trial), dst_page(1), 256);
      put(0, 1, 2, 2, src_page(20 + trial), dst_page(1) + 40, 1000);
      imm_put(0, 1, 3, 3, random_word(), dst_page(1) + 8, 8);
      put(0, 1, 4, 4, src_page(30 + trial), dst_page(1), 4096);
      put(1, 0, 1, 1, src_page(40 + trial), dst_page(0), 512);
      wait_done();
      for (int n = 0; n < NODES; n++) begin
        check_memory(n);
        check_counters(n);
      end
      $display("[%0d] trial %0d: node 1 memory protocol errors %0d", cycle, trial,
               g_node[1].u_mem.protocol_errors);
    end
  endtask

  // Reset with a register write and read in flight
  task automatic test_reg_reset();
    int delays[4] = '{0, 1, 3, 5};
    for (int trial = 0; trial < 4; trial++) begin
      bit hold = trial >= 2;
      bit both = 0;
      int write_ticket;
      int read_ticket;
      int dropped_before = g_node[1].u_reg.dropped;
      g_node[1].u_reg.hold_response = hold;
      write_ticket = g_node[1].u_reg.issue(1, reg_offset("CW_REG_TIMEOUT"), 32'h1230 + trial);
      read_ticket = g_node[1].u_reg.issue(0, reg_offset("CW_REG_NODE_ID"), 0);

      // Wait until the write and the read have both been handed over
      for (int i = 0; i < 200 && !both; i++) begin
        tick(1);
        both = g_node[1].u_reg.write_in_flight() && g_node[1].u_reg.read_in_flight();
      end
      if (!both) tb_error("register write and read never in flight together");
      tick(delays[trial]);
      if (hold)
        $display("[%0d] reset node 1 %0d cycles after the register handshakes, responses held off",
                 cycle, delays[trial]);
      else
        $display("[%0d] reset node 1 %0d cycles after the register handshakes", cycle,
                 delays[trial]);
      reset_node(1, 6);
      g_node[1].u_reg.hold_response = 0;
      if (!g_node[1].u_reg.finished(write_ticket) || !g_node[1].u_reg.finished(read_ticket))
        tb_error("register access still open after reset");
      void'(g_node[1].u_reg.result(write_ticket));
      void'(g_node[1].u_reg.result(read_ticket));
      $display("[%0d] %0d accesses dropped by the reset", cycle,
               g_node[1].u_reg.dropped - dropped_before);
      if (g_node[1].u_reg.dropped == dropped_before) tb_error("no access was in flight at reset");

      // Leave time for a stray response, then check fresh accesses
      tick(20);
      reg_expect(1, "CW_REG_TIMEOUT", 0);
      reg_expect(1, "CW_REG_NODE_ID", 0);
      reg_write(1, reg_offset("CW_REG_TIMEOUT"), 32'h4560 + trial);
      reg_expect(1, "CW_REG_TIMEOUT", 32'h4560 + trial, 32'hffff);
      setup_node(1, 16, 70 + trial);
    end

    // Run traffic on the recovered node
    $display("[%0d] traffic after the register resets", cycle);
    for (int i = 0; i < 30; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 1);
    end
  endtask

  // Foreign request-VC packets ahead of puts to node 1
  // Type 5 is the send, so the unknown types are 6 and 7.
  task automatic test_foreign_request();
    logic [3:0] types[3] = '{4'h6, 4'h7, 4'h6};
    int flits[3] = '{1, 1, 2};
    logic [255:0] beats[$];
    logic [255:0] header;

    for (int i = 0; i < 3; i++) begin
      header = '0;
      header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = types[i];
      header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = model.node_numbers[1];
      beats.delete();
      beats.push_back(header);
      for (int b = 1; b < 2 * flits[i]; b++) beats.push_back(random_beat());
      $display("[%0d] inject type %0d, %0d flits, to node 1", cycle, types[i], flits[i]);
      u_switch.inject(1, 0, beats, cycle);

      // Count the drop of an unknown type as a clean abort
      if (types[i] != CW_PKT_GET_REQ) model.counts[1].abort_rx++;
      tick(20);
      put(0, 1, 1, 1, src_page(i), dst_page(1), 100 + 200 * i);
    end
    imm_put(0, 1, 2, 2, 64'h0123_4567_89ab_cdef, dst_page(1) + 8, 8);
  endtask
