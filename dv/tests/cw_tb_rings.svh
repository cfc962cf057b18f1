// Notification rings at high addresses

  localparam longint unsigned TOP_RING_BASE = 48'hffff_ffff_ff80;
  localparam longint unsigned TOP_SLOT = 48'hffff_ffff_fff0;
  localparam longint unsigned TOP_BIG_RING_BASE = 48'hffff_fff8_0000;
  localparam longint unsigned TOP_MSI = 48'hffff_ffff_fffc;

  // Place a context's ring at any address, with its moderation, and read the base back
  task automatic place_ring(int node, int ctx, longint unsigned base, int log_size,
                            int threshold = 0, int holdoff = 0);
    logic [31:0] msi_data = 32'hc0de_0000 | (node << 8) | ctx;
    logic [31:0] low;
    logic [31:0] high;
    $display("[%0d] node %0d ctx %0d ring of %0d entries at %h, threshold %0d, holdoff %0d",
             cycle, node, ctx, 1 << log_size, base, threshold, holdoff);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), base[31:0]);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_BASE_HI"), 32'(base[47:32]));
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_SIZE"), log_size);
    reg_write(node, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), (holdoff << 16) | threshold);
    reg_write(node, ctx_offset(ctx, "CW_CTX_MSI_DATA"), msi_data);
    model.set_ring(node, ctx, base, log_size);
    model.set_irq(node, ctx, threshold, holdoff, msi_data);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), low);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_BASE_HI"), high);
    if ({high[15:0], low[31:4], 4'h0} != base[47:0])
      tb_error($sformatf("node %0d ctx %0d ring base reads %h_%h, written %h", node, ctx,
                         high[15:0], low, base));
  endtask

  task automatic place_msi(int node, longint unsigned addr);
    $display("[%0d] node %0d MSI address %h", cycle, node, addr);
    reg_write(node, reg_offset("CW_REG_MSI_ADDR_LO"), addr[31:0]);
    reg_write(node, reg_offset("CW_REG_MSI_ADDR_HI"), 32'(addr[47:32]));
    model.msi_addr[node] = addr;
  endtask

  // Send interrupting notification puts into one ring and work out which land and which a full
  // ring drops, as software that has not moved RING_READ since read_index would
  task automatic ring_ntf_batch(int src_node, int node, int ctx, int count, int read_index,
                                ref int write_index, ref int drops, ref logic [71:0] landed[int]);
    for (int i = 0; i < count; i++) begin
      logic [63:0] value = random_word();
      logic [7:0] value8 = 8'($urandom);
      ntf_put(src_node, node, ctx, ctx, value, value8, 0, 1);
      if (((write_index - read_index) & 16'hffff) < model.ring_size(node, ctx)) begin
        landed[write_index] = {value8, value};
        write_index = (write_index + 1) & 16'hffff;
      end else begin
        drops++;
      end
    end
    wait_done(20000, 50);
  endtask

  // Read every live slot of a ring back from host memory and compare it with what landed there
  task automatic check_ring_slots(int node, int ctx, int peer, int write_index,
                                  ref logic [71:0] landed[int]);
    int size = model.ring_size(node, ctx);
    int checked = 0;
    for (int back = 1; back <= size; back++) begin
      int index = (write_index - back) & 16'hffff;
      logic [127:0] entry;
      bit phase;
      if (!landed.exists(index)) continue;
      entry = ring_slot(node, ctx, index);
      phase = !index[model.rings[node][ctx].log_size];
      if (entry[CW_NE_DATA_LSB+:64] != landed[index][63:0] ||
          entry[CW_NE_AUX_LSB+:8] != landed[index][71:64] ||
          entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] != CW_NE_KIND_CMP ||
          entry[CW_NE_CMD_LSB+:CW_CMD_W] != CW_CMD_NTF_PUT ||
          entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] != peer ||
          entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] != ctx || entry[CW_NE_LEN_LSB+:CW_LEN_W] != 0 ||
          entry[CW_NE_PHASE_BIT] != phase)
        tb_error($sformatf("node %0d ctx %0d index %0d at %h reads %h, expected value %h aux %h phase %0d",
                           node, ctx, index, model.slot_addr(node, ctx, index), entry,
                           landed[index][63:0], landed[index][71:64], phase));
      checked++;
    end
    $display("[%0d] node %0d ctx %0d: %0d slots read back up to index %0d", cycle, node, ctx,
             checked, write_index);
  endtask

  // Compare RING_WRITE, the overflow flag and CNT_OVERFLOW with the test's own count
  task automatic expect_ring_count(int node, int ctx, int write_index, int overflow, bit flag);
    logic [31:0] value;
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_WRITE"), value);
    if (value[15:0] != write_index[15:0])
      tb_error($sformatf("node %0d ctx %0d RING_WRITE %0d, expected %0d", node, ctx, value[15:0],
                         write_index));
    if (model.rings[node][ctx].write_index != write_index)
      tb_error($sformatf("node %0d ctx %0d model saw %0d entries, expected %0d", node, ctx,
                         model.rings[node][ctx].write_index, write_index));
    reg_read(node, reg_offset("CW_REG_CNT_OVERFLOW"), value);
    if (value != overflow)
      tb_error($sformatf("node %0d CNT_OVERFLOW %0d, expected %0d", node, value, overflow));
    expect_ring_status(node, ctx, flag);
  endtask

  // Empty a ring as software does and clear its overflow flag
  task automatic consume_ring(int node, int ctx, int write_index);
    ring_read_write(node, ctx, write_index);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_STATUS"), 1);
    model.rings[node][ctx].status_cleared = 1;
  endtask

  // Rings that end at the top of the address space, and the largest ring at the highest base
  task automatic test_ring_high_top();
    logic [71:0] landed[int];
    int write_index = 0;
    int read_index = 0;
    int drops = 0;
    int msis = 0;
    int ctx = 9;
    int entries;
    logic [31:0] value;
    mem_timing(4, 12, 2, 10, 10);
    place_msi(1, TOP_RING_BASE - 4);

    // Fill an 8-entry ring whose last slot is the highest one
    place_ring(1, ctx, TOP_RING_BASE, 3, 4);
    $display("[%0d] 8 notification puts fill the ring, 3 more are dropped", cycle);
    ring_ntf_batch(0, 1, ctx, 8, read_index, write_index, drops, landed);
    expect_msis(1, ctx, 2, "full top ring");
    ring_ntf_batch(0, 1, ctx, 3, read_index, write_index, drops, landed);
    expect_msis(1, ctx, 2, "entries dropped on the full top ring");
    expect_ring_count(1, ctx, 8, 3, 1);
    check_ring_slots(1, ctx, model.node_numbers[0], write_index, landed);

    // Wrap twice, with the read index moved between the passes
    $display("[%0d] 12 more entries wrap the ring twice", cycle);
    consume_ring(1, ctx, write_index);
    read_index = write_index;
    ring_ntf_batch(0, 1, ctx, 6, read_index, write_index, drops, landed);
    check_ring_slots(1, ctx, model.node_numbers[0], write_index, landed);
    consume_ring(1, ctx, write_index);
    read_index = write_index;
    ring_ntf_batch(0, 1, ctx, 6, read_index, write_index, drops, landed);
    expect_msis(1, ctx, 5, "two wraps of the top ring");
    expect_ring_count(1, ctx, 20, 3, 0);
    check_ring_slots(1, ctx, model.node_numbers[0], write_index, landed);

    // Move the empty ring to the single highest slot, where every entry flips the phase
    consume_ring(1, ctx, write_index);
    read_index = write_index;
    place_ring(1, ctx, TOP_SLOT, 0, 1);
    msis = model.rings[1][ctx].msi_seen;
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] round %0d: two entries for the one-entry ring at %h", cycle, round, TOP_SLOT);
      ring_ntf_batch(0, 1, ctx, 2, read_index, write_index, drops, landed);
      msis++;
      expect_msis(1, ctx, msis, "one-entry top ring");
      expect_ring_count(1, ctx, 21 + round, 4 + round, 1);
      check_ring_slots(1, ctx, model.node_numbers[0], write_index, landed);
      consume_ring(1, ctx, write_index);
      read_index = write_index;
    end

    // Every entry kind into a 32,768-entry ring at the highest base it can take
    place_msi(0, TOP_BIG_RING_BASE - 4);
    place_ring(0, 4, TOP_BIG_RING_BASE, 15, 3);
    entries = model.rings[0][4].write_index;
    $display("[%0d] every command both ways with every notification, node 0 ctx 4", cycle);
    for (int dir = 0; dir < 2; dir++) begin
      int src = dir;
      int dst = 1 - dir;
      put_ntf(src, dst, 4, 4, src_page(10 + dir), dst_page(dst) + 24, 600, ALL_NTF, 1);
      imm_ntf(src, dst, 4, 4, random_word(), dst_page(dst) + 8, 8, ALL_NTF, 1);
      random_ntf_put(src, dst, 4, 4, ALL_NTF, 1);
      get(src, dst, 4, 4, src_page(12 + dir), dst_page(src) + 40, 300, ALL_NTF, DB_TOGETHER, 0,
          0, 1);
      amo_ntf(src, dst, 4, 4, CW_CMD_FADD, 64'h33, amo_word(dst), ALL_NTF, 1);
      amo_ntf(src, dst, 4, 4, CW_CMD_SWAP, 64'h4400 + dir, amo_word(dst), ALL_NTF, 1);
      put_ntf(src, dst, 4, 4, src_page(14) + 4000, dst_page(dst), 200, ALL_NTF, 1);
    end
    wait_done();
    tick(300);
    entries = model.rings[0][4].write_index - entries;
    reg_read(0, ctx_offset(4, "CW_CTX_RING_WRITE"), value);
    $display("[%0d] node 0 ctx 4: %0d entries, RING_WRITE %0d, %0d MSIs", cycle, entries,
             value[15:0], model.rings[0][4].msi_seen);

    // Outbound: 6 requester, 3 origin completer, 1 error. Inbound: 3 completer, 3 responder.
    if (entries != 16) tb_error($sformatf("node 0 ctx 4 took %0d entries, expected 16", entries));
    if (model.rings[0][4].msi_seen != 5)
      tb_error($sformatf("node 0 ctx 4 saw %0d MSIs, expected 5", model.rings[0][4].msi_seen));
  endtask

  // Rings whose bases set address bits above 43 and whose slots carry across them
  task automatic test_ring_high_bits();
    longint unsigned bases[NODES][3] = '{
        '{48'h8fff_ffff_ffc0, 48'h0800_0000_0000, 48'h5555_5555_5550},
        '{48'h7fff_ffff_ffe0, 48'haaaa_aaaa_aaa0, 48'hffff_0000_0000}};
    int log_sizes[NODES][3] = '{'{3, 4, 5}, '{2, 4, 5}};
    int thresholds[NODES][3] = '{'{2, 3, 0}, '{1, 2, 4}};
    int holdoffs[NODES][3] = '{'{0, 0, 1}, '{0, 0, 0}};
    logic [31:0] value;
    int wrapped = 0;
    int page = 0;
    mem_timing(4, 20, 2, 12, 10);
    switch_delays(4, 4);
    place_msi(0, 48'h8000_0000_0100);
    place_msi(1, TOP_MSI);
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < 3; c++)
        place_ring(n, c + 1, bases[n][c], log_sizes[n][c], thresholds[n][c], holdoffs[n][c]);

    // Every command both ways between contexts 1 to 3, each entry interrupting
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] round %0d: every command between contexts 1 to 3 both ways", cycle, round);
      for (int c = 1; c <= 3; c++)
        for (int src = 0; src < NODES; src++) begin
          int dst = 1 - src;
          int len = $urandom_range(1024, 1);
          int src_offset = $urandom_range(4096 - len);
          int dst_offset = $urandom_range(4096 - len);
          logic [63:0] value = random_word();
          int word_index = $urandom_range(511);
          put_ntf(src, dst, c, c, src_page(page++) + src_offset, dst_page(dst) + dst_offset, len,
                  ALL_NTF, 1);
          imm_ntf(src, dst, c, c, value, dst_page(dst) + 8 * word_index, 8, ALL_NTF, 1);
          random_ntf_put(src, dst, c, c, ALL_NTF, 1);
          get(src, dst, c, c, src_page(page++) + 16, dst_page(src) + 32, $urandom_range(512, 1),
              ALL_NTF, DB_TOGETHER, 0, 0, 1);
          amo_ntf(src, dst, c, c, CW_CMD_FADD, 64'h1_0000_0001 * (c + 1), amo_word(dst), ALL_NTF,
                  1);
          put_ntf(src, dst, c, c, src_page(page++) + 4090, dst_page(dst), 16, ALL_NTF, 1);
        end
      wait_done();
      tick(400);

      // Compare each ring with the model, then empty it
      for (int n = 0; n < NODES; n++) begin
        check_rings(n);
        for (int c = 1; c <= 3; c++) begin
          int write_index = model.rings[n][c].write_index;
          if (write_index >= model.ring_size(n, c)) wrapped++;
          consume_ring(n, c, write_index);
        end
      end
    end
    $display("[%0d] %0d ring checks after a wrap, %0d MSIs", cycle, wrapped, model.msi_total);
    if (wrapped < 6) tb_error($sformatf("only %0d ring checks after a wrap", wrapped));
    for (int n = 0; n < NODES; n++) begin
      reg_read(n, reg_offset("CW_REG_CNT_OVERFLOW"), value);
      $display("[%0d] node %0d CNT_OVERFLOW %0d", cycle, n, value);
      if (value == 0) tb_error($sformatf("node %0d dropped no entry on its small rings", n));
    end
    for (int n = 0; n < NODES; n++)
      for (int c = 1; c <= 3; c++)
        if (model.rings[n][c].msi_seen == 0)
          tb_error($sformatf("node %0d ctx %0d sent no MSI", n, c));
  endtask

  `CW_TB_TEST("ring_high_top", test_ring_high_top())
  `CW_TB_TEST("ring_high_bits", test_ring_high_bits())
