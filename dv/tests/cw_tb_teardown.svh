// Teardown, tag end and origin latency tests

  localparam int SWEEP_CLAIM = 0;
  localparam int SWEEP_FINAL_B = 1;
  localparam int SWEEP_NACK = 2;
  localparam int SWEEP_TIMEOUT = 3;
  localparam int SWEEP_HALF = 10;
  localparam int SWEEP_HALF_TIMEOUT = 16;

  // Pin events at node 0
  longint origin_rsp_tail = -1;
  longint origin_data_aw = -1;
  longint origin_data_b = -1;
  longint origin_entry_aw = -1;
  int origin_rsp_tails = 0;
  int origin_data_aws = 0;
  int origin_entry_aws = 0;

  always @(negedge clk) begin
    if (rst_n[0] && in_valid[0] && in_tail[0] && in_vc[0] == CW_VC_RSP) begin
      origin_rsp_tail = cycle;
      origin_rsp_tails++;
    end
    if (rst_n[0] && host_aw_new[0] && host_awid_client[0] == 3'(CW_WR_CLIENT_CMP_RSP)) begin
      origin_data_aw = cycle;
      origin_data_aws++;
    end
    if (rst_n[0] && g_node[0].axi_bvalid && g_node[0].axi_bready &&
        g_node[0].axi_bid[6:4] == 3'(CW_WR_CLIENT_CMP_RSP))
      origin_data_b = cycle;
    if (rst_n[0] && host_aw_new[0] && host_awid_client[0] == 3'(CW_WR_CLIENT_NTF)) begin
      origin_entry_aw = cycle;
      origin_entry_aws++;
    end
  end

  function automatic void clear_origin_events();
    origin_rsp_tail = -1;
    origin_data_aw = -1;
    origin_data_b = -1;
    origin_entry_aw = -1;
    origin_rsp_tails = 0;
    origin_data_aws = 0;
    origin_entry_aws = 0;
  endfunction

  // Hold a node in reset, so that it never answers, and bring it back
  task automatic hold_reset(int node);
    $display("[%0d] node %0d held in reset", cycle, node);
    rst_n[node] = 1'b0;
    model.node_reset(node);
    tick(8);
  endtask

  task automatic release_reset(int node);
    $display("[%0d] node %0d out of reset", cycle, node);
    rst_n[node] = 1'b1;
    tick(2);
    setup_node(node);
  endtask

  function automatic int aborted_seen();
    return model.err_seen[CW_ERR_ABORTED];
  endfunction

  // Check that every listed command ended once, with the given code (0 for a completion)
  function automatic void expect_outcomes(int ids[$], int code, string what);
    int wrong = 0;
    foreach (ids[i]) begin
      int seen = model.commands[ids[i]].failed ? model.commands[ids[i]].ntf_err : 0;
      if (model.commands[ids[i]].ntf_seen != 1 || seen != code) begin
        if (wrong < 5)
          tb_error($sformatf("%s: command %0d has %0d outcomes, last %s, expected one %s", what,
                             ids[i], model.commands[ids[i]].ntf_seen, err_name(seen),
                             err_name(code)));
        wrong++;
      end
    end
    $display("[%0d] %s: %0d commands checked, %0d wrong", cycle, what, ids.size(), wrong);
  endfunction

  // Time each response packet of the one get in flight to node 0, from its last ingress beat to
  // the AWVALID of its data write. Writes are matched to packets by their 256-byte block in the
  // page, and the packets must arrive back to back.
  task automatic time_get_packets(string what, longint unsigned local_addr, int len,
                                  output int worst);
    longint heads[$];
    longint tails[$];
    longint packet_aw[int];
    int aws = 0;
    bit done = 0;
    int packets = int'(((local_addr + len - 1) >> 8) - (local_addr >> 8)) + 1;
    string figures = "";
    worst = -1;
    fork
      begin
        wait_done(20000, 100);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        if (in_valid[0] && in_vc[0] == CW_VC_RSP && in_head[0]) heads.push_back(cycle);
        if (in_valid[0] && in_vc[0] == CW_VC_RSP && in_tail[0]) tails.push_back(cycle);
        if (host_aw_new[0] && host_awid_client[0] == 3'(CW_WR_CLIENT_CMP_RSP)) begin
          packet_aw[int'(g_node[0].axi_awaddr[11:8])] = cycle;
          aws++;
        end
      end
    join
    if (heads.size() != packets || tails.size() != packets || aws != packets ||
        packet_aw.size() != packets) begin
      tb_error($sformatf("%s: %0d response packets and %0d writes, expected %0d each", what,
                         tails.size(), aws, packets));
      return;
    end

    // Pair each packet with its write
    for (int p = 0; p < packets; p++) begin
      int block = int'(((local_addr >> 8) + p) & 15);
      int latency;
      if (p > 0 && heads[p] != tails[p-1] + 1)
        tb_error($sformatf("%s: packet %0d starts %0d cycles after the one before ends", what, p,
                           heads[p] - tails[p-1]));
      if (!packet_aw.exists(block)) begin
        tb_error($sformatf("%s: no write for packet %0d", what, p));
        continue;
      end
      latency = int'(packet_aw[block] - tails[p]);
      $display("[%0d] %s, packet %0d of %0d: last beat at %0d, AWVALID %0d cycles later", cycle,
               what, p, packets, tails[p], latency);
      figures = {figures, $sformatf(" %0d", latency)};
      if (latency > worst) worst = latency;
    end
    $display("PERF %s_rsp_to_awvalid %0d cycles (limit 10, packets%s)", what, worst, figures);
  endtask

  // Last ingress beat of a get response or atomic response to the write it causes at the origin
  task automatic test_perf_origin_latency();
    int worst_bypass = 0;
    int worst_xlat = 0;
    int worst_atomic = 0;
    longint unsigned remote;
    longint unsigned local_page;
    longint unsigned bypass_page = dst_page(0);
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    remote = xlat_page(1, 1, 1, 0);
    local_page = xlat_page(0, 1, 0, 1);

    // Warm both TLBs on the pages the measured gets use
    xget(0, 1, 1, 1, remote, local_page + 3840, 64);
    wait_done(20000, 100);

    for (int trial = 0; trial < 9; trial++) begin
      int latency;
      int expected_aws;
      string what;
      clear_origin_events();
      if (trial < 3) begin
        what = "get, translation bypassed";
        get(0, 1, 1, 1, src_page(trial), bypass_page + 256 * trial + 32, 200, CMP_NTF);
      end else if (trial < 6) begin
        what = "get, TLB hit";
        xget(0, 1, 1, 1, remote + 256 * trial, local_page + 256 * trial + 32, 200);
      end else begin
        what = "fetch-add";
        amo_ntf(0, 1, 1, 1, CW_CMD_FADD, 64'(trial), amo_word(1), 0);
      end
      wait_done(20000, 100);

      // Take the first write after the response's last beat
      expected_aws = (trial < 6) ? origin_data_aws : origin_entry_aws;
      if (origin_rsp_tails != 1 || expected_aws < 1) begin
        tb_error($sformatf("%s: %0d response tails and %0d origin writes", what,
                           origin_rsp_tails, expected_aws));
        continue;
      end
      latency = int'(((trial < 6) ? origin_data_aw : origin_entry_aw) - origin_rsp_tail);
      if (trial >= 6 && origin_entry_aws != 1)
        tb_error($sformatf("%s: %0d entry writes at the origin, expected 1", what,
                           origin_entry_aws));
      $display("[%0d] %s: last ingress beat at %0d, %s AWVALID %0d cycles later", cycle, what,
               origin_rsp_tail, trial < 6 ? "data write" : "completer entry", latency);
      if (latency < 0) tb_error($sformatf("%s: origin write before the response's last beat", what));
      if (trial < 3 && latency > worst_bypass) worst_bypass = latency;
      else if (trial >= 3 && trial < 6 && latency > worst_xlat) worst_xlat = latency;
      else if (trial >= 6 && latency > worst_atomic) worst_atomic = latency;
    end

    // Time gets whose one-byte last packet follows full ones
    begin
      int lengths[3] = '{257, 513, 769};
      int offsets[3] = '{0, 512, 1280};
      longint unsigned warm_page = xlat_page(0, 1, 0, 1);
      xget(0, 1, 1, 1, remote, warm_page + 3840, 64);
      wait_done(20000, 100);
      foreach (lengths[i]) begin
        longint unsigned bypass_addr = dst_page(0);
        int worst_packet;
        $display("[%0d] %0d-byte get, translation bypassed", cycle, lengths[i]);
        get(0, 1, 1, 1, src_page(20 + i), bypass_addr, lengths[i], CMP_NTF);
        time_get_packets($sformatf("get_%0d", lengths[i]), bypass_addr, lengths[i], worst_packet);
        if (worst_packet > worst_bypass) worst_bypass = worst_packet;
        $display("[%0d] %0d-byte get, TLB hit", cycle, lengths[i]);
        xget(0, 1, 1, 1, remote, warm_page + offsets[i], lengths[i]);
        time_get_packets($sformatf("get_%0d_xlat", lengths[i]), warm_page + offsets[i], lengths[i],
                         worst_packet);
        if (worst_packet > worst_xlat) worst_xlat = worst_packet;
      end
    end
    $display("PERF get_rsp_to_awvalid %0d cycles (limit 10)", worst_bypass);
    $display("PERF get_rsp_to_awvalid_xlat %0d cycles (limit 10)", worst_xlat);
    $display("PERF amo_rsp_to_ntf_awvalid %0d cycles (limit 10)", worst_atomic);
    if (worst_bypass > 10)
      tb_error($sformatf("get response to data AWVALID %0d cycles, limit 10", worst_bypass));
    if (worst_xlat > 10)
      tb_error($sformatf("get response to data AWVALID with a TLB hit %0d cycles, limit 10",
                         worst_xlat));
    if (worst_atomic > 10)
      tb_error($sformatf("atomic response to entry AWVALID %0d cycles, limit 10", worst_atomic));
  endtask

  // Every command kind outstanding at a node held in reset, TIMEOUT 0
  task automatic test_teardown_silent();
    int ids[$];
    int ctx = 8;
    longint done_cycle;
    longint start_cycle;
    mem_timing(4, 12, 2, 8, 0);
    set_timeout(0, 0);
    hold_reset(1);

    $display("[%0d] node 0 ctx %0d sends every command kind to silent node 1", cycle, ctx);
    for (int i = 0; i < 3; i++) begin
      get(0, 1, ctx, ctx, src_page(i), dst_page(0) + 32 * i, 100 + 1500 * i, CMP_NTF);
      ids.push_back(last_command());
    end
    get(0, 1, ctx, ctx, src_page(3), dst_page(0), 64, 0);
    ids.push_back(last_command());
    put_ntf(0, 1, ctx, ctx, src_page(4), dst_page(1), 2000, REQ_NTF | CMP_NTF);
    ids.push_back(last_command());
    imm_put(0, 1, ctx, ctx, 64'h1234, dst_page(1), 8);
    ids.push_back(last_command());
    ntf_put(0, 1, ctx, ctx, 64'h55, 8'h66, CMP_NTF);
    ids.push_back(last_command());
    amo_ntf(0, 1, ctx, ctx, CW_CMD_FADD, 64'h3, amo_word(1), 0);
    ids.push_back(last_command());
    cas(0, 1, ctx, ctx, 32'h0, 32'h9, amo_word(1));
    ids.push_back(last_command());
    foreach (ids[i]) begin
      wait_sent(ids[i]);
      model.expect_aborted(ids[i], 0);
    end
    tick(200);
    foreach (ids[i])
      if (model.commands[ids[i]].ntf_seen != 0)
        tb_error($sformatf("command %0d ended before the teardown", ids[i]));

    // The teardown ends every busy tag without waiting for the remote node
    start_cycle = cycle;
    start_teardown(0, ctx);
    wait_teardown(0, ctx, 4000, done_cycle);
    $display("[%0d] teardown done %0d cycles after its start", cycle, done_cycle - start_cycle);
    wait_model(4000);
    expect_outcomes(ids, CW_ERR_ABORTED, "silent remote");
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", ids.size());
    reg_expect(0, "CW_REG_CNT_LATE_DROP", 0);
    release_reset(1);
  endtask

  // Teardown while a get chunk's write is reserved and its destination walk is in flight
  task automatic test_teardown_walk_in_flight();
    localparam int WALK_LATENCY = 3000;
    int ctx = 6;
    int id;
    int ids[$];
    longint walk_end;
    longint done_cycle;
    longint chunk_b = -1;
    longint entry_cycle;
    bit chunk_written = 0;
    longint unsigned remote;
    longint unsigned local_page;
    longint unsigned local_frame;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    set_timeout(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    remote = xlat_page(1, ctx, 1, 0);
    local_page = xlat_page(0, ctx, 0, 1);
    local_frame = model.xlat.frame_of(0, local_page >> 12) << 12;
    slow_walks(0, WALK_LATENCY);

    // Claim the only chunk and hold its destination walk
    $display("[%0d] 200-byte get, origin table reads held %0d cycles", cycle, WALK_LATENCY);
    xget(0, 1, ctx, ctx, remote + 40, local_page + 16, 200);
    id = last_command();
    ids.push_back(id);
    model.expect_aborted(id, 3);
    wait_sent(id);
    wait_walk(0);
    tick(50);
    start_teardown(0, ctx);
    tick(300);

    // The teardown waits for the reserved write and ends the get once, after its B
    if (walks_seen(0, 1) == 0) tb_error("the walk returned before the teardown was checked");
    expect_td_busy(0, ctx);
    if (model.commands[id].ntf_seen != 0) tb_error("the get ended while its write was reserved");
    while (walks_seen(0, 1) > 0) tick(4);
    walk_end = cycle;
    wait_teardown(0, ctx, 4000, done_cycle);
    for (int i = 0; i < 4000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    entry_cycle = origin_entry_aw;
    foreach (cw_tb_xlat_pkg::access_log[0][i])
      if (cw_tb_xlat_pkg::access_log[0][i].write &&
          (cw_tb_xlat_pkg::access_log[0][i].addr & ~longint'(4095)) == local_frame) begin
        chunk_written = 1;
        chunk_b = cw_tb_xlat_pkg::access_log[0][i].finish;
      end
    $display("[%0d] walk back at %0d, chunk B at %0d, entry AW at %0d, teardown done at %0d",
             cycle, walk_end, chunk_b, entry_cycle, done_cycle);
    if (!chunk_written) tb_error("the reserved chunk was not written");
    else if (chunk_b < 0 || entry_cycle <= chunk_b)
      tb_error("ABORTED entry written before the B of the reserved chunk");
    if (done_cycle <= walk_end) tb_error("teardown completed while the write was reserved");
    expect_outcomes(ids, CW_ERR_ABORTED, "reserved write");
    slow_walks(0, 0);
    cw_tb_xlat_pkg::access_log_on = 0;
  endtask

  // Old replies arriving after the context is enabled again, with the same incarnation, while a
  // new get holds one of the old tags. The test cannot choose tags, so it sends loopback gets one
  // at a time until one takes an old tag.
  task automatic test_teardown_reenable_late();
    int ctx = 9;
    int old_ids[$];
    int later[$];
    bit old_tag[int];
    int reuse_id = -1;
    int late_chunks = 0;
    longint done_cycle;
    longint unsigned old_page = dst_page(0);
    mem_timing(4, 12, 2, 8, 0);
    switch_delays(0, 0);
    set_timeout(0, 0);

    // Gets whose responses wait in the switch
    $display("[%0d] 8 gets from node 0 ctx %0d, responses held in the switch", cycle, ctx);
    u_switch.hold[1] = 1;
    for (int i = 0; i < 8; i++) begin
      get(0, 1, ctx, ctx, src_page(i), old_page + 512 * i + 8 * i, 100 + 40 * i, CMP_NTF);
      old_ids.push_back(last_command());
      model.expect_aborted(last_command(), 1);
    end
    foreach (old_ids[i]) begin
      wait_sent(old_ids[i]);
      old_tag[model.commands[old_ids[i]].tag] = 1;
    end
    tick(100);
    start_teardown(0, ctx);
    wait_teardown(0, ctx, 4000, done_cycle);
    foreach (old_ids[i])
      for (int k = 0; k < 4000 && model.commands[old_ids[i]].ntf_seen == 0; k++) tick(1);
    expect_outcomes(old_ids, CW_ERR_ABORTED, "held responses");
    reg_expect(0, "CW_REG_CNT_LATE_DROP", 0);

    // Enable the context again under the same incarnation
    setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx]);
    $display("[%0d] ctx %0d enabled again with incarnation %h", cycle, ctx, model.ctx_inc[0][ctx]);
    for (int i = 0; i < 300 && reuse_id < 0; i++) begin
      int id;
      u_switch.hold[0] = 1;
      get(0, 0, ctx, 2, src_page(40 + i % 100), dst_page(0) + 64, 64, CMP_NTF);
      id = last_command();
      later.push_back(id);
      wait_sent(id);
      if (old_tag.exists(model.commands[id].tag)) begin
        reuse_id = id;
      end else begin
        u_switch.hold[0] = 0;
        for (int k = 0; k < 2000 && model.commands[id].ntf_seen == 0; k++) tick(1);
      end
    end
    if (reuse_id < 0) begin
      tb_error("no new get took an old tag in 300 gets");
      u_switch.hold[0] = 0;
    end else begin
      $display("[%0d] command %0d holds old tag %0d with generation %0d", cycle, reuse_id,
               model.commands[reuse_id].tag, model.commands[reuse_id].gen);
    end

    // Release the old responses while the new owner waits
    foreach (old_ids[i])
      late_chunks += int'(((model.commands[old_ids[i]].dst_addr + model.commands[old_ids[i]].len - 1)
                           >> 8) - (model.commands[old_ids[i]].dst_addr >> 8) + 1);
    u_switch.hold[1] = 0;
    for (int i = 0; i < 5000 && (model.counts[0].late_drop < late_chunks ||
                                 u_switch.queued_beats(1, 1) > 0); i++)
      tick(1);
    tick(300);
    $display("[%0d] %0d old response chunks delivered", cycle, late_chunks);
    reg_expect(0, "CW_REG_CNT_LATE_DROP", late_chunks);
    reg_expect(0, "CW_REG_CNT_STALE_DROP", 0);
    if (reuse_id >= 0 && model.commands[reuse_id].ntf_seen != 0)
      tb_error("the new get ended before its own response");
    u_switch.hold[0] = 0;
    wait_model(20000);
    expect_outcomes(later, 0, "new gets");
  endtask

  // One end per tag. The pins cannot show the cycle in which the get tracker claims a chunk,
  // takes a B, a NACK or a timeout, nor the cycle in which a TD_CMD write reaches it. Each case
  // therefore measures the event from the pins in a run without teardown, then repeats the get
  // with the TD_CMD write started at every cycle over a window around it, so that some run puts
  // both in one cycle. A timeout depends on the tag and on the phase of the timeout scan, which
  // the pins cannot force either. Every timeout run starts in the measuring run's cycle modulo 256,
  // and its window is moved by the distance between its tag and the measuring run's tag, which
  // assumes a scan that visits the tags in order. Its window is also wider.
  task automatic sweep_issue(int kind, int ctx, longint unsigned page, output int id);
    if (kind == SWEEP_NACK) begin
      get(0, 1, ctx, 40, src_page(70 + ctx), page + 32, 200, CMP_NTF);
    end else begin
      get(0, 1, ctx, ctx, src_page(70 + ctx), page + 32, 200, CMP_NTF);
    end
    id = last_command();
    if (kind == SWEEP_TIMEOUT) begin
      model.expect_timeout(id, 0);
      model.expect_no_reply(id);
    end
  endtask

  // One run, with the teardown started offset cycles from the measured event (none for the
  // measuring run)
  task automatic sweep_run(int kind, int ctx, longint unsigned page, bit measure, int offset,
                           longint measured_gap, int phase, inout int tag, output int code,
                           output longint event_gap, output bit dropped);
    int id;
    int delay = -1;
    int wrong = 0;
    bit written;
    longint sent;
    longint done_cycle;
    logic [31:0] late;
    logic [31:0] stale;
    logic [31:0] nack_rx;
    logic [31:0] local_err;
    int drops_max;
    clear_origin_events();
    while (cycle % 256 != phase) tick(1);
    sweep_issue(kind, ctx, page, id);
    wait_sent(id);
    sent = cycle;
    if (measure) begin
      tag = model.commands[id].tag;
    end else if (kind == SWEEP_TIMEOUT) begin
      int shift = int'(measured_gap - 256) + model.commands[id].tag - tag;
      delay = 256 + ((shift % 256) + 256) % 256 + offset;
    end else begin
      delay = int'(measured_gap) + offset;
    end
    if (delay >= 0) begin
      while (cycle < sent + delay) tick(1);
      start_teardown(0, ctx);
      wait_teardown(0, ctx, 4000, done_cycle);
    end
    for (int i = 0; i < 4000 && model.commands[id].ntf_seen == 0; i++) tick(1);
    tick(300);
    code = model.commands[id].failed ? model.commands[id].ntf_err : 0;
    case (kind)
      SWEEP_FINAL_B: event_gap = origin_data_b - sent;
      SWEEP_TIMEOUT: event_gap = origin_entry_aw - sent;
      default: event_gap = origin_rsp_tail - sent;
    endcase
    if (model.commands[id].ntf_seen != 1)
      tb_error($sformatf("command %0d has %0d outcomes at delay %0d", id,
                         model.commands[id].ntf_seen, delay));

    // Check the counters against the outcome, then clear them for the next run
    reg_read(0, reg_offset("CW_REG_CNT_LATE_DROP"), late);
    reg_read(0, reg_offset("CW_REG_CNT_STALE_DROP"), stale);
    reg_read(0, reg_offset("CW_REG_CNT_NACK_RX"), nack_rx);
    reg_read(0, reg_offset("CW_REG_CNT_LOCAL_ERR"), local_err);
    drops_max = (code == CW_ERR_ABORTED && (kind == SWEEP_CLAIM || kind == SWEEP_NACK)) ? 1 : 0;
    if (kind == SWEEP_NACK && code == CW_ERR_ABORTED && late + stale != 1 ||
        late + stale > drops_max || nack_rx != (code == CW_ERR_CTX_DISABLED) ||
        local_err != (code == CW_ERR_ABORTED || code == CW_ERR_TIMEOUT))
      tb_error($sformatf("delay %0d ended %s with late %0d, stale %0d, NACK %0d, local %0d", delay,
                         err_name(code), late, stale, nack_rx, local_err));
    dropped = late + stale != 0;

    // Check the chunk was written exactly when it was not dropped
    written = (kind == SWEEP_CLAIM || kind == SWEEP_FINAL_B) && !dropped;
    for (longint unsigned a = page + 32; a < page + 232; a++) begin
      byte unsigned value = g_node[0].u_mem.read_byte(a);
      if (written ? !model.source_allowed(id, a, value) : value != init_byte(0, a)) wrong++;
    end
    if (wrong > 0)
      tb_error($sformatf("delay %0d ended %s, chunk %s, but %0d bytes differ", delay,
                         err_name(code), written ? "written" : "not written", wrong));
    clear_counters(0);
    if (kind == SWEEP_TIMEOUT) model.clear_counts(1);
    if (delay >= 0) setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h1);
  endtask

  task automatic sweep_event(int kind, string what, int ctx, int expected_code);
    int code;
    int tag = 0;
    bit dropped;
    string outcome;
    string first_outcome;
    string second_outcome;
    int half = (kind == SWEEP_TIMEOUT) ? SWEEP_HALF_TIMEOUT : SWEEP_HALF;
    int phase = int'((cycle + 64) % 256);
    int ended[string];
    int reg_latency;
    longint start;
    longint event_gap;
    longint measured_gap;
    longint unsigned page = dst_page(0);
    for (int i = 0; i < 2 * half + 64; i++) void'(dst_page(0));
    if (kind == SWEEP_FINAL_B) begin
      g_node[0].u_mem.slow_write_lo = page;
      g_node[0].u_mem.slow_write_hi = page + 4096 * (2 * half + 65);
      g_node[0].u_mem.slow_write_latency = 60;
    end

    // Measure the event and the register write
    start = cycle;
    reg_write(0, reg_offset("CW_REG_TIMEOUT"), kind == SWEEP_TIMEOUT ? 1 : 0);
    reg_latency = int'(cycle - start);
    sweep_run(kind, ctx, page, 1, 0, 0, phase, tag, code, measured_gap, dropped);
    $display("[%0d] %s: event %0d cycles after the request, register write %0d cycles, ended %s",
             cycle, what, measured_gap, reg_latency, err_name(code));
    if (code != expected_code)
      tb_error($sformatf("%s without teardown ended %s, expected %s", what, err_name(code),
                         err_name(expected_code)));

    // Sweep the teardown start across the event
    for (int offset = -half - reg_latency; offset <= half; offset++) begin
      page += 4096;
      sweep_run(kind, ctx, page, 0, offset, measured_gap, phase, tag, code, event_gap, dropped);
      outcome = {err_name(code), dropped ? " with the reply dropped" : ""};
      if (ended.exists(outcome)) ended[outcome]++;
      else ended[outcome] = 1;
    end
    foreach (ended[o]) $display("[%0d] %s: %0d runs ended %s", cycle, what, ended[o], o);

    // A teardown just before a claim drops the chunk, one just after it keeps the write
    if (kind == SWEEP_CLAIM) begin
      first_outcome = "ABORTED with the reply dropped";
      second_outcome = "ABORTED";
    end else begin
      first_outcome = "ABORTED";
      second_outcome = err_name(expected_code);
      if (kind == SWEEP_NACK) first_outcome = "ABORTED with the reply dropped";
    end
    if (!ended.exists(first_outcome) || !ended.exists(second_outcome))
      tb_error($sformatf("%s: the sweep did not cross the event, expected runs ending %s and %s",
                         what, first_outcome, second_outcome));
    g_node[0].u_mem.slow_write_latency = 0;
  endtask

  task automatic test_r3_1_one_end_per_tag();
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    set_timeout(0, 0);
    sweep_event(SWEEP_CLAIM, "last-chunk claim", 3, 0);
    sweep_event(SWEEP_FINAL_B, "final B", 4, 0);
    sweep_event(SWEEP_NACK, "NACK", 5, CW_ERR_CTX_DISABLED);
    hold_reset(1);
    sweep_event(SWEEP_TIMEOUT, "timeout", 6, CW_ERR_TIMEOUT);
    set_timeout(0, 0);
    release_reset(1);
  endtask

  // Every tag busy at a silent node and one more get waiting for a tag
  task automatic test_r3_4_all_tags_busy();
    int ctx = 5;
    int ids[$];
    int sent = 0;
    int waiting;
    longint done_cycle;
    mem_timing(4, 12, 2, 8, 0);
    set_timeout(0, 0);
    hold_reset(1);

    $display("[%0d] %0d gets from node 0 ctx %0d to silent node 1", cycle, CW_NUM_TAGS + 1, ctx);
    for (int i = 0; i <= CW_NUM_TAGS; i++) begin
      get(0, 1, ctx, ctx, src_page(i), dst_page(0), 32, CMP_NTF);
      ids.push_back(last_command());
    end
    waiting = ids[CW_NUM_TAGS];
    for (int i = 0; i < 20000 && !(drivers_idle() && sent == CW_NUM_TAGS); i += 16) begin
      tick(16);
      sent = 0;
      foreach (ids[k]) sent += model.commands[ids[k]].packet_seen;
    end
    tick(500);
    sent = 0;
    foreach (ids[k]) sent += model.commands[ids[k]].packet_seen;
    $display("[%0d] %0d requests sent", cycle, sent);
    if (sent != CW_NUM_TAGS || model.commands[waiting].packet_seen)
      tb_error($sformatf("%0d requests sent with every tag busy, expected %0d and the last get waiting",
                         sent, CW_NUM_TAGS));
    for (int i = 0; i < CW_NUM_TAGS; i++) model.expect_aborted(ids[i], 0);

    // The waiting get ends without a packet and the teardown completes
    start_teardown(0, ctx);
    wait_teardown(0, ctx, 10000, done_cycle);
    wait_model(4000);
    if (model.commands[waiting].packet_seen) tb_error("the waiting get sent its request");
    expect_outcomes(ids, CW_ERR_ABORTED, "all tags busy");
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", CW_NUM_TAGS + 1);
    release_reset(1);
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("perf_origin_latency", test_perf_origin_latency())
  `CW_TB_TEST("teardown_silent", test_teardown_silent())
  `CW_TB_TEST("teardown_walk_in_flight", test_teardown_walk_in_flight())
  `CW_TB_TEST("teardown_reenable_late", test_teardown_reenable_late())
  `CW_TB_TEST("r3_1_one_end_per_tag", test_r3_1_one_end_per_tag())
  `CW_TB_TEST("r3_4_all_tags_busy", test_r3_4_all_tags_busy())
