// Transaction-level reference model

package cw_tb_model_pkg;
  import cw_tb_pkg::*;

  typedef struct {
    int id;
    int src_node;
    int dst_node;
    int cmd;
    bit mgmt;
    bit irq;
    bit bypass;
    bit priv;
    int ntf;
    int src_ctx;
    int dst_ctx;
    logic [7:0] inc;
    longint unsigned src_addr;
    longint unsigned dst_addr;
    int len;
    logic [127:0] data;
    outcome_e outcome;
    int err;
    bit abort;
    bit uncertain;
    bit writes;
    bit done;
    bit packet_seen;
    longint accept_cycle;
  } command_t;

  typedef struct {
    int code;
    int ctx;
    int cmd;
    bit remote;
    int peer;
    longint unsigned addr;
    longint unsigned alt_addr;
  } error_event_t;

  typedef struct {
    int db_reject;
    int local_err;
    int nack_tx;
    int nack_rx;
    int ack_rx;
    int stale_drop;
    int abort_rx;
  } counts_t;

  class cw_tb_model;
    typedef int unsigned candidate_q[$];

    longint cycle;
    int errors;
    int max_errors = 40;

    // Configuration mirror, as written by the testbench
    bit global_enable[NODES];
    bit ctx_enable[NODES][CW_NUM_CTX];
    bit ctx_priv[NODES][CW_NUM_CTX];
    logic [7:0] ctx_inc[NODES][CW_NUM_CTX];
    longint unsigned read_error_lo[NODES][$];
    longint unsigned read_error_hi[NODES][$];
    longint unsigned write_error_lo[NODES][$];
    longint unsigned write_error_hi[NODES][$];

    command_t commands[$];
    int request_expect[NODES][$];
    int response_expect[NODES][$];
    int active_writers[NODES][$];
    int uncertain_ids[$];
    counts_t counts[NODES];
    error_event_t error_events[NODES][$];

    // Expected destination bytes, keyed by node and address
    candidate_q expect_mem[longint unsigned];

    // Source ranges in use, to catch a test that writes its own sources
    longint unsigned source_lo[NODES][$];
    longint unsigned source_hi[NODES][$];

    // Packet assembly per node and VC
    logic [255:0] packet_beats[NODES][2][$];

    // Statistics
    int accepted_total;
    int packets_total;
    longint payload_bytes[NODES];

    function new();
      errors = 0;
      cycle = 0;
      accepted_total = 0;
      packets_total = 0;
      for (int n = 0; n < NODES; n++) begin
        payload_bytes[n] = 0;
        reset_node_state(n);
      end
    endfunction

    function void error(string text);
      errors++;
      if (errors <= max_errors) $display("[%0d] ERROR model: %s", cycle, text);
    endfunction

    function void reset_node_state(int node);
      global_enable[node] = 0;
      for (int c = 0; c < CW_NUM_CTX; c++) begin
        ctx_enable[node][c] = 0;
        ctx_priv[node][c] = 0;
        ctx_inc[node][c] = 0;
      end
      counts[node] = '{default: 0};
      error_events[node].delete();
      packet_beats[node][0].delete();
      packet_beats[node][1].delete();
    endfunction

    function void clear_counts(int node);
      counts[node] = '{default: 0};
      error_events[node].delete();
    endfunction

    function longint unsigned key(int node, longint unsigned addr);
      return (longint'(node) << 48) | (addr & 48'hffff_ffff_ffff);
    endfunction

    function bit overlaps(longint unsigned lo, longint unsigned hi, ref longint unsigned range_lo[$],
                          ref longint unsigned range_hi[$]);
      foreach (range_lo[i]) if (lo < range_hi[i] && hi > range_lo[i]) return 1;
      return 0;
    endfunction

    // Byte the command puts at one destination address
    function byte unsigned command_byte(int id, longint unsigned addr);
      longint unsigned offset = addr - commands[id].dst_addr;
      if (commands[id].cmd == CW_CMD_IMM_PUT) return commands[id].data[offset*8+:8];
      return init_byte(commands[id].src_node, commands[id].src_addr + offset);
    endfunction

    // Apply a command's bytes to the expected image
    function void apply_writes(int id, bit definite);
      int unsigned writer = (commands[id].src_node * CW_NUM_CTX + commands[id].src_ctx + 1) << 8;
      for (int i = 0; i < commands[id].len; i++) begin
        longint unsigned k = key(commands[id].dst_node, commands[id].dst_addr + i);
        int unsigned entry = writer | command_byte(id, commands[id].dst_addr + i);
        if (!expect_mem.exists(k))
          expect_mem[k].push_back(init_byte(commands[id].dst_node, commands[id].dst_addr + i));
        if (definite) begin
          for (int j = expect_mem[k].size() - 1; j >= 0; j--)
            if ((expect_mem[k][j] >> 8) == 0 || (expect_mem[k][j] >> 8) == (writer >> 8))
              expect_mem[k].delete(j);
        end
        expect_mem[k].push_back(entry);
      end
    endfunction

    function void retire_writer(int id);
      int node = commands[id].dst_node;
      foreach (active_writers[node][i])
        if (active_writers[node][i] == id) begin
          active_writers[node].delete(i);
          break;
        end
    endfunction

    function void set_enable(int node, bit enable);
      global_enable[node] = enable;
    endfunction

    function void set_ctx(int node, int ctx, bit enable, bit priv, logic [7:0] inc);
      ctx_enable[node][ctx] = enable;
      ctx_priv[node][ctx] = priv;
      ctx_inc[node][ctx] = inc;
    endfunction

    // Predict the response to one doorbell and register what it starts
    function logic [1:0] doorbell(int node, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst, logic [31:0] strb, logic [127:0] data);
      command_t command;
      int src_ctx = int'(addr[CW_DB_SRC_CTX_LSB+:CW_CTX_W]);
      int cmd = int'(addr[CW_DB_CMD_LSB+:CW_CMD_W]);
      bit mgmt = addr[CW_DB_MGMT_BIT];
      bit bypass = addr[CW_DB_BYPASS_BIT];
      bit ok;
      ok = len == 0 && size == CW_DB_AWSIZE && burst != 2'b11 && strb == CW_DB_WSTRB &&
          addr[5:0] == 0;
      ok &= global_enable[node] && ctx_enable[node][src_ctx];
      if ((mgmt || bypass) && !ctx_priv[node][src_ctx]) ok = 0;
      if (cmd != CW_CMD_PUT && cmd != CW_CMD_IMM_PUT) ok = 0;
      if (!bypass) ok = 0;
      if (!ok) begin
        counts[node].db_reject++;
        return CW_AXI_RESP_SLVERR;
      end

      // Decode the accepted command
      command.id = commands.size();
      command.src_node = node;
      command.dst_node = int'(addr[CW_DB_DST_NODE_LSB+:CW_NODE_W]);
      command.cmd = cmd;
      command.mgmt = mgmt;
      command.irq = addr[CW_DB_IRQ_BIT];
      command.bypass = bypass;
      command.priv = ctx_priv[node][src_ctx];
      command.ntf = int'(addr[CW_DB_NTF_EN_LSB+:CW_NTF_EN_W]);
      command.src_ctx = src_ctx;
      command.dst_ctx = int'(addr[CW_DB_DST_CTX_LSB+:CW_CTX_W]);
      command.inc = ctx_inc[node][src_ctx];
      command.data = data;
      command.abort = 0;
      command.uncertain = 0;
      command.writes = 0;
      command.done = 0;
      command.packet_seen = 0;
      command.accept_cycle = cycle;
      command.err = 0;
      if (cmd == CW_CMD_PUT) begin
        command.src_addr = data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W];
        command.dst_addr = data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W];
        command.len = int'(data[CW_CD_LEN_LSB+:CW_LEN_W]);
      end else begin
        command.src_addr = 0;
        command.dst_addr = data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W];
        command.len = int'(data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W]);
      end
      if (command.dst_node >= NODES) error($sformatf("test sent to missing node %0d", command.dst_node));

      // Predict origin checks
      command.outcome = OUT_ACK;
      if (cmd == CW_CMD_PUT) begin
        longint unsigned first_end;
        if (command.len == 0 || command.len > CW_MAX_LEN) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end else if ((command.src_addr & 12'hfff) + command.len > 4096 ||
                     (command.dst_addr & 12'hfff) + command.len > 4096) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_PAGE_CROSS;
        end else begin
          first_end = (command.src_addr | 255) + 1;
          if (first_end > command.src_addr + command.len)
            first_end = command.src_addr + command.len;
          if (overlaps(command.src_addr, first_end, read_error_lo[node], read_error_hi[node]))
          begin
            command.outcome = OUT_ORIGIN;
            command.err = CW_ERR_READ;
          end else if (overlaps(command.src_addr, command.src_addr + command.len,
                                read_error_lo[node], read_error_hi[node])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_READ;
            command.abort = 1;
          end
        end
      end else begin
        if (command.len == 0 || command.len > 8 || (command.dst_addr & 7) + command.len > 8) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end
      end

      // Predict destination checks
      if (command.outcome == OUT_ACK && command.dst_node < NODES) begin
        int d = command.dst_node;
        if (mgmt) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_UNSUPPORTED;
        end else if (!global_enable[d]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_NODE_DISABLED;
        end else if (!ctx_enable[d][command.dst_ctx]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_CTX_DISABLED;
        end else if (overlaps(command.dst_addr, command.dst_addr + command.len,
                              write_error_lo[d], write_error_hi[d])) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_WRITE;
          command.writes = 1;
        end else begin
          command.writes = 1;
        end
      end
      if (command.outcome == OUT_NACK && command.err == CW_ERR_READ) command.writes = 1;

      // Check the test keeps sources and destinations apart
      if (cmd == CW_CMD_PUT && command.outcome != OUT_ORIGIN) begin
        source_lo[node].push_back(command.src_addr);
        source_hi[node].push_back(command.src_addr + command.len);
      end
      if (command.writes && overlaps(command.dst_addr, command.dst_addr + command.len,
                                     source_lo[command.dst_node], source_hi[command.dst_node]))
        error($sformatf("test bug: command %0d writes a source range", command.id));

      commands.push_back(command);
      accepted_total++;

      // Register expected traffic and counts
      case (command.outcome)
        OUT_ORIGIN: begin
          counts[node].local_err++;
          error_events[node].push_back('{command.err, src_ctx, cmd, 0, command.dst_node,
                                          command.src_addr, command.dst_addr});
          commands[command.id].done = 1;
        end
        OUT_NACK: begin
          counts[node].nack_rx++;
          counts[command.dst_node].nack_tx++;
          if (command.abort) counts[command.dst_node].abort_rx++;
          error_events[node].push_back('{command.err, src_ctx, cmd, 1, command.dst_node,
                                          command.dst_addr, command.dst_addr});
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
        default: begin
          counts[node].ack_rx++;
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
      endcase
      if (command.writes) active_writers[command.dst_node].push_back(command.id);
      return CW_AXI_RESP_OKAY;
    endfunction

    // Check one host write beat against the commands that may write there
    function void host_write(int node, longint unsigned line_addr, logic [31:0] strb,
                             logic [255:0] data);
      int lane = 0;
      while (lane < 32) begin
        int run_end;
        bit found = 0;
        if (!strb[lane]) begin
          lane++;
          continue;
        end
        run_end = lane;
        while (run_end < 32 && strb[run_end]) run_end++;
        for (int i = active_writers[node].size() - 1; i >= 0 && !found; i--) begin
          int id = active_writers[node][i];
          bit match = 1;
          if (line_addr + lane < commands[id].dst_addr ||
              line_addr + run_end > commands[id].dst_addr + commands[id].len)
            continue;
          for (int b = lane; b < run_end && match; b++)
            if (data[b*8+:8] != command_byte(id, line_addr + b)) match = 0;
          found = match;
        end
        if (!found)
          error($sformatf("node %0d write %h bytes %0d..%0d matches no command (data %h)", node,
                          line_addr, lane, run_end - 1, data));
        lane = run_end;
      end
    endfunction

    function longint unsigned field(logic [255:0] data, int lsb, int width);
      longint unsigned value = 0;
      for (int i = 0; i < width; i++) value[i] = data[lsb+i];
      return value;
    endfunction

    function void check_field(int id, string name, logic [255:0] data, int lsb, int width,
                              longint unsigned expected);
      longint unsigned seen = field(data, lsb, width);
      if (seen != expected)
        error($sformatf("command %0d header %s = %0h, expected %0h", id, name, seen, expected));
    endfunction

    // Observe one egress beat of a node
    function void egress_beat(int node, bit vc, logic [255:0] data, bit head, bit tail, bit abort);
      if (head) packet_beats[node][vc].delete();
      packet_beats[node][vc].push_back(data);
      if (tail) begin
        if (vc == CW_VC_REQ) request_packet(node, abort);
        else response_packet(node, abort);
        packet_beats[node][vc].delete();
      end
    endfunction

    function void request_packet(int node, bit abort);
      logic [255:0] header = packet_beats[node][0][0];
      int id;
      int beats;
      packets_total++;
      if (request_expect[node].size() == 0) begin
        error($sformatf("node %0d sent an unexpected request packet, type %0d", node,
                        header[3:0]));
        return;
      end
      id = request_expect[node].pop_front();
      commands[id].packet_seen = 1;

      // Check the request header
      check_field(id, "TYPE", header, CW_HDR_TYPE_LSB, 4,
                  commands[id].cmd == CW_CMD_PUT ? CW_PKT_PUT : CW_PKT_IMM_PUT);
      check_field(id, "DST_NODE", header, CW_HDR_DST_NODE_LSB, CW_NODE_W, commands[id].dst_node);
      check_field(id, "SRC_NODE", header, CW_HDR_SRC_NODE_LSB, CW_NODE_W, node);
      check_field(id, "DST_CTX", header, CW_HDR_DST_CTX_LSB, CW_CTX_W, commands[id].dst_ctx);
      check_field(id, "SRC_CTX", header, CW_HDR_SRC_CTX_LSB, CW_CTX_W, commands[id].src_ctx);
      check_field(id, "INC", header, CW_HDR_INC_LSB, CW_INC_W, commands[id].inc);
      check_field(id, "MGMT", header, CW_HDR_MGMT_BIT, 1, commands[id].mgmt);
      check_field(id, "PRIV", header, CW_HDR_PRIV_BIT, 1, commands[id].priv);
      check_field(id, "IRQ", header, CW_HDR_IRQ_BIT, 1, commands[id].irq);
      check_field(id, "BYPASS", header, CW_HDR_BYPASS_BIT, 1, commands[id].bypass);
      check_field(id, "NTF_EN", header, CW_HDR_NTF_EN_LSB, CW_NTF_EN_W, commands[id].ntf);
      check_field(id, "CMD", header, CW_HDR_CMD_LSB, CW_CMD_W, commands[id].cmd);
      check_field(id, "LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
      check_field(id, "DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W, commands[id].dst_addr);
      if (commands[id].cmd == CW_CMD_PUT)
        check_field(id, "SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                    commands[id].src_addr);
      check_field(id, "TAG", header, CW_HDR_TAG_LSB, CW_TAG_W, 0);
      check_field(id, "GEN", header, CW_HDR_GEN_LSB, CW_GEN_W, 0);
      check_field(id, "OFS", header, CW_HDR_OFS_LSB, CW_OFS_W, 0);
      check_field(id, "ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);

      // Check framing and payload
      if (commands[id].cmd == CW_CMD_PUT) begin
        int first = int'(commands[id].dst_addr & 31);
        int payload = (first + commands[id].len + 31) / 32;
        beats = 2 + payload + (payload % 2);
      end else begin
        beats = 2;
        if (packet_beats[node][0].size() > 1 &&
            packet_beats[node][0][1][63:0] != commands[id].data[63:0])
          error($sformatf("command %0d immediate value %h, expected %h", id,
                          packet_beats[node][0][1][63:0], commands[id].data[63:0]));
      end
      if (abort != commands[id].abort)
        error($sformatf("command %0d packet abort %0d, expected %0d", id, abort,
                        commands[id].abort));
      if (!abort && packet_beats[node][0].size() != beats)
        error($sformatf("command %0d packet has %0d beats, expected %0d", id,
                        packet_beats[node][0].size(), beats));
      if (abort && packet_beats[node][0].size() > beats)
        error($sformatf("command %0d aborted packet has %0d beats, more than %0d", id,
                        packet_beats[node][0].size(), beats));
      if (!abort && commands[id].cmd == CW_CMD_PUT) begin
        longint unsigned base = commands[id].dst_addr & ~longint'(31);
        int bad = 0;
        for (int k = 2; k < packet_beats[node][0].size(); k++)
          for (int lane = 0; lane < 32; lane++) begin
            longint unsigned addr = base + 32 * (k - 2) + lane;
            if (addr >= commands[id].dst_addr && addr < commands[id].dst_addr + commands[id].len)
              if (packet_beats[node][0][k][lane*8+:8] != command_byte(id, addr)) bad++;
          end
        if (bad > 0) error($sformatf("command %0d payload has %0d wrong bytes", id, bad));
        payload_bytes[node] += commands[id].len;
      end
    endfunction

    function void response_packet(int node, bit abort);
      logic [255:0] header = packet_beats[node][1][0];
      int type_code = int'(header[CW_HDR_TYPE_LSB+:4]);
      int origin = int'(field(header, CW_HDR_DST_NODE_LSB, CW_NODE_W));
      int origin_ctx = int'(field(header, CW_HDR_DST_CTX_LSB, CW_CTX_W));
      longint unsigned dst_addr = field(header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W);
      int len = int'(field(header, CW_HDR_LEN_LSB, CW_LEN_W));
      int cmd = int'(field(header, CW_HDR_CMD_LSB, CW_CMD_W));
      int id = -1;
      packets_total++;
      if (abort || packet_beats[node][1].size() != 2)
        error($sformatf("node %0d response packet abort %0d beats %0d", node, abort,
                        packet_beats[node][1].size()));
      if (type_code != CW_PKT_ACK && type_code != CW_PKT_NACK) begin
        error($sformatf("node %0d sent response type %0h", node, type_code));
        return;
      end

      // Match the oldest command waiting for this reply
      foreach (response_expect[node][i]) begin
        int c = response_expect[node][i];
        if (commands[c].src_node == origin && commands[c].src_ctx == origin_ctx &&
            commands[c].dst_addr == dst_addr && commands[c].len == len && commands[c].cmd == cmd)
        begin
          id = c;
          response_expect[node].delete(i);
          break;
        end
      end
      if (id < 0) begin
        foreach (uncertain_ids[i]) begin
          int c = uncertain_ids[i];
          if (commands[c].dst_node == node && commands[c].src_node == origin &&
              commands[c].src_ctx == origin_ctx && commands[c].dst_addr == dst_addr &&
              commands[c].len == len && commands[c].cmd == cmd) begin
            uncertain_ids.delete(i);
            return;
          end
        end
        error($sformatf("node %0d sent %s to node %0d ctx %0d addr %h len %0d with no command",
                        node, type_code == CW_PKT_ACK ? "ACK" : "NACK", origin, origin_ctx,
                        dst_addr, len));
        return;
      end

      // Check the reply against the prediction
      if (commands[id].outcome == OUT_ACK && type_code != CW_PKT_ACK)
        error($sformatf("command %0d answered NACK %s, expected ACK", id,
                        err_name(int'(field(header, CW_HDR_ERR_LSB, CW_ERR_W)))));
      if (commands[id].outcome == OUT_NACK && type_code != CW_PKT_NACK)
        error($sformatf("command %0d answered ACK, expected NACK %s", id,
                        err_name(commands[id].err)));
      check_field(id, "reply SRC_NODE", header, CW_HDR_SRC_NODE_LSB, CW_NODE_W, node);
      check_field(id, "reply SRC_CTX", header, CW_HDR_SRC_CTX_LSB, CW_CTX_W,
                  commands[id].dst_ctx);
      check_field(id, "reply INC", header, CW_HDR_INC_LSB, CW_INC_W, commands[id].inc);
      check_field(id, "reply TAG", header, CW_HDR_TAG_LSB, CW_TAG_W, 0);
      check_field(id, "reply GEN", header, CW_HDR_GEN_LSB, CW_GEN_W, 0);
      check_field(id, "reply ERR", header, CW_HDR_ERR_LSB, CW_ERR_W,
                  commands[id].outcome == OUT_NACK ? commands[id].err : 0);
      commands[id].done = 1;
      if (commands[id].writes) begin
        apply_writes(id, commands[id].outcome == OUT_ACK);
        retire_writer(id);
      end
    endfunction

    // Account for a reply the origin drops because its context changed in flight
    function void reply_dropped(int id);
      int node = commands[id].src_node;
      if (commands[id].outcome == OUT_NACK) begin
        counts[node].nack_rx--;
        for (int i = error_events[node].size() - 1; i >= 0; i--)
          if (error_events[node][i].remote && error_events[node][i].code == commands[id].err &&
              error_events[node][i].ctx == commands[id].src_ctx &&
              error_events[node][i].addr == commands[id].dst_addr) begin
            error_events[node].delete(i);
            break;
          end
      end else if (commands[id].outcome == OUT_ACK) begin
        counts[node].ack_rx--;
      end else begin
        error($sformatf("command %0d has no reply to drop", id));
        return;
      end
      counts[node].stale_drop++;
    endfunction

    // Forget what a node reset loses
    function void node_reset(int node);
      int already = uncertain_ids.size();
      for (int n = 0; n < NODES; n++) begin
        for (int i = request_expect[n].size() - 1; i >= 0; i--) begin
          int id = request_expect[n][i];
          if (n == node) begin
            make_uncertain(id);
            request_expect[n].delete(i);
          end else if (commands[id].dst_node == node) begin
            make_uncertain(id);
          end
        end
        for (int i = response_expect[n].size() - 1; i >= 0; i--) begin
          int id = response_expect[n][i];
          if (commands[id].src_node == node || commands[id].dst_node == node) make_uncertain(id);
        end
      end
      reset_node_state(node);
      if (uncertain_ids.size() > already)
        $display("[%0d] node %0d reset: %0d commands in flight may or may not complete", cycle, node,
                 uncertain_ids.size() - already);
    endfunction

    function void make_uncertain(int id);
      if (commands[id].uncertain || commands[id].done) return;
      commands[id].uncertain = 1;
      uncertain_ids.push_back(id);
      foreach (response_expect[commands[id].dst_node][i])
        if (response_expect[commands[id].dst_node][i] == id) begin
          response_expect[commands[id].dst_node].delete(i);
          break;
        end
      if (commands[id].cmd == CW_CMD_PUT || commands[id].cmd == CW_CMD_IMM_PUT) begin
        if (!commands[id].writes) begin
          commands[id].writes = 1;
          active_writers[commands[id].dst_node].push_back(id);
        end
        apply_writes(id, 0);
      end
    endfunction

    // Count what is still owed
    function int pending();
      int total = 0;
      for (int n = 0; n < NODES; n++)
        total += request_expect[n].size() + response_expect[n].size();
      return total;
    endfunction

    function void report_pending();
      for (int n = 0; n < NODES; n++) begin
        foreach (request_expect[n][i])
          if (i < 5)
            error($sformatf("command %0d from node %0d: request packet never sent",
                            request_expect[n][i], n));
        foreach (response_expect[n][i])
          if (i < 5)
            error($sformatf("command %0d to node %0d: no ACK or NACK", response_expect[n][i], n));
      end
    endfunction

    // Check one expected byte against the host memory
    function bit byte_allowed(int node, longint unsigned addr, byte unsigned actual);
      longint unsigned k = key(node, addr);
      if (!expect_mem.exists(k)) return 0;
      foreach (expect_mem[k][i]) if (expect_mem[k][i][7:0] == actual) return 1;
      return 0;
    endfunction

    function bit byte_expected(int node, longint unsigned addr);
      return expect_mem.exists(key(node, addr));
    endfunction

    function void expected_addresses(int node, ref longint unsigned addrs[$]);
      longint unsigned k;
      addrs.delete();
      if (expect_mem.first(k))
        do if ((k >> 48) == longint'(node)) addrs.push_back(k & 48'hffff_ffff_ffff);
        while (expect_mem.next(k));
    endfunction

  endclass

endpackage
