// Top-level tests

  localparam longint unsigned SRC_BASE = 48'h0100_0000_0000;
  localparam longint unsigned DST_BASE = 48'h0200_0000_0000;
  localparam longint unsigned SHARED_BASE = 48'h0300_0000_0000;
  localparam int SIZES[10] = '{1, 2, 31, 32, 33, 255, 256, 257, 4095, 4096};

  longint unsigned next_dst_page[NODES] = '{0, 0};

  // Hand out a fresh destination page
  function automatic longint unsigned dst_page(int node);
    return DST_BASE + 4096 * next_dst_page[node]++;
  endfunction

  function automatic longint unsigned src_page(int index);
    return SRC_BASE + 4096 * (index % 256);
  endfunction

  // Page offset with the given alignment, low in the page or ending at the page end
  function automatic int page_offset(int align, int len, bit at_end);
    int offset = align;
    if (align + len > 4096) return -1;
    if (at_end) offset = align + 32 * ((4096 - len - align) / 32);
    return offset;
  endfunction

  function automatic db_mode_e random_mode(output int lead);
    int pick = $urandom_range(2);
    lead = (pick == 2) ? $urandom_range(4, 1) : 0;
    return db_mode_e'(pick);
  endfunction

  // Queue one random put or immediate put
  function automatic void random_command(int src_node, int dst_node, int contexts, int gap_max);
    int src_ctx = $urandom_range(contexts - 1);
    int dst_ctx = $urandom_range(contexts - 1);
    int lead;
    db_mode_e mode = random_mode(lead);
    int gap = $urandom_range(gap_max);
    longint unsigned page = dst_page(dst_node);
    if ($urandom_range(99) < 25) begin
      int len = $urandom_range(8, 1);
      int word_index = $urandom_range(511);
      int offset = 8 * word_index + $urandom_range(8 - len);
      imm_put(src_node, dst_node, src_ctx, dst_ctx, random_word(), page + offset, len,
              mode, lead, gap);
    end else begin
      int kind = $urandom_range(99);
      int len = (kind < 40) ? $urandom_range(64, 1) :
          (kind < 80) ? $urandom_range(512, 65) : $urandom_range(4096, 513);
      int src_offset = $urandom_range(4096 - len);
      int dst_offset = $urandom_range(4096 - len);
      put(src_node, dst_node, src_ctx, dst_ctx, src_page($urandom) + src_offset,
          page + dst_offset, len, mode, lead, gap);
    end
  endfunction

  // Directed put sizes over source and destination alignments
  task automatic test_put_sizes();
    int count = 0;
    track_replies = 1;
    mem_timing(10, 40, 4, 20, 0);
    foreach (SIZES[s]) begin
      int len = SIZES[s];
      $display("[%0d] put size %0d", cycle, len);
      for (int a = 0; a < 32; a++)
        for (int b = 0; b < 32; b++) begin
          int src_offset = page_offset(a, len, (a + b) % 2 == 1);
          int dst_offset = page_offset(b, len, (a + b) % 4 >= 2);
          int src_node = count % 2;
          int dst_node = (count / 2) % 2;
          if (src_offset < 0 || dst_offset < 0) continue;
          put(src_node, dst_node, count % 16, (count * 7) % 16, src_page(count) + src_offset,
              dst_page(dst_node) + dst_offset, len, db_mode_e'(count % 3), count % 3 == 2 ? 2 : 0);
          count++;
        end
      wait_done(2_000_000, 20);
    end
  endtask

  // Immediate puts of every length at every offset in the word
  task automatic test_imm_put();
    int count = 0;
    for (int route = 0; route < 3; route++) begin
      int src_node = (route == 1) ? 1 : 0;
      int dst_node = (route == 0) ? 1 : 0;
      longint unsigned page = dst_page(dst_node);
      $display("[%0d] immediate puts node %0d to node %0d", cycle, src_node, dst_node);
      for (int len = 1; len <= 8; len++)
        for (int offset = 0; offset + len <= 8; offset++) begin
          longint unsigned word = page + 8 * count;
          imm_put(src_node, dst_node, count % 16, (count * 3) % 16, random_word(),
                  word + offset, len, db_mode_e'(count % 3), count % 3 == 2 ? 3 : 0);

          // Overwrite part of the word from the same context, which must land second
          if (count % 4 == 0)
            imm_put(src_node, dst_node, count % 16, (count * 3) % 16, random_word(),
                    word + offset, 1);
          count++;
        end
    end
  endtask

  // Random two-way traffic with backpressure everywhere
  task automatic test_random_traffic();
    int commands = 500;
    track_replies = 1;
    random_mem_timing();
    random_switch_delays(40, 60);
    g_node[0].u_db.bready_gap_percent = 20;
    g_node[1].u_db.bready_gap_percent = 20;
    for (int i = 0; i < commands; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 64, 3);
      if (i % 50 == 49) begin
        $display("[%0d] %0d commands queued", cycle, i + 1);
        tick($urandom_range(400));
      end
    end

    // Write one shared word from both nodes, so either value may land
    for (int i = 0; i < 8; i++) begin
      imm_put(0, 1, 1, 2, random_word(), SHARED_BASE + 8 * i, 8);
      imm_put(1, 1, 3, 2, random_word(), SHARED_BASE + 8 * i, 8);
    end
  endtask

  // Random traffic mixed with origin and destination errors
  task automatic test_random_errors();
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(8, 12);
    for (int n = 0; n < NODES; n++) read_error_range(n, src_page(250), src_page(250) + 4096 * 6);
    for (int i = 0; i < 300; i++) begin
      int kind = $urandom_range(99);
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      int ctx = $urandom_range(15);
      longint unsigned page = dst_page(dst_node);
      if (kind < 65) begin
        random_command(src_node, dst_node, 16, 2);
      end else if (kind < 73) begin
        int len = ($urandom_range(1)) ? 0 : $urandom_range(8191, 4097);
        put(src_node, dst_node, ctx, ctx, src_page(i), page, len);
      end else if (kind < 78) begin
        put(src_node, dst_node, ctx, ctx, src_page(i) + 4000, page, $urandom_range(500, 97));
      end else if (kind < 83) begin
        logic [63:0] value = random_word();
        int len = $urandom_range(8, 3);
        imm_put(src_node, dst_node, ctx, ctx, value, page + 6, len);
      end else if (kind < 89) begin
        put(src_node, dst_node, ctx, 40 + ctx, src_page(i), page, $urandom_range(300, 1));
      end else if (kind < 94) begin
        int page_index = 250 + $urandom_range(5);
        int offset = $urandom_range(2000);
        int len = $urandom_range(2000, 1);
        put(src_node, dst_node, ctx, ctx, src_page(page_index) + offset, page, len);
      end else begin
        int offset = 32 * $urandom_range(60);
        write_error_range(dst_node, page + offset, page + offset + 32);
        put(src_node, dst_node, ctx, ctx, src_page(i), page, $urandom_range(4096, offset + 1));
      end
      if (i % 50 == 49) begin
        $display("[%0d] %0d commands queued", cycle, i + 1);
        tick($urandom_range(300));
      end
    end
  endtask

  // Format and rights violations answered SLVERR with nothing queued
  task automatic test_db_violations();
    logic [47:0] good = db_addr(1, 0, 0, CW_CMD_PUT);
    logic [127:0] data = put_data(src_page(0), dst_page(1), 64);
    logic [47:0] addr;
    setup_ctx(0, 20, 1, 0, 8'h20);
    setup_ctx(0, 21, 0, 1, 8'h21);
    $display("[%0d] burst, size and strobe violations", cycle);
    db_raw(0, good, 1, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good, 3, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good, 0, 3'd3, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good, 0, 3'd5, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good, 0, 3'd0, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, 2'b11, CW_DB_WSTRB, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'hffff_0000, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_fffe, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_7fff, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'hffff_ffff, data);
    db_raw(0, good, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_0000, data);
    $display("[%0d] alignment violations", cycle);
    db_raw(0, good | 48'h10, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good | 48'h20, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good | 48'h01, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    db_raw(0, good | 48'h3f, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB, data);
    $display("[%0d] rights violations", cycle);
    db_store(0, db_addr(1, 0, 21, CW_CMD_PUT), data);
    db_store(0, db_addr(1, 0, 20, CW_CMD_PUT), data);
    db_store(0, db_addr(1, 0, 20, CW_CMD_IMM_PUT, 1, 1), imm_data(64'h1, dst_page(1), 1));
    db_store(0, db_addr(1, 0, 20, CW_CMD_PUT, 0), data);
    db_store(0, db_addr(1, 0, 200, CW_CMD_PUT), data);
    $display("[%0d] translated put with no table (source fault) and unsupported commands", cycle);
    db_store(0, db_addr(1, 0, 0, CW_CMD_PUT, 0), data);
    for (int cmd = 1; cmd < 8; cmd++)
      if (!model.command_supported(cmd)) db_store(0, db_addr(1, 0, 0, cmd), data);
    wait_done();
    if (egress_beats[0] != 0) tb_error($sformatf("node 0 sent %0d beats", egress_beats[0]));

    // Refuse everything while the node is disabled
    $display("[%0d] global enable clear", cycle);
    set_global_enable(0, 0);
    db_store(0, good, data);
    wait_done();
    set_global_enable(0, 1);

    // Read the doorbell window
    $display("[%0d] doorbell reads", cycle);
    g_node[0].u_db.read_check(good, 0);
    g_node[0].u_db.read_check(good, 3);
    if (egress_beats[0] != 0) tb_error($sformatf("node 0 sent %0d beats", egress_beats[0]));

    // Accept a put with high address bits and a fixed burst
    $display("[%0d] accepted corner cases", cycle);
    addr = good | 48'hf800_0000_0000;
    db_store(0, addr, put_data(src_page(1), dst_page(1), 100));
    db_raw(0, good, 0, CW_DB_AWSIZE, 2'b00, CW_DB_WSTRB, put_data(src_page(2), dst_page(1), 40));

    // Accept a translated immediate put, which faults at the destination with no table
    db_store(0, db_addr(1, 0, 0, CW_CMD_IMM_PUT, 0), imm_data(64'h1, dst_page(1), 1));
  endtask

  // Length and page errors found at the origin
  task automatic test_origin_errors();
    $display("[%0d] bad lengths and page crossings", cycle);
    put(0, 1, 1, 1, src_page(0), dst_page(1), 0);
    put(0, 1, 1, 1, src_page(0), dst_page(1), 4097);
    put(0, 1, 1, 1, src_page(0), dst_page(1), 8191);
    put(0, 1, 2, 1, src_page(0) + 4000, dst_page(1), 200);
    put(0, 1, 2, 1, src_page(0), dst_page(1) + 3999, 98);
    put(0, 1, 3, 1, src_page(0) + 1, dst_page(1), 4096);
    imm_put(0, 1, 4, 1, 64'h1122_3344_5566_7788, dst_page(1), 0);
    imm_put(0, 1, 4, 1, 64'h1122_3344_5566_7788, dst_page(1), 9);
    imm_put(0, 1, 4, 1, 64'h1122_3344_5566_7788, dst_page(1) + 5, 4);
    imm_put(0, 1, 4, 1, 64'h1122_3344_5566_7788, dst_page(1) + 7, 2);

    // Good commands around them must still complete
    put(0, 1, 5, 1, src_page(1), dst_page(1) + 4095, 1);
    imm_put(0, 1, 5, 1, 64'h99, dst_page(1) + 7, 1);
    put(1, 0, 5, 1, src_page(2), dst_page(0), 300);
  endtask

  // Errors found at the destination and returned as NACK
  task automatic test_nack_errors();
    $display("[%0d] destination context disabled", cycle);
    put(0, 1, 1, 40, src_page(0), dst_page(1), 300);
    imm_put(0, 1, 1, 40, 64'h55, dst_page(1), 1);
    put(0, 1, 1, 2, src_page(1), dst_page(1), 300);
    wait_done();
    $display("[%0d] management immediate put to an unmapped register", cycle);
    model.mgmt_ok[0][32'h0100] = 0;
    db_store(1, db_addr(0, 3, 3, CW_CMD_IMM_PUT, 1, 1), imm_data(64'h1234, 32'h0100, 4));
    put(1, 0, 3, 3, src_page(2), dst_page(0), 64);
  endtask

  // Write error at the destination
  task automatic test_nack_write();
    longint unsigned page;
    mem_timing(10, 30, 4, 20, 10);
    page = dst_page(1);
    write_error_range(1, page + 512, page + 544);
    $display("[%0d] put over a failing write", cycle);
    put(0, 1, 1, 1, src_page(0), page, 2048);
    put(0, 1, 1, 1, src_page(1), dst_page(1), 2048);
    imm_put(0, 1, 2, 2, 64'hdead_beef, page + 520, 4);
    put(0, 1, 3, 3, src_page(2), dst_page(1), 100);
  endtask

  // Read error after the header has left
  task automatic test_read_error_late();
    mem_timing(40, 40, 4, 4, 0, 0);
    read_error_range(0, src_page(5) + 3840, src_page(5) + 3872);
    $display("[%0d] 4 KB put with a failing last burst", cycle);
    put(0, 1, 1, 1, src_page(4), dst_page(1), 4096);
    put(0, 1, 1, 1, src_page(5), dst_page(1), 4096);
    put(0, 1, 1, 1, src_page(6), dst_page(1), 4096);
  endtask

  // Read error on the first burst
  task automatic test_read_error_first();
    mem_timing(20, 40, 4, 20, 0);
    read_error_range(0, src_page(7) + 64, src_page(7) + 96);
    $display("[%0d] put with a failing first burst", cycle);
    put(0, 1, 1, 1, src_page(7) + 64, dst_page(1), 1024);
    put(0, 1, 1, 1, src_page(8), dst_page(1), 1024);
  endtask

  // Command queue full while the switch withholds credits
  task automatic test_queue_full();
    int total = 600;
    longint accepted;
    u_switch.hold[0] = 1;
    $display("[%0d] %0d doorbells with node 0 egress blocked", cycle, total);
    for (int i = 0; i < total; i++)
      imm_put(0, 1, i % 64, (i * 5) % 64, random_word(), dst_page(1), 8);
    tick(4000);
    accepted = aw_fire_count[0];
    $display("[%0d] %0d doorbells accepted, AWREADY low for %0d cycles, %0d request flits sent",
             cycle, accepted, g_node[0].u_db.aw_stall_cycles, u_switch.credit_owed[0][CW_VC_REQ]);
    if (g_node[0].u_db.aw_stall_cycles == 0) tb_error("AWREADY never went low");
    if (accepted < 512) tb_error($sformatf("only %0d doorbells accepted before the stall", accepted));
    if (accepted >= total) tb_error("every doorbell accepted while egress was blocked");
    if (u_switch.credit_owed[0][CW_VC_REQ] != PARTNER_REQ_FLITS)
      tb_error($sformatf("%0d request flits sent on %0d credits",
                         u_switch.credit_owed[0][CW_VC_REQ], PARTNER_REQ_FLITS));
    tick(500);
    if (aw_fire_count[0] != accepted) tb_error("doorbells accepted while the queue was full");
    u_switch.hold[0] = 0;
    $display("[%0d] egress released", cycle);
  endtask

  // Reset one node in the middle of long puts, then run traffic again
  task automatic test_reset(int node);
    mem_timing(10, 40, 4, 20, 10);
    switch_delays(4, 4);
    $display("[%0d] long puts both ways", cycle);
    for (int i = 0; i < 24; i++) begin
      put(i % 2, (i / 2) % 2, i % 8, i % 8, src_page(i), dst_page((i / 2) % 2), 4096);
      if (i % 4 == 0) imm_put(i % 2, 1 - i % 2, 1, 1, random_word(), dst_page(1 - i % 2), 8);
    end
    while (!drivers_idle()) tick(1);
    tick(100);

    // Reset while a packet from this node is half delivered to the other one
    for (int i = 0; i < 4000 && u_switch.out_lock[1-node][0] != node; i++) tick(1);
    reset_node(node, 10);
    tick(2);
    if (u_switch.packets_cut == 0) tb_error($sformatf("no packet from node %0d was cut", node));

    // Let the surviving node drain what it can
    $display("[%0d] draining", cycle);
    wait_done(100000, 3000);
    $display("[%0d] %0d packets cut by the switch", cycle, u_switch.packets_cut);
    reg_expect(1 - node, "CW_REG_CNT_ABORT_RX", u_switch.packets_cut);
    setup_node(node, 16, 100);
    for (int n = 0; n < NODES; n++) clear_counters(n);

    $display("[%0d] traffic after reset", cycle);
    for (int i = 0; i < 60; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 2);
    end
  endtask

  // Reset one node while doorbells are still arriving on both nodes
  task automatic test_reset_busy(int node);
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    $display("[%0d] random traffic both ways", cycle);
    for (int i = 0; i < 300; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 6);
    end
    tick(100 + $urandom_range(200));
    if (drivers_idle()) tb_error("doorbells finished before the reset");
    reset_node(node, 5);
    $display("[%0d] draining", cycle);
    wait_done(200000, 3000);
    setup_node(node, 16, 120);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    $display("[%0d] traffic after reset", cycle);
    for (int i = 0; i < 100; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 2);
    end
  endtask

  // An access on every port in the first cycle after reset
  task automatic test_first_cycle();
    logic [255:0] beats[$];
    logic [255:0] header;
    for (int i = 0; i < 10; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 1);
    end
    wait_done();
    for (int node = 0; node < NODES; node++) begin
      logic [31:0] id_value;
      $display("[%0d] reset node %0d, access in its first cycle", cycle, node);
      rst_n[node] = 1'b0;
      model.node_reset(node);
      tick(8);

      // Place an ACK on the ingress for the first cycle, a stale one
      header = '0;
      header[CW_HDR_TYPE_LSB+:4] = CW_PKT_ACK;
      header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = model.node_numbers[node];
      header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = model.node_numbers[1 - node];
      header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = 3;
      header[CW_HDR_INC_LSB+:CW_INC_W] = 8'h44;
      header[CW_HDR_CMD_LSB+:CW_CMD_W] = CW_CMD_PUT;
      header[CW_HDR_LEN_LSB+:CW_LEN_W] = 64;
      beats = '{header, 256'h0};
      u_switch.inject_in_reset = 1;
      u_switch.inject(node, 1, beats, u_switch.cycle);
      tick(1);
      u_switch.inject_in_reset = 0;
      if (!(in_valid[node] && in_head[node]))
        tb_error($sformatf("injected head not on node %0d ingress for the first cycle", node));
      rst_n[node] = 1'b1;

      // Doorbell and register read start in the same cycle
      db_store(node, db_addr(1 - node, 0, 0, CW_CMD_PUT), put_data(src_page(0), dst_page(0), 8));
      reg_read(node, reg_offset("CW_REG_ID"), id_value);
      if (id_value != reg_offset("CW_REG_ID_VALUE"))
        tb_error($sformatf("node %0d ID read in the first cycle gave %h", node, id_value));
      if (in_valid[node]) tb_error("injected beat still on the link");
      wait_done();
      model.counts[node].stale_drop = 1;
      check_counters(node);
      clear_counters(node);
      setup_node(node, 16, 50 + node);
    end
    $display("[%0d] traffic after the resets", cycle);
    for (int i = 0; i < 40; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 1);
    end
  endtask

  // Time each chunk of the one put in flight to node 1, from the last ingress beat of the chunk to
  // the AWVALID of its write. A chunk's last beat is the second beat of the flit that holds its
  // last byte, which is the pad beat when that byte is in a first flit beat. Writes are matched to
  // chunks by their offset in the page, because a translated write goes to another frame.
  task automatic time_put_chunks(string what, longint unsigned dst, int len, output int worst);
    longint beats[$];
    longint chunk_aw[int];
    int aws = 0;
    bit done = 0;
    int chunks = int'(((dst + len - 1) >> 8) - (dst >> 8)) + 1;
    int payload_beats = int'(((dst & 31) + len + 31) / 32);
    int flit_beats = 2 + payload_beats + payload_beats % 2;
    string figures = "";
    worst = -1;
    fork
      begin
        wait_done(20000, 100);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        if (in_valid[1] && in_vc[1] == CW_VC_REQ) beats.push_back(cycle);
        if (host_aw_new[1] && host_awid_client[1] == 3'(CW_WR_CLIENT_CMP_REQ)) begin
          chunk_aw[int'(g_node[1].axi_awaddr[11:8])] = cycle;
          aws++;
        end
      end
    join
    if (beats.size() != flit_beats || aws != chunks || chunk_aw.size() != chunks) begin
      tb_error($sformatf("%s: %0d ingress beats and %0d writes, expected %0d and %0d", what,
                         beats.size(), aws, flit_beats, chunks));
      return;
    end

    // Pair each chunk with its write
    for (int c = 0; c < chunks; c++) begin
      longint unsigned block = (dst >> 8) + c;
      longint unsigned last_byte = (c == chunks - 1) ? dst + len - 1 : ((block + 1) << 8) - 1;
      int last_beat = 2 + (int'((last_byte >> 5) - (dst >> 5)) | 1);
      int offset_block = int'(block & 15);
      int latency;
      if (!chunk_aw.exists(offset_block)) begin
        tb_error($sformatf("%s: no write for chunk %0d", what, c));
        continue;
      end
      latency = int'(chunk_aw[offset_block] - beats[last_beat]);
      $display("[%0d] %s, chunk %0d of %0d: last beat %0d at %0d, AWVALID %0d cycles later", cycle,
               what, c, chunks, last_beat, beats[last_beat], latency);
      figures = {figures, $sformatf(" %0d", latency)};
      if (latency > worst) worst = latency;
    end
    $display("PERF %s_to_awvalid %0d cycles (limit 10, chunks%s)", what, worst, figures);
  endtask

  // Destination of a put of 32 x k + 257 bytes, which makes a first chunk of 32 x k bytes, a full
  // chunk and a last chunk of one byte. For even k a pad beat follows the last byte.
  function automatic longint unsigned chunked_dst(longint unsigned page, int k);
    return page + 512 - 32 * k;
  endfunction

  // Idle latencies, doorbell to egress and ingress to host write
  task automatic test_perf_latency();
    int worst_db = 0;
    int worst_far = 0;
    mem_timing(10, 10, 4, 4, 0, 0);
    for (int trial = 0; trial < 9; trial++) begin
      db_mode_e mode = db_mode_e'(trial % 3);
      int lead = (mode == DB_W_FIRST) ? 3 : 0;
      int db_latency;
      int far_latency;
      clear_events();
      record_events = 1;
      if (trial < 6) imm_put(0, 1, 1, 1, random_word(), dst_page(1) + 8, 8, mode, lead);
      else put(0, 1, 1, 1, src_page(trial), dst_page(1) + 32, 64, mode, lead);
      wait_done(20000, 100);
      record_events = 0;
      if (w_fire_cycles[0].size() != 1 || egress_head_cycles[0].size() != 1 ||
          ingress_tail_cycles[1].size() != 1 || host_aw_cycles[1].size() != 1) begin
        tb_error($sformatf("trial %0d saw %0d W, %0d egress, %0d ingress, %0d host writes",
                           trial, w_fire_cycles[0].size(), egress_head_cycles[0].size(),
                           ingress_tail_cycles[1].size(), host_aw_cycles[1].size()));
        continue;
      end
      db_latency = int'(egress_head_cycles[0][0] - w_fire_cycles[0][0]);
      far_latency = int'(host_aw_cycles[1][0] - ingress_tail_cycles[1][0]);
      $display("[%0d] %s %s: doorbell W to egress %0d cycles, ingress tail to AWVALID %0d cycles",
               cycle, trial < 6 ? "immediate put" : "64-byte put", mode.name(), db_latency,
               far_latency);
      if (trial < 6 && db_latency > worst_db) worst_db = db_latency;
      if (far_latency > worst_far) worst_far = far_latency;
    end

    // Time puts with a short chunk behind a full one
    for (int k = 1; k <= 7; k++) begin
      int len = 32 * k + 257;
      longint unsigned dst = chunked_dst(dst_page(1), k);
      int worst_chunk;
      $display("[%0d] %0d-byte put to offset %0d", cycle, len, dst & 12'hfff);
      put(0, 1, 1, 1, src_page(16 + k), dst, len);
      time_put_chunks($sformatf("put_%0d", len), dst, len, worst_chunk);
      if (worst_chunk > worst_far) worst_far = worst_chunk;
    end
    $display("PERF imm_put_db_to_egress %0d cycles (limit 10)", worst_db);
    $display("PERF ingress_to_awvalid %0d cycles (limit 10)", worst_far);
    if (worst_db > 10) tb_error($sformatf("doorbell to egress %0d cycles, limit 10", worst_db));
    if (worst_far > 10) tb_error($sformatf("ingress to AWVALID %0d cycles, limit 10", worst_far));
  endtask

  // Command rate over 10,000 immediate puts from 64 contexts
  task automatic test_perf_rate();
    int total = 10000;
    real per_cycle;
    longint span;
    mem_timing(8, 8, 10, 10, 0, 0);
    clear_events();
    record_events = 1;
    for (int i = 0; i < total; i++)
      imm_put(0, 1, i % 64, i % 64, random_word(), DST_BASE + 8 * i, 8);
    wait_done(400000, 100);
    record_events = 0;
    if (w_fire_cycles[0].size() != total) begin
      tb_error($sformatf("%0d doorbell beats seen, expected %0d", w_fire_cycles[0].size(), total));
    end else begin
      span = w_fire_cycles[0][total-1] - w_fire_cycles[0][0] + 1;
      per_cycle = real'(total) / real'(span);
      $display("PERF doorbell_rate %0.3f commands per cycle over %0d cycles (limit 0.500)",
               per_cycle, span);
      if (per_cycle < 0.5) tb_error($sformatf("command rate %0.3f per cycle below 0.5", per_cycle));
    end
  endtask

  // 4 KB put bandwidth with 77-cycle host reads
  // With reordered set, the host model returns the beats of every open read in random
  // interleave, so the oldest burst of the requester can land last of all.
  task automatic test_perf_bandwidth(bit reordered = 0);
    int total = 24;
    real bytes_per_cycle;
    longint span;
    string name = reordered ? "put_bandwidth_reordered" : "put_bandwidth";
    mem_timing(77, 77, 10, 10, 0, reordered);
    clear_events();
    record_events = 1;
    for (int i = 0; i < total; i++) put(0, 1, i % 16, i % 16, src_page(i), dst_page(1), 4096);
    wait_done(200000, 100);
    record_events = 0;
    if (egress_head_cycles[0].size() != total || egress_tail_cycles[0].size() != total) begin
      tb_error($sformatf("%0d packets seen, expected %0d", egress_head_cycles[0].size(), total));
    end else begin
      span = egress_tail_cycles[0][total-1] - egress_head_cycles[0][0] + 1;
      bytes_per_cycle = real'(total) * 4096.0 / real'(span);
      $display("PERF %s %0.2f bytes per cycle, %0.1f%% of 32 (limit 90%%)", name,
               bytes_per_cycle, bytes_per_cycle * 100.0 / 32.0);
      if (bytes_per_cycle < 28.8)
        tb_error($sformatf("4 KB put bandwidth %0.2f bytes per cycle below 28.8", bytes_per_cycle));
    end

    // Report the wait for the first burst
    $display("PERF egress_idle_with_work %0d cycles (not a limit, includes payload fetch)",
             egress_gap_max[0]);
  endtask

  // Egress wait under random backpressure on every channel
  task automatic test_perf_arbiter();
    int worst_reply = 0;
    int worst_starve = 0;
    int worst_gap = 0;
    mem_timing(8, 24, 4, 30, 30);
    switch_delays(6, 16);
    g_node[0].u_db.bready_gap_percent = 30;
    g_node[1].u_db.bready_gap_percent = 30;
    track_replies = 1;
    for (int n = 0; n < NODES; n++) begin
      egress_gap_max[n] = 0;
      egress_stall_max[n] = 0;
    end
    for (int i = 0; i < 400; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 1);
      if (i % 100 == 99) tick(200);
    end
    wait_done();
    for (int n = 0; n < NODES; n++) begin
      $display("[%0d] node %0d reply wait with credit %0d, request flits held back by replies %0d",
               cycle, n, reply_wait_max[n], request_starve_max[n]);
      $display("[%0d] node %0d idle egress with credit and queued work %0d, inside a packet %0d",
               cycle, n, egress_gap_max[n], egress_stall_max[n]);
      if (reply_wait_max[n] > worst_reply) worst_reply = reply_wait_max[n];
      if (request_starve_max[n] > worst_starve) worst_starve = request_starve_max[n];
      if (egress_gap_max[n] > worst_gap) worst_gap = egress_gap_max[n];
    end
    $display("PERF egress_reply_wait %0d cycles (limit 64)", worst_reply);
    $display("PERF egress_request_starve %0d cycles (limit 64)", worst_starve);
    $display("PERF egress_idle_with_work %0d cycles (not a limit, includes payload fetch)",
             worst_gap);
    if (worst_reply > 64) tb_error($sformatf("reply waited %0d cycles with credit", worst_reply));
    if (worst_starve > 64)
      tb_error($sformatf("request packet held back %0d cycles by replies", worst_starve));
  endtask

  // Bring the nodes up and start the selected test
  task automatic run_test(string name);
    bring_up((name == "queue_full" || name == "perf_rate" || name == "random_traffic" ||
              name == "perf_rate_ntf") ? 64 : 16);
    if (!test_names.exists(name)) begin
      tb_error($sformatf("unknown test %s", name));
    end else begin
      test_go = 1;
      wait (test_done);
    end
    final_checks();
    finish_test();
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("put_sizes", test_put_sizes())
  `CW_TB_TEST("imm_put", test_imm_put())
  `CW_TB_TEST("random_traffic", test_random_traffic())
  `CW_TB_TEST("random_errors", test_random_errors())
  `CW_TB_TEST("db_violations", test_db_violations())
  `CW_TB_TEST("origin_errors", test_origin_errors())
  `CW_TB_TEST("nack_errors", test_nack_errors())
  `CW_TB_TEST("nack_write", test_nack_write())
  `CW_TB_TEST("read_error_late", test_read_error_late())
  `CW_TB_TEST("read_error_first", test_read_error_first())
  `CW_TB_TEST("queue_full", test_queue_full())
  `CW_TB_TEST("reset_node0", test_reset(0))
  `CW_TB_TEST("reset_node1", test_reset(1))
  `CW_TB_TEST("reset_busy0", test_reset_busy(0))
  `CW_TB_TEST("reset_busy1", test_reset_busy(1))
  `CW_TB_TEST("first_cycle", test_first_cycle())
  `CW_TB_TEST("perf_latency", test_perf_latency())
  `CW_TB_TEST("perf_rate", test_perf_rate())
  `CW_TB_TEST("perf_bandwidth", test_perf_bandwidth())
  `CW_TB_TEST("perf_bandwidth_reordered", test_perf_bandwidth(1))
  `CW_TB_TEST("perf_arbiter", test_perf_arbiter())
  `CW_TB_TEST("same_address_order", test_same_address_order())
  `CW_TB_TEST("stale_nack", test_stale_nack())
  `CW_TB_TEST("node_disabled", test_node_disabled())
  `CW_TB_TEST("mgmt_put", test_mgmt_put())
  `CW_TB_TEST("reset_mid_burst", test_reset_mid_burst())
  `CW_TB_TEST("reg_reset", test_reg_reset())
  `CW_TB_TEST("foreign_request", test_foreign_request())
