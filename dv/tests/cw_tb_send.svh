// Send and receive tests

  // Read a slot's record back from host memory
  function automatic logic [127:0] recv_record_at(int node, int ctx, int index);
    logic [127:0] record;
    longint unsigned slot = recv_slot_addr(node, ctx, index);
    for (int b = 0; b < 16; b++) record[b*8+:8] = mem_byte(node, slot + CW_RECV_REC_OFS + b);
    return record;
  endfunction

  // Check one slot from the test's own bookkeeping, independent of the model
  function automatic void expect_slot(int node, int ctx, int index, logic [511:0] msg,
                                      int src_node, int src_ctx);
    longint unsigned slot = recv_slot_addr(node, ctx, index);
    logic [127:0] record = recv_record_at(node, ctx, index);
    int log_size = model.recv[node][ctx].log_size;
    bit phase = !index[log_size];
    int wrong = 0;
    for (int b = 0; b < CW_SEND_BYTES; b++) if (mem_byte(node, slot + b) != msg[b*8+:8]) wrong++;
    if (wrong > 0)
      tb_error($sformatf("node %0d ctx %0d slot %0d at %h has %0d wrong message bytes", node, ctx,
                         index & ((1 << log_size) - 1), slot, wrong));
    if (record[CW_NE_DATA_LSB+:64] != msg[63:0] || record[CW_NE_AUX_LSB+:CW_AUX_W] != 0 ||
        record[CW_NE_PEER_NODE_LSB+:CW_NODE_W] != model.node_numbers[src_node] ||
        record[CW_NE_PEER_CTX_LSB+:CW_CTX_W] != src_ctx ||
        record[CW_NE_CMD_LSB+:CW_CMD_W] != CW_CMD_SEND ||
        record[CW_NE_KIND_LSB+:CW_NE_KIND_W] != CW_NE_KIND_CMP ||
        record[CW_NE_LEN_LSB+:CW_LEN_W] != CW_SEND_BYTES ||
        record[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] != (index & ((1 << log_size) - 1)) ||
        record[126] != 0 || record[CW_NE_PHASE_BIT] != phase)
      tb_error($sformatf("node %0d ctx %0d index %0d record %h, expected data %h peer %0d/%0d slot %0d phase %0d",
                         node, ctx, index, record, msg[63:0], model.node_numbers[src_node],
                         src_ctx, index & ((1 << log_size) - 1), phase));
  endfunction

  // Read the receive ring registers
  task automatic recv_regs(int node, int ctx, output logic [31:0] write_index,
                           output logic [31:0] status);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_WRITE"), write_index);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_STATUS"), status);
  endtask

  task automatic expect_recv_base(int node, int ctx, longint unsigned base, int log_size);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] size;
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_BASE_LO"), low);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_BASE_HI"), high);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_SIZE"), size);
    if ({high[15:0], low} != base[47:0] || size[3:0] != log_size)
      tb_error($sformatf("node %0d ctx %0d receive ring reads base %h_%h size %0d, expected %h size %0d",
                         node, ctx, high[15:0], low, size[3:0], base, log_size));
  endtask

  // Drain, check every ring and slot, and return every slot to software
  task automatic send_settle(int node);
    wait_done();
    check_recv(node);
    for (int c = 0; c < CW_NUM_CTX; c++)
      if (model.recv[node][c].configured &&
          model.recv[node][c].read_index != model.recv[node][c].write_index)
        recv_read_write(node, c, model.recv[node][c].write_index);
  endtask

  task automatic send_finish();
    wait_done();
    for (int n = 0; n < NODES; n++) check_recv(n);
    $display("[%0d] %0d sends accepted, %0d records checked", cycle, model.sends_total,
             model.records_total);
  endtask

  // Sends between and within both nodes over several contexts, with every enable combination
  task automatic test_send_basic();
    localparam int CONTEXTS = 6;
    mem_timing(6, 20, 4, 16, 10);
    for (int n = 0; n < NODES; n++)
      for (int c = 1; c <= CONTEXTS; c++) setup_recv(n, c, 4);

    // Count records towards the interrupt on two contexts
    set_irq_mod(0, 2, 1, 0);
    set_irq_mod(1, 2, 3, 0);
    set_irq_mod(1, 5, 0, 2);

    // Check one send end to end from the test's own prediction
    $display("[%0d] one send from node 0 ctx 1 to node 1 ctx 1", cycle);
    begin
      logic [511:0] msg = random_message();
      send(0, 1, 1, 1, msg);
      wait_done();
      expect_slot(1, 1, 0, msg, 0, 1);
      check_recv(1);
    end

    // Sweep directions, contexts and enables
    for (int round = 0; round < 3; round++) begin
      int src = (round == 1) ? 1 : 0;
      int dst = (round == 0) ? 1 : 0;
      $display("[%0d] round %0d: node %0d to node %0d, %0d contexts, interrupt and requester enables",
               cycle, round, src, dst, CONTEXTS);
      for (int k = 0; k < 12; k++) begin
        int src_ctx = 1 + $urandom_range(CONTEXTS - 1);
        int dst_ctx = 1 + (k % CONTEXTS);
        int lead;
        db_mode_e mode = random_mode(lead);
        send(src, dst, src_ctx, dst_ctx, random_message(), k[0], k[1], mode, lead,
             $urandom_range(3));
      end
      send_settle(dst);
    end

    // Many contexts at once in both directions
    $display("[%0d] both directions at once", cycle);
    for (int k = 0; k < 40; k++) begin
      int src = k % 2;
      send(src, $urandom_range(1), 1 + $urandom_range(CONTEXTS - 1), 1 + $urandom_range(CONTEXTS - 1),
           random_message(), $urandom_range(1), $urandom_range(1));
      if (k % 8 == 7) begin
        wait_done();
        for (int n = 0; n < NODES; n++) send_settle(n);
      end
    end
    send_finish();
  endtask

  // Every refused doorbell shape of a send, between good sends
  task automatic test_send_slverr();
    logic [47:0] good = db_addr(1, 3, 2, CW_CMD_SEND, 0);
    logic [31:0] all = CW_DB_SEND_WSTRB;
    int count = 0;
    mem_timing(4, 12, 2, 10, 10);
    setup_recv(1, 3, 8);
    setup_recv(1, 4, 8);

    // Shapes a send must have
    $display("[%0d] send shapes", cycle);
    send(0, 1, 2, 3, random_message());
    send_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, 0, 0, 1, random_message());
    send_raw(0, good, 0, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, 0, 0, 1, random_message());
    send(0, 1, 2, 3, random_message());
    send_raw(0, good, 1, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, CW_DB_WSTRB, 0, 1,
             random_message());
    send_raw(0, good, 1, 3'd3, CW_AXI_BURST_INCR, 32'hff, 32'hff, 0, 1, random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, 2'b00, all, all, 0, 1, random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, 2'b11, all, all, 0, 1, random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, 2'b10, all, all, 0, 1, random_message());
    send(0, 1, 2, 3, random_message());
    send_raw(0, good, 2, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 0, 1, random_message());
    send_raw(0, good | 48'h20, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 0, 1,
             random_message());
    send_raw(0, good | 48'h01, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 0, 1,
             random_message());
    send(0, 1, 2, 3, random_message());

    // Strobes and WLAST
    $display("[%0d] send strobes and WLAST", cycle);
    send_raw(0, good, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all & ~32'h1, all, 0, 1,
             random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, 32'h7fff_ffff, 0, 1,
             random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, 32'hffff_0000, 0, 1,
             random_message());
    send(0, 1, 2, 3, random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 1, 0, random_message());
    send_raw(0, good, 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 0, 0, random_message());
    send(0, 1, 2, 3, random_message());
    wait_done();

    // Release 1.0 commands in a 64-byte burst
    $display("[%0d] commands 0 to 6 in a 64-byte burst", cycle);
    for (int cmd = 0; cmd < CW_CMD_SEND; cmd++) begin
      send_raw(0, db_addr(1, 3, 2, cmd, 1), 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all, 0, 1,
               random_message());
      send(0, 1, 2, 4, random_message());
    end
    wait_done();

    // Management and bypass on a privileged context
    $display("[%0d] management and bypass bits on a send", cycle);
    send_raw(0, db_addr(1, 3, 2, CW_CMD_SEND, 0, 1), 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all,
             all, 0, 1, random_message());
    send_raw(0, db_addr(1, 3, 2, CW_CMD_SEND, 1), 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all, all,
             0, 1, random_message());
    send_raw(0, db_addr(1, 3, 2, CW_CMD_SEND, 1, 1), 1, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR, all,
             all, 0, 1, random_message());
    send(0, 1, 2, 3, random_message());
    wait_done();

    // Disabled and torn-down source contexts, and the global enable
    $display("[%0d] sends from a disabled context, a torn-down context and a disabled node", cycle);
    send(0, 1, 40, 3, random_message());
    setup_ctx(0, 41, 0, 1, 8'h41);
    send(0, 1, 41, 3, random_message());
    send(0, 1, 2, 3, random_message());
    wait_done();
    start_teardown(0, 6);
    send(0, 1, 6, 4, random_message());
    send(0, 1, 2, 4, random_message());
    begin
      longint done_cycle;
      wait_teardown(0, 6, 20000, done_cycle);
    end
    send(0, 1, 6, 4, random_message());
    wait_done();
    set_global_enable(0, 0);
    send(0, 1, 2, 3, random_message());
    send(0, 1, 3, 4, random_message());
    wait_done();
    set_global_enable(0, 1);
    send(0, 1, 2, 3, random_message());
    send(0, 1, 3, 4, random_message());
    wait_done();
    count = g_node[0].u_db.refused;
    $display("[%0d] %0d doorbells refused, %0d accepted", cycle, count, g_node[0].u_db.accepted);
    if (count != model.counts[0].db_reject)
      tb_error($sformatf("%0d doorbells answered SLVERR, expected %0d", count,
                         model.counts[0].db_reject));
    send_finish();
  endtask

  // Disabled and full rings, slots returned, base and size writes while busy, drained status
  task automatic test_send_ring_states();
    localparam int CTX = 4;
    localparam longint unsigned OTHER_BASE = RECV_REGION + RECV_STRIDE * 200;
    longint unsigned base = RECV_REGION + RECV_STRIDE * CTX;
    logic [31:0] write_index;
    logic [31:0] status;
    mem_timing(4, 16, 2, 12, 10);
    setup_recv(1, CTX, 2, 0);

    // Disabled ring
    $display("[%0d] sends to a disabled ring", cycle);
    send(0, 1, 3, CTX, random_message(), 0, 1);
    send(0, 1, 4, CTX, random_message());
    wait_done();
    check_recv(1);
    check_counters(0);

    // Fill the ring, then overflow it twice
    $display("[%0d] four sends fill the ring, two more are refused", cycle);
    recv_enable(1, CTX, 1);
    for (int k = 0; k < 6; k++) send(0, 1, 3 + k % 2, CTX, random_message(), k[0], 1);
    wait_done();
    recv_regs(1, CTX, write_index, status);
    if (write_index[15:0] != 4 || status[0] != 1 || status[1] != 1 || status[31:16] != 0)
      tb_error($sformatf("full ring: RECV_WRITE %0d RECV_STATUS %h, expected 4 and refused, drained",
                         write_index[15:0], status));
    check_recv(1);
    check_counters(0);
    check_counters(1);

    // Base and size writes are ignored while the ring is enabled
    $display("[%0d] move the enabled ring, which must not take effect", cycle);
    recv_move(1, CTX, OTHER_BASE, 3);
    expect_recv_base(1, CTX, base, 2);

    // Returned slots take sends again
    $display("[%0d] return two slots, then the rest", cycle);
    recv_read_write(1, CTX, 2);
    for (int k = 0; k < 3; k++) send(1, 1, 5, CTX, random_message());
    wait_done();
    check_recv(1);
    recv_clear_refused(1, CTX);
    recv_read_write(1, CTX, 6);
    send(0, 1, 3, CTX, random_message());
    wait_done();
    check_recv(1);

    // Hold a record's B so that the count stays above zero
    $display("[%0d] disable the ring with a record owed and move it", cycle);
    g_node[1].u_mem.b_hold_lo = base;
    g_node[1].u_mem.b_hold_hi = base + (4 << CW_RECV_SLOT_LOG2);
    g_node[1].u_mem.b_hold = 1;
    send(0, 1, 3, CTX, random_message());
    begin
      longint start = cycle;
      while (model.recv[1][CTX].count == 0 && cycle - start < 20000) tick(4);
      tick(100);
    end
    recv_enable(1, CTX, 0);
    recv_regs(1, CTX, write_index, status);
    $display("[%0d] RECV_STATUS %h with the record's B held", cycle, status);
    if (status[1] != 0 || status[31:16] == 0)
      tb_error($sformatf("RECV_STATUS %h with a record owed its B, expected not drained", status));
    recv_move(1, CTX, OTHER_BASE, 3);
    expect_recv_base(1, CTX, base, 2);
    g_node[1].u_mem.b_hold = 0;
    wait_done();

    // Poll for drained, then the move takes effect
    begin
      longint start = cycle;
      do begin
        recv_regs(1, CTX, write_index, status);
        if (!status[1]) tick(16);
      end while (!status[1] && cycle - start < 5000);
    end
    if (!status[1]) tb_error($sformatf("RECV_STATUS %h never showed drained", status));
    check_recv(1);
    recv_move(1, CTX, OTHER_BASE, 3);
    expect_recv_base(1, CTX, OTHER_BASE, 3);
    recv_read_write(1, CTX, model.recv[1][CTX].write_index);
    recv_enable(1, CTX, 1);
    $display("[%0d] sends to the moved ring", cycle);
    for (int k = 0; k < 8; k++) send(k % 2, 1, 3, CTX, random_message());
    send(0, 1, 3, CTX, random_message());
    wait_done();
    check_recv(1);
    send_finish();
  endtask

  // Rings of one slot, intermediate sizes and 2^15 slots
  task automatic test_send_ring_sizes();
    int sizes[4] = '{0, 3, 14, 15};
    mem_timing(4, 16, 2, 12, 10);

    // One slot: every send fills it
    $display("[%0d] one-slot ring", cycle);
    setup_recv(1, 7, 0);
    for (int lap = 0; lap < 4; lap++) begin
      logic [511:0] msg = random_message();
      send(0, 1, 2, 7, msg, 1, 1);
      send(0, 1, 2, 7, random_message());
      wait_done();
      expect_slot(1, 7, lap, msg, 0, 2);
      check_recv(1);
      recv_read_write(1, 7, lap + 1);
    end

    // Larger rings, the largest made full and nearly full through the read index
    foreach (sizes[i]) begin
      int ctx = 8 + i;
      int size = 1 << sizes[i];
      int start;
      logic [511:0] msg;
      $display("[%0d] ring of %0d slots", cycle, size);
      setup_recv(0, ctx, sizes[i]);
      for (int k = 0; k < 3; k++) send(1, 0, 3, ctx, random_message());
      wait_done();
      check_recv(0);
      if (recv_slot_addr(0, ctx, 2) != RECV_REGION + RECV_STRIDE * ctx + (2 % size) * 128)
        tb_error($sformatf("ctx %0d slot 2 at %h", ctx, recv_slot_addr(0, ctx, 2)));

      // Put the read index a whole ring behind the write index
      start = model.recv[0][ctx].write_index;
      recv_read_write(0, ctx, (start - size) & 16'hffff);
      send(1, 0, 3, ctx, random_message());
      wait_done();
      check_recv(0);

      // One slot short of full, then the last slot, then full again
      recv_read_write(0, ctx, (start - size + 1) & 16'hffff);
      msg = random_message();
      send(1, 0, 4, ctx, msg);
      send(1, 0, 4, ctx, random_message());
      wait_done();
      expect_slot(0, ctx, start, msg, 1, 4);
      check_recv(0);
      recv_read_write(0, ctx, model.recv[0][ctx].write_index);
    end
    send_finish();
  endtask

  // A four-slot ring through several laps, both phases, slots returned in steps
  task automatic test_send_wrap();
    localparam int CTX = 6;
    localparam int LAPS = 6;
    int index = 0;
    mem_timing(4, 24, 2, 20, 15);
    setup_recv(0, CTX, 2);
    for (int lap = 0; lap < LAPS; lap++) begin
      logic [511:0] msgs[4];
      int srcs[4];
      $display("[%0d] lap %0d from write index %0d", cycle, lap, index);

      // Fill the ring from one node, then the other, so that the slot order is known
      for (int k = 0; k < 4; k++) begin
        msgs[k] = random_message();
        srcs[k] = (k / 2 + lap) % 2;
        send(srcs[k], 0, 7 + srcs[k], CTX, msgs[k], lap == 2, k == 1);
        if (k == 1) wait_done();
      end
      wait_done();
      for (int k = 0; k < 4; k++) expect_slot(0, CTX, index + k, msgs[k], srcs[k], 7 + srcs[k]);
      check_recv(0);
      index += 4;

      // Return half the slots, send into them, then return the rest
      if (lap % 2 == 1) begin
        logic [511:0] msg = random_message();
        recv_read_write(0, CTX, index - 2);
        send(1, 0, 8, CTX, msg);
        send(1, 0, 8, CTX, random_message());
        send(1, 0, 8, CTX, random_message());
        wait_done();
        expect_slot(0, CTX, index, msg, 1, 8);
        check_recv(0);
        index += 2;
      end
      recv_read_write(0, CTX, index);
    end
    send_finish();
  endtask

  `CW_TB_TEST("send_basic", test_send_basic())
  `CW_TB_TEST("send_slverr", test_send_slverr())
  `CW_TB_TEST("send_ring_states", test_send_ring_states())
  `CW_TB_TEST("send_ring_sizes", test_send_ring_sizes())
  `CW_TB_TEST("send_wrap", test_send_wrap())
