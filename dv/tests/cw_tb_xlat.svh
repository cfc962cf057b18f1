// Translation tests

  localparam longint unsigned TT_ADDR = 48'h0080_0000_0000;
  localparam longint unsigned TT_SPAN = 48'h0000_0100_0000;
  localparam longint unsigned XLAT_PAGE0 = 36'h0_0004_0000;
  localparam longint unsigned XLAT_PAGES = 4096;
  localparam longint unsigned XLAT_FRAME0 = 36'h0_0500_0000;
  localparam int INV_CTX_SHIFT = 8;

  longint unsigned next_xlat_page[NODES] = '{0, 0};
  longint unsigned next_xlat_frame[NODES] = '{0, 0};

  // Next free byte of each page for get destinations, so no two gets write the same bytes
  int get_cursor[longint unsigned];

  function automatic longint unsigned get_slice(int node, longint unsigned page_nla, int len);
    longint unsigned slot_key = (longint'(node) << 48) | page_nla;
    int offset = get_cursor.exists(slot_key) ? get_cursor[slot_key] : 0;
    if (offset + len > 4096) offset = 0;
    get_cursor[slot_key] = (offset + len + 31) & ~31;
    return page_nla + offset;
  endfunction

  // Request-VC head beats at each ingress, for the bandwidth measurement
  longint xlat_ingress_heads[NODES][$];

  always @(negedge clk)
    for (int n = 0; n < NODES; n++)
      if (record_events && rst_n[n] && in_valid[n] && in_head[n] && in_vc[n] == CW_VC_REQ)
        xlat_ingress_heads[n].push_back(cycle);

  // Write the table registers of a node
  task automatic xlat_setup(int node, longint unsigned size = XLAT_PAGE0 + XLAT_PAGES);
    model.xlat.table_base[node] = TT_ADDR;
    reg_write(node, reg_offset("CW_REG_TT_BASE_LO"), TT_ADDR[31:0]);
    reg_write(node, reg_offset("CW_REG_TT_BASE_HI"), 32'(TT_ADDR[47:32]));
    reg_write(node, reg_offset("CW_REG_TT_SIZE"), 32'(size));
    reg_expect(node, "CW_REG_TT_SIZE", 32'(size));
    model.xlat.tt_base[node] = TT_ADDR;
    model.xlat.tt_size[node] = size;
  endtask

  function automatic longint unsigned new_frame(int node);
    return XLAT_FRAME0 + next_xlat_frame[node]++;
  endfunction

  // Map a fresh NLA page of a node to a fresh frame and return the page's address
  function automatic longint unsigned xlat_page(int node, int owner, bit read = 1, bit write = 1,
                                                bit valid = 1);
    longint unsigned page = XLAT_PAGE0 + next_xlat_page[node]++;
    model.xlat.map(node, page, owner, new_frame(node), read, write, valid);
    return page << 12;
  endfunction

  // Commands with translation, or with the bypass bit when asked
  function automatic void xput(int src_node, int dst_node, int src_ctx, int dst_ctx,
                               longint unsigned src, longint unsigned dst, int len,
                               bit bypass = 0, db_mode_e mode = DB_TOGETHER, int lead = 0,
                               int gap = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_PUT, bypass),
             put_data(src, dst, len), mode, lead, gap);
  endfunction

  function automatic void ximm(int src_node, int dst_node, int src_ctx, int dst_ctx,
                               logic [63:0] value, longint unsigned dst, int len, bit bypass = 0,
                               db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_IMM_PUT, bypass),
             imm_data(value, dst, len), mode, lead, gap);
  endfunction

  function automatic void xget(int src_node, int dst_node, int src_ctx, int dst_ctx,
                               longint unsigned remote, longint unsigned local_addr, int len,
                               bit bypass = 0, int ntf = CMP_NTF);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_GET, bypass, 0, 0, ntf),
             get_data(remote, local_addr, len));
  endfunction

  function automatic void xamo(int src_node, int dst_node, int src_ctx, int dst_ctx, int cmd,
                               logic [63:0] operand, longint unsigned target, bit bypass = 0);
    logic [127:0] data = (cmd == CW_CMD_CAS) ? cas_data(operand[31:0], operand[63:32], target) :
        amo_data(operand, target);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, cmd, bypass), data);
  endfunction

  // Watch INV_CMD and INV_STATUS on the register pins. The done bit can first be set in the cycle
  // after the last old access ends, so the RVALID of the first read that shows it, less one, bounds
  // the completion from above. The AR of the last read that shows it clear, or the INV_CMD AW,
  // bounds it from below, and an old access that ends between the two cannot be judged.
  longint inv_done_shown[NODES] = '{-1, -1};
  longint inv_clear_shown[NODES] = '{-1, -1};

  for (genvar n = 0; n < NODES; n++) begin : g_inv_status
    bit read_open = 0;
    bit answered = 0;
    longint ar_cycle = 0;
    always @(negedge clk)
      if (!rst_n[n]) begin
        read_open = 0;
      end else begin
        if (read_open && g_node[n].reg_rvalid && !answered) begin
          answered = 1;
          if (!g_node[n].reg_rdata[1]) inv_clear_shown[n] = ar_cycle;
          else if (inv_done_shown[n] < 0) inv_done_shown[n] = cycle;
        end
        if (g_node[n].reg_rvalid && g_node[n].reg_rready) read_open = 0;
        if (g_node[n].reg_arvalid && g_node[n].reg_arready) begin
          read_open = (g_node[n].reg_araddr & ~16'h3) == 16'(reg_offset("CW_REG_INV_STATUS"));
          answered = 0;
          ar_cycle = cycle;
        end
        if (g_node[n].reg_awvalid && g_node[n].reg_awready &&
            (g_node[n].reg_awaddr & ~16'h3) == 16'(reg_offset("CW_REG_INV_CMD")) &&
            inv_done_shown[n] < 0)
          inv_clear_shown[n] = cycle;
      end
  end

  // Run an invalidation and return the last cycle in which an access may still use a removed
  // translation. inv_clear_shown then holds the last cycle the done bit was seen clear.
  task automatic xlat_invalidate(int node, int kind, int ctx, longint unsigned page,
                                 output longint done_cycle, input bit page_written = 0);
    logic [31:0] status;
    int polls = 0;
    if (!page_written) begin
      reg_write(node, reg_offset("CW_REG_INV_PAGE_LO"), page[31:0]);
      reg_write(node, reg_offset("CW_REG_INV_PAGE_HI"), 32'(page[35:32]));
    end
    inv_done_shown[node] = -1;
    inv_clear_shown[node] = -1;
    reg_write(node, reg_offset("CW_REG_INV_CMD"),
              kind | (ctx << INV_CTX_SHIFT));

    // Poll back to back, one read every 4 cycles with this driver
    do begin
      reg_read(node, reg_offset("CW_REG_INV_STATUS"), status);
      polls++;
    end while (!status[1] && polls < 5000);
    done_cycle = cycle;
    if (!status[1])
      tb_error($sformatf("node %0d invalidation kind %0d not done after %0d polls", node, kind,
                         polls));
    else if (inv_done_shown[node] < 0 || inv_clear_shown[node] < 0)
      tb_error($sformatf("node %0d INV_CMD or INV_STATUS not seen on the register pins", node));
    else
      done_cycle = inv_done_shown[node] - 1;
    if (status[0])
      tb_error($sformatf("node %0d INV_STATUS %h busy together with done", node, status));
    $display("[%0d] node %0d invalidation kind %0d ctx %0d page %h done after %0d polls, clear at cycle %0d, done shown at cycle %0d",
             cycle, node, kind, ctx, page, polls, inv_clear_shown[node], inv_done_shown[node]);
    reg_write(node, reg_offset("CW_REG_INV_STATUS"), 32'h2);
  endtask

  // Slow the table reads of a node, optionally returning the entry as it was at the AR
  function automatic void slow_walks(int node, int latency, bit snapshot = 1);
    if (node == 0) begin
      g_node[0].u_mem.slow_read_lo = TT_ADDR;
      g_node[0].u_mem.slow_read_hi = TT_ADDR + TT_SPAN;
      g_node[0].u_mem.slow_read_latency = latency;
      g_node[0].u_mem.slow_read_snapshot = snapshot;
    end else begin
      g_node[1].u_mem.slow_read_lo = TT_ADDR;
      g_node[1].u_mem.slow_read_hi = TT_ADDR + TT_SPAN;
      g_node[1].u_mem.slow_read_latency = latency;
      g_node[1].u_mem.slow_read_snapshot = snapshot;
    end
  endfunction

  // Table reads seen at a node, and those still waiting for data
  function automatic int walks_seen(int node, bit open_only);
    int total = 0;
    foreach (cw_tb_xlat_pkg::access_log[node][i])
      if (!cw_tb_xlat_pkg::access_log[node][i].write && cw_tb_xlat_pkg::access_log[node][i].addr >= TT_ADDR &&
          cw_tb_xlat_pkg::access_log[node][i].addr < TT_ADDR + TT_SPAN &&
          (!open_only || cw_tb_xlat_pkg::access_log[node][i].finish < 0))
        total++;
    return total;
  endfunction

  function automatic bit frame_touched(int node, bit write, longint unsigned frame);
    foreach (cw_tb_xlat_pkg::access_log[node][i])
      if (cw_tb_xlat_pkg::access_log[node][i].write == write && (cw_tb_xlat_pkg::access_log[node][i].addr >> 12) == frame)
        return 1;
    return 0;
  endfunction

  // Start cycle of the newest table read still open at a node, or -1
  function automatic longint newest_open_walk(int node);
    longint newest = -1;
    foreach (cw_tb_xlat_pkg::access_log[node][i])
      if (!cw_tb_xlat_pkg::access_log[node][i].write && cw_tb_xlat_pkg::access_log[node][i].addr >= TT_ADDR &&
          cw_tb_xlat_pkg::access_log[node][i].addr < TT_ADDR + TT_SPAN &&
          cw_tb_xlat_pkg::access_log[node][i].finish < 0 &&
          cw_tb_xlat_pkg::access_log[node][i].start > newest)
        newest = cw_tb_xlat_pkg::access_log[node][i].start;
    return newest;
  endfunction

  // Wait for a table read issued within the last few cycles and still open
  task automatic wait_new_walk(int node, int age, int limit);
    int waited = 0;
    while (newest_open_walk(node) < cycle - age && waited < limit) begin
      tick(1);
      waited++;
    end
    if (newest_open_walk(node) < cycle - age)
      tb_error($sformatf("node %0d opened no table read in %0d cycles", node, limit));
    else
      $display("[%0d] table read opened at node %0d after %0d cycles", cycle, node, waited);
  endtask

  task automatic wait_walk(int node, int limit = 3000);
    int waited = 0;
    while (walks_seen(node, 1) == 0 && waited < limit) begin
      tick(1);
      waited++;
    end
    if (waited >= limit) tb_error($sformatf("node %0d issued no table read", node));
  endtask

  // Point a page at a new frame, copying the old frame so reads see the same bytes
  function automatic longint unsigned remap(int node, longint unsigned nla, bit copy);
    longint unsigned page = nla >> 12;
    logic [63:0] old_entry = model.xlat.entries[node][page];
    longint unsigned old_frame = model.xlat.frame_of(node, page);
    longint unsigned frame = new_frame(node);
    if (copy)
      for (longint unsigned b = 0; b < 4096; b++)
        cw_tb_xlat_pkg::host_fill_data[node][(frame<<12)+b] = cw_tb_xlat_pkg::host_byte(node, (old_frame << 12) + b);
    model.xlat.set_entry(node, page, model.xlat.make_entry(
                         old_entry[CW_TTE_VALID_BIT], old_entry[CW_TTE_READ_BIT],
                         old_entry[CW_TTE_WRITE_BIT], int'(old_entry[CW_TTE_OWNER_LSB+:CW_CTX_W]),
                         frame));
    model.remap_page(node, page, frame);
    return old_frame;
  endfunction

  // Software reuses an old frame once the invalidation is done
  function automatic void reuse_frame(int node, longint unsigned frame);
    for (longint unsigned b = 0; b < 4096; b++) begin
      if (node == 0) g_node[0].u_mem.fill_byte((frame << 12) + b, 8'hee);
      else g_node[1].u_mem.fill_byte((frame << 12) + b, 8'hee);
    end
    model.forget_range(node, frame << 12, (frame + 1) << 12);
  endfunction

  // Check the invalidation scoreboard and the table model
  task automatic xlat_scoreboard();
    int bad = model.xlat.check_stale(cycle);
    int accesses = cw_tb_xlat_pkg::access_log[0].size() + cw_tb_xlat_pkg::access_log[1].size();
    $display("[%0d] scoreboard: %0d retired frames, %0d host accesses logged, %0d uses of old frames before completion, %0d late uses",
             cycle, model.xlat.stale.size(), accesses, model.xlat.old_uses, bad);
    $display("[%0d] scoreboard: %0d old uses end in the cycles between the last clear and the first done INV_STATUS read, at most %0d such cycles per invalidation",
             cycle, model.xlat.window_uses, model.xlat.window_widest);

    // Retire the frame of a logged access just before it started, which must be flagged
    for (int n = 0; n < NODES && accesses > 0; n++)
      if (cw_tb_xlat_pkg::access_log[n].size() > 0) begin
        cw_tb_xlat_pkg::access_t probe = cw_tb_xlat_pkg::access_log[n][0];
        model.xlat.retire_frame(n, probe.addr & ~longint'(4095), probe.start - 1, "self-check");
        if (model.xlat.check_stale(cycle, 0) <= bad)
          tb_error("scoreboard did not flag an access after its frame was retired");
        void'(model.xlat.stale.pop_back());
        break;
      end
    $display("[%0d] table model: %0d translations predicted, %0d of them faults", cycle,
             model.xlat.translations, model.xlat.faults_predicted);
    if (bad > 0) tb_error($sformatf("%0d accesses used a frame after its invalidation", bad));
    if (model.xlat.errors > 0) tb_error($sformatf("%0d table model errors", model.xlat.errors));
  endtask

  // Directed commands of every kind and size with translation on, cold then warm
  task automatic test_xlat_basic();
    longint unsigned put_src[NODES][10];
    longint unsigned put_dst[NODES][10];
    longint unsigned get_src[NODES][10];
    longint unsigned get_dst[NODES][10];
    longint unsigned imm_dst[NODES];
    longint unsigned amo_page[NODES];
    mem_timing(10, 40, 4, 20, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    for (int s = 0; s < 10; s++)
      for (int n = 0; n < NODES; n++) begin
        put_src[n][s] = xlat_page(n, s, 1, 0);
        put_dst[n][s] = xlat_page(n, s + 3, 0, 1);
        get_src[n][s] = xlat_page(n, s + 5, 1, 0);
        get_dst[n][s] = xlat_page(n, s + 1, 0, 1);
      end
    for (int n = 0; n < NODES; n++) begin
      imm_dst[n] = xlat_page(n, 7, 0, 1);
      amo_page[n] = xlat_page(n, 9, 1, 1);
    end
    for (int round = 0; round < 2; round++) begin
      $display("[%0d] %s TLB: puts, gets, immediate puts and atomics both ways", cycle,
               round == 0 ? "cold" : "warm");
      foreach (SIZES[s]) begin
        int len = SIZES[s];
        for (int src = 0; src < NODES; src++) begin
          int dst = 1 - src;
          int src_offset = $urandom_range(4096 - len);
          int dst_offset = $urandom_range(4096 - len);
          xput(src, dst, s, s + 3, put_src[src][s] + src_offset, put_dst[dst][s] + dst_offset, len,
               0, db_mode_e'(s % 3), s % 3 == 2 ? 2 : 0);
          xget(src, dst, s + 1, s + 5, get_src[dst][s] + src_offset, get_dst[src][s] + dst_offset,
               len);
        end
      end
      for (int len = 1; len <= 8; len++)
        for (int src = 0; src < NODES; src++) begin
          logic [63:0] value = random_word();
          int offset = $urandom_range(8 - len);
          ximm(src, 1 - src, len, 7, value, imm_dst[1 - src] + 64 * round + 8 * len + offset, len);
        end
      for (int src = 0; src < NODES; src++) begin
        xamo(src, 1 - src, 2, 9, CW_CMD_FADD, 64'h11 + round, amo_page[1 - src] + 8 * src);
        xamo(src, 1 - src, 3, 9, CW_CMD_SWAP, random_word(), amo_page[1 - src] + 16 + 8 * src);
        xamo(src, 1 - src, 4, 9, CW_CMD_CAS, {$urandom, 32'h0}, amo_page[1 - src] + 32 + 4 * src);
      end

      // Bypass commands from privileged contexts in between
      put(0, 1, 5, 5, src_page(round), dst_page(1) + 100, 700);
      imm_put(1, 0, 6, 6, 64'h0123_4567_89ab_cdef, dst_page(0) + 8, 8);
      get(1, 0, 7, 7, src_page(4 + round), dst_page(1) + 32, 300);
      atomic(0, 1, 8, 8, CW_CMD_FADD, 64'h5, amo_word(1));
      wait_done();
    end
    xlat_scoreboard();
  endtask

  // Random table contents at both ends and random traffic of every command
  task automatic test_xlat_random();
    localparam int POOL = 16;
    localparam int OWNERS = 4;
    longint unsigned src_pool[NODES][POOL];
    longint unsigned dst_pool[NODES][POOL];
    longint unsigned amo_pool[NODES][4];
    longint unsigned beyond[NODES];
    longint unsigned old_frames[NODES][$];
    cw_tb_xlat_pkg::access_log_on = 1;
    random_mem_timing();
    random_switch_delays(30, 40);
    g_node[0].u_db.bready_gap_percent = 20;
    g_node[1].u_db.bready_gap_percent = 20;
    for (int n = 0; n < NODES; n++) begin
      xlat_setup(n, XLAT_PAGE0 + 2 * POOL + 4);
      for (int i = 0; i < POOL; i++) begin
        src_pool[n][i] = (XLAT_PAGE0 + i) << 12;
        dst_pool[n][i] = (XLAT_PAGE0 + POOL + i) << 12;
      end
      for (int i = 0; i < 4; i++) amo_pool[n][i] = (XLAT_PAGE0 + 2 * POOL + i) << 12;
      beyond[n] = (XLAT_PAGE0 + 2 * POOL + 4 + $urandom_range(100)) << 12;
    end

    for (int phase = 0; phase < 2; phase++) begin
      int faults_before = model.xlat.faults_predicted;
      int translations_before = model.xlat.translations;

      // Fill both tables with mostly good entries, some invalid, some with a wrong owner or
      // a missing permission
      for (int n = 0; n < NODES; n++)
        for (int i = 0; i < 2 * POOL + 4; i++) begin
          longint unsigned page = XLAT_PAGE0 + i;
          int owner = i % OWNERS;
          bit read = (i < POOL) || (i >= 2 * POOL) || $urandom_range(1);
          bit write = (i >= POOL);
          bit valid = 1;
          int pick = $urandom_range(99);
          if (pick < 8) valid = 0;
          else if (pick < 16) owner = (owner + 1 + $urandom_range(OWNERS - 2)) % OWNERS;
          else if (pick < 24) begin
            if (i < POOL) read = 0;
            else write = 0;
          end
          if (model.xlat.entries[n].exists(page))
            old_frames[n].push_back(model.xlat.frame_of(n, page));
          model.xlat.map(n, page, owner, new_frame(n), read, write, valid);
        end

      // Drop what the TLBs hold from the last phase
      if (phase > 0)
        for (int n = 0; n < NODES; n++) begin
          longint done_cycle;
          xlat_invalidate(n, CW_INV_ALL, 0, 0, done_cycle);
          foreach (old_frames[n][i])
            model.xlat.retire_frame(n, old_frames[n][i] << 12, done_cycle, "invalidate all",
                                   inv_clear_shown[n]);
          old_frames[n].delete();
        end

      $display("[%0d] phase %0d: random traffic", cycle, phase);
      for (int i = 0; i < 160; i++) begin
        int src = $urandom_range(1);
        int dst = $urandom_range(1);
        int ctx = $urandom_range(OWNERS - 1);
        int peer_ctx = $urandom_range(OWNERS - 1);
        int kind = $urandom_range(99);
        int slot = OWNERS * $urandom_range(POOL / OWNERS - 1);
        int src_index = ($urandom_range(3) == 0) ? $urandom_range(POOL - 1) : slot + ctx;
        int dst_index = ($urandom_range(3) == 0) ? $urandom_range(POOL - 1) :
            OWNERS * $urandom_range(POOL / OWNERS - 1) + peer_ctx;
        int len = ($urandom_range(2) == 0) ? $urandom_range(4096, 1) : $urandom_range(300, 1);
        int src_offset = $urandom_range(4096 - len);
        int dst_offset = $urandom_range(4096 - len);
        longint unsigned remote_dst = ($urandom_range(19) == 0) ? beyond[dst] : dst_pool[dst][dst_index];
        longint unsigned local_src = ($urandom_range(19) == 0) ? beyond[src] : src_pool[src][src_index];
        if (kind < 35) begin
          xput(src, dst, ctx, peer_ctx, local_src + src_offset, remote_dst + dst_offset, len);
        end else if (kind < 55) begin
          int imm_len = $urandom_range(8, 1);
          logic [63:0] value = random_word();
          int word_index = $urandom_range(511);
          int offset = 8 * word_index + $urandom_range(8 - imm_len);
          ximm(src, dst, ctx, peer_ctx, value, remote_dst + offset, imm_len);
        end else if (kind < 80) begin
          longint unsigned remote_src = ($urandom_range(19) == 0) ? beyond[dst] :
              src_pool[dst][OWNERS * $urandom_range(POOL / OWNERS - 1) + peer_ctx];
          longint unsigned local_dst = ($urandom_range(19) == 0) ? beyond[src] :
              dst_pool[src][OWNERS * $urandom_range(POOL / OWNERS - 1) + ctx];
          int get_len = $urandom_range(512, 1);
          int remote_offset = $urandom_range(4096 - get_len);
          int ntf = $urandom_range(1) ? CMP_NTF : 0;
          xget(src, dst, ctx, peer_ctx, remote_src + remote_offset,
               get_slice(src, local_dst, get_len), get_len, 0, ntf);
        end else begin
          int cmd = CW_CMD_FADD + $urandom_range(2);
          int amo_index = ($urandom_range(3) == 0) ? $urandom_range(3) : peer_ctx;
          int word_index = $urandom_range(7);
          int half = (cmd == CW_CMD_CAS) ? $urandom_range(1) : 0;
          longint unsigned target = amo_pool[dst][amo_index] + 8 * word_index + 4 * half;
          xamo(src, dst, ctx, peer_ctx, cmd, random_word(), target);
        end
        if (i % 40 == 39) begin
          $display("[%0d] %0d commands queued", cycle, i + 1);
          tick($urandom_range(300));
        end
      end
      wait_done();
      $display("[%0d] phase %0d: %0d translations predicted, %0d faults", cycle, phase,
               model.xlat.translations - translations_before,
               model.xlat.faults_predicted - faults_before);
    end
    xlat_scoreboard();
  endtask

  // A hit waiting behind a miss of the same client while its page is invalidated (DR5)
  task automatic race_hit_behind_miss();
    longint unsigned cold = xlat_page(1, 2, 0, 1);
    longint unsigned warm = xlat_page(1, 2, 0, 1);
    longint unsigned source = xlat_page(0, 2, 1, 0);
    longint unsigned old_frame;
    longint done_cycle;
    $display("[%0d] hit behind a miss: warm the second page", cycle);
    ximm(0, 1, 2, 2, 64'h1111, warm + 64, 8);
    wait_done();
    slow_walks(1, 300);
    xput(0, 1, 2, 2, source, cold + 128, 200);
    ximm(0, 1, 2, 2, 64'h2222, warm + 72, 8);
    wait_walk(1);
    old_frame = remap(1, warm, 0);
    xlat_invalidate(1, CW_INV_PAGE, 0, warm >> 12, done_cycle);
    model.xlat.retire_frame(1, old_frame << 12, done_cycle, "page invalidation behind a miss",
                           inv_clear_shown[1]);
    if (!frame_touched(1, 1, old_frame)) $display("[%0d] note: the held hit had not written when the invalidation completed", cycle);
    ximm(0, 1, 2, 2, 64'h3333, warm + 80, 8);
    wait_done();
    slow_walks(1, 0);
    reuse_frame(1, old_frame);
  endtask

  // Pages of every kind remapped and invalidated under random traffic
  task automatic race_random(int rounds);
    localparam int POOL = 8;
    longint unsigned src_pool[NODES][POOL];
    longint unsigned dst_pool[NODES][POOL];
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < POOL; i++) begin
        src_pool[n][i] = xlat_page(n, i % 4, 1, 0);
        dst_pool[n][i] = xlat_page(n, i % 4, 1, 1);
      end
    for (int round = 0; round < rounds; round++) begin
      int node = $urandom_range(1);
      int kind = $urandom_range(2);
      int ctx = $urandom_range(3);
      longint unsigned page = dst_pool[node][$urandom_range(POOL - 1)] >> 12;
      longint unsigned retired[$];
      longint unsigned reused[$];
      longint done_cycle;
      slow_walks(0, $urandom_range(1) ? 0 : $urandom_range(200, 20));
      slow_walks(1, $urandom_range(1) ? 0 : $urandom_range(200, 20));
      $display("[%0d] round %0d: traffic, then invalidation kind %0d at node %0d", cycle, round,
               kind, node);
      for (int i = 0; i < 60; i++) begin
        int src = $urandom_range(1);
        int dst = 1 - src;
        int c = $urandom_range(3);
        int slot = 4 * $urandom_range(1) + c;
        int len = $urandom_range(1) ? $urandom_range(256, 1) : $urandom_range(4096, 1);
        int src_offset = $urandom_range(4096 - len);
        int dst_offset = $urandom_range(4096 - len);
        int pick = $urandom_range(2);
        if (pick == 0)
          xput(src, dst, c, c, src_pool[src][slot] + src_offset, dst_pool[dst][slot] + dst_offset,
               len);
        else if (pick == 1) begin
          logic [63:0] value = random_word();
          int word_index = $urandom_range(511);
          ximm(src, dst, c, c, value, dst_pool[dst][slot] + 8 * word_index, 8);
        end else
          xget(src, dst, c, c, src_pool[dst][slot] + src_offset % 3584,
               get_slice(src, dst_pool[src][slot], len % 512 + 1), len % 512 + 1);
        if (i == 30) begin
          tick($urandom_range(60));

          // Remap the pages the command removes, then invalidate while commands run
          for (int i2 = 0; i2 < POOL; i2++) begin
            longint unsigned src_page_nla = src_pool[node][i2];
            longint unsigned dst_page_nla = dst_pool[node][i2];
            bit hit_src = kind == CW_INV_ALL ? $urandom_range(1) : kind == CW_INV_CTX ?
                (i2 % 4 == ctx) : 0;
            bit hit_dst = kind == CW_INV_ALL ? $urandom_range(1) : kind == CW_INV_CTX ?
                (i2 % 4 == ctx) : (dst_page_nla >> 12) == page;
            if (hit_src) retired.push_back(remap(node, src_page_nla, 1));
            if (hit_dst) begin
              longint unsigned frame = remap(node, dst_page_nla, 0);
              retired.push_back(frame);
              reused.push_back(frame);
            end
          end
          xlat_invalidate(node, kind, ctx, page, done_cycle);
          foreach (retired[r])
            model.xlat.retire_frame(node, retired[r] << 12, done_cycle,
                                    $sformatf("invalidation kind %0d round %0d", kind, round),
                                    inv_clear_shown[node]);
        end
      end
      wait_done();
      foreach (reused[r]) reuse_frame(node, reused[r]);
    end
    slow_walks(0, 0);
    slow_walks(1, 0);
  endtask

  task automatic test_xlat_inval_race();
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(4, 30, 2, 20, 10);
    random_switch_delays(10, 10);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    race_hit_behind_miss();
    race_random(6);
    race_hit_behind_miss();
    xlat_scoreboard();
  endtask

  // A second lookup joins a walk after its page was changed and invalidated. The pins fix only
  // the order: walk issued, entry changed and invalidation written while the walk is held by
  // the table read latency, second miss arriving before the walk returns.
  task automatic test_tlb_join_stale_walk();
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    slow_walks(1, 400);
    for (int trial = 0; trial < 4; trial++) begin
      longint unsigned page = xlat_page(1, 3, 1, 1);
      longint unsigned source = xlat_page(0, 3, 1, 0);
      longint unsigned local_page = xlat_page(0, 3, 0, 1);
      longint unsigned old_frame;
      longint done_cycle;
      int walks_before = walks_seen(1, 0);
      $display("[%0d] trial %0d: put misses on page %h", cycle, trial, page);
      xput(0, 1, 3, 3, source, page + 256, 64);
      while (walks_seen(1, 0) == walks_before) tick(1);
      old_frame = remap(1, page, 1);
      fork
        xlat_invalidate(1, trial % 2 == 0 ? CW_INV_PAGE : CW_INV_CTX, 3, page >> 12, done_cycle);
        begin
          tick(4 * trial);

          // Second client: a get reading the page, or an atomic on it
          if (trial < 2) xget(0, 1, 3, 3, page + 1024, local_page, 128);
          else xamo(0, 1, 3, 3, CW_CMD_FADD, 64'h10, page + 2048);
        end
      join
      model.xlat.retire_frame(1, old_frame << 12, done_cycle, "stale walk join", inv_clear_shown[1]);
      wait_done();
    end
    xlat_scoreboard();
  endtask

  // Two lookups of one missing page, the second moved across the walk's return. The table read
  // latency is swept, because the compare cycle of a lookup cannot be set from the pins.
  task automatic test_tlb_join_returning_walk();
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    for (int trial = 0; trial < 24; trial++) begin
      longint unsigned page = xlat_page(1, 4, 1, 1);
      longint unsigned local_page = xlat_page(0, 4, 0, 1);
      slow_walks(1, 20 + trial, 0);
      $display("[%0d] trial %0d: walk latency %0d", cycle, trial, 28 + trial);
      ximm(0, 1, 4, 4, random_word(), page + 8, 8);
      if (trial % 2 == 0) ximm(0, 1, 4, 4, random_word(), page + 16, 8, 0, DB_TOGETHER, 0, 24);
      else xget(0, 1, 4, 4, page + 512, local_page + 512, 64);
      wait_done(20000, 20);
    end
    slow_walks(1, 0);
    xlat_scoreboard();
  endtask

  // A context sweep while a client keeps hitting a page of the last set the sweep reaches. The
  // pins cannot show where the sweep is, so the hits run before, during and after the command.
  task automatic test_tlb_sweep_lookup_ahead();
    longint unsigned page;
    longint unsigned old_frame;
    longint done_cycle;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(6, 6, 3, 3, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);

    // Page number bits [7:0] all ones select the last set
    next_xlat_page[1] = 255 - (XLAT_PAGE0 & 255);
    page = xlat_page(1, 5, 1, 1);
    for (int k = 0; k < 8; k++) void'(xlat_page(1, 5, 1, 1));
    if (((page >> 12) & 255) != 255) tb_error("sweep page is not in set 255");
    ximm(0, 1, 5, 5, 64'h1, page, 8);
    wait_done();
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] round %0d: hits on page %h during a context sweep", cycle, round, page);
      for (int i = 0; i < 200; i++)
        ximm(0, 1, 5, 5, random_word(), page + 8 * (i % 512), 8);
      tick(40 + 20 * round);
      old_frame = remap(1, page, 0);
      xlat_invalidate(1, CW_INV_CTX, 5, 0, done_cycle);
      model.xlat.retire_frame(1, old_frame << 12, done_cycle, "context sweep", inv_clear_shown[1]);
      wait_done();
      reuse_frame(1, old_frame);
    end
    xlat_scoreboard();
  endtask

  // A page invalidation whose command cycle is moved across the return of a walk for the page.
  // The walk's return is fixed by the table read latency, and the command cycle follows the
  // register write, so the offset between the two is swept in steps of one cycle.
  task automatic test_tlb_inval_fill_same_cycle();
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(6, 6, 3, 3, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    slow_walks(1, 60);
    for (int trial = 0; trial < 20; trial++) begin
      longint unsigned page = xlat_page(1, 6, 1, 1);
      longint unsigned old_frame;
      longint done_cycle;
      int walks_before = walks_seen(1, 0);
      reg_write(1, reg_offset("CW_REG_INV_PAGE_LO"), 32'(page >> 12));
      reg_write(1, reg_offset("CW_REG_INV_PAGE_HI"), 32'(page >> 44));
      ximm(0, 1, 6, 6, random_word(), page + 8, 8);
      while (walks_seen(1, 0) == walks_before) tick(1);
      old_frame = remap(1, page, 0);
      tick(56 + trial);
      $display("[%0d] trial %0d: INV_CMD written %0d cycles after the walk's AR", cycle, trial,
               57 + trial);
      xlat_invalidate(1, CW_INV_PAGE, 0, page >> 12, done_cycle, 1);
      model.xlat.retire_frame(1, old_frame << 12, done_cycle, "invalidation at the fill",
                           inv_clear_shown[1]);
      wait_done(20000, 10);

      // The walk must not have been filled, so this one walks again and uses the new frame
      walks_before = walks_seen(1, 0);
      ximm(0, 1, 6, 6, random_word(), page + 16, 8);
      wait_done(20000, 10);
      if (walks_seen(1, 0) == walks_before)
        tb_error($sformatf("trial %0d: lookup after the invalidation did not walk", trial));
    end
    slow_walks(1, 0);
    xlat_scoreboard();
  endtask

  // A table read answered with an error fails the operation at each client
  task automatic test_xlat_walk_error();
    longint unsigned bad[NODES];
    longint unsigned good_src[NODES];
    longint unsigned good_dst[NODES];
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 30, 4, 20, 0);
    for (int n = 0; n < NODES; n++) begin
      xlat_setup(n);

      // Four pages share one 32-byte table beat, and the whole beat reads with an error
      next_xlat_page[n] = (next_xlat_page[n] + 3) & ~longint'(3);
      bad[n] = xlat_page(n, 1, 1, 1);
      for (int k = 1; k < 4; k++) void'(xlat_page(n, 1, 1, 1));
      for (int k = 0; k < 4; k++) model.xlat.walk_fails[n][(bad[n] >> 12) + k] = 1;
      read_error_range(n, model.xlat.entry_addr(TT_ADDR, bad[n] >> 12) & ~longint'(31),
                       (model.xlat.entry_addr(TT_ADDR, bad[n] >> 12) & ~longint'(31)) + 32);
      good_src[n] = xlat_page(n, 1, 1, 0);
      good_dst[n] = xlat_page(n, 1, 1, 1);
    end
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      $display("[%0d] walk errors at the requester, completer lanes and responder (pass %0d)",
               cycle, repeat_index);
      xput(0, 1, 1, 1, bad[0] + 64, good_dst[1] + 64, 100);
      xput(0, 1, 1, 1, good_src[0], bad[1] + 128, 300);
      ximm(1, 0, 1, 1, 64'h77, bad[0] + 8, 8);
      xget(0, 1, 1, 1, bad[1] + 512, good_dst[0] + 512, 200);
      xamo(1, 0, 1, 1, CW_CMD_FADD, 64'h3, bad[0] + 1024);
      xget(1, 0, 1, 1, good_src[0] + 256, bad[1] + 2048, 600);
      wait_done();
    end
    $display("[%0d] traffic on good pages afterwards", cycle);
    for (int i = 0; i < 10; i++) begin
      xput(i % 2, 1 - i % 2, 1, 1, good_src[i % 2] + 8 * i, good_dst[1 - i % 2] + 300 * i, 200);
      xget(i % 2, 1 - i % 2, 1, 1, good_src[1 - i % 2] + 16 * i, good_dst[i % 2] + 3072 + 64 * i, 64);
    end
    wait_done();
    xlat_scoreboard();
  endtask

  // A second invalidation command while one runs is refused
  task automatic test_inv_busy_slverr();
    longint unsigned page;
    longint unsigned source;
    longint unsigned frame;
    longint done_cycle;
    logic [31:0] status;
    int ticket;
    longint write_end = -1;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    reg_expect(1, "CW_REG_INV_STATUS", 0);
    page = xlat_page(1, 2, 0, 1);
    source = xlat_page(0, 2, 1, 0);
    frame = model.xlat.frame_of(1, page >> 12);
    g_node[1].u_mem.slow_write_lo = frame << 12;
    g_node[1].u_mem.slow_write_hi = (frame + 1) << 12;
    g_node[1].u_mem.slow_write_latency = 1500;

    // Hold a translation with a write whose B comes late
    xput(0, 1, 2, 2, source, page + 32, 64);
    for (int i = 0; i < 2000 && !frame_touched(1, 1, frame); i++) tick(1);
    if (!frame_touched(1, 1, frame)) tb_error("put never wrote its frame");
    $display("[%0d] invalidation while a write holds the translation", cycle);
    reg_write(1, reg_offset("CW_REG_INV_PAGE_LO"), 32'(page >> 12));
    reg_write(1, reg_offset("CW_REG_INV_PAGE_HI"), 32'(page >> 44));
    inv_done_shown[1] = -1;
    reg_write(1, reg_offset("CW_REG_INV_CMD"), CW_INV_PAGE);
    reg_expect(1, "CW_REG_INV_STATUS", 32'h1, 32'h3);
    reg_expect(1, "CW_REG_STATUS", 32'h2, 32'h2);

    // The second command is answered SLVERR and changes nothing
    ticket = g_node[1].u_reg.issue(1, reg_offset("CW_REG_INV_CMD"), CW_INV_ALL,
                                   CW_AXI_RESP_SLVERR);
    while (!g_node[1].u_reg.finished(ticket)) tick(1);
    $display("[%0d] second INV_CMD answered %0d", cycle, g_node[1].u_reg.response(ticket));
    reg_expect(1, "CW_REG_INV_STATUS", 32'h1, 32'h3);
    reg_expect(0, "CW_REG_INV_STATUS", 32'h0);

    // Done only after the held write's B
    do reg_read(1, reg_offset("CW_REG_INV_STATUS"), status);
    while (!status[1] && cycle < 100000);
    done_cycle = inv_done_shown[1] < 0 ? cycle : inv_done_shown[1] - 1;
    foreach (cw_tb_xlat_pkg::access_log[1][i])
      if (cw_tb_xlat_pkg::access_log[1][i].write && (cw_tb_xlat_pkg::access_log[1][i].addr >> 12) == frame)
        write_end = cw_tb_xlat_pkg::access_log[1][i].finish;
    $display("[%0d] INV_STATUS %h shown at cycle %0d, held write ended at cycle %0d", cycle, status,
             inv_done_shown[1], write_end);
    if (status[0]) tb_error($sformatf("INV_STATUS %h busy with done", status));
    if (write_end < 0 || write_end > done_cycle)
      tb_error($sformatf("invalidation done at cycle %0d before the held write's B (%0d)",
                         done_cycle, write_end));
    reg_expect(1, "CW_REG_STATUS", 32'h0, 32'h2);
    reg_write(1, reg_offset("CW_REG_INV_STATUS"), 32'h1);
    reg_expect(1, "CW_REG_INV_STATUS", 32'h2, 32'h3);
    reg_write(1, reg_offset("CW_REG_INV_STATUS"), 32'h2);
    reg_expect(1, "CW_REG_INV_STATUS", 32'h0, 32'h3);

    // A new command is taken again
    xlat_invalidate(1, CW_INV_ALL, 0, 0, done_cycle);
    g_node[1].u_mem.slow_write_latency = 0;
    wait_done();
    xlat_scoreboard();
  endtask

  // Last ingress beat to the data write's AWVALID with a TLB hit
  task automatic test_perf_latency_xlat();
    int worst = 0;
    longint unsigned page;
    longint unsigned chunk_page;
    longint unsigned source;
    mem_timing(10, 10, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    page = xlat_page(1, 1, 0, 1);
    source = xlat_page(0, 1, 1, 0);

    // Warm both TLBs
    xput(0, 1, 1, 1, source, page, 64);
    ximm(0, 1, 1, 1, 64'h1, page + 1024, 8);
    wait_done(20000, 100);
    for (int trial = 0; trial < 9; trial++) begin
      int latency;
      clear_events();
      record_events = 1;
      if (trial < 6) ximm(0, 1, 1, 1, random_word(), page + 8 * trial, 8);
      else xput(0, 1, 1, 1, source + 64 * trial, page + 512 + 64 * trial, 64);
      wait_done(20000, 100);
      record_events = 0;
      if (ingress_tail_cycles[1].size() != 1 || host_aw_cycles[1].size() != 1) begin
        tb_error($sformatf("trial %0d saw %0d ingress tails and %0d data writes", trial,
                           ingress_tail_cycles[1].size(), host_aw_cycles[1].size()));
        continue;
      end
      latency = int'(host_aw_cycles[1][0] - ingress_tail_cycles[1][0]);
      $display("[%0d] %s with a TLB hit: ingress tail to AWVALID %0d cycles", cycle,
               trial < 6 ? "immediate put" : "64-byte put", latency);
      if (latency > worst) worst = latency;
    end

    // Time puts with a short chunk behind a full one, four to a warm page
    for (int k = 1; k <= 7; k++) begin
      int len = 32 * k + 257;
      longint unsigned dst;
      int worst_chunk;
      if (k % 4 == 1) begin
        chunk_page = xlat_page(1, 1, 0, 1);
        xput(0, 1, 1, 1, source, chunk_page + 4032, 64);
        wait_done(20000, 100);
      end
      dst = chunked_dst(chunk_page + 1024 * ((k - 1) % 4), k);
      $display("[%0d] %0d-byte put to offset %0d with a TLB hit", cycle, len, dst & 12'hfff);
      xput(0, 1, 1, 1, source + 1024 + 32 * k, dst, len);
      time_put_chunks($sformatf("put_%0d_xlat", len), dst, len, worst_chunk);
      if (worst_chunk > worst) worst = worst_chunk;
    end
    $display("PERF ingress_to_awvalid_xlat %0d cycles (limit 10)", worst);
    if (worst > 10) tb_error($sformatf("ingress to AWVALID with translation %0d cycles, limit 10",
                                       worst));
  endtask

  // 4 KB puts, each on new pages at both ends, with 77-cycle host reads
  task automatic test_perf_bandwidth_xlat();
    int total = 32;
    real bytes_per_cycle;
    longint span;
    mem_timing(77, 77, 10, 10, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    for (int n = 0; n < NODES; n++) xlat_ingress_heads[n].delete();
    clear_events();
    record_events = 1;
    for (int i = 0; i < total; i++)
      xput(0, 1, i % 16, i % 16, xlat_page(0, i % 16, 1, 0), xlat_page(1, i % 16, 0, 1), 4096);
    wait_done(200000, 100);
    record_events = 0;
    if (xlat_ingress_heads[1].size() != total || ingress_tail_cycles[1].size() != total) begin
      tb_error($sformatf("%0d heads and %0d tails at node 1, expected %0d",
                         xlat_ingress_heads[1].size(), ingress_tail_cycles[1].size(), total));
    end else begin
      span = ingress_tail_cycles[1][total-1] - xlat_ingress_heads[1][0] + 1;
      bytes_per_cycle = real'(total) * 4096.0 / real'(span);
      $display("PERF put_bandwidth_xlat %0.2f bytes per cycle, %0.1f%% of 32 (limit 90%%)",
               bytes_per_cycle, bytes_per_cycle * 100.0 / 32.0);
      if (bytes_per_cycle < 28.8)
        tb_error($sformatf("4 KB put bandwidth with translation %0.2f bytes per cycle below 28.8",
                           bytes_per_cycle));
    end
  endtask

  // Queue one random translated command on a node pair, on pages owned by its contexts
  function automatic void xlat_random_any(ref longint unsigned pool[NODES][$], input int contexts);
    int src = $urandom_range(1);
    int dst = $urandom_range(1);
    int c = $urandom_range(contexts - 1);
    int len = $urandom_range(1) ? $urandom_range(256, 1) : $urandom_range(4096, 1);
    int src_offset = $urandom_range(4096 - len);
    int dst_offset = $urandom_range(4096 - len);
    int slot = contexts * $urandom_range(pool[0].size() / (3 * contexts) - 1) + c;
    int third = pool[0].size() / 3;
    int pick = $urandom_range(3);
    if (pick == 0) begin
      xput(src, dst, c, c, pool[src][slot] + src_offset, pool[dst][third + slot] + dst_offset, len);
    end else if (pick == 1) begin
      logic [63:0] value = random_word();
      int word_index = $urandom_range(511);
      ximm(src, dst, c, c, value, pool[dst][third + slot] + 8 * word_index, 8);
    end else if (pick == 2) begin
      xget(src, dst, c, c, pool[dst][slot] + src_offset % 3584,
           get_slice(src, pool[src][third + slot], len % 512 + 1), len % 512 + 1);
    end else begin
      int cmd = CW_CMD_FADD + $urandom_range(2);
      logic [63:0] operand = random_word();
      int word_index = $urandom_range(7);
      xamo(src, dst, c, c, cmd, operand, pool[dst][2 * third + slot] + 8 * word_index);
    end
  endfunction

  // Fresh pages for each context: sources, destinations and atomic words
  function automatic void xlat_pool(ref longint unsigned pool[NODES][$], input int contexts,
                                 input int per_ctx);
    for (int n = 0; n < NODES; n++) begin
      pool[n].delete();
      for (int k = 0; k < per_ctx * contexts; k++) pool[n].push_back(xlat_page(n, k % contexts, 1, 0));
      for (int k = 0; k < per_ctx * contexts; k++) pool[n].push_back(xlat_page(n, k % contexts, 0, 1));
      for (int k = 0; k < per_ctx * contexts; k++) pool[n].push_back(xlat_page(n, k % contexts, 1, 1));
    end
  endfunction

  // Reset one node with walks and an invalidation in flight, then traffic again
  task automatic test_xlat_reset(int node);
    int peer = 1 - node;
    longint unsigned pool[NODES][$];
    longint done_cycle;
    int open_walks;
    cw_tb_xlat_pkg::access_log_on = 1;
    for (int n = 0; n < NODES; n++) set_timeout(n, 40);
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    xlat_pool(pool, 4, 8);
    slow_walks(0, 150, 0);
    slow_walks(1, 150, 0);
    $display("[%0d] translated traffic both ways on cold pages", cycle);
    for (int i = 0; i < 120; i++) xlat_random_any(pool, 4);
    tick($urandom_range(300, 150));

    // Take the first new table read at the node. The slow walks hold it open for 150 cycles, well
    // past the two INV_CMD writes below, so it is still open when the reset comes.
    wait_new_walk(node, 8, 4000);
    for (int n = 0; n < NODES; n++)
      reg_write(n, reg_offset("CW_REG_INV_CMD"), CW_INV_ALL);
    open_walks = walks_seen(node, 1);
    $display("[%0d] %0d table reads open at node %0d, invalidations running, reset", cycle,
             open_walks, node);
    if (open_walks == 0) tb_error($sformatf("no walk in flight at node %0d when the reset came", node));
    if (model.in_flight(0) == 0 && model.in_flight(1) == 0)
      tb_error("no get or atomic in flight when the reset came");
    reset_node(node, 6);

    // The peer's invalidation still completes, and its commands end
    begin
      logic [31:0] status;
      int polls = 0;
      do begin
        reg_read(peer, reg_offset("CW_REG_INV_STATUS"), status);
        polls++;
      end while (!status[1] && polls < 20000);
      if (!status[1]) tb_error($sformatf("node %0d invalidation never completed", peer));
      reg_write(peer, reg_offset("CW_REG_INV_STATUS"), 32'h2);
    end
    $display("[%0d] draining", cycle);
    wait_done(200000, 0);
    for (int i = 0; i < 60000 && model.unended(peer, 0) > 0; i += 16) tick(16);
    if (model.unended(peer, 1) > 0)
      tb_error($sformatf("node %0d commands left without an outcome", peer));
    tick(25000);
    reg_expect(node, "CW_REG_INV_STATUS", 32'h0);
    reg_expect(node, "CW_REG_TT_SIZE", 32'h0);
    setup_node(node, 16, 160);
    xlat_setup(node);
    for (int n = 0; n < NODES; n++) set_timeout(n, 40);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    slow_walks(0, 0);
    slow_walks(1, 0);

    // The old invalidation must not hold up a new one
    xlat_invalidate(node, CW_INV_ALL, 0, 0, done_cycle);
    $display("[%0d] traffic after reset on fresh pages", cycle);
    xlat_pool(pool, 4, 4);
    for (int i = 0; i < 100; i++) xlat_random_any(pool, 4);
    wait_done();
    xlat_scoreboard();
  endtask

  // Translation in the first cycles after reset, with a TLB that held the old frame
  task automatic test_first_cycle_xlat();
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    for (int node = 0; node < NODES; node++) begin
      longint unsigned page = xlat_page(node, 2, 1, 1);
      longint unsigned source = xlat_page(1 - node, 2, 1, 0);
      longint unsigned old_frame;
      longint reset_end;

      // Warm the TLB, then change the entry without an invalidation
      ximm(1 - node, node, 2, 2, 64'h5555, page + 8, 8);
      xget(1 - node, node, 2, 2, page + 2048, xlat_page(1 - node, 2, 0, 1) + 8, 8);
      wait_done();
      old_frame = remap(node, page, 1);
      $display("[%0d] reset node %0d, table registers written in its first cycle", cycle, node);
      rst_n[node] = 1'b0;
      model.node_reset(node);
      tick(8);
      rst_n[node] = 1'b1;
      reset_end = cycle;

      // A translated doorbell in the first cycle is refused, because the context is disabled
      ximm(node, 1 - node, 2, 2, 64'h1, source, 8);
      xlat_setup(node);
      model.xlat.retire_frame(node, old_frame << 12, reset_end, "reset of the TLB");
      setup_node(node, 16, 80 + node);
      clear_counters(node);

      // Reset cleared the TLB, so these walk and use the new frame
      ximm(1 - node, node, 2, 2, 64'h6666, page + 16, 8);
      xput(1 - node, node, 2, 2, source + 100, page + 300, 500);
      xamo(1 - node, node, 2, 2, CW_CMD_FADD, 64'h9, page + 1024);
      wait_done();
    end
    xlat_scoreboard();
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("xlat_basic", test_xlat_basic())
  `CW_TB_TEST("xlat_random", test_xlat_random())
  `CW_TB_TEST("xlat_inval_race", test_xlat_inval_race())
  `CW_TB_TEST("tlb_join_stale_walk", test_tlb_join_stale_walk())
  `CW_TB_TEST("tlb_join_returning_walk", test_tlb_join_returning_walk())
  `CW_TB_TEST("tlb_sweep_lookup_ahead", test_tlb_sweep_lookup_ahead())
  `CW_TB_TEST("tlb_inval_fill_same_cycle", test_tlb_inval_fill_same_cycle())
  `CW_TB_TEST("xlat_walk_error", test_xlat_walk_error())
  `CW_TB_TEST("inv_busy_slverr", test_inv_busy_slverr())
  `CW_TB_TEST("perf_latency_xlat", test_perf_latency_xlat())
  `CW_TB_TEST("perf_bandwidth_xlat", test_perf_bandwidth_xlat())
  `CW_TB_TEST("xlat_reset0", test_xlat_reset(0))
  `CW_TB_TEST("xlat_reset1", test_xlat_reset(1))
  `CW_TB_TEST("first_cycle_xlat", test_first_cycle_xlat())
