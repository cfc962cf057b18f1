// Transaction-level reference model

package cw_tb_model_pkg;
  import cw_tb_pkg::*;

  // Default ring and MSI placement in host memory, and MSI lateness bound
  localparam longint unsigned RING_REGION = 48'h0600_0000_0000;
  localparam longint unsigned RING_STRIDE = 48'h0010_0000;
  localparam longint unsigned MSI_BASE = 48'h0700_0000_0000;

  // Default receive ring placement, room for 2^15 slots of 128 bytes per context
  localparam longint unsigned RECV_REGION = 48'h0680_0000_0000;
  localparam longint unsigned RECV_STRIDE = 48'h0040_0000;

  // Slot request outcomes, as a mask of the ones still possible
  localparam int RECV_GRANT = 1;
  localparam int RECV_FULL_REFUSAL = 2;
  localparam int RECV_OFF_REFUSAL = 4;

  // Progress of a send at its destination ring
  localparam int RECV_NONE = 0;
  localparam int RECV_WAIT = 1;
  localparam int RECV_DENIED = 2;
  localparam int RECV_ALLOC = 3;
  localparam int RECV_REFUSED = 4;
  localparam int MSI_SLACK = 400;

  // The engine counts an entry a few cycles before its AWVALID, and more while the write waits for
  // the AXI master. The pins do not show that wait, so the earliest holdoff deadline is taken from a
  // count up to 32 cycles ahead of the entry's AWVALID.
  localparam int NTF_COUNT_LEAD = 32;

  // The testbench starts the holdoff time base at the first cycle out of reset. The early check
  // allows the engine's units to start up to 4 cycles either side of it.
  localparam int BASE_SLACK = 4;

  // The first-error check takes an error as captured no later than this many cycles after its
  // error entry's AWVALID, or after the B of a failed notification write. The specification gives
  // no such bound.
  localparam int CAPTURE_SLACK = 16;

  // An ERR_INFO clear takes effect by its B, two cycles after its AW and W handshake
  localparam int CLEAR_SPAN = 2;
  import cw_tb_xlat_pkg::*;

  typedef struct {
    int id;
    int src_node;
    int dst_node;
    int dst_number;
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
    bit droppable;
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
    bit drop_either;
    bit drop_counted;
    int either_in_flight;
    bit orphan;
    bit lost;
    bit ended;
    bit failed;
    longint reply_cycle;
    int bytes_written;
    int packet_order;
    bit abortable;
    bit req_optional;
    logic [31:0] mgmt_value;
    logic [31:0] mgmt_other;
    bit mgmt_either;
    longint unsigned src_phys;
    longint unsigned dst_phys;
    longint unsigned dst_alt;
    bit dst_dual;
    bit src_fault;
    bit dst_fault;
    bit td_busy;
    longint tail_cycle;
    bit read_seen;
    longint read_cycle;
    logic [511:0] msg;
    bit arrived;
    int recv_state;
    int recv_codes;
    int slot_index;
    bit phase;
    int record_err;
    bit record_loose;
    bit record_seen;
  } command_t;

  // Receive ring of one context, as software set it and sends moved it
  typedef struct {
    bit configured;
    bit enable;
    bit enable_newest;
    int enable_busy;
    longint unsigned base;
    int log_size;
    int write_index;
    int read_index;
    int read_newest;
    int read_busy;
    int count;
    bit refused;
    int full_total;
  } recv_t;

  // A ring entry expected besides the origin outcome
  typedef struct {
    int id;
    int node;
    int ctx;
    int kind;
    bit optional;
    bit droppable;
  } extra_t;

  // Ring, moderation and MSI state of one context, as software set it
  typedef struct {
    bit configured;
    longint unsigned base;
    int log_size;
    int write_index;
    int read_index;
    int read_newest;
    int read_busy;
    bit full_seen;
    int dropped;
    int threshold;
    int holdoff;
    logic [31:0] msi_data;
    int pending;
    longint hold_floor;
    bit msi_due;
    longint due_cycle;
    longint unsigned trigger_addr;
    int msi_seen;
    int irq_entries;
    bit status_cleared;
    bit write_error;
    bit irq_retry;
    int write_failures;
  } ring_t;

  // An interrupting entry that may belong to the running holdoff period
  typedef struct {
    longint aw_cycle;
    longint unsigned addr;
    bit either;
  } hold_entry_t;

  // A host write still waiting for its B
  typedef struct {
    int id;
    longint unsigned lo;
    longint unsigned hi;
    longint aw_cycle;
    bit refined;
    int serial;
  } open_write_t;

  // Bytes a host write's strobes selected, filled in as its W beats arrive in AW order
  typedef struct {
    int serial;
    int id;
    longint unsigned line;
    int beats_left;
  } w_pending_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit complete;
  } write_span_t;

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
    int id;
    longint earliest;
    longint latest;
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
    int drop_either;
    int ntf_err;
  } counts_t;

  // One placement of the MSI decisions of a context that a failed entry write left open
  class ntf_reading;
    int pending;
    longint unsigned trigger_addr[$];
    longint trigger_aw[$];
    longint trigger_after[$];
    longint trigger_cycle[$];
    longint unsigned failures[$];
    bit owed;
    longint unsigned owed_addr;
    longint report;
    longint early_until = -1;
    int early_pending;

    function ntf_reading copy();
      ntf_reading item = new();
      item.pending = pending;
      item.trigger_addr = trigger_addr;
      item.trigger_aw = trigger_aw;
      item.trigger_after = trigger_after;
      item.trigger_cycle = trigger_cycle;
      item.failures = failures;
      item.owed = owed;
      item.owed_addr = owed_addr;
      item.report = report;
      item.early_until = early_until;
      item.early_pending = early_pending;
      return item;
    endfunction

    // Queue an MSI that must follow the B of its entry and come after a cycle, and restart the count
    function void decide(longint unsigned addr, longint aw, longint after, longint now);
      trigger_addr.push_back(addr);
      trigger_aw.push_back(aw);
      trigger_after.push_back(after);
      trigger_cycle.push_back(now);
      pending = 0;
    endfunction

    // Pay the MSI owed after a failed entry
    function void pay(longint now);
      decide(owed_addr, 0, report, now);
      owed = 0;
    endfunction

    function void pop();
      void'(trigger_addr.pop_front());
      void'(trigger_aw.pop_front());
      void'(trigger_after.pop_front());
      void'(trigger_cycle.pop_front());
    endfunction

    function string signature();
      string text = $sformatf("%0d %0d %0h %0d %0d %0d :", pending, owed, owed_addr, report,
                              early_until, early_pending);
      foreach (trigger_addr[i])
        text = {text, $sformatf(" %0h/%0d/%0d", trigger_addr[i], trigger_aw[i], trigger_after[i])};
      text = {text, " :"};
      foreach (failures[i]) text = {text, $sformatf(" %0h", failures[i])};
      return text;
    endfunction
  endclass

  class cw_tb_model;
    typedef int unsigned candidate_q[$];

    longint cycle;
    int errors;
    int max_errors = 40;

    bit verbose = 0;
    cw_tb_xlat xlat;

    // Node number of each testbench node, and whether a test may address a node that is absent
    int node_numbers[NODES] = '{0, 1};
    bit absent_allowed = 0;

    // Configuration mirror, as written by the testbench
    bit global_enable[NODES];
    bit ctx_enable[NODES][CW_NUM_CTX];
    bit ctx_priv[NODES][CW_NUM_CTX];
    bit ctx_teardown[NODES][CW_NUM_CTX];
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
    int either_ids[$];
    error_event_t error_events[NODES][$];
    longint capture_cleared_at[NODES];

    // Expected destination bytes, keyed by node and address
    candidate_q expect_mem[longint unsigned];

    // Source ranges in use, to catch a test that writes its own sources
    longint unsigned source_lo[NODES][$];
    longint unsigned source_hi[NODES][$];

    // Packet assembly per node and VC
    logic [255:0] packet_beats[NODES][2][$];

    // Tags in use at each origin, and the get and atomic bookkeeping
    int tag_owner[NODES][int];

    // Teardowns under way, the B of each TD_CMD write, and the first request packet of the node
    // that shows a tag taken after that B
    int td_active[NODES][$];
    longint td_answered[NODES][CW_NUM_CTX];
    int td_late_packet[NODES][CW_NUM_CTX];
    string td_late_reason[NODES][CW_NUM_CTX];

    // Puts whose first payload read has not been seen yet
    int read_wait[NODES][$];

    // Teardown packet rule statistics
    int td_answered_total;
    int td_packets_after;
    int td_packets_bounded;
    int td_late_total;
    int ntf_open[NODES][$];
    slot_write_t response_writes[NODES][CW_CMPRSP_WSLOTS];
    bit amo_words[longint unsigned];
    int ntf_total;
    int words_checked;

    // Rings, MSIs and host writes awaiting their B
    ring_t rings[NODES][CW_NUM_CTX];
    longint unsigned ring_span_lo[NODES][$];
    longint unsigned ring_span_bytes[NODES][$];
    int ring_span_last[NODES];
    extra_t extra_open[NODES][$];
    longint unsigned msi_addr[NODES];
    longint unsigned msi_addr_past[NODES][$];
    int overflow_total[NODES];
    open_write_t open_writes[NODES][$];
    open_write_t aw_snapshots[NODES][$][$];
    int write_serial[NODES];
    w_pending_t w_pending[NODES][$];
    write_span_t write_spans[NODES][int];
    int write_owners[NODES][int][$];
    int w_serial[NODES];
    int spans_checked;
    int spans_unresolved;
    int spans_late_w;
    bit keep_spans = 0;
    int packet_count[NODES];
    int msi_total;
    int msi_by_count[NODES];
    int msi_by_holdoff[NODES];
    int msi_by_either[NODES];
    int entry_total[NODES];
    bit mgmt_ok[NODES][int];
    logic [31:0] mgmt_value[NODES][int];
    longint entry_cycles[NODES][$];
    longint unsigned msi_triggers[NODES][CW_NUM_CTX][$];
    longint msi_trigger_cycles[NODES][CW_NUM_CTX][$];
    hold_entry_t holds[NODES][CW_NUM_CTX][$];

    // Placements still open after a failed entry write, and the contexts that have them
    ntf_reading readings[NODES][CW_NUM_CTX][$];
    int unsettled[$];
    int err_seen[16];
    int kind_seen[NODES][4];

    // Holdoff lateness from the pins: AWVALID of each engine write, write response times
    longint ntf_aw_cycles[NODES][$];
    longint write_aw_cycle;
    longint holdoff_time_base[NODES];
    longint holdoff_lateness[NODES][$];
    int ntf_b_wait_max[NODES];
    int armed_max[NODES];
    longint holdoff_margin[NODES];
    int msi_slack = MSI_SLACK;

    // Receive rings, sends waiting for their slot answer, records owed and their B
    recv_t recv[NODES][CW_NUM_CTX];
    int recv_queue[NODES][CW_NUM_CTX][$];
    int recv_hold_index[NODES][CW_NUM_CTX][$];
    logic [31:0] recv_hold_value[NODES][CW_NUM_CTX][$];
    int recv_owed[NODES][$];
    int recv_unchecked[NODES][$];
    int recv_record_open[longint unsigned];
    longint unsigned recv_span_lo[NODES][$];
    longint unsigned recv_span_bytes[NODES][$];
    int recv_full_total[NODES];
    int records_total;
    int sends_total;

    // Statistics
    int accepted_total;
    int packets_total;
    longint payload_bytes[NODES];

    function new();
      errors = 0;
      cycle = 0;
      xlat = new();
      accepted_total = 0;
      packets_total = 0;
      for (int n = 0; n < NODES; n++) begin
        payload_bytes[n] = 0;
        reset_node_state(n);
      end
    endfunction

    // Testbench node of a node number, NODES when no node has it
    function int node_index(int number);
      for (int n = 0; n < NODES; n++) if (node_numbers[n] == number) return n;
      return NODES;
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
        ctx_teardown[node][c] = 0;
        td_answered[node][c] = -1;
        td_late_packet[node][c] = -1;
        rings[node][c] = '{default: 0};
        msi_triggers[node][c].delete();
        msi_trigger_cycles[node][c].delete();
        holds[node][c].delete();
        readings[node][c].delete();
        recv[node][c] = '{default: 0};
        recv_queue[node][c].delete();
        recv_hold_index[node][c].delete();
        recv_hold_value[node][c].delete();
      end
      recv_owed[node].delete();
      recv_unchecked[node].delete();
      recv_span_lo[node].delete();
      recv_span_bytes[node].delete();
      recv_full_total[node] = 0;
      unsettled = unsettled.find(item) with (item / CW_NUM_CTX != node);
      msi_addr[node] = 0;
      overflow_total[node] = 0;
      open_writes[node].delete();
      aw_snapshots[node].delete();
      w_pending[node].delete();
      write_spans[node].delete();
      write_owners[node].delete();
      ntf_aw_cycles[node].delete();
      holdoff_margin[node] = 64'h7fff_ffff_ffff_ffff;
      counts[node] = '{default: 0};
      error_events[node].delete();
      capture_cleared_at[node] = -1_000_000;
      packet_beats[node][0].delete();
      packet_beats[node][1].delete();
      tag_owner[node].delete();
      td_active[node].delete();
      read_wait[node].delete();
      for (int s = 0; s < CW_CMPRSP_WSLOTS; s++) response_writes[node][s] = '{0, 0, 0};
    endfunction

    function void clear_counts(int node);
      counts[node] = '{default: 0};
      error_events[node].delete();
      forget_drops(node);
    endfunction

    // Record an error the node must capture if it is the first, with the earliest cycle it can
    // happen. The latest cycle is set once the pins show the error's end.
    function void note_error(int node, int code, int ctx, int cmd, bit remote, int peer,
                             longint unsigned addr, int id, longint earliest);
      error_events[node].push_back('{code, ctx, cmd, remote, peer, addr, id, earliest, -1});
    endfunction

    // Captured address of an error found by the origin requester
    function longint unsigned origin_error_addr(int id);
      case (commands[id].err)
        CW_ERR_PAGE_CROSS:
        return ((commands[id].src_addr & 12'hfff) + commands[id].len > 4096) ?
            commands[id].src_addr : commands[id].dst_addr;
        CW_ERR_XLAT_FAULT, CW_ERR_READ: return commands[id].src_addr;
        default: return commands[id].dst_addr;
      endcase
    endfunction

    // An ERR_INFO clear seen at the register pins. Errors certainly captured before it are
    // forgotten. Those that may fall on either side stay, but can no longer rule out a later one.
    function void capture_clear(int node);
      capture_cleared_at[node] = cycle;
      for (int i = error_events[node].size() - 1; i >= 0; i--)
        if (error_events[node][i].latest >= 0 &&
            error_events[node][i].latest + CAPTURE_SLACK < cycle)
          error_events[node].delete(i);
    endfunction

    function bit after_clear(int node, int i);
      return error_events[node][i].earliest > capture_cleared_at[node] + CLEAR_SPAN;
    endfunction

    // Error i cannot be the first when another error of the node, certainly after the last clear,
    // was certainly captured before i could happen
    function bit error_preceded(int node, int i);
      foreach (error_events[node][j])
        if (j != i && after_clear(node, j) && error_events[node][j].latest >= 0 &&
            error_events[node][j].latest + CAPTURE_SLACK < error_events[node][i].earliest)
          return 1;
      return 0;
    endfunction

    // The error entry of a command bounds its capture
    function void error_entry_seen(int node, int id, int code);
      foreach (error_events[node][i])
        if (error_events[node][i].id == id && error_events[node][i].code == code &&
            error_events[node][i].latest < 0)
          error_events[node][i].latest = write_aw_cycle;
    endfunction

    // A NACK cannot be captured before it leaves the destination, and the capture takes the
    // address it echoes
    function void nack_seen(int id, logic [255:0] header);
      int node = commands[id].src_node;
      foreach (error_events[node][i])
        if (error_events[node][i].id == id && error_events[node][i].remote) begin
          error_events[node][i].earliest = cycle;
          error_events[node][i].addr = field(header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W);
        end
    endfunction

    // The B of a failed notification write bounds its capture
    function void ntf_error_seen(int node, longint unsigned lo, longint unsigned hi);
      foreach (error_events[node][i])
        if (error_events[node][i].code == CW_ERR_NTF_WRITE && error_events[node][i].latest < 0 &&
            error_events[node][i].addr >= lo && error_events[node][i].addr < hi) begin
          error_events[node][i].latest = cycle;
          return;
        end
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

    // Commands the destination answers with ACK
    function bit is_acked(int id);
      return is_put_type(id) || commands[id].cmd == CW_CMD_NTF_PUT || is_send(id);
    endfunction

    function bit is_send(int id);
      return commands[id].cmd == CW_CMD_SEND;
    endfunction

    // Data field of the error entry at the origin
    function logic [63:0] error_data(int id);
      if (commands[id].cmd == CW_CMD_NTF_PUT) return 0;
      if (is_send(id)) return commands[id].msg[63:0];
      return commands[id].dst_addr;
    endfunction

    // Node whose memory the command writes
    function int write_node(int id);
      return is_get(id) ? commands[id].src_node : commands[id].dst_node;
    endfunction

    // Source byte of a get as the remote memory may hold it
    function bit source_allowed(int id, longint unsigned local_addr, byte unsigned value);
      longint unsigned remote = commands[id].src_phys + (local_addr - commands[id].dst_addr);
      longint unsigned k = key(commands[id].dst_node, remote);
      if (commands[id].mgmt)
        return value == commands[id].mgmt_value[(local_addr-commands[id].dst_addr)*8+:8] ||
            commands[id].mgmt_either &&
            value == commands[id].mgmt_other[(local_addr-commands[id].dst_addr)*8+:8];
      if (!expect_mem.exists(k)) return value == host_byte(commands[id].dst_node, remote);
      foreach (expect_mem[k][i]) if (expect_mem[k][i][7:0] == value) return 1;
      return 0;
    endfunction

    function void source_candidates(int id, longint unsigned local_addr, ref byte unsigned values[$]);
      longint unsigned remote = commands[id].src_phys + (local_addr - commands[id].dst_addr);
      longint unsigned k = key(commands[id].dst_node, remote);
      values.delete();
      if (commands[id].mgmt) begin
        values.push_back(commands[id].mgmt_value[(local_addr-commands[id].dst_addr)*8+:8]);
        if (commands[id].mgmt_either)
          values.push_back(commands[id].mgmt_other[(local_addr-commands[id].dst_addr)*8+:8]);
        return;
      end
      if (!expect_mem.exists(k)) values.push_back(host_byte(commands[id].dst_node, remote));
      else foreach (expect_mem[k][i]) values.push_back(expect_mem[k][i][7:0]);
    endfunction

    // Byte the command puts at one destination address
    function byte unsigned command_byte(int id, longint unsigned addr);
      longint unsigned offset = addr - commands[id].dst_addr;
      if (commands[id].cmd == CW_CMD_IMM_PUT) return commands[id].data[offset*8+:8];
      if (is_send(id)) return commands[id].msg[offset*8+:8];
      return host_byte(commands[id].src_node, commands[id].src_phys + offset);
    endfunction

    function bit command_byte_ok(int id, longint unsigned addr, byte unsigned value);
      if (is_atomic(commands[id].cmd)) return 1;
      if (is_get(id)) return source_allowed(id, addr, value);
      return value == command_byte(id, addr);
    endfunction

    // A write that may land in the old or the new frame of a remapped page
    function void dual_candidates(int id, int node, longint unsigned a, int unsigned writer,
                                  ref byte unsigned values[$]);
      longint unsigned pa = commands[id].dst_alt + (a - commands[id].dst_addr);
      longint unsigned k = key(node, pa);
      if (!expect_mem.exists(k)) expect_mem[k].push_back(host_byte(node, pa));
      foreach (values[v]) expect_mem[k].push_back(writer | values[v]);
    endfunction

    // Apply a command's bytes to the expected image
    function void apply_range(int id, longint unsigned lo, longint unsigned hi, bit definite);
      int node = write_node(id);
      int unsigned writer = is_get(id) ? (32'h400 + id) << 8 :
          (commands[id].src_node * CW_NUM_CTX + commands[id].src_ctx + 1) << 8;
      if (commands[id].dst_fault) return;
      if (commands[id].dst_dual) definite = 0;
      for (longint unsigned a = lo; a < hi; a++) begin
        longint unsigned pa = commands[id].dst_phys + (a - commands[id].dst_addr);
        longint unsigned k = key(node, pa);
        byte unsigned values[$];
        if (is_get(id)) source_candidates(id, a, values);
        else values.push_back(command_byte(id, a));
        if (!expect_mem.exists(k)) expect_mem[k].push_back(host_byte(node, pa));
        if (commands[id].dst_dual) dual_candidates(id, node, a, writer, values);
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

      // Replies of commands that a teardown ended are late again once the context is enabled
      // under their own incarnation
      if (enable)
        foreach (commands[id])
          if (commands[id].src_node == node && commands[id].src_ctx == ctx &&
              commands[id].drop_either && commands[id].inc == inc)
            commands[id].stale = 0;
    endfunction

    function bit command_supported(int cmd);
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_IMM_PUT || cmd == CW_CMD_NTF_PUT) return 1;
      return cmd == CW_CMD_GET || is_atomic(cmd);
    endfunction

    // Predict the response to one doorbell and register what it starts
    function logic [1:0] doorbell(int node, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst, logic [31:0] strb, logic [127:0] data,
                                  bit wlast = 1);
      command_t command;
      int src_ctx = int'(addr[CW_DB_SRC_CTX_LSB+:CW_CTX_W]);
      int cmd = int'(addr[CW_DB_CMD_LSB+:CW_CMD_W]);
      bit mgmt = addr[CW_DB_MGMT_BIT];
      bit bypass = addr[CW_DB_BYPASS_BIT];
      bit ok;
      ok = len == 0 && size == CW_DB_AWSIZE && burst != 2'b11 && strb == CW_DB_WSTRB && wlast &&
          addr[5:0] == 0;
      ok &= global_enable[node] && ctx_enable[node][src_ctx] && !ctx_teardown[node][src_ctx];
      if ((mgmt || bypass) && !ctx_priv[node][src_ctx]) ok = 0;
      if (mgmt && cmd != CW_CMD_IMM_PUT && cmd != CW_CMD_GET) ok = 0;
      if (!command_supported(cmd)) ok = 0;
      if (!ok) begin
        counts[node].db_reject++;
        return CW_AXI_RESP_SLVERR;
      end

      // Decode the accepted command
      command = '{outcome: OUT_NONE, ntf_kind: NTF_NONE, default: 0};
      command.id = commands.size();
      command.src_node = node;
      command.dst_number = int'(addr[CW_DB_DST_NODE_LSB+:CW_NODE_W]);
      command.dst_node = node_index(command.dst_number);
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
      end else if (cmd == CW_CMD_NTF_PUT) begin
        command.src_addr = 0;
        command.dst_addr = 0;
        command.len = 0;
      end else begin
        command.src_addr = 0;
        command.dst_addr = data[CW_CD_AMO_ADDR_LSB+:CW_ADDR_W];
        command.len = (cmd == CW_CMD_CAS) ? 4 : 8;
      end
      if (command.dst_node >= NODES && !absent_allowed)
        error($sformatf("test sent to missing node %0d", command.dst_number));

      // Translate both sides through the tables as they stand now
      command.src_phys = command.src_addr;
      command.dst_phys = command.dst_addr;
      if (!bypass && !mgmt && cmd != CW_CMD_NTF_PUT && command.dst_node < NODES) begin
        if (cmd == CW_CMD_PUT)
          command.src_fault = xlat.translate(node, src_ctx, command.src_addr, 1, 0,
                                             command.src_phys);
        else if (cmd == CW_CMD_GET)
          command.src_fault = xlat.translate(command.dst_node, command.dst_ctx, command.src_addr,
                                             1, 0, command.src_phys);
        if (cmd == CW_CMD_GET)
          command.dst_fault = xlat.translate(node, src_ctx, command.dst_addr, 0, 1,
                                             command.dst_phys);
        else
          command.dst_fault = xlat.translate(command.dst_node, command.dst_ctx, command.dst_addr,
                                             is_atomic(cmd), 1, command.dst_phys);
      end

      // Predict origin checks
      command.outcome = OUT_ACK;
      if (mgmt) begin
        longint unsigned reg_addr = (cmd == CW_CMD_GET) ? command.src_addr : command.dst_addr;
        if (command.len != CW_MGMT_LEN || (reg_addr & 3) != 0) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end
      end else if (cmd == CW_CMD_PUT || cmd == CW_CMD_GET) begin
        longint unsigned first_end;
        if (command.len == 0 || command.len > CW_MAX_LEN) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_BAD_LENGTH;
        end else if ((command.src_addr & 12'hfff) + command.len > 4096 ||
                     (command.dst_addr & 12'hfff) + command.len > 4096) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_PAGE_CROSS;
        end else if (cmd == CW_CMD_PUT && command.src_fault) begin
          command.outcome = OUT_ORIGIN;
          command.err = CW_ERR_XLAT_FAULT;
        end else if (cmd == CW_CMD_PUT) begin
          first_end = (command.src_phys | 255) + 1;
          if (first_end > command.src_phys + command.len)
            first_end = command.src_phys + command.len;
          if (overlaps(command.src_phys, first_end, read_error_lo[node], read_error_hi[node]))
          begin
            command.outcome = OUT_ORIGIN;
            command.err = CW_ERR_READ;
          end else if (overlaps(command.src_phys, command.src_phys + command.len,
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
      end else if (is_atomic(cmd) && (command.dst_addr & (command.len - 1)) != 0) begin
        command.outcome = OUT_ORIGIN;
        command.err = CW_ERR_BAD_ALIGN;
      end

      // Predict destination checks
      if (command.outcome == OUT_ACK && command.dst_node < NODES) begin
        int d = command.dst_node;
        longint unsigned reg_addr = ((cmd == CW_CMD_GET) ? command.src_addr : command.dst_addr) &
            16'hfffc;
        if (!global_enable[d]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_NODE_DISABLED;
        end else if (!ctx_enable[d][command.dst_ctx] || ctx_teardown[d][command.dst_ctx]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_CTX_DISABLED;
        end else if (mgmt && (!command.priv || !ctx_priv[d][command.dst_ctx])) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_MGMT_DENIED;
        end else if (mgmt) begin
          if (!mgmt_ok[d].exists(int'(reg_addr)))
            error($sformatf("test bug: no expectation for management access %h at node %0d",
                            reg_addr, d));
          if (!mgmt_ok[d].exists(int'(reg_addr)) || !mgmt_ok[d][int'(reg_addr)]) begin
            command.outcome = OUT_NACK;
            command.err = (cmd == CW_CMD_GET) ? CW_ERR_READ : CW_ERR_WRITE;
          end else if (cmd == CW_CMD_GET) begin
            command.writes = 1;
            command.mgmt_value = mgmt_value[d][int'(reg_addr)];
            if (overlaps(command.dst_addr, command.dst_addr + command.len,
                         write_error_lo[node], write_error_hi[node])) begin
              command.outcome = OUT_LOCAL;
              command.err = CW_ERR_WRITE;
            end
          end
        end else if (cmd == CW_CMD_NTF_PUT) begin
          command.writes = 0;
        end else if (cmd == CW_CMD_GET ? command.src_fault : command.dst_fault) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_XLAT_FAULT;
        end else if (cmd == CW_CMD_GET) begin
          command.writes = 1;
          if (overlaps(command.src_phys, command.src_phys + command.len, read_error_lo[d],
                       read_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_READ;
          end else if (command.dst_fault) begin
            command.outcome = OUT_LOCAL;
            command.err = CW_ERR_XLAT_FAULT;
            command.writes = 0;
          end else if (overlaps(command.dst_phys, command.dst_phys + command.len,
                                write_error_lo[node], write_error_hi[node])) begin
            command.outcome = OUT_LOCAL;
            command.err = CW_ERR_WRITE;
          end
        end else if (is_atomic(cmd)) begin
          command.writes = 1;
          if (overlaps(command.dst_phys, command.dst_phys + command.len, read_error_lo[d],
                       read_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_READ;
          end else if (overlaps(command.dst_phys, command.dst_phys + command.len,
                                write_error_lo[d], write_error_hi[d])) begin
            command.outcome = OUT_NACK;
            command.err = CW_ERR_WRITE;
          end
        end else if (overlaps(command.dst_phys, command.dst_phys + command.len,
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

      // Predict the outcome entry at the origin
      if (command.outcome == OUT_NACK || command.outcome == OUT_LOCAL ||
          command.outcome == OUT_ORIGIN) begin
        command.ntf_kind = NTF_ERR;
        command.ntf_err = command.err;
      end else if (command.outcome == OUT_ACK &&
                   (is_atomic(cmd) || (cmd == CW_CMD_GET && command.ntf[CW_NTF_EN_CMP]))) begin
        command.ntf_kind = NTF_CMP;
      end

      // Check the test keeps sources and destinations apart
      if ((cmd == CW_CMD_PUT || cmd == CW_CMD_GET) && command.outcome != OUT_ORIGIN) begin
        int src_node = (cmd == CW_CMD_GET) ? command.dst_node : node;
        if (src_node < NODES) begin
          source_lo[src_node].push_back(command.src_phys);
          source_hi[src_node].push_back(command.src_phys + command.len);
        end
      end
      commands.push_back(command);
      accepted_total++;
      if (cmd == CW_CMD_PUT && command.outcome != OUT_ORIGIN) read_wait[node].push_back(command.id);
      if (command.writes && !is_atomic(cmd) &&
          overlaps(command.dst_phys, command.dst_phys + command.len,
                   source_lo[write_node(command.id)], source_hi[write_node(command.id)]))
        error($sformatf("test bug: command %0d writes a source range", command.id));
      if (is_atomic(cmd) && command.outcome != OUT_ORIGIN && !command.dst_fault &&
          command.dst_node < NODES)
        amo_words[key(command.dst_node, command.dst_phys & ~longint'(7))] = 1;

      // Register expected traffic and counts
      case (command.outcome)
        OUT_ORIGIN: begin
          counts[node].local_err++;
          note_error(node, command.err, src_ctx, cmd, 0, command.dst_number,
                     origin_error_addr(command.id), command.id, cycle);
          commands[command.id].done = 1;
          commands[command.id].ended = 1;
        end
        OUT_NACK: begin
          counts[node].nack_rx++;
          counts[command.dst_node].nack_tx++;
          if (command.abort) counts[command.dst_node].abort_rx++;
          note_error(node, command.err, src_ctx, cmd, 1, command.dst_number, command.dst_addr,
                     command.id, cycle);
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
        OUT_LOCAL: begin
          longint unsigned first_bad = command.dst_phys;
          while (command.err == CW_ERR_WRITE &&
                 !overlaps(first_bad, first_bad + 1, write_error_lo[node], write_error_hi[node]))
            first_bad++;
          counts[node].late_drop_slack += int'(((command.dst_phys + command.len - 1) >> 8) -
                                                (first_bad >> 8));
          counts[node].local_err++;
          note_error(node, command.err, src_ctx, cmd, 0, command.dst_number, command.dst_addr,
                     command.id, cycle);
          request_expect[node].push_back(command.id);
          response_expect[command.dst_node].push_back(command.id);
        end
        default: begin
          if (is_acked(command.id)) counts[node].ack_rx++;
          request_expect[node].push_back(command.id);
          if (command.dst_node < NODES) response_expect[command.dst_node].push_back(command.id);
        end
      endcase
      if (command.writes) active_writers[write_node(command.id)].push_back(command.id);
      if (command.ntf_kind != NTF_NONE) ntf_open[node].push_back(command.id);
      expect_extras(command.id);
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
        // Try the writers with known bytes before atomics, which match any bytes of their word
        for (int pass = 0; pass < 2 && !found; pass++)
        for (int i = active_writers[node].size() - 1; i >= 0; i--) begin
          int id = active_writers[node][i];
          bit match = 1;
          longint unsigned base = commands[id].dst_phys;
          if (is_atomic(commands[id].cmd) != (pass == 1)) continue;
          if (commands[id].dst_dual && line_addr + lane >= commands[id].dst_alt &&
              line_addr + run_end <= commands[id].dst_alt + commands[id].len)
            base = commands[id].dst_alt;
          if (line_addr + lane < base || line_addr + run_end > base + commands[id].len)
            continue;
          for (int b = lane; b < run_end && match; b++)
            if (!command_byte_ok(id, commands[id].dst_addr + (line_addr + b - base), data[b*8+:8]))
              match = 0;
          if (!match) continue;
          note_owner(node, id);
          if (found) continue;
          found = 1;
          if (is_get(id)) commands[id].bytes_written += run_end - lane;
        end
        if (!found && recv_claim(node, line_addr, lane, run_end, data)) continue;
        if (!found)
          error($sformatf("node %0d write %h bytes %0d..%0d matches no command (data %h)", node,
                          line_addr, lane, run_end - 1, data));
        lane = run_end;
      end
    endfunction

    // Commands whose bytes explain the write whose W beat is being taken
    function void note_owner(int node, int id);
      int found[$];
      if (write_owners[node].exists(w_serial[node]))
        found = write_owners[node][w_serial[node]].find_first_index(item) with (item == id);
      if (found.size() == 0) write_owners[node][w_serial[node]].push_back(id);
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
        take_tag(node, request_expect[node][request_index(node, data)], data);
      if (tail) begin
        if (vc == CW_VC_REQ) request_packet(node, abort);
        else response_packet(node, abort);
        packet_beats[node][vc].delete();
      end
    endfunction

    // Commands that teardown may abort are skipped unless the packet is theirs
    function int request_index(int node, logic [255:0] header);
      foreach (request_expect[node][i]) begin
        int c = request_expect[node][i];
        if (!commands[c].abortable) return i;
        if (commands[c].src_ctx == int'(field(header, CW_HDR_SRC_CTX_LSB, CW_CTX_W)) &&
            commands[c].cmd == int'(field(header, CW_HDR_CMD_LSB, CW_CMD_W)))
          return i;
      end
      return 0;
    endfunction

    function logic [3:0] request_type(int cmd);
      case (cmd)
        CW_CMD_PUT: return CW_PKT_PUT;
        CW_CMD_IMM_PUT: return CW_PKT_IMM_PUT;
        CW_CMD_NTF_PUT: return CW_PKT_NTF_PUT;
        CW_CMD_GET: return CW_PKT_GET_REQ;
        CW_CMD_SEND: return CW_PKT_SEND;
        default: return CW_PKT_AMO_REQ;
      endcase
    endfunction

    // Latest pin event that a request's tag must follow: its doorbell, the first payload read of
    // a put, and the tail of the previous holder of the tag
    function longint tag_floor(int node, int id, int tag, output string reason);
      longint floor = commands[id].accept_cycle;
      reason = $sformatf("command %0d doorbell at cycle %0d", id, floor);
      if (commands[id].read_seen && commands[id].read_cycle > floor) begin
        floor = commands[id].read_cycle;
        reason = $sformatf("command %0d first payload read at cycle %0d", id, floor);
      end
      if (tag_owner[node].exists(tag)) begin
        int previous = tag_owner[node][tag];
        if (commands[previous].packet_seen && commands[previous].tail_cycle > floor) begin
          floor = commands[previous].tail_cycle;
          reason = $sformatf("command %0d tag %0d freed after the tail of command %0d at cycle %0d",
                             id, tag, previous, floor);
        end
      end
      return floor;
    endfunction

    // Tags are taken in packet order, so once one request packet shows a tag taken after a
    // teardown started, every later packet of the node took its tag after that start too. A
    // command of the torn-down context that had no tag at the start must send no packet.
    function void teardown_packet(int node, int id, int tag);
      string reason;
      longint floor = tag_floor(node, id, tag, reason);
      int ctx = commands[id].src_ctx;
      foreach (td_active[node][i]) begin
        int c = td_active[node][i];
        if (td_answered[node][c] >= 0 && floor > td_answered[node][c] &&
            td_late_packet[node][c] < 0) begin
          td_late_packet[node][c] = id;
          td_late_reason[node][c] = reason;
          td_late_total++;
        end
      end

      // Count the packets of torn-down contexts that the rule could refuse
      if (commands[id].abortable && ctx_teardown[node][ctx] && td_answered[node][ctx] >= 0) begin
        td_packets_after++;
        if (floor > commands[id].accept_cycle) td_packets_bounded++;
      end
      if (commands[id].abortable && ctx_teardown[node][ctx] && td_late_packet[node][ctx] >= 0)
        error($sformatf("command %0d of node %0d ctx %0d sent a request packet, but it took its tag after the TD_CMD write's B at cycle %0d (%s)",
                        id, node, ctx, td_answered[node][ctx], td_late_reason[node][ctx]));
    endfunction

    // Note the first read that covers the first source byte of each waiting put. A read of another
    // unit at that address can only move the bound earlier.
    function void axi_ar(int node, longint unsigned addr, int beats);
      for (int i = read_wait[node].size() - 1; i >= 0; i--) begin
        int id = read_wait[node][i];
        if (commands[id].packet_seen || commands[id].done || commands[id].uncertain) begin
          read_wait[node].delete(i);
        end else if (commands[id].src_phys >= addr && commands[id].src_phys < addr + 32 * beats)
        begin
          commands[id].read_seen = 1;
          commands[id].read_cycle = cycle;
          read_wait[node].delete(i);
        end
      end
    endfunction

    // Record the B of an accepted TD_CMD write, by which its teardown has started
    function void teardown_answered(int node, int ctx);
      if (ctx_teardown[node][ctx] && td_answered[node][ctx] < 0) begin
        recv_ctrl_end(node, ctx);
        td_answered[node][ctx] = cycle;
        td_answered_total++;
      end
    endfunction

    // Record the tag of a request and check it was free
    function void take_tag(int node, int id, logic [255:0] header);
      int tag = int'(field(header, CW_HDR_TAG_LSB, CW_TAG_W));
      int gen = int'(field(header, CW_HDR_GEN_LSB, CW_GEN_W));
      teardown_packet(node, id, tag);
      commands[id].tag = tag;
      commands[id].gen = gen;
      commands[id].tag_seen = 1;
      if (tag_owner[node].exists(tag)) begin
        int previous = tag_owner[node][tag];
        int same = commands[previous].gen;
        int next = (commands[previous].gen + 1) % 256;
        if (commands[previous].uncertain || commands[previous].orphan ||
            commands[previous].droppable && !commands[previous].ended) begin
          if (gen != same && gen != next)
            error($sformatf("command %0d tag %0d generation %0d, previous owner %0d had %0d", id,
                            tag, gen, previous, same));
        end else if (!commands[previous].ended) begin
          error($sformatf("command %0d took tag %0d while command %0d still holds it", id, tag,
                          previous));
        end else if (gen != next) begin
          error($sformatf("command %0d tag %0d generation %0d, expected %0d after command %0d %s",
                          id, tag, gen, next, previous,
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
      begin
        int index = request_index(node, header);
        id = request_expect[node][index];
        request_expect[node].delete(index);
      end
      cmd = commands[id].cmd;
      commands[id].packet_seen = 1;
      commands[id].tail_cycle = cycle;
      commands[id].packet_order = packet_count[node]++;

      // Treat a packet that ends after the teardown start as a busy tag, which may still end
      // ABORTED. Its tag was taken before the start, and its head may have left long before.
      if (commands[id].abortable) begin
        commands[id].abortable = 0;
        teardown_busy(id);
      end
      if (verbose)
        $display("[%0d] trace node %0d request type %0h tag %0d gen %0d for command %0d", cycle, node,
                 header[3:0], field(header, CW_HDR_TAG_LSB, CW_TAG_W),
                 field(header, CW_HDR_GEN_LSB, CW_GEN_W), id);

      // Check the request header
      check_field(id, "TYPE", header, CW_HDR_TYPE_LSB, 4, request_type(cmd));
      check_field(id, "DST_NODE", header, CW_HDR_DST_NODE_LSB, CW_NODE_W,
                  commands[id].dst_number);
      check_field(id, "SRC_NODE", header, CW_HDR_SRC_NODE_LSB, CW_NODE_W, node_numbers[node]);
      check_field(id, "DST_CTX", header, CW_HDR_DST_CTX_LSB, CW_CTX_W, commands[id].dst_ctx);
      check_field(id, "SRC_CTX", header, CW_HDR_SRC_CTX_LSB, CW_CTX_W, commands[id].src_ctx);
      check_field(id, "INC", header, CW_HDR_INC_LSB, CW_INC_W, commands[id].inc);
      check_field(id, "MGMT", header, CW_HDR_MGMT_BIT, 1, commands[id].mgmt);
      check_field(id, "PRIV", header, CW_HDR_PRIV_BIT, 1, commands[id].priv);
      check_field(id, "IRQ", header, CW_HDR_IRQ_BIT, 1, commands[id].irq);
      check_field(id, "BYPASS", header, CW_HDR_BYPASS_BIT, 1, commands[id].bypass);
      check_field(id, "NTF_EN", header, CW_HDR_NTF_EN_LSB, CW_NTF_EN_W, commands[id].ntf);
      check_field(id, "CMD", header, CW_HDR_CMD_LSB, CW_CMD_W, cmd);
      if (cmd != CW_CMD_NTF_PUT) begin
        check_field(id, "LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
        check_field(id, "DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                    commands[id].dst_addr);
      end
      if (cmd == CW_CMD_PUT || cmd == CW_CMD_GET)
        check_field(id, "SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                    commands[id].src_addr);
      if (is_atomic(cmd) || cmd == CW_CMD_SEND)
        check_field(id, "SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W, 0);
      check_field(id, "TAG", header, CW_HDR_TAG_LSB, CW_TAG_W, commands[id].tag);
      check_field(id, "GEN", header, CW_HDR_GEN_LSB, CW_GEN_W, commands[id].gen);
      check_field(id, "OFS", header, CW_HDR_OFS_LSB, CW_OFS_W, 0);
      check_field(id, "ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);

      // Check framing and payload
      if (cmd == CW_CMD_PUT) begin
        int first = int'(commands[id].dst_addr & 31);
        int payload = (first + commands[id].len + 31) / 32;
        beats = 2 + payload + (payload % 2);
      end else if (cmd == CW_CMD_SEND) begin
        beats = 4;
        if (packet_beats[node][0].size() > 1 && packet_beats[node][0][1] != '0)
          error($sformatf("send %0d header beat 1 not zero: %h", id, packet_beats[node][0][1]));
        for (int k = 2; k < packet_beats[node][0].size() && k < 4; k++)
          if (packet_beats[node][0][k] != commands[id].msg[(k-2)*256+:256])
            error($sformatf("send %0d payload beat %0d is %h, expected %h", id, k - 2,
                            packet_beats[node][0][k], commands[id].msg[(k-2)*256+:256]));
        if (!abort) payload_bytes[node] += CW_SEND_BYTES;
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
      int origin = node_index(int'(field(header, CW_HDR_DST_NODE_LSB, CW_NODE_W)));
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
      check_field(id, "reply SRC_NODE", header, CW_HDR_SRC_NODE_LSB, CW_NODE_W,
                  node_numbers[node]);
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
      if (overlaps(commands[id].src_phys + offset, commands[id].src_phys + chunk_end,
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

    // Replies to requests that a test placed on the link itself, by tag and generation
    int foreign_keys[NODES][$];

    function void expect_foreign(int node, int tag, int gen);
      foreign_keys[node].push_back((tag << CW_GEN_W) | gen);
    endfunction

    function bit foreign_reply(int node, logic [255:0] header);
      int reply_key = int'((field(header, CW_HDR_TAG_LSB, CW_TAG_W) << CW_GEN_W) |
                           field(header, CW_HDR_GEN_LSB, CW_GEN_W));
      foreach (foreign_keys[node][i])
        if (foreign_keys[node][i] == reply_key) begin
          foreign_keys[node].delete(i);
          return 1;
        end
      return 0;
    endfunction

    function void response_packet(int node, bit abort);
      logic [255:0] header = packet_beats[node][1][0];
      int type_code = int'(header[CW_HDR_TYPE_LSB+:4]);
      int origin = node_index(int'(field(header, CW_HDR_DST_NODE_LSB, CW_NODE_W)));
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
        if (foreign_reply(node, header)) return;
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
        CW_CMD_PUT, CW_CMD_IMM_PUT, CW_CMD_NTF_PUT, CW_CMD_SEND: expected_type = type_code == CW_PKT_ACK ||
            type_code == CW_PKT_NACK;
        default: expected_type = type_code == CW_PKT_AMO_RSP || type_code == CW_PKT_NACK;
      endcase
      if (!expected_type) begin
        error($sformatf("command %0d (command code %0d) answered with packet type %0h", id,
                        commands[id].cmd, type_code));
        return;
      end
      if (type_code == CW_PKT_NACK && is_send(id))
        recv_nack(id, int'(field(header, CW_HDR_ERR_LSB, CW_ERR_W)));
      if (type_code == CW_PKT_NACK) begin
        if (commands[id].outcome != OUT_NACK)
          error($sformatf("command %0d answered NACK %s, expected %s", id,
                          err_name(int'(field(header, CW_HDR_ERR_LSB, CW_ERR_W))),
                          commands[id].outcome == OUT_LOCAL ? "data" : "success"));
        check_field(id, "NACK ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, commands[id].err);
        if (commands[id].cmd != CW_CMD_NTF_PUT) begin
          check_field(id, "NACK LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
          check_field(id, "NACK DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                      commands[id].dst_addr);
        end
        if (commands[id].cmd == CW_CMD_GET)
          check_field(id, "NACK SRC_ADDR", header, CW_HDR_SRC_ADDR_LSB, CW_ADDR_W,
                      commands[id].src_addr);
        nack_seen(id, header);
        if (packet_beats[node][1].size() != 2)
          error($sformatf("command %0d NACK has %0d beats", id, packet_beats[node][1].size()));
      end else if (type_code == CW_PKT_ACK) begin
        if (commands[id].outcome != OUT_ACK)
          error($sformatf("command %0d answered ACK, expected NACK %s", id,
                          err_name(commands[id].err)));
        check_field(id, "reply ERR", header, CW_HDR_ERR_LSB, CW_ERR_W, 0);
        if (is_send(id) && commands[id].recv_state != RECV_ALLOC)
          error($sformatf("send %0d answered ACK without a slot", id));
        if (commands[id].cmd != CW_CMD_NTF_PUT) begin
          check_field(id, "ACK LEN", header, CW_HDR_LEN_LSB, CW_LEN_W, commands[id].len);
          check_field(id, "ACK DST_ADDR", header, CW_HDR_DST_ADDR_LSB, CW_ADDR_W,
                      commands[id].dst_addr);
        end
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
        count_drop(id);
        if (chunk_end < commands[id].len) return;
        if (commands[id].outcome == OUT_NACK)
          error($sformatf("command %0d sent every chunk, expected NACK %s", id,
                          err_name(commands[id].err)));
      end

      // The command has had its last reply
      response_expect[node].delete(index);
      commands[id].done = 1;
      commands[id].reply_cycle = cycle;
      if (type_code != CW_PKT_GET_RSP) count_drop(id);
      if ((is_put_type(id) || is_send(id)) && commands[id].writes) begin
        apply_writes(id, commands[id].outcome == OUT_ACK);
        retire_writer(id);
      end
      if (is_acked(id) && type_code == CW_PKT_ACK && !commands[id].late) commands[id].ended = 1;
      if (is_get(id) && commands[id].ntf_kind == NTF_NONE) commands[id].ended = 1;
    endfunction

    // A reply for a command whose fate a reset made unknown
    function void uncertain_reply(int id, int node, int type_code, bit abort);
      if (type_code == CW_PKT_ACK) commands[id].ack_seen = 1;
      if (type_code == CW_PKT_NACK && is_send(id))
        recv_nack(id, int'(field(packet_beats[node][1][0], CW_HDR_ERR_LSB, CW_ERR_W)));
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

    // Take back the NACK of a command that the origin will not receive or count
    function void forget_nack(int node, int id);
      counts[node].nack_rx--;
      for (int i = error_events[node].size() - 1; i >= 0; i--)
        if (error_events[node][i].remote && error_events[node][i].id == id) begin
          error_events[node].delete(i);
          break;
        end
    endfunction

    // Account for a reply the origin drops because its context changed in flight
    function void reply_dropped(int id);
      int node = commands[id].src_node;
      if (commands[id].outcome == OUT_NACK) begin
        forget_nack(node, id);
      end else if (commands[id].outcome == OUT_ACK) begin
        if (is_acked(id)) counts[node].ack_rx--;
      end else begin
        error($sformatf("command %0d has no reply to drop", id));
        return;
      end
      counts[node].stale_drop++;
      make_orphan(id);
    endfunction

    // Count one dropped reply of a command. A reply of a command that a teardown ended counts as
    // late or stale, because the pins do not show whether it reached the get tracker before the
    // teardown's end. Stale is checked first, as in the engine.
    function void count_drop(int id);
      int node = commands[id].src_node;
      if (commands[id].stale) begin
        counts[node].stale_drop++;
      end else if (commands[id].drop_either) begin
        counts[node].drop_either++;
        if (commands[id].either_in_flight++ == 0) either_ids.push_back(id);
      end else if (commands[id].late) begin
        counts[node].late_drop++;
      end else begin
        return;
      end
      commands[id].drop_counted = 1;
    endfunction

    // A reply whose drop was counted as late or stale reaches its origin. Once the TD_STATUS read
    // that showed the teardown's end has been seen, the reply found the context disabled.
    function void reply_arrival(int node, logic [255:0] header);
      int ctx = int'(field(header, CW_HDR_DST_CTX_LSB, CW_CTX_W));
      int tag = int'(field(header, CW_HDR_TAG_LSB, CW_TAG_W));
      int gen = int'(field(header, CW_HDR_GEN_LSB, CW_GEN_W));
      foreach (either_ids[i]) begin
        int id = either_ids[i];
        if (commands[id].src_node == node && commands[id].src_ctx == ctx &&
            commands[id].tag == tag && commands[id].gen == gen) begin
          if (--commands[id].either_in_flight == 0) either_ids.delete(i);
          if (commands[id].stale && counts[node].drop_either > 0) begin
            counts[node].drop_either--;
            counts[node].stale_drop++;
          end
          return;
        end
      end
    endfunction

    // Count the reply that left the destination before its command's end was known. The end
    // shows that the origin dropped it.
    function void count_seen_drop(int id);
      if (!is_get(id) && commands[id].reply_cycle > 0 && !commands[id].drop_counted)
        count_drop(id);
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
      if (commands[id].outcome == OUT_ACK && is_acked(id)) counts[node].ack_rx--;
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
      if (commands[id].outcome == OUT_ACK && is_acked(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) begin
        forget_nack(node, id);
      end
      commands[id].late = replies_late;
      count_seen_drop(id);
      extras_optional(id);
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = CW_ERR_TIMEOUT;
      if (commands[id].outcome == OUT_ACK && is_get(id)) commands[id].outcome = OUT_LOCAL;
      foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) return;
      ntf_open[node].push_back(id);
    endfunction

    // Let every write through a remapped page land in the old or the new frame
    function void remap_page(int node, longint unsigned page, longint unsigned new_frame);
      foreach (commands[id])
        if (!commands[id].bypass && !commands[id].mgmt && !commands[id].dst_fault &&
            write_node(id) == node && (commands[id].dst_addr >> 12) == page) begin
          commands[id].dst_dual = 1;
          commands[id].dst_alt = (new_frame << 12) | (commands[id].dst_addr & 12'hfff);
        end
    endfunction

    // Software placed new bytes in a frame, so earlier expectations there no longer hold
    function void forget_range(int node, longint unsigned lo, longint unsigned hi);
      for (longint unsigned a = lo; a < hi; a++)
        if (expect_mem.exists(key(node, a))) expect_mem.delete(key(node, a));
    endfunction

    // Forget what a node reset loses
    function void node_reset(int node);
      int already = uncertain_ids.size();
      xlat.node_reset(node);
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
      extra_open[node].delete();
      for (int i = armed.size() - 1; i >= 0; i--) if (armed[i] / CW_NUM_CTX == node) armed.delete(i);
      foreach (commands[id])
        if (commands[id].src_node == node && !commands[id].ended) commands[id].lost = 1;

      // A send cut by its origin's reset after its slot was allocated leaves an error record
      for (int n = 0; n < NODES; n++) begin
        foreach (recv_owed[n][i])
          if (commands[recv_owed[n][i]].src_node == node) commands[recv_owed[n][i]].record_loose = 1;
        for (int c = 0; c < CW_NUM_CTX; c++)
          foreach (recv_queue[n][c][i])
            if (commands[recv_queue[n][c][i]].src_node == node)
              commands[recv_queue[n][c][i]].record_loose = 1;
      end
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
      extras_optional(id);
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
      if (is_send(id) && commands[id].recv_state == RECV_ALLOC) apply_writes(id, 0);

      // Chunks of a get already counted as written may be lost
      if (is_get(id) && commands[id].next_offset > 0)
        for (longint unsigned a = commands[id].dst_addr;
             a < commands[id].dst_addr + commands[id].next_offset; a++)
          expect_mem[key(commands[id].src_node, a - commands[id].dst_addr + commands[id].dst_phys)]
              .push_back(host_byte(commands[id].src_node,
                                   a - commands[id].dst_addr + commands[id].dst_phys));

      // A peer's command may still end once, in any way
      if (commands[id].src_node < NODES) begin
        bit listed = 0;
        foreach (ntf_open[commands[id].src_node][i])
          if (ntf_open[commands[id].src_node][i] == id) listed = 1;
        if (!listed) ntf_open[commands[id].src_node].push_back(id);
      end
    endfunction

    // Ring configuration mirror
    function void set_ring(int node, int ctx, longint unsigned base, int log_size);
      rings[node][ctx].configured = 1;
      rings[node][ctx].base = base & 48'hffff_ffff_fff0;
      rings[node][ctx].log_size = (log_size > 15) ? 15 : log_size;
      note_ring_span(node, rings[node][ctx].base, ring_bytes(node, ctx));
    endfunction

    function void set_irq(int node, int ctx, int threshold, int holdoff, logic [31:0] msi_data);
      rings[node][ctx].threshold = threshold;
      rings[node][ctx].holdoff = holdoff;
      rings[node][ctx].msi_data = msi_data;

      // A holdoff of 0 cancels the running period without an MSI
      if (holdoff == 0) holds[node][ctx].delete();
    endfunction

    function int ring_size(int node, int ctx);
      return 1 << rings[node][ctx].log_size;
    endfunction

    function longint unsigned ring_bytes(int node, int ctx);
      return longint'(CW_NE_BYTES) << rings[node][ctx].log_size;
    endfunction

    // Distance of an address above a ring base, in the 48-bit address space
    function longint unsigned ring_offset(longint unsigned base, longint unsigned addr);
      return (addr - base) & 48'hffff_ffff_ffff;
    endfunction

    // Slot address of a running write index
    function longint unsigned slot_addr(int node, int ctx, int index);
      return (rings[node][ctx].base + CW_NE_BYTES * (index & (ring_size(node, ctx) - 1))) &
          48'hffff_ffff_ffff;
    endfunction

    // Find the ring of an entry write from the ring registers. The ring whose next slot is the
    // address wins, so that a ring placed over another one is still told apart.
    function int ring_owner(int node, longint unsigned addr);
      int holder = -1;
      for (int c = 0; c < CW_NUM_CTX; c++) begin
        if (!rings[node][c].configured ||
            ring_offset(rings[node][c].base, addr) >= ring_bytes(node, c))
          continue;
        if (addr == slot_addr(node, c, rings[node][c].write_index)) return c;
        if (holder < 0) holder = c;
      end
      return holder;
    endfunction

    // Keep every span a ring has covered, because its entries stay in memory after it moves
    function void note_ring_span(int node, longint unsigned lo, longint unsigned bytes);
      foreach (ring_span_lo[node][i])
        if (ring_span_lo[node][i] == lo && ring_span_bytes[node][i] >= bytes) return;
      ring_span_lo[node].push_back(lo);
      ring_span_bytes[node].push_back(bytes);
    endfunction

    function bit in_ring_span(int node, longint unsigned addr);
      int last = ring_span_last[node];
      if (last < ring_span_lo[node].size() &&
          ring_offset(ring_span_lo[node][last], addr) < ring_span_bytes[node][last])
        return 1;
      foreach (ring_span_lo[node][i])
        if (ring_offset(ring_span_lo[node][i], addr) < ring_span_bytes[node][i]) begin
          ring_span_last[node] = i;
          return 1;
        end
      return 0;
    endfunction

    // Full against the oldest read index software may still have in force
    function bit ring_full(int node, int ctx);
      return ring_used(node, ctx, rings[node][ctx].read_index) >= ring_size(node, ctx);
    endfunction

    // Entries in the ring; software may read RING_WRITE ahead of the entries seen in memory
    function int ring_used(int node, int ctx, int read_index);
      int used = (rings[node][ctx].write_index - read_index) & 16'hffff;
      return (used >= 32768) ? 0 : used;
    endfunction

    // A RING_READ write takes effect at some point before its B
    function void ring_read_begin(int node, int ctx, int value);
      rings[node][ctx].read_newest = value & 16'hffff;
      rings[node][ctx].read_busy++;
    endfunction

    function void ring_read_end(int node, int ctx);
      if (--rings[node][ctx].read_busy <= 0) begin
        rings[node][ctx].read_busy = 0;
        rings[node][ctx].read_index = rings[node][ctx].read_newest;
      end
    endfunction

    // Mark every open expectation of a ring that may be dropped
    function void mark_droppable(int node, int ctx);
      rings[node][ctx].full_seen = 1;
      foreach (ntf_open[node][i])
        if (commands[ntf_open[node][i]].src_ctx == ctx) commands[ntf_open[node][i]].droppable = 1;
      foreach (extra_open[node][i]) if (extra_open[node][i].ctx == ctx) extra_open[node][i].droppable = 1;
    endfunction

    function void add_extra(int id, int node, int ctx, int kind, bit optional);
      extra_t item = '{id, node, ctx, kind, optional, 0};
      if (rings[node][ctx].configured && ring_full(node, ctx)) item.droppable = 1;
      extra_open[node].push_back(item);
    endfunction

    // Requester, responder and destination completer entries of one command
    function void expect_extras(int id);
      int cmd = commands[id].cmd;
      int ntf = commands[id].ntf;
      outcome_e outcome = commands[id].outcome;
      if (commands[id].ntf_kind != NTF_NONE && rings[commands[id].src_node][commands[id].src_ctx].configured &&
          ring_full(commands[id].src_node, commands[id].src_ctx))
        commands[id].droppable = 1;
      if (outcome == OUT_ORIGIN) return;
      if (ntf[CW_NTF_EN_REQ])
        add_extra(id, commands[id].src_node, commands[id].src_ctx, CW_NE_KIND_REQ,
                  commands[id].abort || commands[id].abortable);
      if (commands[id].dst_node >= NODES) return;
      if (ntf[CW_NTF_EN_RSP] && (is_get(id) || is_atomic(cmd)) &&
          (outcome == OUT_ACK || outcome == OUT_LOCAL && is_get(id)))
        add_extra(id, commands[id].dst_node, commands[id].dst_ctx, CW_NE_KIND_RSP, 0);
      if (outcome == OUT_ACK && (cmd == CW_CMD_NTF_PUT || is_put_type(id) && ntf[CW_NTF_EN_CMP]))
        add_extra(id, commands[id].dst_node, commands[id].dst_ctx, CW_NE_KIND_CMP, 0);
    endfunction

    function void drop_extras(int id, bit remote_only);
      for (int n = 0; n < NODES; n++)
        for (int i = extra_open[n].size() - 1; i >= 0; i--)
          if (extra_open[n][i].id == id && (!remote_only || extra_open[n][i].kind != CW_NE_KIND_REQ))
            extra_open[n].delete(i);
    endfunction

    function void extras_optional(int id);
      for (int n = 0; n < NODES; n++)
        foreach (extra_open[n][i]) if (extra_open[n][i].id == id) extra_open[n][i].optional = 1;
    endfunction

    // Fields an entry of the given kind carries for a command
    function void entry_fields(int id, int kind, output logic [63:0] data, output int aux,
                               output int peer, output int peer_ctx);
      int cmd = commands[id].cmd;
      bit toward_origin = kind == CW_NE_KIND_RSP || kind == CW_NE_KIND_CMP && is_acked(id);
      peer = toward_origin ? node_numbers[commands[id].src_node] : commands[id].dst_number;
      peer_ctx = toward_origin ? commands[id].src_ctx : commands[id].dst_ctx;
      aux = 0;
      data = commands[id].dst_addr;
      case (kind)
        CW_NE_KIND_REQ: begin
          if (cmd == CW_CMD_PUT) data = commands[id].src_addr;
          if (cmd == CW_CMD_SEND) data = commands[id].msg[63:0];
          if (cmd == CW_CMD_NTF_PUT) begin
            data = commands[id].data[CW_CD_NTF_VALUE_LSB+:64];
            aux = int'(commands[id].data[CW_CD_NTF_VALUE8_LSB+:8]);
          end
        end
        CW_NE_KIND_RSP: if (is_get(id)) data = commands[id].src_addr;
        CW_NE_KIND_CMP: begin
          if (cmd == CW_CMD_NTF_PUT) begin
            data = commands[id].data[CW_CD_NTF_VALUE_LSB+:64];
            aux = int'(commands[id].data[CW_CD_NTF_VALUE8_LSB+:8]);
          end else if (is_atomic(cmd)) begin
            data = commands[id].old_value;
          end
        end
        default: begin
          aux = commands[id].ntf_err;
          data = error_data(id);
        end
      endcase
    endfunction

    function string kind_name(int kind);
      case (kind)
        CW_NE_KIND_REQ: return "requester";
        CW_NE_KIND_RSP: return "responder";
        CW_NE_KIND_CMP: return "completer";
        default: return "error";
      endcase
    endfunction

    // Host writes of the AXI master, tracked until their B
    function void axi_aw(int node, logic [6:0] id, longint unsigned addr, int beats);
      int serial = write_serial[node]++;
      open_write_t item = '{int'(id), addr, (addr & ~longint'(31)) + 32 * beats, cycle, 0, serial};
      open_writes[node].push_back(item);
      w_pending[node].push_back('{serial, int'(id), addr & ~longint'(31), beats});
      write_spans[node][serial] = '{~longint'(0), 0, 0};
    endfunction

    // Narrow each write to the bytes its strobes select. W beats follow AW order, so the beat
    // belongs to the oldest write still owed data.
    function void axi_w(int node, logic [6:0] id, longint unsigned line_addr, logic [31:0] strb);
      int serial;
      if (w_pending[node].size() == 0) begin
        error($sformatf("node %0d W beat at %h for ID %h with no write address", node, line_addr,
                        id));
        return;
      end
      serial = w_pending[node][0].serial;
      w_serial[node] = serial;
      if (w_pending[node][0].id != int'(id) || w_pending[node][0].line != line_addr)
        error($sformatf("node %0d W beat for ID %h at %h, expected ID %h at %h", node, id,
                        line_addr, w_pending[node][0].id, w_pending[node][0].line));

      // Widen the span to the first and last strobe of the beat
      if (strb != 0) begin
        int first = 0;
        int last = 31;
        while (!strb[first]) first++;
        while (!strb[last]) last--;
        if (line_addr + first < write_spans[node][serial].lo)
          write_spans[node][serial].lo = line_addr + first;
        if (line_addr + last + 1 > write_spans[node][serial].hi)
          write_spans[node][serial].hi = line_addr + last + 1;
      end
      w_pending[node][0].line += 32;
      if (--w_pending[node][0].beats_left > 0) return;

      // Last beat: the open write now covers its strobed bytes only
      void'(w_pending[node].pop_front());
      write_spans[node][serial].complete = 1;
      foreach (open_writes[node][i])
        if (open_writes[node][i].serial == serial) begin
          if (write_spans[node][serial].hi > 0) begin
            open_writes[node][i].lo = write_spans[node][serial].lo;
            open_writes[node][i].hi = write_spans[node][serial].hi;
          end
          open_writes[node][i].refined = 1;
          break;
        end
    endfunction

    // Forget the spans of writes that are closed and in no snapshot still to be checked
    function void prune_spans(int node);
      int oldest = write_serial[node];
      int serial;
      if (keep_spans) return;
      if (open_writes[node].size() > 0 && open_writes[node][0].serial < oldest)
        oldest = open_writes[node][0].serial;
      foreach (aw_snapshots[node][s])
        if (aw_snapshots[node][s].size() > 0 && aw_snapshots[node][s][0].serial < oldest)
          oldest = aw_snapshots[node][s][0].serial;
      while (write_spans[node].first(serial) && serial < oldest) write_spans[node].delete(serial);
      while (write_owners[node].first(serial) && serial < oldest) write_owners[node].delete(serial);
    endfunction

    // Writes still open when an engine write first raises AWVALID
    function void ntf_awvalid(int node);
      open_write_t snapshot[$] = open_writes[node];
      aw_snapshots[node].push_back(snapshot);
      ntf_aw_cycles[node].push_back(cycle);
    endfunction

    function void axi_b(int node, logic [6:0] id);
      foreach (open_writes[node][i])
        if (open_writes[node][i].id == int'(id)) begin
          if ((id >> 4) == CW_WR_CLIENT_NTF && cycle - open_writes[node][i].aw_cycle > ntf_b_wait_max[node])
            ntf_b_wait_max[node] = int'(cycle - open_writes[node][i].aw_cycle);
          if ((id >> 4) == CW_WR_CLIENT_NTF) begin
            entry_reported(node, open_writes[node][i].lo);
            ntf_error_seen(node, open_writes[node][i].lo, open_writes[node][i].hi);
            recv_record_b(node, open_writes[node][i].lo);
          end
          open_writes[node].delete(i);
          prune_spans(node);
          return;
        end
      error($sformatf("node %0d B for ID %h with no write open", node, id));
    endfunction

    // A write of the client over bytes [lo, hi) open in the snapshot. Every write of a snapshot has
    // its W beats in by the time the engine write's own beat is seen, because W follows AW order,
    // so its strobed bytes are known. A write without them keeps the bytes of its address range.
    // With an owner given, a write whose data only other commands explain is not counted.
    function bit write_open(int node, ref open_write_t snapshot[$], input int client,
                            input longint unsigned lo, input longint unsigned hi,
                            input int owner = -1);
      foreach (snapshot[i]) begin
        longint unsigned write_lo = snapshot[i].lo;
        longint unsigned write_hi = snapshot[i].hi;
        int serial = snapshot[i].serial;
        if ((snapshot[i].id >> 4) != client) continue;
        spans_checked++;
        if (!snapshot[i].refined) spans_late_w++;
        if (write_spans[node].exists(serial) && write_spans[node][serial].complete &&
            write_spans[node][serial].hi > 0) begin
          write_lo = write_spans[node][serial].lo;
          write_hi = write_spans[node][serial].hi;
        end else begin
          spans_unresolved++;
        end
        if (write_lo < hi && write_hi > lo && !other_owner(node, serial, owner)) return 1;
      end
      return 0;
    endfunction

    // A write whose data only commands other than the owner explain
    function bit other_owner(int node, int serial, int owner);
      int found[$];
      if (owner < 0 || !write_owners[node].exists(serial)) return 0;
      found = write_owners[node][serial].find_first_index(item) with (item == owner);
      return found.size() == 0;
    endfunction

    // Data of the operation must have every B back before its entry's AW
    function void check_acknowledged(int node, int id, int kind, ref open_write_t snapshot[$]);
      longint unsigned lo = commands[id].dst_phys;
      longint unsigned hi = commands[id].dst_phys + commands[id].len;
      if (kind == CW_NE_KIND_CMP && is_acked(id)) begin
        if (is_put_type(id) && write_open(node, snapshot, CW_WR_CLIENT_CMP_REQ, lo, hi, id))
          error($sformatf("command %0d completer entry issued before the B of its data", id));
        foreach (active_writers[node][i]) begin
          int older = active_writers[node][i];
          if (older != id && is_put_type(older) && commands[older].packet_seen &&
              commands[older].src_node == commands[id].src_node &&
              commands[older].packet_order < commands[id].packet_order &&
              write_open(node, snapshot, CW_WR_CLIENT_CMP_REQ, commands[older].dst_phys,
                         commands[older].dst_phys + commands[older].len, older))
            error($sformatf("command %0d completer entry issued before the B of older put %0d",
                            id, older));
        end
      end
      if (is_get(id) && (kind == CW_NE_KIND_CMP || kind == CW_NE_KIND_ERR) &&
          write_open(node, snapshot, CW_WR_CLIENT_CMP_RSP, lo, hi))
        error($sformatf("command %0d %s entry issued before the B of its get data", id,
                        kind_name(kind)));
      if (is_atomic(commands[id].cmd) && kind == CW_NE_KIND_RSP &&
          write_open(node, snapshot, CW_WR_CLIENT_RSP, lo & ~longint'(7), (lo & ~longint'(7)) + 8))
        error($sformatf("command %0d responder entry issued before the B of its atomic write", id));
    endfunction

    // One write of the notification engine, an entry or an MSI
    function void ntf_write(int node, longint unsigned line_addr, logic [31:0] strb,
                            logic [255:0] data, bit failed = 0);
      open_write_t snapshot[$];
      int lane = 0;
      int bytes = $countones(strb);
      longint unsigned addr;
      prune_spans(node);
      if (aw_snapshots[node].size() == 0) error($sformatf("node %0d engine write without AW", node));
      else snapshot = aw_snapshots[node].pop_front();
      write_aw_cycle = ntf_aw_cycles[node].size() > 0 ? ntf_aw_cycles[node].pop_front() : cycle;
      while (lane < 32 && !strb[lane]) lane++;
      addr = line_addr + lane;
      if (bytes == CW_MSI_DATA_W / 8 && addr == msi_addr[node]) begin
        msi_write(node, data[lane*8+:32], snapshot, failed);
        return;
      end
      if (bytes != CW_NE_BYTES || lane % CW_NE_BYTES != 0 || strb != 32'hffff << lane) begin
        error($sformatf("node %0d engine write at %h with strobes %h is neither entry nor MSI",
                        node, line_addr, strb));
        return;
      end
      if (in_recv_span(node, addr)) begin
        recv_record(node, addr, data[lane*8+:CW_NE_W], snapshot, failed);
        return;
      end
      ring_entry(node, addr, data[lane*8+:CW_NE_W], snapshot, failed);
    endfunction

    // A notification write answered with an error
    function void ntf_write_failed(int node, int ctx, int cmd, longint unsigned addr);
      counts[node].ntf_err++;
      rings[node][ctx].write_error = 1;
      rings[node][ctx].write_failures++;
      note_error(node, CW_ERR_NTF_WRITE, ctx, cmd, 0, 0, addr, -1, cycle);
      if (verbose) $display("[%0d] trace node %0d ctx %0d write error at %h", cycle, node, ctx, addr);
    endfunction

    // Owe an MSI for an entry whatever the moderation
    function void force_msi(int node, int ctx, longint unsigned addr);
      rings[node][ctx].msi_due = 1;
      msi_triggers[node][ctx].push_back(addr);
      msi_trigger_cycles[node][ctx].push_back(cycle);
      arm(node, ctx);
      restart_count(node, ctx, write_aw_cycle - NTF_COUNT_LEAD + 1);
    endfunction

    function void ring_entry(int node, longint unsigned addr, logic [127:0] entry,
                             ref open_write_t snapshot[$], input bit failed = 0);
      int ctx;
      bit irq;
      int expected_index;
      bit expected_phase;
      int id;
      ctx = ring_owner(node, addr);
      if (ctx < 0) begin
        error($sformatf("node %0d entry %h written outside every ring at %h", node, entry, addr));
        return;
      end
      expected_index = rings[node][ctx].write_index & (ring_size(node, ctx) - 1);
      expected_phase = !rings[node][ctx].write_index[rings[node][ctx].log_size];
      entry_total[node]++;
      entry_cycles[node].push_back(cycle);
      if (addr != slot_addr(node, ctx, rings[node][ctx].write_index))
        error($sformatf("node %0d ctx %0d entry at %h, expected index %0d at %h", node, ctx, addr,
                        expected_index, slot_addr(node, ctx, rings[node][ctx].write_index)));
      if (entry[CW_NE_PHASE_BIT] != expected_phase)
        error($sformatf("node %0d ctx %0d entry %0d phase %0d, expected %0d", node, ctx,
                        rings[node][ctx].write_index, entry[CW_NE_PHASE_BIT], expected_phase));
      if (ring_used(node, ctx, rings[node][ctx].read_newest) >= ring_size(node, ctx))
        error($sformatf("node %0d ctx %0d entry written to a full ring (write %0d, read %0d)",
                        node, ctx, rings[node][ctx].write_index, rings[node][ctx].read_newest));
      rings[node][ctx].write_index = (rings[node][ctx].write_index + 1) & 16'hffff;
      if (ring_full(node, ctx)) mark_droppable(node, ctx);
      id = match_entry(node, ctx, entry, snapshot);

      // Follow a failed entry, and every later one until its MSI is placed, in every placement
      irq = id >= 0 && commands[id].irq;
      if (failed) ntf_write_failed(node, ctx, int'(entry[CW_NE_CMD_LSB+:CW_CMD_W]), addr);
      if (failed && readings[node][ctx].size() == 0) open_readings(node, ctx);
      if (readings[node][ctx].size() > 0) begin
        if (irq) rings[node][ctx].irq_entries++;
        reading_entry(node, ctx, addr, irq, failed);
        return;
      end

      // Send the MSI after the entry while a failed MSI is pending and no other MSI is decided
      if (irq) irq_entry(node, ctx, addr);
      if (rings[node][ctx].irq_retry && msi_triggers[node][ctx].size() == 0)
        force_msi(node, ctx, addr);
    endfunction

    // Match one entry to the oldest command that fits every field
    function int match_entry(int node, int ctx, logic [127:0] entry, ref open_write_t snapshot[$]);
      logic [63:0] data = entry[CW_NE_DATA_LSB+:64];
      int aux = int'(entry[CW_NE_AUX_LSB+:CW_AUX_W]);
      int peer = int'(entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W]);
      int peer_ctx = int'(entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W]);
      int cmd = int'(entry[CW_NE_CMD_LSB+:CW_CMD_W]);
      int kind = int'(entry[CW_NE_KIND_LSB+:CW_NE_KIND_W]);
      int len = int'(entry[CW_NE_LEN_LSB+:CW_LEN_W]);
      bit origin_outcome = kind == CW_NE_KIND_ERR ||
          kind == CW_NE_KIND_CMP && (cmd == CW_CMD_GET || is_atomic(cmd));
      int index = -1;
      int id;
      string text;
      ntf_total++;
      text = $sformatf("node %0d ctx %0d %s cmd %0d peer %0d/%0d len %0d data %h aux %0d", node,
                       ctx, kind_name(kind), cmd, peer, peer_ctx, len, data, aux);
      if (verbose) $display("[%0d] trace entry %s", cycle, text);
      if (entry[CW_NE_PHASE_BIT-1:CW_NE_LEN_LSB+CW_LEN_W] != 0)
        error($sformatf("entry %s has reserved bits set: %h", text, entry));

      // Origin outcomes, one per command
      if (origin_outcome) begin
        foreach (ntf_open[node][i]) begin
          int c = ntf_open[node][i];
          bit fits;
          fits = commands[c].src_ctx == ctx && commands[c].cmd == cmd &&
              commands[c].dst_number == peer && commands[c].dst_ctx == peer_ctx &&
              commands[c].len == len;
          if (fits && kind == CW_NE_KIND_ERR) begin
            fits = data == error_data(c) &&
                (commands[c].uncertain || commands[c].ntf_kind == NTF_ERR && aux == commands[c].ntf_err ||
                 (commands[c].abortable || commands[c].td_busy) && aux == CW_ERR_ABORTED);
          end else if (fits) begin
            fits = (commands[c].uncertain || commands[c].ntf_kind == NTF_CMP) && aux == 0 &&
                (is_get(c) ? data == commands[c].dst_addr && commands[c].ntf[CW_NTF_EN_CMP] :
                 is_atomic(cmd) && commands[c].old_seen && data == commands[c].old_value);
          end
          if (fits) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          error($sformatf("entry matches no command: %s", text));
          return -1;
        end
        kind_seen[node][kind]++;
        if (kind == CW_NE_KIND_ERR) err_seen[aux]++;
        id = ntf_open[node][index];
        ntf_open[node].delete(index);
        if (kind == CW_NE_KIND_ERR && aux == CW_ERR_ABORTED && commands[id].abortable &&
            !(commands[id].ntf_kind == NTF_ERR && commands[id].ntf_err == CW_ERR_ABORTED))
          abort_command(id);
        if (kind == CW_NE_KIND_ERR && aux == CW_ERR_ABORTED && commands[id].td_busy &&
            !(commands[id].ntf_kind == NTF_ERR && commands[id].ntf_err == CW_ERR_ABORTED))
          busy_aborted(id);
        commands[id].ntf_seen++;
        commands[id].ended = 1;
        commands[id].failed = kind == CW_NE_KIND_ERR;
        if (is_get(id)) retire_writer(id);
        if (kind == CW_NE_KIND_ERR && aux == CW_ERR_TIMEOUT) begin
          counts[node].local_err++;
          note_error(node, CW_ERR_TIMEOUT, ctx, cmd, 0, peer, commands[id].dst_addr, id,
                     commands[id].accept_cycle);
        end
        if (kind == CW_NE_KIND_ERR) error_entry_seen(node, id, aux);
        if (is_get(id) && kind == CW_NE_KIND_CMP && commands[id].bytes_written < commands[id].len)
          error($sformatf("command %0d completer entry after %0d of %0d bytes written", id,
                          commands[id].bytes_written, commands[id].len));
        check_acknowledged(node, id, kind, snapshot);
        if (commands[id].uncertain)
          $display("[%0d] command %0d ended after the reset with %s", cycle, id, text);
        return id;
      end

      // Requester, responder and destination completer entries
      foreach (extra_open[node][i]) begin
        int c = extra_open[node][i].id;
        logic [63:0] want_data;
        int want_aux;
        int want_peer;
        int want_peer_ctx;
        if (extra_open[node][i].ctx != ctx || extra_open[node][i].kind != kind ||
            commands[c].cmd != cmd || commands[c].len != len)
          continue;
        entry_fields(c, kind, want_data, want_aux, want_peer, want_peer_ctx);
        if (want_data == data && want_aux == aux && want_peer == peer &&
            want_peer_ctx == peer_ctx) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        error($sformatf("entry matches no command: %s", text));
        return -1;
      end
      id = extra_open[node][index].id;
      extra_open[node].delete(index);
      kind_seen[node][kind]++;

      // Entries of one lane keep the lane's order
      foreach (extra_open[node][i]) begin
        int c = extra_open[node][i].id;
        if (extra_open[node][i].kind != kind || extra_open[node][i].ctx != ctx ||
            extra_open[node][i].optional || extra_open[node][i].droppable)
          continue;
        if (kind == CW_NE_KIND_REQ && c < id)
          error($sformatf("requester entry of command %0d written before that of older command %0d",
                          id, c));
        if (kind == CW_NE_KIND_CMP && commands[c].packet_seen &&
            commands[c].src_node == commands[id].src_node &&
            commands[c].packet_order < commands[id].packet_order && commands[c].ack_seen)
          error($sformatf("completer entry of command %0d written before that of older command %0d",
                          id, c));
      end
      check_acknowledged(node, id, kind, snapshot);
      return id;
    endfunction

    // A queued command that teardown turned into ABORTED
    function void abort_command(int id);
      int node = commands[id].src_node;
      foreach (request_expect[node][i])
        if (request_expect[node][i] == id) begin
          request_expect[node].delete(i);
          break;
        end
      if (commands[id].dst_node < NODES)
        foreach (response_expect[commands[id].dst_node][i])
          if (response_expect[commands[id].dst_node][i] == id) begin
            response_expect[commands[id].dst_node].delete(i);
            break;
          end
      if (commands[id].outcome == OUT_ACK && is_acked(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) begin
        counts[node].nack_rx--;
        counts[commands[id].dst_node].nack_tx--;
      end
      if (commands[id].outcome != OUT_ORIGIN) counts[node].local_err++;
      for (int i = error_events[node].size() - 1; i >= 0; i--)
        if (error_events[node][i].id == id) begin
          error_events[node].delete(i);
          break;
        end
      note_error(node, CW_ERR_ABORTED, commands[id].src_ctx, commands[id].cmd, 0,
                 commands[id].dst_number, commands[id].dst_addr, id, commands[id].accept_cycle);
      if (commands[id].writes) retire_writer(id);
      commands[id].writes = 0;
      commands[id].outcome = OUT_ORIGIN;
      commands[id].err = CW_ERR_ABORTED;
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = CW_ERR_ABORTED;
      commands[id].done = 1;
      drop_extras(id, 0);
    endfunction

    // Teardown of a context as software starts and ends it. A command that fails at the origin
    // may still be queued, and then ends ABORTED instead.
    function void teardown_begin(int node, int ctx, longint reply_window = 20000);
      bit listed = 0;
      if (!ctx_teardown[node][ctx]) recv_ctrl_begin(node, ctx, 0);
      ctx_teardown[node][ctx] = 1;
      td_answered[node][ctx] = -1;
      td_late_packet[node][ctx] = -1;
      foreach (td_active[node][i]) if (td_active[node][i] == ctx) listed = 1;
      if (!listed) td_active[node].push_back(ctx);
      foreach (commands[id])
        if (commands[id].src_node == node && commands[id].src_ctx == ctx &&
            !commands[id].packet_seen && !commands[id].uncertain && !commands[id].abortable &&
            (!commands[id].ended ||
             commands[id].outcome == OUT_ORIGIN && commands[id].ntf_seen == 0)) begin
          bit listed = 0;
          commands[id].abortable = 1;
          extras_optional(id);
          foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) listed = 1;
          if (!listed) ntf_open[node].push_back(id);
        end

      // Busy tags of the context may end ABORTED instead
      foreach (commands[id])
        if (commands[id].src_node == node && commands[id].src_ctx == ctx &&
            commands[id].packet_seen && commands[id].ntf_seen == 0 && !commands[id].uncertain &&
            !commands[id].orphan && !commands[id].stale &&
            (!commands[id].done || commands[id].reply_cycle + reply_window >= cycle))
          teardown_busy(id);
    endfunction

    // A command whose tag may still be busy when the teardown starts
    function void teardown_busy(int id);
      int node = commands[id].src_node;
      bit listed = 0;
      if (commands[id].td_busy) return;
      commands[id].td_busy = 1;
      extras_optional(id);

      // Chunks already sent may still be refused, so their bytes may stay old
      if (is_get(id)) begin
        if (commands[id].outcome == OUT_ACK) commands[id].outcome = OUT_LOCAL;
        for (longint unsigned a = commands[id].dst_addr;
             a < commands[id].dst_addr + commands[id].next_offset; a++)
          expect_mem[key(node, a - commands[id].dst_addr + commands[id].dst_phys)].push_back(
              host_byte(node, a - commands[id].dst_addr + commands[id].dst_phys));
      end
      foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) listed = 1;
      if (!listed) ntf_open[node].push_back(id);
    endfunction

    // Error capture of an ABORTED busy tag
    function void abort_event(int id);
      int node = commands[id].src_node;
      counts[node].local_err++;
      note_error(node, CW_ERR_ABORTED, commands[id].src_ctx, commands[id].cmd, 0,
                 commands[id].dst_number,
                 commands[id].cmd == CW_CMD_NTF_PUT ? 0 : commands[id].dst_addr, id,
                 commands[id].accept_cycle);
    endfunction

    // A racing busy tag that the engine ended ABORTED. Its ACK or NACK is dropped, not counted.
    function void busy_aborted(int id);
      int node = commands[id].src_node;
      if (commands[id].outcome == OUT_ACK && is_acked(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) forget_nack(node, id);
      commands[id].late = 1;
      commands[id].drop_either = 1;
      count_seen_drop(id);
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = CW_ERR_ABORTED;
      abort_event(id);
    endfunction

    // The destination never answers, because it is held in reset
    function void expect_no_reply(int id);
      int dst = commands[id].dst_node;
      if (dst < NODES) begin
        if (commands[id].outcome == OUT_NACK) counts[dst].nack_tx--;
        foreach (response_expect[dst][i])
          if (response_expect[dst][i] == id) begin
            response_expect[dst].delete(i);
            break;
          end
      end
      drop_extras(id, 1);
      if (commands[id].writes && !is_get(id)) retire_writer(id);
    endfunction

    // A busy tag that the teardown ends. Its replies never come (0), arrive while the context is
    // enabled (1) or after it was disabled (2), or were all claimed before the end and are written (3).
    function void expect_aborted(int id, int replies);
      int node = commands[id].src_node;
      int dst = commands[id].dst_node;
      if (commands[id].outcome == OUT_ACK && is_acked(id)) counts[node].ack_rx--;
      if (commands[id].outcome == OUT_NACK) begin
        forget_nack(node, id);
      end
      if (replies == 0) expect_no_reply(id);
      commands[id].late = replies == 1;
      commands[id].stale = replies == 2;
      count_seen_drop(id);
      commands[id].td_busy = 1;
      extras_optional(id);
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = CW_ERR_ABORTED;
      if (commands[id].outcome == OUT_ACK && is_get(id) && replies != 3)
        commands[id].outcome = OUT_LOCAL;
      abort_event(id);
      foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) return;
      ntf_open[node].push_back(id);
    endfunction

    function void teardown_end(int node, int ctx);
      ctx_teardown[node][ctx] = 0;
      ctx_enable[node][ctx] = 0;

      // Replies that leave their destination from now on find the context disabled
      foreach (commands[id])
        if (commands[id].src_node == node && commands[id].src_ctx == ctx &&
            commands[id].drop_either)
          commands[id].stale = 1;
      for (int i = td_active[node].size() - 1; i >= 0; i--)
        if (td_active[node][i] == ctx) td_active[node].delete(i);
    endfunction

    // Interrupt moderation per context
    int armed[$];

    function void arm(int node, int ctx);
      if (armed.find_first_index(item) with (item == node * CW_NUM_CTX + ctx).size() == 0)
        armed.push_back(node * CW_NUM_CTX + ctx);
    endfunction

    // Restart the count and the holdoff period at a decision
    function void restart_count(int node, int ctx, longint floor);
      rings[node][ctx].pending = 0;
      rings[node][ctx].hold_floor = floor;
      holds[node][ctx].delete();
    endfunction

    function void irq_entry(int node, int ctx, longint unsigned addr);
      int threshold = rings[node][ctx].threshold;
      rings[node][ctx].irq_entries++;

      // A holdoff set while entries were pending waits for the next restart
      if (rings[node][ctx].holdoff > 0 &&
          (holds[node][ctx].size() > 0 || rings[node][ctx].pending == 0))
        holds[node][ctx].push_back('{write_aw_cycle, addr, 0});
      if (rings[node][ctx].pending < 16'hffff) rings[node][ctx].pending++;
      arm(node, ctx);

      // Decide by count, in the cycle the trigger is counted
      if (threshold > 0 && rings[node][ctx].pending >= threshold && !count_open(node, ctx)) begin
        rings[node][ctx].msi_due = 1;
        msi_triggers[node][ctx].push_back(addr);
        msi_trigger_cycles[node][ctx].push_back(cycle);
        restart_count(node, ctx, write_aw_cycle - NTF_COUNT_LEAD + 1);
      end
    endfunction

    // Longest wait of the holdoff bound so far, 32 + A x (W + 4) + 16 x W
    function longint holdoff_limit(int node);
      longint response = ntf_b_wait_max[node];
      foreach (open_writes[node][i])
        if ((open_writes[node][i].id >> 4) == CW_WR_CLIENT_NTF &&
            cycle - open_writes[node][i].aw_cycle > response)
          response = cycle - open_writes[node][i].aw_cycle;
      return 32 + longint'(armed_max[node]) * (response + 4) + 16 * response;
    endfunction

    // First cycle of the unit that is the holdoff after the unit of the count
    function longint holdoff_deadline(int node, longint counted, int holdoff, int shift);
      longint unit = 1 << CW_IRQ_UNIT_LOG2;
      longint base = holdoff_time_base[node] + shift;
      longint units = counted >= base ? (counted - base) / unit : -((base - counted + unit - 1) / unit);
      return base + unit * (units + longint'(holdoff));
    endfunction

    // First entry that can only belong to the running period, or -1
    function int first_certain(int node, int ctx);
      foreach (holds[node][ctx][i]) if (!holds[node][ctx][i].either) return i;
      return -1;
    endfunction

    // Check a holdoff MSI and split its entries from those of the next period.
    // The pins do not show the cycle the MSI was decided. It lies between the earliest deadline and
    // the MSI's AWVALID, and no further back than the holdoff bound. An entry written after the
    // earliest decision, up to the last entry whose B came before the MSI, may belong to either.
    function void holdoff_msi(int node, int ctx, ref open_write_t snapshot[$]);
      int holdoff = rings[node][ctx].holdoff;
      int count = holds[node][ctx].size();
      longint msi_aw = write_aw_cycle;
      longint earliest;
      longint decision;
      longint deadline;
      bit done[$];
      int last_done = -1;
      int latest_first = 0;
      int split = 1;
      if (holdoff == 0 || count == 0) begin
        error($sformatf("node %0d ctx %0d MSI with %0d pending and no holdoff running, threshold %0d holdoff %0d",
                        node, ctx, rings[node][ctx].pending, rings[node][ctx].threshold, holdoff));
        restart_count(node, ctx, msi_aw);
        return;
      end

      // Compare with the earliest deadline, from the first entry that may have started the period
      earliest = earliest_deadline(node, ctx);
      if (msi_aw < earliest)
        error($sformatf("node %0d ctx %0d holdoff MSI %0d cycles before its earliest deadline (first entry AWVALID %0d, holdoff %0d)",
                        node, ctx, earliest - msi_aw, holds[node][ctx][0].aw_cycle, holdoff));
      if (msi_aw - earliest < holdoff_margin[node]) holdoff_margin[node] = msi_aw - earliest;

      // Measure the lateness from the latest entry that may have started the period
      while (latest_first < count - 1 && holds[node][ctx][latest_first].either) latest_first++;
      deadline = holdoff_deadline(node, holds[node][ctx][latest_first].aw_cycle, holdoff, 0);
      holdoff_lateness[node].push_back(msi_aw - deadline);

      // Find the latest entry that can be the trigger, one with its B before the MSI
      foreach (holds[node][ctx][i]) begin
        done.push_back(!write_open(node, snapshot, CW_WR_CLIENT_NTF, holds[node][ctx][i].addr,
                                   holds[node][ctx][i].addr + CW_NE_BYTES));
        if (done[i]) last_done = i;
      end
      if (last_done < 0) begin
        error($sformatf("node %0d ctx %0d holdoff MSI issued before the B of every pending entry",
                        node, ctx));
        restart_count(node, ctx, msi_aw);
        return;
      end

      // Place the earliest decision, then every entry written by it belongs to this period
      decision = msi_aw - holdoff_limit(node);
      if (decision < earliest) decision = earliest;
      if (last_done + 1 < count && holds[node][ctx][last_done+1].aw_cycle <= decision)
        error($sformatf("node %0d ctx %0d holdoff MSI issued before the B of its entry at %h", node,
                        ctx, holds[node][ctx][last_done+1].addr));

      // Keep the entries that may start the next period
      while (split <= last_done && !(done[split-1] && holds[node][ctx][split].aw_cycle > decision))
        split++;
      for (int i = 0; i < split; i++) void'(holds[node][ctx].pop_front());
      foreach (holds[node][ctx][i]) holds[node][ctx][i].either = i + split <= last_done;
      rings[node][ctx].pending = count - last_done - 1;
      rings[node][ctx].hold_floor = decision + 1;
      if (verbose)
        $display("[%0d] trace node %0d ctx %0d holdoff MSI, deadline from %0d, decision from %0d, %0d of %0d entries kept, %0d of either period",
                 cycle, node, ctx, earliest, decision, holds[node][ctx].size(), count,
                 last_done + 1 - split);
    endfunction

    // Earliest deadline of the running period, from the first entry that may have started it
    function longint earliest_deadline(int node, int ctx);
      int holdoff = rings[node][ctx].holdoff;
      longint counted = holds[node][ctx][0].aw_cycle - NTF_COUNT_LEAD;
      longint earliest;
      if (counted < rings[node][ctx].hold_floor) counted = rings[node][ctx].hold_floor;
      earliest = holdoff_deadline(node, counted, holdoff, -BASE_SLACK);
      for (int shift = 1 - BASE_SLACK; shift <= BASE_SLACK; shift++) begin
        longint candidate = holdoff_deadline(node, counted, holdoff, shift);
        if (candidate < earliest) earliest = candidate;
      end
      return earliest;
    endfunction

    // Entries at the front of the running period that may belong to the period before
    function int either_count(int node, int ctx);
      int count = 0;
      while (count < holds[node][ctx].size() && holds[node][ctx][count].either) count++;
      return count;
    endfunction

    // Whether every pending entry of a context with both moderation fields set is followed
    function bit both_set(int node, int ctx);
      return rings[node][ctx].threshold > 0 && rings[node][ctx].holdoff > 0 &&
          holds[node][ctx].size() > 0 &&
          holds[node][ctx].size() == either_count(node, ctx) + rings[node][ctx].pending;
    endfunction

    // Leave a count decision to the MSI when the holdoff may have decided first. That is the case
    // when entries of either period are pending, or the earliest deadline has passed.
    function bit count_open(int node, int ctx);
      return both_set(node, ctx) &&
          (either_count(node, ctx) > 0 || earliest_deadline(node, ctx) <= write_aw_cycle);
    endfunction

    // Place the decision of an MSI on a context with both fields set. A count decision falls at
    // the entry that reaches the threshold for some share of the entries of either period, and
    // needs that entry's B before the MSI. A holdoff decision falls between the earliest deadline
    // and the MSI, no further back than the holdoff bound, and before the count could reach the
    // threshold. Every entry between the earliest and the latest placement may belong to either
    // period.
    function void both_msi(int node, int ctx, ref open_write_t snapshot[$]);
      int threshold = rings[node][ctx].threshold;
      int holdoff = rings[node][ctx].holdoff;
      int count = holds[node][ctx].size();
      int either = either_count(node, ctx);
      longint msi_aw = write_aw_cycle;
      longint earliest = earliest_deadline(node, ctx);
      longint decision = msi_aw - holdoff_limit(node);
      longint floor = msi_aw;
      bit done[$];
      int last_done = -1;
      int first = count;
      int last = -1;
      int latest_first = 0;
      bit by_count = 0;
      bit by_holdoff = 0;
      foreach (holds[node][ctx][i]) begin
        done.push_back(!write_open(node, snapshot, CW_WR_CLIENT_NTF, holds[node][ctx][i].addr,
                                   holds[node][ctx][i].addr + CW_NE_BYTES));
        if (done[i]) last_done = i;
      end

      // Count placements
      for (int i = threshold - 1; i <= either + threshold - 1 && i < count; i++)
        if (done[i]) begin
          if (!by_count && holds[node][ctx][i].aw_cycle - NTF_COUNT_LEAD + 1 < floor)
            floor = holds[node][ctx][i].aw_cycle - NTF_COUNT_LEAD + 1;
          if (i < first) first = i;
          if (i > last) last = i;
          by_count = 1;
        end

      // Holdoff placements
      if (decision < earliest) decision = earliest;
      if (msi_aw >= earliest && last_done >= 0 &&
          !(last_done + 1 < count && holds[node][ctx][last_done+1].aw_cycle <= decision)) begin
        int split = 1;
        int top = last_done < either + threshold - 2 ? last_done : either + threshold - 2;
        while (split <= last_done && !(done[split-1] && holds[node][ctx][split].aw_cycle > decision))
          split++;
        if (split - 1 <= top) begin
          if (split - 1 < first) first = split - 1;
          if (top > last) last = top;
          if (decision + 1 < floor) floor = decision + 1;
          by_holdoff = 1;
        end
      end

      // Report an MSI that fits no placement
      if (!by_count && !by_holdoff) begin
        error($sformatf("node %0d ctx %0d MSI fits neither the count nor the holdoff: %0d entries pending, %0d of either period, threshold %0d, earliest deadline %0d, MSI at %0d, %0d entries with their B",
                        node, ctx, count, either, threshold, earliest, msi_aw, last_done + 1));
        restart_count(node, ctx, msi_aw);
        return;
      end

      // Measure a certain holdoff MSI against its deadline
      if (!by_count) begin
        while (latest_first < count - 1 && holds[node][ctx][latest_first].either) latest_first++;
        holdoff_lateness[node].push_back(
            msi_aw - holdoff_deadline(node, holds[node][ctx][latest_first].aw_cycle, holdoff, 0));
        if (msi_aw - earliest < holdoff_margin[node]) holdoff_margin[node] = msi_aw - earliest;
      end
      if (by_count && by_holdoff) msi_by_either[node]++;
      else if (by_count) msi_by_count[node]++;
      else msi_by_holdoff[node]++;

      // Keep the entries after the earliest placement
      for (int i = 0; i <= first; i++) void'(holds[node][ctx].pop_front());
      foreach (holds[node][ctx][i]) holds[node][ctx][i].either = i + first + 1 <= last;
      rings[node][ctx].pending = count - last - 1;
      rings[node][ctx].hold_floor = floor;
      if (verbose)
        $display("[%0d] trace node %0d ctx %0d MSI by %s, placed after entry %0d to %0d of %0d",
                 cycle, node, ctx, by_count && by_holdoff ? "count or holdoff" :
                 by_count ? "count" : "holdoff", first, last, count);
    endfunction

    function void msi_write(int node, logic [31:0] value, ref open_write_t snapshot[$],
                           input bit failed = 0);
      int ctx = -1;
      msi_total++;
      for (int c = 0; c < CW_NUM_CTX && ctx < 0; c++)
        if (rings[node][c].msi_data == value && (rings[node][c].msi_due ||
            rings[node][c].pending > 0 || holds[node][c].size() > 0 ||
            readings[node][c].size() > 0))
          ctx = c;
      if (ctx < 0) begin
        error($sformatf("node %0d MSI with data %h owed by no context", node, value));
        return;
      end
      if (verbose) $display("[%0d] trace node %0d MSI ctx %0d", cycle, node, ctx);
      if (readings[node][ctx].size() > 0) begin
        reading_msi(node, ctx, snapshot);
      end else if (rings[node][ctx].msi_due) begin
        longint unsigned trigger = msi_triggers[node][ctx].pop_front();
        void'(msi_trigger_cycles[node][ctx].pop_front());
        if (write_open(node, snapshot, CW_WR_CLIENT_NTF, trigger, trigger + CW_NE_BYTES))
          error($sformatf("node %0d ctx %0d MSI issued before the B of its entry", node, ctx));
        rings[node][ctx].msi_due = msi_triggers[node][ctx].size() > 0;
        msi_by_count[node]++;
      end else if (both_set(node, ctx)) begin
        both_msi(node, ctx, snapshot);
      end else begin
        holdoff_msi(node, ctx, snapshot);
        msi_by_holdoff[node]++;
      end
      rings[node][ctx].msi_seen++;
      rings[node][ctx].irq_retry = failed;
      if (failed) ntf_write_failed(node, ctx, 0, msi_addr[node]);
    endfunction

    // A failed entry write owes the context an MSI from two cycles after its B. The MSI is decided
    // at the next scanner visit or notification of the context, and the count restarts there. The
    // pins show neither the scanner nor the cycle an entry is counted, so the model keeps every
    // placement of that decision that the pins allow and drops one when an MSI contradicts it or
    // fails to come. An entry whose AWVALID is not after the report was counted before it. An
    // entry whose AWVALID is NTF_COUNT_LEAD cycles after the report was counted after it, so the
    // decision comes at that entry at the latest. A decision at an entry may come before or after
    // the entry is counted, and where the entry reaches the count threshold its count MSI may pay
    // the debt or be followed by a second MSI. MSIs of one context are taken in the order they
    // were decided. Only placements with the holdoff timer off are followed.
    function void open_readings(int node, int ctx);
      ntf_reading item = new();
      if (rings[node][ctx].holdoff > 0 || holds[node][ctx].size() > 0)
        error($sformatf("node %0d ctx %0d failed entry write with a holdoff set, which the model does not place",
                        node, ctx));
      foreach (msi_triggers[node][ctx][i])
        item.decide(msi_triggers[node][ctx][i], 0, -1, msi_trigger_cycles[node][ctx][i]);
      item.pending = rings[node][ctx].pending;
      readings[node][ctx].push_back(item);
      msi_triggers[node][ctx].delete();
      msi_trigger_cycles[node][ctx].delete();
      rings[node][ctx].msi_due = 0;
      restart_count(node, ctx, cycle);
      unsettled.push_back(node * CW_NUM_CTX + ctx);
    endfunction

    // Count an entry in one placement, and tell whether an MSI was decided for it
    function bit count_entry(ntf_reading item, int node, int ctx, longint unsigned addr,
                             longint aw, bit irq, bit failed);
      int threshold = rings[node][ctx].threshold;
      int decided = item.trigger_addr.size();
      if (irq) begin
        if (item.pending < 16'hffff) item.pending++;
        if (threshold > 0 && item.pending >= threshold) item.decide(addr, aw, -1, cycle);
      end
      if (rings[node][ctx].irq_retry && item.trigger_addr.size() == 0)
        item.decide(addr, aw, -1, cycle);

      // An MSI decided for the failed entry itself is its MSI
      if (failed && item.trigger_addr.size() == decided) item.failures.push_back(addr);
      return item.trigger_addr.size() > decided;
    endfunction

    function void reading_entry(int node, int ctx, longint unsigned addr, bit irq, bit failed);
      ntf_reading next[$];
      longint aw = write_aw_cycle;
      int threshold = rings[node][ctx].threshold;
      foreach (readings[node][ctx][i]) begin
        ntf_reading item = readings[node][ctx][i];
        bit may;
        bit must;
        bit triggered;

        // Counted before a decision that its MSI already showed, without reaching an MSI of its own
        if (item.early_until >= 0 && aw < item.early_until) begin
          ntf_reading early = item.copy();
          if (irq) early.early_pending++;
          if (failed) early.failures.push_back(addr);
          if (!(irq && threshold > 0 && early.early_pending >= threshold) &&
              !rings[node][ctx].irq_retry)
            next.push_back(early);
        end
        item.early_until = -1;

        // Decide the debt before the entry, at it, or later
        may = item.owed && aw > item.report;
        must = item.owed && aw - NTF_COUNT_LEAD >= item.report;
        if (may) begin
          ntf_reading ahead = item.copy();
          ahead.pay(cycle);
          void'(count_entry(ahead, node, ctx, addr, aw, irq, failed));
          next.push_back(ahead);
        end
        triggered = count_entry(item, node, ctx, addr, aw, irq, failed);
        if (may) begin
          ntf_reading later = item.copy();
          later.pay(cycle);
          next.push_back(later);
          if (triggered) begin
            ntf_reading merged = item.copy();
            merged.trigger_after[merged.trigger_after.size()-1] = merged.report;
            merged.owed = 0;
            next.push_back(merged);
          end
        end
        if (!must) next.push_back(item);
      end
      settle(node, ctx, next);
    endfunction

    // The B of a failed entry sets the debt two cycles later, unless one is already owed
    function void entry_reported(int node, longint unsigned addr);
      int ctx;
      if (unsettled.size() == 0) return;
      ctx = ring_owner(node, addr);
      if (ctx < 0 && recv_record_open.exists(key(node, addr))) ctx = recv_record_open[key(node, addr)];
      if (ctx < 0) return;
      foreach (readings[node][ctx][i]) begin
        ntf_reading item = readings[node][ctx][i];
        int index[$] = item.failures.find_first_index(entry) with (entry == addr);
        if (index.size() == 0) continue;
        item.failures.delete(index[0]);
        if (!item.owed) begin
          item.owed = 1;
          item.owed_addr = addr;
          item.report = cycle + 2;
          if (verbose)
            $display("[%0d] trace node %0d ctx %0d failed entry at %h reported", cycle, node, ctx,
                     addr);
        end
      end
    endfunction

    // Keep the placements whose next MSI this one can be
    function void reading_msi(int node, int ctx, ref open_write_t snapshot[$]);
      ntf_reading next[$];
      longint aw = write_aw_cycle;
      foreach (readings[node][ctx][i]) begin
        ntf_reading item = readings[node][ctx][i];
        if (item.trigger_addr.size() > 0) begin
          if (item.trigger_aw[0] < aw && aw > item.trigger_after[0] &&
              !write_open(node, snapshot, CW_WR_CLIENT_NTF, item.trigger_addr[0],
                          item.trigger_addr[0] + CW_NE_BYTES)) begin
            item.pop();
            next.push_back(item);
          end
        end else if (item.owed && aw > item.report) begin
          // Decided after the last entry seen, which later entries may have been counted before
          item.early_until = aw + NTF_COUNT_LEAD;
          item.early_pending = item.pending;
          item.pending = 0;
          item.owed = 0;
          next.push_back(item);
        end
      end
      if (next.size() == 0) begin
        ntf_reading item = readings[node][ctx][0];
        error($sformatf("node %0d ctx %0d MSI fits no placement of the MSI of a failed entry (%0d kept, first owes %0d MSIs, debt %0d reported at %0d)",
                        node, ctx, readings[node][ctx].size(), item.trigger_addr.size(),
                        item.owed, item.report));
        if (item.trigger_addr.size() > 0) item.pop();
        else item.owed = 0;
        next.push_back(item);
      end
      settle(node, ctx, next);
    endfunction

    // Drop duplicate placements, and return to one count once a single placement is left
    function void settle(int node, int ctx, ref ntf_reading next[$]);
      ntf_reading single;
      bit seen[string];
      readings[node][ctx].delete();
      foreach (next[i]) begin
        string text = next[i].signature();
        if (seen.exists(text)) continue;
        seen[text] = 1;
        readings[node][ctx].push_back(next[i]);
      end
      if (verbose)
        $display("[%0d] trace node %0d ctx %0d %0d placements of the failed entry MSI", cycle, node,
                 ctx, readings[node][ctx].size());
      if (readings[node][ctx].size() != 1) return;
      single = readings[node][ctx][0];
      if (single.owed || single.failures.size() > 0 || single.early_until >= 0) return;
      foreach (single.trigger_after[i]) if (single.trigger_after[i] >= 0) return;
      rings[node][ctx].pending = single.pending;
      msi_triggers[node][ctx] = single.trigger_addr;
      msi_trigger_cycles[node][ctx] = single.trigger_cycle;
      rings[node][ctx].msi_due = single.trigger_addr.size() > 0;
      if (rings[node][ctx].msi_due || single.pending > 0) arm(node, ctx);
      readings[node][ctx].delete();
      unsettled = unsettled.find(entry) with (entry != node * CW_NUM_CTX + ctx);
    endfunction

    // Drop placements whose MSI is overdue, and close the early window once its entries are seen
    function void reading_tick();
      int contexts[$] = unsettled;
      foreach (contexts[k]) begin
        int node = contexts[k] / CW_NUM_CTX;
        int ctx = contexts[k] % CW_NUM_CTX;
        ntf_reading next[$];
        bit changed = 0;
        foreach (readings[node][ctx][i]) begin
          ntf_reading item = readings[node][ctx][i];
          if (item.trigger_addr.size() > 0 && cycle > item.trigger_cycle[0] + msi_slack ||
              item.owed && cycle > item.report + msi_slack) begin
            changed = 1;
            continue;
          end
          if (item.early_until >= 0 && cycle > item.early_until &&
              !(ntf_aw_cycles[node].size() > 0 && ntf_aw_cycles[node][0] < item.early_until)) begin
            item.early_until = -1;
            changed = 1;
          end
          next.push_back(item);
        end
        if (next.size() == 0) begin
          ntf_reading item = readings[node][ctx][0];
          error($sformatf("node %0d ctx %0d MSI missing %0d cycles after the decision or the report of a failed entry in every placement",
                          node, ctx, msi_slack));
          while (item.trigger_addr.size() > 0) item.pop();
          item.owed = 0;
          item.early_until = -1;
          next.push_back(item);
        end
        if (changed) settle(node, ctx, next);
      end
    endfunction

    // Latest cycle by which every running holdoff period of a node has its MSI, or -1
    function longint holdoff_due(int node);
      longint due = -1;
      for (int c = 0; c < CW_NUM_CTX; c++) begin
        int first = first_certain(node, c);
        longint limit;
        if (rings[node][c].holdoff == 0 || first < 0) continue;
        limit = holds[node][c][first].aw_cycle +
            longint'(rings[node][c].holdoff) * (1 << CW_IRQ_UNIT_LOG2) + holdoff_limit(node);
        if (limit > due) due = limit;
      end
      return due;
    endfunction

    // Report MSIs that are overdue
    function void msi_tick();
      int timers[NODES] = '{default: 0};
      if (unsettled.size() > 0) reading_tick();
      foreach (armed[i])
        if (rings[armed[i] / CW_NUM_CTX][armed[i] % CW_NUM_CTX].holdoff > 0 &&
            holds[armed[i] / CW_NUM_CTX][armed[i] % CW_NUM_CTX].size() > 0)
          timers[armed[i] / CW_NUM_CTX]++;
      foreach (timers[n]) if (timers[n] > armed_max[n]) armed_max[n] = timers[n];
      for (int i = armed.size() - 1; i >= 0; i--) begin
        int node = armed[i] / CW_NUM_CTX;
        int ctx = armed[i] % CW_NUM_CTX;
        longint period = longint'(rings[node][ctx].holdoff) * (1 << CW_IRQ_UNIT_LOG2);
        longint late = msi_slack + period;
        int first;

        // An entry of either period whose next MSI would now be past the bound belonged to the last one
        while (holds[node][ctx].size() > 0 && holds[node][ctx][0].either &&
               cycle > holds[node][ctx][0].aw_cycle + period + holdoff_limit(node))
          void'(holds[node][ctx].pop_front());
        first = first_certain(node, ctx);
        if (rings[node][ctx].msi_due &&
            cycle > msi_trigger_cycles[node][ctx][0] + msi_slack) begin
          error($sformatf("node %0d ctx %0d MSI missing %0d cycles after its count was reached",
                          node, ctx, msi_slack));
          void'(msi_triggers[node][ctx].pop_front());
          void'(msi_trigger_cycles[node][ctx].pop_front());
          rings[node][ctx].msi_due = msi_triggers[node][ctx].size() > 0;
        end
        if (rings[node][ctx].holdoff > 0 && first >= 0 &&
            cycle > holds[node][ctx][first].aw_cycle + late) begin
          error($sformatf("node %0d ctx %0d MSI missing %0d cycles after the first pending entry",
                          node, ctx, cycle - holds[node][ctx][first].aw_cycle));
          restart_count(node, ctx, cycle);
        end
        if (!rings[node][ctx].msi_due && rings[node][ctx].pending == 0 &&
            holds[node][ctx].size() == 0)
          armed.delete(i);
      end
    endfunction

    // Entries still owed that a full ring may have dropped
    function void drop_bounds(int node, int ctx, output int least, output int most);
      least = 0;
      most = 0;
      foreach (ntf_open[node][i]) begin
        int c = ntf_open[node][i];
        if (commands[c].src_ctx == ctx && commands[c].droppable) begin
          most++;
          if (!commands[c].uncertain) least++;
        end
      end
      foreach (extra_open[node][i])
        if (extra_open[node][i].ctx == ctx && extra_open[node][i].droppable) begin
          most++;
          if (!extra_open[node][i].optional) least++;
        end
    endfunction

    // Predict the response to a doorbell of up to two distinct beats and register a send
    function logic [1:0] send_doorbell(int node, logic [47:0] addr, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst, logic [31:0] strb0,
                                       logic [31:0] strb1, bit last0, bit last1,
                                       logic [511:0] msg);
      command_t command;
      int src_ctx = int'(addr[CW_DB_SRC_CTX_LSB+:CW_CTX_W]);
      int cmd = int'(addr[CW_DB_CMD_LSB+:CW_CMD_W]);
      bit ok;

      // Take single beats through the release 1.0 rules
      if (len == 0) return doorbell(node, addr, len, size, burst, strb0, msg[127:0], last1);

      // Check the send shape and the origin rules
      ok = cmd == CW_CMD_SEND && len == CW_DB_SEND_AWLEN && size == CW_AXI_SIZE_32B &&
          burst == CW_AXI_BURST_INCR && addr[5:0] == 0 && strb0 == CW_DB_SEND_WSTRB &&
          strb1 == CW_DB_SEND_WSTRB && !last0 && last1;
      ok &= global_enable[node] && ctx_enable[node][src_ctx] && !ctx_teardown[node][src_ctx];
      ok &= !addr[CW_DB_MGMT_BIT] && !addr[CW_DB_BYPASS_BIT];
      if (!ok) begin
        counts[node].db_reject++;
        return CW_AXI_RESP_SLVERR;
      end

      // Decode the send
      command = '{outcome: OUT_ACK, ntf_kind: NTF_NONE, default: 0};
      command.id = commands.size();
      command.src_node = node;
      command.dst_number = int'(addr[CW_DB_DST_NODE_LSB+:CW_NODE_W]);
      command.dst_node = node_index(command.dst_number);
      command.cmd = CW_CMD_SEND;
      command.irq = addr[CW_DB_IRQ_BIT];
      command.ntf = int'(addr[CW_DB_NTF_EN_LSB+:CW_NTF_EN_W]);
      command.src_ctx = src_ctx;
      command.dst_ctx = int'(addr[CW_DB_DST_CTX_LSB+:CW_CTX_W]);
      command.inc = ctx_inc[node][src_ctx];
      command.data = msg[127:0];
      command.msg = msg;
      command.len = CW_SEND_BYTES;
      command.accept_cycle = cycle;
      if (command.dst_node >= NODES && !absent_allowed)
        error($sformatf("test sent to missing node %0d", command.dst_number));

      // Predict the destination checks ahead of the slot request
      if (command.dst_node < NODES) begin
        int d = command.dst_node;
        if (!global_enable[d]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_NODE_DISABLED;
        end else if (!ctx_enable[d][command.dst_ctx] || ctx_teardown[d][command.dst_ctx]) begin
          command.outcome = OUT_NACK;
          command.err = CW_ERR_CTX_DISABLED;
        end
      end
      if (command.outcome == OUT_NACK) begin
        command.ntf_kind = NTF_ERR;
        command.ntf_err = command.err;
      end

      // Register expected traffic and counts
      commands.push_back(command);
      accepted_total++;
      sends_total++;
      request_expect[node].push_back(command.id);
      if (command.dst_node < NODES) response_expect[command.dst_node].push_back(command.id);
      if (command.outcome == OUT_NACK) begin
        counts[node].nack_rx++;
        counts[command.dst_node].nack_tx++;
        note_error(node, command.err, src_ctx, CW_CMD_SEND, 1, command.dst_number, 0, command.id,
                   cycle);
        ntf_open[node].push_back(command.id);
      end else begin
        counts[node].ack_rx++;
      end
      expect_extras(command.id);
      return CW_AXI_RESP_OKAY;
    endfunction

    // Receive ring mirror
    function int recv_size(int node, int ctx);
      return 1 << recv[node][ctx].log_size;
    endfunction

    function longint unsigned recv_slot(int node, int ctx, int index);
      return (recv[node][ctx].base +
              (longint'(index & (recv_size(node, ctx) - 1)) << CW_RECV_SLOT_LOG2)) &
          48'hffff_ffff_ffff;
    endfunction

    function void note_recv_span(int node, longint unsigned lo, longint unsigned bytes);
      foreach (recv_span_lo[node][i])
        if (recv_span_lo[node][i] == lo && recv_span_bytes[node][i] >= bytes) return;
      recv_span_lo[node].push_back(lo);
      recv_span_bytes[node].push_back(bytes);
    endfunction

    // Receive regions: the default placement and every span a ring has covered
    function bit in_recv_span(int node, longint unsigned addr);
      if (addr >= RECV_REGION && addr < RECV_REGION + RECV_STRIDE * CW_NUM_CTX) return 1;
      foreach (recv_span_lo[node][i])
        if (ring_offset(recv_span_lo[node][i], addr) < recv_span_bytes[node][i]) return 1;
      return 0;
    endfunction

    // Base and size writes take effect only on a disabled ring with no record owed. While a
    // request that may have been given a slot is unanswered, the write is held until the
    // answers show whether a slot was owed.
    function void recv_field_write(int node, int ctx, int index, logic [31:0] value);
      recv[node][ctx].configured = 1;
      if (recv[node][ctx].enable || recv[node][ctx].enable_busy > 0 || recv[node][ctx].count > 0)
        return;
      if (recv_grant_open(node, ctx)) begin
        recv_hold_index[node][ctx].push_back(index);
        recv_hold_value[node][ctx].push_back(value);
        return;
      end
      recv_field_apply(node, ctx, index, value);
    endfunction

    function bit recv_grant_open(int node, int ctx);
      foreach (recv_queue[node][ctx][i])
        if (commands[recv_queue[node][ctx][i]].recv_codes & RECV_GRANT) return 1;
      return 0;
    endfunction

    // Apply the held writes once no unanswered request may have a slot, and drop them once one had
    function void recv_hold_settle(int node, int ctx, bit granted);
      if (!granted && recv_grant_open(node, ctx)) return;
      if (!granted)
        foreach (recv_hold_index[node][ctx][i])
          recv_field_apply(node, ctx, recv_hold_index[node][ctx][i], recv_hold_value[node][ctx][i]);
      recv_hold_index[node][ctx].delete();
      recv_hold_value[node][ctx].delete();
    endfunction

    function void recv_field_apply(int node, int ctx, int index, logic [31:0] value);
      case (index)
        CW_RCVOP_BASE_LO:
        recv[node][ctx].base = {recv[node][ctx].base[47:32], value[31:7], 7'h0};
        CW_RCVOP_BASE_HI: recv[node][ctx].base = {value[15:0], recv[node][ctx].base[31:0]};
        default: recv[node][ctx].log_size = (value > CW_RECV_MAX_LOG) ? CW_RECV_MAX_LOG : int'(value);
      endcase
      note_recv_span(node, recv[node][ctx].base,
                     longint'(1) << (CW_RECV_SLOT_LOG2 + recv[node][ctx].log_size));
    endfunction

    // A RECV_CTRL or RECV_READ write takes effect at some point before its B
    function void recv_ctrl_begin(int node, int ctx, bit enable);
      recv[node][ctx].enable_newest = enable;
      recv[node][ctx].enable_busy++;
      recv_widen(node, ctx);
    endfunction

    function void recv_ctrl_end(int node, int ctx);
      if (--recv[node][ctx].enable_busy <= 0) begin
        recv[node][ctx].enable_busy = 0;
        recv[node][ctx].enable = recv[node][ctx].enable_newest;
      end
    endfunction

    function void recv_read_begin(int node, int ctx, int value);
      recv[node][ctx].read_newest = value & 16'hffff;
      recv[node][ctx].read_busy++;
      recv_widen(node, ctx);
    endfunction

    function void recv_read_end(int node, int ctx);
      if (--recv[node][ctx].read_busy <= 0) begin
        recv[node][ctx].read_busy = 0;
        recv[node][ctx].read_index = recv[node][ctx].read_newest;
      end
    endfunction

    // Outcomes a slot request may have, with between least and most grants still unresolved
    // ahead of it, for every register value that may be in force
    function int recv_outcomes(int node, int ctx, int least, int most);
      int mask = 0;
      bit enables[$];
      int reads[$];
      enables.push_back(recv[node][ctx].enable);
      if (recv[node][ctx].enable_busy > 0) enables.push_back(recv[node][ctx].enable_newest);
      reads.push_back(recv[node][ctx].read_index);
      if (recv[node][ctx].read_busy > 0) reads.push_back(recv[node][ctx].read_newest);
      foreach (enables[e]) begin
        if (!enables[e]) begin
          mask |= RECV_OFF_REFUSAL;
          continue;
        end
        foreach (reads[r])
          for (int ahead = least; ahead <= most; ahead++) begin
            int used = (recv[node][ctx].write_index + ahead - reads[r]) & 16'hffff;
            mask |= (used == recv_size(node, ctx)) ? RECV_FULL_REFUSAL : RECV_GRANT;
          end
      end
      return mask;
    endfunction

    // A SEND header at the ingress of its destination asks for a slot. One that no send explains
    // is taken as a packet the test placed on the link when that is allowed. The slot request
    // follows the header by a time the pins do not show, so the answer stays open until the
    // message write, the record or the NACK shows it.
    function bit send_arrival(int node, logic [255:0] header, bit foreign_allowed = 0);
      int origin = node_index(int'(field(header, CW_HDR_SRC_NODE_LSB, CW_NODE_W)));
      int src_ctx = int'(field(header, CW_HDR_SRC_CTX_LSB, CW_CTX_W));
      int tag = int'(field(header, CW_HDR_TAG_LSB, CW_TAG_W));
      int gen = int'(field(header, CW_HDR_GEN_LSB, CW_GEN_W));
      int id = -1;
      int ctx;
      int least = 0;
      int most = 0;
      for (int c = commands.size() - 1; c >= 0 && id < 0; c--)
        if (commands[c].cmd == CW_CMD_SEND && commands[c].dst_node == node &&
            commands[c].src_node == origin && commands[c].src_ctx == src_ctx &&
            commands[c].tag_seen && commands[c].tag == tag && commands[c].gen == gen &&
            !commands[c].arrived)
          id = c;
      if (id < 0 && foreign_allowed) return 1;
      if (id < 0) begin
        error($sformatf("node %0d SEND from node %0d ctx %0d tag %0d gen %0d matches no send",
                        node, origin, src_ctx, tag, gen));
        return 0;
      end
      commands[id].arrived = 1;
      if (commands[id].outcome != OUT_ACK || commands[id].uncertain) return 0;

      // Queue the request behind the unresolved ones of its ring
      ctx = commands[id].dst_ctx;
      foreach (recv_queue[node][ctx][i]) begin
        int mask = commands[recv_queue[node][ctx][i]].recv_codes;
        if (mask & RECV_GRANT) most++;
        if (mask == RECV_GRANT) least++;
      end
      commands[id].recv_codes = recv_outcomes(node, ctx, least, most);
      commands[id].recv_state = RECV_WAIT;
      recv_queue[node][ctx].push_back(id);
      return 0;
    endfunction

    // Add the outcomes a new RECV_READ or RECV_CTRL value allows to every unanswered request of
    // the ring, because the write may take effect ahead of any of their slot requests
    function void recv_widen(int node, int ctx);
      int least = 0;
      int most = 0;
      foreach (recv_queue[node][ctx][i]) begin
        int id = recv_queue[node][ctx][i];
        commands[id].recv_codes |= recv_outcomes(node, ctx, least, most);
        if (commands[id].recv_codes & RECV_GRANT) most++;
        if (commands[id].recv_codes == RECV_GRANT) least++;
      end
    endfunction

    // A send whose slot answer is still open
    function bit recv_open(int id);
      return commands[id].recv_state == RECV_WAIT || commands[id].recv_state == RECV_DENIED;
    endfunction

    // Allocate the next slot to a send
    function void recv_grant(int id);
      int node = commands[id].dst_node;
      int ctx = commands[id].dst_ctx;
      int index = recv[node][ctx].write_index;
      commands[id].recv_state = RECV_ALLOC;
      commands[id].slot_index = index & (recv_size(node, ctx) - 1);
      commands[id].phase = !index[recv[node][ctx].log_size];
      commands[id].dst_phys = recv_slot(node, ctx, index);
      commands[id].writes = 1;
      recv[node][ctx].write_index = (index + 1) & 16'hffff;
      recv[node][ctx].count++;
      active_writers[node].push_back(id);
      recv_owed[node].push_back(id);
      recv_unchecked[node].push_back(id);
      if (verbose)
        $display("[%0d] trace send %0d slot %0d of node %0d ctx %0d at %h phase %0d", cycle, id,
                 commands[id].slot_index, node, ctx, commands[id].dst_phys, commands[id].phase);

      // A failed message write ends with an error record and a WRITE NACK
      if (overlaps(commands[id].dst_phys, commands[id].dst_phys + CW_SEND_BYTES,
                   write_error_lo[node], write_error_hi[node])) begin
        commands[id].record_err = CW_ERR_WRITE;
        send_nack(id, CW_ERR_WRITE);
      end
    endfunction

    function void recv_refuse(int id, int code);
      int node = commands[id].dst_node;
      int ctx = commands[id].dst_ctx;
      commands[id].recv_state = RECV_REFUSED;
      if (code == CW_ERR_RECV_FULL) begin
        recv[node][ctx].refused = 1;
        recv[node][ctx].full_total++;
        recv_full_total[node]++;
      end
      send_nack(id, code);
    endfunction

    // Turn the expected ACK of a send into a NACK with its error entry at the origin
    function void send_nack(int id, int code);
      int node = commands[id].src_node;
      bit listed = 0;
      bit ended = commands[id].ntf_kind == NTF_ERR &&
          (commands[id].ntf_err == CW_ERR_TIMEOUT || commands[id].ntf_err == CW_ERR_ABORTED);
      if (!ended) begin
        counts[node].ack_rx--;
        counts[node].nack_rx++;
      end
      counts[commands[id].dst_node].nack_tx++;
      commands[id].outcome = OUT_NACK;
      commands[id].err = code;

      // A send that a timeout or a teardown already ended drops the NACK at the origin, where
      // its ACK was already taken out of the counts
      if (ended) return;
      commands[id].ntf_kind = NTF_ERR;
      commands[id].ntf_err = code;
      note_error(node, code, commands[id].src_ctx, CW_CMD_SEND, 1, commands[id].dst_number, 0, id,
                 cycle);
      if (rings[node][commands[id].src_ctx].configured && ring_full(node, commands[id].src_ctx))
        commands[id].droppable = 1;
      foreach (ntf_open[node][i]) if (ntf_open[node][i] == id) listed = 1;
      if (!listed) ntf_open[node].push_back(id);
    endfunction

    // Give the next slot to one unanswered request. Slots are given in arrival order, so every
    // request ahead of it was refused.
    function void recv_take(int node, int ctx, int index);
      int id = recv_queue[node][ctx][index];
      for (int k = 0; k < index; k++) begin
        int refused = recv_queue[node][ctx][0];
        void'(recv_queue[node][ctx].pop_front());
        commands[refused].recv_state = RECV_DENIED;
        commands[refused].recv_codes &= ~RECV_GRANT;
      end
      void'(recv_queue[node][ctx].pop_front());
      recv_grant(id);
      recv_hold_settle(node, ctx, 1);
    endfunction

    // A message write that no decided send explains belongs to an unanswered one
    function bit recv_claim(int node, longint unsigned line_addr, int lane, int run_end,
                            logic [255:0] data);
      for (int ctx = 0; ctx < CW_NUM_CTX; ctx++)
        foreach (recv_queue[node][ctx][i]) begin
          int id = recv_queue[node][ctx][i];
          longint unsigned slot = recv_slot(node, ctx, recv[node][ctx].write_index);
          bit match = (commands[id].recv_codes & RECV_GRANT) != 0 && line_addr + lane >= slot &&
              line_addr + run_end <= slot + CW_SEND_BYTES;
          for (int b = lane; b < run_end && match; b++)
            if (data[b*8+:8] != commands[id].msg[(line_addr+b-slot)*8+:8]) match = 0;
          if (!match) continue;
          recv_take(node, ctx, i);
          return 1;
        end
      return 0;
    endfunction

    // A record with no message write before it, as a cut send leaves, belongs to the first
    // unanswered request from its sender that may have the slot
    function bit recv_claim_record(int node, longint unsigned addr, logic [127:0] entry);
      int peer = int'(entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W]);
      int peer_ctx = int'(entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W]);
      for (int ctx = 0; ctx < CW_NUM_CTX; ctx++)
        foreach (recv_queue[node][ctx][i]) begin
          int id = recv_queue[node][ctx][i];
          if ((commands[id].recv_codes & RECV_GRANT) != 0 &&
              recv_slot(node, ctx, recv[node][ctx].write_index) + CW_RECV_REC_OFS == addr &&
              node_numbers[commands[id].src_node] == peer && commands[id].src_ctx == peer_ctx) begin
            recv_take(node, ctx, i);
            return 1;
          end
        end
      return 0;
    endfunction

    // The NACK of a send whose slot answer was not certain settles it
    function void recv_nack(int id, int code);
      int node = commands[id].dst_node;
      int ctx = commands[id].dst_ctx;
      int mask = code == CW_ERR_RECV_FULL ? RECV_FULL_REFUSAL :
          code == CW_ERR_RECV_DISABLED ? RECV_OFF_REFUSAL : 0;
      if (commands[id].recv_state != RECV_WAIT && commands[id].recv_state != RECV_DENIED) return;

      // A READ or WRITE NACK ahead of the record shows that the send was given its slot
      if (mask == 0 && commands[id].recv_state == RECV_WAIT &&
          (commands[id].recv_codes & RECV_GRANT) != 0)
        foreach (recv_queue[node][ctx][i])
          if (recv_queue[node][ctx][i] == id) begin
            recv_take(node, ctx, i);
            return;
          end
      if ((commands[id].recv_codes & mask) == 0) begin
        error($sformatf("send %0d NACK %s, the ring allowed %0h", id, err_name(code),
                        commands[id].recv_codes));
        return;
      end
      foreach (recv_queue[node][ctx][i])
        if (recv_queue[node][ctx][i] == id) begin
          recv_queue[node][ctx].delete(i);
          break;
        end
      recv_refuse(id, code);
      recv_hold_settle(node, ctx, 0);
    endfunction

    // Record a send must leave in its slot
    function logic [127:0] record_value(int id);
      logic [127:0] record = '0;
      record[CW_NE_DATA_LSB+:64] = commands[id].record_err ? 64'h0 : commands[id].msg[63:0];
      record[CW_NE_AUX_LSB+:CW_AUX_W] = CW_AUX_W'(commands[id].record_err);
      record[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = CW_NODE_W'(node_numbers[commands[id].src_node]);
      record[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = CW_CTX_W'(commands[id].src_ctx);
      record[CW_NE_CMD_LSB+:CW_CMD_W] = CW_CMD_SEND;
      record[CW_NE_KIND_LSB+:CW_NE_KIND_W] = commands[id].record_err ? CW_NE_KIND_ERR :
          CW_NE_KIND_CMP;
      record[CW_NE_LEN_LSB+:CW_LEN_W] = CW_LEN_W'(CW_SEND_BYTES);
      record[CW_NE_SLOT_LSB+:CW_NE_SLOT_W] = CW_NE_SLOT_W'(commands[id].slot_index);
      record[CW_NE_PHASE_BIT] = commands[id].phase;
      return record;
    endfunction

    // A send cut by its origin's reset may leave a READ error record instead
    function bit record_fits(int id, logic [127:0] entry);
      logic [127:0] cut = record_value(id);
      if (entry == cut) return 1;
      cut[CW_NE_DATA_LSB+:64] = 0;
      cut[CW_NE_AUX_LSB+:CW_AUX_W] = CW_AUX_W'(CW_ERR_READ);
      cut[CW_NE_KIND_LSB+:CW_NE_KIND_W] = CW_NE_KIND_ERR;
      return commands[id].record_loose && entry == cut;
    endfunction

    // One record write in a receive ring
    function void recv_record(int node, longint unsigned addr, logic [127:0] entry,
                              ref open_write_t snapshot[$], input bit failed = 0);
      int index = -1;
      int id;
      int ctx;
      bit irq;
      string text;
      foreach (recv_owed[node][i])
        if (commands[recv_owed[node][i]].dst_phys + CW_RECV_REC_OFS == addr) begin
          index = i;
          break;
        end
      if (index < 0 && recv_claim_record(node, addr, entry)) index = recv_owed[node].size() - 1;
      if (index < 0) begin
        error($sformatf("node %0d record %h at %h matches no allocated slot", node, entry, addr));
        return;
      end
      id = recv_owed[node][index];
      ctx = commands[id].dst_ctx;
      records_total++;

      text = $sformatf("send %0d record at %h (node %0d ctx %0d slot %0d)", id, addr, node, ctx,
                       commands[id].slot_index);
      if (verbose) $display("[%0d] trace %s: %h", cycle, text, entry);
      if (!record_fits(id, entry))
        error($sformatf("%s is %h, expected %h", text, entry, record_value(id)));

      // Records of one ring follow allocation order
      for (int i = 0; i < index; i++)
        if (commands[recv_owed[node][i]].dst_ctx == ctx && !commands[recv_owed[node][i]].uncertain)
          error($sformatf("%s written before the record of send %0d in slot %0d", text,
                          recv_owed[node][i], commands[recv_owed[node][i]].slot_index));

      // The message and every older put from the same source context must have their B
      if (write_open(node, snapshot, CW_WR_CLIENT_CMP_REQ, commands[id].dst_phys,
                     commands[id].dst_phys + CW_SEND_BYTES))
        error($sformatf("%s issued before the B of its message", text));
      foreach (active_writers[node][i]) begin
        int older = active_writers[node][i];
        if (older != id && is_put_type(older) && commands[older].packet_seen &&
            commands[older].src_node == commands[id].src_node &&
            commands[older].src_ctx == commands[id].src_ctx &&
            commands[older].packet_order < commands[id].packet_order &&
            write_open(node, snapshot, CW_WR_CLIENT_CMP_REQ, commands[older].dst_phys,
                       commands[older].dst_phys + commands[older].len, older))
          error($sformatf("%s issued before the B of older put %0d", text, older));
      end
      recv_owed[node].delete(index);
      commands[id].record_seen = 1;
      recv_record_open[key(node, addr)] = ctx;

      // Count the record towards the interrupt as an entry
      irq = commands[id].irq;
      if (failed) ntf_write_failed(node, ctx, CW_CMD_SEND, addr);
      if (failed && readings[node][ctx].size() == 0) open_readings(node, ctx);
      if (readings[node][ctx].size() > 0) begin
        if (irq) rings[node][ctx].irq_entries++;
        reading_entry(node, ctx, addr, irq, failed);
        return;
      end
      if (irq) irq_entry(node, ctx, addr);
      if (rings[node][ctx].irq_retry && msi_triggers[node][ctx].size() == 0)
        force_msi(node, ctx, addr);
    endfunction

    // The B of a record lowers the count of its ring
    function void recv_record_b(int node, longint unsigned addr);
      longint unsigned k = key(node, addr);
      if (!recv_record_open.exists(k)) return;
      if (recv[node][recv_record_open[k]].count > 0) recv[node][recv_record_open[k]].count--;
      recv_record_open.delete(k);
    endfunction

    // Forget drops already counted when software clears CNT_OVERFLOW
    function void forget_drops(int node);
      for (int i = ntf_open[node].size() - 1; i >= 0; i--)
        if (commands[ntf_open[node][i]].droppable) ntf_open[node].delete(i);
      for (int i = extra_open[node].size() - 1; i >= 0; i--)
        if (extra_open[node][i].droppable) extra_open[node].delete(i);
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

    // Commands to one context whose reply has not yet left its node
    function int replies_owed(int node, int ctx);
      int total = 0;
      foreach (response_expect[node][i])
        if (commands[response_expect[node][i]].dst_ctx == ctx) total++;
      return total;
    endfunction

    // Count what is still owed
    function int pending();
      int total = 0;
      for (int n = 0; n < NODES; n++) begin
        total += request_expect[n].size() + response_expect[n].size();
        foreach (ntf_open[n][i])
          if (!commands[ntf_open[n][i]].uncertain && !commands[ntf_open[n][i]].droppable &&
              !((commands[ntf_open[n][i]].abortable || commands[ntf_open[n][i]].td_busy) &&
                commands[ntf_open[n][i]].ntf_kind == NTF_NONE))
            total++;
        foreach (extra_open[n][i]) if (!extra_open[n][i].optional && !extra_open[n][i].droppable) total++;
        foreach (recv_owed[n][i]) if (!commands[recv_owed[n][i]].uncertain) total++;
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
          if (i < 5 && !commands[ntf_open[n][i]].uncertain && !commands[ntf_open[n][i]].droppable)
            error($sformatf("command %0d from node %0d: no %s entry", ntf_open[n][i], n,
                            commands[ntf_open[n][i]].ntf_kind == NTF_CMP ? "completer" :
                            $sformatf("error %s", err_name(commands[ntf_open[n][i]].ntf_err))));
        foreach (extra_open[n][i])
          if (i < 5 && !extra_open[n][i].optional && !extra_open[n][i].droppable)
            error($sformatf("command %0d: no %s entry at node %0d ctx %0d", extra_open[n][i].id,
                            kind_name(extra_open[n][i].kind), n, extra_open[n][i].ctx));
        foreach (recv_owed[n][i])
          if (i < 5 && !commands[recv_owed[n][i]].uncertain)
            error($sformatf("send %0d: no record in slot %0d of node %0d ctx %0d", recv_owed[n][i],
                            commands[recv_owed[n][i]].slot_index, n,
                            commands[recv_owed[n][i]].dst_ctx));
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

    // Data bytes first, because the ring spans are searched one by one
    function bit byte_expected(int node, longint unsigned addr);
      if (expect_mem.exists(key(node, addr)) || amo_words.exists(key(node, addr & ~longint'(7))))
        return 1;

      // MSI words written at an address that software has since moved
      foreach (msi_addr_past[node][i])
        if (addr >= msi_addr_past[node][i] && addr < msi_addr_past[node][i] + 4) return 1;
      return msi_addr[node] != 0 && addr >= msi_addr[node] && addr < msi_addr[node] + 4 ||
          in_ring_span(node, addr) || in_recv_span(node, addr);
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
    longint unsigned word_base;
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
        longint unsigned first = commands[id].dst_addr + (word_base - commands[id].dst_phys);
        for (int b = 0; b < 8; b++) begin
          longint unsigned addr = first + b;
          byte unsigned values[$];
          if (addr < commands[id].dst_addr || addr >= commands[id].dst_addr + commands[id].len)
            continue;
          if (is_get(id)) begin
            source_candidates(id, addr, values);
            next[b*8+:8] = values[0];
          end else begin
            next[b*8+:8] = command_byte(id, addr);
          end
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
      word_base = word;
      for (int b = 0; b < 8; b++) initial_value[b*8+:8] = host_byte(node, word + b);
      foreach (commands[id]) begin
        bit takes_part;
        bit needed;
        if (write_node(id) != node || !commands[id].writes) continue;
        if (commands[id].dst_phys >= word + 8 || commands[id].dst_phys + commands[id].len <= word ||
            commands[id].mgmt)
          continue;
        if (is_atomic(commands[id].cmd)) begin
          needed = commands[id].old_seen;
          takes_part = needed || commands[id].uncertain || commands[id].late;
        end else if (is_get(id)) begin
          // Get data lands on the word like a put, once every byte of the get is written
          needed = commands[id].bytes_written >= commands[id].len && !commands[id].failed;
          takes_part = 1;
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
                   commands[id].old_value) : is_get(id) ? "get" : "put", needed ? "" : "?")};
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
