// Testbench helper tasks

// Register a test and run it when it is the selected one
`define CW_TB_TEST(NAME, CALL) \
  initial begin \
    test_names[NAME] = 1; \
    wait (test_go); \
    if (test_name == NAME) begin \
      CALL; \
      test_done = 1; \
    end \
  end

  // Advance at the falling edge, away from driver updates
  task automatic tick(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void tb_error(string text);
    tb_errors++;
    $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic int total_errors();
    return tb_errors + model.errors + u_switch.errors + g_node[0].u_mem.protocol_errors +
        g_node[1].u_mem.protocol_errors + g_node[0].u_db.errors + g_node[1].u_db.errors +
        g_node[0].u_reg.errors + g_node[1].u_reg.errors + u_mem_check.protocol_errors;
  endfunction

  // Register access by node
  task automatic reg_access(int node, bit write, int unsigned addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int ticket = (node == 0) ? g_node[0].u_reg.issue(write, addr, wdata) :
        g_node[1].u_reg.issue(write, addr, wdata);
    do tick(1);
    while (!((node == 0) ? g_node[0].u_reg.finished(ticket) : g_node[1].u_reg.finished(ticket)));
    rdata = (node == 0) ? g_node[0].u_reg.result(ticket) : g_node[1].u_reg.result(ticket);
  endtask

  task automatic reg_write(int node, int unsigned addr, logic [31:0] data);
    logic [31:0] unused;
    reg_access(node, 1, addr, data, unused);
  endtask

  task automatic reg_read(int node, int unsigned addr, output logic [31:0] data);
    reg_access(node, 0, addr, 0, data);
  endtask

  // Register access that must get the given response (-1 for any), returning it
  task automatic reg_try(int node, bit write, int unsigned addr, logic [31:0] wdata,
                         int expect_resp, output logic [31:0] rdata, output logic [1:0] resp);
    int ticket = (node == 0) ? g_node[0].u_reg.issue(write, addr, wdata, expect_resp) :
        g_node[1].u_reg.issue(write, addr, wdata, expect_resp);
    do tick(1);
    while (!((node == 0) ? g_node[0].u_reg.finished(ticket) : g_node[1].u_reg.finished(ticket)));
    resp = (node == 0) ? g_node[0].u_reg.response(ticket) : g_node[1].u_reg.response(ticket);
    rdata = (node == 0) ? g_node[0].u_reg.result(ticket) : g_node[1].u_reg.result(ticket);
  endtask

  // Place a context's ring in its own region of host memory
  task automatic setup_ring(int node, int ctx, int log_size = 12, int threshold = 0,
                            int holdoff = 0);
    longint unsigned base = RING_REGION + RING_STRIDE * ctx;
    logic [31:0] msi_data = 32'hc0de_0000 | (node << 8) | ctx;
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), base[31:0]);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_BASE_HI"), 32'(base[47:32]));
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_SIZE"), log_size);
    reg_write(node, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), (holdoff << 16) | threshold);
    reg_write(node, ctx_offset(ctx, "CW_CTX_MSI_DATA"), msi_data);
    model.set_ring(node, ctx, base, log_size);
    model.set_irq(node, ctx, threshold, holdoff, msi_data);
  endtask

  task automatic set_irq_mod(int node, int ctx, int threshold, int holdoff);
    reg_write(node, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), (holdoff << 16) | threshold);
    model.set_irq(node, ctx, threshold, holdoff, model.rings[node][ctx].msi_data);
  endtask

  // Advance the software read index of a ring
  task automatic ring_read_write(int node, int ctx, int value);
    model.ring_read_begin(node, ctx, value);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RING_READ"), value & 16'hffff);
    model.ring_read_end(node, ctx);
  endtask

  task automatic set_msi_addr(int node);
    longint unsigned addr = MSI_BASE + 64 * node;
    reg_write(node, reg_offset("CW_REG_MSI_ADDR_LO"), addr[31:0]);
    reg_write(node, reg_offset("CW_REG_MSI_ADDR_HI"), 32'(addr[47:32]));
    model.msi_addr[node] = addr;
  endtask

  // Compare every configured ring's write index and the overflow count with the model
  task automatic check_rings(int node);
    int least_total = 0;
    int most_total = 0;
    logic [31:0] value;
    for (int c = 0; c < CW_NUM_CTX; c++) begin
      int least;
      int most;
      if (!model.rings[node][c].configured) continue;
      model.drop_bounds(node, c, least, most);
      least_total += least;
      most_total += most;
      reg_read(node, ctx_offset(c, "CW_CTX_RING_WRITE"), value);
      if (value[15:0] != model.rings[node][c].write_index[15:0])
        tb_error($sformatf("node %0d ctx %0d RING_WRITE = %0d, model wrote %0d entries", node, c,
                           value[15:0], model.rings[node][c].write_index));
      reg_read(node, ctx_offset(c, "CW_CTX_RING_STATUS"), value);
      if (least > 0 && !value[0] && !model.rings[node][c].status_cleared)
        tb_error($sformatf("node %0d ctx %0d RING_STATUS overflow clear after %0d drops", node, c,
                           least));
      if (!model.rings[node][c].full_seen && value[0])
        tb_error($sformatf("node %0d ctx %0d RING_STATUS overflow set, the ring was never full",
                           node, c));
      if (value[1] != model.rings[node][c].write_error)
        tb_error($sformatf("node %0d ctx %0d RING_STATUS write error %0d, expected %0d", node, c,
                           value[1], model.rings[node][c].write_error));
    end
    reg_read(node, reg_offset("CW_REG_CNT_OVERFLOW"), value);
    if (value < least_total || value > most_total)
      tb_error($sformatf("node %0d CNT_OVERFLOW = %0d, expected %0d to %0d", node, value,
                         least_total, most_total));
    $display("[%0d] node %0d rings checked: %0d entries, %0d dropped, %0d MSIs in total", cycle,
             node, model.entry_total[node], value, model.msi_total);
  endtask

  task automatic reg_expect(int node, string name, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(node, reg_offset(name), data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("node %0d %s = %h, expected %h (mask %h)", node, name, data, expected,
                         mask));
  endtask

  // Configure a context on one node
  task automatic setup_ctx(int node, int ctx, bit enable, bit priv, logic [7:0] inc);
    logic [31:0] value;
    value = (enable ? reg_offset("CW_CTX_CTRL_ENABLE") : 0) |
        (priv ? reg_offset("CW_CTX_CTRL_PRIV") : 0) |
        (32'(inc) << reg_offset("CW_CTX_CTRL_INC_SHIFT"));
    reg_write(node, ctx_offset(ctx, "CW_CTX_CTRL"), value);
    model.set_ctx(node, ctx, enable, priv, inc);
    if (enable && !model.rings[node][ctx].configured) setup_ring(node, ctx);
  endtask

  task automatic set_global_enable(int node, bit enable);
    reg_write(node, reg_offset("CW_REG_CTRL"), enable ? reg_offset("CW_CTRL_ENABLE") : 0);
    model.set_enable(node, enable);
  endtask

  // Bring one node up with privileged contexts 0 to contexts-1
  task automatic setup_node(int node, int contexts = 16, int inc_base = 1);
    $display("[%0d] setup node %0d with %0d contexts", cycle, node, contexts);
    reg_expect(node, "CW_REG_ID", reg_offset("CW_REG_ID_VALUE"));
    reg_expect(node, "CW_REG_VERSION", reg_offset("CW_REG_VERSION_VALUE"));
    reg_write(node, reg_offset("CW_REG_NODE_ID"), model.node_numbers[node]);
    reg_expect(node, "CW_REG_NODE_ID", model.node_numbers[node], 32'hfff);
    set_global_enable(node, 1);
    set_msi_addr(node);
    for (int c = 0; c < contexts; c++) setup_ctx(node, c, 1, 1, 8'(inc_base + c));
  endtask

  // Reset one node, its memory model and its switch port
  task automatic reset_node(int node, int cycles = 8);
    $display("[%0d] reset node %0d", cycle, node);
    rst_n[node] = 1'b0;
    model.node_reset(node);
    tick(cycles);
    rst_n[node] = 1'b1;
  endtask

  task automatic reset_all(int cycles = 8);
    rst_n = '0;
    for (int n = 0; n < NODES; n++) model.node_reset(n);
    tick(cycles);
    rst_n = '1;
    tick(1);
  endtask

  // Give both nodes their node numbers, in the switch and the model. The nodes take them when
  // setup_node writes NODE_ID.
  function automatic void set_node_numbers(int first, int second);
    model.node_numbers = '{first, second};
    u_switch.node_numbers = '{first, second};
  endfunction

  // Tests name the destination of a doorbell by its testbench node, 0 or 1, so put that node's
  // number in the address. Any other value is a node number already.
  function automatic logic [47:0] db_route(logic [47:0] addr);
    int index = int'(addr[CW_DB_DST_NODE_LSB+:CW_NODE_W]);
    if (index < NODES) addr[CW_DB_DST_NODE_LSB+:CW_NODE_W] = CW_NODE_W'(model.node_numbers[index]);
    return addr;
  endfunction

  // Queue a doorbell, predicting its response from the model
  function automatic void db_store(int node, logic [47:0] addr, logic [127:0] data,
                                   db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0,
                                   bit wlast = 1);
    db_push(node, db_route(addr), data, mode, lead, gap, wlast);
  endfunction

  // Queue a doorbell with the address as given
  function automatic void db_push(int node, logic [47:0] addr, logic [127:0] data,
                                  db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0,
                                  bit wlast = 1);
    logic [1:0] resp = model.doorbell(node, addr, 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, CW_DB_WSTRB,
                                      data, wlast);
    if (node == 0) g_node[0].u_db.push(addr, data, resp, mode, lead, gap, wlast);
    else g_node[1].u_db.push(addr, data, resp, mode, lead, gap, wlast);
  endfunction

  function automatic void db_raw(int node, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                 logic [1:0] burst, logic [31:0] strb, logic [127:0] data);
    logic [1:0] resp;
    addr = db_route(addr);
    resp = model.doorbell(node, addr, len, size, burst, strb, data);
    if (node == 0) g_node[0].u_db.push_raw(addr, len, size, burst, strb, {128'h0, data}, resp);
    else g_node[1].u_db.push_raw(addr, len, size, burst, strb, {128'h0, data}, resp);
  endfunction

  // Draw a 64-bit value, high word first
  function automatic logic [63:0] random_word();
    logic [31:0] high = $urandom;
    logic [31:0] low = $urandom;
    return {high, low};
  endfunction

  // Draw a 256-bit beat, low word first
  function automatic logic [255:0] random_beat();
    logic [255:0] beat;
    for (int k = 0; k < 8; k++) beat[k*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic void put(int src_node, int dst_node, int src_ctx, int dst_ctx,
                              longint unsigned src, longint unsigned dst, int len,
                              db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_PUT), put_data(src, dst, len),
             mode, lead, gap);
  endfunction

  function automatic void imm_put(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                  logic [63:0] value, longint unsigned dst, int len,
                                  db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_IMM_PUT),
             imm_data(value, dst, len), mode, lead, gap);
  endfunction

  function automatic bit drivers_idle();
    return g_node[0].u_db.idle() && g_node[1].u_db.idle();
  endfunction

  // Memory model settings on both nodes
  function automatic void mem_timing(int read_min, int read_max, int write_min, int write_max,
                                     int gap_percent, bit out_of_order = 1);
    g_node[0].u_mem.read_latency_min = read_min;
    g_node[0].u_mem.read_latency_max = read_max;
    g_node[0].u_mem.write_latency_min = write_min;
    g_node[0].u_mem.write_latency_max = write_max;
    g_node[0].u_mem.gap_percent = gap_percent;
    g_node[0].u_mem.out_of_order = out_of_order;
    g_node[1].u_mem.read_latency_min = read_min;
    g_node[1].u_mem.read_latency_max = read_max;
    g_node[1].u_mem.write_latency_min = write_min;
    g_node[1].u_mem.write_latency_max = write_max;
    g_node[1].u_mem.gap_percent = gap_percent;
    g_node[1].u_mem.out_of_order = out_of_order;
  endfunction

  function automatic void read_error_range(int node, longint unsigned lo, longint unsigned hi);
    model.read_error_lo[node].push_back(lo);
    model.read_error_hi[node].push_back(hi);
    if (node == 0) begin
      g_node[0].u_mem.read_error_lo.push_back(lo);
      g_node[0].u_mem.read_error_hi.push_back(hi);
    end else begin
      g_node[1].u_mem.read_error_lo.push_back(lo);
      g_node[1].u_mem.read_error_hi.push_back(hi);
    end
  endfunction

  function automatic void write_error_range(int node, longint unsigned lo, longint unsigned hi);
    model.write_error_lo[node].push_back(lo);
    model.write_error_hi[node].push_back(hi);
    if (node == 0) begin
      g_node[0].u_mem.write_error_lo.push_back(lo);
      g_node[0].u_mem.write_error_hi.push_back(hi);
    end else begin
      g_node[1].u_mem.write_error_lo.push_back(lo);
      g_node[1].u_mem.write_error_hi.push_back(hi);
    end
  endfunction

  function automatic void switch_delays(int forward_max, int credit_max);
    u_switch.forward_delay_max = forward_max;
    u_switch.credit_delay_max = credit_max;
  endfunction

  // Random memory latencies and gaps
  function automatic void random_mem_timing();
    int read_max = 20 + $urandom_range(60);
    int write_max = 10 + $urandom_range(40);
    int gap_percent = 10 + $urandom_range(20);
    mem_timing(4, read_max, 2, write_max, gap_percent);
  endfunction

  // Random switch delays up to the given limits
  function automatic void random_switch_delays(int forward_limit, int credit_limit);
    int forward_max = $urandom_range(forward_limit);
    int credit_max = $urandom_range(credit_limit);
    switch_delays(forward_max, credit_max);
  endfunction

  // Wait until every doorbell is answered and every packet and reply seen
  task automatic wait_done(int timeout = 200000, int drain = 200);
    longint start = cycle;
    while (!(drivers_idle() && model.pending() == 0 && u_switch.idle())) begin
      tick(16);
      if (cycle - start > timeout) begin
        tb_error($sformatf("traffic did not finish within %0d cycles (%0d items owed)", timeout,
                           model.pending()));
        model.report_pending();
        break;
      end
    end
    tick(drain);
  endtask

  // Compare the error counters and first-error capture with the model
  task automatic check_counters(int node);
    logic [31:0] info;
    logic [31:0] peer;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] reject;
    bit matched = 0;
    int certain = 0;
    counts_t expected = model.counts[node];
    $display("[%0d] node %0d counters: ack %0d nack_rx %0d local %0d nack_tx %0d reject %0d stale %0d late %0d",
             cycle, node, expected.ack_rx, expected.nack_rx, expected.local_err, expected.nack_tx,
             expected.db_reject, expected.stale_drop, expected.late_drop);
    reg_expect(node, "CW_REG_CNT_ACK_RX", expected.ack_rx);
    reg_expect(node, "CW_REG_CNT_NACK_RX", expected.nack_rx);
    reg_expect(node, "CW_REG_CNT_LOCAL_ERR", expected.local_err);
    reg_expect(node, "CW_REG_CNT_NACK_TX", expected.nack_tx);
    reg_expect(node, "CW_REG_CNT_ABORT_RX", expected.abort_rx);
    reg_expect(node, "CW_REG_CNT_NTF_ERR", expected.ntf_err);
    if (expected.late_drop_slack == 0 && expected.drop_either == 0) begin
      reg_expect(node, "CW_REG_CNT_STALE_DROP", expected.stale_drop);
      reg_expect(node, "CW_REG_CNT_LATE_DROP", expected.late_drop);
    end else begin
      logic [31:0] late;
      logic [31:0] stale;
      longint least = expected.late_drop + expected.stale_drop + expected.drop_either;
      reg_read(node, reg_offset("CW_REG_CNT_LATE_DROP"), late);
      reg_read(node, reg_offset("CW_REG_CNT_STALE_DROP"), stale);
      $display("[%0d] node %0d drops: late %0d, stale %0d, %0d more in either", cycle, node,
               expected.late_drop, expected.stale_drop, expected.drop_either);

      // Check each counter's share, then the sum of both
      if (late < expected.late_drop ||
          late > expected.late_drop + expected.drop_either + expected.late_drop_slack)
        tb_error($sformatf("node %0d CNT_LATE_DROP = %0d, expected %0d to %0d", node, late,
                           expected.late_drop,
                           expected.late_drop + expected.drop_either + expected.late_drop_slack));
      if (stale < expected.stale_drop || stale > expected.stale_drop + expected.drop_either)
        tb_error($sformatf("node %0d CNT_STALE_DROP = %0d, expected %0d to %0d", node, stale,
                           expected.stale_drop, expected.stale_drop + expected.drop_either));
      if (late + stale < least || late + stale > least + expected.late_drop_slack)
        tb_error($sformatf("node %0d CNT_LATE_DROP + CNT_STALE_DROP = %0d, expected %0d to %0d",
                           node, late + stale, least, least + expected.late_drop_slack));
    end
    reg_read(node, reg_offset("CW_REG_CNT_DB_REJECT"), reject);
    if (reject != expected.db_reject)
      tb_error($sformatf("node %0d CNT_DB_REJECT = %0d, expected %0d", node, reject,
                         expected.db_reject));

    // Check the first error against every error that no other one certainly preceded. Errors
    // closer together than the pins can order all stay candidates.
    reg_read(node, reg_offset("CW_REG_ERR_INFO"), info);
    reg_read(node, reg_offset("CW_REG_ERR_NODE"), peer);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_LO"), addr_lo);
    reg_read(node, reg_offset("CW_REG_ERR_ADDR_HI"), addr_hi);
    foreach (model.error_events[node][i]) certain += model.after_clear(node, i);
    if (model.error_events[node].size() == 0) begin
      if (info[31]) tb_error($sformatf("node %0d ERR_INFO %h valid with no error", node, info));
    end else if (!info[31]) begin
      if (certain > 0)
        tb_error($sformatf("node %0d ERR_INFO %h not valid after %0d errors", node, info,
                           certain));
    end else begin
      longint unsigned addr = {addr_hi[15:0], addr_lo};
      error_event_t candidates[$];
      foreach (model.error_events[node][i])
        if (!model.error_preceded(node, i)) candidates.push_back(model.error_events[node][i]);
      foreach (candidates[i])
        if (info[3:0] == candidates[i].code && info[11:4] == candidates[i].ctx &&
            info[14:12] == candidates[i].cmd && info[15] == candidates[i].remote &&
            peer[11:0] == candidates[i].peer && addr == candidates[i].addr)
          matched = 1;
      $display("[%0d] node %0d first error %s ctx %0d addr %h, %0d of %0d errors may be first", cycle,
               node, err_name(int'(info[3:0])), info[11:4], addr, candidates.size(),
               model.error_events[node].size());
      if (!matched) begin
        tb_error($sformatf("node %0d ERR_INFO %h NODE %h ADDR %h is none of the %0d errors that may be first",
                           node, info, peer, addr, candidates.size()));
        foreach (candidates[i])
          if (i < 8)
            $display("[%0d]   may be first: %s ctx %0d cmd %0d remote %0d peer %0d addr %h, cycles %0d to %0d",
                     cycle, err_name(candidates[i].code), candidates[i].ctx, candidates[i].cmd,
                     candidates[i].remote, candidates[i].peer, candidates[i].addr, candidates[i].earliest,
                     candidates[i].latest);
      end
    end
  endtask

  // Clear counters and the first-error capture
  task automatic clear_counters(int node);
    foreach (counter_names[i]) reg_write(node, reg_offset(counter_names[i]), 0);
    reg_write(node, reg_offset("CW_REG_ERR_INFO"), reg_offset("CW_ERR_INFO_VALID"));
    model.clear_counts(node);
  endtask

  string counter_names[] = '{
      "CW_REG_CNT_DB_REJECT",
      "CW_REG_CNT_LOCAL_ERR",
      "CW_REG_CNT_NACK_TX",
      "CW_REG_CNT_NACK_RX",
      "CW_REG_CNT_STALE_DROP",
      "CW_REG_CNT_LATE_DROP",
      "CW_REG_CNT_ABORT_RX",
      "CW_REG_CNT_OVERFLOW",
      "CW_REG_CNT_ACK_RX",
      "CW_REG_CNT_NTF_ERR"
  };

  // Compare host memory with the expected image
  function automatic void check_memory(int node);
    int bad;
    if (node == 0) bad = g_node[0].u_mem.check_image(model);
    else bad = g_node[1].u_mem.check_image(model);
    if (bad > 0) tb_error($sformatf("node %0d memory image has %0d wrong bytes", node, bad));
    else $display("[%0d] node %0d memory image matches", cycle, node);
  endfunction

  // Check the switch returned to full credit
  function automatic void check_credits();
    for (int n = 0; n < NODES; n++)
      for (int vc = 0; vc < 2; vc++)
        if (u_switch.out_credits[n][vc] != u_switch.ingress_depth(vc))
          tb_error($sformatf("node %0d VC %0d holds %0d of %0d ingress credits at the end", n, vc,
                             u_switch.out_credits[n][vc], u_switch.ingress_depth(vc)));
    for (int n = 0; n < NODES; n++)
      for (int vc = 0; vc < 2; vc++)
        if (egress_credits[n][vc] != (vc ? PARTNER_RSP_FLITS : PARTNER_REQ_FLITS))
          tb_error($sformatf("node %0d egress VC %0d has %0d credits back at the end", n, vc,
                             egress_credits[n][vc]));
  endfunction

  // Check every word that atomics touched against one serial order
  function automatic void check_atomic_words(int node);
    longint unsigned words[$];
    int errors_before = model.errors;
    model.atomic_words(node, words);
    foreach (words[i]) model.check_word(node, words[i], mem_word(node, words[i]));
    if (words.size() > 0)
      $display("[%0d] node %0d: %0d atomic words checked for one serial order, %0d failed", cycle,
               node, words.size(), model.errors - errors_before);
  endfunction

  // Run every end-of-test check
  task automatic final_checks(bit counters = 1);
    wait_done();
    check_credits();
    for (int n = 0; n < NODES; n++) begin
      check_memory(n);
      check_atomic_words(n);
      if (counters) check_counters(n);
      check_rings(n);
    end
    $display("[%0d] %0d ring entries checked, %0d open writes compared by strobed bytes (%0d with W after the AWVALID), %0d by address range",
             cycle, model.ntf_total, model.spans_checked - model.spans_unresolved,
             model.spans_late_w, model.spans_unresolved);
    if (model.td_answered_total > 0)
      $display("[%0d] teardown packet rule: %0d TD_CMD writes answered, %0d request packets of torn-down contexts after the B (%0d bounded by a payload read or a reused tag), %0d teardowns showed a later tag",
               cycle, model.td_answered_total, model.td_packets_after, model.td_packets_bounded,
               model.td_late_total);
  endtask

  // Gets and atomics
  function automatic void get(int src_node, int dst_node, int src_ctx, int dst_ctx,
                              longint unsigned remote, longint unsigned local_addr, int len,
                              int ntf = 1 << CW_NTF_EN_CMP, db_mode_e mode = DB_TOGETHER,
                              int lead = 0, int gap = 0, bit irq = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_GET, 1, 0, irq, ntf),
             get_data(remote, local_addr, len), mode, lead, gap);
  endfunction

  function automatic void atomic(int src_node, int dst_node, int src_ctx, int dst_ctx, int cmd,
                                 logic [63:0] operand, longint unsigned target,
                                 db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0,
                                 bit irq = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, cmd, 1, 0, irq),
             amo_data(operand, target), mode, lead, gap);
  endfunction

  function automatic void cas(int src_node, int dst_node, int src_ctx, int dst_ctx,
                              logic [31:0] compare, logic [31:0] swap, longint unsigned target,
                              db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_CAS),
             cas_data(compare, swap, target), mode, lead, gap);
  endfunction

  task automatic set_timeout(int node, int units);
    reg_write(node, reg_offset("CW_REG_TIMEOUT"), units);
    reg_expect(node, "CW_REG_TIMEOUT", units, 32'hffff);
  endtask

  function automatic logic [63:0] init_word(int node, longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = init_byte(node, addr + i);
    return value;
  endfunction

  task automatic finish_test();
    int errors = total_errors();
    $display("[%0d] %0d commands accepted, %0d packets checked", cycle, model.accepted_total,
             model.packets_total);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  endtask

  // Start both nodes from reset
  task automatic bring_up(int contexts = 16);
    reset_all();
    for (int n = 0; n < NODES; n++) setup_node(n, contexts);
  endtask

  // Sends and receive rings

  // Queue a send doorbell, one 64-byte store of two beats
  function automatic void send(int src_node, int dst_node, int src_ctx, int dst_ctx,
                               logic [511:0] msg, bit irq = 0, bit req_ntf = 0,
                               db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    logic [47:0] addr = db_route(db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_SEND, 0, 0, irq,
                                         req_ntf ? (1 << CW_NTF_EN_REQ) : 0));
    send_push(src_node, addr, CW_DB_SEND_AWLEN, CW_AXI_SIZE_32B, CW_AXI_BURST_INCR,
              CW_DB_SEND_WSTRB, CW_DB_SEND_WSTRB, 0, 1, msg, mode, lead, gap);
  endfunction

  // Queue a doorbell of any shape. Beat 0 takes strb0 and last0, every later beat strb1, and
  // the final beat last1, so a single-beat doorbell takes last1.
  function automatic void send_raw(int node, logic [47:0] addr, logic [7:0] len,
                                   logic [2:0] size, logic [1:0] burst, logic [31:0] strb0,
                                   logic [31:0] strb1, bit last0, bit last1, logic [511:0] msg);
    send_push(node, db_route(addr), len, size, burst, strb0, strb1, last0, last1, msg,
              DB_AW_FIRST, 0, 0);
  endfunction

  function automatic void send_push(int node, logic [47:0] addr, logic [7:0] len,
                                    logic [2:0] size, logic [1:0] burst, logic [31:0] strb0,
                                    logic [31:0] strb1, bit last0, bit last1, logic [511:0] msg,
                                    db_mode_e mode, int lead, int gap);
    logic [1:0] resp = model.send_doorbell(node, addr, len, size, burst, strb0, strb1, last0,
                                           last1, msg);
    if (node == 0)
      g_node[0].u_db.push_beats(addr, len, size, burst, strb0, strb1, last0, last1, msg[255:0],
                                msg[511:256], resp, mode, lead, gap);
    else
      g_node[1].u_db.push_beats(addr, len, size, burst, strb0, strb1, last0, last1, msg[255:0],
                                msg[511:256], resp, mode, lead, gap);
  endfunction

  function automatic logic [511:0] random_message();
    logic [511:0] msg;
    for (int k = 0; k < 16; k++) msg[k*32+:32] = $urandom;
    return msg;
  endfunction

  function automatic longint unsigned recv_slot_addr(int node, int ctx, int index);
    return model.recv_slot(node, ctx, index);
  endfunction

  // Write one base or size register of a receive ring
  task automatic recv_field(int node, int ctx, string name, int index, logic [31:0] value);
    reg_write(node, ctx_offset(ctx, name), value);
    model.recv_field_write(node, ctx, index, value);
  endtask

  // Move a receive ring, which takes effect only while it is disabled and drained
  task automatic recv_move(int node, int ctx, longint unsigned base, int log_size);
    recv_field(node, ctx, "CW_CTX_RECV_BASE_LO", CW_RCVOP_BASE_LO, base[31:0]);
    recv_field(node, ctx, "CW_CTX_RECV_BASE_HI", CW_RCVOP_BASE_HI, 32'(base[47:32]));
    recv_field(node, ctx, "CW_CTX_RECV_SIZE", CW_RCVOP_SIZE, log_size);
  endtask

  task automatic recv_enable(int node, int ctx, bit enable);
    model.recv[node][ctx].configured = 1;
    model.recv_ctrl_begin(node, ctx, enable);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RECV_CTRL"), enable ? reg_offset("CW_RECV_CTRL_ENABLE") : 0);
    model.recv_ctrl_end(node, ctx);
  endtask

  // Place a context's receive ring in its own region and enable it
  task automatic setup_recv(int node, int ctx, int log_size, bit enable = 1);
    recv_move(node, ctx, RECV_REGION + RECV_STRIDE * ctx, log_size);
    recv_enable(node, ctx, enable);
  endtask

  // Return slots by advancing the software read index
  task automatic recv_read_write(int node, int ctx, int value);
    model.recv_read_begin(node, ctx, value);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RECV_READ"), value & 16'hffff);
    model.recv_read_end(node, ctx);
  endtask

  // Clear the refused flag of a receive ring
  task automatic recv_clear_refused(int node, int ctx);
    reg_write(node, ctx_offset(ctx, "CW_CTX_RECV_STATUS"), reg_offset("CW_RECV_STATUS_REFUSED"));
    model.recv[node][ctx].refused = 0;
  endtask

  // Compare the receive rings, CNT_RECV_FULL and every slot written since the last check
  task automatic check_recv(int node);
    logic [31:0] value;
    int slots = 0;
    int bad = 0;
    int latest[longint unsigned];
    for (int c = 0; c < CW_NUM_CTX; c++) begin
      if (!model.recv[node][c].configured) continue;
      reg_read(node, ctx_offset(c, "CW_CTX_RECV_WRITE"), value);
      if (value[15:0] != 16'(model.recv[node][c].write_index))
        tb_error($sformatf("node %0d ctx %0d RECV_WRITE = %0d, expected %0d", node, c, value[15:0],
                           model.recv[node][c].write_index));
      reg_read(node, ctx_offset(c, "CW_CTX_RECV_READ"), value);
      if (value[15:0] != 16'(model.recv[node][c].read_index))
        tb_error($sformatf("node %0d ctx %0d RECV_READ = %0d, expected %0d", node, c, value[15:0],
                           model.recv[node][c].read_index));
      reg_read(node, ctx_offset(c, "CW_CTX_RECV_STATUS"), value);
      if (value[0] != model.recv[node][c].refused || value[1] != (model.recv[node][c].count == 0) ||
          value[31:16] != 16'(model.recv[node][c].count))
        tb_error($sformatf("node %0d ctx %0d RECV_STATUS = %h, expected refused %0d drained %0d count %0d",
                           node, c, value, model.recv[node][c].refused,
                           model.recv[node][c].count == 0, model.recv[node][c].count));
    end
    reg_read(node, reg_offset("CW_REG_CNT_RECV_FULL"), value);
    if (value != model.recv_full_total[node])
      tb_error($sformatf("node %0d CNT_RECV_FULL = %0d, expected %0d", node, value,
                         model.recv_full_total[node]));

    // Check the newest send of every slot, message and record
    foreach (model.recv_unchecked[node][i]) begin
      int id = model.recv_unchecked[node][i];
      if (!model.commands[id].uncertain) latest[model.commands[id].dst_phys] = id;
    end
    foreach (latest[slot]) begin
      int id = latest[slot];
      logic [127:0] record;
      slots++;
      for (int b = 0; b < 16; b++) record[b*8+:8] = mem_byte(node, slot + CW_RECV_REC_OFS + b);
      if (!model.record_fits(id, record)) begin
        bad++;
        tb_error($sformatf("node %0d slot %h record %h, expected %h for send %0d", node, slot,
                           record, model.record_value(id), id));
      end
      if (model.commands[id].record_err) continue;
      for (int b = 0; b < CW_SEND_BYTES; b++)
        if (mem_byte(node, slot + b) != model.commands[id].msg[b*8+:8]) begin
          bad++;
          tb_error($sformatf("node %0d slot %h byte %0d is %h, expected %h for send %0d", node,
                             slot, b, mem_byte(node, slot + b), model.commands[id].msg[b*8+:8],
                             id));
          break;
        end
    end
    model.recv_unchecked[node].delete();
    $display("[%0d] node %0d receive rings checked: %0d slots, %0d wrong, %0d refused for a full ring",
             cycle, node, slots, bad, model.recv_full_total[node]);
  endtask
