// Send target measurements

  // Note each message write B and record AWVALID at node 1
  bit send_perf_watch = 0;
  longint send_perf_message_b[$];
  longint send_perf_record_aw[$];

  always @(negedge clk) begin
    if (send_perf_watch && rst_n[1]) begin
      if (g_node[1].axi_bvalid && g_node[1].axi_bready &&
          g_node[1].axi_bid[6:4] == 3'(CW_WR_CLIENT_CMP_REQ))
        send_perf_message_b.push_back(cycle);
      if (host_aw_new[1] && host_awid_client[1] == 3'(CW_WR_CLIENT_NTF))
        send_perf_record_aw.push_back(cycle);
    end
  end

  // One send from node 0 to node 1 on idle nodes, timed at the pins
  task automatic send_perf_trial(db_mode_e mode, output int db_latency, output int far_latency,
                                 output int record_latency, output bit ok);
    int lead = (mode == DB_W_FIRST) ? 3 : 0;
    clear_events();
    send_perf_message_b.delete();
    send_perf_record_aw.delete();
    record_events = 1;
    send_perf_watch = 1;
    send(0, 1, 1, 1, random_message(), 0, 0, mode, lead);
    wait_done(20000, 100);
    record_events = 0;
    send_perf_watch = 0;
    ok = w_fire_cycles[0].size() == 2 && egress_head_cycles[0].size() == 1 &&
        ingress_tail_cycles[1].size() == 1 && host_aw_cycles[1].size() == 1 &&
        send_perf_message_b.size() == 1 && send_perf_record_aw.size() == 1;
    if (!ok) begin
      tb_error($sformatf("%s send saw %0d W beats, %0d egress heads, %0d ingress tails, %0d message AWs, %0d message Bs, %0d record AWs",
                         mode.name(), w_fire_cycles[0].size(), egress_head_cycles[0].size(),
                         ingress_tail_cycles[1].size(), host_aw_cycles[1].size(),
                         send_perf_message_b.size(), send_perf_record_aw.size()));
      return;
    end
    db_latency = int'(egress_head_cycles[0][0] - w_fire_cycles[0][1]);
    far_latency = int'(host_aw_cycles[1][0] - ingress_tail_cycles[1][0]);
    record_latency = int'(send_perf_record_aw[0] - send_perf_message_b[0]);
    $display("[%0d] send %s: last W to egress %0d, ingress tail to message AWVALID %0d, message B to record AWVALID %0d cycles",
             cycle, mode.name(), db_latency, far_latency, record_latency);
  endtask

  // Run idle sends in every doorbell order and keep the worst of one figure
  task automatic send_perf_run(int which, string name, int limit, string what);
    int worst = 0;
    mem_timing(10, 10, 4, 4, 0, 0);
    switch_delays(0, 0);
    setup_recv(1, 1, 4);
    for (int trial = 0; trial < 9; trial++) begin
      int figures[3];
      bit ok;
      send_perf_trial(db_mode_e'(trial % 3), figures[0], figures[1], figures[2], ok);
      if (ok && figures[which] > worst) worst = figures[which];
    end
    $display("PERF %s %0d cycles (limit %0d)", name, worst, limit);
    if (worst > limit) tb_error($sformatf("%s %0d cycles, limit %0d", what, worst, limit));
    check_recv(1);
  endtask

  // Send rate over 10,000 sends from 64 contexts to 64 contexts
  task automatic test_send_rate();
    localparam int TOTAL = 10000;
    localparam int CONTEXTS = 64;
    real per_cycle;
    longint span;

    // Bring up the contexts past the 16 every test starts with
    $display("[%0d] contexts 16 to %0d on both nodes", cycle, CONTEXTS - 1);
    for (int n = 0; n < NODES; n++)
      for (int c = 16; c < CONTEXTS; c++) setup_ctx(n, c, 1, 1, 8'(1 + c));
    for (int c = 0; c < CONTEXTS; c++) setup_recv(1, c, 8);
    mem_timing(8, 8, 10, 10, 0, 0);
    switch_delays(0, 0);

    $display("[%0d] %0d sends", cycle, TOTAL);
    clear_events();
    record_events = 1;
    for (int i = 0; i < TOTAL; i++)
      send(0, 1, i % CONTEXTS, (i * 5 + i / CONTEXTS) % CONTEXTS, random_message());
    wait_done(400000, 100);
    record_events = 0;
    if (w_fire_cycles[0].size() != 2 * TOTAL) begin
      tb_error($sformatf("%0d doorbell W beats seen, expected %0d", w_fire_cycles[0].size(),
                         2 * TOTAL));
    end else begin
      span = w_fire_cycles[0][2*TOTAL-1] - w_fire_cycles[0][1] + 1;
      per_cycle = real'(TOTAL) / real'(span);
      $display("PERF send_rate %0.3f sends per cycle over %0d cycles (limit 0.250)", per_cycle,
               span);
      if (per_cycle < 0.25) tb_error($sformatf("send rate %0.3f per cycle below 0.25", per_cycle));
    end
    check_recv(1);
  endtask

  `CW_TB_TEST("send_latency", send_perf_run(0, "send_db_to_egress", 10, "send doorbell to egress"))
  `CW_TB_TEST("send_far_latency",
              send_perf_run(1, "send_ingress_to_awvalid", 10, "send ingress to message AWVALID"))
  `CW_TB_TEST("send_record_latency",
              send_perf_run(2, "send_final_b_to_record_awvalid", 4, "message B to record AWVALID"))
  `CW_TB_TEST("send_rate", test_send_rate())
