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
    int tag;
    int gen;
    bit tag_seen;
    int next_offset;
    logic [63:0] old_value;
    bit old_seen;
    bit ack_seen;
    ntf_expect_e ntf_kind;
    int ntf_err;
    int ntf_seen;
    bit late;
    bit stale;
    bit orphan;
    bit lost;
    bit ended;
    bit failed;
    longint reply_cycle;
    int bytes_written;
  } command_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit busy;
  } slot_write_t;

  typedef struct {
    int code;
    int ctx;
    int cmd;
    bit remote;
    int peer;
    longint unsigned addr;
    longint unsigned alt_addr;
    int range_len;
  } error_event_t;

  typedef struct {
    int db_reject;
    int local_err;
    int nack_tx;
    int nack_rx;
    int ack_rx;
    int stale_drop;
    int abort_rx;
    int late_drop;
    int late_drop_slack;
  } counts_t;

  class cw_tb_model;
    typedef int unsigned candidate_q[$];

    longint cycle;
    int errors;
    int max_errors = 40;

    bit verbose = 0;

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

    // Tags in use at each origin, and the get and atomic bookkeeping
    int tag_owner[NODES][int];
    int ntf_open[NODES][$];
    slot_write_t response_writes[NODES][CW_CMPRSP_WSLOTS];
    bit amo_words[longint unsigned];
    int ntf_total;
    int words_checked;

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
      tag_owner[node].delete();
      for (int s = 0; s < CW_CMPRSP_WSLOTS; s++) response_writes[node][s] = '{0, 0, 0};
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

    function bit is_get(int id);
      return commands[id].cmd == CW_CMD_GET;
    endfunction

    function bit is_put_type(int id);
      return commands[id].cmd == CW_CMD_PUT || commands[id].cmd == CW_CMD_IMM_PUT;
    endfunction

    // Node whose memory the command writes
    function int write_node(int id);
      return is_get(id) ? commands[id].src_node : commands[id].dst_node;
    endfunction

    // Source byte of a get as the remote memory may hold it
    function bit source_allowed(int id, longint unsigned local_addr, byte unsigned value);
      longint unsigned remote = commands[id].src_addr + (local_addr - commands[id].dst_addr);
      longint unsigned k = key(commands[id].dst_node, remote);
      if (!expect_mem.exists(k)) return value == init_byte(commands[id].dst_node, remote);
      foreach (expect_mem[k][i]) if (expect_mem[k][i][7:0] == value) return 1;
      return 0;
    endfunction

    function void source_candidates(int id, longint unsigned local_addr, ref byte unsigned values[$]);
      longint unsigned remote = commands[id].src_addr + (local_addr - commands[id].dst_addr);
      longint unsigned k = key(commands[id].dst_node, remote);
      values.delete();
      if (!expect_mem.exists(k)) values.push_back(init_byte(commands[id].dst_node, remote));
      else foreach (expect_mem[k][i]) values.push_back(expect_mem[k][i][7:0]);
    endfunction

    // Byte the command puts at one destination address
    function byte unsigned command_byte(int id, longint unsigned addr);
      longint unsigned offset = addr - commands[id].dst_addr;
      if (commands[id].cmd == CW_CMD_IMM_PUT) return commands[id].data[offset*8+:8];
      return init_byte(commands[id].src_node, commands[id].src_addr + offset);
    endfunction

    function bit command_byte_ok(int id, longint unsigned addr, byte unsigned value);
      if (is_atomic(commands[id].cmd)) return 1;
      if (is_get(id)) return source_allowed(id, addr, value);
      return value == command_byte(id, addr);
    endfunction

    // Apply a command's bytes to the expected image
    function void apply_range(int id, longint unsigned lo, longint unsigned hi, bit definite);
      int node = write_node(id);
      int unsigned writer = is_get(id) ? (32'h400 + id) << 8 :
          (commands[id].src_node * CW_NUM_CTX + commands[id].src_ctx + 1) << 8;
      for (longint unsigned a = lo; a < hi; a++) begin
        longint unsigned k = key(node, a);
        byte unsigned values[$];
        if (is_get(id)) source_candidates(id, a, values);
        else values.push_back(command_byte(id, a));
        if (!expect_mem.exists(k)) expect_mem[k].push_back(init_byte(node, a));
        if (definite) begin
          for (int j = expect_mem[k].size() - 1; j >= 0; j--)
            if ((expect_mem[k][j] >> 8) == 0 || (expect_mem[k][j] >> 8) == (writer >> 8))
              expect_mem[k].delete(j);
        end
        foreach (values[v]) expect_mem[k].push_back(writer | values[v]);
      end
    endfunction

    function void apply_writes(int id, bit definite);
      apply_range(id, commands[id].dst_addr, commands[id].dst_addr + commands[id].len, definite);
    endfunction

    function void retire_writer(int id);
      int node = write_node(id);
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

    function bit command_supported(int cmd);
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_IMM_PUT) return 1;
      return cmd == CW_CMD_GET || is_atomic(cmd);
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
      if (!command_supported(cmd)) ok = 0;
      if (!bypass) ok = 0;
      if (!ok) begin
        counts[node].db_reject++;
        return CW_AXI_RESP_SLVERR;
      end

      // Decode the accepted command
      command = '{outcome: OUT_NONE, ntf_kind: NTF_NONE, default: 0};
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
      command.accept_cycle = cycle;
      command.ntf_kind = NTF_NONE;
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_GET) begin
        command.src_addr = data[CW_CD_SRC_ADDR_LSB+:CW_ADDR_W];
        command.dst_addr = data[CW_CD_DST_ADDR_LSB+:CW_ADDR_W];
        command.len = int'(data[CW_CD_LEN_LSB+:CW_LEN_W]);
      end else if (cmd == CW_CMD_IMM_PUT) begin
        command.src_addr = 0;
        command.dst_addr = data[CW_CD_IMM_ADDR_LSB+:CW_ADDR_W];
        command.len = int'(data[CW_CD_IMM_LEN_LSB+:CW_CD_IMM_LEN_W]);
      end else begin
        command.src_addr = 0;
        command.dst_addr = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];
        command.len = (cmd == CW_CMD_CAS) ? 4 : 8;
      end
      if (command.dst_node >= NODES) error($sformatf("test sent to missing node %0d", command.dst_node));

      // Predict origin checks
      command.outcome = OUT_ACK;
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_GET) begin
        longint unsigned first_end;
        if (command.len == 0 || command.len > CW_MAX_LEN) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end else if ((command.src_addr & 12'hfff) + command.len > 4096 ||
                     (command.dst_addr & 12'hfff) + command.len > 4096) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_PAGE_CROSS;
        end else if (cmd == CW_CMD_PUT) begin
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
      end else if (cmd == CW_CMD_IMM_PUT) begin
        if (command.len == 0 || command.len > 8 || (command.dst_addr & 7) + command.len > 8) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end
      end else if ((command.dst_addr & (command.len - 1)) != 0) begin
        command.outcome = OUT_ORIGIN;
        command.err = CW_ERR_BAD_ALIGN;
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
        end else if (cmd == CW_CMD_GET) begin
          command.writes = 1;
          if (overlaps(command.src_addr, command.src_addr + command.len, read_error_lo[d],
                       read_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_READ;
          end else if (overlaps(command.dst_addr, command.dst_addr + command.len,
                                write_error_lo[node], write_error_hi[node])) begin
            command.outcome = OUT_LOCAL;
            command.err = CW_ERR_WRITE;
          end
        end else if (is_atomic(cmd)) begin
          command.writes = 1;
          if (overlaps(command.dst_addr, command.dst_addr + command.len, read_error_lo[d],
                       read_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_READ;
          end else if (overlaps(command.dst_addr, command.dst_addr + command.len,
                                write_error_lo[d], write_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_WRITE;
          end
        end else if (overlaps(command.dst_addr, command.dst_addr + command.len,
                              write_error_lo[d], write_error_hi[d])) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_WRITE;
          command.writes = 1;
        end else begin
          command.writes = 1;
        end
      end
      if (command.outcome == OUT_NACK && command.err == CW_ERR_READ && is_put_type(command.id))
        command.writes = 1;

      // Predict the entry on the notification request bus
      if (command.outcome == OUT_NACK || command.outcome == OUT_LOCAL) begin
        command.ntf_kind = NTF_ERR;
        command.ntf_err = command.err;
      end else if (command.outcome == OUT_ACK &&
                   (is_atomic(cmd) || (cmd == CW_CMD_GET && command.ntf[CW_NTF_EN_CMP]))) begin
        command.ntf_kind = NTF_CMP;
      end

      // Check the test keeps sources and destinations apart
      if ((cmd == CW_CMD_PUT || cmd == CW_CMD_GET) && command.outcome != OUT_ORIGIN) begin
        int src_node = (cmd == CW_CMD_GET) ? command.dst_node : node;
        source_lo[src_node].push_back(command.src_addr);
        source_hi[src_node].push_back(command.src_addr + command.len);
      end
      commands.push_back(command);
      accepted_total++;
      if (command.writes && !is_atomic(cmd) &&
          overlaps(command.dst_addr, command.dst_addr + command.len,
                   source_lo[write_node(command.id)], source_hi[write_node(command.id)]))
        error($sformatf("test bug: command %0d writes a source range", command.id));
      if (is_atomic(cmd) && command.outcome != OUT_ORIGIN)
        amo_words[key(command.dst_node, command.dst_addr & ~longint'(7))] = 1;

      // Register expected traffic and counts
      case (command.outcome)
        OUT_ORIGIN: begin
          counts[node].local_err++;
          error_events[node].push_back('{command.err, src_ctx, cmd, 0, command.dst_node,
                                          command.src_addr, command.dst_addr, 0});
          commands[command.id].done = 1;
          commands[command.id].ended = 1;
        end
        OUT_NACK: begin
          counts[node].nack_rx++;
          counts[command.dst_node].nack_tx++;
          if (command.abort) counts[command.dst_node].abort_rx++;
          error_events[node].push_back('{command.err, src_ctx, cmd, 1, command.dst_node,
                                          command.dst_addr, command.dst_addr, 0});
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
        OUT_LOCAL: begin
          longint unsigned first_bad = command.dst_addr;
          while (!overlaps(first_bad, first_bad + 1, write_error_lo[node], write_error_hi[node]))
            first_bad++;
          counts[node].late_drop_slack += int'(((command.dst_addr + command.len - 1) >> 8) -
                                                (first_bad >> 8));
          counts[node].local_err++;
          error_events[node].push_back('{command.err, src_ctx, cmd, 0, command.dst_node,
                                          command.dst_addr, command.src_addr, command.len});
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
        default: begin
          if (is_put_type(command.id)) counts[node].ack_rx++;
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
      endcase
      if (command.writes) active_writers[write_node(command.id)].push_back(command.id);
      if (command.ntf_kind != NTF_NONE) ntf_open[node].push_back(command.id);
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
            if (!command_byte_ok(id, line_addr + b, data[b*8+:8])) match = 0;
          found = match;
          if (found && is_get(id)) commands[id].bytes_written += run_end - lane;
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

      // Take the tag at the head, because a refusal can come back before the tail leaves
      if (head && vc == CW_VC_REQ && request_expect[node].size() > 0)
        take_tag(node, request_expect[node][0], data);
      if (tail) begin
        if (vc == CW_VC_REQ) request_packet(node, abort);
        else response_packet(node, abort);
        packet_beats[node][vc].delete();
      end
    endfunction

    function logic [3:0] request_type(int cmd);
      case (cmd)
        CW_CMD_PUT: return CW_PKT_PUT;
        CW_CMD_IMM_PUT: return CW_PKT_IMM_PUT;
        CW_CMD_GET: return CW_PKT_GET_REQ;
        default: return CW_PKT_AMO_REQ;
      endcase
    endfunction

    // Record the tag of a request and check it was free
    function void take_tag(int node, int id, logic [255:0] header);
      int tag = int'(field(header, CW_HDR_TAG_LSB, CW_TAG_W));
      int gen = int'(field(header, CW_HDR_GEN_LSB, CW_GEN_W));
      commands[id].tag = tag;
      commands[id].gen = gen;
      commands[id].tag_seen = 1;
      if (tag_owner[node].exists(tag)) begin
        int previous = tag_owner[node][tag];
        int same = commands[previous].gen;
        int next = (commands[previous].gen + 1) % 256;
        if (commands[previous].uncertain || commands[previous].orphan) begin
          if (gen != same && gen != next)
            error($sformatf("command %0d tag %0d generation %0d, previous owner %0d had %0d", id,
                            tag, gen, previous, same));
        end else if (!commands[previous].ended) begin
          error($sformatf("command %0d took tag %0d while command %0d still holds it", id, tag,
                          previous));
        end else if (gen != (commands[previous].failed ? next : same)) begin
          error($sformatf("command %0d tag %0d generation %0d, expected %0d after command %0d %s",
                          id, tag, gen, commands[previous].failed ? next : same, previous,
                          commands[previous].failed ? "failed" : "succeeded"));
        end
      end else if (gen != 0) begin
        error($sformatf("command %0d first use of tag %0d since reset has generation %0d", id, tag,
                        gen));
      end
      tag_owner[node][tag] = id;
    endfunction

    function void request_packet(int node, bit abort);
      logic [255:0] header = packet_beats[node][0][0];
      int id;
      int beats;
      int cmd;
      packets_total++;
      if (request_expect[node].size() == 0) begin
        error($sformatf("node %0d sent an unexpected request packet, type %0d", node,
                        header[3:0]));
        return;
      end
      id = request_expect[node].pop_front();
      cmd = commands[id].cmd;
      commands[id].packet_seen = 1;
      if (verbose)
        $display("[%0d] trace node %0d request type %0h tag %0d gen %0d for command %0d", cycle, node,
                 header[3:0], field(header, CW_HDR_TAG_LSB, CW_TAG_W),
                 field(header, CW_HDR_GEN_LSB, CW_GEN_W), id);

      // Check the request header
      check_field(id, "TYPE", header, CW_HDR_TYPE_LSB, 4, request_type(cmd));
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
      check_field(id, "CMD", header, CW_HDR_CMD_LSB, CW_CMD_W, cmd);
      check_field(id, "LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
      check_field(id, "DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W, commands[id].dst_addr);
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_GET)
        check_field(id, "SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                    commands[id].src_addr);
      if (is_atomic(cmd)) check_field(id, "SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W, 0);
      check_field(id, "TAG", header, CW_HDR_TAG_LSB, CW_TAG_W, commands[id].tag);
      check_field(id, "GEN", header, CW_HDR_GEN_LSB, CW_GEN_W, commands[id].gen);
      check_field(id, "OFS", header, CW_HDR_OFS_LSB, CW_OFS_W, 0);
      check_field(id, "ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);

      // Check framing and payload
      if (cmd == CW_CMD_PUT) begin
        int first = int'(commands[id].dst_addr & 31);
        int payload = (first + commands[id].len + 31) / 32;
        beats = 2 + payload + (payload % 2);
      end else begin
        beats = 2;
        if (cmd == CW_CMD_IMM_PUT && packet_beats[node][0].size() > 1 &&
            packet_beats[node][0][1][63:0] != commands[id].data[63:0])
          error($sformatf("command %0d immediate value %h, expected %h", id,
                          packet_beats[node][0][1][63:0], commands[id].data[63:0]));
        if (cmd != CW_CMD_IMM_PUT && packet_beats[node][0].size() > 1 &&
            packet_beats[node][0][1][127:0] != commands[id].data)
          error($sformatf("command %0d second beat %h, expected the command data %h", id,
                          packet_beats[node][0][1][127:0], commands[id].data));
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
      if (!abort && cmd == CW_CMD_PUT) begin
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

    // Find the command a reply belongs to, by tag
    function bit reply_matches(int c, int node, logic [255:0] header);
      int origin = int'(field(header, CW_HDR_DST_NODE_LSB, CW_NODE_W));
      int origin_ctx = int'(field(header, CW_HDR_DST_CTX_LSB, CW_CTX_W));
      if (commands[c].dst_node != node || commands[c].src_node != origin ||
          commands[c].src_ctx != origin_ctx)
        return 0;
      return commands[c].tag_seen &&
          commands[c].tag == int'(field(header, CW_HDR_TAG_LSB, CW_TAG_W)) &&
          commands[c].gen == int'(field(header, CW_HDR_GEN_LSB, CW_GEN_W)) &&
          commands[c].inc == header[CW_HDR_INC_LSB+:CW_INC_W];
    endfunction

    function void check_reply_echo(int id, int node, logic [255:0] header);
      check_field(id, "reply SRC_NODE", header, CW_HDR_SRC_NODE_LSB, CW_NODE_W, node);
      check_field(id, "reply SRC_CTX", header, CW_HDR_SRC_CTX_LSB, CW_CTX_W,
                  commands[id].dst_ctx);
      check_field(id, "reply INC", header, CW_HDR_INC_LSB, CW_INC_W, commands[id].inc);
      check_field(id, "reply CMD", header, CW_HDR_CMD_LSB, CW_CMD_W, commands[id].cmd);
      check_field(id, "reply IRQ", header, CW_HDR_IRQ_BIT, 1, commands[id].irq);
      check_field(id, "reply NTF_EN", header, CW_HDR_NTF_EN_LSB, CW_NTF_EN_W, commands[id].ntf);
    endfunction

    // Check one get response chunk and return its end offset, or -1 when it is wrong
    function int check_chunk(int id, int node, bit abort);
      logic [255:0] header = packet_beats[node][1][0];
      longint unsigned dst = commands[id].dst_addr;
      int offset = commands[id].next_offset;
      int chunk_end = int'(((dst + offset) | 255) + 1 - dst);
      int chunk_len;
      int payload;
      int bad = 0;
      longint unsigned base;
      if (chunk_end > commands[id].len) chunk_end = commands[id].len;
      chunk_len = chunk_end - offset;
      if (offset >= commands[id].len) begin
        error($sformatf("command %0d get response after its last chunk", id));
        return -1;
      end
      check_field(id, "chunk OFS", header, CW_HDR_OFS_LSB, CW_OFS_W, offset);
      check_field(id, "chunk LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, chunk_len);
      check_field(id, "chunk DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W, dst + offset);
      check_field(id, "chunk SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                  commands[id].src_addr + offset);
      check_field(id, "chunk ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);
      if (abort) return chunk_end;
      payload = int'(((dst + offset) & 31) + chunk_len + 31) / 32;
      if (packet_beats[node][1].size() != 2 + payload + payload % 2)
        error($sformatf("command %0d chunk at offset %0d has %0d beats, expected %0d", id, offset,
                        packet_beats[node][1].size(), 2 + payload + payload % 2));
      if (packet_beats[node][1].size() > 1 && packet_beats[node][1][1] != '0)
        error($sformatf("command %0d chunk second beat not zero", id));
      if (overlaps(commands[id].src_addr + offset, commands[id].src_addr + chunk_end,
                   read_error_lo[node], read_error_hi[node]))
        error($sformatf("command %0d sent a chunk at offset %0d whose source read fails", id,
                        offset));
      base = (dst + offset) & ~longint'(31);
      for (int k = 2; k < packet_beats[node][1].size() && k < 2 + payload; k++)
        for (int lane = 0; lane < 32; lane++) begin
          longint unsigned addr = base + 32 * (k - 2) + lane;
          if (addr >= dst + offset && addr < dst + chunk_end)
            if (!source_allowed(id, addr, packet_beats[node][1][k][lane*8+:8])) bad++;
        end
      if (bad > 0)
        error($sformatf("command %0d chunk at offset %0d has %0d wrong bytes", id, offset, bad));
      payload_bytes[node] += chunk_len;
      return chunk_end;
    endfunction

    function void response_packet(int node, bit abort);
      logic [255:0] header = packet_beats[node][1][0];
      int type_code = int'(header[CW_HDR_TYPE_LSB+:4]);
      int origin = int'(field(header, CW_HDR_DST_NODE_LSB, CW_NODE_W));
      int origin_ctx = int'(field(header, CW_HDR_DST_CTX_LSB, CW_CTX_W));
      int index = -1;
      int id = -1;
      bit expected_type;
      packets_total++;
      if (verbose)
        $display("[%0d] trace node %0d response type %0h to node %0d ctx %0d tag %0d gen %0d inc %h ofs %0d abort %0d",
                 cycle, node, type_code, origin, origin_ctx, field(header, CW_HDR_TAG_LSB, CW_TAG_W),
                 field(header, CW_HDR_GEN_LSB, CW_GEN_W), header[CW_HDR_INC_LSB+:CW_INC_W],
                 field(header, CW_HDR_OFS_LSB, CW_OFS_W), abort);
      if (!(type_code inside {CW_PKT_ACK, CW_PKT_NACK, CW_PKT_GET_RSP, CW_PKT_AMO_RSP})) begin
        error($sformatf("node %0d sent response type %0h", node, type_code));
        return;
      end

      // Match the oldest command waiting for this reply, then the uncertain ones
      foreach (response_expect[node][i])
        if (reply_matches(response_expect[node][i], node, header)) begin
          index = i;
          id = response_expect[node][i];
          break;
        end
      if (id < 0) begin
        foreach (uncertain_ids[i])
          if (reply_matches(uncertain_ids[i], node, header)) begin
            uncertain_reply(uncertain_ids[i], node, type_code, abort);
            return;
          end
        error($sformatf("node %0d sent response type %0h to node %0d ctx %0d tag %0d gen %0d addr %h len %0d with no command",
                        node, type_code, origin, origin_ctx,
                        field(header, CW_HDR_TAG_LSB, CW_TAG_W),
                        field(header, CW_HDR_GEN_LSB, CW_GEN_W),
                        field(header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W),
                        field(header, CW_HDR_LEN_LSB, CW_LEN_W)));
        foreach (commands[c])
          if (commands[c].src_node == origin && commands[c].src_ctx == origin_ctx &&
              commands[c].dst_node == node && commands[c].dst_addr ==
              field(header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W))
            $display("[%0d]   candidate command %0d cmd %0d tag %0d/%0d gen %0d inc %h uncertain %0d done %0d ended %0d",
                     cycle, c, commands[c].cmd, commands[c].tag_seen, commands[c].tag,
                     commands[c].gen, commands[c].inc, commands[c].uncertain, commands[c].done,
                     commands[c].ended);
        return;
      end
      check_reply_echo(id, node, header);
      if (abort && type_code != CW_PKT_GET_RSP)
        error($sformatf("command %0d reply type %0h cut with abort", id, type_code));

      // Check the reply type against the prediction
      case (commands[id].cmd)
        CW_CMD_GET: expected_type = type_code == CW_PKT_GET_RSP || type_code == CW_PKT_NACK;
        CW_CMD_PUT, CW_CMD_IMM_PUT: expected_type = type_code == CW_PKT_ACK ||
            type_code == CW_PKT_NACK;
        default: expected_type = type_code == CW_PKT_AMO_RSP || type_code == CW_PKT_NACK;
      endcase
      if (!expected_type) begin
        error($sformatf("command %0d (command code %0d) answered with packet type %0h", id,
                        commands[id].cmd, type_code));
        return;
      end
      if (type_code == CW_PKT_NACK) begin
        if (commands[id].outcome != OUT_NACK)
          error($sformatf("command %0d answered NACK %s, expected %s", id,
                          err_name(int'(field(header, CW_HDR_ERR_LSB, CW_ERR_W))),
                          commands[id].outcome == OUT_LOCAL ? "data" : "success"));
        check_field(id, "NACK ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, commands[id].err);
        check_field(id, "NACK LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
        check_field(id, "NACK DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                    commands[id].dst_addr);
        if (commands[id].cmd == CW_CMD_GET)
          check_field(id, "NACK SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                      commands[id].src_addr);
        if (packet_beats[node][1].size() != 2)
          error($sformatf("command %0d NACK has %0d beats", id, packet_beats[node][1].size()));
      end else if (type_code == CW_PKT_ACK) begin
        if (commands[id].outcome != OUT_ACK)
          error($sformatf("command %0d answered ACK, expected NACK %s", id,
                          err_name(commands[id].err)));
        check_field(id, "reply ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);
        check_field(id, "ACK LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
        check_field(id, "ACK DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                    commands[id].dst_addr);
        commands[id].ack_seen = 1;
        if (packet_beats[node][1].size() != 2)
          error($sformatf("command %0d ACK has %0d beats", id, packet_beats[node][1].size()));
      end else if (type_code == CW_PKT_AMO_RSP) begin
        if (commands[id].outcome == OUT_NACK)
          error($sformatf("command %0d answered with an atomic response, expected NACK %s", id,
                          err_name(commands[id].err)));
        check_field(id, "atomic ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);
        check_field(id, "atomic LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
        check_field(id, "atomic DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                    commands[id].dst_addr);
        check_field(id, "atomic SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W, 0);
        if (packet_beats[node][1].size() != 2) begin
          error($sformatf("command %0d atomic response has %0d beats", id,
                          packet_beats[node][1].size()));
        end else begin
          commands[id].old_value = packet_beats[node][1][1][63:0];
          commands[id].old_seen = 1;
          if (commands[id].cmd == CW_CMD_CAS && packet_beats[node][1][1][63:32] != 0)
            error($sformatf("command %0d compare-and-swap old value %h has upper bits set", id,
                            packet_beats[node][1][1][63:0]));
          if (packet_beats[node][1][1][255:128] != 0)
            error($sformatf("command %0d atomic response reserved bits set", id));
        end
      end else begin
        int chunk_end;
        if (commands[id].outcome == OUT_NACK && commands[id].err != CW_ERR_READ)
          error($sformatf("command %0d sent data, expected NACK %s", id,
                          err_name(commands[id].err)));
        chunk_end = check_chunk(id, node, abort);
        if (abort) error($sformatf("command %0d get response cut with abort", id));
        if (chunk_end < 0) return;
        if (!abort && !commands[id].late && !commands[id].stale)
          apply_range(id, commands[id].dst_addr + commands[id].next_offset,
                      commands[id].dst_addr + chunk_end, commands[id].outcome != OUT_LOCAL);
        commands[id].next_offset = chunk_end;
        if (commands[id].late) counts[origin].late_drop++;
        if (commands[id].stale) counts[origin].stale_drop++;
        if (chunk_end < commands[id].len) return;
        if (commands[id].outcome == OUT_NACK)
          error($sformatf("command %0d sent every chunk, expected NACK %s", id,
                          err_name(commands[id].err)));
      end

      // The command has had its last reply
      response_expect[node].delete(index);
      commands[id].done = 1;
      commands[id].reply_cycle = cycle;
      if (commands[id].late && type_code != CW_PKT_GET_RSP) counts[origin].late_drop++;
      if (commands[id].stale && type_code != CW_PKT_GET_RSP) counts[origin].stale_drop++;
      if (is_put_type(id) && commands[id].writes) begin
        apply_writes(id, commands[id].outcome == OUT_ACK);
        retire_writer(id);
      end
      if (is_put_type(id) && type_code == CW_PKT_ACK && !commands[id].late) commands[id].ended = 1;
      if (is_get(id) && commands[id].ntf_kind == NTF_NONE) commands[id].ended = 1;
    endfunction

    // A reply for a command whose fate a reset made unknown
    function void uncertain_reply(int id, int node, int type_code, bit abort);
      if (type_code == CW_PKT_ACK) commands[id].ack_seen = 1;
      if (type_code == CW_PKT_AMO_RSP && packet_beats[node][1].size() == 2) begin
        commands[id].old_value = packet_beats[node][1][1][63:0];
        commands[id].old_seen = 1;
      end
      if (type_code == CW_PKT_GET_RSP && !abort) begin
        int chunk_end = check_chunk(id, node, abort);
        if (chunk_end > 0) begin
          apply_range(id, commands[id].dst_addr + commands[id].next_offset,
                      commands[id].dst_addr + chunk_end, 0);
          commands[id].next_offset = chunk_end;
        end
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
        if (is_put_type(id)) counts[node].ack_rx--;
      end else begin
        error($sformatf("command %0d has no reply to drop", id));
        return;
      end
      counts[node].stale_drop++;
      make_orphan(id);
    endfunction

    // The origin never reports this command, because its replies are dropped as stale
    function void make_orphan(int id);
      commands[id].orphan = 1;
      commands[id].ntf_kind = NTF_NONE;
      foreach (ntf_open[commands[id].src_node][i])
        if (ntf_open[commands[id].src_node][i] == id) begin
          ntf_open[commands[id].src_node].delete(i);
          break;
        end
    endfunction

    // Every reply of the command reaches the origin after its context changed
    function void expect_stale(int id);
      int node = commands[id].src_node;
      if (commands[id].outcome == OUT_ACK && is_put_type(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) counts[node].nack_rx--;
      commands[id].stale = 1;
      make_orphan(id);
    endfunction

    // A command a reset made uncertain that must now end by timeout
    function void expect_exact_timeout(int id);
      foreach (uncertain_ids[i])
        if (uncertain_ids[i] == id) begin
          uncertain_ids.delete(i);
          break;
        end
      commands[id].uncertain = 0;
      commands[id].lost = 0;
      expect_timeout(id);
    endfunction

    // The command ends by timeout, with every reply late or with its data already claimed
    function void expect_timeout(int id, bit replies_late = 1);
      int node = commands[id].src_node;
      if (commands[id].outcome == OUT_ACK && is_put_type(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) begin
        counts[node].nack_rx--;
        for (int i = error_events[node].size() - 1; i >= 0; i--)
          if (error_events[node][i].remote && error_events[node][i].ctx == commands[id].src_ctx &&
              error_events[node][i].addr == commands[id].dst_addr) begin
            error_events[node].delete(i);
            break;
          end
      end
      commands[id].late = replies_late;
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = CW_ERR_TIMEOUT;
      if (commands[id].outcome == OUT_ACK && is_get(id)) commands[id].outcome = OUT_LOCAL;
      foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) return;
      ntf_open[node].push_back(id);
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

      // Replies the reset node sent may still have been inside the switch
      foreach (commands[id])
        if (commands[id].done && commands[id].ntf_seen == 0 &&
            (commands[id].src_node == node || commands[id].dst_node == node) &&
            commands[id].reply_cycle + 5000 >= cycle)
          make_uncertain(id, 1);

      // Outcomes of the reset node's own commands are lost with it
      foreach (ntf_open[node][i]) begin
        int id = ntf_open[node][i];
        if (!commands[id].uncertain) make_uncertain(id);
        commands[id].lost = 1;
      end
      ntf_open[node].delete();
      foreach (commands[id])
        if (commands[id].src_node == node && !commands[id].ended) commands[id].lost = 1;
      reset_node_state(node);
      if (uncertain_ids.size() > already)
        $display("[%0d] node %0d reset: %0d commands in flight may or may not complete", cycle, node,
                 uncertain_ids.size() - already);
    endfunction

    function void make_uncertain(int id, bit answered = 0);
      if (commands[id].uncertain) return;
      if (!answered && commands[id].done && commands[id].ended) return;
      if (!answered && commands[id].done && !commands[id].ended && commands[id].ntf_kind == NTF_NONE)
        return;
      commands[id].uncertain = 1;
      uncertain_ids.push_back(id);
      foreach (response_expect[commands[id].dst_node][i])
        if (response_expect[commands[id].dst_node][i] == id) begin
          response_expect[commands[id].dst_node].delete(i);
          break;
        end
      if (is_put_type(id)) begin
        if (!commands[id].writes) begin
          commands[id].writes = 1;
          active_writers[commands[id].dst_node].push_back(id);
        end
        apply_writes(id, 0);
      end

      // Chunks of a get already counted as written may be lost
      if (is_get(id) && commands[id].next_offset > 0)
        for (longint unsigned a = commands[id].dst_addr;
             a < commands[id].dst_addr + commands[id].next_offset; a++)
          expect_mem[key(commands[id].src_node, a)].push_back(init_byte(commands[id].src_node, a));

      // A peer's command may still end once, in any way
      if (commands[id].src_node < NODES) begin
        bit listed = 0;
        foreach (ntf_open[commands[id].src_node][i])
          if (ntf_open[commands[id].src_node][i] == id) listed = 1;
        if (!listed) ntf_open[commands[id].src_node].push_back(id);
      end
    endfunction

    // Check one request on the notification request bus
    function void ntf_request(int node, int ctx, bit irq, logic [127:0] entry);
      logic [63:0] data = entry[CW_NE_DATA_LSB+:64];
      int aux = int'(entry[CW_NE_AUX_LSB+:CW_AUX_W]);
      int peer = int'(entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W]);
      int peer_ctx = int'(entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W]);
      int cmd = int'(entry[CW_NE_CMD_LSB+:CW_CMD_W]);
      int kind = int'(entry[CW_NE_KIND_LSB+:CW_NE_KIND_W]);
      int len = int'(entry[CW_NE_LEN_LSB+:CW_LEN_W]);
      int index = -1;
      int id;
      string text;
      ntf_total++;
      if (verbose)
        $display("[%0d] trace node %0d notification request ctx %0d entry %h", cycle, node, ctx,
                 entry);
      text = $sformatf("node %0d ctx %0d %s cmd %0d peer %0d/%0d len %0d data %h aux %0d", node,
                       ctx, kind == CW_NE_KIND_ERR ? "error" : kind == CW_NE_KIND_CMP ?
                       "completer" : $sformatf("kind%0d", kind), cmd, peer, peer_ctx, len, data,
                       aux);
      if (entry[CW_NE_PHASE_BIT] || entry[CW_NE_PHASE_BIT-1:CW_NE_LEN_LSB+CW_LEN_W] != 0)
        error($sformatf("notification request %s has phase or reserved bits set: %h", text, entry));
      if (kind == CW_NE_KIND_CMP && aux != 0)
        error($sformatf("completer notification request %s has an auxiliary value", text));

      // Take the oldest open command that fits every field
      foreach (ntf_open[node][i]) begin
        int c = ntf_open[node][i];
        bit fits;
        fits = commands[c].src_ctx == ctx && commands[c].cmd == cmd &&
            commands[c].dst_node == peer && commands[c].dst_ctx == peer_ctx &&
            commands[c].len == len;
        if (fits && kind == CW_NE_KIND_ERR)
          fits = data == commands[c].dst_addr &&
              (commands[c].uncertain || commands[c].ntf_kind == NTF_ERR && aux == commands[c].ntf_err);
        else if (fits && kind == CW_NE_KIND_CMP)
          fits = (commands[c].uncertain || commands[c].ntf_kind == NTF_CMP) &&
              (is_get(c) ? data == commands[c].dst_addr && commands[c].ntf[CW_NTF_EN_CMP] :
               is_atomic(cmd) && commands[c].old_seen && data == commands[c].old_value);
        else fits = 0;
        if (fits) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        error($sformatf("notification request matches no command: %s", text));
        return;
      end
      id = ntf_open[node][index];
      ntf_open[node].delete(index);
      commands[id].ntf_seen++;
      commands[id].ended = 1;
      commands[id].failed = kind == CW_NE_KIND_ERR;
      if (is_get(id)) retire_writer(id);
      if (irq != commands[id].irq) error($sformatf("command %0d notification irq %0d", id, irq));
      if (kind == CW_NE_KIND_ERR && aux == CW_ERR_TIMEOUT) begin
        counts[node].local_err++;
        error_events[node].push_back('{CW_ERR_TIMEOUT, ctx, cmd, 0, peer, commands[id].dst_addr,
                                        commands[id].src_addr, 0});
      end

      // Data of a get must be written and acknowledged first
      if (is_get(id)) begin
        if (kind == CW_NE_KIND_CMP && commands[id].bytes_written < commands[id].len)
          error($sformatf("command %0d completer notification after %0d of %0d bytes written", id,
                          commands[id].bytes_written, commands[id].len));
        for (int s = 0; s < CW_CMPRSP_WSLOTS; s++)
          if (response_writes[node][s].busy &&
              response_writes[node][s].lo < commands[id].dst_addr + commands[id].len &&
              response_writes[node][s].hi > commands[id].dst_addr)
            error($sformatf("command %0d notification while write slot %0d at %h waits for its B",
                            id, s, response_writes[node][s].lo));
      end
      if (commands[id].uncertain)
        $display("[%0d] command %0d ended after the reset with %s", cycle, id, text);
    endfunction

    // Writes of the completer response lane, one per write slot
    function void response_write_aw(int node, int slot, longint unsigned addr, int beats);
      if (response_writes[node][slot].busy)
        error($sformatf("node %0d response write slot %0d reused before its B", node, slot));
      response_writes[node][slot] = '{addr, (addr & ~longint'(31)) + 32 * beats, 1};
    endfunction

    function void response_write_b(int node, int slot);
      if (!response_writes[node][slot].busy)
        error($sformatf("node %0d B for idle response write slot %0d", node, slot));
      response_writes[node][slot].busy = 0;
    endfunction

    // Count what is still owed
    function int pending();
      int total = 0;
      for (int n = 0; n < NODES; n++) begin
        total += request_expect[n].size() + response_expect[n].size();
        foreach (ntf_open[n][i]) if (!commands[ntf_open[n][i]].uncertain) total++;
      end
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
            error($sformatf("command %0d to node %0d: reply or chunk missing (%0d of %0d bytes)",
                            response_expect[n][i], n, commands[response_expect[n][i]].next_offset,
                            commands[response_expect[n][i]].len));
        foreach (ntf_open[n][i])
          if (i < 5 && !commands[ntf_open[n][i]].uncertain)
            error($sformatf("command %0d from node %0d: no %s notification request",
                            ntf_open[n][i], n,
                            commands[ntf_open[n][i]].ntf_kind == NTF_CMP ? "completer" : "error"));
      end
    endfunction

    // Gets and atomics from a node that have not ended yet
    function int in_flight(int node);
      int total = 0;
      foreach (commands[id])
        if (commands[id].src_node == node && !commands[id].ended &&
            (is_get(id) || is_atomic(commands[id].cmd)))
          total++;
      return total;
    endfunction

    // Gets and atomics of a node that a peer's reset left without an outcome
    function int unended(int node, bit report);
      int total = 0;
      foreach (ntf_open[node][i]) begin
        int id = ntf_open[node][i];
        if (commands[id].uncertain && !commands[id].lost && commands[id].ntf_seen == 0 &&
            (is_atomic(commands[id].cmd) || is_get(id) && commands[id].ntf[CW_NTF_EN_CMP])) begin
          if (report && total < 5)
            error($sformatf("command %0d from node %0d never ended after the peer's reset", id,
                            node));
          total++;
        end
      end
      return total;
    endfunction

    // Check one expected byte against the host memory
    function bit byte_allowed(int node, longint unsigned addr, byte unsigned actual);
      longint unsigned k = key(node, addr);
      if (amo_words.exists(key(node, addr & ~longint'(7)))) return 1;
      if (!expect_mem.exists(k)) return 0;
      foreach (expect_mem[k][i]) if (expect_mem[k][i][7:0] == actual) return 1;
      return 0;
    endfunction

    function bit byte_expected(int node, longint unsigned addr);
      return expect_mem.exists(key(node, addr)) ||
          amo_words.exists(key(node, addr & ~longint'(7)));
    endfunction

    function void expected_addresses(int node, ref longint unsigned addrs[$]);
      longint unsigned k;
      addrs.delete();
      if (expect_mem.first(k))
        do if ((k >> 48) == longint'(node)) addrs.push_back(k & 48'hffff_ffff_ffff);
        while (expect_mem.next(k));
    endfunction

    function void atomic_words(int node, ref longint unsigned addrs[$]);
      longint unsigned k;
      addrs.delete();
      if (amo_words.first(k))
        do if ((k >> 48) == longint'(node)) addrs.push_back(k & 48'hffff_ffff_ffff);
        while (amo_words.next(k));
    endfunction

    // Operations on one word, for the serial order search
    int word_ops[$];
    bit word_required[$];
    bit word_memo[string];

    function logic [63:0] apply_op(int id, logic [63:0] state, output bit allowed);
      logic [63:0] next = state;
      allowed = 1;
      if (is_atomic(commands[id].cmd)) begin
        int half = int'((commands[id].dst_addr >> 2) & 1);
        logic [63:0] operand = commands[id].data[63:0];
        logic [31:0] current = state[half*32+:32];
        logic [63:0] old = (commands[id].cmd == CW_CMD_CAS) ? {32'h0, current} : state;
        if (commands[id].old_seen && commands[id].old_value != old) allowed = 0;
        case (commands[id].cmd)
          CW_CMD_FADD: next = state + operand;
          CW_CMD_SWAP: next = operand;
          default: if (current == operand[31:0]) next[half*32+:32] = operand[63:32];
        endcase
      end else begin
        for (int b = 0; b < 8; b++) begin
          longint unsigned addr = (commands[id].dst_addr & ~longint'(7)) + b;
          if (addr >= commands[id].dst_addr && addr < commands[id].dst_addr + commands[id].len)
            next[b*8+:8] = command_byte(id, addr);
        end
      end
      return next;
    endfunction

    typedef struct {
      logic [63:0] used;
      logic [63:0] state;
      int required_left;
      int next_op;
    } search_t;

    // Depth-first search for a serial order, without recursion
    function bit serial_order(int required, logic [63:0] initial_value, logic [63:0] final_value);
      search_t stack[$];
      int steps = 0;
      stack.push_back('{64'h0, initial_value, required, -1});
      while (stack.size() > 0) begin
        search_t top = stack[$];
        int chosen = -1;
        logic [63:0] next;
        if (++steps > 500000) begin
          error("serial order search gave up after 500000 steps");
          return 1;
        end
        if (top.next_op < 0) begin
          string memo_key = $sformatf("%h:%h", top.used, top.state);
          if (top.required_left == 0 && top.state == final_value) return 1;
          if (word_memo.exists(memo_key)) begin
            void'(stack.pop_back());
            continue;
          end
          word_memo[memo_key] = 1;
          top.next_op = 0;
        end
        for (int i = top.next_op; i < word_ops.size() && chosen < 0; i++) begin
          bit allowed;
          if (top.used[i]) continue;
          next = apply_op(word_ops[i], top.state, allowed);
          if (allowed) chosen = i;
        end
        if (chosen < 0) begin
          void'(stack.pop_back());
          continue;
        end
        stack[stack.size()-1].next_op = chosen + 1;
        stack.push_back('{top.used | (64'h1 << chosen), next,
                          top.required_left - int'(word_required[chosen]), -1});
      end
      return 0;
    endfunction

    // Check the old values and final value of one word fit one serial order
    function void check_word(int node, longint unsigned word, logic [63:0] final_value);
      logic [63:0] initial_value;
      int required = 0;
      string listing = "";
      word_ops.delete();
      word_required.delete();
      word_memo.delete();
      for (int b = 0; b < 8; b++) initial_value[b*8+:8] = init_byte(node, word + b);
      foreach (commands[id]) begin
        bit takes_part;
        bit needed;
        if (commands[id].dst_node != node || !commands[id].writes) continue;
        if (commands[id].dst_addr >= word + 8 ||
            commands[id].dst_addr + commands[id].len <= word || is_get(id))
          continue;
        if (is_atomic(commands[id].cmd)) begin
          needed = commands[id].old_seen;
          takes_part = needed || commands[id].uncertain || commands[id].late;
        end else begin
          needed = commands[id].ack_seen;
          takes_part = 1;
        end
        if (!takes_part) continue;
        word_ops.push_back(id);
        word_required.push_back(needed);
        required += needed;
        listing = {listing, $sformatf(" %0d:%s%s", id, is_atomic(commands[id].cmd) ?
                   $sformatf("cmd%0d(%h,old %h)", commands[id].cmd, commands[id].data[63:0],
                   commands[id].old_value) : "put", needed ? "" : "?")};
      end
      words_checked++;
      if (word_ops.size() > 24) begin
        error($sformatf("node %0d word %h has %0d operations, too many to order", node, word,
                        word_ops.size()));
        return;
      end
      if (!serial_order(required, initial_value, final_value))
        error($sformatf("node %0d word %h final %h from initial %h fits no serial order of%s",
                        node, word, final_value, initial_value, listing));
    endfunction

  endclass

endpackage
