// Report and reply backlog tests

  // Receive records

  localparam int LOAD_FIRST_CTX = 1;
  localparam int LOAD_RINGS = 8;
  localparam int LOAD_SENDS[3] = '{6, 6, 16};

  int load_sends = 0;

  bit load_stop = 0;
  int load_done = 0;
  int load_accesses = 0;

  // Check one answered receive-ring register access against the model. The engine may show a
  // record's B some cycles after the pins, so the owed count is bounded below by the model's count
  // at the answer and above by the count before the release.
  function automatic void load_check(int ctx, int kind, logic [31:0] value);
    int owed = int'(value[31:16]);
    case (kind)
      0: begin
        if (value[0] || owed > load_sends || owed < model.recv[1][ctx].count ||
            value[1] != (owed == 0))
          tb_error($sformatf("ctx %0d RECV_STATUS %h under load, expected %0d to %0d owed, drained only at 0",
                             ctx, value, model.recv[1][ctx].count, load_sends));
      end
      1: begin
        if (value[15:0] != 16'(model.recv[1][ctx].write_index))
          tb_error($sformatf("ctx %0d RECV_WRITE %0d under load, expected %0d", ctx, value[15:0],
                             model.recv[1][ctx].write_index));
      end
      2: begin
        if (value[15:0] != 16'(model.recv[1][ctx].read_index))
          tb_error($sformatf("ctx %0d RECV_READ %0d under load, expected %0d", ctx, value[15:0],
                             model.recv[1][ctx].read_index));
      end
      default: ;
    endcase
  endfunction

  // Keep one path of node 1's register slave busy with receive-ring accesses. One access stays
  // queued behind the one in flight, so the driver presents it in the cycle after the answer.
  task automatic load_registers(bit writes);
    int kinds[$];
    int tickets[$];
    int ctxs[$];
    int kinds_issued[$];
    int step = 0;
    if (writes) kinds = '{3, 4};
    else kinds = '{0, 1, 2};
    while (!load_stop || tickets.size() > 0) begin
      while (!load_stop && tickets.size() < 2) begin
        int ctx = LOAD_FIRST_CTX + (step / kinds.size()) % LOAD_RINGS;
        int kind = kinds[step % kinds.size()];
        int unsigned addr;
        logic [31:0] data = 0;
        case (kind)
          0: addr = ctx_offset(ctx, "CW_CTX_RECV_STATUS");
          1: addr = ctx_offset(ctx, "CW_CTX_RECV_WRITE");
          2: addr = ctx_offset(ctx, "CW_CTX_RECV_READ");
          3: begin
            addr = ctx_offset(ctx, "CW_CTX_RECV_READ");
            data = 32'(model.recv[1][ctx].read_index & 16'hffff);
            model.recv_read_begin(1, ctx, model.recv[1][ctx].read_index);
          end
          default: addr = ctx_offset(ctx, "CW_CTX_RECV_STATUS");
        endcase
        tickets.push_back(g_node[1].u_reg.issue(writes, addr, data));
        ctxs.push_back(ctx);
        kinds_issued.push_back(kind);
        step++;
      end
      tick(1);

      // Check the oldest access once answered
      if (tickets.size() > 0 && g_node[1].u_reg.finished(tickets[0])) begin
        logic [31:0] value = g_node[1].u_reg.result(tickets[0]);
        if (kinds_issued[0] == 3) model.recv_read_end(1, ctxs[0]);
        load_check(ctxs[0], kinds_issued[0], value);
        void'(tickets.pop_front());
        void'(ctxs.pop_front());
        void'(kinds_issued.pop_front());
        load_accesses++;
      end
    end
    load_done++;
  endtask

  // Owed counts back to zero, then drained once every ring is disabled
  task automatic expect_rings_drained(int round);
    logic [31:0] status;
    for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++) begin
      reg_read(1, ctx_offset(c, "CW_CTX_RECV_STATUS"), status);
      if (status[31:16] != 0 || !status[1])
        tb_error($sformatf("round %0d ctx %0d RECV_STATUS %h after the last record B, expected 0 owed and drained",
                           round, c, status));
    end
    for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++) recv_enable(1, c, 0);
    for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++) begin
      longint start = cycle;
      do begin
        reg_read(1, ctx_offset(c, "CW_CTX_RECV_STATUS"), status);
        if (!status[1]) tick(16);
      end while (!status[1] && cycle - start < 2000);
      if (!status[1])
        tb_error($sformatf("round %0d ctx %0d RECV_STATUS %h 2000 cycles after RECV_CTRL[0] was cleared, expected drained",
                           round, c, status));
    end
    $display("[%0d] round %0d: %0d rings disabled and drained", cycle, round, LOAD_RINGS);
  endtask

  task automatic test_recv_record_reg_load();
    localparam int RECV_LOG = 4;
    int held;
    mem_timing(4, 12, 2, 8, 0);
    switch_delays(0, 0);
    for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++) setup_recv(1, c, RECV_LOG);

    // Hold the B of every record, and of nothing else, in the eight rings
    g_node[1].u_mem.b_hold_lo = RECV_REGION + RECV_STRIDE * LOAD_FIRST_CTX;
    g_node[1].u_mem.b_hold_hi = RECV_REGION + RECV_STRIDE * (LOAD_FIRST_CTX + LOAD_RINGS);
    g_node[1].u_mem.b_hold_stride = 1 << CW_RECV_SLOT_LOG2;
    g_node[1].u_mem.b_hold_offset = CW_RECV_REC_OFS;

    // Run the input twice, then once with every slot of the rings owed, which makes the burst of
    // record B responses longer than the register accesses can be spread over
    foreach (LOAD_SENDS[round]) begin
      longint start;
      longint release_cycle;

      // Queue the round's sends to each ring
      load_sends = LOAD_SENDS[round];
      held = LOAD_RINGS * load_sends;
      $display("[%0d] round %0d: %0d sends to %0d rings of 16 slots, record B held", cycle, round,
               held, LOAD_RINGS);
      g_node[1].u_mem.b_hold = 1;
      for (int k = 0; k < load_sends; k++)
        for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++)
          send(0, 1, 2 + k % 3, c, random_message());

      // Wait for every record write to be taken
      start = cycle;
      while (g_node[1].u_mem.held_bursts() < held && cycle - start < 20000) tick(4);
      tick(50);
      if (g_node[1].u_mem.held_bursts() != held)
        tb_error($sformatf("round %0d: %0d record writes taken with their B held, expected %0d",
                           round, g_node[1].u_mem.held_bursts(), held));
      $display("[%0d] round %0d: %0d record writes wait for their B", cycle, round,
               g_node[1].u_mem.held_bursts());

      // Return the held B one a cycle with a read and a write always in flight
      load_stop = 0;
      load_done = 0;
      load_accesses = 0;
      g_node[1].u_reg.back_to_back = 1;
      fork
        load_registers(0);
        load_registers(1);
      join_none
      tick(12);
      release_cycle = cycle;
      g_node[1].u_mem.b_hold = 0;
      while (g_node[1].u_mem.held_bursts() > 0 && cycle - release_cycle < 2000) tick(1);
      $display("[%0d] round %0d: held B returned in %0d cycles", cycle, round,
               cycle - release_cycle);
      tick(24);
      load_stop = 1;
      wait (load_done == 2);
      g_node[1].u_reg.back_to_back = 0;
      $display("[%0d] round %0d: %0d register accesses during the release", cycle, round,
               load_accesses);

      // Check messages, records and owed counts
      wait_done(40000, 100);
      check_recv(1);
      expect_rings_drained(round);

      // Return every slot and enable the rings again
      for (int c = LOAD_FIRST_CTX; c < LOAD_FIRST_CTX + LOAD_RINGS; c++) begin
        recv_read_write(1, c, model.recv[1][c].write_index);
        recv_enable(1, c, 1);
      end
    end
    g_node[1].u_mem.b_hold_stride = 0;
    check_counters(0);
    check_counters(1);
    send_finish();
  endtask

  // Get behind a reply flood

  typedef enum int {
    FLOOD_ACK,
    FLOOD_ATOMIC,
    FLOOD_NACK
  } flood_kind_e;

  localparam int FLOOD_CTX = 3;
  localparam int FLOOD_PEER_CTX = 4;
  localparam int FLOOD_OFF_CTX = 40;

  bit flood_watch = 0;
  longint unsigned flood_source_lo = 0;
  longint flood_source_ar = -1;
  longint flood_request_tail = -1;
  longint flood_response_head = -1;
  longint flood_walk_ar = -1;
  longint flood_write_aw = -1;
  longint flood_reply_heads[$];

  // Watch the get's request, response, walk and local write at node 0
  always @(negedge clk) begin
    if (flood_watch && rst_n[0]) begin
      if (eg_valid[0] && eg_tail[0] && eg_vc[0] == CW_VC_REQ && flood_request_tail < 0)
        flood_request_tail = cycle;
      if (in_valid[0] && in_head[0] && in_vc[0] == CW_VC_RSP) begin
        if (in_data[0][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_GET_RSP && flood_response_head < 0)
          flood_response_head = cycle;
        else flood_reply_heads.push_back(cycle);
      end
      if (g_node[1].axi_arvalid && g_node[1].axi_arready && flood_source_ar < 0 &&
          g_node[1].axi_araddr >= flood_source_lo && g_node[1].axi_araddr < flood_source_lo + 4096)
        flood_source_ar = cycle;
      if (g_node[0].axi_arvalid && g_node[0].axi_arready && g_node[0].axi_araddr >= TT_ADDR &&
          g_node[0].axi_araddr < TT_ADDR + TT_SPAN && flood_walk_ar < 0)
        flood_walk_ar = cycle;
      if (g_node[0].axi_awvalid && g_node[0].axi_awready &&
          g_node[0].axi_awid[6:4] == 3'(CW_WR_CLIENT_CMP_RSP) && flood_write_aw < 0)
        flood_write_aw = cycle;
    end
  end

  function automatic string flood_name(flood_kind_e kind);
    case (kind)
      FLOOD_ACK: return "ACKs";
      FLOOD_ATOMIC: return "atomic responses";
      default: return "NACKs";
    endcase
  endfunction

  // One get to a cold local page, then a run of commands whose replies follow its response
  task automatic flood_round(flood_kind_e kind, int replies, bit timed_out = 0);
    longint unsigned remote_page = xlat_page(1, FLOOD_CTX, 1, 0);
    longint unsigned local_page = xlat_page(0, FLOOD_CTX, 0, 1);
    longint unsigned target_page = xlat_page(1, FLOOD_PEER_CTX);
    int len = $urandom_range(256, 1);
    int offset = $urandom_range(256 - len);
    longint unsigned remote = remote_page + 256 * $urandom_range(15) + offset;
    longint unsigned local_addr = local_page + 256 * $urandom_range(15) + offset;
    longint unsigned remote_phys = walk_phys(1, remote);
    longint unsigned local_phys = walk_phys(0, local_addr);
    int id;
    int behind = 0;
    int wrong = 0;
    $display("[%0d] %0d-byte get to a cold page, then %0d %s%s", cycle, len, replies,
             flood_name(kind), timed_out ? ", walk of 3000 cycles and TIMEOUT 2" : "");

    // Queue the get, then the commands behind it
    flood_source_lo = remote_phys & ~longint'(4095);
    flood_source_ar = -1;
    flood_request_tail = -1;
    flood_response_head = -1;
    flood_walk_ar = -1;
    flood_write_aw = -1;
    flood_reply_heads.delete();
    flood_watch = 1;
    xget(0, 1, FLOOD_CTX, FLOOD_CTX, remote, local_addr, len);
    id = last_command();
    if (timed_out) model.expect_timeout(id, 0);

    for (int k = 0; k < replies; k++)
      case (kind)
        FLOOD_ACK: ximm(0, 1, FLOOD_PEER_CTX, FLOOD_PEER_CTX, random_word(), target_page + 8 * k, 8);
        FLOOD_ATOMIC:
        xamo(0, 1, FLOOD_PEER_CTX, FLOOD_PEER_CTX, CW_CMD_FADD, 64'(k + 1), target_page + 8 * k);
        default: ximm(0, 1, FLOOD_PEER_CTX, FLOOD_OFF_CTX, random_word(), target_page + 8 * k, 8);
      endcase
    wait_done(40000, 100);
    flood_watch = 0;

    // Count the replies that reached node 0 while the get waited for its walk
    foreach (flood_reply_heads[i])
      if (flood_reply_heads[i] > flood_response_head &&
          (flood_write_aw < 0 || flood_reply_heads[i] < flood_write_aw))
        behind++;
    $display("[%0d] request tail %0d, source read %0d, response head %0d, walk AR %0d, local write AW %0d, %0d of %0d replies arrived in between",
             cycle, flood_request_tail, flood_source_ar, flood_response_head, flood_walk_ar, flood_write_aw, behind,
             flood_reply_heads.size());

    // The claim must come well before the earliest timeout of two 256-cycle units
    if (timed_out && (flood_response_head < 0 || flood_request_tail < 0 ||
                      flood_response_head - flood_request_tail > 200))
      tb_error($sformatf("get response head at cycle %0d, request tail at %0d, so not claimed before the timeout",
                         flood_response_head, flood_request_tail));

    // Compare the local bytes with the remote source
    for (int b = 0; b < len; b++)
      if (mem_byte(0, local_phys + b) != mem_byte(1, remote_phys + b)) wrong++;
    if (wrong > 0)
      tb_error($sformatf("get %0d: %0d of %0d bytes at %h differ from the source at node 1 %h",
                         id, wrong, len, local_phys, remote_phys));
    if (model.commands[id].ntf_seen != 1)
      tb_error($sformatf("get %0d ended with %0d entries, expected one", id,
                         model.commands[id].ntf_seen));
    check_memory(0);
    check_rings(0);
  endtask

  task automatic test_get_reply_flood();
    int sweep[6] = '{16, 24, 28, 32, 40, 64};
    logic [31:0] timeout_units;
    mem_timing(2, 6, 1, 6, 0);
    switch_delays(0, 0);
    g_node[0].u_mem.read_latency_min = 77;
    g_node[0].u_mem.read_latency_max = 77;
    for (int n = 0; n < NODES; n++) xlat_setup(n);

    foreach (sweep[i]) flood_round(FLOOD_ACK, sweep[i]);
    flood_round(FLOOD_ATOMIC, 40);
    flood_round(FLOOD_NACK, 40);

    // Let the tag time out while the claimed response waits for its walk. No flood follows,
    // because replies held behind the waiting response may time out as well.
    reg_read(0, reg_offset("CW_REG_TIMEOUT"), timeout_units);
    set_timeout(0, 2);
    slow_walks(0, 3000 - 77);
    flood_round(FLOOD_ACK, 0, 1);
    slow_walks(0, 0);
    set_timeout(0, int'(timeout_units[15:0]));
  endtask

  `CW_TB_TEST("recv_record_reg_load", test_recv_record_reg_load())
  `CW_TB_TEST("get_reply_flood", test_get_reply_flood())
