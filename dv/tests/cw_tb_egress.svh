// Egress arbiter wait tests

  localparam int ARBITER_LIMIT = 64;
  localparam int ARBITER_SOURCES = 3;
  localparam int ARBITER_REQUESTER = 0;
  localparam int ARBITER_COMPLETER = 1;
  localparam int ARBITER_RESPONDER = 2;
  localparam int ARBITER_PUT_PAGES = 128;
  localparam int ARBITER_GET_PAGES = 1024;
  localparam longint unsigned ARBITER_GET_BASE = SRC_BASE + 48'h0010_0000;
  localparam int ARBITER_HISTORY = 1 << 17;
  localparam longint unsigned ARBITER_AMO_BASE = AMO_BASE + 48'h0020_0000;

  typedef struct {
    longint unsigned addr;
    int beats;
    int received;
  } arbiter_burst_t;

  typedef struct {
    longint unsigned source;
    longint unsigned local_addr;
    int length;
    longint arrived;
  } arbiter_get_t;

  typedef struct {
    longint unsigned word;
    bit writes;
    longint arrived;
  } arbiter_atomic_t;

  bit arbiter_active = 0;
  int arbiter_put_page[NODES] = '{0, 0};
  int arbiter_get_page[NODES] = '{0, 0};
  int arbiter_amo_beat[NODES] = '{0, 0};
  int arbiter_issued[NODES][$];
  int arbiter_doorbells[NODES][$];
  longint arbiter_w_cycle[int];
  bit arbiter_amo_writes[longint unsigned];

  // Pin observations of each node
  arbiter_burst_t arbiter_reads[NODES][CW_RD_IDS][$];
  longint arbiter_landed[NODES][longint unsigned];
  longint unsigned arbiter_rsp_writes[NODES][16][$];
  longint arbiter_rsp_written[NODES][longint unsigned];
  int arbiter_chunks[NODES][$];
  longint arbiter_acks[NODES][$];
  arbiter_get_t arbiter_gets[NODES][$];
  arbiter_atomic_t arbiter_atomics[NODES][$];

  // Packet state and wait results per node and source
  int arbiter_open[NODES][2];
  longint arbiter_last_tail[NODES][ARBITER_SOURCES];
  int arbiter_wait_max[NODES][ARBITER_SOURCES];
  int arbiter_wait_min[NODES][ARBITER_SOURCES];
  string arbiter_wait_worst[NODES][ARBITER_SOURCES];
  int arbiter_packets[NODES][ARBITER_SOURCES];
  int arbiter_over[NODES][ARBITER_SOURCES];
  int arbiter_unmatched[NODES];
  longint arbiter_credit_total[NODES][2];
  longint arbiter_credit_history[NODES][2][ARBITER_HISTORY];
  longint arbiter_all_busy[NODES];
  longint arbiter_window[NODES];

  function automatic string arbiter_source_name(int source);
    return (source == ARBITER_REQUESTER) ? "requester" :
        (source == ARBITER_COMPLETER) ? "completer" : "responder";
  endfunction

  function automatic longint unsigned arbiter_key(int node, longint unsigned addr);
    return (longint'(node) << 48) | (addr & 48'hffff_ffff_ffff);
  endfunction

  // Latest landing of the 32-byte beats of [lo, hi), or -1 when one has not landed since a cycle
  function automatic longint arbiter_landing(int node, longint unsigned lo, longint unsigned hi,
                                             longint since);
    longint latest = since;
    for (longint unsigned beat = lo & ~longint'(31); beat < hi; beat += 32) begin
      if (!arbiter_landed[node].exists(beat) || arbiter_landed[node][beat] < since) return -1;
      if (arbiter_landed[node][beat] > latest) latest = arbiter_landed[node][beat];
    end
    return latest;
  endfunction

  // Credit cycles of a VC from a past cycle up to the present one, not counting the present
  function automatic longint arbiter_credit_cycles(int node, int vc, longint from);
    if (from >= cycle) return 0;
    if (cycle - from >= ARBITER_HISTORY) return cycle - from;
    return arbiter_credit_total[node][vc] - arbiter_credit_history[node][vc][from%ARBITER_HISTORY];
  endfunction

  // Readiness of the packet whose head leaves now
  //
  // A packet is taken as ready at the arbiters once its source has sent the tail of its previous
  // packet and the packet's own data is in the engine, as the pins and the model show it:
  //   requester: the doorbell W handshake of the command (the model gives the command order), and
  //     for a put the last beat of its first payload burst at the host R channel;
  //   completer: the last B of the put's data writes at the host B channel;
  //   responder: for a get response every source beat of the packet at the host R channel, for an
  //     atomic response the B of its write, or the R of its read when a compare-and-swap fails.
  // Each source sends its packets one at a time, so the one that leaves next is the one that was
  // waiting. The wait counts the cycles from the ready cycle to the head beat in which the
  // packet's VC held at least one credit at the pins. It includes the engine's own path from the
  // pin event to the arbiters and on to the pins, so it overstates the arbiter wait. The one
  // exception is the previous tail, seen at the pins a cycle or two after it left the arbiters.
  function automatic longint arbiter_ready(int node, int source, logic [255:0] header);
    longint avail = -1;
    if (source == ARBITER_REQUESTER) begin
      if (model.request_expect[node].size() > 0) begin
        int id = model.request_expect[node][0];
        if (arbiter_w_cycle.exists(id)) begin
          avail = arbiter_w_cycle[id];
          if (model.commands[id].cmd == CW_CMD_PUT) begin
            longint unsigned first = model.commands[id].src_addr;
            longint unsigned first_end = (first | 255) + 1;
            if (first_end > first + model.commands[id].len)
              first_end = first + model.commands[id].len;
            avail = arbiter_landing(node, first, first_end, arbiter_w_cycle[id]);
          end
        end
      end
    end else if (source == ARBITER_COMPLETER) begin
      if (arbiter_acks[node].size() > 0) avail = arbiter_acks[node].pop_front();
    end else begin
      int type_code = int'(header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W]);
      longint unsigned dst = model.field(header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W);
      longint unsigned src = model.field(header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W);
      int offset = int'(model.field(header, CW_HDR_OFS_LSB, CW_OFS_W));
      int length = int'(model.field(header, CW_HDR_LEN_LSB, CW_LEN_W));
      if (type_code == CW_PKT_GET_RSP) begin
        foreach (arbiter_gets[node][i])
          if (arbiter_gets[node][i].source == src - offset) begin
            avail = arbiter_landing(node, src, src + length, arbiter_gets[node][i].arrived);
            if (offset + length >= arbiter_gets[node][i].length) arbiter_gets[node].delete(i);
            break;
          end
      end else begin
        foreach (arbiter_atomics[node][i])
          if (arbiter_atomics[node][i].word == dst) begin
            longint unsigned beat = dst & ~longint'(31);
            longint since = arbiter_atomics[node][i].arrived;
            if (type_code != CW_PKT_AMO_RSP) avail = since;
            else if (!arbiter_atomics[node][i].writes)
              avail = arbiter_landing(node, beat, beat + 1, since);
            else if (arbiter_rsp_written[node].exists(beat) &&
                     arbiter_rsp_written[node][beat] >= since)
              avail = arbiter_rsp_written[node][beat];
            arbiter_atomics[node].delete(i);
            break;
          end
        foreach (arbiter_gets[node][i])
          if (type_code == CW_PKT_NACK && arbiter_gets[node][i].local_addr == dst) begin
            avail = arbiter_gets[node][i].arrived;
            arbiter_gets[node].delete(i);
            break;
          end
      end
    end
    if (avail < 0) begin
      arbiter_unmatched[node]++;
      return cycle;
    end
    return (avail > arbiter_last_tail[node][source] + 1) ? avail :
        arbiter_last_tail[node][source] + 1;
  endfunction

  // Score one packet head
  function automatic void arbiter_head(int node, int source, int vc, logic [255:0] header);
    longint ready = arbiter_ready(node, source, header);
    int wait_cycles = int'(arbiter_credit_cycles(node, vc, ready));
    arbiter_packets[node][source]++;
    if (wait_cycles > ARBITER_LIMIT) arbiter_over[node][source]++;
    if (wait_cycles < arbiter_wait_min[node][source]) arbiter_wait_min[node][source] = wait_cycles;
    if (wait_cycles > arbiter_wait_max[node][source]) begin
      arbiter_wait_max[node][source] = wait_cycles;
      arbiter_wait_worst[node][source] = $sformatf(
          "type %0h ready at %0d, head at %0d", header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W], ready,
          cycle);
    end
  endfunction

  function automatic void arbiter_clear();
    for (int n = 0; n < NODES; n++) begin
      for (int id = 0; id < CW_RD_IDS; id++) arbiter_reads[n][id].delete();
      for (int id = 0; id < 16; id++) arbiter_rsp_writes[n][id].delete();
      arbiter_landed[n].delete();
      arbiter_rsp_written[n].delete();
      arbiter_chunks[n].delete();
      arbiter_acks[n].delete();
      arbiter_gets[n].delete();
      arbiter_atomics[n].delete();
      arbiter_doorbells[n].delete();
      arbiter_issued[n].delete();
      arbiter_open[n] = '{-1, -1};
      arbiter_unmatched[n] = 0;
      arbiter_all_busy[n] = 0;
      arbiter_window[n] = 0;
      for (int s = 0; s < ARBITER_SOURCES; s++) begin
        arbiter_last_tail[n][s] = 0;
        arbiter_wait_max[n][s] = 0;
        arbiter_wait_min[n][s] = ARBITER_HISTORY;
        arbiter_wait_worst[n][s] = "none";
        arbiter_packets[n][s] = 0;
        arbiter_over[n][s] = 0;
      end
      for (int vc = 0; vc < 2; vc++) arbiter_credit_total[n][vc] = 0;
    end
  endfunction

  for (genvar n = 0; n < NODES; n++) begin : g_arbiter
    always @(negedge clk) begin
      if (arbiter_active && rst_n[n]) begin
        automatic logic [255:0] header = eg_data[n];
        automatic int vc = int'(eg_vc[n]);

        // Record the credit history
        for (int v = 0; v < 2; v++) begin
          arbiter_credit_history[n][v][cycle%ARBITER_HISTORY] = arbiter_credit_total[n][v];
          if (egress_credits[n][v] > 0) arbiter_credit_total[n][v]++;
        end

        // Note doorbell W handshakes in command order
        if (db_w_fire[n] && db_wlast_pin(n) && arbiter_doorbells[n].size() > 0)
          arbiter_w_cycle[arbiter_doorbells[n].pop_front()] = cycle;

        // Follow host reads beat by beat
        if (g_node[n].axi_arvalid && g_node[n].axi_arready) begin
          automatic arbiter_burst_t burst;
          automatic int id = int'(g_node[n].axi_arid[CW_RD_ID_W-1:0]);
          burst.addr = g_node[n].axi_araddr & ~48'd31;
          burst.beats = int'(g_node[n].axi_arlen) + 1;
          burst.received = 0;
          arbiter_reads[n][id].push_back(burst);
        end
        if (g_node[n].axi_rvalid && g_node[n].axi_rready) begin
          automatic int id = int'(g_node[n].axi_rid[CW_RD_ID_W-1:0]);
          if (arbiter_reads[n][id].size() == 0) begin
            tb_error($sformatf("node %0d R beat for read ID %0d with no read open", n, id));
          end else begin
            automatic arbiter_burst_t burst = arbiter_reads[n][id][0];
            automatic longint unsigned beat = burst.addr + 32 * burst.received;
            arbiter_landed[n][beat] = cycle;
            burst.received++;
            arbiter_reads[n][id][0] = burst;
            if (g_node[n].axi_rlast) arbiter_reads[n][id].delete(0);
          end
        end

        // Follow responder writes to their B
        if (g_node[n].axi_awvalid && g_node[n].axi_awready &&
            g_node[n].axi_awid[6:4] == 3'(CW_WR_CLIENT_RSP)) begin
          automatic int slot = int'(g_node[n].axi_awid[3:0]);
          automatic longint unsigned beat = g_node[n].axi_awaddr & ~48'd31;
          arbiter_rsp_writes[n][slot].push_back(beat);
        end
        if (g_node[n].axi_bvalid && g_node[n].axi_bready) begin
          automatic int client = int'(g_node[n].axi_bid[6:4]);
          automatic int slot = int'(g_node[n].axi_bid[3:0]);
          if (client == CW_WR_CLIENT_RSP && arbiter_rsp_writes[n][slot].size() > 0) begin
            automatic longint unsigned beat = arbiter_rsp_writes[n][slot][0];
            arbiter_rsp_writes[n][slot].delete(0);
            arbiter_rsp_written[n][beat] = cycle;
          end
          if (client == CW_WR_CLIENT_CMP_REQ && arbiter_chunks[n].size() > 0) begin
            arbiter_chunks[n][0] = arbiter_chunks[n][0] - 1;
            if (arbiter_chunks[n][0] == 0) begin
              arbiter_chunks[n].delete(0);
              arbiter_acks[n].push_back(cycle);
            end
          end
        end

        // Register inbound requests
        if (in_valid[n] && in_head[n] && in_vc[n] == CW_VC_REQ) begin
          automatic int type_code = int'(in_data[n][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W]);
          automatic longint unsigned dst = model.field(in_data[n], CW_HDR_DST_ADDR_LSB, CW_ADDR_W);
          automatic longint unsigned src = model.field(in_data[n], CW_HDR_SRC_ADDR_LSB, CW_ADDR_W);
          automatic int length = int'(model.field(in_data[n], CW_HDR_LEN_LSB, CW_LEN_W));
          if (type_code == CW_PKT_PUT)
            arbiter_chunks[n].push_back(int'(((dst + length - 1) >> 8) - (dst >> 8) + 1));
          else if (type_code == CW_PKT_IMM_PUT) arbiter_chunks[n].push_back(1);
          else if (type_code == CW_PKT_GET_REQ)
            arbiter_gets[n].push_back('{src, dst, length, cycle});
          else if (type_code == CW_PKT_AMO_REQ)
            arbiter_atomics[n].push_back('{dst, !arbiter_amo_writes.exists(arbiter_key(n, dst)) ||
                                         arbiter_amo_writes[arbiter_key(n, dst)], cycle});
        end

        // Count the cycles in which every source had work
        arbiter_window[n]++;
        if ((model.request_expect[n].size() > 0) &&
            (arbiter_chunks[n].size() > 0 || arbiter_acks[n].size() > 0) &&
            (arbiter_gets[n].size() > 0 || arbiter_atomics[n].size() > 0))
          arbiter_all_busy[n]++;

        // Score heads and close packets
        if (eg_valid[n] && eg_head[n]) begin
          automatic int source = (vc == CW_VC_REQ) ? ARBITER_REQUESTER :
              put_reply(header) ? ARBITER_COMPLETER : ARBITER_RESPONDER;
          arbiter_head(n, source, vc, header);
          arbiter_open[n][vc] = source;
        end
        if (eg_valid[n] && eg_tail[n] && arbiter_open[n][vc] >= 0) begin
          arbiter_last_tail[n][arbiter_open[n][vc]] = cycle;
          arbiter_open[n][vc] = -1;
        end
      end
    end
  end

  // Queue one command and note it for the doorbell order
  function automatic void arbiter_note(int node);
    int id = model.commands.size() - 1;
    arbiter_doorbells[node].push_back(id);
    arbiter_issued[node].push_back(id);
  endfunction

  function automatic int arbiter_outstanding(int node);
    for (int i = arbiter_issued[node].size() - 1; i >= 0; i--)
      if (model.commands[arbiter_issued[node][i]].ended) arbiter_issued[node].delete(i);
    return arbiter_issued[node].size();
  endfunction

  // Put of any size from a source page of the node's own rotation
  function automatic void arbiter_put(int node, int len);
    int ctx = $urandom_range(15);
    longint unsigned source = src_page(arbiter_put_page[node]++ % ARBITER_PUT_PAGES);
    int dst_ctx = $urandom_range(15);
    int src_offset = $urandom_range(4096 - len);
    int dst_offset = $urandom_range(4096 - len);
    put(node, 1 - node, ctx, dst_ctx, source + src_offset, dst_page(1 - node) + dst_offset, len);
    arbiter_note(node);
  endfunction

  // Get whose source page at the far node is never read by a put
  function automatic void arbiter_get(int node, int len);
    int far = 1 - node;
    longint unsigned source = ARBITER_GET_BASE + 4096 * (arbiter_get_page[far]++ %
                                                         ARBITER_GET_PAGES);
    int src_ctx = $urandom_range(15);
    int dst_ctx = $urandom_range(15);
    int remote_offset = $urandom_range(4096 - len);
    int local_offset = $urandom_range(4096 - len);
    int ntf = $urandom_range(1) ? CMP_NTF : 0;
    get(node, far, src_ctx, dst_ctx, source + remote_offset, dst_page(node) + local_offset, len,
        ntf);
    arbiter_note(node);
  endfunction

  // Atomic on a 32-byte beat of its own, so its read and write are known at the pins
  function automatic void arbiter_atomic(int node);
    int far = 1 - node;
    longint unsigned word = ARBITER_AMO_BASE + 32 * arbiter_amo_beat[far]++ + 8 * $urandom_range(3);
    int pick = $urandom_range(3);
    logic [63:0] current = init_word(far, word);
    bit writes = 1;
    if (pick == 0) begin
      int src_ctx = $urandom_range(15);
      int dst_ctx = $urandom_range(15);
      logic [63:0] operand = random_word();
      atomic(node, far, src_ctx, dst_ctx, CW_CMD_FADD, operand, word);
    end else if (pick == 1) begin
      int src_ctx = $urandom_range(15);
      int dst_ctx = $urandom_range(15);
      logic [63:0] operand = random_word();
      atomic(node, far, src_ctx, dst_ctx, CW_CMD_SWAP, operand, word);
    end else begin
      int half = $urandom_range(1);
      int src_ctx = $urandom_range(15);
      int dst_ctx = $urandom_range(15);
      logic [31:0] swap = $urandom;
      writes = (pick == 2);
      cas(node, far, src_ctx, dst_ctx, writes ? current[half*32+:32] : ~current[half*32+:32],
          swap, word + 4 * half);
      word += 4 * half;
    end
    arbiter_amo_writes[arbiter_key(far, word)] = writes;
    arbiter_note(node);
  endfunction

  // One command of the mix
  function automatic void arbiter_command(int node);
    int kind = $urandom_range(99);
    if (kind < 20) begin
      int size_kind = $urandom_range(3);
      arbiter_put(node, (size_kind == 0) ? SIZES[$urandom_range(9)] :
                  (size_kind == 1) ? $urandom_range(4096, 1) :
                  (size_kind == 2) ? $urandom_range(512, 65) : 4096);
    end else if (kind < 42) begin
      arbiter_get(node, $urandom_range(1) ? 4096 : $urandom_range(4095, 1024));
    end else if (kind < 56) begin
      arbiter_atomic(node);
    end else if (kind < 78) begin
      arbiter_put(node, $urandom_range(64, 1));
    end else begin
      int len = $urandom_range(8, 1);
      int src_ctx = $urandom_range(15);
      int dst_ctx = $urandom_range(15);
      logic [63:0] value = random_word();
      int word_index = $urandom_range(511);
      int offset = 8 * word_index + $urandom_range(8 - len);
      imm_put(node, 1 - node, src_ctx, dst_ctx, value, dst_page(1 - node) + offset, len);
      arbiter_note(node);
    end
  endfunction

  // Keep one node's sources busy with a bounded number of open commands
  task automatic arbiter_traffic(int node, int commands, int outstanding);
    for (int i = 0; i < commands; i++) begin
      while (arbiter_outstanding(node) >= outstanding) tick(4);
      arbiter_command(node);
      if (i % 100 == 99) $display("[%0d] node %0d: %0d commands queued", cycle, node, i + 1);
    end
  endtask

  function automatic int arbiter_vc_max(int node);
    return (arbiter_wait_max[node][ARBITER_COMPLETER] > arbiter_wait_max[node][ARBITER_RESPONDER]) ?
        arbiter_wait_max[node][ARBITER_COMPLETER] : arbiter_wait_max[node][ARBITER_RESPONDER];
  endfunction

  // Run the mix both ways and check the wait of every source
  task automatic arbiter_run(int commands, int outstanding, int busy_least);
    int worst = 0;
    string worst_place = "none";
    track_replies = 1;
    g_node[0].u_db.bready_gap_percent = 20;
    g_node[1].u_db.bready_gap_percent = 20;
    arbiter_clear();
    arbiter_active = 1;
    fork
      arbiter_traffic(0, commands, outstanding);
      arbiter_traffic(1, commands, outstanding);
    join
    $display("[%0d] every command queued, draining", cycle);
    wait_done(1_000_000, 200);
    arbiter_active = 0;

    // Report each node and source
    for (int n = 0; n < NODES; n++) begin
      $display("[%0d] node %0d: every source had work in %0d of %0d cycles", cycle, n,
               arbiter_all_busy[n], arbiter_window[n]);
      $display("[%0d] node %0d: no credit in %0d cycles on the request VC, %0d on the response VC",
               cycle, n, arbiter_window[n] - arbiter_credit_total[n][0],
               arbiter_window[n] - arbiter_credit_total[n][1]);
      for (int s = 0; s < ARBITER_SOURCES; s++) begin
        $display("[%0d] node %0d %s: %0d packets, wait %0d to %0d cycles (longest %s), %0d over %0d",
                 cycle, n, arbiter_source_name(s), arbiter_packets[n][s], arbiter_wait_min[n][s],
                 arbiter_wait_max[n][s], arbiter_wait_worst[n][s], arbiter_over[n][s],
                 ARBITER_LIMIT);
        if (arbiter_wait_max[n][s] > worst) begin
          worst = arbiter_wait_max[n][s];
          worst_place = $sformatf("node %0d %s VC, %s", n, (s == ARBITER_REQUESTER) ?
                                  "request" : "response", arbiter_source_name(s));
        end
        if (arbiter_packets[n][s] == 0)
          tb_error($sformatf("node %0d %s sent no packet", n, arbiter_source_name(s)));
      end
      if (arbiter_unmatched[n] > 0)
        tb_error($sformatf("node %0d: %0d packet heads matched no ready event", n,
                           arbiter_unmatched[n]));
      if (arbiter_all_busy[n] < busy_least)
        tb_error($sformatf("node %0d: every source had work in only %0d cycles, %0d wanted", n,
                           arbiter_all_busy[n], busy_least));
    end
    $display("PERF egress_wait %0d cycles (node 0 request VC %0d, response VC %0d, node 1 request VC %0d, response VC %0d, limit %0d)",
             worst, arbiter_wait_max[0][ARBITER_REQUESTER],
             arbiter_vc_max(0), arbiter_wait_max[1][ARBITER_REQUESTER], arbiter_vc_max(1),
             ARBITER_LIMIT);
    if (worst > ARBITER_LIMIT)
      tb_error($sformatf("egress wait %0d cycles with credit at %s, limit %0d", worst, worst_place,
                         ARBITER_LIMIT));
  endtask

  // Random credit delays and holds on both VCs, random host latency and backpressure
  task automatic test_perf_egress_wait();
    int forward_max;
    random_mem_timing();
    forward_max = $urandom_range(20);
    switch_delays(forward_max, 20 + $urandom_range(40));
    for (int vc = 0; vc < 2; vc++) begin
      u_switch.credit_hold_percent[vc] = 2 + $urandom_range(3);
      u_switch.credit_hold_max[vc] = 20 + $urandom_range(60);
    end
    $display("[%0d] credit delay up to %0d, holds %0d%%/%0d%% up to %0d/%0d cycles", cycle,
             u_switch.credit_delay_max, u_switch.credit_hold_percent[0],
             u_switch.credit_hold_percent[1], u_switch.credit_hold_max[0],
             u_switch.credit_hold_max[1]);
    arbiter_run(1000, 96, 20000);
  endtask

  // Credits return 200 cycles after each flit leaves the switch
  task automatic test_perf_egress_wait_slow();
    random_mem_timing();
    switch_delays($urandom_range(20), 0);
    u_switch.credit_delay_fixed = '{200, 200};
    $display("[%0d] credits return after 200 cycles on both VCs", cycle);
    arbiter_run(500, 64, 20000);
  endtask

  `CW_TB_TEST("perf_egress_wait", test_perf_egress_wait())
  `CW_TB_TEST("perf_egress_wait_slow", test_perf_egress_wait_slow())
