// Register rule and first-error tests

  localparam int RULES_SPARE_CTX = 200;
  localparam int RULES_SLOW_B = 200;
  localparam int INV_DONE = 2;

  // Error sources of the capture priority sweeps
  localparam int RULES_REQ = 0;
  localparam int RULES_NACK = 1;
  localparam int RULES_TRACK = 2;
  localparam int RULES_NTF = 3;

  // First-error capture expected from the specification
  typedef struct {
    string name;
    int code;
    int ctx;
    int cmd;
    bit remote;
    int peer;
    longint unsigned addr;
  } rules_capture_t;

  // One run of a sweep
  typedef struct {
    int offset;
    longint gap;
    string outcome;
  } rules_run_t;

  // Pin events of the current run
  longint rules_reg_write[NODES][$];
  longint rules_reg_read[NODES][$];
  longint rules_db_w[NODES][$];
  longint rules_rsp_in[NODES][$];
  longint rules_req_in[NODES][$];
  longint rules_rsp_out[NODES][$];
  longint rules_nack_in[NODES][$];
  longint rules_b[NODES][8][$];
  longint rules_b_error[NODES][8][$];

  // Record the handshakes, packet tails and B responses of each node
  for (genvar n = 0; n < NODES; n++) begin : g_rules_watch
    bit aw_taken;
    bit w_taken;
    logic [3:0] rsp_type;

    always @(negedge clk) begin
      if (!rst_n[n]) begin
        aw_taken = 0;
        w_taken = 0;
      end else begin
        if (g_node[n].reg_awvalid && g_node[n].reg_awready) aw_taken = 1;
        if (g_node[n].reg_wvalid && g_node[n].reg_wready) w_taken = 1;
        if (aw_taken && w_taken) begin
          rules_reg_write[n].push_back(cycle);
          aw_taken = 0;
          w_taken = 0;
        end
        if (g_node[n].reg_arvalid && g_node[n].reg_arready) rules_reg_read[n].push_back(cycle);
        if (db_w_fire[n]) rules_db_w[n].push_back(cycle);
        if (in_valid[n] && in_head[n] && in_vc[n] == CW_VC_RSP)
          rsp_type = in_data[n][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
        if (in_valid[n] && in_tail[n] && in_vc[n] == CW_VC_RSP) begin
          rules_rsp_in[n].push_back(cycle);
          if (rsp_type == CW_PKT_NACK) rules_nack_in[n].push_back(cycle);
        end
        if (in_valid[n] && in_tail[n] && in_vc[n] == CW_VC_REQ) rules_req_in[n].push_back(cycle);
        if (eg_valid[n] && eg_tail[n] && eg_vc[n] == CW_VC_RSP) rules_rsp_out[n].push_back(cycle);
        if (g_node[n].axi_bvalid && g_node[n].axi_bready)
          rules_b[n][g_node[n].axi_bid[6:4]].push_back(cycle);
        if (g_node[n].axi_bvalid && g_node[n].axi_bready && g_node[n].axi_bresp != CW_AXI_RESP_OKAY)
          rules_b_error[n][g_node[n].axi_bid[6:4]].push_back(cycle);
      end
    end
  end

  function automatic void rules_clear();
    for (int n = 0; n < NODES; n++) begin
      rules_reg_write[n].delete();
      rules_reg_read[n].delete();
      rules_db_w[n].delete();
      rules_rsp_in[n].delete();
      rules_req_in[n].delete();
      rules_rsp_out[n].delete();
      rules_nack_in[n].delete();
      for (int c = 0; c < 8; c++) begin
        rules_b[n][c].delete();
        rules_b_error[n][c].delete();
      end
    end
  endfunction

  function automatic longint rules_first(longint events[$]);
    return events.size() > 0 ? events[0] : -1;
  endfunction

  // Register access that returns at once with a ticket
  function automatic int rules_issue(int node, bit write, int unsigned addr, logic [31:0] data);
    return (node == 0) ? g_node[0].u_reg.issue(write, addr, data) :
        g_node[1].u_reg.issue(write, addr, data);
  endfunction

  task automatic rules_wait_reg(int node, int ticket, output logic [31:0] rdata);
    while (!((node == 0) ? g_node[0].u_reg.finished(ticket) : g_node[1].u_reg.finished(ticket)))
      tick(1);
    rdata = (node == 0) ? g_node[0].u_reg.result(ticket) : g_node[1].u_reg.result(ticket);
  endtask

  // Cycles from issuing a register write to the handshake of both its AW and W
  task automatic rules_reg_latency(int node, output int latency);
    int writes = rules_reg_write[node].size();
    longint start = cycle;
    logic [31:0] unused;
    rules_wait_reg(node, rules_issue(node, 1, reg_offset("CW_REG_INV_PAGE_HI"), 0), unused);
    latency = int'(rules_reg_write[node][writes] - start);
  endtask

  // Tick until a cycle, which must not have passed
  task automatic rules_wait_until(longint target, string what);
    if (cycle > target)
      tb_error($sformatf("%s: cycle %0d already past the planned %0d", what, cycle, target));
    while (cycle < target) tick(1);
  endtask

  longint rules_last_early;

  // Check a sweep. Every run must give one of the two outcomes that the specification allows,
  // the earliest run the one for an access well before the event and the latest run the other,
  // with a single change between them.
  function automatic void rules_sweep_check(string what, rules_run_t runs[$], string early,
                                            string late);
    int changes = 0;
    bit late_seen = 0;
    longint last_early = 0;
    longint first_late = 0;
    foreach (runs[i]) begin
      $display("[%0d] %s: offset %0d, pin gap %0d, %s", cycle, what, runs[i].offset, runs[i].gap,
               runs[i].outcome);
      if (runs[i].outcome != early && runs[i].outcome != late)
        tb_error($sformatf("%s: offset %0d (pin gap %0d) gave %s, allowed are %s and %s", what,
                           runs[i].offset, runs[i].gap, runs[i].outcome, early, late));
      if (i > 0 && runs[i].outcome != runs[i-1].outcome) changes++;
      if (runs[i].outcome == early) last_early = runs[i].gap;
      if (runs[i].outcome == late && !late_seen) begin
        first_late = runs[i].gap;
        late_seen = 1;
      end
    end
    if (runs.size() == 0 || runs[0].outcome != early)
      tb_error($sformatf("%s: the earliest run did not give %s, so the window does not reach before the event",
                         what, early));
    if (runs.size() == 0 || runs[$].outcome != late)
      tb_error($sformatf("%s: the latest run did not give %s, so the window does not reach past the event",
                         what, late));
    if (changes > 1)
      tb_error($sformatf("%s: the outcome changed %0d times across the sweep, expected once", what,
                         changes));
    $display("[%0d] %s: %0d runs, %s up to pin gap %0d, %s from pin gap %0d", cycle, what,
             runs.size(), early, last_early, late, first_late);
    rules_last_early = last_early;
  endfunction

  // Read the first-error registers
  task automatic rules_read_capture(int node, output logic [31:0] info, output logic [31:0] peer,
                                    output longint unsigned addr);
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    reg_read(node, reg_offset("CW_REG_ERR_INFO"), info);
    reg_read(node, reg_offset("CW_REG_ERR_NODE"), peer);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_LO"), addr_lo);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_HI"), addr_hi);
    addr = {addr_hi[15:0], addr_lo};
  endtask

  function automatic bit rules_is_capture(rules_capture_t expected, logic [31:0] info,
                                          logic [31:0] peer, longint unsigned addr);
    return info[31] && info[30:16] == 0 && info[3:0] == expected.code &&
        info[11:4] == expected.ctx && info[14:12] == expected.cmd && info[15] == expected.remote &&
        peer == expected.peer && addr == expected.addr;
  endfunction

  task automatic rules_expect_capture(int node, rules_capture_t expected, string what);
    logic [31:0] info;
    logic [31:0] peer;
    longint unsigned addr;
    rules_read_capture(node, info, peer, addr);
    $display("[%0d] %s: ERR_INFO %h ERR_NODE %h ERR_ADDR %h, expected %s", cycle, what, info, peer,
             addr, expected.name);
    if (!rules_is_capture(expected, info, peer, addr))
      tb_error($sformatf("%s: capture %h/%h/%h, expected %s: code %0d ctx %0d cmd %0d remote %0d node %0d addr %h",
                         what, info, peer, addr, expected.name, expected.code, expected.ctx,
                         expected.cmd, expected.remote, expected.peer, expected.addr));
  endtask

  task automatic rules_expect_empty(int node, string what);
    logic [31:0] info;
    logic [31:0] peer;
    longint unsigned addr;
    rules_read_capture(node, info, peer, addr);
    if (info != 0 || peer != 0 || addr != 0)
      tb_error($sformatf("%s: capture %h/%h/%h after the clear, expected all zero", what, info,
                         peer, addr));
  endtask

  function automatic rules_capture_t rules_capture(string name, int code, int ctx, int cmd,
                                                   bit remote, longint unsigned addr,
                                                   int dst_node = 1);
    rules_capture_t item;
    item.name = name;
    item.code = code;
    item.ctx = ctx;
    item.cmd = cmd;
    item.remote = remote;
    item.peer = (code == CW_ERR_NTF_WRITE) ? 0 : model.node_numbers[dst_node];
    item.addr = addr;
    return item;
  endfunction

  // Counter clears against an increment. A clear before the event leaves 1, and so does one in
  // the same cycle, while a clear after it leaves 0. The pins cannot show the cycle in which either
  // takes effect, so a counter that dropped a same-cycle event would only move the change by a
  // cycle. A clear that is lost, or an event counted twice, fails.
  function automatic void rules_counter_event(string counter, longint unsigned page, int index);
    if (counter == "CW_REG_CNT_DB_REJECT")
      db_raw(0, db_addr(1, 1, 1, CW_CMD_PUT), 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_00ff,
             put_data(src_page(1), page, 8));
    else imm_put(0, 1, 1, 1, 64'(index), page + 8 * index, 8);
  endfunction

  task automatic rules_counter_sweep(string counter, int first, int last);
    rules_run_t runs[$];
    longint measured;
    longint start;
    int reg_latency;
    longint unsigned page = dst_page(1);
    rules_reg_latency(0, reg_latency);

    // Measure the event from the doorbell
    clear_counters(0);
    rules_clear();
    start = cycle;
    rules_counter_event(counter, page, 0);
    wait_done(20000, 20);
    measured = ((counter == "CW_REG_CNT_DB_REJECT") ? rules_first(rules_db_w[0]) :
                rules_first(rules_rsp_in[0])) - start;
    $display("[%0d] %s: event %0d cycles after the doorbell, clear taken %0d cycles after its issue",
             cycle, counter, measured, reg_latency);

    for (int offset = first; offset <= last; offset++) begin
      rules_run_t run;
      logic [31:0] value;
      int ticket;
      int lead = int'(measured) + offset - reg_latency;
      page = dst_page(1);

      // Load the counter, then clear it offset cycles from the event
      clear_counters(0);
      for (int i = 1; i <= 3; i++) rules_counter_event(counter, page, i);
      wait_done(20000, 20);
      rules_clear();
      if (lead < 0) begin
        ticket = rules_issue(0, 1, reg_offset(counter), 32'hffff_ffff);
        tick(-lead);
        rules_counter_event(counter, page, 4);
      end else begin
        rules_counter_event(counter, page, 4);
        tick(lead);
        ticket = rules_issue(0, 1, reg_offset(counter), 32'hffff_ffff);
      end
      rules_wait_reg(0, ticket, value);
      wait_done(20000, 20);
      reg_read(0, reg_offset(counter), value);
      run.offset = offset;
      run.gap = rules_first(rules_reg_write[0]) - ((counter == "CW_REG_CNT_DB_REJECT") ?
                                                   rules_first(rules_db_w[0]) :
                                                   rules_first(rules_rsp_in[0]));
      run.outcome = $sformatf("counter %0d", value);
      runs.push_back(run);
    end
    clear_counters(0);
    rules_sweep_check({counter, " clear against an increment"}, runs, "counter 1", "counter 0");
  endtask

  task automatic test_rules_counter_clear();
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    $display("[%0d] CNT_DB_REJECT cleared around a refused doorbell", cycle);
    rules_counter_sweep("CW_REG_CNT_DB_REJECT", -8, 8);
    $display("[%0d] CNT_ACK_RX cleared around an ACK", cycle);
    rules_counter_sweep("CW_REG_CNT_ACK_RX", -10, 10);
  endtask

  // An ERR_INFO clear against a new capture. A clear before the error, or in its cycle, leaves
  // the new error captured. A clear after it finds the capture taken by the older error and
  // leaves the registers empty.
  task automatic test_rules_err_clear();
    rules_run_t runs[$];
    rules_capture_t second;
    longint measured;
    longint start;
    int reg_latency;
    longint unsigned page;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    rules_reg_latency(0, reg_latency);

    // Measure the doorbell's W handshake
    rules_clear();
    start = cycle;
    put(0, 1, 1, 1, src_page(2), dst_page(1), 0);
    wait_done(20000, 20);
    measured = rules_first(rules_db_w[0]) - start;
    for (int offset = -8; offset <= 12; offset++) begin
      rules_run_t run;
      logic [31:0] info;
      logic [31:0] peer;
      logic [31:0] unused;
      longint unsigned addr;
      int ticket;
      int lead = int'(measured) + offset - reg_latency;

      // Hold a first error
      page = dst_page(1);
      clear_counters(0);
      put(0, 1, 1, 1, src_page(2), page, 0);
      wait_done(20000, 20);
      rules_clear();

      // Raise a second one and clear the capture offset cycles from its doorbell's W handshake
      second = rules_capture("BAD_LENGTH of the immediate put", CW_ERR_BAD_LENGTH, 2,
                             CW_CMD_IMM_PUT, 0, page + 256);
      if (lead < 0) begin
        ticket = rules_issue(0, 1, reg_offset("CW_REG_ERR_INFO"), reg_offset("CW_ERR_INFO_VALID"));
        tick(-lead);
        imm_put(0, 1, 2, 2, 64'h1234, page + 256, 9);
      end else begin
        imm_put(0, 1, 2, 2, 64'h1234, page + 256, 9);
        tick(lead);
        ticket = rules_issue(0, 1, reg_offset("CW_REG_ERR_INFO"), reg_offset("CW_ERR_INFO_VALID"));
      end
      rules_wait_reg(0, ticket, unused);
      wait_done(20000, 20);
      rules_read_capture(0, info, peer, addr);
      run.offset = offset;
      run.gap = rules_first(rules_reg_write[0]) - rules_first(rules_db_w[0]);
      if (rules_is_capture(second, info, peer, addr)) run.outcome = "second error captured";
      else if (info == 0 && peer == 0 && addr == 0) run.outcome = "empty";
      else run.outcome = $sformatf("ERR_INFO %h ERR_NODE %h ERR_ADDR %h", info, peer, addr);
      runs.push_back(run);
    end
    clear_counters(0);
    rules_sweep_check("ERR_INFO clear against a new error", runs, "second error captured", "empty");
  endtask

  // Capture priority. Each sweep raises two errors from different sources at node 0, the second
  // started offset cycles after the first, so that some run reports both in one cycle. The one
  // that comes first must be captured, and in the same cycle the specification's order decides
  // (requester, get tracker, NACK, notification write). The pins cannot show that cycle, so the
  // order only moves the change between the outcomes by a cycle.
  rules_capture_t rules_source_capture[4];
  int rules_source_doorbell[4];
  int rules_doorbells;
  longint unsigned rules_ntf_slot;

  function automatic string rules_source_name(int source);
    case (source)
      RULES_REQ: return "requester";
      RULES_NACK: return "NACK";
      RULES_TRACK: return "get tracker";
      default: return "notification write";
    endcase
  endfunction

  // Start one source's error and note its capture
  function automatic void rules_source_start(int source);
    longint unsigned page;
    rules_source_doorbell[source] = rules_doorbells++;
    case (source)
      RULES_REQ: begin
        page = dst_page(1);
        imm_put(0, 1, 4, 4, 64'h44, page + 16, 9);
        rules_source_capture[source] = rules_capture("requester BAD_LENGTH", CW_ERR_BAD_LENGTH, 4,
                                                     CW_CMD_IMM_PUT, 0, page + 16);
      end
      RULES_NACK: begin
        page = dst_page(1);
        imm_put(0, 1, 3, 40, 64'h33, page + 24, 8);
        rules_source_capture[source] = rules_capture("NACK CTX_DISABLED", CW_ERR_CTX_DISABLED, 3,
                                                     CW_CMD_IMM_PUT, 1, page + 24);
      end
      RULES_TRACK: begin
        page = dst_page(0);
        write_error_range(0, page, page + 64);
        get(0, 1, 5, 5, src_page(5), page + 16, 32, CMP_NTF);
        rules_source_capture[source] = rules_capture("get tracker WRITE", CW_ERR_WRITE, 5,
                                                     CW_CMD_GET, 0, page + 16);
      end
      default: begin
        page = dst_page(1);
        rules_ntf_slot = ring_slot_addr(0, 6, model.rings[0][6].write_index);
        write_error_range(0, rules_ntf_slot, rules_ntf_slot + CW_NE_BYTES);
        imm_ntf(0, 1, 6, 6, 64'h66, page + 32, 8, REQ_NTF);
        rules_source_capture[source] = rules_capture("NTF_WRITE of the requester entry",
                                                     CW_ERR_NTF_WRITE, 6, CW_CMD_IMM_PUT, 0,
                                                     rules_ntf_slot);
      end
    endcase
  endfunction

  // Pin event of a source's error, from the start of its command
  function automatic longint rules_source_event(int source);
    case (source)
      RULES_REQ:
      return rules_db_w[0].size() > rules_source_doorbell[source] ?
          rules_db_w[0][rules_source_doorbell[source]] : -1;
      RULES_NACK: return rules_first(rules_nack_in[0]);
      RULES_TRACK: return rules_first(rules_b_error[0][CW_WR_CLIENT_CMP_RSP]);
      default: return rules_first(rules_b_error[0][CW_WR_CLIENT_NTF]);
    endcase
  endfunction

  // Undo what a source's error left behind
  task automatic rules_source_end(int source);
    if (source == RULES_TRACK) pop_write_error(0);
    if (source == RULES_NTF) begin
      pop_write_error(0);
      reg_write(0, ctx_offset(6, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
      model.rings[0][6].write_error = 0;
    end
  endtask

  task automatic rules_priority_sweep(int later, int earlier, int half);
    rules_run_t runs[$];
    longint measured[2];
    int sources[2] = '{later, earlier};
    string what = {rules_source_name(later), " against ", rules_source_name(earlier)};

    // Measure each source alone
    foreach (sources[s]) begin
      longint start;
      clear_counters(0);
      rules_clear();
      rules_doorbells = 0;
      start = cycle;
      rules_source_start(sources[s]);
      wait_done(20000, 50);
      measured[s] = rules_source_event(sources[s]) - start;
      rules_source_end(sources[s]);
      $display("[%0d] %s: pin event %0d cycles after the doorbell", cycle,
               rules_source_name(sources[s]), measured[s]);
    end

    // Start the earlier source's command offset cycles after the later one's
    for (int offset = -half; offset <= half; offset++) begin
      rules_run_t run;
      logic [31:0] info;
      logic [31:0] peer;
      longint unsigned addr;
      int delay = int'(measured[0] - measured[1]) + offset;
      clear_counters(0);
      rules_clear();
      rules_doorbells = 0;
      if (delay >= 0) begin
        rules_source_start(later);
        tick(delay);
        rules_source_start(earlier);
      end else begin
        rules_source_start(earlier);
        tick(-delay);
        rules_source_start(later);
      end
      wait_done(20000, 50);
      rules_read_capture(0, info, peer, addr);
      run.offset = offset;
      run.gap = rules_source_event(earlier) - rules_source_event(later);
      if (rules_is_capture(rules_source_capture[earlier], info, peer, addr))
        run.outcome = rules_source_capture[earlier].name;
      else if (rules_is_capture(rules_source_capture[later], info, peer, addr))
        run.outcome = rules_source_capture[later].name;
      else run.outcome = $sformatf("ERR_INFO %h ERR_NODE %h ERR_ADDR %h", info, peer, addr);
      check_counters(0);
      rules_source_end(later);
      rules_source_end(earlier);
      runs.push_back(run);
    end
    clear_counters(0);
    rules_sweep_check(what, runs, rules_source_capture[earlier].name,
                      rules_source_capture[later].name);
  endtask

  task automatic test_rules_capture_priority();
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    rules_priority_sweep(RULES_NACK, RULES_REQ, 14);
    rules_priority_sweep(RULES_NACK, RULES_TRACK, 14);
    rules_priority_sweep(RULES_NTF, RULES_NACK, 14);
  endtask

  // A teardown held by an inbound put whose write B is slow, with a register write placed around
  // its completion. The pins show the put's ACK leaving node 1, and the teardown completes a few
  // cycles later once the put has ended.
  localparam int RULES_TD_CTX = 12;

  task automatic rules_td_run(bit measure, int unsigned addr, logic [31:0] data, longint measured,
                              int reg_latency, int offset, output longint ack,
                              output longint write_cycle);
    longint unsigned page = dst_page(1);
    longint start;
    int ticket;
    int writes;
    logic [31:0] unused;
    logic [31:0] status;
    g_node[1].u_mem.slow_write_lo = page;
    g_node[1].u_mem.slow_write_hi = page + 4096;
    g_node[1].u_mem.slow_write_latency = RULES_SLOW_B;
    rules_clear();
    start = cycle;
    put(0, 1, 2, 2, src_page(12), page + 64, 64);
    while (rules_req_in[1].size() == 0) tick(1);
    tick(4);
    start_teardown(1, RULES_TD_CTX);
    writes = rules_reg_write[1].size();
    if (!measure) begin
      rules_wait_until(start + measured + offset - reg_latency, "teardown end");
      ticket = rules_issue(1, 1, addr, data);
      rules_wait_reg(1, ticket, unused);
    end

    // Wait for the teardown to end
    do begin
      reg_read(1, reg_offset("CW_REG_TD_STATUS"), status);
      tick(4);
    end while (status[0]);
    wait_done(20000, 20);
    g_node[1].u_mem.slow_write_latency = 0;
    ack = rules_first(rules_rsp_out[1]) - start;
    write_cycle = (rules_reg_write[1].size() > writes) ? rules_reg_write[1][writes] - start : -1;
    if (!measure && write_cycle < 0) tb_error("the swept register write was not seen");
    model.teardown_end(1, RULES_TD_CTX);
  endtask

  // A CTX_CTRL write that sets the enable bit, swept over the end of a teardown. Before the end,
  // and in its cycle, the completion clears the bit. After it, the write enables the context.
  // The incarnation and privileged bit are taken in every case.
  task automatic rules_td_ctx_ctrl_sweep();
    rules_run_t runs[$];
    longint measured;
    longint ack;
    longint write_cycle;
    int reg_latency;
    logic [31:0] value;
    rules_reg_latency(1, reg_latency);
    rules_td_run(1, 0, 0, 0, 0, 0, measured, write_cycle);
    $display("[%0d] teardown of node 1 ctx %0d held by a put, ACK %0d cycles after the doorbell",
             cycle, RULES_TD_CTX, measured);
    reg_write(1, reg_offset("CW_REG_TD_STATUS"), TD_DONE);
    setup_ctx(1, RULES_TD_CTX, 1, 1, 8'h40);
    for (int offset = -12; offset <= 12; offset++) begin
      rules_run_t run;
      logic [7:0] inc = 8'h41 + 8'(offset + 12);
      logic [31:0] written = reg_offset("CW_CTX_CTRL_ENABLE") | reg_offset("CW_CTX_CTRL_PRIV") |
          (32'(inc) << reg_offset("CW_CTX_CTRL_INC_SHIFT"));
      rules_td_run(0, ctx_offset(RULES_TD_CTX, "CW_CTX_CTRL"), written, measured, reg_latency,
                   offset, ack, write_cycle);
      reg_read(1, ctx_offset(RULES_TD_CTX, "CW_CTX_CTRL"), value);
      run.offset = offset;
      run.gap = write_cycle - ack;
      run.outcome = value[0] ? "enable set" : "enable cleared";
      if (value[16] || value[1] != 1'b1 || value[15:8] != inc)
        tb_error($sformatf("CTX_CTRL written %h at offset %0d reads %h after the teardown", written,
                           offset, value));
      reg_expect(1, "CW_REG_TD_STATUS", TD_DONE | (RULES_TD_CTX << 8), 32'hff03);
      reg_write(1, reg_offset("CW_REG_TD_STATUS"), TD_DONE);
      model.set_ctx(1, RULES_TD_CTX, value[0], 1, inc);
      if (!value[0]) setup_ctx(1, RULES_TD_CTX, 1, 1, inc);
      runs.push_back(run);
    end
    rules_sweep_check("CTX_CTRL write against the end of a teardown", runs, "enable cleared",
                      "enable set");
  endtask

  // A TD_STATUS write that clears the done bit, swept over the end of a teardown. Before the end,
  // and in its cycle, the done bit is left set.
  task automatic rules_td_done_sweep();
    rules_run_t runs[$];
    longint measured;
    longint ack;
    longint write_cycle;
    int reg_latency;
    logic [31:0] value;
    rules_reg_latency(1, reg_latency);
    rules_td_run(1, 0, 0, 0, 0, 0, measured, write_cycle);
    setup_ctx(1, RULES_TD_CTX, 1, 1, 8'h60);
    for (int offset = -12; offset <= 12; offset++) begin
      rules_run_t run;
      rules_td_run(0, reg_offset("CW_REG_TD_STATUS"), TD_DONE, measured, reg_latency, offset, ack,
                   write_cycle);
      reg_read(1, reg_offset("CW_REG_TD_STATUS"), value);
      run.offset = offset;
      run.gap = write_cycle - ack;
      run.outcome = value[1] ? "done set" : "done clear";
      if (value[0] || value[15:8] != RULES_TD_CTX)
        tb_error($sformatf("TD_STATUS %h at offset %0d after the teardown", value, offset));
      reg_write(1, reg_offset("CW_REG_TD_STATUS"), TD_DONE);
      setup_ctx(1, RULES_TD_CTX, 1, 1, 8'h61 + 8'(offset + 12));
      runs.push_back(run);
    end
    rules_sweep_check("TD_STATUS done clear against the end of a teardown", runs, "done set",
                      "done clear");
  endtask

  // An INV_STATUS write that clears the done bit, swept over the end of an invalidation held by a
  // translated immediate put with a slow B. INV_STATUS is read back to back on the read channel
  // from the command on, so the pins also bound the completion, which must not come before the
  // B of the put's write. A read is taken to show the state of a cycle between its AR handshake
  // and its RVALID.
  task automatic rules_inv_run(longint unsigned addr, bit measure, longint plan,
                               output longint b_cycle, output longint clear_cycle,
                               output longint busy_ar, output longint idle_ar,
                               output logic [31:0] final_status);
    int write_ticket = -1;
    int read_ticket = -1;
    int reads = 0;
    bit cleared = measure;
    logic [31:0] value;
    logic [31:0] unused;
    longint start = cycle;
    int writes;
    busy_ar = -1;
    idle_ar = -1;
    clear_cycle = -1;
    rules_clear();
    ximm(0, 1, 2, 2, 64'(addr), addr, 8);
    while (rules_req_in[1].size() == 0) tick(1);
    tick(40);
    reg_write(1, reg_offset("CW_REG_INV_CMD"), 32'h2);
    writes = rules_reg_write[1].size();

    // Poll until the invalidation shows idle and the clear has been answered
    while (!(idle_ar >= 0 && cleared && write_ticket < 0)) begin
      if (!cleared && cycle >= start + plan) begin
        write_ticket = rules_issue(1, 1, reg_offset("CW_REG_INV_STATUS"), INV_DONE);
        cleared = 1;
      end
      if (read_ticket < 0 && idle_ar < 0)
        read_ticket = rules_issue(1, 0, reg_offset("CW_REG_INV_STATUS"), 0);
      tick(1);
      if (write_ticket >= 0 && g_node[1].u_reg.finished(write_ticket)) begin
        unused = g_node[1].u_reg.result(write_ticket);
        write_ticket = -1;
      end
      if (read_ticket >= 0 && g_node[1].u_reg.finished(read_ticket)) begin
        value = g_node[1].u_reg.result(read_ticket);
        if (value[0]) busy_ar = rules_reg_read[1][reads];
        else idle_ar = rules_reg_read[1][reads];
        reads++;
        read_ticket = -1;
      end
    end
    wait_done(20000, 20);
    reg_read(1, reg_offset("CW_REG_INV_STATUS"), final_status);
    b_cycle = rules_first(rules_b[1][CW_WR_CLIENT_CMP_REQ]) - start;
    busy_ar -= start;
    idle_ar -= start;
    if (!measure) clear_cycle = rules_reg_write[1][writes] - start;
    $display("[%0d] invalidation run: B %0d, clear %0d, last busy read %0d, first idle read %0d, final INV_STATUS %h (cycles from the doorbell)",
             cycle, b_cycle, clear_cycle, busy_ar, idle_ar, final_status);
    if (idle_ar + 2 < b_cycle)
      tb_error($sformatf("INV_STATUS read idle at %0d, before the B of the held put at %0d",
                         idle_ar, b_cycle));
    reg_write(1, reg_offset("CW_REG_INV_STATUS"), INV_DONE);
  endtask

  task automatic rules_inv_done_sweep();
    rules_run_t runs[$];
    longint measured;
    longint unsigned page;
    longint unsigned frame;
    longint clear_cycle;
    longint busy_ar;
    longint idle_ar;
    logic [31:0] status;
    int reg_latency;
    rules_reg_latency(1, reg_latency);
    xlat_setup(1);
    page = xlat_page(1, 2, 0, 1);
    frame = model.xlat.frame_of(1, page >> 12) << 12;
    g_node[1].u_mem.slow_write_lo = frame;
    g_node[1].u_mem.slow_write_hi = frame + 4096;
    g_node[1].u_mem.slow_write_latency = RULES_SLOW_B;
    rules_inv_run(page, 1, 0, measured, clear_cycle, busy_ar, idle_ar, status);
    for (int offset = -12; offset <= 12; offset++) begin
      rules_run_t run;
      longint b_cycle;
      int slot = offset + 13;
      rules_inv_run(page + 8 * slot, 0, measured + offset - reg_latency, b_cycle, clear_cycle,
                    busy_ar, idle_ar, status);
      run.offset = offset;
      run.gap = clear_cycle - b_cycle;
      run.outcome = status[1] ? "done set" : "done clear";
      if (status[0]) tb_error($sformatf("INV_STATUS %h still busy at offset %0d", status, offset));
      runs.push_back(run);
    end
    g_node[1].u_mem.slow_write_latency = 0;
    rules_sweep_check("INV_STATUS done clear against the end of an invalidation", runs, "done set",
                      "done clear");
  endtask

  // A single read of TD_STATUS or INV_STATUS at each cycle around the end of a teardown or an
  // invalidation held as in the sweeps above. A read changes nothing, so the done bit read well
  // after the end must be set in every run, whichever cycle the read met.
  task automatic rules_read_run(bit inv, longint unsigned addr, longint plan,
                                output longint event_cycle, output longint read_cycle,
                                output logic [31:0] seen, output logic [31:0] final_status);
    int unsigned status_addr = reg_offset(inv ? "CW_REG_INV_STATUS" : "CW_REG_TD_STATUS");
    longint unsigned page = dst_page(1);
    longint start;
    int reads;
    if (!inv) begin
      g_node[1].u_mem.slow_write_lo = page;
      g_node[1].u_mem.slow_write_hi = page + 4096;
    end
    rules_clear();
    start = cycle;
    if (inv) ximm(0, 1, 2, 2, 64'(addr), addr, 8);
    else put(0, 1, 2, 2, src_page(12), page + 64, 64);
    while (rules_req_in[1].size() == 0) tick(1);
    tick(inv ? 40 : 4);
    if (inv) reg_write(1, reg_offset("CW_REG_INV_CMD"), 32'h2);
    else start_teardown(1, RULES_TD_CTX);
    reads = rules_reg_read[1].size();
    if (plan >= 0) begin
      rules_wait_until(start + plan, "status read");
      reg_read(1, status_addr, seen);
    end
    wait_done(20000, 100);
    reg_read(1, status_addr, final_status);
    event_cycle = (inv ? rules_first(rules_b[1][CW_WR_CLIENT_CMP_REQ]) :
                   rules_first(rules_rsp_out[1])) - start;
    read_cycle = (plan >= 0) ? rules_reg_read[1][reads] - start : -1;
    reg_write(1, status_addr, inv ? INV_DONE : TD_DONE);
    if (!inv) begin
      model.teardown_end(1, RULES_TD_CTX);
      setup_ctx(1, RULES_TD_CTX, 1, 1, model.ctx_inc[1][RULES_TD_CTX] + 8'h1);
    end
  endtask

  task automatic rules_read_sweep(bit inv);
    string what = inv ? "INV_STATUS read around the end of an invalidation" :
        "TD_STATUS read around the end of a teardown";
    longint measured;
    longint event_cycle;
    longint read_cycle;
    logic [31:0] seen;
    logic [31:0] status;
    int lost = 0;
    longint unsigned page = 0;
    if (inv) begin
      longint unsigned frame;
      xlat_setup(1);
      page = xlat_page(1, 2, 0, 1);
      frame = model.xlat.frame_of(1, page >> 12) << 12;
      g_node[1].u_mem.slow_write_lo = frame;
      g_node[1].u_mem.slow_write_hi = frame + 4096;
    end
    g_node[1].u_mem.slow_write_latency = RULES_SLOW_B;
    rules_read_run(inv, page, -1, measured, read_cycle, seen, status);
    for (int offset = -12; offset <= 12; offset++) begin
      int slot = offset + 13;
      rules_read_run(inv, page + 8 * slot, measured + offset - 1, event_cycle, read_cycle, seen,
                     status);
      $display("[%0d] %s: read at pin gap %0d shows busy %0d done %0d, done bit %0d afterwards",
               cycle, what, read_cycle - event_cycle, seen[0], seen[1], status[1]);
      if (status[1:0] != 2'b10) begin
        lost++;
        tb_error($sformatf("%s: %h after a read at pin gap %0d, expected done and not busy", what,
                           status, read_cycle - event_cycle));
      end
    end
    g_node[1].u_mem.slow_write_latency = 0;
    $display("[%0d] %s: 25 runs, done lost in %0d", cycle, what, lost);
  endtask

  task automatic test_rules_done_read();
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    rules_read_sweep(0);
    rules_read_sweep(1);
  endtask

  // Both writes must change outcome at the same pin gap. The specification gives both registers
  // the same write timing, so a write that takes effect in the completion cycle falls at the same
  // gap in both sweeps, where the completion must win over the CTX_CTRL write and the done event
  // over the TD_STATUS clear. An engine that resolved either the other way would move that
  // sweep's change by one cycle.
  task automatic test_rules_td_end();
    longint ctx_ctrl_change;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    rules_td_ctx_ctrl_sweep();
    ctx_ctrl_change = rules_last_early;
    rules_td_done_sweep();
    $display("[%0d] last CTX_CTRL write the completion overrides at pin gap %0d, last TD_STATUS clear the done event overrides at %0d",
             cycle, ctx_ctrl_change, rules_last_early);
    if (ctx_ctrl_change != rules_last_early)
      tb_error($sformatf("the CTX_CTRL sweep changes after pin gap %0d and the TD_STATUS sweep after %0d, so one same-cycle rule is resolved the other way",
                         ctx_ctrl_change, rules_last_early));
  endtask

  task automatic test_rules_inv_done();
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    rules_inv_done_sweep();
  endtask

  // Remote register accesses against the local AXI4-Lite slave of node 1. The two are served in
  // turn, so on one register the final value is one of the two writes and each read returns a
  // value that fits one order. The local access is swept from before the management request
  // reaches node 1 to after its reply leaves, and both orders must be seen. The ring races also
  // pair a ring, interrupt or MSI register, answered within 16 cycles instead of 2, with another
  // register, where every value is predicted exactly.
  localparam int RULES_MGMT_WRITES = 0;
  localparam int RULES_MGMT_REMOTE_READ = 1;
  localparam int RULES_MGMT_LOCAL_READ = 2;
  localparam int RULES_RING_READS = 3;
  localparam int RULES_RACE_CTX = 3;

  // A ring run also asks for the requester entry at node 0 and checks it with the single ACK or
  // response. Its run without a local access is checked as well.
  task automatic rules_race_run(bit ring, int kind, int unsigned local_reg,
                                int unsigned remote_reg, string what, int index, bit measure,
                                int offset, int reg_latency, output rules_run_t run,
                                output longint arrive, output longint reply);
    bit shared = local_reg == remote_reg;
    logic [31:0] tag = ring ? 32'(index) << 4 : 32'(index);
    logic [31:0] local_old = 32'h0100_0000 | tag;
    logic [31:0] remote_old = shared ? local_old : 32'h0200_0000 | tag;
    logic [31:0] remote_value = 32'ha000_0000 | tag;
    logic [31:0] local_value = 32'hb000_0000 | tag;
    logic [31:0] local_read = 'x;
    logic [31:0] after_write = 'x;
    logic [31:0] local_final;
    logic [31:0] remote_final;
    logic [31:0] remote_read;
    logic [31:0] entries_before;
    logic [31:0] entries_after;
    longint unsigned local_addr = ring ? dst_page(0) : dst_page(0) + 8 * index;
    int unsigned ring_write = ctx_offset(RULES_RACE_CTX, "CW_CTX_RING_WRITE");
    int ntf = ring ? REQ_NTF : 0;
    bit remote_get = kind == RULES_MGMT_REMOTE_READ || kind == RULES_RING_READS;
    bit local_get = kind == RULES_MGMT_LOCAL_READ || kind == RULES_RING_READS;
    // The management runs accept either get value even when no local write is made
    bit either = shared && kind == RULES_MGMT_REMOTE_READ && !(ring && measure);
    string problem = "";
    longint start;
    longint local_cycle;
    int accesses;
    int ticket;

    // Set both registers and note the requester ring of node 0
    reg_write(1, local_reg, local_old);
    if (!shared) reg_write(1, remote_reg, remote_old);
    if (ring) reg_read(0, ring_write, entries_before);
    rules_clear();
    start = cycle;

    // Send the management access
    if (remote_get) begin
      mgmt_read(0, 1, RULES_RACE_CTX, RULES_RACE_CTX, remote_reg, local_addr, remote_old, 4, 1,
                ntf);
      if (either) begin
        model.commands[last_command()].mgmt_other = local_value;
        model.commands[last_command()].mgmt_either = 1;
      end
    end else begin
      mgmt_write_ntf(0, 1, RULES_RACE_CTX, RULES_RACE_CTX, remote_reg, remote_value, ntf);
    end
    accesses = local_get ? rules_reg_read[1].size() : rules_reg_write[1].size();

    // Make the local access offset cycles after the doorbell
    if (!measure) begin
      rules_wait_until(start + offset - reg_latency, what);
      if (local_get) begin
        reg_read(1, local_reg, local_read);
      end else begin
        ticket = rules_issue(1, 1, local_reg, local_value);
        rules_wait_reg(1, ticket, after_write);
        if (kind == RULES_MGMT_WRITES) reg_read(1, local_reg, after_write);
      end
    end
    wait_done(20000, 20);

    // Collect the final values, the get data and the pin events
    reg_read(1, local_reg, local_final);
    if (ring) begin
      reg_read(1, remote_reg, remote_final);
      reg_read(0, ring_write, entries_after);
    end
    for (int b = 0; b < 4; b++) remote_read[b*8+:8] = g_node[0].u_mem.read_byte(local_addr + b);
    arrive = rules_first(rules_req_in[1]) - start;
    reply = rules_first(rules_rsp_out[1]) - start;

    // Check that a ring access ended once, without a NACK, and wrote its entry
    if (ring) begin
      if (rules_rsp_in[0].size() != 1 || rules_nack_in[0].size() != 0)
        tb_error($sformatf("%s offset %0d: %0d replies and %0d NACKs at node 0, expected one ACK or response",
                           what, offset, rules_rsp_in[0].size(), rules_nack_in[0].size()));
      if (16'(entries_after - entries_before) != 1)
        tb_error($sformatf("%s offset %0d: RING_WRITE of node 0 context %0d went from %0d to %0d, expected one entry",
                           what, offset, RULES_RACE_CTX, entries_before[15:0], entries_after[15:0]));
    end
    if (remote_get && remote_read != remote_old && !either)
      problem = $sformatf("remote read %h, expected %h", remote_read, remote_old);
    if (measure) begin
      logic [31:0] remote_expected = remote_get ? remote_old : remote_value;
      logic [31:0] local_expected = shared ? remote_expected : local_old;
      if (ring && (problem != "" || local_final != local_expected ||
                   remote_final != remote_expected))
        tb_error($sformatf("%s without a local access: %s, final values %h and %h, expected %h and %h",
                           what, problem, local_final, remote_final, local_expected,
                           remote_expected));
      return;
    end

    // Classify the run by the order it shows
    local_cycle = local_get ? rules_reg_read[1][accesses] : rules_reg_write[1][accesses];
    run.offset = offset;
    run.gap = local_cycle - rules_first(rules_req_in[1]);
    if (!shared) begin
      logic [31:0] local_expected = local_get ? local_old : local_value;
      logic [31:0] remote_expected = remote_get ? remote_old : remote_value;
      if (local_get && local_read != local_old)
        problem = $sformatf("local read %h, expected %h", local_read, local_old);
      if (kind == RULES_MGMT_WRITES && after_write != local_value)
        problem = $sformatf("read after the local write %h, expected %h", after_write,
                            local_value);
      if (local_final != local_expected || remote_final != remote_expected)
        problem = $sformatf("final values %h and %h, expected %h and %h", local_final,
                            remote_final, local_expected, remote_expected);
      run.outcome = (problem == "") ? "every value as predicted" : problem;
    end else begin
      case (kind)
        RULES_MGMT_WRITES: begin
          if (local_final == remote_value) run.outcome = "remote write last";
          else if (local_final == local_value) run.outcome = "local write last";
          else run.outcome = $sformatf("final value %h", local_final);
          if (after_write != local_value && after_write != remote_value ||
              local_final == local_value && after_write != local_value)
            problem = $sformatf("read after the local write %h, final %h, fits no order",
                                after_write, local_final);
        end
        RULES_MGMT_REMOTE_READ: begin
          if (remote_read == local_value) run.outcome = "remote read after the local write";
          else if (remote_read == local_old) run.outcome = "remote read before the local write";
          else run.outcome = $sformatf("remote read %h", remote_read);
          if (local_final != local_value)
            problem = $sformatf("final value %h, expected the local write %h", local_final,
                                local_value);
        end
        RULES_MGMT_LOCAL_READ: begin
          if (local_read == local_old) run.outcome = "local read before the remote write";
          else if (local_read == remote_value) run.outcome = "local read after the remote write";
          else run.outcome = $sformatf("local read %h", local_read);
          if (local_final != remote_value)
            problem = $sformatf("final value %h, expected the remote write %h", local_final,
                                remote_value);
        end
        default: begin
          if (local_read == local_old && problem == "") run.outcome = "both read the old value";
          else run.outcome = $sformatf("local read %h, remote read %h", local_read, remote_read);
          if (local_final != local_old)
            problem = $sformatf("final value %h, expected the old value %h", local_final,
                                local_old);
        end
      endcase
    end
    if (problem != "") tb_error($sformatf("%s offset %0d: %s", what, offset, problem));
  endtask

  task automatic rules_race_sweep(bit ring, int kind, int unsigned local_reg,
                                  int unsigned remote_reg, string what, inout int index);
    rules_run_t runs[$];
    rules_run_t run;
    longint arrive;
    longint reply;
    int reg_latency;
    int first;
    bit shared = local_reg == remote_reg;
    string early[4] = '{"remote write last", "remote read after the local write",
                        "local read before the remote write", "both read the old value"};
    string late[4] = '{"local write last", "remote read before the local write",
                       "local read after the remote write", "both read the old value"};
    rules_reg_latency(1, reg_latency);
    rules_race_run(ring, kind, local_reg, remote_reg, what, index++, 1, 0, reg_latency, run,
                   arrive, reply);
    $display("[%0d] %s: request at node 1 %0d cycles and its reply %0d cycles after the doorbell",
             cycle, what, arrive, reply);

    // Start a ring window 16 cycles earlier, so that a ring answer can meet the request. Only the
    // ring window is held at the register latency. A management window that starts before it
    // still fails in rules_wait_until.
    first = int'(arrive) - (ring ? 24 : 8);
    if (ring && first < reg_latency) first = reg_latency;
    for (int offset = first; offset <= int'(reply) + 4; offset++) begin
      longint unused_arrive;
      longint unused_reply;
      rules_race_run(ring, kind, local_reg, remote_reg, what, index++, 0, offset, reg_latency,
                     run, unused_arrive, unused_reply);
      runs.push_back(run);
    end
    if (shared) rules_sweep_check(what, runs, early[kind], late[kind]);
    else rules_sweep_check(what, runs, "every value as predicted", "every value as predicted");
  endtask

  task automatic rules_mgmt_all(bit timed);
    int unsigned registers[2] = '{reg_offset("CW_REG_INV_PAGE_LO"),
                                  ctx_offset(RULES_SPARE_CTX, "CW_CTX_MSI_DATA")};
    string names[2] = '{"INV_PAGE_LO", "MSI_DATA"};
    string kinds[3] = '{"remote and local writes", "remote read and local write",
                        "remote write and local read"};
    int index;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    release_reg_watch = timed;

    // Sweep each register with each mix, counting the values from zero every time
    foreach (registers[r])
      for (int kind = 0; kind < 3; kind++) begin
        index = 0;
        rules_race_sweep(0, kind, registers[r], registers[r], {names[r], ", ", kinds[kind]},
                         index);
      end
    release_reg_watch = 0;
    if (timed)
      $display("PERF register_read %0d to %0d cycles after AR, write B at most %0d, ring registers %0d and %0d, during the races",
               release_reg_read_min, release_reg_read_max, release_reg_write_max,
               release_ring_read_max, release_ring_write_max);
  endtask

  // The order of the accesses alone
  task automatic test_rules_mgmt_race();
    rules_mgmt_all(0);
  endtask

  // The same races with every local access timed at the pins, which must still answer within the
  // register response times of the specification
  task automatic test_rules_mgmt_race_latency();
    rules_mgmt_all(1);
  endtask

  task automatic test_rules_mgmt_ring_race();
    int unsigned global_reg = reg_offset("CW_REG_INV_PAGE_LO");
    int unsigned ring_base = ctx_offset(RULES_SPARE_CTX, "CW_CTX_RING_BASE_LO");
    int unsigned msi_data = ctx_offset(RULES_SPARE_CTX, "CW_CTX_MSI_DATA");
    int unsigned irq_mod = ctx_offset(RULES_SPARE_CTX + 1, "CW_CTX_IRQ_MOD");
    string kinds[4] = '{"writes", "remote read and local write", "remote write and local read",
                        "reads"};
    int index = 0;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    release_reg_watch = 1;

    // Sweep each pairing with every mix of reads and writes
    for (int kind = 0; kind < 4; kind++) begin
      rules_race_sweep(1, kind, ring_base, global_reg,
                       {"local RING_BASE_LO, remote INV_PAGE_LO, ", kinds[kind]}, index);
      rules_race_sweep(1, kind, global_reg, msi_data,
                       {"local INV_PAGE_LO, remote MSI_DATA, ", kinds[kind]}, index);
      rules_race_sweep(1, kind, irq_mod, irq_mod, {"IRQ_MOD, ", kinds[kind]}, index);
    end

    // Leave the registers as the next test expects them
    reg_write(1, ring_base, 0);
    reg_write(1, msi_data, 0);
    reg_write(1, irq_mod, 0);
    reg_write(1, global_reg, 0);
    release_reg_watch = 0;
    $display("PERF register_read %0d to %0d cycles after AR, write B at most %0d, ring registers %0d and %0d, during the ring races",
             release_reg_read_min, release_reg_read_max, release_reg_write_max,
             release_ring_read_max, release_ring_write_max);
  endtask

  // First-error capture, one error at a time with node 0 idle between them. Each error is raised
  // once while the capture holds the one before, which must stay, and once after a clear, when it
  // must be captured with the address the specification's table gives.
  localparam int FIRST_ERROR_STEPS = 34;
  localparam int FIRST_ERROR_FILL_CTX = 14;

  task automatic first_error_cause(int step, output rules_capture_t expected);
    int ctx = 1 + step % 13;
    longint unsigned page = dst_page(1);
    longint unsigned local_page = dst_page(0);
    longint unsigned word = amo_word(1);
    longint unsigned source = src_page(40 + step);
    longint unsigned slot;
    int unmapped = 16'h0100;
    int timeout_offset = reg_offset("CW_REG_TIMEOUT");
    case (step)
      0: begin
        put(0, 1, ctx, ctx, source, page + 40, 0);
        expected = rules_capture("put of length 0", CW_ERR_BAD_LENGTH, ctx, CW_CMD_PUT, 0, page + 40);
      end
      1: begin
        put(0, 1, ctx, ctx, source, page + 8, 4097);
        expected = rules_capture("put of 4,097 bytes", CW_ERR_BAD_LENGTH, ctx, CW_CMD_PUT, 0,
                                 page + 8);
      end
      2: begin
        imm_put(0, 1, ctx, ctx, 64'h1, page + 16, 9);
        expected = rules_capture("immediate put of 9 bytes", CW_ERR_BAD_LENGTH, ctx,
                                 CW_CMD_IMM_PUT, 0, page + 16);
      end
      3: begin
        get(0, 1, ctx, ctx, source, local_page + 48, 0, CMP_NTF);
        expected = rules_capture("get of length 0", CW_ERR_BAD_LENGTH, ctx, CW_CMD_GET, 0,
                                 local_page + 48);
      end
      4: begin
        mgmt_write(0, 1, ctx, ctx, timeout_offset, 32'h5, 2);
        expected = rules_capture("management put of 2 bytes", CW_ERR_BAD_LENGTH, ctx,
                                 CW_CMD_IMM_PUT, 0, timeout_offset);
      end
      5: begin
        mgmt_read(0, 1, ctx, ctx, reg_offset("CW_REG_ID"), local_page + 64, 0, 8);
        expected = rules_capture("management get of 8 bytes", CW_ERR_BAD_LENGTH, ctx, CW_CMD_GET,
                                 0, local_page + 64);
      end
      6: begin
        put(0, 1, ctx, ctx, source + 4000, page, 200);
        expected = rules_capture("put whose source crosses a page", CW_ERR_PAGE_CROSS, ctx,
                                 CW_CMD_PUT, 0, source + 4000);
      end
      7: begin
        put(0, 1, ctx, ctx, source, page + 3999, 98);
        expected = rules_capture("put whose destination crosses a page", CW_ERR_PAGE_CROSS, ctx,
                                 CW_CMD_PUT, 0, page + 3999);
      end
      8: begin
        put(0, 1, ctx, ctx, source + 4000, page + 3990, 200);
        expected = rules_capture("put whose source and destination cross", CW_ERR_PAGE_CROSS, ctx,
                                 CW_CMD_PUT, 0, source + 4000);
      end
      9: begin
        get(0, 1, ctx, ctx, source + 4000, local_page, 200, CMP_NTF);
        expected = rules_capture("get whose remote source crosses a page", CW_ERR_PAGE_CROSS, ctx,
                                 CW_CMD_GET, 0, source + 4000);
      end
      10: begin
        get(0, 1, ctx, ctx, source, local_page + 3999, 98, CMP_NTF);
        expected = rules_capture("get whose local destination crosses a page", CW_ERR_PAGE_CROSS,
                                 ctx, CW_CMD_GET, 0, local_page + 3999);
      end
      11: begin
        atomic(0, 1, ctx, ctx, CW_CMD_FADD, 64'h1, word + 4);
        expected = rules_capture("fetch-add on a 4-byte boundary", CW_ERR_BAD_ALIGN, ctx,
                                 CW_CMD_FADD, 0, word + 4);
      end
      12: begin
        cas(0, 1, ctx, ctx, 32'h0, 32'h1, word + 2);
        expected = rules_capture("compare-and-swap on a 2-byte boundary", CW_ERR_BAD_ALIGN, ctx,
                                 CW_CMD_CAS, 0, word + 2);
      end
      13: begin
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_PUT, 0), put_data(source, page, 64));
        expected = rules_capture("translated put without a table at the origin",
                                 CW_ERR_XLAT_FAULT, ctx, CW_CMD_PUT, 0, source);
      end
      14: begin
        read_error_range(0, source, source + 64);
        put(0, 1, ctx, ctx, source, page, 256);
        expected = rules_capture("put whose first source burst fails", CW_ERR_READ, ctx, CW_CMD_PUT,
                                 0, source);
      end
      15: begin
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_IMM_PUT, 0), imm_data(64'h2, page + 8, 8));
        expected = rules_capture("NACK of a translated immediate put without a table",
                                 CW_ERR_XLAT_FAULT, ctx, CW_CMD_IMM_PUT, 1, page + 8);
      end
      16: begin
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_GET, 0, 0, 0, CMP_NTF),
                 get_data(source, local_page + 32, 64));
        expected = rules_capture("NACK of a translated get at the responder", CW_ERR_XLAT_FAULT,
                                 ctx, CW_CMD_GET, 1, local_page + 32);
      end
      17: begin
        db_store(0, db_addr(1, ctx, ctx, CW_CMD_FADD, 0), amo_data(64'h1, word));
        expected = rules_capture("NACK of a translated fetch-add", CW_ERR_XLAT_FAULT, ctx,
                                 CW_CMD_FADD, 1, word);
      end
      18: begin
        read_error_range(1, source, source + 32);
        get(0, 1, ctx, ctx, source, local_page + 8, 64, CMP_NTF);
        expected = rules_capture("NACK of a get whose source read fails", CW_ERR_READ, ctx,
                                 CW_CMD_GET, 1, local_page + 8);
      end
      19: begin
        read_error_range(0, source + 3072, source + 3104);
        put(0, 1, ctx, ctx, source, page, 4096);
        expected = rules_capture("NACK of a put cut by an abort flit", CW_ERR_READ, ctx,
                                 CW_CMD_PUT, 1, page);
      end
      20: begin
        write_error_range(1, page + 1024, page + 1056);
        put(0, 1, ctx, ctx, source, page + 1000, 100);
        expected = rules_capture("NACK of a put whose write fails", CW_ERR_WRITE, ctx, CW_CMD_PUT,
                                 1, page + 1000);
      end
      21: begin
        mgmt_write(0, 1, ctx, ctx, unmapped, 32'h55, 4, 0);
        expected = rules_capture("NACK of a management put to an unmapped register", CW_ERR_WRITE,
                                 ctx, CW_CMD_IMM_PUT, 1, unmapped);
      end
      22: begin
        mgmt_read(0, 1, ctx, ctx, unmapped, local_page + 16, 0, 4, 0);
        expected = rules_capture("NACK of a management get of an unmapped register", CW_ERR_READ,
                                 ctx, CW_CMD_GET, 1, local_page + 16);
      end
      23: begin
        write_error_range(1, word, word + 8);
        atomic(0, 1, ctx, ctx, CW_CMD_FADD, 64'h3, word);
        expected = rules_capture("NACK of a fetch-add whose write fails", CW_ERR_WRITE, ctx,
                                 CW_CMD_FADD, 1, word);
      end
      24: begin
        imm_put(0, 1, ctx, 40, 64'h4, page + 24, 8);
        expected = rules_capture("NACK of a disabled context", CW_ERR_CTX_DISABLED, ctx,
                                 CW_CMD_IMM_PUT, 1, page + 24);
      end
      25: begin
        mgmt_write(0, 1, ctx, 21, timeout_offset, 32'h7);
        expected = rules_capture("NACK of a management put to an unprivileged context",
                                 CW_ERR_MGMT_DENIED, ctx, CW_CMD_IMM_PUT, 1, timeout_offset);
      end
      26: begin
        set_global_enable(1, 0);
        imm_put(0, 1, ctx, ctx, 64'h5, page + 32, 8);
        wait_done(20000, 50);
        set_global_enable(1, 1);
        expected = rules_capture("NACK of a disabled node", CW_ERR_NODE_DISABLED, ctx,
                                 CW_CMD_IMM_PUT, 1, page + 32);
      end
      27: begin
        write_error_range(0, local_page, local_page + 64);
        get(0, 1, ctx, ctx, source, local_page + 16, 32, CMP_NTF);
        expected = rules_capture("get whose local write fails", CW_ERR_WRITE, ctx, CW_CMD_GET, 0,
                                 local_page + 16);
      end
      28: begin
        longint unsigned remote = xlat_page(1, ctx, 1, 0);
        xget(0, 1, ctx, ctx, remote + 128, local_page + 40, 64);
        expected = rules_capture("get whose local destination faults", CW_ERR_XLAT_FAULT, ctx,
                                 CW_CMD_GET, 0, local_page + 40);
      end
      29: begin
        set_timeout(0, 2);
        u_switch.response_delay_from[1] = 3000;
        get(0, 1, ctx, ctx, source, local_page + 24, 64, CMP_NTF);
        model.expect_timeout(last_command());
        wait_model(6000);
        u_switch.response_delay_from[1] = 0;
        tick(3500);
        set_timeout(0, 0);
        expected = rules_capture("get timed out", CW_ERR_TIMEOUT, ctx, CW_CMD_GET, 0,
                                 local_page + 24);
      end
      30, 31: begin
        longint done_cycle;
        u_switch.hold[0] = 1;
        put(0, 1, FIRST_ERROR_FILL_CTX, FIRST_ERROR_FILL_CTX, src_page(60), dst_page(1), 4096);
        put(0, 1, FIRST_ERROR_FILL_CTX, FIRST_ERROR_FILL_CTX, src_page(61), dst_page(1), 4096);
        tick(400);
        if (step == 30) imm_put(0, 1, ctx, ctx, 64'h6, page + 40, 8);
        else ntf_put(0, 1, ctx, ctx, 64'h77, 8'h7);
        while (!drivers_idle()) tick(1);
        tick(20);
        start_teardown(0, ctx);
        u_switch.hold[0] = 0;
        wait_teardown(0, ctx, 20000, done_cycle);
        wait_done(40000, 50);
        setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h10);
        expected = rules_capture(step == 30 ? "immediate put aborted by a teardown" :
                                 "notification put aborted by a teardown", CW_ERR_ABORTED, ctx,
                                 step == 30 ? CW_CMD_IMM_PUT : CW_CMD_NTF_PUT, 0,
                                 step == 30 ? page + 40 : 0);
      end
      32: begin
        slot = ring_slot_addr(0, ctx, model.rings[0][ctx].write_index);
        write_error_range(0, slot, slot + CW_NE_BYTES);
        imm_ntf(0, 1, ctx, ctx, 64'h8, page + 48, 8, REQ_NTF);
        wait_done(20000, 50);
        pop_write_error(0);
        reg_write(0, ctx_offset(ctx, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
        model.rings[0][ctx].write_error = 0;
        expected = rules_capture("requester entry write answered SLVERR", CW_ERR_NTF_WRITE, ctx,
                                 CW_CMD_IMM_PUT, 0, slot);
      end
      default: begin
        slot = model.msi_addr[0];
        set_irq_mod(0, ctx, 1, 0);
        write_error_range(0, slot, slot + 4);
        imm_ntf(0, 1, ctx, ctx, 64'h9, page + 56, 8, REQ_NTF, 1);
        wait_done(20000, 300);
        pop_write_error(0);
        imm_ntf(0, 1, ctx, ctx, 64'ha, page + 64, 8, REQ_NTF);
        wait_done(20000, 300);
        set_irq_mod(0, ctx, 0, 0);
        reg_write(0, ctx_offset(ctx, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
        model.rings[0][ctx].write_error = 0;
        expected = rules_capture("MSI write answered SLVERR", CW_ERR_NTF_WRITE, ctx, 0, 0, slot);
      end
    endcase
    wait_done(40000, 50);
    if (step == 19 || step == 14) begin
      void'(model.read_error_lo[0].pop_back());
      void'(model.read_error_hi[0].pop_back());
      void'(g_node[0].u_mem.read_error_lo.pop_back());
      void'(g_node[0].u_mem.read_error_hi.pop_back());
    end
    if (step == 18) begin
      void'(model.read_error_lo[1].pop_back());
      void'(model.read_error_hi[1].pop_back());
      void'(g_node[1].u_mem.read_error_lo.pop_back());
      void'(g_node[1].u_mem.read_error_hi.pop_back());
    end
    if (step == 20 || step == 23) pop_write_error(1);
    if (step == 27) pop_write_error(0);
  endtask

  task automatic test_first_error_exact();
    rules_capture_t previous;
    rules_capture_t current;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    setup_ctx(1, 21, 1, 0, 8'h21);
    for (int step = 0; step < FIRST_ERROR_STEPS; step++) begin
      if (step == 28) xlat_setup(1);

      // Raise the error while the capture holds the previous one
      if (step > 0) begin
        first_error_cause(step, current);
        $display("[%0d] step %0d: %s while the capture holds %s", cycle, step, current.name,
                 previous.name);
        rules_expect_capture(0, previous, $sformatf("step %0d, second error", step));
        check_counters(0);
        clear_counters(0);
        rules_expect_empty(0, $sformatf("step %0d", step));
      end

      // Raise it again with the capture free
      first_error_cause(step, current);
      $display("[%0d] step %0d: %s with the capture free", cycle, step, current.name);
      rules_expect_capture(0, current, $sformatf("step %0d, first error", step));
      check_counters(0);
      previous = current;
    end
  endtask

  `CW_TB_TEST("rules_counter_clear", test_rules_counter_clear())
  `CW_TB_TEST("rules_err_clear", test_rules_err_clear())
  `CW_TB_TEST("rules_capture_priority", test_rules_capture_priority())
  `CW_TB_TEST("rules_td_end", test_rules_td_end())
  `CW_TB_TEST("rules_inv_done", test_rules_inv_done())
  `CW_TB_TEST("rules_done_read", test_rules_done_read())
  `CW_TB_TEST("rules_mgmt_race", test_rules_mgmt_race())
  `CW_TB_TEST("rules_mgmt_race_latency", test_rules_mgmt_race_latency())
  `CW_TB_TEST("rules_mgmt_ring_race", test_rules_mgmt_ring_race())
  `CW_TB_TEST("first_error_exact", test_first_error_exact())
