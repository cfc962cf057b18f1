// Node number tests

  // Renumber both nodes through NODE_ID while nothing is in flight
  task automatic use_node_numbers(int first, int second);
    set_node_numbers(first, second);
    for (int n = 0; n < NODES; n++) begin
      reg_write(n, reg_offset("CW_REG_NODE_ID"), model.node_numbers[n]);
      reg_expect(n, "CW_REG_NODE_ID", model.node_numbers[n], 32'hfff);
    end
    $display("[%0d] node 0 is number %0d, node 1 is number %0d", cycle, first, second);
  endtask

  // Queue every command once from one node to another, each with every notification enable
  function automatic void nodes_every_command(int src, int dst, int ctx, int page, bit irq);
    longint unsigned add_word = amo_word(dst);
    longint unsigned swap_word = amo_word(dst);
    longint unsigned cas_word = amo_word(dst);
    logic [63:0] start = init_word(dst, cas_word);
    put_ntf(src, dst, ctx, ctx + 2, src_page(page), dst_page(dst) + 40, 300 + 200 * irq, ALL_NTF,
            irq);
    imm_ntf(src, dst, ctx, ctx + 2, random_word(), dst_page(dst) + 16, 8, ALL_NTF, irq);
    get(src, dst, ctx, ctx + 2, src_page(page + 1), dst_page(src) + 24, 600, ALL_NTF, DB_TOGETHER,
        0, 0, irq);
    random_ntf_put(src, dst, ctx, ctx + 2, ALL_NTF, irq);
    amo_ntf(src, dst, ctx, ctx + 2, CW_CMD_FADD, 64'h11, add_word, ALL_NTF, irq);
    amo_ntf(src, dst, ctx, ctx + 2, CW_CMD_SWAP, random_word(), swap_word, ALL_NTF, irq);
    db_store(src, db_addr(dst, ctx + 2, ctx, CW_CMD_CAS, 1, 0, irq, ALL_NTF),
             cas_data(start[31:0], 32'h5a5a_0000 | page, cas_word));
  endfunction

  // Check the peer node of the entry a notification put leaves at its destination
  task automatic nodes_check_peer(int src, int dst, int ctx);
    int first_index = model.rings[dst][ctx].write_index;
    logic [127:0] entry;
    random_ntf_put(src, dst, ctx, ctx, 0);
    wait_done();
    if (model.rings[dst][ctx].write_index != first_index + 1) begin
      tb_error($sformatf("notification put wrote %0d entries at node %0d ctx %0d",
                         model.rings[dst][ctx].write_index - first_index, dst, ctx));
      return;
    end
    entry = ring_slot(dst, ctx, first_index);
    if (entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] != model.node_numbers[src])
      tb_error($sformatf("entry at node %0d names peer %0d, expected %0d", dst,
                         entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W], model.node_numbers[src]));
  endtask

  // Every command with notifications on all four routes, then random traffic
  task automatic test_nodes_mixed(int first, int second);
    int routes[4][2] = '{'{0, 1}, '{1, 0}, '{0, 0}, '{1, 1}};
    longint unsigned local_page;
    logic [31:0] value;
    use_node_numbers(first, second);
    mem_timing(4, 24, 2, 16, 10);
    switch_delays(12, 16);
    for (int n = 0; n < NODES; n++) begin
      set_irq_mod(n, 5, 2, 0);
      set_irq_mod(n, 7, 2, 0);
    end

    // Run each command kind on each route
    foreach (routes[r]) begin
      int src = routes[r][0];
      int dst = routes[r][1];
      $display("[%0d] node %0d to node %0d: every command with every notification", cycle,
               model.node_numbers[src], model.node_numbers[dst]);
      nodes_every_command(src, dst, 5, 8 * r, 1);
      nodes_every_command(src, dst, 6, 8 * r + 4, 0);
    end
    wait_done();
    for (int n = 0; n < NODES; n++)
      for (int k = CW_NE_KIND_REQ; k <= CW_NE_KIND_CMP; k++)
        if (model.kind_seen[n][k] == 0)
          tb_error($sformatf("node %0d saw no %s entry", n, model.kind_name(k)));

    // Mix random commands over both nodes and loopback
    $display("[%0d] 120 random commands between numbers %0d and %0d", cycle, first, second);
    for (int i = 0; i < 120; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 3);
      if (i % 40 == 39) tick($urandom_range(200));
    end
    wait_done();

    // Read the peer numbers back from the rings and a remote NODE_ID
    nodes_check_peer(0, 1, 9);
    nodes_check_peer(1, 0, 9);
    local_page = dst_page(0);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_NODE_ID"), local_page, second);
    wait_done();
    value = {g_node[0].u_mem.read_byte(local_page + 3), g_node[0].u_mem.read_byte(local_page + 2),
             g_node[0].u_mem.read_byte(local_page + 1), g_node[0].u_mem.read_byte(local_page)};
    if (value != second)
      tb_error($sformatf("management get of node 1's NODE_ID wrote %0d, expected %0d", value,
                         second));

    // Capture a NACK from each node and its peer number
    for (int n = 0; n < NODES; n++) clear_counters(n);
    put(0, 1, 3, 40, src_page(60), dst_page(1), 64);
    put(1, 0, 3, 40, src_page(61), dst_page(0), 64);
    wait_done();
    reg_expect(0, "CW_REG_ERR_NODE", second, 32'hfff);
    reg_expect(1, "CW_REG_ERR_NODE", first, 32'hfff);
  endtask

  // Queue a short command between the two nodes, one that ends well inside the timeout
  function automatic void nodes_short_command(int contexts);
    int src = $urandom_range(1);
    int dst = $urandom_range(1);
    int src_ctx = $urandom_range(contexts - 1);
    int dst_ctx = $urandom_range(contexts - 1);
    int pick = $urandom_range(2);
    if (pick == 0) begin
      random_atomic(src, dst, contexts, 3);
    end else if (pick == 1) begin
      logic [63:0] value = random_word();
      int word_index = $urandom_range(511);
      imm_put(src, dst, src_ctx, dst_ctx, value, dst_page(dst) + 8 * word_index, 8);
    end else begin
      int page_index = $urandom_range(255);
      int src_offset = $urandom_range(3840);
      int dst_offset = $urandom_range(3840);
      int len = $urandom_range(256, 1);
      put(src, dst, src_ctx, dst_ctx, src_page(page_index) + src_offset, dst_page(dst) + dst_offset,
          len);
    end
  endfunction

  // Commands to node numbers that no node has. The specification gives the switch no rule for
  // them, so the switch model drops them, and each command must end once with TIMEOUT at its
  // origin, naming the absent node, while traffic between the two nodes carries on.
  task automatic test_nodes_absent();
    int absent[3] = '{4094, 682, 0};
    int commands[7] = '{CW_CMD_PUT, CW_CMD_IMM_PUT, CW_CMD_NTF_PUT, CW_CMD_GET, CW_CMD_FADD,
                        CW_CMD_SWAP, CW_CMD_CAS};
    int ids[$];
    int ended;
    logic [31:0] peer;
    use_node_numbers(4095, 2730);
    u_switch.drop_absent = 1;
    model.absent_allowed = 1;
    mem_timing(4, 20, 2, 12, 10);
    switch_delays(8, 12);
    for (int n = 0; n < NODES; n++) set_timeout(n, 4);

    // Send one of each command to each absent number, among traffic between the nodes
    foreach (absent[a]) begin
      int src = a % 2;
      int ctx = 10 + a;
      $display("[%0d] node %0d sends every command to absent node %0d", cycle,
               model.node_numbers[src], absent[a]);
      foreach (commands[c]) begin
        logic [127:0] data;
        longint unsigned target = AMO_BASE + 64 * (8 * a + c);
        case (commands[c])
          CW_CMD_PUT: data = put_data(src_page(40 + a), dst_page(src), 200);
          CW_CMD_IMM_PUT: data = imm_data(64'h1234_5678, target, 8);
          CW_CMD_NTF_PUT: data = 128'h77;
          CW_CMD_GET: data = get_data(src_page(44 + a), dst_page(src) + 64, 300);
          CW_CMD_CAS: data = cas_data(32'h0, 32'h1, target);
          default: data = amo_data(64'h5, target);
        endcase
        db_push(src, db_addr(absent[a], ctx, ctx, commands[c], 1, 0, 0, ALL_NTF), data);
        ids.push_back(last_command());
        model.expect_timeout(last_command(), 0);
        nodes_short_command(8);
      end
    end

    // Wait for one TIMEOUT outcome each
    for (int i = 0; i < 6000; i++) begin
      ended = 0;
      foreach (ids[k]) if (model.commands[ids[k]].ntf_seen > 0) ended++;
      if (ended == ids.size()) break;
      tick(1);
    end
    foreach (ids[k])
      if (model.commands[ids[k]].ntf_seen != 1)
        tb_error($sformatf("command %0d to node %0d has %0d outcomes, expected one TIMEOUT",
                           ids[k], model.commands[ids[k]].dst_number,
                           model.commands[ids[k]].ntf_seen));
    $display("[%0d] %0d of %0d commands to absent nodes ended", cycle, ended, ids.size());
    if (u_switch.packets_absent != ids.size())
      tb_error($sformatf("switch dropped %0d packets to absent nodes, expected %0d",
                         u_switch.packets_absent, ids.size()));

    // Check the capture names an absent node
    for (int n = 0; n < NODES; n++) begin
      bit named = 0;
      reg_read(n, reg_offset("CW_REG_ERR_NODE"), peer);
      foreach (absent[a]) if (a % 2 == n && peer[11:0] == absent[a]) named = 1;
      if (!named)
        tb_error($sformatf("node %0d ERR_NODE = %0d, expected an absent node it sent to", n,
                           peer[11:0]));
    end

    // Reuse the contexts and tags between the two nodes. Long gets behind other traffic can take
    // longer than the timeout, so it is turned off.
    for (int n = 0; n < NODES; n++) set_timeout(n, 0);
    $display("[%0d] traffic on the same contexts after the timeouts", cycle);
    for (int i = 0; i < 60; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 3);
    end
  endtask

  `CW_TB_TEST("nodes_4095_2730", test_nodes_mixed(4095, 2730))
  `CW_TB_TEST("nodes_0_4095", test_nodes_mixed(0, 4095))
  `CW_TB_TEST("nodes_absent", test_nodes_absent())
