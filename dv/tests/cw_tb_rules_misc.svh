// Doorbell, teardown and management rule tests

  int misc_reads[NODES];

  // Count host read handshakes at each node
  for (genvar n = 0; n < NODES; n++) begin : g_misc_watch
    always @(negedge clk)
      if (rst_n[n] && g_node[n].axi_arvalid && g_node[n].axi_arready) misc_reads[n]++;
  end

  // Entries of one kind and command in a context's ring, as seen at the pins
  function automatic int misc_entries(int node, int ctx, int kind, int cmd = -1, int aux = -1);
    int count = 0;
    foreach (feature_entries[node][i])
      if (feature_entries[node][i].ctx == ctx && feature_entries[node][i].kind == kind &&
          (cmd < 0 || feature_entries[node][i].cmd == cmd) &&
          (aux < 0 || feature_entries[node][i].aux == aux))
        count++;
    return count;
  endfunction

  function automatic void misc_expect_entries(int node, int ctx, int kind, int cmd, int expected,
                                              string what);
    int seen = misc_entries(node, ctx, kind, cmd);
    $display("[%0d] %s: %0d %s entries in node %0d ctx %0d, expected %0d", cycle, what, seen,
             model.kind_name(kind), node, ctx, expected);
    if (seen != expected)
      tb_error($sformatf("%s: %0d %s entries for command %0d in node %0d ctx %0d, expected %0d",
                         what, seen, model.kind_name(kind), cmd, node, ctx, expected));
  endfunction

  // Request packets a node sent from one context
  function automatic int misc_requests(int node, int ctx);
    int count = 0;
    foreach (feature_egress[node][i])
      if (feature_egress[node][i].type_code < CW_PKT_GET_RSP &&
          feature_egress[node][i].src_ctx == ctx)
        count++;
    return count;
  endfunction

  // One command of each kind from node 0 to node 1, every one with the requester entry
  function automatic void misc_command(int kind, int ctx, db_mode_e mode, bit wlast);
    int lead = (mode == DB_W_FIRST) ? 3 : 0;
    longint unsigned word = amo_word(1);
    logic [127:0] data = '0;
    case (kind)
      0:
      db_store(0, db_addr(1, ctx, ctx, CW_CMD_PUT, 1, 0, 0, ALL_NTF),
               put_data(src_page(ctx), dst_page(1) + 40, 300), mode, lead, 0, wlast);
      1:
      db_store(0, db_addr(1, ctx, ctx, CW_CMD_IMM_PUT, 1, 0, 0, ALL_NTF),
               imm_data(64'h0123_4567_89ab_cd00 | 64'(ctx), dst_page(1) + 8, 8), mode, lead, 0,
               wlast);
      2: begin
        data[CW_CD_NTF_VALUE_LSB+:64] = 64'h5a5a_0000_0000_0000 | 64'(ctx);
        data[CW_CD_NTF_VALUE8_LSB+:8] = 8'(ctx);
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_NTF_PUT, 1, 0, 0, ALL_NTF), data, mode, lead, 0,
                 wlast);
      end
      3:
      db_store(0, db_addr(1, ctx, ctx, CW_CMD_GET, 1, 0, 0, ALL_NTF),
               get_data(src_page(ctx + 20) + 24, dst_page(0) + 64, 200), mode, lead, 0, wlast);
      4:
      db_store(0, db_addr(1, ctx, ctx, CW_CMD_FADD, 1, 0, 0, ALL_NTF), amo_data(64'h11, word),
               mode, lead, 0, wlast);
      5:
      db_store(0, db_addr(1, ctx, ctx, CW_CMD_CAS, 1, 0, 0, ALL_NTF),
               cas_data(32'(init_word(1, word)), 32'h600d_0000 | ctx, word), mode, lead, 0, wlast);
      default: begin
        model.mgmt_ok[1][reg_offset("CW_REG_VERSION")] = 1;
        model.mgmt_value[1][reg_offset("CW_REG_VERSION")] = reg_offset("CW_REG_VERSION_VALUE");
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_GET, 1, 1, 0, REQ_NTF),
                 get_data(reg_offset("CW_REG_VERSION"), dst_page(0) + 16, 4), mode, lead, 0,
                 wlast);
      end
    endcase
  endfunction

  // Doorbells whose only beat has WLAST clear, alone and each followed by a good one
  task automatic test_db_wlast_clear();
    localparam int KINDS = 7;
    int good[$];
    int refused_start = g_node[0].u_db.refused;
    int accepted_start = g_node[0].u_db.accepted;
    longint beats_start[NODES];
    int reads_start;
    int bad_total;
    logic [31:0] value;
    mem_timing(6, 12, 4, 8, 0);
    feature_watch = 1;
    feature_clear();
    clear_counters(0);
    for (int n = 0; n < NODES; n++) beats_start[n] = egress_beats[n];
    reads_start = misc_reads[0];

    // Send every command kind in every presentation order with WLAST clear
    $display("[%0d] %0d doorbells with WLAST clear from node 0", cycle, 3 * KINDS);
    for (int mode = 0; mode < 3; mode++)
      for (int kind = 0; kind < KINDS; kind++) misc_command(kind, 1 + kind, db_mode_e'(mode), 0);
    while (!drivers_idle()) tick(1);
    tick(300);
    bad_total = 3 * KINDS;

    // Check that each was refused with nothing queued, sent, read or written
    if (g_node[0].u_db.refused - refused_start != bad_total ||
        g_node[0].u_db.accepted != accepted_start)
      tb_error($sformatf("%0d doorbells refused and %0d accepted, expected %0d refused",
                         g_node[0].u_db.refused - refused_start,
                         g_node[0].u_db.accepted - accepted_start, bad_total));
    for (int n = 0; n < NODES; n++)
      if (egress_beats[n] != beats_start[n])
        tb_error($sformatf("node %0d sent %0d beats after doorbells with WLAST clear", n,
                           egress_beats[n] - beats_start[n]));
    if (misc_reads[0] != reads_start)
      tb_error($sformatf("node 0 made %0d host reads for refused doorbells",
                         misc_reads[0] - reads_start));
    if (feature_entries[0].size() + feature_entries[1].size() != 0)
      tb_error($sformatf("%0d ring entries written for refused doorbells",
                         feature_entries[0].size() + feature_entries[1].size()));
    reg_expect(0, "CW_REG_CNT_DB_REJECT", bad_total);
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 0);
    reg_read(0, reg_offset("CW_REG_ERR_INFO"), value);
    if (value[31]) tb_error($sformatf("node 0 ERR_INFO %h captured a refused doorbell", value));

    // Follow each refused doorbell at once with a good one of the same kind
    $display("[%0d] WLAST clear, each followed by a good doorbell with no gap", cycle);
    for (int mode = 0; mode < 3; mode++)
      for (int kind = 0; kind < KINDS; kind++) begin
        misc_command(kind, 1 + kind, db_mode_e'(mode), 0);
        misc_command(kind, 1 + kind, db_mode_e'(mode), 1);
        good.push_back(last_command());
      end
    wait_done(40000, 100);
    bad_total += 3 * KINDS;

    // Check that the good ones were taken and run as usual
    if (g_node[0].u_db.refused - refused_start != bad_total ||
        g_node[0].u_db.accepted - accepted_start != good.size())
      tb_error($sformatf("%0d doorbells refused and %0d accepted, expected %0d and %0d",
                         g_node[0].u_db.refused - refused_start,
                         g_node[0].u_db.accepted - accepted_start, bad_total, good.size()));
    for (int kind = 0; kind < KINDS; kind++) begin
      int ctx = 1 + kind;
      string what = $sformatf("good doorbells of ctx %0d", ctx);
      misc_expect_entries(0, ctx, CW_NE_KIND_REQ, -1, 3, what);
      if (misc_requests(0, ctx) != 3)
        tb_error($sformatf("%s: %0d request packets, expected 3", what, misc_requests(0, ctx)));
    end
    foreach (good[i])
      if (model.commands[good[i]].failed || !model.commands[good[i]].packet_seen)
        tb_error($sformatf("good doorbell command %0d did not complete", good[i]));
    reg_expect(0, "CW_REG_CNT_DB_REJECT", bad_total);
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 0);
    reg_read(0, reg_offset("CW_REG_ERR_INFO"), value);
    if (value[31]) tb_error($sformatf("node 0 ERR_INFO %h captured a refused doorbell", value));
    feature_watch = 0;
  endtask

  // Queued commands of a context in teardown that would fail at the origin. Four 4 KB puts of
  // another context use up node 0's request credits and the 32 reorder slots, and 40 immediate
  // puts follow them, so that the commands behind are still in the command queue when the
  // teardown starts. With fewer, up to 21 commands counted from the first put kept their own
  // origin errors, as if they had passed the queue's head before the teardown.
  task automatic test_td_queued_origin_errors();
    int ctx = 4;
    int other = 6;
    int block = 5;
    int aborted[$];
    int own[$];
    int own_codes[$];
    int early = 0;
    longint released;
    longint done_cycle;
    longint unsigned first_dst;
    int first_cmd;
    logic [31:0] value;
    mem_timing(6, 12, 4, 8, 0);
    feature_watch = 1;
    feature_clear();
    clear_counters(0);

    // Hold node 0's egress behind commands of another context
    $display("[%0d] node 0 egress held behind four 4 KB puts and 40 immediate puts of ctx %0d",
             cycle, block);
    u_switch.hold[0] = 1;
    for (int i = 0; i < 4; i++) put(0, 1, block, block, src_page(60 + i), dst_page(1), 4096);
    for (int i = 0; i < 40; i++)
      imm_put(0, 1, block, block, 64'h100 + i, dst_page(1) + 8 * (i % 8), 8);
    tick(400);

    // Queue origin failures and good commands of the context to be torn down
    $display("[%0d] ctx %0d queues origin failures of every kind and good commands", cycle, ctx);
    put_ntf(0, 1, ctx, ctx, src_page(70), dst_page(1), 0, REQ_NTF);
    aborted.push_back(last_command());
    put(0, 1, ctx, ctx, src_page(70), dst_page(1), 4097);
    aborted.push_back(last_command());
    put(0, 1, ctx, ctx, src_page(70) + 4000, dst_page(1), 200);
    aborted.push_back(last_command());
    get(0, 1, ctx, ctx, src_page(71), dst_page(0) + 3999, 98, CMP_NTF);
    aborted.push_back(last_command());
    imm_put(0, 1, ctx, ctx, 64'h1, dst_page(1), 9);
    aborted.push_back(last_command());
    imm_put(0, 1, ctx, ctx, 64'h2, dst_page(1) + 5, 4);
    aborted.push_back(last_command());
    amo_ntf(0, 1, ctx, ctx, CW_CMD_FADD, 64'h3, amo_word(1) + 4, ALL_NTF);
    aborted.push_back(last_command());
    cas(0, 1, ctx, ctx, 32'h0, 32'h1, amo_word(1) + 2);
    aborted.push_back(last_command());
    db_store(0, db_addr(1, ctx, ctx, CW_CMD_PUT, 0), put_data(src_page(72), dst_page(1), 64));
    aborted.push_back(last_command());
    read_error_range(0, src_page(73), src_page(73) + 64);
    put(0, 1, ctx, ctx, src_page(73), dst_page(1), 256);
    aborted.push_back(last_command());
    mgmt_write(0, 1, ctx, ctx, reg_offset("CW_REG_INV_PAGE_LO"), 32'h1, 8);
    aborted.push_back(last_command());
    mgmt_read(0, 1, ctx, ctx, reg_offset("CW_REG_ID"), dst_page(0), 0, 8);
    aborted.push_back(last_command());
    foreach (aborted[i])
      if (model.commands[aborted[i]].outcome != OUT_ORIGIN)
        tb_error($sformatf("test bug: command %0d does not fail at the origin", aborted[i]));
    imm_ntf(0, 1, ctx, ctx, 64'h4, dst_page(1), 8, ALL_NTF);
    aborted.push_back(last_command());
    ntf_put(0, 1, ctx, ctx, 64'h5, 8'h6, REQ_NTF);
    aborted.push_back(last_command());
    get(0, 1, ctx, ctx, src_page(74), dst_page(0), 64, ALL_NTF);
    aborted.push_back(last_command());

    // Queue origin failures of a context that stays enabled behind them
    $display("[%0d] ctx %0d queues origin failures behind them", cycle, other);
    put(0, 1, other, other, src_page(75), dst_page(1), 0);
    own.push_back(last_command());
    own_codes.push_back(CW_ERR_BAD_LENGTH);
    amo_ntf(0, 1, other, other, CW_CMD_FADD, 64'h7, amo_word(1) + 4, ALL_NTF);
    own.push_back(last_command());
    own_codes.push_back(CW_ERR_BAD_ALIGN);
    db_store(0, db_addr(1, other, other, CW_CMD_PUT, 0), put_data(src_page(76), dst_page(1), 64));
    own.push_back(last_command());
    own_codes.push_back(CW_ERR_XLAT_FAULT);
    mgmt_write(0, 1, other, other, reg_offset("CW_REG_INV_PAGE_LO"), 32'h2, 2);
    own.push_back(last_command());
    own_codes.push_back(CW_ERR_BAD_LENGTH);
    imm_ntf(0, 1, other, other, 64'h8, dst_page(1), 8, ALL_NTF);
    while (!drivers_idle()) tick(1);
    tick(200);

    // Check that the case is set up: no command of either context has ended yet
    foreach (aborted[i]) early += model.commands[aborted[i]].ntf_seen;
    foreach (own[i]) early += model.commands[own[i]].ntf_seen;
    if (early > 0)
      tb_error($sformatf("%0d commands ended before the teardown, so they were not all queued",
                         early));

    // Tear the context down while its commands wait, then release the egress
    start_teardown(0, ctx);
    tick(300);
    expect_td_busy(0, ctx);
    released = cycle;
    $display("[%0d] egress released", cycle);
    u_switch.hold[0] = 0;
    wait_teardown(0, ctx, 40000, done_cycle);
    wait_done(60000, 200);

    // Check one ABORTED entry per command of the torn-down context and nothing else for it
    expect_outcomes(aborted, CW_ERR_ABORTED, "queued commands of the torn-down context");
    misc_expect_entries(0, ctx, CW_NE_KIND_ERR, -1, aborted.size(), "torn-down context");
    if (misc_entries(0, ctx, CW_NE_KIND_ERR, -1, CW_ERR_ABORTED) != aborted.size())
      tb_error($sformatf("torn-down context: %0d ABORTED entries of %0d error entries",
                         misc_entries(0, ctx, CW_NE_KIND_ERR, -1, CW_ERR_ABORTED),
                         misc_entries(0, ctx, CW_NE_KIND_ERR)));
    for (int kind = CW_NE_KIND_REQ; kind < CW_NE_KIND_ERR; kind++)
      for (int n = 0; n < NODES; n++) misc_expect_entries(n, ctx, kind, -1, 0, "torn-down context");
    if (misc_requests(0, ctx) != 0)
      tb_error($sformatf("torn-down context sent %0d request packets", misc_requests(0, ctx)));

    // Check the other context's failures kept their own codes
    foreach (own[i]) begin
      int single[$] = '{own[i]};
      expect_outcomes(single, own_codes[i], $sformatf("ctx %0d %s", other,
                                                      err_name(own_codes[i])));
    end

    // Check the counters and the capture of the first ABORTED command
    first_cmd = model.commands[aborted[0]].cmd;
    first_dst = model.commands[aborted[0]].dst_addr;
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", aborted.size() + own.size());
    reg_expect(0, "CW_REG_CNT_NACK_RX", 0);
    reg_expect(0, "CW_REG_ERR_INFO",
               reg_offset("CW_ERR_INFO_VALID") | CW_ERR_ABORTED | (ctx << 4) | (first_cmd << 12),
               32'h8000_ffff);
    reg_expect(0, "CW_REG_ERR_NODE", model.node_numbers[1], 32'hfff);
    reg_expect(0, "CW_REG_ERR_ADDR_LO", first_dst[31:0]);
    reg_expect(0, "CW_REG_ERR_ADDR_HI", 32'(first_dst[47:32]), 32'hffff);

    // Enable the context again and run one command through it
    setup_ctx(0, ctx, 1, 1, 8'h54);
    imm_ntf(0, 1, ctx, ctx, 64'h9, dst_page(1), 8, ALL_NTF);
    wait_done(20000, 100);
    misc_expect_entries(1, ctx, CW_NE_KIND_CMP, CW_CMD_IMM_PUT, 1, "context enabled again");
    feature_watch = 0;
  endtask

  // Management immediate put with notification enables
  function automatic void mgmt_write_ntf(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                         int unsigned offset, logic [31:0] value, int ntf,
                                         int len = 4, bit ok = 1);
    model.mgmt_ok[dst_node][offset & 16'hfffc] = ok;
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_IMM_PUT, 1, 1, 0, ntf),
             imm_data(64'(value), offset, len));
  endfunction

  // Completer entries of management puts and responder entries of management gets
  task automatic test_mgmt_entries();
    int unsigned page_lo = reg_offset("CW_REG_INV_PAGE_LO");
    int unsigned page_hi = reg_offset("CW_REG_INV_PAGE_HI");
    int unsigned msi_data = ctx_offset(31, "CW_CTX_MSI_DATA");
    int unsigned unmapped = 32'h0100;
    longint unsigned page[NODES];
    int entries_before[NODES];
    mem_timing(6, 12, 4, 8, 0);
    feature_watch = 1;
    feature_clear();
    setup_ctx(1, 21, 1, 0, 8'h21);
    for (int n = 0; n < NODES; n++) page[n] = dst_page(n);

    // Write registers both ways and at node 0 itself, with the completer entry
    $display("[%0d] management puts with the completer entry", cycle);
    mgmt_write_ntf(0, 1, 3, 3, page_lo, 32'h1357_2468, CMP_NTF);
    mgmt_write_ntf(0, 1, 3, 3, ctx_offset(30, "CW_CTX_MSI_DATA"), 32'h7e57_0030, ALL_NTF);
    mgmt_write_ntf(0, 1, 4, 5, msi_data, 32'h7e57_0031, CMP_NTF | REQ_NTF, 4, 1);
    mgmt_write_ntf(1, 0, 2, 6, page_lo, 32'h2468_1357, CMP_NTF);
    mgmt_write_ntf(0, 0, 3, 7, page_hi, 32'h5, CMP_NTF);
    mgmt_write_ntf(0, 1, 3, 3, page_hi, 32'ha, 0);
    wait_done(40000, 100);
    model.rings[1][30].msi_data = 32'h7e57_0030;
    model.rings[1][31].msi_data = 32'h7e57_0031;
    reg_expect_at(1, page_lo, 32'h1357_2468);
    reg_expect_at(1, ctx_offset(30, "CW_CTX_MSI_DATA"), 32'h7e57_0030);
    reg_expect_at(1, msi_data, 32'h7e57_0031);
    reg_expect_at(0, page_lo, 32'h2468_1357);
    reg_expect_at(0, page_hi, 32'h5, 32'hf);
    reg_expect_at(1, page_hi, 32'ha, 32'hf);
    misc_expect_entries(1, 3, CW_NE_KIND_CMP, CW_CMD_IMM_PUT, 2, "management puts");
    misc_expect_entries(1, 5, CW_NE_KIND_CMP, CW_CMD_IMM_PUT, 1, "management puts");
    misc_expect_entries(0, 6, CW_NE_KIND_CMP, CW_CMD_IMM_PUT, 1, "management puts");
    misc_expect_entries(0, 7, CW_NE_KIND_CMP, CW_CMD_IMM_PUT, 1, "management puts");

    // Read them back with the responder entry
    $display("[%0d] management gets with the responder entry", cycle);
    mgmt_read(0, 1, 3, 3, page_lo, page[0], 32'h1357_2468, 4, 1, RSP_NTF);
    mgmt_read(0, 1, 4, 5, msi_data, page[0] + 8, 32'h7e57_0031, 4, 1, ALL_NTF);
    mgmt_read(1, 0, 2, 6, page_lo, page[1], 32'h2468_1357, 4, 1, RSP_NTF);
    mgmt_read(0, 0, 3, 7, page_hi, page[0] + 16, 32'h5, 4, 1, RSP_NTF | CMP_NTF);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_ID"), page[0] + 24, reg_offset("CW_REG_ID_VALUE"), 4,
              1, RSP_NTF);
    mgmt_read(0, 1, 3, 3, page_hi, page[0] + 32, 32'ha, 4, 1, 0);
    wait_done(40000, 100);
    misc_expect_entries(1, 3, CW_NE_KIND_RSP, CW_CMD_GET, 2, "management gets");
    misc_expect_entries(1, 5, CW_NE_KIND_RSP, CW_CMD_GET, 1, "management gets");
    misc_expect_entries(0, 6, CW_NE_KIND_RSP, CW_CMD_GET, 1, "management gets");
    misc_expect_entries(0, 7, CW_NE_KIND_RSP, CW_CMD_GET, 1, "management gets");

    // Refuse puts and gets with the entries enabled, which then write none
    $display("[%0d] refused management puts and gets with the entries enabled", cycle);
    for (int n = 0; n < NODES; n++) entries_before[n] = feature_entries[n].size();
    mgmt_write_ntf(0, 1, 3, 21, page_lo, 32'h99, CMP_NTF);
    mgmt_read(0, 1, 3, 21, reg_offset("CW_REG_ID"), page[0] + 40, 0, 4, 1, RSP_NTF);
    mgmt_write_ntf(0, 1, 3, 3, unmapped, 32'h55, CMP_NTF, 4, 0);
    mgmt_read(0, 1, 3, 3, unmapped, page[0] + 48, 0, 4, 0, RSP_NTF);
    mgmt_write_ntf(0, 1, 3, 40, page_lo, 32'h98, CMP_NTF);
    mgmt_read(0, 1, 3, 40, reg_offset("CW_REG_ID"), page[0] + 56, 0, 4, 1, RSP_NTF);
    mgmt_write_ntf(0, 1, 3, 3, page_lo, 32'h97, CMP_NTF, 8);
    mgmt_read(0, 1, 3, 3, reg_offset("CW_REG_ID") + 2, page[0] + 64, 0, 4, 1, RSP_NTF);
    wait_done(40000, 100);
    reg_expect_at(1, page_lo, 32'h1357_2468);
    if (feature_entries[1].size() != entries_before[1])
      tb_error($sformatf("refused management commands wrote %0d entries at node 1",
                         feature_entries[1].size() - entries_before[1]));
    if (feature_entries[0].size() - entries_before[0] != 8 ||
        misc_entries(0, 3, CW_NE_KIND_ERR) != 8)
      tb_error($sformatf("refused management commands wrote %0d entries at node 0, expected 8",
                         feature_entries[0].size() - entries_before[0]));
    reg_write(1, page_lo, 0);
    reg_write(0, page_lo, 0);
    feature_watch = 0;
  endtask

  `CW_TB_TEST("db_wlast_clear", test_db_wlast_clear())
  `CW_TB_TEST("td_queued_origin_errors", test_td_queued_origin_errors())
  `CW_TB_TEST("mgmt_entries", test_mgmt_entries())
