// Requester unit testbench, send cases

  int send_percent = 0;
  int send_noise_percent = 0;

  // Queue one send of four entries, from a given source context or a random one
  task automatic send_message(input int source_ctx = -1);
    command_t c;
    c.kind = KIND_SEND;
    c.entry = random_entry(CW_CMD_SEND);
    if (source_ctx >= 0) c.entry[CW_CQ_SRC_CTX_LSB+:8] = 8'(source_ctx);
    c.entry[CW_CQ_MGMT_BIT] = 1'b0;
    c.entry[CW_CQ_BYPASS_BIT] = 1'b0;
    for (int i = 0; i < 16; i++) c.message[32*i+:32] = $urandom;
    c.entry[127:0] = c.message[127:0];
    c.source = '0;
    c.physical = '0;
    c.destination = '0;
    c.length = CW_SEND_BYTES;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);

    // Fill the data entries, in a share of them with fields that look like other commands
    for (int k = 1; k < CW_SEND_ENTRIES; k++) begin
      logic [166:0] data_entry;
      data_entry = c.entry;
      if (chance(send_noise_percent)) begin
        data_entry[166:128] = 39'({$urandom, $urandom});
        data_entry[CW_CQ_CMD_LSB+:3] = 3'(random_range(0, 6));
      end
      data_entry[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] = CW_CQ_KIND_SEND_DATA;
      data_entry[127:0] = c.message[128*k+:128];
      command_driver.push(data_entry);
    end
  endtask

  // Compare the flits of a send, a zero header beat 1 and the message in byte order
  function automatic void check_send_flit(input logic [255:0] first, input logic [255:0] second,
                                          input int flit);
    command_t c;
    c = commands[current];
    if (flit == 0) begin
      if (second !== '0)
        report_error($sformatf("command %0d send header beat 1 not zero: 0x%064h", current, second));
    end else begin
      if (first !== c.message[255:0])
        report_error($sformatf(
                     "command %0d send payload beat 0 0x%064h, expected 0x%064h",
                     current,
                     first,
                     c.message[255:0]
                     ));
      if (second !== c.message[511:256])
        report_error($sformatf(
                     "command %0d send payload beat 1 0x%064h, expected 0x%064h",
                     current,
                     second,
                     c.message[511:256]
                     ));
    end
  endfunction

  // Wait from the first entry offered to the first packet beat offered, on an idle requester
  task automatic measure_latency(input string label, output int latency);
    longint offered;
    longint taken;
    longint pushed;
    offered = -1;
    taken   = -1;
    pushed  = -1;
    while (!(m_pkt_valid && m_pkt_head)) begin
      @(posedge clk);
      if (cycle - offered > 1000 && offered >= 0) begin
        report_error($sformatf("%s: no packet within 1000 cycles", label));
        break;
      end
      if (offered < 0 && s_cmd_valid) offered = cycle;
      if (taken < 0 && s_cmd_valid && s_cmd_ready) taken = cycle;
      if (pushed < 0 && dut.head_push) pushed = cycle;
    end
    latency = int'(cycle - offered);
    $display("[%0t] %s: entry offered at 0, taken at %0d, header flit queued at %0d, first beat at %0d",
             $time, label, taken - offered, pushed - offered, latency);
  endtask

  // One send at a time, then sends whose data entries arrive with gaps
  task automatic case_send_alone();
    int send_latency;
    int immediate_latency;
    management_percent = 0;
    configure(100, 100, 10, 0, 0, 0, 0);
    configure_tags(100, 256, 1, 20);
    for (int i = 0; i < 20; i++) begin
      wait_done($sformatf("before send %0d", i));
      repeat (5) @(posedge clk);
      send_message();
      measure_latency("send", send_latency);
      wait_done($sformatf("send %0d", i));
      repeat (5) @(posedge clk);
      immediate(destination_address(8 * random_range(0, 511)), 8);
      measure_latency("immediate put", immediate_latency);
      if (send_latency != immediate_latency)
        report_error($sformatf(
                     "send took %0d cycles to its first beat, an immediate put %0d",
                     send_latency,
                     immediate_latency
                     ));
    end
    wait_done("single sends");
    configure(80, 100, 10, 0, 0, 0, 60);
    configure_tags(40, 256, 1, 40);
    send_noise_percent = 50;
    for (int i = 0; i < 500; i++) send_message();
    wait_done("sends with entry gaps");
    if (sends_sent != 520) report_error($sformatf("%0d sends sent, expected 520", sends_sent));
    management_percent = 20;
  endtask

  // Sends back to back from 64 contexts must keep one send every four cycles
  task automatic case_send_rate();
    real entry_rate;
    real send_rate;
    real beat_rate;
    configure(100, 100, 10, 0, 0, 0, 0);
    configure_tags(100, 256, 1, 20);
    ctx_pool = 64;
    for (int i = 0; i < 2000; i++) send_message();
    wait_done(test_name);
    entry_rate = real'(command_driver.accepted - 1) / real'(command_driver.last_accept_cycle -
                                                            command_driver.first_accept_cycle);
    send_rate = entry_rate / real'(CW_SEND_ENTRIES);
    beat_rate = real'(4 * packets_done) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("send rate %.4f sends per cycle (target 0.2500), %.3f packet beats per cycle",
             send_rate, beat_rate);
    if (send_rate < 0.25)
      report_error($sformatf("send rate %.4f below 0.25 sends per cycle", send_rate));
    if (sends_sent != 2000) report_error($sformatf("%0d sends sent, expected 2000", sends_sent));
    ctx_pool = 0;
  endtask

  // Sends among puts, immediate puts, gets and atomics, then alternating with immediate puts
  task automatic case_send_mixed();
    real beat_rate;
    longint first_beat;
    longint packets_before;
    configure(100, 100, 12, 0, 0, 0, 0);
    get_atomic_percent = 15;
    send_percent = 35;
    send_noise_percent = 50;
    for (int i = 0; i < 3000; i++) random_command(40, 3, 3);
    wait_done("unthrottled");
    configure(60, 70, 12, 30, 20, 1, 30);
    configure_translation(40, 10, 80, 2, 40);
    ntf_sink.ready_percent = 50;
    for (int i = 0; i < 3000; i++) random_command(40, 3, 3);
    wait_done("throttled");

    // Alternate with immediate puts on an open port
    configure(100, 100, 12, 0, 0, 0, 0);
    configure_translation(0, 0, 100, 2, 2);
    ntf_sink.ready_percent = 100;
    management_percent = 0;
    first_beat_cycle = -1;
    packets_before = packets_done;
    for (int i = 0; i < 500; i++) begin
      immediate(destination_address(8 * random_range(0, 511)), 8);
      send_message();
    end
    wait_done("alternating");
    first_beat = first_beat_cycle;
    beat_rate = real'(3 * (packets_done - packets_before)) / real'(last_beat_cycle - first_beat + 1);
    $display("send and immediate put rate %.3f packet beats per cycle (target 1.000)", beat_rate);
    if (beat_rate < 0.99)
      report_error($sformatf("alternating sends and immediate puts use %.3f of the port", beat_rate));
    send_percent = 0;
    management_percent = 20;
  endtask

  // Sends of contexts in teardown end ABORTED, their data entries dropped
  task automatic case_send_teardown();
    configure(70, 90, 30, 20, 10, 1, 20);
    configure_translation(50, 10, 80, 2, 30);
    get_atomic_percent = 20;
    send_percent = 30;
    send_noise_percent = 50;
    ntf_sink.ready_percent = 60;
    ctx_pool = 8;
    for (int round = 0; round < 6; round++) begin
      logic [7:0] ctx;
      ctx = 8'(random_range(0, 7));
      wait_done($sformatf("before teardown %0d", round));
      ctx_teardown = '0;
      ctx_teardown[ctx] = 1'b1;
      if (chance(50)) ctx_teardown[8'(random_range(0, 7))] = 1'b1;
      for (int i = 0; i < 150; i++) random_command(30, 5, 3);
      marker(ctx);
      for (int i = 0; i < 50; i++) random_command(30, 5, 3);
      marker(ctx);
      marker(ctx);
      wait_done($sformatf("teardown %0d of ctx %0d", round, ctx));
    end
    if (markers_done != 18) report_error($sformatf("%0d markers done, expected 18", markers_done));
    if (sends_sent == 0) report_error("no send sent");
    ctx_teardown = '0;
    ctx_pool = 0;
    send_percent = 0;
  endtask

  // A send that waits for a tag when its context's teardown starts ends ABORTED
  task automatic case_send_tag_teardown();
    longint errors_before;
    int waiting;
    longint entry_index;
    management_percent = 0;
    configure(100, 100, 10, 0, 0, 0, 0);
    ntf_sink.ready_percent = 100;
    send_noise_percent = 50;
    ctx_pool = 8;
    for (int round = 0; round < 8; round++) begin
      logic [7:0] ctx;
      ctx = 8'(random_range(0, 7));
      wait_done($sformatf("before teardown %0d", round));
      errors_before = errors_reported;

      // Hold back tags so the send waits at the header. The tag still offered goes to an
      // immediate put ahead of it.
      configure_tags(0, 256, 1, 20);
      immediate(destination_address(8 * random_range(0, 511)), 8);
      waiting = commands.size();
      entry_index = command_driver.accepted + longint'(command_driver.pending.size());
      send_message(int'(ctx));
      for (int i = 0; i < 6; i++) begin
        if (chance(50)) send_message();
        else immediate(destination_address(8 * random_range(0, 511)), 8);
      end
      repeat (40) @(posedge clk);
      if (commands[waiting].status != OPEN || command_driver.accepted <= entry_index)
        report_error($sformatf("send %0d is not waiting for a tag", waiting));

      // Start the teardown and mark every open command of the context ABORTED
      ctx_teardown = '0;
      ctx_teardown[ctx] = 1'b1;
      for (int i = oldest_open; i < commands.size(); i++)
      if (commands[i].status == OPEN && commands[i].kind != KIND_MARK &&
          commands[i].entry[CW_CQ_SRC_CTX_LSB+:8] == ctx)
      begin
        command_t c;
        c = commands[i];
        predict(c);
        commands[i] = c;
      end
      send_message(int'(ctx));
      immediate(destination_address(8 * random_range(0, 511)), 8);
      marker(ctx);
      send_message();
      repeat (20) @(posedge clk);
      configure_tags(100, 256, 1, 20);
      wait_done($sformatf("teardown %0d of ctx %0d", round, ctx));
      if (errors_reported == errors_before)
        report_error($sformatf("teardown %0d ended no command ABORTED", round));
      ctx_teardown = '0;
    end
    if (markers_done != 8) report_error($sformatf("%0d markers done, expected 8", markers_done));
    ctx_pool = 0;
    management_percent = 20;
  endtask
