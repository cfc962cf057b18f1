// Notification, teardown and management tests

  localparam int REQ_NTF = 1 << CW_NTF_EN_REQ;
  localparam int RSP_NTF = 1 << CW_NTF_EN_RSP;
  localparam int ALL_NTF = REQ_NTF | RSP_NTF | (1 << CW_NTF_EN_CMP);
  localparam int TD_BUSY = 1;
  localparam int TD_DONE = 2;

  // Doorbells with notification enables and the interrupt bit
  function automatic void put_ntf(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                  longint unsigned src, longint unsigned dst, int len, int ntf,
                                  bit irq = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_PUT, 1, 0, irq, ntf),
             put_data(src, dst, len));
  endfunction

  function automatic void imm_ntf(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                  logic [63:0] value, longint unsigned dst, int len, int ntf,
                                  bit irq = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_IMM_PUT, 1, 0, irq, ntf),
             imm_data(value, dst, len));
  endfunction

  function automatic void ntf_put(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                  logic [63:0] value, logic [7:0] value8, int ntf = 0,
                                  bit irq = 0);
    logic [127:0] data = '0;
    data[CW_CD_NTF_VALUE_LSB+:64] = value;
    data[CW_CD_NTF_VALUE8_LSB+:8] = value8;
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_NTF_PUT, 1, 0, irq, ntf), data);
  endfunction

  // Notification put of random values
  function automatic void random_ntf_put(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                         int ntf = 0, bit irq = 0);
    logic [63:0] value = random_word();
    logic [7:0] value8 = 8'($urandom);
    ntf_put(src_node, dst_node, src_ctx, dst_ctx, value, value8, ntf, irq);
  endfunction

  function automatic void amo_ntf(int src_node, int dst_node, int src_ctx, int dst_ctx, int cmd,
                                  logic [63:0] operand, longint unsigned target, int ntf,
                                  bit irq = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, cmd, 1, 0, irq, ntf),
             amo_data(operand, target));
  endfunction

  // Management immediate put and get, with what the destination register file answers
  function automatic void mgmt_write(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                     int unsigned offset, logic [31:0] value, int len = 4,
                                     bit ok = 1);
    model.mgmt_ok[dst_node][offset & 16'hfffc] = ok;
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_IMM_PUT, 1, 1),
             imm_data(64'(value), offset, len));
  endfunction

  function automatic void mgmt_read(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                    int unsigned offset, longint unsigned local_addr,
                                    logic [31:0] value, int len = 4, bit ok = 1, int ntf = 0);
    model.mgmt_ok[dst_node][offset & 16'hfffc] = ok;
    model.mgmt_value[dst_node][offset & 16'hfffc] = value;
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_GET, 1, 1, 0, ntf),
             get_data(offset, local_addr, len));
  endfunction

  task automatic reg_expect_at(int node, int unsigned addr, logic [31:0] expected,
                               logic [31:0] mask = '1);
    logic [31:0] value;
    reg_read(node, addr, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf("node %0d register %h = %h, expected %h", node, addr, value, expected));
  endtask

  // Read one ring entry back from host memory
  function automatic logic [127:0] ring_slot(int node, int ctx, int index);
    logic [127:0] entry;
    longint unsigned addr = model.rings[node][ctx].base +
        CW_NE_BYTES * (index & (model.ring_size(node, ctx) - 1));
    for (int b = 0; b < CW_NE_BYTES; b++)
      entry[b*8+:8] = (node == 0) ? g_node[0].u_mem.read_byte(addr + b) :
          g_node[1].u_mem.read_byte(addr + b);
    return entry;
  endfunction

  // Wait until the model sees the command's request packet leave
  task automatic wait_sent(int id, int timeout = 20000);
    longint start = cycle;
    while (!model.commands[id].packet_seen && cycle - start < timeout) tick(1);
    if (!model.commands[id].packet_seen)
      tb_error($sformatf("command %0d request not sent within %0d cycles", id, timeout));
  endtask

  // Start a teardown and return once the command is accepted
  task automatic start_teardown(int node, int ctx);
    $display("[%0d] teardown of node %0d ctx %0d", cycle, node, ctx);
    model.teardown_begin(node, ctx);
    reg_write(node, reg_offset("CW_REG_TD_CMD"), ctx);
  endtask

  // Poll TD_STATUS until done, then check the context was disabled
  task automatic wait_teardown(int node, int ctx, int timeout, output longint done_cycle);
    logic [31:0] status;
    longint start = cycle;
    done_cycle = -1;
    do begin
      reg_read(node, reg_offset("CW_REG_TD_STATUS"), status);
      if (status[1]) done_cycle = cycle;
      else tick(8);
    end while (done_cycle < 0 && cycle - start < timeout);
    if (done_cycle < 0) begin
      tb_error($sformatf("node %0d teardown of ctx %0d not done within %0d cycles", node, ctx,
                         timeout));
      return;
    end
    check_teardown_end(node, ctx, status);
  endtask

  // Check a finished teardown from its TD_STATUS value, then clear the done bit
  task automatic check_teardown_end(int node, int ctx, logic [31:0] status);
    if (status[15:8] != ctx[7:0] || status[0])
      tb_error($sformatf("node %0d TD_STATUS %h at the end of the teardown of ctx %0d", node,
                         status, ctx));
    model.teardown_end(node, ctx);
    $display("[%0d] node %0d teardown of ctx %0d done", cycle, node, ctx);
    reg_expect(node, "CW_REG_STATUS", 0, 32'h1);
    reg_read(node, ctx_offset(ctx, "CW_CTX_CTRL"), status);
    if (status[0] || status[16])
      tb_error($sformatf("node %0d ctx %0d CTX_CTRL %h after its teardown", node, ctx, status));
    reg_write(node, reg_offset("CW_REG_TD_STATUS"), TD_DONE);
    reg_expect(node, "CW_REG_TD_STATUS", 0, 32'h3);
  endtask

  task automatic expect_td_busy(int node, int ctx);
    logic [31:0] status;
    reg_read(node, reg_offset("CW_REG_TD_STATUS"), status);
    if (!status[0] || status[1] || status[15:8] != ctx[7:0])
      tb_error($sformatf("node %0d TD_STATUS %h, expected busy with ctx %0d", node, status, ctx));
    reg_read(node, ctx_offset(ctx, "CW_CTX_CTRL"), status);
    if (!status[16]) tb_error($sformatf("node %0d ctx %0d CTX_CTRL %h without its teardown bit",
                                        node, ctx, status));
    reg_expect(node, "CW_REG_STATUS", 1, 32'h1);
  endtask

  // Every notification kind of every command, both directions
  task automatic test_ntf_basic();
    int enables[5] = '{0, REQ_NTF, RSP_NTF, CMP_NTF, ALL_NTF};
    mem_timing(6, 20, 4, 16, 10);
    for (int dir = 0; dir < 2; dir++) begin
      int src = dir;
      int dst = 1 - dir;
      $display("[%0d] node %0d to node %0d: every command with every enable set", cycle, src, dst);
      foreach (enables[e]) begin
        int ctx = 1 + e;
        int ntf = enables[e];
        put_ntf(src, dst, ctx, ctx, src_page(20 * dir + 2 * e), dst_page(dst) + 40, 700, ntf);
        imm_ntf(src, dst, ctx, ctx, random_word(), dst_page(dst) + 16, 8, ntf);
        get(src, dst, ctx, ctx, src_page(20 * dir + 2 * e + 1), dst_page(src) + 8, 520, ntf);
        random_ntf_put(src, dst, ctx, ctx, ntf);
        amo_ntf(src, dst, ctx, ctx, CW_CMD_FADD, 64'h11 + e, amo_word(dst), ntf);
        amo_ntf(src, dst, ctx, ctx, CW_CMD_SWAP, 64'h2200 + e, amo_word(dst), ntf);
        db_store(src, db_addr(dst, ctx, ctx, CW_CMD_CAS, 1, 0, 0, ntf),
                 cas_data(32'h0, 32'h5a, amo_word(dst) + 4));
        wait_done();
      end
    end

    // Notification put end to end, read back from the destination ring
    $display("[%0d] notification puts with enables clear, read back from the ring", cycle);
    for (int i = 0; i < 4; i++) begin
      int first_index = model.rings[1][9].write_index;
      logic [63:0] value = random_word();
      logic [7:0] value8 = 8'($urandom);
      logic [127:0] entry;
      ntf_put(0, 1, 9, 9, value, value8, 0);
      wait_done();
      if (model.rings[1][9].write_index != first_index + 1) begin
        tb_error($sformatf("notification put %0d wrote %0d entries at node 1 ctx 9", i,
                           model.rings[1][9].write_index - first_index));
        continue;
      end
      entry = ring_slot(1, 9, first_index);
      if (entry[CW_NE_DATA_LSB+:64] != value || entry[CW_NE_AUX_LSB+:8] != value8 ||
          entry[CW_NE_KIND_LSB+:2] != CW_NE_KIND_CMP || entry[CW_NE_CMD_LSB+:3] != CW_CMD_NTF_PUT ||
          entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] != model.node_numbers[0] ||
          entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] != 9 ||
          entry[CW_NE_LEN_LSB+:CW_LEN_W] != 0 || entry[CW_NE_PHASE_BIT] != 1)
        tb_error($sformatf("node 1 ctx 9 entry %0d is %h for value %h and %h", first_index, entry,
                           value, value8));
    end
    for (int n = 0; n < NODES; n++)
      for (int k = CW_NE_KIND_REQ; k <= CW_NE_KIND_CMP; k++)
        if (model.kind_seen[n][k] == 0)
          tb_error($sformatf("node %0d saw no %s entry", n, model.kind_name(k)));
  endtask

  // A small ring fills while get responses stream in
  task automatic test_ntf_ring_fill_gets();
    logic [31:0] value;
    longint start;
    mem_timing(4, 12, 2, 8, 0);
    setup_ring(0, 6, 3);
    $display("[%0d] 40 gets into node 0 ctx 6, whose ring holds 8 entries", cycle);
    start = cycle;
    for (int i = 0; i < 40; i++) get(0, 1, 6, 6, src_page(i), dst_page(0) + 32 * (i % 4), 256);
    wait_done(20000);
    $display("[%0d] gets done in %0d cycles", cycle, cycle - start);
    reg_expect(0, "CW_REG_CNT_OVERFLOW", 32);
    reg_read(0, ctx_offset(6, "CW_CTX_RING_WRITE"), value);
    if (value[15:0] != 8) tb_error($sformatf("RING_WRITE %0d after the fill, expected 8", value));
    reg_read(0, ctx_offset(6, "CW_CTX_RING_STATUS"), value);
    if (!value[0]) tb_error("RING_STATUS overflow clear after the fill");

    // Software consumes the ring, clears the flag, and later entries flow again
    ring_read_write(0, 6, 8);
    reg_write(0, ctx_offset(6, "CW_CTX_RING_STATUS"), 1);
    model.rings[0][6].status_cleared = 1;
    reg_read(0, ctx_offset(6, "CW_CTX_RING_STATUS"), value);
    if (value[0]) tb_error("RING_STATUS overflow still set after the write of 1");
    $display("[%0d] 6 more gets after RING_READ advanced to 8", cycle);
    for (int i = 0; i < 6; i++) get(0, 1, 6, 6, src_page(50 + i), dst_page(0) + 64, 128);
    wait_done(20000);
    if (model.rings[0][6].write_index != 14)
      tb_error($sformatf("model saw %0d entries in ctx 6, expected 14",
                         model.rings[0][6].write_index));
    for (int i = 8; i < 14; i++)
      if (ring_slot(0, 6, i)[CW_NE_PHASE_BIT] != 0)
        tb_error($sformatf("entry %0d of the second pass has phase 1", i));
    reg_expect(0, "CW_REG_CNT_OVERFLOW", 32);
    reg_read(0, ctx_offset(6, "CW_CTX_RING_STATUS"), value);
    if (value[0]) tb_error("RING_STATUS overflow set with room in the ring");
  endtask

  // Software moves the read index every few cycles while entries stream in
  task automatic test_dr6_read_index_race();
    int total = 400;
    bit stop = 0;
    int writes = 0;
    int last_read = 0;
    logic [31:0] value;
    mem_timing(2, 6, 2, 6, 0);
    setup_ring(1, 7, 4);
    $display("[%0d] %0d immediate puts into node 1 ctx 7 (16 entries), RING_READ moved as it goes",
             cycle, total);
    fork
      begin
        for (int i = 0; i < total; i++)
          imm_ntf(0, 1, 7, 7, random_word(), dst_page(1) + 8 * (i % 64), 8, CMP_NTF);
        while (!drivers_idle()) tick(4);
        wait_done(40000);
        stop = 1;
      end
      begin
        while (!stop) begin
          reg_read(1, ctx_offset(7, "CW_CTX_RING_WRITE"), value);
          if (int'(value[15:0]) - 3 > last_read) last_read = int'(value[15:0]) - $urandom_range(3);
          ring_read_write(1, 7, last_read);
          writes++;
          tick($urandom_range(4));
        end
      end
    join
    $display("[%0d] %0d RING_READ writes, %0d entries, ring full seen %0d", cycle, writes,
             model.rings[1][7].write_index, model.rings[1][7].full_seen);
    reg_read(1, ctx_offset(7, "CW_CTX_RING_READ"), value);
    if (value[15:0] != model.rings[1][7].read_index[15:0])
      tb_error($sformatf("RING_READ reads %0d, last written %0d", value[15:0],
                         model.rings[1][7].read_index));
    if (writes < 20) tb_error($sformatf("only %0d RING_READ writes during the stream", writes));
  endtask

  // A notification put right behind a 4 KB put to the same context, its entry within 4 cycles of
  // the put's last B
  task automatic test_dr7_put_then_ntf_put();
    longint last_data_b;
    longint entry_aw;
    int put_id;
    int ntf_id;
    mem_timing(10, 10, 4, 30, 0);
    g_node[1].u_mem.slow_write_lo = dst_page(1);
    g_node[1].u_mem.slow_write_hi = g_node[1].u_mem.slow_write_lo + 4096;
    g_node[1].u_mem.slow_write_latency = 120;
    for (int trial = 0; trial < 3; trial++) begin
      longint unsigned page = (trial == 0) ? g_node[1].u_mem.slow_write_lo : dst_page(1);
      last_data_b = -1;
      entry_aw = -1;
      $display("[%0d] trial %0d: 4 KB put then a notification put to node 1 ctx 2", cycle, trial);
      put_ntf(0, 1, 2, 2, src_page(trial), page, 4096, 0);
      put_id = last_command();
      ntf_put(0, 1, 2, 2, 64'hd7d7_0000 + trial, 8'(trial), 0);
      ntf_id = last_command();
      fork
        begin
          wait_done(20000);
        end
        begin
          longint limit = cycle + 20000;
          while (entry_aw < 0 && cycle < limit) begin
            @(negedge clk);
            if (g_node[1].axi_bvalid && g_node[1].axi_bready &&
                g_node[1].axi_bid[6:4] == 3'(CW_WR_CLIENT_CMP_REQ))
              last_data_b = cycle;
            if (host_aw_new[1] && host_awid_client[1] == 3'(CW_WR_CLIENT_NTF)) entry_aw = cycle;
          end
        end
      join
      $display("[%0d] last data B at %0d, entry AWVALID at %0d", cycle, last_data_b, entry_aw);
      if (model.commands[ntf_id].outcome != OUT_ACK || model.commands[put_id].outcome != OUT_ACK)
        tb_error("test setup: commands not predicted to succeed");
      if (last_data_b < 0 || entry_aw <= last_data_b)
        tb_error($sformatf("notification entry AWVALID at %0d, not after the last B at %0d",
                           entry_aw, last_data_b));
      else if (entry_aw - last_data_b > 4)
        tb_error($sformatf("notification entry AWVALID %0d cycles after the last B, limit 4",
                           entry_aw - last_data_b));
    end
  endtask

  // Completer entries of immediate puts into neighbouring bytes of one line. Node 1 takes one W
  // beat and then holds W, so an entry can raise AWVALID while the newer puts' data writes have
  // their AW in and no W. Each such write must count with the bytes of its own put only.
  task automatic test_scoreboard_held_w();
    localparam int PUTS = 4;
    int checked = 0;
    int late_rounds = 0;
    model.keep_spans = 1;
    mem_timing(10, 10, 10, 30, 0);
    for (int round = 0; round < 4; round++) begin
      longint unsigned line = dst_page(1) + 32 * $urandom_range(127);
      longint unsigned lo[PUTS];
      longint unsigned hi[PUTS];
      open_write_t held[$];
      int late_before = model.spans_late_w;
      int limit = 2000;

      // Take one data beat, then hold W
      g_node[1].u_mem.w_stall_after = 1;
      for (int k = 0; k < PUTS; k++) begin
        int len = $urandom_range(8, 1);
        lo[k] = line + 8 * k + $urandom_range(8 - len);
        hi[k] = lo[k] + len;
        imm_ntf(0, 1, k + 1, 2, random_word(), lo[k], len, 1 << CW_NTF_EN_CMP);
      end

      // Wait for an entry AWVALID taken while data writes wait for their W
      do begin
        tick(1);
        foreach (model.aw_snapshots[1][s])
          foreach (model.aw_snapshots[1][s][i])
            if ((model.aw_snapshots[1][s][i].id >> 4) == CW_WR_CLIENT_CMP_REQ &&
                !model.aw_snapshots[1][s][i].refined)
              held.push_back(model.aw_snapshots[1][s][i]);
      end while (held.size() == 0 && --limit > 0);
      $display("[%0d] round %0d: %0d data writes without W at an entry AWVALID, line %h", cycle,
               round, held.size(), line);
      tick(20);
      g_node[1].u_mem.w_stall_after = -1;
      wait_done();

      // Compare the held writes by bytes, each against its own put and no other
      if (held.size() > 0) late_rounds++;
      if (held.size() > 0 && model.spans_late_w == late_before)
        tb_error($sformatf("round %0d: writes held at an entry AWVALID never compared", round));
      foreach (held[h]) begin
        open_write_t one[$] = '{held[h]};
        int owner = -1;
        for (int k = 0; k < PUTS; k++)
          if (model.write_open(1, one, CW_WR_CLIENT_CMP_REQ, lo[k], hi[k])) begin
            if (owner >= 0)
              tb_error($sformatf("held write at %h seen over the bytes of puts %0d and %0d",
                                 held[h].lo, owner, k));
            owner = k;
          end
        if (owner < 0)
          tb_error($sformatf("held write at %h not seen over the bytes of any put", held[h].lo));
        checked++;
      end
    end
    $display("[%0d] %0d rounds with writes held at an entry AWVALID, %0d writes checked", cycle,
             late_rounds, checked);
    if (late_rounds == 0) tb_error("no entry AWVALID came while a data write waited for its W");
  endtask

  // MSIs by count threshold
  task automatic test_irq_moderation_count();
    int seen_before;
    mem_timing(4, 10, 4, 20, 0);
    setup_ring(1, 5, 8, 4, 0);
    $display("[%0d] node 1 ctx 5 raises an MSI every 4 interrupting entries", cycle);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 4; i++) begin
        imm_ntf(0, 1, 5, 5, random_word(), dst_page(1) + 8 * i, 8, CMP_NTF, 1);
        imm_ntf(0, 1, 5, 5, random_word(), dst_page(1) + 64 + 8 * i, 8, CMP_NTF, 0);
        wait_done(20000, 20);
      end
      tick(200);
      if (model.rings[1][5].msi_seen != round + 1)
        tb_error($sformatf("round %0d: %0d MSIs, expected %0d", round, model.rings[1][5].msi_seen,
                           round + 1));
    end

    // Entries of other kinds count too
    $display("[%0d] gets answered from node 1 ctx 5 with the responder entry and interrupt", cycle);
    seen_before = model.rings[1][5].msi_seen;
    for (int i = 0; i < 8; i++)
      get(0, 1, 5, 5, src_page(i), dst_page(0) + 8 * i, 16, RSP_NTF, DB_TOGETHER, 0, 0, 1);
    wait_done(20000);
    tick(300);
    if (model.rings[1][5].msi_seen != seen_before + 2)
      tb_error($sformatf("%0d MSIs for 8 responder entries, expected 2",
                         model.rings[1][5].msi_seen - seen_before));

    // No MSI without the interrupt bit
    seen_before = model.msi_total;
    for (int i = 0; i < 10; i++)
      imm_ntf(0, 1, 5, 5, random_word(), dst_page(1) + 8 * i, 8, CMP_NTF, 0);
    wait_done(20000);
    tick(300);
    if (model.msi_total != seen_before) tb_error("MSI for entries without the interrupt bit");
  endtask

  // MSIs by holdoff timer, and by count and timer together
  task automatic test_irq_moderation_holdoff();
    longint start;
    mem_timing(4, 10, 4, 20, 0);
    setup_ring(1, 4, 8, 0, 2);
    $display("[%0d] node 1 ctx 4 with a holdoff of 512 cycles", cycle);
    for (int round = 0; round < 3; round++) begin
      start = cycle;
      for (int i = 0; i < 3; i++)
        imm_ntf(0, 1, 4, 4, random_word(), dst_page(1) + 8 * i, 8, CMP_NTF, 1);
      wait_done(20000, 20);
      while (model.rings[1][4].msi_seen < round + 1 && cycle - start < 3000) tick(4);
      $display("[%0d] round %0d: MSI %0d cycles after the first doorbell", cycle, round,
               cycle - start);
      if (model.rings[1][4].msi_seen != round + 1)
        tb_error($sformatf("round %0d: %0d MSIs, expected %0d", round, model.rings[1][4].msi_seen,
                           round + 1));
      tick(1000);
    end

    // Count threshold 3 and holdoff 1024 on ctx 3
    setup_ring(1, 3, 8, 3, 4);
    $display("[%0d] node 1 ctx 3 with threshold 3 and holdoff 1024 cycles", cycle);
    for (int i = 0; i < 3; i++)
      imm_ntf(0, 1, 3, 3, random_word(), dst_page(1) + 8 * i, 8, CMP_NTF, 1);
    wait_done(20000, 300);
    if (model.rings[1][3].msi_seen != 1) tb_error("no MSI at the count threshold");
    imm_ntf(0, 1, 3, 3, 64'h1, dst_page(1), 8, CMP_NTF, 1);
    wait_done(20000, 20);
    start = cycle;
    while (model.rings[1][3].msi_seen < 2 && cycle - start < 3000) tick(4);
    $display("[%0d] MSI by holdoff %0d cycles after the single entry", cycle, cycle - start);
    if (model.rings[1][3].msi_seen != 2) tb_error("no MSI when the holdoff expired");
    tick(2000);
  endtask

  // Teardown of a context whose gets are outstanding at the remote node
  task automatic test_teardown_remote_gets();
    int gets[$];
    longint done_cycle;
    longint sent_cycle;
    logic [31:0] unused;
    logic [1:0] resp;
    mem_timing(4, 12, 2, 8, 0);
    set_timeout(0, 0);

    // Part one: the remote node answers after the teardown, which ends the gets itself
    $display("[%0d] gets from node 0 ctx 8 held at node 1", cycle);
    u_switch.response_delay_from[1] = 3000;
    for (int i = 0; i < 4; i++) begin
      get(0, 1, 8, 8, src_page(i), dst_page(0) + 64 * i, 200, CMP_NTF);
      gets.push_back(last_command());
      model.expect_aborted(last_command(), 2);
    end
    foreach (gets[i]) wait_sent(gets[i]);
    sent_cycle = cycle;
    tick(50);

    // Queue more commands of the context behind a long put stalled without credits
    u_switch.hold[0] = 1;
    put(0, 1, 12, 12, src_page(60), dst_page(1), 4096);
    put(0, 1, 12, 12, src_page(61), dst_page(1), 4096);
    tick(400);
    for (int i = 0; i < 40; i++)
      imm_ntf(0, 1, 8, 8, random_word(), dst_page(1) + 8 * (i % 8), 8, CMP_NTF | REQ_NTF);
    while (!drivers_idle()) tick(1);
    tick(20);
    start_teardown(0, 8);
    expect_td_busy(0, 8);
    reg_try(0, 1, reg_offset("CW_REG_TD_CMD"), 9, CW_AXI_RESP_SLVERR, unused, resp);
    $display("[%0d] doorbells of ctx 8 during its teardown", cycle);
    imm_put(0, 1, 8, 8, 64'h77, dst_page(1), 8);
    put(0, 1, 8, 8, src_page(30), dst_page(1), 64);
    while (!drivers_idle()) tick(1);
    u_switch.hold[0] = 0;

    // The teardown ends without waiting for the held responses
    wait_teardown(0, 8, 20000, done_cycle);
    foreach (gets[i])
      if (model.commands[gets[i]].ntf_seen != 1 || model.commands[gets[i]].ntf_err != CW_ERR_ABORTED)
        tb_error($sformatf("get %0d has %0d outcomes at the end of the teardown, expected one ABORTED",
                           gets[i], model.commands[gets[i]].ntf_seen));
    if (done_cycle >= sent_cycle + 3000)
      tb_error($sformatf("teardown done at %0d, after the held responses were released at %0d",
                         done_cycle, sent_cycle + 3000));
    $display("[%0d] %0d queued commands ended ABORTED", cycle, model.err_seen[CW_ERR_ABORTED]);
    if (model.err_seen[CW_ERR_ABORTED] == 0) tb_error("no queued command ended ABORTED");
    imm_put(0, 1, 8, 8, 64'h78, dst_page(1), 8);
    u_switch.response_delay_from[1] = 0;
    wait_done(20000);

    // Part two: the remote node stays silent and the gets time out before the teardown
    $display("[%0d] gets from node 0 ctx 10 with node 1 silent, TIMEOUT 4", cycle);
    set_timeout(0, 4);
    gets.delete();
    u_switch.response_delay_from[1] = 6000;
    for (int i = 0; i < 3; i++) begin
      get(0, 1, 10, 10, src_page(40 + i), dst_page(0) + 64 * i, 100, CMP_NTF);
      gets.push_back(last_command());
      model.expect_timeout(last_command());
      model.commands[last_command()].late = 0;
      model.commands[last_command()].stale = 1;
    end
    foreach (gets[i]) wait_sent(gets[i]);
    for (int i = 0; i < 4000 && model.err_seen[CW_ERR_TIMEOUT] < 3; i++) tick(8);
    start_teardown(0, 10);
    wait_teardown(0, 10, 20000, done_cycle);
    foreach (gets[i])
      if (model.commands[gets[i]].ntf_seen != 1)
        tb_error($sformatf("get %0d has %0d outcomes at the end of the teardown", gets[i],
                           model.commands[gets[i]].ntf_seen));
    if (model.err_seen[CW_ERR_TIMEOUT] != 3)
      tb_error($sformatf("%0d TIMEOUT entries, expected 3", model.err_seen[CW_ERR_TIMEOUT]));
    while (cycle < done_cycle + 6500) tick(64);
    u_switch.response_delay_from[1] = 0;
  endtask

  // Teardown at a node while the peer's puts and gets to that context are in flight
  task automatic test_teardown_inbound_drain();
    int accepted[$];
    int refused[$];
    longint done_cycle;
    longint last_reply = 0;
    longint unsigned slow_page;
    mem_timing(4, 12, 2, 8, 0);
    slow_page = dst_page(1);
    g_node[1].u_mem.slow_write_lo = slow_page;
    g_node[1].u_mem.slow_write_hi = slow_page + 4 * 4096;
    g_node[1].u_mem.slow_write_latency = 1500;
    void'(dst_page(1));
    void'(dst_page(1));
    void'(dst_page(1));
    g_node[1].u_mem.read_latency_min = 600;
    g_node[1].u_mem.read_latency_max = 900;

    // Accepted inbound work: long puts with slow B, and gets
    $display("[%0d] puts and gets from node 0 into node 1 ctx 11", cycle);
    for (int i = 0; i < 4; i++) begin
      put_ntf(0, 1, 11, 11, src_page(i), slow_page + 4096 * i, 4096, CMP_NTF);
      accepted.push_back(last_command());
    end
    for (int i = 0; i < 3; i++) begin
      get(0, 1, 11, 11, src_page(10 + i), dst_page(0), 2048, CMP_NTF | RSP_NTF);
      accepted.push_back(last_command());
    end
    foreach (accepted[i]) wait_sent(accepted[i]);
    tick(300);

    // Teardown at node 1 while those wait for their B or responses
    start_teardown(1, 11);
    expect_td_busy(1, 11);
    $display("[%0d] new requests to node 1 ctx 11 during its teardown", cycle);
    for (int i = 0; i < 3; i++) begin
      put(0, 1, 11, 11, src_page(20 + i), dst_page(1), 300);
      refused.push_back(last_command());
      get(0, 1, 11, 11, src_page(30 + i), dst_page(0), 100, CMP_NTF);
      refused.push_back(last_command());
      imm_put(0, 1, 11, 11, 64'h5, dst_page(1), 4);
      refused.push_back(last_command());
    end
    foreach (refused[i])
      if (model.commands[refused[i]].err != CW_ERR_CTX_DISABLED)
        tb_error($sformatf("command %0d not predicted CTX_DISABLED", refused[i]));
    wait_teardown(1, 11, 30000, done_cycle);
    g_node[1].u_mem.read_latency_min = 4;
    g_node[1].u_mem.read_latency_max = 12;
    foreach (accepted[i]) begin
      if (!model.commands[accepted[i]].done)
        tb_error($sformatf("accepted command %0d not answered when the teardown ended",
                           accepted[i]));
      if (model.commands[accepted[i]].reply_cycle > last_reply)
        last_reply = model.commands[accepted[i]].reply_cycle;
    end
    $display("[%0d] last accepted operation answered at %0d, teardown done at %0d", cycle,
             last_reply, done_cycle);
    if (done_cycle <= last_reply)
      tb_error("teardown completed before the accepted operations ended");

    // The context stays disabled afterwards
    put(0, 1, 12, 11, src_page(40), dst_page(1), 64);
    wait_done(40000);
  endtask

  // Management immediate put and get, allowed and refused
  task automatic test_mgmt_put_get();
    logic [31:0] value;
    int unsigned unmapped = 32'h0100;
    logic [1:0] resp;
    longint unsigned local_page = dst_page(0);
    setup_ctx(1, 21, 1, 0, 8'h21);
    setup_ctx(0, 20, 1, 0, 8'h20);
    reg_try(1, 0, unmapped, 0, CW_AXI_RESP_SLVERR, value, resp);

    $display("[%0d] allowed management puts and gets from node 0 ctx 3 to node 1 ctx 3", cycle);
    mgmt_write(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT"), 32'h0000_1234);
    mgmt_write(0, 1, 3, 3, ctx_offset(30, "CW_CTX_MSI_DATA"), 32'h7e57_0030);
    wait_done();
    reg_expect(1, "CW_REG_TIMEOUT", 32'h1234, 32'hffff);
    reg_read(1, ctx_offset(30, "CW_CTX_MSI_DATA"), value);
    if (value != 32'h7e57_0030) tb_error($sformatf("node 1 ctx 30 MSI_DATA %h after the put", value));
    model.rings[1][30].msi_data = value;
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_ID"), local_page, reg_offset("CW_REG_ID_VALUE"));
    mgmt_read(0, 1, 4, 3, reg_offset("CW_REG_NODE_ID"), local_page + 8, model.node_numbers[1], 4, 1,
              ALL_NTF);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT"), local_page + 16, 32'h1234);
    wait_done();
    for (int i = 0; i < 3; i++) begin
      logic [31:0] expected = (i == 0) ? reg_offset("CW_REG_ID_VALUE") :
          (i == 1) ? model.node_numbers[1] : 32'h1234;
      value = {g_node[0].u_mem.read_byte(local_page + 8 * i + 3),
               g_node[0].u_mem.read_byte(local_page + 8 * i + 2),
               g_node[0].u_mem.read_byte(local_page + 8 * i + 1),
               g_node[0].u_mem.read_byte(local_page + 8 * i)};
      if (value != expected)
        tb_error($sformatf("management get %0d wrote %h at the origin, expected %h", i, value,
                           expected));
    end
    mgmt_write(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT"), 0);

    $display("[%0d] refused at the destination: unprivileged ctx 21, unmapped offset", cycle);
    mgmt_write(0, 1, 3, 21, reg_offset("CW_REG_TIMEOUT"), 32'h99);
    mgmt_read(0, 1, 3, 21, reg_offset("CW_REG_ID"), local_page + 32, 0);
    mgmt_write(0, 1, 3, 3, unmapped, 32'h55, 4, 0);
    mgmt_read(0, 1, 3, 3, unmapped, local_page + 40, 0, 4, 0);
    mgmt_write(0, 1, 3, 40, reg_offset("CW_REG_TIMEOUT"), 32'h98);

    $display("[%0d] bad lengths and alignment at the origin", cycle);
    mgmt_write(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT"), 32'h97, 8);
    mgmt_write(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT"), 32'h96, 2);
    mgmt_write(0, 1, 3, 3, reg_offset("CW_REG_TIMEOUT") + 2, 32'h95, 4);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_ID"), local_page + 48, 0, 8);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_ID") + 1, local_page + 56, 0, 4);

    $display("[%0d] refused at the decoder: unprivileged source, management put and atomic",
             cycle);
    db_store(0, db_addr(1, 3, 20, CW_CMD_IMM_PUT, 0, 1), imm_data(64'h1, 0, 4));
    db_store(0, db_addr(1, 3, 3, CW_CMD_PUT, 1, 1), put_data(src_page(0), 16, 4));
    db_store(0, db_addr(1, 3, 3, CW_CMD_FADD, 1, 1), amo_data(64'h1, 16));
    db_store(0, db_addr(1, 3, 3, CW_CMD_NTF_PUT, 1, 1), 128'h1);
    wait_done();
    reg_expect(1, "CW_REG_TIMEOUT", 0, 32'hffff);
    foreach (model.err_seen[code])
      if (model.err_seen[code] > 0)
        $display("[%0d] %0d error entries %s", cycle, model.err_seen[code], err_name(code));
    if (model.err_seen[CW_ERR_MGMT_DENIED] != 2 || model.err_seen[CW_ERR_WRITE] != 1 ||
        model.err_seen[CW_ERR_READ] != 1 || model.err_seen[CW_ERR_BAD_LENGTH] != 5 ||
        model.err_seen[CW_ERR_CTX_DISABLED] != 1)
      tb_error("error entries differ from the refusals made");
  endtask

  // One error entry for every error code the doorbells can produce
  task automatic test_error_ntf_all();
    longint unsigned page;
    mem_timing(10, 30, 4, 20, 0);
    $display("[%0d] origin errors", cycle);
    put(0, 1, 1, 1, src_page(0), dst_page(1), 0);
    put(0, 1, 1, 1, src_page(0) + 4000, dst_page(1), 200);
    atomic(0, 1, 1, 1, CW_CMD_FADD, 64'h1, amo_word(1) + 4);
    read_error_range(0, src_page(3), src_page(3) + 64);
    put(0, 1, 1, 1, src_page(3), dst_page(1), 256);
    db_store(0, db_addr(1, 1, 1, CW_CMD_PUT, 0), put_data(src_page(4), dst_page(1), 64));
    wait_done();

    $display("[%0d] NACKed at the destination", cycle);
    setup_ctx(1, 21, 1, 0, 8'h21);
    imm_put(0, 1, 2, 40, 64'h1, dst_page(1), 8);
    mgmt_write(0, 1, 2, 21, reg_offset("CW_REG_TIMEOUT"), 32'h1);
    db_store(0, db_addr(1, 2, 2, CW_CMD_IMM_PUT, 0), imm_data(64'h2, dst_page(1) + 8, 8));
    page = dst_page(1);
    write_error_range(1, page + 1024, page + 1056);
    put(0, 1, 2, 2, src_page(5), page + 1000, 100);
    read_error_range(0, src_page(6) + 3072, src_page(6) + 3104);
    put(0, 1, 2, 2, src_page(6), dst_page(1), 4096);
    read_error_range(1, src_page(9), src_page(9) + 32);
    get(0, 1, 2, 2, src_page(9), dst_page(0), 64, CMP_NTF);
    wait_done();
    set_global_enable(1, 0);
    imm_put(0, 1, 2, 2, 64'h3, dst_page(1), 8);
    wait_done();
    set_global_enable(1, 1);

    $display("[%0d] origin response lane write error and timeout", cycle);
    page = dst_page(0);
    write_error_range(0, page, page + 64);
    get(0, 1, 3, 3, src_page(7), page + 16, 32, CMP_NTF);
    wait_done();
    set_timeout(0, 2);
    u_switch.response_delay_from[1] = 3000;
    get(0, 1, 3, 3, src_page(8), dst_page(0), 64, CMP_NTF);
    model.expect_timeout(last_command());
    wait_model(6000);
    u_switch.response_delay_from[1] = 0;
    tick(3500);
    set_timeout(0, 0);

    $display("[%0d] queued commands aborted by teardown", cycle);
    u_switch.hold[0] = 1;
    put(0, 1, 5, 5, src_page(60), dst_page(1), 4096);
    put(0, 1, 5, 5, src_page(61), dst_page(1), 4096);
    tick(400);
    for (int i = 0; i < 40; i++) imm_put(0, 1, 4, 4, 64'h10 + i, dst_page(1) + 8 * (i % 8), 8);
    while (!drivers_idle()) tick(1);
    tick(20);
    start_teardown(0, 4);
    u_switch.hold[0] = 0;
    begin
      longint done_cycle;
      wait_teardown(0, 4, 20000, done_cycle);
    end
    wait_done();
    foreach (model.err_seen[code])
      if (model.err_seen[code] > 0)
        $display("[%0d] %0d error entries %s", cycle, model.err_seen[code], err_name(code));
    for (int code = CW_ERR_BAD_LENGTH; code <= CW_ERR_NODE_DISABLED; code++)
      if (model.err_seen[code] == 0) tb_error($sformatf("no error entry %s", err_name(code)));
    setup_ctx(0, 4, 1, 1, 8'h44);
  endtask

  // Final B of an operation to its entry's AWVALID, at the destination of puts and at the origin
  // of gets
  task automatic test_perf_ntf_latency();
    localparam int NTF_PUT_TRIALS = 5;
    int put_sizes[NTF_PUT_TRIALS] = '{8, 64, 200, 256, 300};
    int put_offsets[NTF_PUT_TRIALS] = '{8, 64, 40, 0, 100};
    int worst = 0;
    int worst_ntf_put = 0;
    int worst_get = 0;
    mem_timing(10, 10, 4, 4, 0, 0);
    for (int trial = 0; trial < 6; trial++) begin
      int dst = (trial < 4) ? 1 : 0;
      longint last_b = -1;
      longint entry_aw = -1;
      int client = (trial < 4) ? CW_WR_CLIENT_CMP_REQ : CW_WR_CLIENT_CMP_RSP;
      string what = (trial >= 4) ? "get" : (trial % 2 == 0) ? "immediate put" : "put";
      fork
        begin
          if (trial >= 4) get(0, 1, 1, 1, src_page(trial), dst_page(0) + 32, 200, CMP_NTF);
          else if (trial % 2 == 0) imm_ntf(0, 1, 1, 1, random_word(), dst_page(1), 8, CMP_NTF);
          else put_ntf(0, 1, 1, 1, src_page(trial), dst_page(1) + 64, 600, CMP_NTF);
          wait_done(20000, 100);
        end
        begin
          longint limit = cycle + 20000;
          while (entry_aw < 0 && cycle < limit) begin
            @(negedge clk);
            if (dst == 1 && g_node[1].axi_bvalid && g_node[1].axi_bready &&
                g_node[1].axi_bid[6:4] == 3'(client))
              last_b = cycle;
            if (dst == 0 && g_node[0].axi_bvalid && g_node[0].axi_bready &&
                g_node[0].axi_bid[6:4] == 3'(client))
              last_b = cycle;
            if (host_aw_new[dst] && host_awid_client[dst] == 3'(CW_WR_CLIENT_NTF)) entry_aw = cycle;
          end
        end
      join
      $display("[%0d] %s: final B at %0d, entry AWVALID at %0d, %0d cycles", cycle, what, last_b,
               entry_aw, entry_aw - last_b);
      if (last_b < 0 || entry_aw < 0) begin
        tb_error($sformatf("%s: data B at %0d, entry AWVALID at %0d", what, last_b, entry_aw));
        continue;
      end
      if (trial >= 4) begin
        if (entry_aw - last_b > worst_get) worst_get = int'(entry_aw - last_b);
      end else if (entry_aw - last_b > worst) begin
        worst = int'(entry_aw - last_b);
      end
    end

    // Time notification puts right behind a put to the same context
    for (int trial = 0; trial < NTF_PUT_TRIALS; trial++) begin
      longint put_b = -1;
      longint ntf_head = -1;
      longint entry_aw = -1;
      int put_id;
      int ntf_id;
      int latency;
      $display("[%0d] %0d-byte put then a notification put to node 1 ctx 1", cycle,
               put_sizes[trial]);
      put_ntf(0, 1, 1, 1, src_page(8 + trial), dst_page(1) + put_offsets[trial], put_sizes[trial],
              0);
      put_id = last_command();
      ntf_put(0, 1, 1, 1, 64'h4b4b_0000 + trial, 8'(trial), 0);
      ntf_id = last_command();
      fork
        begin
          wait_done(20000, 100);
        end
        begin
          longint limit = cycle + 20000;
          while (entry_aw < 0 && cycle < limit) begin
            @(negedge clk);
            if (g_node[1].axi_bvalid && g_node[1].axi_bready &&
                g_node[1].axi_bid[6:4] == 3'(CW_WR_CLIENT_CMP_REQ))
              put_b = cycle;
            if (in_valid[1] && in_head[1] && in_vc[1] == CW_VC_REQ &&
                in_data[1][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NTF_PUT)
              ntf_head = cycle;
            if (host_aw_new[1] && host_awid_client[1] == 3'(CW_WR_CLIENT_NTF)) entry_aw = cycle;
          end
        end
      join
      latency = int'(entry_aw - put_b);
      $display("[%0d] notification put in at %0d, final B at %0d, entry AWVALID at %0d, %0d cycles",
               cycle, ntf_head, put_b, entry_aw, latency);
      if (model.commands[put_id].outcome != OUT_ACK || model.commands[ntf_id].outcome != OUT_ACK)
        tb_error("test setup: commands not predicted to succeed");

      // The notification put must be waiting for the B, or the trial measures nothing
      if (put_b < 0 || entry_aw < 0 || ntf_head < 0 || ntf_head >= put_b) begin
        tb_error($sformatf("notification put in at %0d, put's final B at %0d, entry at %0d",
                           ntf_head, put_b, entry_aw));
        continue;
      end
      $display("PERF ntf_put_after_put_%0d_final_b_to_ntf_awvalid %0d cycles (limit 4)",
               put_sizes[trial], latency);
      if (latency > worst_ntf_put) worst_ntf_put = latency;
    end
    $display("PERF final_b_to_ntf_awvalid %0d cycles (limit 4)", worst);
    $display("PERF ntf_put_final_b_to_ntf_awvalid %0d cycles (limit 4)", worst_ntf_put);
    $display("PERF get_final_b_to_ntf_awvalid %0d cycles (limit 4)", worst_get);
    if (worst > 4) tb_error($sformatf("final B to notification AWVALID %0d cycles, limit 4", worst));
    if (worst_ntf_put > 4)
      tb_error($sformatf("put's final B to notification put's entry AWVALID %0d cycles, limit 4",
                         worst_ntf_put));
    if (worst_get > 4)
      tb_error($sformatf("get final B to origin entry AWVALID %0d cycles, limit 4", worst_get));
  endtask

  // Write channel of node 1 during a rate run
  bit rate_watch = 0;
  int rate_b_latency = 0;
  int rate_b_checked = 0;
  int rate_b_wrong = 0;
  int rate_ready_low = 0;
  longint rate_wlast_cycles[$];

  always @(negedge clk) begin
    if (rate_watch && rst_n[1]) begin
      if (!g_node[1].axi_awready || !g_node[1].axi_wready) rate_ready_low++;
      if (g_node[1].axi_wvalid && g_node[1].axi_wready && g_node[1].axi_wlast)
        rate_wlast_cycles.push_back(cycle);
      if (g_node[1].axi_bvalid && g_node[1].axi_bready) begin
        if (rate_wlast_cycles.size() == 0) begin
          rate_b_wrong++;
        end else begin
          automatic longint wlast = rate_wlast_cycles.pop_front();
          if (cycle - wlast != rate_b_latency) begin
            if (rate_b_wrong < 5)
              $display("[%0d] ERROR B %0d cycles after its last W beat at %0d, expected %0d", cycle,
                       cycle - wlast, wlast, rate_b_latency);
            rate_b_wrong++;
          end
        end
        rate_b_checked++;
      end
    end
  end

  // Command rate with the completer notification set, at each fixed write response latency
  task automatic test_perf_rate_ntf();
    int first = 1;
    int last = 8;
    int chosen;
    if ($value$plusargs("B_LATENCY=%d", chosen)) begin
      first = chosen;
      last = chosen;
    end
    for (int latency = first; latency <= last; latency++) rate_ntf_run(latency, latency - first);
  endtask

  // The host model answers a write 1 cycle after its last W beat when its write latency is 0, so
  // it is set to one less than the B latency wanted. Each run writes its own destination region.
  task automatic rate_ntf_run(int b_latency, int run);
    int total = 10000;
    int entries_before = model.entry_total[1];
    real per_cycle;
    longint span;
    $display("[%0d] 10,000 immediate puts with completer entries, B %0d cycles after the last W",
             cycle, b_latency);
    mem_timing(8, 8, b_latency - 1, b_latency - 1, 0, 0);
    rate_b_latency = b_latency;
    rate_b_checked = 0;
    rate_b_wrong = 0;
    rate_ready_low = 0;
    rate_wlast_cycles.delete();
    clear_events();
    record_events = 1;
    rate_watch = 1;
    for (int i = 0; i < total; i++)
      imm_ntf(0, 1, i % 64, i % 64, random_word(), DST_BASE + 48'h10_0000 * run + 8 * i, 8,
              CMP_NTF);
    wait_done(400000, 100);
    rate_watch = 0;
    record_events = 0;

    // Check the host's write channel held the condition
    $display("[%0d] %0d B checked, %0d off the latency, %0d cycles with AWREADY or WREADY low",
             cycle, rate_b_checked, rate_b_wrong, rate_ready_low);
    if (rate_b_checked < total || rate_wlast_cycles.size() > 0 || rate_b_wrong > 0 ||
        rate_ready_low > 0)
      tb_error($sformatf("B latency %0d not held: %0d B, %0d wrong, %0d unanswered, %0d not ready",
                         b_latency, rate_b_checked, rate_b_wrong, rate_wlast_cycles.size(),
                         rate_ready_low));

    if (w_fire_cycles[0].size() != total) begin
      tb_error($sformatf("%0d doorbell beats seen, expected %0d", w_fire_cycles[0].size(), total));
    end else begin
      span = w_fire_cycles[0][total-1] - w_fire_cycles[0][0] + 1;
      per_cycle = real'(total) / real'(span);
      $display("PERF doorbell_rate_ntf_b%0d %0.3f commands per cycle over %0d cycles (limit 0.500)",
               b_latency, per_cycle, span);
      if (per_cycle < 0.5)
        tb_error($sformatf("command rate %0.3f per cycle below 0.5 with B latency %0d", per_cycle,
                           b_latency));
    end
    if (model.entry_total[1] - entries_before != total)
      tb_error($sformatf("%0d completer entries at node 1, expected %0d",
                         model.entry_total[1] - entries_before, total));
  endtask

  // Random traffic with every notification kind
  task automatic ntf_traffic(int count, int contexts, bit irq);
    for (int i = 0; i < count; i++) begin
      int src = $urandom_range(1);
      int dst = $urandom_range(1);
      int ctx = $urandom_range(contexts - 1);
      int ntf = $urandom_range(7);
      case ($urandom_range(4))
        0: begin
          int page_index = $urandom_range(255);
          int len = $urandom_range(1, 4096);
          put_ntf(src, dst, ctx, ctx, src_page(page_index), dst_page(dst), len, ntf, irq);
        end
        1: imm_ntf(src, dst, ctx, ctx, random_word(), dst_page(dst) + 8, 8, ntf, irq);
        2: begin
          int page_index = $urandom_range(255);
          int len = $urandom_range(1, 2048);
          get(src, dst, ctx, ctx, src_page(page_index), dst_page(src), len, ntf, DB_TOGETHER, 0, 0,
              irq);
        end
        3: random_ntf_put(src, dst, ctx, ctx, ntf, irq);
        default: amo_ntf(src, dst, ctx, ctx, CW_CMD_FADD, 64'($urandom), amo_word(dst), ntf, irq);
      endcase
    end
  endtask

  // Reset one node with entries, MSIs and a teardown in flight
  task automatic test_reset_ntf(int node);
    mem_timing(4, 30, 2, 20, 10);
    switch_delays(4, 4);
    set_timeout(1 - node, 40);
    for (int c = 0; c < 4; c++) set_irq_mod(node, c, 2, 0);
    $display("[%0d] traffic with notifications and interrupts both ways", cycle);
    ntf_traffic(150, 8, 1);
    while (!drivers_idle()) tick(4);

    // Let ctx 6 answer the requests already sent to it. One that arrives after the teardown start
    // is NACKed, and the model fixed its outcome at the doorbell.
    for (int wait_cycles = 0; model.replies_owed(node, 6) > 0; wait_cycles += 4) begin
      if (wait_cycles > 20000) begin
        tb_error($sformatf("node %0d ctx 6 still owes %0d replies", node,
                           model.replies_owed(node, 6)));
        break;
      end
      tick(4);
    end
    u_switch.response_delay_from[1 - node] = 2000;
    get(node, 1 - node, 6, 6, src_page(200), dst_page(node), 256, CMP_NTF);
    tick(100);
    start_teardown(node, 6);
    ntf_traffic(80, 6, 1);
    tick(100 + $urandom_range(200));
    if (model.pending() == 0) tb_error("nothing in flight at the reset");
    reset_node(node, 6);
    u_switch.response_delay_from[1 - node] = 0;
    reg_expect(node, "CW_REG_TD_STATUS", 0);
    reg_expect(node, "CW_REG_STATUS", 0);
    reg_expect(node, "CW_REG_CNT_OVERFLOW", 0);
    $display("[%0d] draining", cycle);
    wait_done(200000, 3000);
    setup_node(node, 16, 90);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    $display("[%0d] traffic after reset", cycle);
    for (int c = 0; c < 4; c++) set_irq_mod(node, c, 3, 0);
    ntf_traffic(120, 8, 1);
  endtask

  // A register and a doorbell access in the first cycle after each reset
  task automatic test_first_cycle_ntf();
    ntf_traffic(30, 8, 0);
    wait_done();
    for (int node = 0; node < NODES; node++) begin
      logic [31:0] value;
      $display("[%0d] reset node %0d, ring register and doorbell in its first cycle", cycle, node);
      rst_n[node] = 1'b0;
      model.node_reset(node);
      tick(8);
      rst_n[node] = 1'b1;
      ntf_put(node, 1 - node, 0, 0, 64'h1, 8'h1, REQ_NTF);
      reg_read(node, ctx_offset(0, "CW_CTX_RING_WRITE"), value);
      if (value != 0) tb_error($sformatf("node %0d RING_WRITE %h in the first cycle", node, value));
      reg_read(node, ctx_offset(0, "CW_CTX_RING_SIZE"), value);
      if (value != 0) tb_error($sformatf("node %0d RING_SIZE %h after reset", node, value));
      wait_done();
      check_counters(node);
      clear_counters(node);
      setup_node(node, 16, 60 + node);
    end
    $display("[%0d] traffic with notifications after the resets", cycle);
    ntf_traffic(60, 8, 0);
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("ntf_basic", test_ntf_basic())
  `CW_TB_TEST("ntf_ring_fill_gets", test_ntf_ring_fill_gets())
  `CW_TB_TEST("dr6_read_index_race", test_dr6_read_index_race())
  `CW_TB_TEST("dr7_put_then_ntf_put", test_dr7_put_then_ntf_put())
  `CW_TB_TEST("scoreboard_held_w", test_scoreboard_held_w())
  `CW_TB_TEST("irq_moderation_count", test_irq_moderation_count())
  `CW_TB_TEST("irq_moderation_holdoff", test_irq_moderation_holdoff())
  `CW_TB_TEST("teardown_remote_gets", test_teardown_remote_gets())
  `CW_TB_TEST("teardown_inbound_drain", test_teardown_inbound_drain())
  `CW_TB_TEST("mgmt_put_get", test_mgmt_put_get())
  `CW_TB_TEST("error_ntf_all", test_error_ntf_all())
  `CW_TB_TEST("perf_ntf_latency", test_perf_ntf_latency())
  `CW_TB_TEST("perf_rate_ntf", test_perf_rate_ntf())
  `CW_TB_TEST("reset_ntf0", test_reset_ntf(0))
  `CW_TB_TEST("reset_ntf1", test_reset_ntf(1))
  `CW_TB_TEST("first_cycle_ntf", test_first_cycle_ntf())


  // Notification engine writes of node 1 at the host pins
  typedef struct {
    longint aw_cycle;
    longint b_cycle;
    longint unsigned addr;
    int id;
    bit msi;
    bit failed;
  } pin_ntf_write_t;

  pin_ntf_write_t pin_ntf_writes[$];
  bit pin_ntf_watch = 0;

  // Record each write at its first AWVALID cycle, and pair a B with the oldest open write of its ID
  always @(negedge clk) begin
    int index;
    if (pin_ntf_watch && rst_n[1] && g_node[1].axi_bvalid && g_node[1].axi_bready &&
        g_node[1].axi_bid[6:4] == 3'(CW_WR_CLIENT_NTF)) begin
      index = -1;
      foreach (pin_ntf_writes[i])
        if (index < 0 && pin_ntf_writes[i].b_cycle < 0 &&
            pin_ntf_writes[i].id == int'(g_node[1].axi_bid))
          index = i;
      if (index < 0) begin
        tb_error($sformatf("node 1 notification B with ID %h and no open write",
                           g_node[1].axi_bid));
      end else begin
        pin_ntf_writes[index].b_cycle = cycle;
        pin_ntf_writes[index].failed = g_node[1].axi_bresp != CW_AXI_RESP_OKAY;
      end
    end
    if (pin_ntf_watch && rst_n[1] && host_aw_new[1] &&
        host_awid_client[1] == 3'(CW_WR_CLIENT_NTF))
      pin_ntf_writes.push_back('{cycle, -1, g_node[1].axi_awaddr, int'(g_node[1].axi_awid),
                                 (g_node[1].axi_awaddr & ~48'h1f) ==
                                 (model.msi_addr[1] & ~48'h1f), 0});
  end

  function automatic int pin_ring_ctx(longint unsigned addr);
    if (addr < RING_REGION || addr >= RING_REGION + RING_STRIDE * CW_NUM_CTX) return -1;
    return int'((addr - RING_REGION) / RING_STRIDE);
  endfunction

  // B cycle of the last MSI whose AWVALID came before a cycle
  function automatic longint last_msi_b(longint limit);
    longint b_cycle = -1;
    foreach (pin_ntf_writes[i])
      if (pin_ntf_writes[i].msi && pin_ntf_writes[i].aw_cycle < limit)
        b_cycle = pin_ntf_writes[i].b_cycle;
    return b_cycle;
  endfunction

  // Count the entries of a context from a cycle on, and those answered with an error
  function automatic void pin_entries(int ctx, longint from, output int entries,
                                      output int failed);
    entries = 0;
    failed = 0;
    foreach (pin_ntf_writes[i])
      if (!pin_ntf_writes[i].msi && pin_ntf_writes[i].aw_cycle >= from &&
          pin_ring_ctx(pin_ntf_writes[i].addr) == ctx) begin
        entries++;
        if (pin_ntf_writes[i].failed) failed++;
      end
  endfunction

  // Check the MSIs from a cycle on, while only write errors can send one. A failed MSI is owed
  // again to the next entry written after its report, so each MSI must follow the B of an entry
  // of the context whose AWVALID came after the B of the MSI before it.
  function automatic void check_msi_debts(int ctx, longint from, longint owed_from,
                                          output int msis, output int failed);
    msis = 0;
    failed = 0;
    foreach (pin_ntf_writes[i]) begin
      bit paid = 0;
      if (!pin_ntf_writes[i].msi || pin_ntf_writes[i].aw_cycle < from) continue;
      msis++;
      foreach (pin_ntf_writes[j])
        if (!pin_ntf_writes[j].msi && pin_ring_ctx(pin_ntf_writes[j].addr) == ctx &&
            pin_ntf_writes[j].aw_cycle > owed_from && pin_ntf_writes[j].b_cycle >= 0 &&
            pin_ntf_writes[j].b_cycle < pin_ntf_writes[i].aw_cycle)
          paid = 1;
      if (!paid)
        tb_error($sformatf("MSI at %0d follows the B of no ctx %0d entry with AWVALID after %0d",
                           pin_ntf_writes[i].aw_cycle, ctx, owed_from));
      if (pin_ntf_writes[i].b_cycle < 0)
        tb_error($sformatf("MSI at %0d has no B", pin_ntf_writes[i].aw_cycle));
      if (pin_ntf_writes[i].failed) failed++;
      owed_from = pin_ntf_writes[i].b_cycle;
    end
  endfunction

  // Check a burst with one failed entry: every entry seen, only the given slot failed, and an MSI
  // after its B
  function automatic void check_failed_entry(int ctx, longint from, longint unsigned slot,
                                             int count);
    int entries = 0;
    longint failed_b = -1;
    bit msi_after = 0;
    foreach (pin_ntf_writes[i])
      if (!pin_ntf_writes[i].msi && pin_ntf_writes[i].aw_cycle >= from &&
          pin_ring_ctx(pin_ntf_writes[i].addr) == ctx) begin
        entries++;
        if (pin_ntf_writes[i].failed && (pin_ntf_writes[i].addr != slot || failed_b >= 0))
          tb_error($sformatf("entry write at %h failed, only %h should", pin_ntf_writes[i].addr,
                             slot));
        if (pin_ntf_writes[i].addr == slot && pin_ntf_writes[i].failed)
          failed_b = pin_ntf_writes[i].b_cycle;
      end
    foreach (pin_ntf_writes[i])
      if (pin_ntf_writes[i].msi && failed_b >= 0 && pin_ntf_writes[i].aw_cycle > failed_b)
        msi_after = 1;
    $display("[%0d] ctx %0d: %0d entries at the pins, failed entry B at %0d", cycle, ctx, entries,
             failed_b);
    if (entries != count)
      tb_error($sformatf("%0d entries of ctx %0d at the pins, expected %0d", entries, ctx, count));
    if (failed_b < 0) tb_error($sformatf("entry write at %h not answered with an error", slot));
    else if (!msi_after) tb_error("no MSI after the B of the failed entry");
  endfunction

  // Entries of one context sent back to back
  task automatic ring_burst(int count, int ctx, bit irq);
    longint unsigned page = dst_page(1);
    for (int i = 0; i < count; i++)
      imm_ntf(0, 1, ctx, ctx, random_word(), page + 8 * (i % 32), 8, CMP_NTF, irq);
    wait_done(20000, 60);
  endtask

  // Bursts of entries to a context that owes the MSI of a failed MSI write
  task automatic test_ntf_msi_retry_burst();
    int ctx = 5;
    int first_index;
    int msis;
    int failed;
    int entries;
    int entry_errors;
    int retries;
    int none[$];
    longint from;
    longint owed_from;
    longint unsigned msi = model.msi_addr[1];
    mem_timing(4, 10, 4, 12, 0);
    setup_ring(1, ctx, 6, 1, 0);
    pin_ntf_watch = 1;
    first_index = model.rings[1][ctx].write_index;

    // Fail the MSI of one interrupting entry, then turn moderation off
    $display("[%0d] node 1 ctx %0d: MSI of an interrupting entry answered SLVERR", cycle, ctx);
    write_error_range(1, msi, msi + 4);
    ring_entries(1, ctx, 1);
    expect_msis(1, ctx, 1, "failed MSI");
    set_irq_mod(1, ctx, 0, 0);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, 0, msi);

    // Burst while the MSI address still fails, so each retry fails and is owed again
    $display("[%0d] 24 entries back to back, interrupt bit clear, MSI address failing", cycle);
    from = cycle;
    owed_from = last_msi_b(from);
    ring_burst(24, ctx, 0);
    check_msi_debts(ctx, from, owed_from, retries, failed);
    pin_entries(ctx, from, entries, entry_errors);
    $display("[%0d] %0d MSIs during the burst, %0d failed, %0d entries", cycle, retries, failed,
             entries);
    if (retries < 1 || failed != retries)
      tb_error($sformatf("%0d MSIs in the burst, %0d failed, expected at least one, all failed",
                         retries, failed));
    if (entries != 24 || entry_errors != 0)
      tb_error($sformatf("%0d entries with %0d errors at the pins, expected 24 without",
                         entries, entry_errors));
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1 + retries);
    expect_ntf_capture(1, ctx, 0, msi);

    // The MSI address recovers: the next burst sends exactly one MSI, answered OKAY
    pop_write_error(1);
    $display("[%0d] 16 entries back to back, MSI address answering OKAY", cycle);
    from = cycle;
    owed_from = last_msi_b(from);
    ring_burst(16, ctx, 0);
    expect_msis(1, ctx, 2 + retries, "burst after the MSI address recovered");
    check_msi_debts(ctx, from, owed_from, msis, failed);
    if (msis != 1 || failed != 0)
      tb_error($sformatf("%0d MSIs with %0d failed after recovery, expected one answered OKAY",
                         msis, failed));
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1 + retries);

    // The debt is paid, so a further burst sends none
    $display("[%0d] 16 more entries, no MSI owed", cycle);
    ring_burst(16, ctx, 0);
    expect_msis(1, ctx, 2 + retries, "burst once the MSI was delivered");

    // Every entry written, every slot with its phase
    if (model.rings[1][ctx].write_index != first_index + 57)
      tb_error($sformatf("model saw %0d entries in ctx %0d, expected 57",
                         model.rings[1][ctx].write_index - first_index, ctx));
    resync_ring(1, ctx, none);

    // Moderation by count works as before
    $display("[%0d] threshold 4 again, 8 interrupting entries back to back", cycle);
    set_irq_mod(1, ctx, 4, 0);
    ring_burst(8, ctx, 1);
    expect_msis(1, ctx, 4 + retries, "count MSIs after the debt");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1 + retries);
  endtask

  // Wait for the MSIs of a context to settle and check their number lies in a range
  task automatic expect_msis_between(int node, int ctx, int least, int most, string what);
    tick(300);
    if (model.rings[node][ctx].msi_seen < least || model.rings[node][ctx].msi_seen > most)
      tb_error($sformatf("%s: node %0d ctx %0d saw %0d MSIs, expected %0d to %0d", what, node, ctx,
                         model.rings[node][ctx].msi_seen, least, most));
    else
      $display("[%0d] %s: %0d MSIs, %0d to %0d allowed", cycle, what,
               model.rings[node][ctx].msi_seen, least, most);
  endtask

  // A burst of 16 entries whose seventh is answered SLVERR. The slot is even, because the host
  // memory fails every AW that covers the range, and an entry's AW covers its whole 32-byte beat.
  task automatic entry_error_burst(int ctx, bit irq, int least, int most);
    int failed_slots[$];
    longint from;
    longint unsigned slot;
    int errors = model.counts[1].ntf_err;
    int msis_before = model.rings[1][ctx].msi_seen;
    release_capture(1);
    failed_slots.push_back(model.rings[1][ctx].write_index + 6);
    slot = ring_slot_addr(1, ctx, failed_slots[0]);
    write_error_range(1, slot, slot + CW_NE_BYTES);
    from = cycle;
    ring_burst(16, ctx, irq);
    expect_msis_between(1, ctx, msis_before + least, msis_before + most, "failed entry in a burst");
    pop_write_error(1);
    check_failed_entry(ctx, from, slot, 16);
    foreach (pin_ntf_writes[i])
      if (pin_ntf_writes[i].msi && pin_ntf_writes[i].aw_cycle >= from)
        $display("[%0d] MSI AWVALID at %0d, B at %0d", cycle, pin_ntf_writes[i].aw_cycle,
                 pin_ntf_writes[i].b_cycle);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", errors + 1);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, CW_CMD_IMM_PUT, slot);
    resync_ring(1, ctx, failed_slots);
  endtask

  // A failed entry write among good ones of a burst to the same ring, moderation off
  task automatic test_ntf_entry_error_burst();
    mem_timing(4, 10, 4, 12, 0);
    setup_ring(1, 6, 6, 0, 0);
    pin_ntf_watch = 1;
    $display("[%0d] node 1 ctx 6: entry 7 of a 16-entry burst answered SLVERR", cycle);
    entry_error_burst(6, 0, 1, 1);
    $display("[%0d] the same burst again", cycle);
    entry_error_burst(6, 0, 1, 1);
  endtask

  // The same with threshold 4 and the interrupt bit on every entry. Entries 1 to 4 send one MSI.
  // The failed seventh's MSI is decided after its B and restarts the count there, so the 16
  // entries send 4 MSIs. Where that decision falls at or just after an entry that reaches the
  // threshold, it may also be an MSI of its own, a fifth. The reference model checks which of
  // these the pins allow.
  task automatic test_ntf_entry_error_burst_count();
    mem_timing(4, 10, 4, 12, 0);
    setup_ring(1, 6, 6, 4, 0);
    pin_ntf_watch = 1;
    $display("[%0d] node 1 ctx 6, threshold 4: entry 7 of 16 interrupting entries answered SLVERR",
             cycle);
    entry_error_burst(6, 1, 4, 5);
  endtask

  // An MSI owed after a failed MSI write across a teardown of its context
  task automatic test_ntf_msi_owed_teardown();
    int msis;
    int aborted;
    longint done_cycle;
    longint sent_cycle;
    longint unsigned msi = model.msi_addr[1];
    mem_timing(4, 10, 4, 12, 0);
    for (int ctx = 7; ctx <= 8; ctx++) setup_ring(1, ctx, 6, 1, 0);
    pin_ntf_watch = 1;

    // Fail the MSI of node 1 ctx 7, then tear the context down with no entry in flight
    $display("[%0d] node 1 ctx 7: MSI answered SLVERR, then teardown", cycle);
    write_error_range(1, msi, msi + 4);
    ring_entries(1, 7, 1);
    expect_msis(1, 7, 1, "failed MSI");
    pop_write_error(1);
    set_irq_mod(1, 7, 0, 0);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    expect_ntf_capture(1, 7, 0, msi);
    start_teardown(1, 7);
    wait_teardown(1, 7, 20000, done_cycle);
    expect_msis(1, 7, 1, "teardown with the MSI owed");
    expect_ring_status(1, 7, reg_offset("CW_RING_STATUS_WRITE_ERR"));

    // The first entry after the context is enabled again sends the owed MSI, and only that one
    setup_ctx(1, 7, 1, 1, 8'h77);
    $display("[%0d] node 1 ctx 7 enabled again, entries without the interrupt bit", cycle);
    ring_entries(1, 7, 0);
    expect_msis(1, 7, 2, "first entry after the re-enable");
    ring_entries(2, 7, 0);
    expect_msis(1, 7, 2, "later entries");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    reg_write(1, ctx_offset(7, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
    model.rings[1][7].write_error = 0;
    expect_ring_status(1, 7, 0);

    // Fail the MSI of node 1 ctx 8, which then has a get outstanding at node 0
    $display("[%0d] node 1 ctx 8: MSI answered SLVERR, then a get held at node 0", cycle);
    write_error_range(1, msi, msi + 4);
    ring_entries(1, 8, 1);
    expect_msis(1, 8, 1, "failed MSI");
    pop_write_error(1);
    set_irq_mod(1, 8, 0, 0);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 2);
    u_switch.response_delay_from[0] = 1500;
    get(1, 0, 8, 8, src_page(3), dst_page(1) + 64, 128, CMP_NTF);
    model.expect_aborted(last_command(), 2);
    wait_sent(last_command());
    sent_cycle = cycle;
    tick(50);

    // The teardown's ABORTED entry is the next entry written, so it pays the MSI
    aborted = model.err_seen[CW_ERR_ABORTED];
    start_teardown(1, 8);
    wait_teardown(1, 8, 20000, done_cycle);
    u_switch.response_delay_from[0] = 0;
    expect_msis(1, 8, 2, "ABORTED entry during the teardown");
    if (model.err_seen[CW_ERR_ABORTED] != aborted + 1)
      tb_error($sformatf("%0d ABORTED entries in the teardown, expected 1",
                         model.err_seen[CW_ERR_ABORTED] - aborted));

    // Let the held response arrive and drop, then nothing is owed after the re-enable
    while (cycle < sent_cycle + 1800) tick(16);
    setup_ctx(1, 8, 1, 1, 8'h88);
    $display("[%0d] node 1 ctx 8 enabled again, entries without the interrupt bit", cycle);
    ring_entries(2, 8, 0);
    expect_msis(1, 8, 2, "entries after the re-enable");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 2);
    reg_write(1, ctx_offset(8, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
    model.rings[1][8].write_error = 0;
    expect_ring_status(1, 8, 0);
  endtask

  `CW_TB_TEST("ntf_msi_retry_burst", test_ntf_msi_retry_burst())
  `CW_TB_TEST("ntf_entry_error_burst", test_ntf_entry_error_burst())
  `CW_TB_TEST("ntf_entry_error_burst_count", test_ntf_entry_error_burst_count())
  `CW_TB_TEST("ntf_msi_owed_teardown", test_ntf_msi_owed_teardown())

  // Teardown of a context that owes the MSI of a failed entry
  localparam int TD_OWED_CTX = 9;
  localparam int TD_OWED_ENTRIES = 8;
  localparam int TD_OWED_FAILED = 4;
  localparam int TD_OWED_MSI_SLOW = 60;

  // Allow the teardown 600 cycles from the later of TD_CMD and the B release. The specification
  // gives no figure, and the slowed MSI B takes most of that.
  localparam int TD_OWED_BOUND = 600;
  localparam int TD_OWED_HANG = 20000;

  typedef struct {
    int offset;
    longint command;
    longint failed_b;
    longint last_b;
    longint msi_aw;
    longint msi_b;
    longint busy_read;
    longint done_read;
    string phase;
    string order;
  } td_owed_run_t;

  int td_owed_cmd_addr = -1;
  longint td_owed_cmd[$];
  longint td_owed_rvalid[$];

  // Record TD_CMD handshakes and read responses of node 1
  always @(negedge clk) begin
    if (td_owed_cmd_addr >= 0 && rst_n[1]) begin
      if (g_node[1].reg_awvalid && g_node[1].reg_awready &&
          (g_node[1].reg_awaddr & 16'hfffc) == 16'(td_owed_cmd_addr))
        td_owed_cmd.push_back(cycle);
      if (g_node[1].reg_rvalid && g_node[1].reg_rready) td_owed_rvalid.push_back(cycle);
    end
  end

  // Write TD_CMD without waiting for its response
  function automatic int td_owed_start(int ctx);
    $display("[%0d] teardown of node 1 ctx %0d", cycle, ctx);
    model.teardown_begin(1, ctx);
    return g_node[1].u_reg.issue(1, reg_offset("CW_REG_TD_CMD"), ctx);
  endfunction

  function automatic void td_owed_release();
    $display("[%0d] node 1 ring B responses released", cycle);
    g_node[1].u_mem.b_hold = 0;
  endfunction

  // Entries and MSIs of one run at the pins
  function automatic void td_owed_pins(int ctx, longint from, int first_index,
                                       longint unsigned slot, ref td_owed_run_t run,
                                       output int msis);
    bit seen[longint unsigned];
    int entries = 0;
    run.failed_b = -1;
    run.last_b = -1;
    run.msi_aw = -1;
    run.msi_b = -1;
    msis = 0;
    foreach (pin_ntf_writes[i]) begin
      if (pin_ntf_writes[i].aw_cycle < from) continue;
      if (pin_ntf_writes[i].msi) begin
        msis++;
        if (run.msi_aw < 0) begin
          run.msi_aw = pin_ntf_writes[i].aw_cycle;
          run.msi_b = pin_ntf_writes[i].b_cycle;
        end
        if (pin_ntf_writes[i].failed)
          tb_error($sformatf("MSI at %0d answered with an error", pin_ntf_writes[i].aw_cycle));
        continue;
      end
      if (pin_ring_ctx(pin_ntf_writes[i].addr) != ctx) continue;
      entries++;
      if (seen.exists(pin_ntf_writes[i].addr))
        tb_error($sformatf("entry slot %h written twice", pin_ntf_writes[i].addr));
      seen[pin_ntf_writes[i].addr] = 1;
      if (pin_ntf_writes[i].b_cycle < 0)
        tb_error($sformatf("entry at %h has no B", pin_ntf_writes[i].addr));
      if (pin_ntf_writes[i].b_cycle > run.last_b) run.last_b = pin_ntf_writes[i].b_cycle;
      if (pin_ntf_writes[i].addr == slot) begin
        run.failed_b = pin_ntf_writes[i].b_cycle;
        if (!pin_ntf_writes[i].failed) tb_error($sformatf("entry at %h answered OKAY", slot));
      end else if (pin_ntf_writes[i].failed) begin
        tb_error($sformatf("entry at %h failed, only %h should", pin_ntf_writes[i].addr, slot));
      end
    end

    // Check every slot of the burst once
    for (int i = 0; i < TD_OWED_ENTRIES; i++)
      if (!seen.exists(ring_slot_addr(1, ctx, first_index + i)))
        tb_error($sformatf("entry %0d of the burst never written", first_index + i));
    if (entries != TD_OWED_ENTRIES)
      tb_error($sformatf("%0d entries of ctx %0d at the pins, expected %0d", entries, ctx,
                         TD_OWED_ENTRIES));
  endfunction

  // Name the window the TD_CMD handshake fell in
  function automatic string td_owed_phase(td_owed_run_t run);
    if (run.command < run.failed_b) return "TD_CMD before the failed entry B";
    if (run.command <= run.msi_aw) return "TD_CMD between the failed entry B and the MSI AWVALID";
    if (run.command <= run.msi_b) return "TD_CMD while the MSI write was open";
    return "TD_CMD after the MSI B";
  endfunction

  // Place the MSI against the TD_STATUS reads. The teardown may end once the MSI is decided, so
  // its write may come before or after the done bit is seen.
  function automatic string td_owed_order(td_owed_run_t run);
    if (run.msi_aw < 0) return "none";
    if (run.msi_b >= 0 && run.msi_b < run.busy_read) return "MSI answered before the end";
    if (run.msi_aw < run.busy_read) return "MSI issued before the end";
    if (run.msi_aw > run.done_read) return "MSI issued after the end";
    return "MSI issued within the last poll";
  endfunction

  // One run: a burst with a failed entry, every entry B held, and the teardown started offset
  // cycles from the release of the B responses
  task automatic td_owed_run(int offset, int index, int errors_before, ref int phases[string],
                             ref int orders[string], ref longint longest, output bit hung);
    int ctx = TD_OWED_CTX;
    int first_index = model.rings[1][ctx].write_index;
    int failed_slots[$];
    int ticket;
    int entries;
    int entry_errors;
    int msis;
    int msis_after;
    longint from;
    longint release_cycle;
    longint reenable;
    longint start_limit;
    longint start;
    logic [31:0] status;
    longint unsigned ring_lo = model.rings[1][ctx].base;
    longint unsigned slot = ring_slot_addr(1, ctx, first_index + TD_OWED_FAILED);
    td_owed_run_t run;
    run.offset = offset;
    hung = 0;

    // Fail one entry and hold the B of every entry of the ring
    release_capture(1);
    failed_slots.push_back(first_index + TD_OWED_FAILED);
    write_error_range(1, slot, slot + CW_NE_BYTES);
    g_node[1].u_mem.b_hold_lo = ring_lo;
    g_node[1].u_mem.b_hold_hi = ring_lo + model.ring_bytes(1, ctx);
    g_node[1].u_mem.b_hold = 1;

    // Send the burst and wait until every entry write is issued
    from = cycle;
    for (int i = 0; i < TD_OWED_ENTRIES; i++)
      imm_ntf(0, 1, ctx, ctx, random_word(), dst_page(1) + 8 * i, 8, CMP_NTF, 0);
    start_limit = cycle + 5000;
    do begin
      tick(4);
      pin_entries(ctx, from, entries, entry_errors);
    end while (entries < TD_OWED_ENTRIES && cycle < start_limit);
    if (entries < TD_OWED_ENTRIES)
      tb_error($sformatf("%0d of %0d entry writes issued", entries, TD_OWED_ENTRIES));
    tick(16);

    // Start the teardown around the release
    td_owed_cmd.delete();
    if (offset < 0) begin
      ticket = td_owed_start(ctx);
      tick(-offset);
      release_cycle = cycle;
      td_owed_release();
    end else begin
      release_cycle = cycle;
      td_owed_release();
      tick(offset);
      ticket = td_owed_start(ctx);
    end
    while (!g_node[1].u_reg.finished(ticket)) tick(1);
    void'(g_node[1].u_reg.result(ticket));
    run.command = td_owed_cmd.size() > 0 ? td_owed_cmd[0] : -1;

    // Poll TD_STATUS back to back
    run.busy_read = -1;
    run.done_read = -1;
    do begin
      longint issued = cycle;
      reg_read(1, reg_offset("CW_REG_TD_STATUS"), status);
      if (status[1]) run.done_read = td_owed_rvalid[$];
      else if (status[0]) run.busy_read = issued;
    end while (run.done_read < 0 && cycle < run.command + TD_OWED_HANG);
    if (run.done_read < 0) begin
      tb_error($sformatf("teardown of ctx %0d started at offset %0d not done within %0d cycles",
                         ctx, offset, TD_OWED_HANG));
      hung = 1;
      return;
    end

    // Check the end of the teardown
    check_teardown_end(1, ctx, status);
    tick(TD_OWED_MSI_SLOW + 40);

    // Compare the writes at the pins with the teardown
    td_owed_pins(ctx, from, first_index, slot, run, msis);
    run.phase = td_owed_phase(run);
    run.order = td_owed_order(run);
    $display("[%0d] offset %0d: TD_CMD at %0d, failed B %0d, last entry B %0d, MSI AW %0d B %0d, last busy read %0d, done RVALID %0d",
             cycle, offset, run.command, run.failed_b, run.last_b, run.msi_aw, run.msi_b,
             run.busy_read, run.done_read);
    $display("[%0d] offset %0d: %s, %s", cycle, offset, run.phase, run.order);
    if (run.command < 0) tb_error("no TD_CMD handshake seen");
    if (run.done_read <= run.last_b)
      tb_error($sformatf("teardown done at %0d, before the last entry B at %0d", run.done_read,
                         run.last_b));
    start = run.command > release_cycle ? run.command : release_cycle;
    if (run.done_read - start > longest) longest = run.done_read - start;
    if (run.done_read > start + TD_OWED_BOUND)
      tb_error($sformatf("teardown done at %0d, more than %0d cycles after TD_CMD %0d and the release %0d",
                         run.done_read, TD_OWED_BOUND, run.command, release_cycle));
    if (msis != 1)
      tb_error($sformatf("%0d MSIs during the teardown, expected the one owed", msis));
    else if (run.msi_aw <= run.failed_b)
      tb_error($sformatf("MSI AWVALID at %0d, not after the failed entry B at %0d", run.msi_aw,
                         run.failed_b));
    if (phases.exists(run.phase)) phases[run.phase]++;
    else phases[run.phase] = 1;
    if (orders.exists(run.order)) orders[run.order]++;
    else orders[run.order] = 1;

    // Check the error report, kept through the teardown
    reg_expect(1, "CW_REG_CNT_NTF_ERR", errors_before + index + 1);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, CW_CMD_IMM_PUT, slot);
    pop_write_error(1);

    // Enable the context again, after which nothing is owed
    reenable = cycle;
    setup_ctx(1, ctx, 1, 1, 8'(8'h90 + index));
    ring_entries(2, ctx, 0);
    tick(100);
    msis_after = 0;
    foreach (pin_ntf_writes[i])
      if (pin_ntf_writes[i].msi && pin_ntf_writes[i].aw_cycle >= reenable) msis_after++;
    if (msis_after != 0)
      tb_error($sformatf("%0d MSIs after the re-enable, expected none", msis_after));
    if (model.rings[1][ctx].msi_seen != index + 1)
      tb_error($sformatf("model saw %0d MSIs of ctx %0d after %0d runs", model.rings[1][ctx].msi_seen,
                         ctx, index + 1));
    resync_ring(1, ctx, failed_slots);
  endtask

  task automatic test_ntf_teardown_failed_entry();
    int ctx = TD_OWED_CTX;
    int offsets[$];
    int phases[string];
    int orders[string];
    string windows[$];
    longint longest = 0;
    int errors_before;
    logic [31:0] value;
    bit hung = 0;
    longint unsigned msi_line = model.msi_addr[1] & ~48'h1f;
    mem_timing(4, 10, 8, 8, 0);
    setup_ring(1, ctx, 6, 0, 0);
    pin_ntf_watch = 1;
    td_owed_cmd_addr = int'(reg_offset("CW_REG_TD_CMD"));
    reg_read(1, reg_offset("CW_REG_CNT_NTF_ERR"), value);
    errors_before = int'(value);

    // Keep the MSI write open long enough to start teardowns while it waits for its B
    g_node[1].u_mem.slow_write_lo = msi_line;
    g_node[1].u_mem.slow_write_hi = msi_line + 32;
    g_node[1].u_mem.slow_write_latency = TD_OWED_MSI_SLOW;

    // Sweep the teardown across the failed entry B and the MSI write
    offsets.push_back(-300);
    for (int offset = -12; offset <= 40; offset++) offsets.push_back(offset);
    for (int offset = 44; offset <= 112; offset += 4) offsets.push_back(offset);
    $display("[%0d] node 1 ctx %0d: %0d-entry bursts with entry %0d answered SLVERR, %0d teardown offsets",
             cycle, ctx, TD_OWED_ENTRIES, TD_OWED_FAILED + 1, offsets.size());
    foreach (offsets[i]) begin
      $display("[%0d] run %0d of %0d, teardown offset %0d from the B release", cycle, i + 1,
               offsets.size(), offsets[i]);
      td_owed_run(offsets[i], i, errors_before, phases, orders, longest, hung);
      if (hung) break;
    end
    g_node[1].u_mem.slow_write_latency = 0;
    g_node[1].u_mem.b_hold = 0;
    td_owed_cmd_addr = -1;

    // Report the windows and orders seen, each window at least once
    foreach (phases[phase]) $display("[%0d] %0d runs: %s", cycle, phases[phase], phase);
    foreach (orders[order]) $display("[%0d] %0d runs: %s", cycle, orders[order], order);
    $display("[%0d] teardown done at most %0d cycles after the later of TD_CMD and the release",
             cycle, longest);
    windows = '{"TD_CMD before the failed entry B",
                "TD_CMD between the failed entry B and the MSI AWVALID",
                "TD_CMD while the MSI write was open", "TD_CMD after the MSI B"};
    foreach (windows[i])
      if (!hung && !phases.exists(windows[i])) tb_error($sformatf("no run with %s", windows[i]));
  endtask

  `CW_TB_TEST("ntf_teardown_failed_entry", test_ntf_teardown_failed_entry())
