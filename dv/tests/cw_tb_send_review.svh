// Send review tests

  localparam int REVIEW_QUEUE_ENTRIES = 512;
  localparam longint unsigned REVIEW_MOVED_BASE = 48'h0a00_0000_0000;

  // Check every request packet that leaves node 0 against the offered messages
  bit review_watch = 0;
  int review_offered[logic [511:0]];
  int review_sent[logic [511:0]];
  int review_puts_seen[int];
  int review_sends_seen[int];
  logic [255:0] review_beats[$];

  // Count replies to one context, doorbell W beats and request tails at node 1
  int review_reply_ctx = -1;
  int review_acks = 0;
  int review_nacks = 0;
  longint review_w_beats = 0;
  int review_request_tails = 0;

  always @(negedge clk) begin
    if (review_watch && rst_n[0] && eg_valid[0] && eg_vc[0] == CW_VC_REQ) begin
      if (eg_head[0]) review_beats.delete();
      review_beats.push_back(eg_data[0]);
      if (eg_tail[0]) review_packet(eg_abort[0]);
    end
    if (rst_n[0] && in_valid[0] && in_head[0] && in_vc[0] == CW_VC_RSP &&
        int'(in_data[0][CW_HDR_DST_CTX_LSB+:CW_CTX_W]) == review_reply_ctx) begin
      if (in_data[0][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_ACK) review_acks++;
      if (in_data[0][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NACK) review_nacks++;
    end
    if (rst_n[0] && db_w_fire[0]) review_w_beats++;
    if (rst_n[1] && in_valid[1] && in_tail[1] && in_vc[1] == CW_VC_REQ) review_request_tails++;
  end

  // Check one request packet that left node 0
  function automatic void review_packet(bit abort);
    logic [255:0] header = review_beats[0];
    int kind = int'(header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W]);
    int ctx = int'(header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W]);
    if (abort) begin
      tb_error($sformatf("node 0 sent an aborted packet of type %0d from ctx %0d", kind, ctx));
      return;
    end
    if (kind == CW_PKT_SEND) begin
      logic [511:0] message;
      if (review_beats.size() != 4) begin
        tb_error($sformatf("SEND packet from ctx %0d has %0d beats", ctx, review_beats.size()));
        return;
      end
      message = {review_beats[3], review_beats[2]};
      if (!review_offered.exists(message) || review_offered[message] != ctx)
        tb_error($sformatf("SEND packet from ctx %0d carries a message no send of it offered (%h)",
                           ctx, message[63:0]));
      else if (review_sent.exists(message))
        tb_error($sformatf("message %h from ctx %0d sent twice", message[63:0], ctx));
      else review_sent[message] = ctx;
      review_sends_seen[ctx] = review_sends_seen.exists(ctx) ? review_sends_seen[ctx] + 1 : 1;
    end else if (kind == CW_PKT_PUT || kind == CW_PKT_IMM_PUT) begin
      review_puts_seen[ctx] = review_puts_seen.exists(ctx) ? review_puts_seen[ctx] + 1 : 1;
    end else begin
      tb_error($sformatf("node 0 sent a request packet of type %0d from ctx %0d", kind, ctx));
    end
  endfunction

  // Build a message whose 16-byte chunks each read as valid command data. The third chunk is zero,
  // like the data of a teardown marker.
  function automatic logic [511:0] review_command_message(int serial);
    logic [511:0] message;
    message[127:0] = put_data(SRC_BASE + 64 * serial, DST_BASE + 64 * serial, 64);
    message[255:128] = imm_data(random_word(), DST_BASE + 8 * serial, 8);
    message[383:256] = '0;
    message[511:384] = amo_data(random_word(), AMO_BASE + 8 * serial);
    return message;
  endfunction

  // Offer one send and note its message for the egress watch
  function automatic void review_send(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                      logic [511:0] message, bit irq = 0);
    review_offered[message] = src_ctx;
    send(src_node, dst_node, src_ctx, dst_ctx, message, irq);
  endfunction

  // Read a record or a message back from a receive slot
  function automatic logic [127:0] review_record(int node, int ctx, int index);
    logic [127:0] record;
    longint unsigned addr = recv_slot_addr(node, ctx, index) + CW_RECV_REC_OFS;
    for (int b = 0; b < CW_NE_BYTES; b++) record[b*8+:8] = mem_byte(node, addr + b);
    return record;
  endfunction

  function automatic logic [511:0] review_message(int node, int ctx, int index);
    logic [511:0] message;
    longint unsigned addr = recv_slot_addr(node, ctx, index);
    for (int b = 0; b < CW_SEND_BYTES; b++) message[b*8+:8] = mem_byte(node, addr + b);
    return message;
  endfunction

  // Build the entry or record that a send should leave
  function automatic logic [127:0] review_entry(int kind, int code, logic [63:0] data,
                                                int peer_node, int peer_ctx);
    logic [127:0] entry = '0;
    entry[CW_NE_DATA_LSB+:64] = data;
    entry[CW_NE_AUX_LSB+:8] = 8'(code);
    entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = CW_NODE_W'(model.node_numbers[peer_node]);
    entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = CW_CTX_W'(peer_ctx);
    entry[CW_NE_CMD_LSB+:CW_CMD_W] = CW_CMD_SEND;
    entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = CW_NE_KIND_W'(kind);
    entry[CW_NE_LEN_LSB+:CW_LEN_W] = CW_LEN_W'(CW_SEND_BYTES);
    return entry;
  endfunction

  // Compare the record at a write index with its expected fields
  function automatic void review_expect_record(int node, int ctx, int write_index, int log_size,
                                               int kind, int code, logic [63:0] data,
                                               int peer_node, int peer_ctx, string what);
    int slot = write_index & ((1 << log_size) - 1);
    logic [127:0] expected = review_entry(kind, code, data, peer_node, peer_ctx);
    logic [127:0] seen = review_record(node, ctx, slot);
    expected[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] = CW_NE_SLOT_W'(slot);
    expected[CW_NE_PHASE_BIT] = !write_index[log_size];
    if (seen !== expected)
      tb_error($sformatf("%s: node %0d ctx %0d slot %0d record %h, expected %h", what, node, ctx,
                         slot, seen, expected));
    else
      $display("[%0d] %s: slot %0d record kind %0d code %s phase %0d as expected", cycle, what,
               slot, kind, err_name(code), expected[CW_NE_PHASE_BIT]);
  endfunction

  // Compare an origin entry of a send, leaving out the fields a ring entry does not define
  function automatic void review_expect_entry(int node, int ctx, int index, int code,
                                              logic [63:0] data, int peer_node, int peer_ctx,
                                              string what);
    logic [127:0] expected = review_entry(CW_NE_KIND_ERR, code, data, peer_node, peer_ctx);
    logic [127:0] seen = ring_slot(node, ctx, index);
    if (seen[CW_NE_BODY_W-1:0] !== expected[CW_NE_BODY_W-1:0])
      tb_error($sformatf("%s: node %0d ctx %0d entry %0d is %h, expected %h", what, node, ctx,
                         index, seen[CW_NE_BODY_W-1:0], expected[CW_NE_BODY_W-1:0]));
    else
      $display("[%0d] %s: origin entry %0d has code %s", cycle, what, index, err_name(code));
  endfunction

  task automatic review_recv_status(int node, int ctx, output logic [31:0] status);
    reg_read(node, ctx_offset(ctx, "CW_CTX_RECV_STATUS"), status);
  endtask

  task automatic review_expect_reg(int node, int unsigned addr, logic [31:0] expected,
                                   string what);
    logic [31:0] value;
    reg_read(node, addr, value);
    if (value !== expected)
      tb_error($sformatf("%s: node %0d register %h = %h, expected %h", what, node, addr, value,
                         expected));
  endtask

  // Poll RECV_STATUS until the count of slots owed a record reaches a value
  task automatic review_wait_owed(int node, int ctx, int owed, int timeout, output bit reached);
    logic [31:0] status;
    longint start = cycle;
    reached = 0;
    do begin
      review_recv_status(node, ctx, status);
      if (int'(status[31:16]) == owed) reached = 1;
    end while (!reached && cycle - start < timeout);
    if (!reached)
      tb_error($sformatf("node %0d ctx %0d RECV_STATUS %h, %0d slots never owed within %0d cycles",
                         node, ctx, status, owed, timeout));
  endtask

  // Zero the records of a ring, as software does before it polls by phase
  function automatic void review_clear_records(int node, int ctx, int slots);
    for (int k = 0; k < slots; k++)
      for (int b = 0; b < CW_NE_BYTES; b++) begin
        longint unsigned addr = recv_slot_addr(node, ctx, k) + CW_RECV_REC_OFS + b;
        if (node == 0) g_node[0].u_mem.fill_byte(addr, 8'h00);
        else g_node[1].u_mem.fill_byte(addr, 8'h00);
      end
  endfunction

  // Collect the error entries of one code and command from a ring
  task automatic review_ring_errors(int node, int ctx, int code, int cmd,
                                    ref logic [63:0] data[$]);
    logic [31:0] written;
    reg_read(node, ctx_offset(ctx, "CW_CTX_RING_WRITE"), written);
    for (int i = 0; i < int'(written[15:0]) && i < model.ring_size(node, ctx); i++) begin
      logic [127:0] entry = ring_slot(node, ctx, i);
      if (entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_ERR &&
          int'(entry[CW_NE_AUX_LSB+:8]) == code && int'(entry[CW_NE_CMD_LSB+:CW_CMD_W]) == cmd)
        data.push_back(entry[CW_NE_DATA_LSB+:64]);
    end
  endtask

  // Tear down one context while others stream sends whose bytes look like commands (S1)
  task automatic test_send_s1_marker();
    localparam int TORN = 9;
    localparam int STREAMS = 4;
    localparam int FIRST_STREAM = 4;
    localparam int TORN_DST = 12;
    localparam int QUEUED = 72;
    localparam int DURING = 40;
    localparam int AFTER = 24;
    int serial = 0;
    int torn_commands = 0;
    int torn_puts = 0;
    int torn_refused = 0;
    int stream_sends = 0;
    int outcomes;
    logic [63:0] torn_sends[$];
    logic [63:0] aborted_sends[$];
    logic [63:0] aborted_puts[$];
    logic [31:0] late;
    logic [31:0] stale;
    longint done_cycle;
    mem_timing(4, 20, 2, 10, 10);
    switch_delays(2, 4);
    for (int c = 0; c < STREAMS; c++) setup_recv(1, FIRST_STREAM + c, 8);
    setup_recv(1, TORN_DST, 8);
    review_reply_ctx = TORN;
    review_watch = 1;

    // Queue sends of every stream and commands of the torn-down context behind held egress
    $display("[%0d] %0d commands queued with node 0 egress held, every third one from ctx %0d",
             cycle, QUEUED, TORN);
    u_switch.hold[0] = 1;
    for (int i = 0; i < QUEUED; i++) begin
      logic [511:0] message = review_command_message(serial++);
      if (i % 3 != 2) begin
        review_send(0, 1, FIRST_STREAM + i % STREAMS, FIRST_STREAM + i % STREAMS, message);
        stream_sends++;
      end else if (i % 9 == 2) begin
        put(0, 1, TORN, TORN_DST, src_page(i), dst_page(1) + 64, 64);
        torn_commands++;
        torn_puts++;
      end else if (i % 9 == 5) begin
        imm_put(0, 1, TORN, TORN_DST, random_word(), dst_page(1) + 8, 8);
        torn_commands++;
        torn_puts++;
      end else begin
        review_send(0, 1, TORN, TORN_DST, message);
        torn_sends.push_back(message[63:0]);
        torn_commands++;
      end
    end
    while (!drivers_idle()) tick(4);
    tick(50);

    // Tear down while the other streams keep sending
    for (int i = 0; i < DURING; i++) begin
      review_send(0, 1, FIRST_STREAM + i % STREAMS, FIRST_STREAM + (i + 1) % STREAMS,
                  review_command_message(serial++));
      stream_sends++;
    end
    start_teardown(0, TORN);
    u_switch.hold[0] = 0;

    // Sends of the context in teardown are refused at the doorbell
    for (int i = 0; i < 2; i++) begin
      send(0, 1, TORN, TORN_DST, review_command_message(serial++));
      torn_refused++;
    end
    wait_teardown(0, TORN, 40000, done_cycle);
    $display("[%0d] %0d sends of ctx %0d offered during the teardown", cycle, torn_refused, TORN);
    for (int i = 0; i < AFTER; i++) begin
      review_send(0, 1, FIRST_STREAM + i % STREAMS, FIRST_STREAM + (i + 2) % STREAMS,
                  review_command_message(serial++));
      stream_sends++;
    end
    wait_done();
    review_watch = 0;

    // Every stream send left once, and the torn-down context's commands ended once each
    for (int c = FIRST_STREAM; c < FIRST_STREAM + STREAMS; c++)
      $display("[%0d] ctx %0d: %0d sends left the port", cycle, c,
               review_sends_seen.exists(c) ? review_sends_seen[c] : 0);
    begin
      int stream_seen = 0;
      for (int c = FIRST_STREAM; c < FIRST_STREAM + STREAMS; c++)
        if (review_sends_seen.exists(c)) stream_seen += review_sends_seen[c];
      if (stream_seen != stream_sends)
        tb_error($sformatf("%0d stream sends left the port, %0d were offered", stream_seen,
                           stream_sends));
    end
    foreach (review_puts_seen[c])
      if (c != TORN || review_puts_seen[c] > torn_puts)
        tb_error($sformatf("%0d puts left the port from ctx %0d", review_puts_seen[c], c));
    review_ring_errors(0, TORN, CW_ERR_ABORTED, CW_CMD_SEND, aborted_sends);
    review_ring_errors(0, TORN, CW_ERR_ABORTED, CW_CMD_PUT, aborted_puts);
    review_ring_errors(0, TORN, CW_ERR_ABORTED, CW_CMD_IMM_PUT, aborted_puts);
    reg_read(0, reg_offset("CW_REG_CNT_LATE_DROP"), late);
    reg_read(0, reg_offset("CW_REG_CNT_STALE_DROP"), stale);
    outcomes = aborted_sends.size() + aborted_puts.size() + review_acks - int'(late) - int'(stale);
    $display("[%0d] ctx %0d: %0d commands accepted, %0d ABORTED sends, %0d ABORTED puts, %0d ACKs, %0d late and %0d stale drops, %0d NACKs",
             cycle, TORN, torn_commands, aborted_sends.size(), aborted_puts.size(), review_acks,
             late, stale, review_nacks);
    if (outcomes != torn_commands || review_nacks != 0)
      tb_error($sformatf("ctx %0d: %0d outcomes and %0d NACKs for %0d accepted commands", TORN,
                         outcomes, review_nacks, torn_commands));
    foreach (aborted_sends[i]) begin
      int found[$] = torn_sends.find_index(item) with (item == aborted_sends[i]);
      if (found.size() != 1)
        tb_error($sformatf("ABORTED send entry with data %h matches %0d sends of ctx %0d",
                           aborted_sends[i], found.size(), TORN));
      else
        torn_sends.delete(found[0]);
    end
    check_recv(1);
  endtask

  // Send to a context whose notification ring is full (S2)
  task automatic test_send_s2_ntf_full();
    localparam int CTX = 3;
    localparam int RING_LOG = 2;
    localparam int RECV_LOG = 3;
    localparam int FILL = 7;
    localparam int BATCH = 6;
    localparam int BATCHES = 4;
    int dropped_puts = 0;
    int read_index = 0;
    logic [511:0] messages[$];
    int sources[$];
    int found[$];
    logic [31:0] value;
    mem_timing(4, 20, 2, 10, 10);
    switch_delays(2, 4);
    setup_ring(1, CTX, RING_LOG);
    set_irq_mod(1, CTX, 2, 0);
    setup_recv(1, CTX, RECV_LOG);
    review_clear_records(1, CTX, 1 << RECV_LOG);

    // Fill the notification ring and overflow it
    $display("[%0d] %0d completer notifications into a %0d-entry ring", cycle, FILL,
             1 << RING_LOG);
    for (int i = 0; i < FILL; i++)
      imm_ntf(0, 1, 1, CTX, random_word(), dst_page(1) + 8, 8, CMP_NTF);
    dropped_puts = FILL - (1 << RING_LOG);
    wait_done(20000, 50);
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RING_WRITE"), 1 << RING_LOG, "full ring");

    // Send in batches that fit the receive ring, with more notifications dropped among them
    for (int batch = 0; batch < BATCHES; batch++) begin
      $display("[%0d] batch %0d: %0d sends from read index %0d", cycle, batch, BATCH,
               read_index);
      messages.delete();
      sources.delete();
      for (int k = 0; k < BATCH; k++) begin
        logic [511:0] message = random_message();
        int src_ctx = 1 + k % 2;
        send(0, 1, src_ctx, CTX, message, k % 2);
        messages.push_back(message);
        sources.push_back(src_ctx);
        if (k % 3 == 0) begin
          imm_ntf(0, 1, 2, CTX, random_word(), dst_page(1) + 8, 8, CMP_NTF);
          dropped_puts++;
        end
      end

      // Poll each slot for its phase, as software would, and match it to a send
      for (int k = 0; k < BATCH; k++) begin
        int slot = read_index & ((1 << RECV_LOG) - 1);
        bit phase = !read_index[RECV_LOG];
        longint limit = cycle + 20000;
        logic [127:0] record = review_record(1, CTX, slot);
        while (record[CW_NE_PHASE_BIT] != phase && cycle < limit) begin
          tick(4);
          record = review_record(1, CTX, slot);
        end
        if (record[CW_NE_PHASE_BIT] != phase) begin
          tb_error($sformatf("slot %0d never showed phase %0d", slot, phase));
          break;
        end
        found = messages.find_first_index(item) with (item[63:0] == record[63:0]);
        if (found.size() == 0) begin
          tb_error($sformatf("slot %0d record data %h is no message of the batch", slot,
                             record[63:0]));
        end else begin
          review_expect_record(1, CTX, read_index, RECV_LOG, CW_NE_KIND_CMP, 0,
                               messages[found[0]][63:0], 0, sources[found[0]], "polled");
          if (review_message(1, CTX, slot) !== messages[found[0]])
            tb_error($sformatf("slot %0d message differs from the send it records", slot));
          messages.delete(found[0]);
          sources.delete(found[0]);
        end
        read_index++;
      end
      wait_done(20000, 50);
      recv_read_write(1, CTX, read_index);
    end

    // The ring dropped only the notifications
    $display("[%0d] %0d sends found, %0d notifications dropped", cycle, BATCH * BATCHES,
             dropped_puts);
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RING_WRITE"), 1 << RING_LOG, "after the sends");
    review_expect_reg(1, reg_offset("CW_REG_CNT_OVERFLOW"), dropped_puts, "overflow count");
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_WRITE"), BATCH * BATCHES, "receive ring");
    reg_read(1, ctx_offset(CTX, "CW_CTX_RING_STATUS"), value);
    if (!value[0]) tb_error($sformatf("RING_STATUS %h without its overflow flag", value));
    check_recv(1);
  endtask

  // Cut a send by the sender's reset after its slot was given, then fail a message write (S3)
  task automatic test_send_s3_cut();
    localparam int CTX = 2;
    localparam int SRC = 2;
    localparam int WRITE_CTX = 4;
    localparam int WRITE_SRC = 5;
    logic [511:0] message;
    logic [511:0] write_messages[3];
    logic [31:0] value;
    longint limit;
    bit reached;
    int tails;
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    setup_recv(1, CTX, 0);

    // Hold the payload flit once the SEND header is at node 1
    $display("[%0d] send to a one-slot ring, payload held at the switch", cycle);
    send(0, 1, SRC, CTX, random_message());
    limit = cycle + 5000;
    while (!(in_valid[1] && in_head[1] && in_vc[1] == CW_VC_REQ &&
             in_data[1][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_SEND) && cycle < limit)
      tick(1);
    u_switch.hold[0] = 1;
    tails = review_request_tails;
    if (cycle >= limit) tb_error("the SEND header never reached node 1");
    review_wait_owed(1, CTX, 1, 400, reached);
    if (review_request_tails != tails) tb_error("the SEND tail reached node 1 before the reset");

    // Reset the sender, so that the switch ends the packet with an abort flit
    reset_node(0, 10);
    u_switch.hold[0] = 0;
    wait_done(100000, 500);
    if (u_switch.packets_cut != 1)
      tb_error($sformatf("%0d packets cut, expected the one send", u_switch.packets_cut));
    review_expect_reg(1, reg_offset("CW_REG_CNT_ABORT_RX"), 1, "cut send");
    review_expect_reg(1, reg_offset("CW_REG_CNT_NACK_TX"), 1, "cut send");
    review_recv_status(1, CTX, value);
    if (value != 32'h2) tb_error($sformatf("RECV_STATUS %h after the cut send, expected drained", value));
    review_expect_record(1, CTX, 0, 0, CW_NE_KIND_ERR, CW_ERR_READ, 0, 0, SRC, "cut send");
    setup_node(0, 16, 100);
    for (int n = 0; n < NODES; n++) clear_counters(n);

    // The full ring refuses until software returns the slot
    $display("[%0d] traffic after the reset", cycle);
    message = random_message();
    send(0, 1, SRC, CTX, message);
    wait_done(20000, 50);
    review_expect_entry(0, SRC, 0, CW_ERR_RECV_FULL, message[63:0], 1, CTX, "one-slot ring full");
    review_expect_reg(1, reg_offset("CW_REG_CNT_RECV_FULL"), 1, "one-slot ring full");
    review_recv_status(1, CTX, value);
    if (value != 32'h3) tb_error($sformatf("RECV_STATUS %h, expected refused and drained", value));
    for (int index = 1; index <= 2; index++) begin
      recv_read_write(1, CTX, index);
      message = random_message();
      send(0, 1, SRC, CTX, message);
      wait_done(20000, 50);
      review_expect_record(1, CTX, index, 0, CW_NE_KIND_CMP, 0, message[63:0], 0, SRC,
                           "slot returned");
      if (review_message(1, CTX, 0) !== message) tb_error("slot 0 message differs");
    end

    // A message write answered with an error leaves a WRITE record and a NACK
    $display("[%0d] message write error on slot 1 of node 1 ctx %0d", cycle, WRITE_CTX);
    setup_recv(1, WRITE_CTX, 2);
    write_error_range(1, recv_slot_addr(1, WRITE_CTX, 1),
                      recv_slot_addr(1, WRITE_CTX, 1) + CW_SEND_BYTES);
    foreach (write_messages[k]) begin
      write_messages[k] = random_message();
      send(0, 1, WRITE_SRC, WRITE_CTX, write_messages[k]);
    end
    wait_done(20000, 50);
    review_expect_record(1, WRITE_CTX, 0, 2, CW_NE_KIND_CMP, 0, write_messages[0][63:0], 0,
                         WRITE_SRC, "before the failed write");
    review_expect_record(1, WRITE_CTX, 1, 2, CW_NE_KIND_ERR, CW_ERR_WRITE, 0, 0, WRITE_SRC,
                         "failed write");
    review_expect_record(1, WRITE_CTX, 2, 2, CW_NE_KIND_CMP, 0, write_messages[2][63:0], 0,
                         WRITE_SRC, "after the failed write");
    review_expect_reg(0, ctx_offset(WRITE_SRC, "CW_CTX_RING_WRITE"), 1, "failed write");
    review_expect_entry(0, WRITE_SRC, 0, CW_ERR_WRITE, write_messages[1][63:0], 1, WRITE_CTX,
                        "failed write");
    review_expect_reg(1, reg_offset("CW_REG_CNT_NACK_TX"), 2, "after the failed write");
    review_expect_reg(0, reg_offset("CW_REG_CNT_NACK_RX"), 2, "after the failed write");
    check_recv(1);
  endtask

  // Disable and move a ring while its sends wait behind a put's open walk (S4)
  task automatic test_send_s4_move();
    localparam int CTX = 3;
    localparam int WALK_LATENCY = 4000;
    localparam int RECV_LOG = 4;
    localparam int HELD = 3;
    localparam int LATER = 4;
    longint unsigned old_base;
    longint unsigned old_end;
    longint unsigned source;
    longint unsigned target;
    logic [31:0] status;
    longint drained_cycle = -1;
    longint start;
    bit reached;
    int late_writes = 0;
    int changed = 0;
    cw_tb_xlat_pkg::access_log_on = 1;
    mem_timing(8, 8, 4, 4, 0, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    source = xlat_page(0, CTX, 1, 0);
    target = xlat_page(1, CTX, 0, 1);
    setup_recv(1, CTX, RECV_LOG);
    old_base = recv_slot_addr(1, CTX, 0);
    old_end = old_base + (longint'(1) << (CW_RECV_SLOT_LOG2 + RECV_LOG));
    slow_walks(1, WALK_LATENCY);

    // A put whose destination walk stays open, and sends from the same context behind it
    $display("[%0d] put to a cold page at node 1, table reads held %0d cycles, then %0d sends",
             cycle, WALK_LATENCY, HELD);
    xput(0, 1, CTX, CTX, source, target + 256, 512);
    wait_walk(1);
    for (int i = 0; i < HELD; i++) send(0, 1, CTX, CTX, random_message());
    review_wait_owed(1, CTX, HELD, 2000, reached);

    // Disable the ring, then try to move it before it has drained
    recv_enable(1, CTX, 0);
    review_recv_status(1, CTX, status);
    if (status[1] || int'(status[31:16]) != HELD)
      tb_error($sformatf("RECV_STATUS %h with %0d sends held, expected not drained", status,
                         HELD));
    recv_move(1, CTX, REVIEW_MOVED_BASE, RECV_LOG + 1);
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_BASE_LO"), old_base[31:0], "early move");
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_BASE_HI"), 32'(old_base[47:32]),
                      "early move");
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_SIZE"), RECV_LOG, "early move");

    // A send to the disabled ring is refused
    send(0, 1, CTX, CTX, random_message());
    if (walks_seen(1, 1) == 0) tb_error("the walk returned before the early move was tried");

    // Wait for drained, then free the old ring
    start = cycle;
    do begin
      review_recv_status(1, CTX, status);
      if (status[1]) drained_cycle = cycle;
      else tick(16);
    end while (drained_cycle < 0 && cycle - start < 4 * WALK_LATENCY);
    if (drained_cycle < 0) begin
      tb_error($sformatf("ring never drained, RECV_STATUS %h", status));
    end else begin
      $display("[%0d] drained %0d cycles after the disable", cycle, drained_cycle - start);
      if (status[31:16] != 0) tb_error($sformatf("RECV_STATUS %h drained with slots owed", status));
    end
    wait_done(20000, 50);
    check_recv(1);
    for (longint unsigned a = old_base; a < old_end; a++) g_node[1].u_mem.fill_byte(a, 8'hee);
    model.forget_range(1, old_base, old_end);

    // Move the ring and use it again
    $display("[%0d] ring moved to %h", cycle, REVIEW_MOVED_BASE);
    recv_move(1, CTX, REVIEW_MOVED_BASE, RECV_LOG);
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_BASE_LO"), REVIEW_MOVED_BASE[31:0],
                      "late move");
    review_expect_reg(1, ctx_offset(CTX, "CW_CTX_RECV_BASE_HI"), 32'(REVIEW_MOVED_BASE[47:32]),
                      "late move");
    recv_read_write(1, CTX, HELD);
    recv_enable(1, CTX, 1);
    for (int i = 0; i < LATER; i++) send(0, 1, CTX, CTX, random_message());
    wait_done(20000, 50);
    check_recv(1);
    if (recv_slot_addr(1, CTX, 0) != REVIEW_MOVED_BASE)
      tb_error($sformatf("slot 0 at %h after the move", recv_slot_addr(1, CTX, 0)));

    // Nothing reached the old ring after drained was read
    foreach (cw_tb_xlat_pkg::access_log[1][i]) begin
      cw_tb_xlat_pkg::access_t access = cw_tb_xlat_pkg::access_log[1][i];
      if (!access.write || access.addr >= old_end ||
          access.addr + 32 * access.beats <= old_base)
        continue;
      if (access.start >= drained_cycle || access.finish < 0 || access.finish > drained_cycle)
        late_writes++;
    end
    for (longint unsigned a = old_base; a < old_end; a++) if (mem_byte(1, a) != 8'hee) changed++;
    $display("[%0d] old ring: %0d writes after drained, %0d bytes changed after it was freed",
             cycle, late_writes, changed);
    if (late_writes > 0 || changed > 0)
      tb_error($sformatf("%0d writes and %0d changed bytes in the old ring after drained",
                         late_writes, changed));
    slow_walks(1, 0);
    cw_tb_xlat_pkg::access_log_on = 0;
  endtask

  // Hold every tag with gets to node 1, which is held in reset
  task automatic review_hold_tags(int ctx, ref int ids[$]);
    int sent;
    ids.delete();
    $display("[%0d] %0d gets from ctx %0d to silent node 1", cycle, CW_NUM_TAGS, ctx);
    for (int i = 0; i < CW_NUM_TAGS; i++) begin
      get(0, 1, ctx, ctx, src_page(i), dst_page(0), 32, CMP_NTF);
      ids.push_back(last_command());
    end
    for (int i = 0; i < 20000 && !(drivers_idle() && sent == CW_NUM_TAGS); i += 16) begin
      tick(16);
      sent = 0;
      foreach (ids[k]) sent += model.commands[ids[k]].packet_seen;
    end
    if (sent != CW_NUM_TAGS)
      tb_error($sformatf("%0d of %0d gets sent", sent, CW_NUM_TAGS));
    foreach (ids[i]) model.expect_aborted(ids[i], 0);
  endtask

  // Free the tags again by tearing down the context that holds them
  task automatic review_free_tags(int ctx);
    longint done_cycle;
    start_teardown(0, ctx);
    wait_teardown(0, ctx, 40000, done_cycle);
    wait_model(100000);
  endtask

  // Wait until the doorbell port has taken nothing for a while
  task automatic review_settle(int quiet);
    longint seen = aw_fire_count[0] + review_w_beats;
    int still = 0;
    while (still < quiet) begin
      tick(1);
      if (aw_fire_count[0] + review_w_beats != seen) begin
        seen = aw_fire_count[0] + review_w_beats;
        still = 0;
      end else begin
        still++;
      end
    end
  endtask

  // Watch AWREADY or WREADY held low against a presented beat for a number of cycles
  task automatic review_expect_held(bit w_channel, int cycles, string what);
    int low = 0;
    for (int i = 0; i < cycles; i++) begin
      tick(1);
      if (w_channel ? g_node[0].db_wvalid && !g_node[0].db_wready :
          db_awvalid[0] && !db_awready[0])
        low++;
    end
    if (low != cycles)
      tb_error($sformatf("%s: %s low in %0d of %0d cycles", what, w_channel ? "WREADY" : "AWREADY",
                         low, cycles));
  endtask

  // Offer the 16-byte commands that every round queues first
  task automatic review_plug(int count);
    for (int i = 0; i < count; i++)
      imm_put(0, 0, 1 + i % 4, 1 + i % 4, random_word(), dst_page(0) + 8 * (i % 64), 8);
    while (!drivers_idle()) tick(4);
  endtask

  // Fill the queue with sends while the requester waits for a tag (S5)
  task automatic test_send_s5_queue();
    localparam int PLUG = 64;
    localparam int OFFERED = 600;
    localparam int MIXED = 300;
    int ids[$];
    int capacity;
    int held;
    int pad;
    int full_sends;
    longint aw_before;
    longint w_before;
    int accepted_before;
    mem_timing(4, 12, 2, 8, 0);
    set_timeout(0, 0);
    for (int c = 1; c <= 4; c++) setup_recv(0, c, 9);
    hold_reset(1);

    // Measure how many 16-byte commands fit behind the plug while every tag is busy
    review_hold_tags(5, ids);
    review_plug(PLUG);
    aw_before = aw_fire_count[0];
    $display("[%0d] %0d 16-byte doorbells behind %0d queued commands", cycle, OFFERED, PLUG);
    for (int i = 0; i < OFFERED; i++)
      imm_put(0, 0, 1 + i % 4, 1 + i % 4, random_word(), dst_page(0) + 8 * (i % 64), 8);
    review_settle(300);
    capacity = int'(aw_fire_count[0] - aw_before);
    review_expect_held(0, 300, "16-byte commands, queue full");
    held = PLUG + capacity - REVIEW_QUEUE_ENTRIES;
    $display("[%0d] %0d more accepted, %0d commands held past the queue's %0d entries", cycle,
             capacity, held, REVIEW_QUEUE_ENTRIES);
    if (held < 0 || held >= PLUG)
      tb_error($sformatf("%0d commands accepted with every tag busy, expected %0d plus what the requester holds",
                         PLUG + capacity, REVIEW_QUEUE_ENTRIES));
    review_free_tags(5);

    // Fill the same space with sends, leaving two entries free
    review_hold_tags(6, ids);
    review_plug(PLUG);
    pad = (capacity + 2) % 4;
    for (int i = 0; i < pad; i++)
      imm_put(0, 0, 1, 1, random_word(), dst_page(0) + 8 * i, 8);
    while (!drivers_idle()) tick(4);
    full_sends = (capacity - pad - 2) / 4;
    $display("[%0d] %0d sends, one doorbell at a time", cycle, full_sends);
    for (int i = 0; i < full_sends; i++) begin
      longint limit = cycle + 500;
      accepted_before = g_node[0].u_db.accepted;
      send(0, 0, 1 + i % 4, 1 + i % 4, random_message());
      while (g_node[0].u_db.accepted == accepted_before && cycle < limit) tick(1);
      if (g_node[0].u_db.accepted == accepted_before) begin
        tb_error($sformatf("send %0d of %0d not answered with %0d entries free", i, full_sends,
                           capacity - pad - 4 * i));
        break;
      end
    end

    // With two entries free a send takes its AW and holds its W, and one command fits after it
    aw_before = aw_fire_count[0];
    w_before = review_w_beats;
    send(0, 0, 2, 2, random_message());
    review_expect_held(1, 300, "send with two entries free");
    if (aw_fire_count[0] != aw_before + 1 || review_w_beats != w_before)
      tb_error($sformatf("send with two entries free: %0d AWs and %0d W beats taken",
                         aw_fire_count[0] - aw_before, review_w_beats - w_before));
    imm_put(0, 0, 3, 3, random_word(), dst_page(0), 8);
    tick(300);
    imm_put(0, 0, 3, 3, random_word(), dst_page(0) + 8, 8);
    tick(10);
    review_expect_held(0, 300, "queue full with a send holding its W");
    if (aw_fire_count[0] != aw_before + 2)
      tb_error($sformatf("%0d AWs taken with two entries free, expected the send and one command",
                         aw_fire_count[0] - aw_before));
    review_free_tags(6);
    release_reset(1);

    // Mixed sends and commands against a full queue with egress held
    $display("[%0d] %0d mixed doorbells with node 0 egress held", cycle, MIXED);
    u_switch.hold[0] = 1;
    aw_before = aw_fire_count[0];
    for (int i = 0; i < MIXED; i++) begin
      if ($urandom_range(1)) send(0, 0, 1 + i % 4, 1 + (i + 1) % 4, random_message());
      else imm_put(0, 0, 1 + i % 4, 1 + i % 4, random_word(), dst_page(0) + 8, 8);
    end
    review_settle(300);
    review_expect_held(0, 100, "mixed doorbells, egress held");
    $display("[%0d] %0d mixed doorbells accepted before the stall", cycle,
             aw_fire_count[0] - aw_before);
    u_switch.hold[0] = 0;
    wait_done();
    check_recv(0);
  endtask

  `CW_TB_TEST("send_s1_marker", test_send_s1_marker())
  `CW_TB_TEST("send_s2_ntf_full", test_send_s2_ntf_full())
  `CW_TB_TEST("send_s3_cut", test_send_s3_cut())
  `CW_TB_TEST("send_s4_move", test_send_s4_move())
  `CW_TB_TEST("send_s5_queue", test_send_s5_queue())
