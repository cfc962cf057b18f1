// Notification timing and timeout tests

  // One ring entry or request and response packet seen at the pins
  typedef struct {
    int ctx;
    int kind;
    int cmd;
    int aux;
    longint aw_cycle;
  } feature_entry_t;

  typedef struct {
    int type_code;
    int src_ctx;
    int dst_ctx;
    longint tail_cycle;
  } feature_packet_t;

  bit feature_watch = 0;
  longint feature_ntf_aw[NODES][$];
  feature_entry_t feature_entries[NODES][$];
  feature_packet_t feature_egress[NODES][$];
  feature_packet_t feature_ingress[NODES][$];
  logic [255:0] feature_egress_head[NODES][2];
  logic [255:0] feature_ingress_head[NODES][2];
  longint unsigned feature_read_addr[NODES][128];
  longint unsigned feature_last_read_addr[NODES][$];
  longint feature_last_read_cycle[NODES][$];

  function automatic feature_packet_t feature_packet(logic [255:0] header, longint at_cycle);
    feature_packet_t item;
    item.type_code = int'(header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W]);
    item.src_ctx = int'(header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W]);
    item.dst_ctx = int'(header[CW_HDR_DST_CTX_LSB+:CW_CTX_W]);
    item.tail_cycle = at_cycle;
    return item;
  endfunction

  // Pair each engine write's AWVALID with its W beat, which follows in AW order
  for (genvar n = 0; n < NODES; n++) begin : g_feature_watch
    longint aw_cycle;
    longint unsigned addr;
    logic [127:0] entry;

    always @(negedge clk) begin
      if (!rst_n[n] || !feature_watch) begin
        feature_ntf_aw[n].delete();
      end else begin
        if (host_aw_new[n] && host_awid_client[n] == 3'(CW_WR_CLIENT_NTF))
          feature_ntf_aw[n].push_back(cycle);
        if (g_node[n].log_valid && g_node[n].log_id[6:4] == 3'(CW_WR_CLIENT_NTF)) begin
          aw_cycle = feature_ntf_aw[n].size() > 0 ? feature_ntf_aw[n].pop_front() : -1;
          addr = g_node[n].log_addr + (g_node[n].log_strb[0] ? 0 : CW_NE_BYTES);
          entry = g_node[n].log_strb[0] ? g_node[n].log_data[127:0] : g_node[n].log_data[255:128];
          if (aw_cycle < 0) tb_error($sformatf("node %0d engine W beat without an AW", n));
          if ((g_node[n].log_strb == 32'h0000_ffff || g_node[n].log_strb == 32'hffff_0000) &&
              addr >= RING_REGION && addr < RING_REGION + RING_STRIDE * CW_NUM_CTX)
            feature_entries[n].push_back('{int'((addr - RING_REGION) / RING_STRIDE),
                                           int'(entry[CW_NE_KIND_LSB+:CW_NE_KIND_W]),
                                           int'(entry[CW_NE_CMD_LSB+:CW_CMD_W]),
                                           int'(entry[CW_NE_AUX_LSB+:CW_AUX_W]), aw_cycle});
        end

        // Record the tail of every packet on both VCs, egress and ingress
        if (eg_valid[n] && eg_head[n]) feature_egress_head[n][eg_vc[n]] = eg_data[n];
        if (eg_valid[n] && eg_tail[n])
          feature_egress[n].push_back(feature_packet(feature_egress_head[n][eg_vc[n]], cycle));
        if (in_valid[n] && in_head[n]) feature_ingress_head[n][in_vc[n]] = in_data[n];
        if (in_valid[n] && in_tail[n])
          feature_ingress[n].push_back(feature_packet(feature_ingress_head[n][in_vc[n]], cycle));

        // Record the cycle each read burst's last beat lands
        if (g_node[n].axi_arvalid && g_node[n].axi_arready)
          feature_read_addr[n][g_node[n].axi_arid] = g_node[n].axi_araddr;
        if (g_node[n].axi_rvalid && g_node[n].axi_rready && g_node[n].axi_rlast) begin
          feature_last_read_addr[n].push_back(feature_read_addr[n][g_node[n].axi_rid]);
          feature_last_read_cycle[n].push_back(cycle);
        end
      end
    end
  end

  function automatic void feature_clear();
    for (int n = 0; n < NODES; n++) begin
      feature_entries[n].delete();
      feature_egress[n].delete();
      feature_ingress[n].delete();
      feature_last_read_addr[n].delete();
      feature_last_read_cycle[n].delete();
    end
  endfunction

  // Find the single entry of one kind in a context's ring, or stop the check
  function automatic longint feature_entry_cycle(int node, int ctx, int kind, string what);
    longint found = -1;
    int count = 0;
    foreach (feature_entries[node][i])
      if (feature_entries[node][i].ctx == ctx && feature_entries[node][i].kind == kind) begin
        found = feature_entries[node][i].aw_cycle;
        count++;
      end
    if (count != 1)
      tb_error($sformatf("%s: %0d %s entries in node %0d ctx %0d, expected 1", what, count,
                         model.kind_name(kind), node, ctx));
    return count == 1 ? found : -1;
  endfunction

  // Last tail of a packet type sent by a node from a context
  function automatic longint feature_tail(feature_packet_t packets[$], int type_code, int src_ctx);
    longint last = -1;
    foreach (packets[i])
      if (packets[i].type_code == type_code && packets[i].src_ctx == src_ctx)
        last = packets[i].tail_cycle;
    return last;
  endfunction

  // Check one entry's AWVALID against the event it must follow
  function automatic void feature_after(string what, longint entry_aw, longint event_cycle);
    if (entry_aw < 0) return;
    if (event_cycle < 0) begin
      tb_error($sformatf("%s: the event the entry reports was not seen", what));
      return;
    end
    $display("[%0d] %s: event at %0d, entry AWVALID at %0d (%0d cycles later)", cycle, what,
             event_cycle, entry_aw, entry_aw - event_cycle);
    if (entry_aw <= event_cycle)
      tb_error($sformatf("%s: entry AWVALID at %0d, not after the event at %0d", what, entry_aw,
                         event_cycle));
  endfunction

  // Check the test held a packet until the release
  function automatic void feature_held(string what, longint tail, longint released);
    if (tail >= 0 && tail < released)
      tb_error($sformatf("%s: packet left at %0d, before the release at %0d, so the case was not exercised",
                         what, tail, released));
  endfunction

  // Requester and responder entries written only after the event they report
  task automatic test_ntf_event_order();
    int one_flit[6] = '{CW_CMD_IMM_PUT, CW_CMD_GET, CW_CMD_NTF_PUT, CW_CMD_FADD, CW_CMD_SWAP,
                        CW_CMD_CAS};
    int request_type[6] = '{CW_PKT_IMM_PUT, CW_PKT_GET_REQ, CW_PKT_NTF_PUT, CW_PKT_AMO_REQ,
                            CW_PKT_AMO_REQ, CW_PKT_AMO_REQ};
    longint released;
    mem_timing(10, 10, 4, 4, 0, 0);
    feature_watch = 1;

    // Puts whose source bursts land 80 cycles apart
    for (int trial = 0; trial < 3; trial++) begin
      int ctx = 2 + trial;
      int len = (trial == 0) ? 4096 : (trial == 1) ? 3796 : 700;
      longint unsigned source = src_page(trial) + 4096 - len;
      longint last_read = -1;
      feature_clear();
      g_node[0].u_mem.read_latency_ramp = 80;
      g_node[0].u_mem.ramp_reads = 0;
      $display("[%0d] trial %0d: %0d-byte put with the requester entry, reads landing 80 cycles apart",
               cycle, trial, len);
      put_ntf(0, 1, ctx, ctx, source, dst_page(1) + 4096 - len, len, REQ_NTF);
      wait_done(40000, 100);
      g_node[0].u_mem.read_latency_ramp = 0;
      foreach (feature_last_read_addr[0][i])
        if (feature_last_read_addr[0][i] >= (source & ~longint'(255)) &&
            feature_last_read_addr[0][i] < source + len)
          last_read = feature_last_read_cycle[0][i];
      feature_after($sformatf("put trial %0d, last payload beat read", trial),
                    feature_entry_cycle(0, ctx, CW_NE_KIND_REQ, "put"), last_read);
    end

    // One-flit requests queued behind puts that hold every request credit of node 0
    feature_clear();
    $display("[%0d] node 0 egress held, one-flit commands with the requester entry behind it",
             cycle);
    u_switch.hold[0] = 1;
    put(0, 1, 12, 12, src_page(60), dst_page(1), 4096);
    put(0, 1, 12, 12, src_page(61), dst_page(1), 4096);
    tick(400);
    imm_ntf(0, 1, 2, 2, 64'h0123_4567_89ab_cdef, dst_page(1), 8, REQ_NTF);
    get(0, 1, 3, 3, src_page(62), dst_page(0), 64, REQ_NTF);
    ntf_put(0, 1, 4, 4, 64'h5a5a_0000_1111_2222, 8'h33, REQ_NTF);
    amo_ntf(0, 1, 5, 5, CW_CMD_FADD, 64'h21, amo_word(1), REQ_NTF);
    amo_ntf(0, 1, 6, 6, CW_CMD_SWAP, 64'h4242, amo_word(1), REQ_NTF);
    db_store(0, db_addr(1, 7, 7, CW_CMD_CAS, 1, 0, 0, REQ_NTF), cas_data(32'h0, 32'h77,
                                                                    amo_word(1) + 4));
    while (!drivers_idle()) tick(1);
    tick(1500);
    released = cycle;
    $display("[%0d] egress released", cycle);
    u_switch.hold[0] = 0;
    wait_done(40000, 100);
    foreach (one_flit[i]) begin
      longint tail = feature_tail(feature_egress[0], request_type[i], 2 + i);
      string what = $sformatf("command %0d from ctx %0d, request tail", one_flit[i], 2 + i);
      feature_held(what, tail, released);
      feature_after(what, feature_entry_cycle(0, 2 + i, CW_NE_KIND_REQ, "one-flit request"), tail);
    end

    // Get and atomic responses held at node 1's egress
    feature_clear();
    $display("[%0d] node 1 egress held, a 4 KB get, a fetch-add and a short get with the responder entry",
             cycle);
    u_switch.hold[1] = 1;
    get(0, 1, 8, 8, src_page(70), dst_page(0), 4096, RSP_NTF);
    amo_ntf(0, 1, 9, 9, CW_CMD_FADD, 64'h99, amo_word(1), RSP_NTF);
    get(0, 1, 10, 10, src_page(71) + 40, dst_page(0) + 40, 64, RSP_NTF);
    while (!drivers_idle()) tick(1);
    tick(1500);
    released = cycle;
    $display("[%0d] egress released", cycle);
    u_switch.hold[1] = 0;
    wait_done(40000, 100);
    feature_held("4 KB get, last response tail", feature_tail(feature_egress[1], CW_PKT_GET_RSP, 8),
                 released);
    feature_after("4 KB get, last response tail", feature_entry_cycle(1, 8, CW_NE_KIND_RSP, "get"),
                  feature_tail(feature_egress[1], CW_PKT_GET_RSP, 8));
    feature_after("fetch-add, atomic response tail",
                  feature_entry_cycle(1, 9, CW_NE_KIND_RSP, "fetch-add"),
                  feature_tail(feature_egress[1], CW_PKT_AMO_RSP, 9));
    feature_after("64-byte get, response tail", feature_entry_cycle(1, 10, CW_NE_KIND_RSP, "get"),
                  feature_tail(feature_egress[1], CW_PKT_GET_RSP, 10));
    feature_watch = 0;
  endtask

  // Replies held in the switch around the timeout, which counts units of 256 cycles from the
  // request's tail. The specification does not give the scanner's sweep time, so an expiry is
  // taken as correct from one unit before the timeout to two units after it.
  task automatic test_timeout_units();
    int units[3] = '{3, 8, 0};
    int reply_type[3] = '{CW_PKT_ACK, CW_PKT_AMO_RSP, CW_PKT_GET_RSP};
    int request_type[3] = '{CW_PKT_PUT, CW_PKT_AMO_REQ, CW_PKT_GET_REQ};
    mem_timing(10, 10, 4, 4, 0, 0);
    feature_watch = 1;
    foreach (units[u]) begin
      int timeout = units[u];
      int period = 256 * timeout;
      for (int late = 0; late < 2; late++) begin
        int ids[3];
        int base = 2 + 3 * late;
        int delay = (timeout == 0) ? 5000 : late ? period + 3000 : period - 256 - 300;
        if (timeout == 0 && late) continue;
        feature_clear();
        set_timeout(0, timeout);
        u_switch.response_delay_from[1] = delay;
        $display("[%0d] TIMEOUT %0d: put, fetch-add and get with replies held %0d cycles", cycle,
                 timeout, delay);
        put(0, 1, base, base, src_page(u * 8 + late), dst_page(1), 200);
        ids[0] = last_command();
        atomic(0, 1, base + 1, base + 1, CW_CMD_FADD, 64'h10 + u, amo_word(1));
        ids[1] = last_command();
        get(0, 1, base + 2, base + 2, src_page(u * 8 + late + 4), dst_page(0) + 64, 32, CMP_NTF);
        ids[2] = last_command();
        if (late) foreach (ids[k]) model.expect_timeout(ids[k]);

        // Keep the delay until every reply has entered the switch, which applies it on entry
        for (int i = 0; i < 20000 && !(model.commands[ids[0]].done && model.commands[ids[1]].done &&
                                      model.commands[ids[2]].done); i++)
          tick(1);
        u_switch.response_delay_from[1] = 0;
        wait_done(period + delay + 20000, 100);

        // Measure each outcome, or each reply's arrival, from its request's tail
        for (int k = 0; k < 3; k++) begin
          int ctx = base + k;
          longint tail = feature_tail(feature_egress[0], request_type[k], ctx);
          longint reply = -1;
          foreach (feature_ingress[0][i])
            if (feature_ingress[0][i].type_code == reply_type[k] && feature_ingress[0][i].dst_ctx == ctx)
              reply = feature_ingress[0][i].tail_cycle;
          if (tail < 0 || reply < 0) begin
            tb_error($sformatf("TIMEOUT %0d ctx %0d: request tail %0d or reply %0d not seen",
                               timeout, ctx, tail, reply));
            continue;
          end
          if (late) begin
            longint expiry = feature_entry_cycle(0, ctx, CW_NE_KIND_ERR, "timed out command");
            if (expiry < 0) continue;
            $display("[%0d] TIMEOUT %0d command %0d: TIMEOUT entry %0d cycles after the tail (%0d to %0d allowed)",
                     cycle, timeout, ids[k], expiry - tail, period - 256, period + 512 + 64);
            if (expiry - tail < period - 256 || expiry - tail > period + 512 + 64)
              tb_error($sformatf("TIMEOUT %0d command %0d ended %0d cycles after its tail, allowed %0d to %0d",
                                 timeout, ids[k], expiry - tail, period - 256, period + 512 + 64));
            if (reply < expiry)
              tb_error($sformatf("TIMEOUT %0d command %0d: reply arrived before the expiry",
                                 timeout, ids[k]));
          end else begin
            $display("[%0d] TIMEOUT %0d command %0d: reply arrived %0d cycles after the tail",
                     cycle, timeout, ids[k], reply - tail);
            if (timeout > 0 && (reply - tail < period - 256 - 400 || reply - tail > period - 356) ||
                timeout == 0 && reply - tail < delay)
              tb_error($sformatf("TIMEOUT %0d command %0d: reply arrived after %0d cycles, outside the window the test aims at",
                                 timeout, ids[k], reply - tail));
            if (model.commands[ids[k]].failed)
              tb_error($sformatf("TIMEOUT %0d command %0d failed with its reply %0d cycles after the tail",
                                 timeout, ids[k], reply - tail));
          end
        end
      end
    end
    set_timeout(0, 0);
    feature_watch = 0;
  endtask

  `CW_TB_TEST("ntf_event_order", test_ntf_event_order())
  `CW_TB_TEST("timeout_units", test_timeout_units())
