// Send error, teardown and reset tests

  localparam int FAULT_RINGS = 16;
  localparam int FAULT_ONE_SLOT_CTX = 15;

  // Receive rings followed by the tests, and records seen landing in them
  longint unsigned fault_ring_lo[NODES][FAULT_RINGS];
  longint unsigned fault_ring_hi[NODES][FAULT_RINGS];
  int fault_ring_log[NODES][FAULT_RINGS];
  bit fault_ring_on[NODES][FAULT_RINGS];
  int fault_landed[NODES][FAULT_RINGS];
  int fault_read[NODES][FAULT_RINGS];
  int fault_bad_records = 0;

  // Notification writes without their B, and MSIs issued while one was open
  bit fault_watch_msi = 0;
  int fault_ntf_open[NODES] = '{0, 0};
  int fault_msi_early[NODES] = '{0, 0};
  int fault_msi_issued[NODES] = '{0, 0};

  // Destination whose next send header into the one-slot ring stops its source in the switch
  int fault_cut_arm = -1;
  longint fault_cut_cycle = -1;

  // Count records landing in followed rings
  function automatic void fault_log_beat(int node, logic [47:0] addr, logic [6:0] id,
                                         bit failed);
    if (id[6:4] != 3'(CW_WR_CLIENT_NTF) || addr[6:0] != 7'(CW_RECV_REC_OFS) || failed) return;
    for (int c = 0; c < FAULT_RINGS; c++)
      if (addr >= fault_ring_lo[node][c] && addr < fault_ring_hi[node][c]) fault_landed[node][c]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n[0] && g_node[0].log_valid)
      fault_log_beat(0, g_node[0].log_addr, g_node[0].log_id, g_node[0].log_error);
    if (rst_n[1] && g_node[1].log_valid)
      fault_log_beat(1, g_node[1].log_addr, g_node[1].log_id, g_node[1].log_error);
  end

  function automatic logic [47:0] fault_aw_addr(int node);
    return (node == 0) ? g_node[0].axi_awaddr : g_node[1].axi_awaddr;
  endfunction

  // Order each MSI after the B of every notification write before it
  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n] || !fault_watch_msi) begin
        fault_ntf_open[n] = 0;
      end else begin
        if (g_node_bvalid(n) && g_node_bid(n) >> 4 == CW_WR_CLIENT_NTF) fault_ntf_open[n]--;
        if (host_awvalid[n] && host_awready[n] && host_awid_client[n] == 3'(CW_WR_CLIENT_NTF)) begin
          if (fault_aw_addr(n) == model.msi_addr[n]) begin
            fault_msi_issued[n]++;
            if (fault_ntf_open[n] != 0) fault_msi_early[n]++;
          end
          fault_ntf_open[n]++;
        end
      end
    end
  end

  function automatic bit fault_one_slot_head(int node);
    return in_valid[node] && in_head[node] && in_vc[node] == CW_VC_REQ &&
        in_data[node][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_SEND &&
        int'(in_data[node][CW_HDR_DST_CTX_LSB+:CW_CTX_W]) == FAULT_ONE_SLOT_CTX;
  endfunction

  // Stop the source of a send header into the one-slot ring before its payload flit
  always @(negedge clk) begin
    if (fault_cut_arm >= 0 && fault_one_slot_head(fault_cut_arm)) begin
      u_switch.hold[1-fault_cut_arm] = 1;
      fault_cut_cycle = cycle;
      fault_cut_arm = -1;
    end
  end

  task automatic fault_recv_expect(int node, int ctx, string name, logic [31:0] expected,
                                   logic [31:0] mask, string what);
    logic [31:0] value;
    reg_read(node, ctx_offset(ctx, name), value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf("node %0d ctx %0d %s = %h, expected %h (mask %h)", node, ctx, what, value,
                         expected, mask));
  endtask

  // Check a ring has every allocated slot's record answered
  task automatic fault_expect_drained(int node, int ctx);
    fault_recv_expect(node, ctx, "CW_CTX_RECV_STATUS", reg_offset("CW_RECV_STATUS_DRAINED"),
                      32'hffff_0002,
                      "RECV_STATUS drained and count");
  endtask

  // Set up a receive ring and follow its records
  task automatic fault_ring(int node, int ctx, int log_size, bit enable = 1);
    setup_recv(node, ctx, log_size, enable);
    fault_follow(node, ctx, log_size, enable);
  endtask

  function automatic void fault_follow(int node, int ctx, int log_size, bit enable);
    fault_ring_lo[node][ctx] = recv_slot_addr(node, ctx, 0);
    fault_ring_hi[node][ctx] = fault_ring_lo[node][ctx] +
        (longint'(1) << (CW_RECV_SLOT_LOG2 + log_size));
    fault_ring_log[node][ctx] = log_size;
    fault_ring_on[node][ctx] = enable;
    fault_landed[node][ctx] = 0;
    fault_read[node][ctx] = 0;
  endfunction

  function automatic void fault_forget_rings(int node);
    for (int c = 0; c < FAULT_RINGS; c++) begin
      fault_ring_lo[node][c] = 0;
      fault_ring_hi[node][c] = 0;
      fault_ring_on[node][c] = 0;
    end
  endfunction

  // Record of the slot allocated at a running write index
  function automatic logic [127:0] fault_record(int node, int ctx, int index, int log_size);
    logic [127:0] record;
    longint unsigned addr = recv_slot_addr(node, ctx, index & ((1 << log_size) - 1)) +
        CW_RECV_REC_OFS;
    for (int b = 0; b < CW_NE_BYTES; b++) record[b*8+:8] = mem_byte(node, addr + b);
    return record;
  endfunction

  // Record a send must leave, code 0 for a delivered message
  function automatic logic [127:0] fault_expected_record(int index, int log_size, int code,
                                                         logic [63:0] data, int src_node,
                                                         int src_ctx);
    logic [127:0] record = '0;
    logic [15:0] running = 16'(index);
    record[CW_NE_DATA_LSB+:64] = (code == 0) ? data : 64'h0;
    record[CW_NE_AUX_LSB+:CW_AUX_W] = CW_AUX_W'(code);
    record[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = CW_NODE_W'(model.node_numbers[src_node]);
    record[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = CW_CTX_W'(src_ctx);
    record[CW_NE_CMD_LSB+:CW_CMD_W] = CW_CMD_SEND;
    record[CW_NE_KIND_LSB+:CW_NE_KIND_W] = (code == 0) ? CW_NE_KIND_CMP : CW_NE_KIND_ERR;
    record[CW_NE_LEN_LSB+:CW_LEN_W] = CW_LEN_W'(CW_SEND_BYTES);
    record[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] = running & 16'((1 << log_size) - 1);
    record[CW_NE_PHASE_BIT] = !running[log_size];
    return record;
  endfunction

  function automatic void fault_check_record(int node, int ctx, int index, int log_size, int code,
                                             logic [63:0] data, int src_node, int src_ctx,
                                             string what);
    logic [127:0] seen = fault_record(node, ctx, index, log_size);
    logic [127:0] expected = fault_expected_record(index, log_size, code, data, src_node, src_ctx);
    if (seen !== expected)
      tb_error($sformatf("%s: node %0d ctx %0d record at index %0d is %h, expected %h", what,
                         node, ctx, index, seen, expected));
    else
      $display("[%0d] %s: node %0d ctx %0d index %0d record %s as expected", cycle, what, node,
               ctx, index, code == 0 ? "completer" : err_name(code));
  endfunction

  function automatic void fault_check_message(int node, int ctx, int index, int log_size,
                                              logic [511:0] message, string what);
    int wrong = 0;
    longint unsigned addr = recv_slot_addr(node, ctx, index & ((1 << log_size) - 1));
    for (int b = 0; b < CW_SEND_BYTES; b++)
      if (mem_byte(node, addr + b) != message[b*8+:8]) wrong++;
    if (wrong > 0)
      tb_error($sformatf("%s: node %0d ctx %0d slot of index %0d has %0d wrong message bytes", what,
                         node, ctx, index, wrong));
  endfunction

  // Outcome of a send at its origin: 0 for an ACK, an error code, or -1 unless it ended once
  function automatic int fault_outcome(int id);
    if (model.commands[id].ntf_seen == 1 && model.commands[id].failed)
      return model.commands[id].ntf_err;
    if (model.commands[id].ntf_seen == 0 && model.commands[id].ack_seen) return 0;
    return -1;
  endfunction

  function automatic void fault_expect_ends(int ids[$], int code, string what);
    int wrong = 0;
    foreach (ids[i]) begin
      int seen = fault_outcome(ids[i]);
      if (seen != code) begin
        if (wrong < 5)
          tb_error($sformatf("%s: send %0d ended %s (%0d error entries, ACK %0d), expected %s",
                             what, ids[i], seen < 0 ? "not once" : seen == 0 ? "ACK" :
                             err_name(seen), model.commands[ids[i]].ntf_seen,
                             model.commands[ids[i]].ack_seen, code == 0 ? "ACK" : err_name(code)));
        wrong++;
      end
    end
    $display("[%0d] %s: %0d sends checked, %0d wrong", cycle, what, ids.size(), wrong);
  endfunction

  // Data fields of the error entries with one code in a context's notification ring
  function automatic void fault_error_data(int node, int ctx, int code, ref logic [63:0] found[$]);
    found.delete();
    for (int i = 0; i < model.rings[node][ctx].write_index; i++) begin
      logic [127:0] entry = ring_slot(node, ctx, i);
      if (entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_ERR &&
          int'(entry[CW_NE_AUX_LSB+:CW_AUX_W]) == code &&
          entry[CW_NE_CMD_LSB+:CW_CMD_W] == CW_CMD_SEND)
        found.push_back(entry[CW_NE_DATA_LSB+:64]);
    end
  endfunction

  // Match the error entries of a context one to one with the first bytes of the sends' messages
  function automatic void fault_expect_error_data(int node, int ctx, int code, int ids[$],
                                                  string what);
    logic [63:0] found[$];
    int missing = 0;
    fault_error_data(node, ctx, code, found);
    foreach (ids[i]) begin
      logic [63:0] want = model.commands[ids[i]].msg[63:0];
      int hit = -1;
      foreach (found[k])
        if (hit < 0 && found[k] == want) hit = k;
      if (hit < 0) missing++;
      else found.delete(hit);
    end
    if (missing > 0 || found.size() > 0)
      tb_error($sformatf("%s: %0d sends without their %s entry data, %0d entries left over", what,
                         missing, err_name(code), found.size()));
    else
      $display("[%0d] %s: %0d %s entries carry message bytes 0 to 7", cycle, what, ids.size(),
               err_name(code));
  endfunction

  // Wait until a list of sends has ended at the origin
  task automatic fault_wait_ends(int ids[$], int timeout = 20000);
    longint start = cycle;
    int open_count;
    do begin
      open_count = 0;
      foreach (ids[i]) if (fault_outcome(ids[i]) < 0) open_count++;
      if (open_count > 0) tick(8);
    end while (open_count > 0 && cycle - start < timeout);
    if (open_count > 0)
      tb_error($sformatf("%0d of %0d sends not ended within %0d cycles", open_count, ids.size(),
                         timeout));
  endtask

  // Consume records as software does, then return their slots
  task automatic fault_consume(int node, int ctx);
    int log_size = fault_ring_log[node][ctx];
    int index = fault_read[node][ctx];
    while (index < fault_landed[node][ctx]) begin
      logic [127:0] record = fault_record(node, ctx, index, log_size);
      logic [15:0] running = 16'(index);
      if (record[CW_NE_PHASE_BIT] != !running[log_size] ||
          record[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] != (running & 16'((1 << log_size) - 1)) ||
          record[CW_NE_CMD_LSB+:CW_CMD_W] != CW_CMD_SEND ||
          record[CW_NE_LEN_LSB+:CW_LEN_W] != CW_SEND_BYTES) begin
        if (fault_bad_records < 5)
          tb_error($sformatf("node %0d ctx %0d record at index %0d reads %h", node, ctx, index,
                             record));
        fault_bad_records++;
      end
      index++;
    end
    if (index != fault_read[node][ctx]) begin
      fault_read[node][ctx] = index;
      recv_read_write(node, ctx, index);
    end
  endtask

  // Random send between followed rings, below a destination context limit
  function automatic void fault_random_send(int src_node, int dst_node, int gap_max,
                                            int contexts = FAULT_RINGS);
    int src_ctx = $urandom_range(FAULT_RINGS - 1);
    int dst_ctx = $urandom_range(contexts - 1);
    int lead;
    db_mode_e mode = random_mode(lead);
    bit irq = $urandom_range(3) == 0;
    bit req_ntf = $urandom_range(3) == 0;
    send(src_node, dst_node, src_ctx, dst_ctx, random_message(), irq, req_ntf, mode, lead,
         $urandom_range(gap_max));
  endfunction

  // Message whose 16-byte quarters read as a put, an empty entry and an immediate put
  function automatic logic [511:0] fault_lookalike_message(int index);
    logic [511:0] message = random_message();
    message[127:0] = put_data(src_page(index), DST_BASE + 4096 * index, 64);
    message[255:128] = '0;
    message[383:256] = imm_data(64'h7777, DST_BASE + 8 * index, 8);
    return message;
  endfunction

  // A message write and a record write answered SLVERR at the destination
  task automatic test_send_write_errors();
    int ctx = 5;
    int src_ctx = 3;
    int log_size = 3;
    int id;
    int msis;
    int failed[$];
    int good[$];
    longint unsigned slot;
    longint unsigned record_addr;
    logic [511:0] message;
    mem_timing(4, 10, 4, 12, 0);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    setup_ring(1, ctx, 4, 4, 0);
    fault_ring(1, ctx, log_size);

    // Fail the message write of slot 0
    $display("[%0d] node 1 ctx %0d: message write of slot 0 answered SLVERR", cycle, ctx);
    slot = recv_slot_addr(1, ctx, 0);
    write_error_range(1, slot, slot + CW_SEND_BYTES);
    message = random_message();
    send(0, 1, src_ctx, ctx, message);
    id = last_command();
    failed.push_back(id);
    wait_done(20000, 100);
    pop_write_error(1);
    fault_expect_ends(failed, CW_ERR_WRITE, "message write error");
    fault_expect_error_data(0, src_ctx, CW_ERR_WRITE, failed, "origin error entry");
    fault_check_record(1, ctx, 0, log_size, CW_ERR_WRITE, 0, 0, src_ctx, "message write error");
    reg_expect(0, "CW_REG_CNT_NACK_RX", 1);
    reg_expect(1, "CW_REG_CNT_NACK_TX", 1);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 0);
    fault_expect_drained(1, ctx);
    fault_recv_expect(1, ctx, "CW_CTX_RECV_WRITE", 1, 32'hffff, "RECV_WRITE");

    // Deliver the next message into slot 1
    $display("[%0d] node 1 ctx %0d: a good send into slot 1", cycle, ctx);
    message = random_message();
    send(0, 1, src_ctx, ctx, message);
    good.push_back(last_command());
    wait_done(20000, 100);
    fault_expect_ends(good, 0, "good send after the message error");
    fault_check_record(1, ctx, 1, log_size, 0, message[63:0], 0, src_ctx, "good send");
    fault_check_message(1, ctx, 1, log_size, message, "good send");

    // Fail the record write of slot 2, interrupt bit clear
    $display("[%0d] node 1 ctx %0d: record write of slot 2 answered SLVERR", cycle, ctx);
    release_capture(1);
    record_addr = recv_slot_addr(1, ctx, 2) + CW_RECV_REC_OFS;
    write_error_range(1, record_addr, record_addr + CW_NE_BYTES);
    msis = model.rings[1][ctx].msi_seen;
    message = random_message();
    send(0, 1, src_ctx, ctx, message);
    good.push_back(last_command());
    wait_done(20000, 100);
    expect_msis(1, ctx, msis + 1, "failed record forces an MSI");
    pop_write_error(1);
    fault_expect_ends(good, 0, "send whose record write failed");
    fault_check_message(1, ctx, 2, log_size, message, "send whose record write failed");
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    expect_ring_status(1, ctx, reg_offset("CW_RING_STATUS_WRITE_ERR"));
    expect_ntf_capture(1, ctx, CW_CMD_SEND, record_addr);
    fault_expect_drained(1, ctx);
    fault_recv_expect(1, ctx, "CW_CTX_RECV_WRITE", 3, 32'hffff, "RECV_WRITE");

    // Clear the write error and return the three slots
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_STATUS"), reg_offset("CW_RING_STATUS_WRITE_ERR"));
    model.rings[1][ctx].write_error = 0;
    expect_ring_status(1, ctx, 0);
    release_capture(1);
    recv_read_write(1, ctx, 3);

    // Fill the ring past its wrap with a failing message in the second lap
    $display("[%0d] node 1 ctx %0d: 12 sends past the wrap, slot 1 failing in the second lap",
             cycle, ctx);
    slot = recv_slot_addr(1, ctx, 1);
    for (int i = 0; i < 12; i++) begin
      if (i == 6) write_error_range(1, slot, slot + CW_SEND_BYTES);
      message = random_message();
      send(0, 1, src_ctx + i % 2, ctx, message);
      wait_done(20000, 40);
      if (i == 6) begin
        pop_write_error(1);
        fault_check_record(1, ctx, 9, log_size, CW_ERR_WRITE, 0, 0, src_ctx, "second lap");
      end else begin
        fault_check_record(1, ctx, 3 + i, log_size, 0, message[63:0], 0, src_ctx + i % 2,
                           "second lap");
      end
      recv_read_write(1, ctx, 4 + i);
    end
    fault_expect_drained(1, ctx);
    reg_expect(1, "CW_REG_CNT_NTF_ERR", 1);
    check_recv(1);
  endtask

  // Records under count and holdoff moderation
  task automatic test_send_irq();
    int sent;
    int seen_before;
    longint start;
    longint unsigned slot;
    mem_timing(4, 10, 4, 20, 0);
    fault_watch_msi = 1;

    // Threshold 4 on node 1 ctx 5
    setup_ring(1, 5, 8, 4, 0);
    fault_ring(1, 5, 6);
    sent = 0;
    $display("[%0d] node 1 ctx 5 raises an MSI every 4 interrupting records", cycle);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 4; i++) begin
        send(0, 1, 5, 5, random_message(), 1);
        wait_done(20000, 60);
        send(0, 1, 6, 5, random_message(), 0);
        wait_done(20000, 60);
        sent += 2;
      end
      tick(200);
      if (model.rings[1][5].msi_seen != round + 1)
        tb_error($sformatf("round %0d: %0d MSIs, expected %0d", round, model.rings[1][5].msi_seen,
                           round + 1));
      recv_read_write(1, 5, sent);
    end

    // Count an error record and a completer entry with the records
    $display("[%0d] an error record and a completer entry count as well", cycle);
    seen_before = model.rings[1][5].msi_seen;
    slot = recv_slot_addr(1, 5, sent + 1);
    write_error_range(1, slot, slot + CW_SEND_BYTES);
    send(0, 1, 5, 5, random_message(), 1);
    wait_done(20000, 60);
    send(0, 1, 5, 5, random_message(), 1);
    wait_done(20000, 60);
    pop_write_error(1);
    fault_check_record(1, 5, sent + 1, 6, CW_ERR_WRITE, 0, 0, 5, "interrupting error record");
    imm_ntf(0, 1, 5, 5, random_word(), dst_page(1), 8, CMP_NTF, 1);
    wait_done(20000, 60);
    send(0, 1, 7, 5, random_message(), 1);
    wait_done(20000, 60);
    sent += 3;
    expect_msis(1, 5, seen_before + 1, "two records, an error record and an entry");

    // Nothing without the interrupt bit
    seen_before = model.msi_total;
    for (int i = 0; i < 10; i++) send(0, 1, 5, 5, random_message(), 0);
    wait_done(20000, 60);
    sent += 10;
    tick(300);
    if (model.msi_total != seen_before) tb_error("MSI for records without the interrupt bit");
    recv_read_write(1, 5, sent);

    // Holdoff of 512 cycles on node 1 ctx 4
    setup_ring(1, 4, 8, 0, 2);
    fault_ring(1, 4, 4);
    $display("[%0d] node 1 ctx 4 with a holdoff of 512 cycles", cycle);
    for (int round = 0; round < 3; round++) begin
      start = cycle;
      for (int i = 0; i < 3; i++) send(1 - round % 2, 1, 4, 4, random_message(), 1);
      wait_done(20000, 20);
      while (model.rings[1][4].msi_seen < round + 1 && cycle - start < 3000) tick(4);
      $display("[%0d] round %0d: MSI %0d cycles after the first doorbell", cycle, round,
               cycle - start);
      if (model.rings[1][4].msi_seen != round + 1)
        tb_error($sformatf("round %0d: %0d MSIs, expected %0d", round, model.rings[1][4].msi_seen,
                           round + 1));
      recv_read_write(1, 4, 3 * (round + 1));
      tick(1000);
    end

    // Threshold 3 and holdoff 1024 on node 1 ctx 3
    setup_ring(1, 3, 8, 3, 4);
    fault_ring(1, 3, 4);
    $display("[%0d] node 1 ctx 3 with threshold 3 and holdoff 1024 cycles", cycle);
    for (int i = 0; i < 3; i++) begin
      send(0, 1, 3, 3, random_message(), 1);
      wait_done(20000, 60);
    end
    tick(240);
    if (model.rings[1][3].msi_seen != 1) tb_error("no MSI at the count threshold");
    send(0, 1, 3, 3, random_message(), 1);
    wait_done(20000, 20);
    start = cycle;
    while (model.rings[1][3].msi_seen < 2 && cycle - start < 3000) tick(4);
    $display("[%0d] MSI by holdoff %0d cycles after the single record", cycle, cycle - start);
    if (model.rings[1][3].msi_seen != 2) tb_error("no MSI when the holdoff expired");
    tick(2000);

    // The origin context raises nothing for its sends
    if (model.rings[0][5].msi_seen != 0 || model.rings[0][3].msi_seen != 0)
      tb_error("MSI at the origin of the sends");
    fault_watch_msi = 0;
    $display("[%0d] %0d MSIs issued at node 1, %0d before an earlier notification write's B",
             cycle, fault_msi_issued[1], fault_msi_early[1]);
    if (fault_msi_issued[1] != model.rings[1][3].msi_seen + model.rings[1][4].msi_seen +
                               model.rings[1][5].msi_seen)
      tb_error($sformatf("%0d MSI writes seen at the pins, the model counted %0d",
                         fault_msi_issued[1], model.rings[1][3].msi_seen +
                         model.rings[1][4].msi_seen + model.rings[1][5].msi_seen));
    if (fault_msi_early[1] != 0)
      tb_error($sformatf("%0d MSIs issued before the B of an earlier record", fault_msi_early[1]));
    check_recv(1);
  endtask

  // Teardown of a receiving context with sends allocated, in flight and queued at the sender
  task automatic test_send_teardown_recv();
    int ctx = 9;
    int log_size = 5;
    int allocated[$];
    int held[$];
    int refused[$];
    int later[$];
    logic [31:0] value;
    longint done_cycle;
    longint last_reply = 0;
    mem_timing(4, 12, 2, 8, 0);
    fault_ring(1, ctx, log_size);

    // Hold the message writes into the ring
    g_node[1].u_mem.slow_write_lo = fault_ring_lo[1][ctx];
    g_node[1].u_mem.slow_write_hi = fault_ring_hi[1][ctx];
    g_node[1].u_mem.slow_write_latency = 1500;

    // Allocate six slots whose message writes wait
    $display("[%0d] six sends into node 1 ctx %0d, message writes held 1500 cycles", cycle, ctx);
    for (int i = 0; i < 6; i++) begin
      send(0, 1, 1 + i % 3, ctx, random_message());
      allocated.push_back(last_command());
    end
    foreach (allocated[i]) wait_sent(allocated[i]);
    tick(200);
    fault_recv_expect(1, ctx, "CW_CTX_RECV_WRITE", 6, 32'hffff, "RECV_WRITE with six allocated");
    fault_recv_expect(1, ctx, "CW_CTX_RECV_STATUS", 6 << 16, 32'hffff_0002,
                      "RECV_STATUS with six slots owed a record");

    // Sends that cannot reach node 1 before the teardown. The model is told first, so that it
    // predicts CTX_DISABLED for them. None can arrive before the TD_CMD write.
    $display("[%0d] 40 sends held in the switch and queued at node 0", cycle);
    u_switch.hold[0] = 1;
    model.teardown_begin(1, ctx);
    for (int i = 0; i < 40; i++) begin
      send(0, 1, 1 + i % 4, ctx, random_message(), i % 5 == 0, i % 7 == 0);
      held.push_back(last_command());
    end
    foreach (held[i])
      if (model.commands[held[i]].err != CW_ERR_CTX_DISABLED)
        tb_error($sformatf("send %0d not predicted CTX_DISABLED", held[i]));
    while (!drivers_idle()) tick(1);
    tick(200);
    $display("[%0d] %0d request flits in the switch", cycle, u_switch.queued_beats(0, 0) / 2);
    if (u_switch.queued_beats(0, 0) / 2 != PARTNER_REQ_FLITS)
      tb_error($sformatf("%0d request flits held, expected the %0d of node 0's credit",
                         u_switch.queued_beats(0, 0) / 2, PARTNER_REQ_FLITS));

    // Start the teardown, which waits for the six records
    $display("[%0d] teardown of node 1 ctx %0d", cycle, ctx);
    reg_write(1, reg_offset("CW_REG_TD_CMD"), ctx);
    tick(100);
    expect_td_busy(1, ctx);
    fault_recv_expect(1, ctx, "CW_CTX_RECV_CTRL", 0, 32'h1, "RECV_CTRL after the teardown start");
    u_switch.hold[0] = 0;
    wait_teardown(1, ctx, 30000, done_cycle);
    if (fault_landed[1][ctx] != allocated.size())
      tb_error($sformatf("teardown done with %0d of %0d records written", fault_landed[1][ctx],
                         allocated.size()));
    g_node[1].u_mem.slow_write_latency = 0;
    wait_done(40000, 200);

    // Check every send ended once and the ring kept its write index
    fault_expect_ends(allocated, 0, "allocated before the teardown");
    fault_expect_ends(held, CW_ERR_CTX_DISABLED, "held while the teardown started");
    foreach (allocated[i]) begin
      int id = allocated[i];
      fault_check_record(1, ctx, i, log_size, 0, model.commands[id].msg[63:0], 0,
                         model.commands[id].src_ctx, "allocated send");
      fault_check_message(1, ctx, i, log_size, model.commands[id].msg, "allocated send");
      if (model.commands[id].reply_cycle > last_reply) last_reply = model.commands[id].reply_cycle;
    end
    $display("[%0d] last ACK at %0d, teardown done at %0d", cycle, last_reply, done_cycle);
    if (done_cycle <= last_reply)
      tb_error("teardown done before the allocated sends were answered");
    fault_recv_expect(1, ctx, "CW_CTX_RECV_CTRL", 0, 32'h1, "RECV_CTRL after the teardown");
    fault_recv_expect(1, ctx, "CW_CTX_RECV_WRITE", 6, 32'hffff, "RECV_WRITE after the teardown");
    fault_expect_drained(1, ctx);

    // Enable the context again with its ring still disabled
    $display("[%0d] ctx %0d enabled again, receive ring still disabled", cycle, ctx);
    setup_ctx(1, ctx, 1, 1, model.ctx_inc[1][ctx] + 8'h1);
    for (int i = 0; i < 4; i++) begin
      send(0, 1, 2, ctx, random_message());
      refused.push_back(last_command());
    end
    wait_done(20000, 100);
    fault_expect_ends(refused, CW_ERR_RECV_DISABLED, "ring disabled by the teardown");
    fault_recv_expect(1, ctx, "CW_CTX_RECV_WRITE", 6, 32'hffff, "RECV_WRITE after refusals");

    // Return the six slots first, then enable the ring
    recv_read_write(1, ctx, 6);
    recv_enable(1, ctx, 1);
    for (int i = 0; i < 8; i++) begin
      send(0, 1, 3, ctx, random_message());
      later.push_back(last_command());
    end
    wait_done(20000, 100);
    fault_expect_ends(later, 0, "after the ring was enabled again");
    foreach (later[i])
      fault_check_record(1, ctx, 6 + i, log_size, 0, model.commands[later[i]].msg[63:0], 0, 3,
                         "after the ring was enabled again");
    reg_read(1, ctx_offset(ctx, "CW_CTX_RECV_WRITE"), value);
    $display("[%0d] node 1 ctx %0d write index %0d", cycle, ctx, value[15:0]);
    check_recv(1);
  endtask

  // Teardown of a sending context with sends in flight, queued and waiting for a tag
  task automatic test_send_teardown_send();
    int ctx = 6;
    int other = 8;
    int delivered[$];
    int switched[$];
    int queued[$];
    int bystanders[$];
    int busy[$];
    int waiting[$];
    int all_ids[$];
    int later[$];
    int sent;
    longint done_cycle;
    logic [31:0] value;
    mem_timing(4, 12, 2, 8, 0);
    set_timeout(0, 0);
    fault_ring(1, ctx, 9);
    fault_ring(1, other, 7);

    // Sends delivered and recorded, their ACKs held in the switch
    $display("[%0d] 10 sends from node 0 ctx %0d delivered, ACKs held", cycle, ctx);
    u_switch.hold[1] = 1;
    for (int i = 0; i < 10; i++) begin
      send(0, 1, ctx, ctx, random_message(), 0, i % 3 == 0);
      delivered.push_back(last_command());
    end
    foreach (delivered[i]) wait_sent(delivered[i]);
    tick(400);
    if (fault_landed[1][ctx] != delivered.size())
      tb_error($sformatf("%0d of %0d records written before the teardown", fault_landed[1][ctx],
                         delivered.size()));

    // Sends held in the switch, then sends queued behind the spent credit
    $display("[%0d] sends held in the switch and queued at node 0, other contexts mixed in", cycle);
    u_switch.hold[0] = 1;
    for (int i = 0; i < 32; i++) begin
      send(0, 1, ctx, ctx, random_message(), i % 4 == 0);
      switched.push_back(last_command());
    end
    for (int i = 0; i < 16; i++) begin
      send(0, 1, ctx, ctx, fault_lookalike_message(i), 0, i % 2);
      queued.push_back(last_command());
      if (i % 4 == 0) begin
        send(0, 1, other, other, fault_lookalike_message(100 + i));
        bystanders.push_back(last_command());
        put(0, 1, other, other, src_page(i), dst_page(1), 64);
      end
    end
    while (!drivers_idle()) tick(1);
    tick(300);
    foreach (delivered[i]) model.expect_aborted(delivered[i], 2);
    foreach (switched[i])
      if (model.commands[switched[i]].packet_seen) model.expect_aborted(switched[i], 2);

    // Release node 0's egress once the teardown has started, because the queue drains through
    // the requester. The teardown then ends without the held replies.
    start_teardown(0, ctx);
    tick(50);
    u_switch.hold[0] = 0;
    wait_teardown(0, ctx, 20000, done_cycle);
    all_ids = {delivered, switched, queued};
    fault_wait_ends(all_ids, 4000);
    fault_expect_ends(all_ids, CW_ERR_ABORTED, "sends of the torn-down context");

    // Deliver the held replies
    $display("[%0d] replies released", cycle);
    u_switch.hold[1] = 0;
    wait_done(40000, 300);
    fault_expect_ends(bystanders, 0, "sends of another context");
    fault_expect_error_data(0, ctx, CW_ERR_ABORTED, all_ids, "ABORTED entries");
    reg_read(1, ctx_offset(ctx, "CW_CTX_RECV_WRITE"), value);
    $display("[%0d] node 1 ctx %0d allocated %0d slots for %0d aborted sends", cycle, ctx,
             value[15:0], all_ids.size());
    if (value[15:0] < delivered.size() + switched.size() ||
        value[15:0] > delivered.size() + switched.size() + 1)
      tb_error($sformatf("node 1 ctx %0d RECV_WRITE %0d, expected %0d and at most one more", ctx,
                         value[15:0], delivered.size() + switched.size()));
    fault_expect_drained(1, ctx);
    check_recv(1);

    // Every tag busy at a silent node, and more sends behind
    $display("[%0d] %0d sends from node 0 ctx 7 to silent node 1", cycle, CW_NUM_TAGS + 6);
    hold_reset(1);
    fault_forget_rings(1);
    for (int i = 0; i < CW_NUM_TAGS + 6; i++) begin
      send(0, 1, 7, 7, random_message());
      busy.push_back(last_command());
    end
    sent = 0;
    for (int i = 0; i < 40000 && !(drivers_idle() && sent == CW_NUM_TAGS); i += 16) begin
      tick(16);
      sent = 0;
      foreach (busy[k]) sent += model.commands[busy[k]].packet_seen;
    end
    tick(500);
    sent = 0;
    foreach (busy[k]) sent += model.commands[busy[k]].packet_seen;
    $display("[%0d] %0d sends left with every tag busy", cycle, sent);
    if (sent != CW_NUM_TAGS)
      tb_error($sformatf("%0d sends left, expected %0d with the rest waiting for a tag", sent,
                         CW_NUM_TAGS));
    for (int i = busy.size() - 1; i >= 0; i--)
      if (!model.commands[busy[i]].packet_seen) begin
        waiting.push_back(busy[i]);
        busy.delete(i);
      end
    foreach (busy[i]) model.expect_aborted(busy[i], 0);
    start_teardown(0, 7);
    wait_teardown(0, 7, 20000, done_cycle);
    all_ids = {busy, waiting};
    fault_wait_ends(all_ids, 4000);
    foreach (waiting[i])
      if (model.commands[waiting[i]].packet_seen)
        tb_error($sformatf("send %0d waiting for a tag left after the teardown", waiting[i]));
    fault_expect_ends(all_ids, CW_ERR_ABORTED, "busy and waiting sends");
    fault_expect_error_data(0, 7, CW_ERR_ABORTED, all_ids, "ABORTED entries of ctx 7");
    release_reset(1);

    // Sends from the enabled context again
    $display("[%0d] node 0 ctx %0d enabled again with a new incarnation", cycle, ctx);
    setup_ctx(0, ctx, 1, 1, model.ctx_inc[0][ctx] + 8'h1);
    fault_ring(1, ctx, 4);
    for (int i = 0; i < 12; i++) begin
      send(0, 1, ctx, ctx, random_message(), i % 3 == 0, i % 2);
      later.push_back(last_command());
    end
    wait_done(20000, 200);
    fault_expect_ends(later, 0, "sends after the teardown");
    check_recv(1);
  endtask

  // Mixed traffic of sends and RMA commands between both nodes
  function automatic void fault_traffic(int commands, int gap_max);
    for (int i = 0; i < commands; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      if ($urandom_range(99) < 45)
        fault_random_send(src_node, dst_node, gap_max, FAULT_ONE_SLOT_CTX);
      else random_any(src_node, dst_node, FAULT_RINGS, gap_max);
    end
  endfunction

  task automatic fault_make_rings(int node);
    for (int c = 0; c < FAULT_RINGS; c++)
      fault_ring(node, c, c == FAULT_ONE_SLOT_CTX ? 0 : 4 + c % 4);
  endtask

  // Reset one node during sends both ways, with accesses in its first cycle
  task automatic test_send_reset(int node);
    int other = 1 - node;
    int cut_id;
    int id;
    logic [511:0] message;
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    for (int n = 0; n < NODES; n++) fault_make_rings(n);

    // Lead with a send into the one-slot ring, to be cut after its slot is allocated
    $display("[%0d] send into node %0d ctx %0d, then traffic both ways", cycle, other,
             FAULT_ONE_SLOT_CTX);
    fault_cut_arm = other;
    send(node, other, 3, FAULT_ONE_SLOT_CTX, random_message());
    cut_id = last_command();
    fault_traffic(300, 6);
    for (int i = 0; i < 20000 && fault_cut_cycle < 0; i++) tick(1);
    if (fault_cut_cycle < 0) begin
      tb_error("the send into the one-slot ring never reached its destination");
      fault_cut_arm = -1;
    end
    tick(60);
    if (drivers_idle()) tb_error("doorbells finished before the reset");
    fault_recv_expect(other, FAULT_ONE_SLOT_CTX, "CW_CTX_RECV_WRITE", 1, 32'hffff,
                      "RECV_WRITE of the one-slot ring before the reset");

    // Reset with the payload still in the switch, then access both ports in the first cycle
    $display("[%0d] reset node %0d, send doorbell and receive register read in its first cycle",
             cycle, node);
    rst_n[node] = 1'b0;
    model.node_reset(node);
    fault_forget_rings(node);
    tick(5);
    u_switch.hold[node] = 0;
    rst_n[node] = 1'b1;
    send(node, other, 0, 0, random_message());
    fault_recv_expect(node, 0, "CW_CTX_RECV_STATUS", reg_offset("CW_RECV_STATUS_DRAINED"), '1,
                      "RECV_STATUS in the first cycle");
    fault_recv_expect(node, 0, "CW_CTX_RECV_CTRL", 0, '1, "RECV_CTRL after the reset");
    fault_recv_expect(node, 0, "CW_CTX_RECV_WRITE", 0, '1, "RECV_WRITE after the reset");
    if (u_switch.packets_cut == 0) tb_error($sformatf("no packet from node %0d was cut", node));

    // Drain what the other node still has
    $display("[%0d] draining", cycle);
    wait_done(200000, 3000);
    $display("[%0d] %0d packets cut by the switch", cycle, u_switch.packets_cut);
    fault_check_record(other, FAULT_ONE_SLOT_CTX, 0, 0, CW_ERR_READ, 0, node, 3,
                       "send cut after its slot was allocated");
    fault_recv_expect(other, FAULT_ONE_SLOT_CTX, "CW_CTX_RECV_WRITE", 1, 32'hffff,
                      "RECV_WRITE of the one-slot ring after the reset");
    fault_expect_drained(other, FAULT_ONE_SLOT_CTX);
    if (fault_outcome(cut_id) > 0)
      tb_error($sformatf("the cut send ended %s at the reset origin",
                         err_name(fault_outcome(cut_id))));

    // Bring the node back with new incarnations and rings
    setup_node(node, 16, 120);
    fault_make_rings(node);
    for (int n = 0; n < NODES; n++) clear_counters(n);
    recv_read_write(other, FAULT_ONE_SLOT_CTX, 1);
    fault_read[other][FAULT_ONE_SLOT_CTX] = 1;

    // Deliver into the freed slot and carry on
    $display("[%0d] traffic after the reset", cycle);
    message = random_message();
    send(node, other, 3, FAULT_ONE_SLOT_CTX, message);
    id = last_command();
    wait_done(20000, 100);
    fault_check_record(other, FAULT_ONE_SLOT_CTX, 1, 0, 0, message[63:0], node, 3,
                       "send into the freed slot");
    fault_check_message(other, FAULT_ONE_SLOT_CTX, 1, 0, message, "send into the freed slot");
    if (fault_outcome(id) != 0) tb_error("send into the freed slot not acknowledged");
    fault_traffic(120, 2);
    wait_done();
    for (int n = 0; n < NODES; n++) check_recv(n);
  endtask

  // Replies held past the timeout of their sends
  task automatic test_send_timeout_nack();
    int late[$];
    int refused_ctx3[$];
    int ctx4[$];
    int loops[$];
    int reused = 0;
    bit late_tag[int];
    longint release_cycle;
    logic [511:0] message;
    set_timeout(0, 2);
    fault_ring(1, 3, 4, 0);
    fault_ring(1, 4, 0);
    fault_ring(0, 5, 9);

    // One of each reply, all held 20000 cycles
    $display("[%0d] sends refused and accepted at node 1, responses held 20000 cycles, timeout 2",
             cycle);
    u_switch.response_delay_from[1] = 20000;
    release_cycle = cycle + 20000;
    send(0, 1, 3, 3, random_message());
    late.push_back(last_command());
    send(0, 1, 3, 40, random_message());
    late.push_back(last_command());
    message = random_message();
    send(0, 1, 4, 4, message);
    late.push_back(last_command());
    send(0, 1, 4, 4, random_message());
    late.push_back(last_command());

    // Tell the model of the timeouts only once it has settled each slot request, because a
    // refusal at the ring rewrites the prediction
    foreach (late[i])
      for (int k = 0; k < 2000 && (!model.commands[late[i]].arrived || model.recv_open(late[i]));
           k++)
        tick(1);
    if (model.commands[late[0]].err != CW_ERR_RECV_DISABLED ||
        model.commands[late[1]].err != CW_ERR_CTX_DISABLED ||
        model.commands[late[2]].outcome != OUT_ACK ||
        model.commands[late[3]].err != CW_ERR_RECV_FULL)
      tb_error($sformatf("predicted %s, %s, %s and %s, expected RECV_DISABLED, CTX_DISABLED, NONE and RECV_FULL",
                         err_name(model.commands[late[0]].err),
                         err_name(model.commands[late[1]].err),
                         err_name(model.commands[late[2]].err),
                         err_name(model.commands[late[3]].err)));
    foreach (late[i])
      if (model.commands[late[i]].ntf_seen != 0)
        tb_error($sformatf("send %0d ended before the model settled its slot", late[i]));
    foreach (late[i]) model.expect_timeout(late[i]);
    fault_wait_ends(late, 4000);
    fault_expect_ends(late, CW_ERR_TIMEOUT, "replies held past the timeout");
    foreach (late[i]) late_tag[model.commands[late[i]].tag] = 1;
    refused_ctx3 = late[0:1];
    ctx4 = late[2:3];
    fault_expect_error_data(0, 3, CW_ERR_TIMEOUT, refused_ctx3, "TIMEOUT entries of ctx 3");
    fault_expect_error_data(0, 4, CW_ERR_TIMEOUT, ctx4, "TIMEOUT entries of ctx 4");
    reg_expect(0, "CW_REG_CNT_LATE_DROP", 0);

    // Check the destination acted on them already
    tick(300);
    fault_check_record(1, 4, 0, 0, 0, message[63:0], 0, 4, "send acknowledged late");
    fault_recv_expect(1, 4, "CW_CTX_RECV_STATUS", 32'h3, 32'hffff_0003,
                      "RECV_STATUS refused and drained");
    reg_expect(1, "CW_REG_CNT_RECV_FULL", 1);

    // Loopback sends around the tags while the late replies are on their way
    $display("[%0d] loopback sends through the tags", cycle);
    for (int i = 0; i < 300; i++) begin
      send(0, 0, 4 + i % 8, 5, random_message(), 0, i % 5 == 0);
      loops.push_back(last_command());
      if (i % 20 == 19) fault_wait_ends(loops, 20000);
    end
    foreach (loops[i])
      if (late_tag.exists(model.commands[loops[i]].tag)) reused++;
    $display("[%0d] %0d loopback sends took a tag of a timed-out send", cycle, reused);
    if (reused == 0) tb_error("no loopback send reused the tag of a timed-out send");
    u_switch.response_delay_from[1] = 0;
    while (cycle < release_cycle - 300) tick(16);
    for (int i = 0; i < 40; i++) send(0, 0, 4 + i % 8, 5, random_message());
    wait_done(40000, 500);
    fault_expect_ends(loops, 0, "loopback sends");
    reg_expect(0, "CW_REG_CNT_LATE_DROP", late.size());
    reg_expect(0, "CW_REG_CNT_STALE_DROP", 0);
    check_recv(0);
    check_recv(1);
  endtask

  // Background consumer of the followed rings
  bit fault_poll_go = 0;
  bit fault_poll_busy = 0;

  task automatic fault_poll_rings();
    fault_poll_busy = 1;
    while (fault_poll_go) begin
      int n = $urandom_range(NODES - 1);
      int c = $urandom_range(FAULT_RINGS - 1);
      if (fault_ring_hi[n][c] != 0) fault_consume(n, c);
      tick(8 + $urandom_range(40));
    end
    fault_poll_busy = 0;
  endtask

  // One command of the random mix
  function automatic void fault_mixed_one(int index);
    int kind = $urandom_range(99);
    int src_node = $urandom_range(1);
    int dst_node = $urandom_range(1);
    int ctx = $urandom_range(FAULT_RINGS - 1);
    if (kind < 35) begin
      fault_random_send(src_node, dst_node, 3);
    end else if (kind < 70) begin
      random_any(src_node, dst_node, FAULT_RINGS, 3);
    end else if (kind < 76) begin
      random_ntf_put(src_node, dst_node, ctx, $urandom_range(FAULT_RINGS - 1),
                     $urandom_range(1) ? CMP_NTF : 0, $urandom_range(1));
    end else if (kind < 79) begin
      int peer_ctx = $urandom_range(FAULT_RINGS - 1);
      mgmt_read(src_node, dst_node, ctx, peer_ctx, ctx_offset(peer_ctx, "CW_CTX_RECV_SIZE"),
                dst_page(src_node) + 8 * $urandom_range(511),
                fault_ring_log[dst_node][peer_ctx]);
    end else if (kind < 81) begin
      mgmt_write(src_node, dst_node, ctx, ctx, ctx_offset(40 + ctx, "CW_CTX_MSI_DATA"), $urandom);
    end else if (kind < 84) begin
      mgmt_read(src_node, dst_node, ctx, ctx, reg_offset("CW_REG_ID"),
                dst_page(src_node) + 8 * $urandom_range(511), reg_offset("CW_REG_ID_VALUE"));
    end else if (kind < 88) begin
      int page_index = 250 + $urandom_range(5);
      int offset = $urandom_range(2000);
      put(src_node, dst_node, ctx, ctx, src_page(page_index) + offset, dst_page(dst_node),
          $urandom_range(2000, 1));
    end else if (kind < 91) begin
      int offset = 32 * $urandom_range(60);
      longint unsigned page = dst_page(dst_node);
      write_error_range(dst_node, page + offset, page + offset + 32);
      put(src_node, dst_node, ctx, ctx, src_page(index), page, $urandom_range(4096, offset + 1));
    end else if (kind < 94) begin
      int block = $urandom_range(15);
      longint unsigned page = dst_page(src_node);
      write_error_range(src_node, page + 256 * block, page + 256 * block + 256);
      get(src_node, dst_node, ctx, ctx, src_page(index), page,
          $urandom_range(4096, 256 * block + 1), CMP_NTF);
    end else if (kind < 97) begin
      send(src_node, dst_node, ctx, 40 + ctx, random_message(), $urandom_range(1));
    end else begin
      logic [47:0] addr = db_addr(dst_node, ctx, ctx, CW_CMD_SEND, $urandom_range(1), 1);
      logic [511:0] message = random_message();
      send_raw(src_node, addr, CW_DB_SEND_AWLEN, CW_DB_AWSIZE, CW_AXI_BURST_INCR,
               CW_DB_SEND_WSTRB, CW_DB_SEND_WSTRB, 0, 1, message);
    end
  endfunction

  // Tear down a context with its own sends and puts in flight, then enable it again
  task automatic fault_mixed_teardown();
    int node = $urandom_range(1);
    int ctx = $urandom_range(FAULT_RINGS - 1);
    longint done_cycle;
    for (int i = 0; i < 8; i++) begin
      if (i % 2 == 0) send(node, 1 - node, ctx, $urandom_range(FAULT_RINGS - 1), random_message());
      else put(node, 1 - node, ctx, ctx, src_page(200 + i), dst_page(1 - node),
               $urandom_range(256, 1));
      tick($urandom_range(6));
    end
    while (!drivers_idle()) tick(1);
    tick($urandom_range(40));
    start_teardown(node, ctx);
    wait_teardown(node, ctx, 20000, done_cycle);
    wait_done();

    // Enable it with a new incarnation and its ring as before
    setup_ctx(node, ctx, 1, 1, model.ctx_inc[node][ctx] + 8'h1);
    recv_enable(node, ctx, fault_ring_on[node][ctx]);
  endtask

  // Random sends among every other kind of traffic, errors and backpressure. A longer run sets
  // the commands of each phase and the teardowns between phases.
  task automatic test_send_random_mixed();
    int commands = 500;
    int teardowns = 0;
    void'($value$plusargs("MIX_COMMANDS=%d", commands));
    void'($value$plusargs("MIX_TEARDOWNS=%d", teardowns));
    random_mem_timing();
    random_switch_delays(40, 60);
    g_node[0].u_db.bready_gap_percent = 20;
    g_node[1].u_db.bready_gap_percent = 20;

    // Rings of random sizes, a few disabled, with failing message writes in two of them
    for (int n = 0; n < NODES; n++)
      for (int c = 0; c < FAULT_RINGS; c++)
        fault_ring(n, c, (c == 13) ? $urandom_range(7, 1) : $urandom_range(7),
                   $urandom_range(99) < 80);
    for (int n = 0; n < NODES; n++) begin
      longint unsigned slot = recv_slot_addr(n, 13, 1);
      write_error_range(n, slot, slot + CW_SEND_BYTES);
      read_error_range(n, src_page(250), src_page(250) + 4096 * 6);
    end
    $display("[%0d] receive rings set up, consumer started", cycle);
    fault_poll_go = 1;
    fork
      fault_poll_rings();
    join_none

    for (int phase = 0; phase < 3; phase++) begin
      for (int i = 0; i < commands; i++) begin
        fault_mixed_one(i);
        if (i % 50 == 49) begin
          $display("[%0d] phase %0d: %0d commands queued", cycle, phase, i + 1);
          tick($urandom_range(400));
        end
      end
      wait_done();
      $display("[%0d] phase %0d: %0d sends so far", cycle, phase, model.sends_total);
      for (int k = 0; k < teardowns; k++) fault_mixed_teardown();

      // Switch a few rings between phases
      for (int k = 0; k < 3; k++) begin
        int n = $urandom_range(1);
        int c = $urandom_range(FAULT_RINGS - 1);
        fault_ring_on[n][c] = !fault_ring_on[n][c];
        $display("[%0d] node %0d ctx %0d receive ring %s", cycle, n, c,
                 fault_ring_on[n][c] ? "enabled" : "disabled");
        recv_enable(n, c, fault_ring_on[n][c]);
      end
    end

    // Stop the consumer and compare every ring
    fault_poll_go = 0;
    while (fault_poll_busy) tick(8);
    wait_done();
    $display("[%0d] %0d sends, %0d records checked by the consumer with %0d bad", cycle,
             model.sends_total, fault_read_total(), fault_bad_records);
    for (int n = 0; n < NODES; n++) check_recv(n);
  endtask

  function automatic int fault_read_total();
    int total = 0;
    for (int n = 0; n < NODES; n++) for (int c = 0; c < FAULT_RINGS; c++) total += fault_read[n][c];
    return total;
  endfunction

  // NACKs that node 1 sends for the short puts of send_short_put
  bit short_put_watch = 0;
  int short_put_codes[$];

  always @(posedge clk)
    if (short_put_watch && rst_n[1] && eg_valid[1] && eg_head[1] && eg_vc[1] == CW_VC_RSP &&
        eg_data[1][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NACK &&
        eg_data[1][CW_HDR_TAG_LSB+:CW_TAG_W] inside {[210 : 215]} &&
        eg_data[1][CW_HDR_GEN_LSB+:CW_GEN_W] == 6)
      short_put_codes.push_back(int'(eg_data[1][CW_HDR_ERR_LSB+:CW_ERR_W]));

  // Put packets on node 1's ingress whose tail comes early, between sends over the same completer
  // lane. The first four end on the header flit, before their payload, and the last two after one
  // and three payload flits, before their first 256-byte chunk is complete. The completer ends
  // each as a cut packet, so node 1 writes nothing for it and answers it with one READ NACK, which
  // node 0 drops as stale because no command of its own holds the tag. CNT_ABORT_RX does not move,
  // because the network port counts abort beats and unknown types, and these packets carry neither.
  task automatic test_send_short_put();
    int lengths[6] = '{8, 64, 256, 4096, 256, 4096};
    int data_flits[6] = '{0, 0, 0, 0, 1, 3};
    logic [255:0] beats[$];
    logic [255:0] header;
    mem_timing(4, 12, 2, 10, 10);
    for (int n = 0; n < NODES; n++) for (int c = 1; c <= 3; c++) setup_recv(n, c, 4);
    short_put_watch = 1;

    for (int i = 0; i < 6; i++) begin
      send(0, 1, 1 + i % 3, 1 + i % 3, random_message());
      header = '0;
      header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = CW_PKT_PUT;
      header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = model.node_numbers[1];
      header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = model.node_numbers[0];
      header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = 2;
      header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = 2;
      header[CW_HDR_PRIV_BIT] = 1;
      header[CW_HDR_BYPASS_BIT] = 1;
      header[CW_HDR_CMD_LSB+:CW_CMD_W] = CW_CMD_PUT;
      header[CW_HDR_LEN_LSB+:CW_LEN_W] = CW_LEN_W'(lengths[i]);
      header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = dst_page(1);
      header[CW_HDR_TAG_LSB+:CW_TAG_W] = 210 + i;
      header[CW_HDR_GEN_LSB+:CW_GEN_W] = 6;
      beats = '{header, 256'h0};
      for (int f = 0; f < 2 * data_flits[i]; f++)
        beats.push_back({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                         $urandom(), $urandom()});
      $display("[%0d] inject a put of %0d bytes with its tail after %0d payload flits", cycle,
               lengths[i], data_flits[i]);
      model.expect_foreign(1, 210 + i, 6);
      model.counts[1].nack_tx++;
      model.counts[0].stale_drop++;
      u_switch.inject(1, 0, beats, cycle);
      tick(40);
      send(0, 1, 2, 2, random_message());
      put(0, 1, 2, 2, src_page(i), dst_page(1), 64 * (i + 1));
    end
    wait_done();
    short_put_watch = 0;

    // One READ NACK for each short put
    $display("[%0d] %0d NACKs seen for the short puts", cycle, short_put_codes.size());
    if (short_put_codes.size() != 6)
      tb_error($sformatf("%0d NACKs for 6 short puts", short_put_codes.size()));
    foreach (short_put_codes[i])
      if (short_put_codes[i] != CW_ERR_READ)
        tb_error($sformatf("NACK %0d carries %s, expected READ", i, err_name(short_put_codes[i])));
    if (model.foreign_keys[1].size() != 0)
      tb_error($sformatf("%0d short puts got no reply", model.foreign_keys[1].size()));
    send_finish();
  endtask

  // Register each test as a process of its own
  `CW_TB_TEST("send_short_put", test_send_short_put())
  `CW_TB_TEST("send_write_errors", test_send_write_errors())
  `CW_TB_TEST("send_irq", test_send_irq())
  `CW_TB_TEST("send_teardown_recv", test_send_teardown_recv())
  `CW_TB_TEST("send_teardown_send", test_send_teardown_send())
  `CW_TB_TEST("send_reset_node0", test_send_reset(0))
  `CW_TB_TEST("send_reset_node1", test_send_reset(1))
  `CW_TB_TEST("send_timeout_nack", test_send_timeout_nack())
  `CW_TB_TEST("send_random_mixed", test_send_random_mixed())
