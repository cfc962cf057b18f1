// Host memory model

module cw_tb_mem
  import cw_tb_pkg::*;
  import cw_tb_model_pkg::*;
  import cw_tb_xlat_pkg::*;
#(
    parameter int NODE = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  6:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  6:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  6:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  6:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,

    // write log, one beat a cycle
    output logic         log_valid,
    output logic [ 47:0] log_addr,
    output logic [ 31:0] log_strb,
    output logic [255:0] log_data,
    output logic [  6:0] log_id,
    output logic         log_error
);

  typedef struct {
    logic [6:0]  id;
    logic [47:0] addr;
    int          len;
    int          beat;
    longint      ready_cycle;
    bit          error;
    int          serial;
    int          log_index;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    int           serial;
    longint unsigned line_addr;
    logic [255:0] data;
    logic [31:0]  strb;
  } staged_t;

  // Settings, changed by tests
  int read_latency_min = 10;
  int read_latency_max = 40;
  int write_latency_min = 4;
  int write_latency_max = 20;
  int gap_percent = 0;
  int aw_gap_percent = 0;
  bit aw_hold = 0;
  bit out_of_order = 1;
  bit commit_on_b = 0;
  int w_stall_after = -1;
  int read_latency_ramp = 0;
  int ramp_reads = 0;
  longint unsigned slow_write_lo = 0;
  longint unsigned slow_write_hi = 0;
  int slow_write_latency = 0;
  bit b_hold = 0;
  longint unsigned b_hold_lo = 0;
  longint unsigned b_hold_hi = 0;
  longint unsigned b_hold_stride = 0;
  longint unsigned b_hold_offset = 0;
  longint unsigned slow_read_lo = 0;
  longint unsigned slow_read_hi = 0;
  int slow_read_latency = 0;
  bit slow_read_snapshot = 0;
  longint unsigned read_error_lo[$];
  longint unsigned read_error_hi[$];
  longint unsigned write_error_lo[$];
  longint unsigned write_error_hi[$];

  // Sparse contents in 32-byte lines
  logic [255:0] line_data[longint unsigned];
  logic [31:0] line_mask[longint unsigned];

  longint cycle;
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  burst_t read_list[$];
  burst_t write_list[$];
  int protocol_errors;
  int beats_written;
  int out_of_reset;

  // Write bursts held until their B when commit_on_b is set
  staged_t staged[$];
  int next_serial;
  int next_read_serial;
  logic [255:0] read_snapshot[int][int];
  int b_issued;
  int b_reordered;
  bit ids_seen[int];

  function automatic byte unsigned read_byte(longint unsigned addr);
    longint unsigned line = addr >> 5;
    int lane = int'(addr & 31);
    if (line_mask.exists(line) && line_mask[line][lane]) return line_data[line][lane*8+:8];
    if (NODE < NODES) return host_byte(NODE, addr);
    return init_byte(NODE, addr);
  endfunction

  // Place a byte directly, as software would, replacing what the engine wrote there
  function automatic void fill_byte(longint unsigned addr, byte unsigned value);
    longint unsigned line = addr >> 5;
    if (line_mask.exists(line)) line_mask[line][int'(addr&31)] = 1'b0;
    if (NODE < NODES) host_fill_data[NODE][addr] = value;
  endfunction

  // Open an entry in the access log for the translation scoreboard
  function automatic int log_access(bit write, logic [47:0] addr, logic [7:0] len, logic [6:0] id);
    if (!access_log_on || NODE >= NODES) return -1;
    access_log[NODE].push_back('{write, addr, int'(len) + 1, cycle, -1, int'(id)});
    return access_log[NODE].size() - 1;
  endfunction

  function automatic void close_access(int index);
    if (index >= 0 && NODE < NODES && index < access_log[NODE].size())
      access_log[NODE][index].finish = cycle + 1;
  endfunction

  function automatic bit written(longint unsigned addr);
    longint unsigned line = addr >> 5;
    return line_mask.exists(line) && line_mask[line][int'(addr&31)];
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned line = addr >> 5;
    int lane = int'(addr & 31);
    if (!line_mask.exists(line)) begin
      line_mask[line] = '0;
      line_data[line] = '0;
    end
    line_data[line][lane*8+:8] = value;
    line_mask[line][lane] = 1'b1;
  endfunction

  function automatic bit in_ranges(longint unsigned lo, longint unsigned hi,
                                   ref longint unsigned range_lo[$],
                                   ref longint unsigned range_hi[$]);
    foreach (range_lo[i]) if (lo < range_hi[i] && hi > range_lo[i]) return 1;
    return 0;
  endfunction

  function automatic void clear_errors();
    read_error_lo.delete();
    read_error_hi.delete();
    write_error_lo.delete();
    write_error_hi.delete();
  endfunction

  // Count bytes that differ from the expected image
  function automatic int check_image(cw_tb_model model);
    int bad = 0;
    longint unsigned addrs[$];
    longint unsigned line;
    model.expected_addresses(NODE, addrs);
    foreach (addrs[i]) begin
      if (!model.byte_allowed(NODE, addrs[i], read_byte(addrs[i]))) begin
        if (bad < 10)
          $display("[%0d] ERROR mem%0d: byte %h = %h not an expected value", cycle, NODE, addrs[i],
                   read_byte(addrs[i]));
        bad++;
      end
    end
    if (line_mask.first(line))
      do
        for (int lane = 0; lane < 32; lane++)
          if (line_mask[line][lane] && !model.byte_expected(NODE, (line << 5) + lane)) begin
            if (bad < 10)
              $display("[%0d] ERROR mem%0d: byte %h written by no command", cycle, NODE,
                       (line << 5) + lane);
            bad++;
          end
      while (line_mask.next(line));
    return bad;
  endfunction

  function automatic bit gap();
    return gap_percent > 0 && ($urandom_range(99) < gap_percent);
  endfunction

  function automatic int latency(int low, int high);
    return (high > low) ? int'($urandom_range(high, low)) : low;
  endfunction

  // Hold the B of writes into the hold range, and of later writes of the same ID behind them. With
  // a stride set, only writes at the given offset within each stride of the range are held.
  function automatic bit hold_match(burst_t burst);
    return burst.addr >= b_hold_lo && burst.addr < b_hold_hi &&
        (b_hold_stride == 0 || (burst.addr - b_hold_lo) % b_hold_stride == b_hold_offset);
  endfunction

  function automatic bit held(burst_t burst);
    return b_hold && hold_match(burst);
  endfunction

  // Count the written bursts of the hold range still waiting for their B, held or not
  function automatic int held_bursts();
    int total = 0;
    foreach (write_list[i]) if (hold_match(write_list[i])) total++;
    return total;
  endfunction

  // Pick the next response among bursts whose ID has no older entry
  function automatic int pick(ref burst_t list[$], input bit writes = 0);
    int candidates[$];
    bit seen[int];
    foreach (list[i]) begin
      if (!seen.exists(int'(list[i].id))) begin
        seen[int'(list[i].id)] = 1;
        if (list[i].ready_cycle <= cycle && !(writes && held(list[i]))) candidates.push_back(i);
      end
      if (!out_of_order) break;
    end
    if (candidates.size() == 0) return -1;
    if (!out_of_order) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // Beats taken so far of the burst at the head of the AW queue, -1 when none is open
  function automatic int open_burst_beats();
    if (aw_queue.size() == 0) return -1;
    return aw_queue[0].beat + w_queue.size();
  endfunction

  function automatic int open_burst_length();
    return (aw_queue.size() == 0) ? 0 : aw_queue[0].len + 1;
  endfunction

  // Write a burst's held beats to memory
  function automatic void commit_staged(int serial);
    for (int i = 0; i < staged.size(); i++) begin
      if (staged[i].serial != serial) continue;
      for (int lane = 0; lane < 32; lane++)
        if (staged[i].strb[lane]) write_byte(staged[i].line_addr + lane, staged[i].data[lane*8+:8]);
      staged.delete(i);
      i--;
    end
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $display("[%0d] ERROR mem%0d: %s", cycle, NODE, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    log_valid <= 1'b0;
    if (!rst_n) begin
      out_of_reset = 0;
      foreach (aw_queue[i]) close_access(aw_queue[i].log_index);
      foreach (write_list[i]) close_access(write_list[i].log_index);
      foreach (read_list[i]) close_access(read_list[i].log_index);
      aw_queue.delete();
      w_queue.delete();
      read_list.delete();
      read_snapshot.delete();
      write_list.delete();
      staged.delete();
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      burst_t burst;
      int index;

      // Accept write addresses
      if (awvalid && awready) begin
        if (awsize != CW_AXI_SIZE_32B || awburst != CW_AXI_BURST_INCR)
          protocol_error($sformatf("AW size %0d burst %0d", awsize, awburst));
        if (((awaddr & 48'hfff) + (longint'(awlen) + 1) * 32 - (awaddr & 31)) > 4096)
          protocol_error($sformatf("AW %h len %0d crosses 4 KB", awaddr, awlen));
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = int'(awlen);
        burst.beat = 0;
        burst.ready_cycle = 0;
        burst.serial = next_serial++;
        burst.log_index = log_access(1, awaddr, awlen, awid);
        ids_seen[int'(awid)] = 1;
        burst.error = in_ranges(
            awaddr, awaddr + (longint'(awlen) + 1) * 32 - (awaddr & 31), write_error_lo,
            write_error_hi);
        aw_queue.push_back(burst);
      end

      // Accept write data
      if (wvalid && wready) begin
        w_queue.push_back('{wdata, wstrb, wlast});
        if (w_stall_after > 0) w_stall_after--;
      end

      // Pair one data beat with its address
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        automatic wbeat_t beat = w_queue.pop_front();
        automatic longint unsigned line_addr = ((aw_queue[0].addr >> 5) + aw_queue[0].beat) << 5;
        automatic bit last_expected = (aw_queue[0].beat == aw_queue[0].len);
        if (beat.last != last_expected)
          protocol_error($sformatf("WLAST %0d on beat %0d of %0d", beat.last, aw_queue[0].beat,
                                   aw_queue[0].len + 1));
        if (!aw_queue[0].error && commit_on_b)
          staged.push_back('{aw_queue[0].serial, line_addr, beat.data, beat.strb});
        else if (!aw_queue[0].error)
          for (int lane = 0; lane < 32; lane++)
            if (beat.strb[lane]) write_byte(line_addr + lane, beat.data[lane*8+:8]);
        beats_written++;
        log_valid <= 1'b1;
        log_addr <= line_addr[47:0];
        log_strb <= beat.strb;
        log_data <= beat.data;
        log_id <= aw_queue[0].id;
        log_error <= aw_queue[0].error;
        if (last_expected) begin
          burst = aw_queue.pop_front();
          burst.ready_cycle = cycle + latency(write_latency_min, write_latency_max);
          if (burst.addr < slow_write_hi && burst.addr >= slow_write_lo)
            burst.ready_cycle += slow_write_latency;
          write_list.push_back(burst);
        end else begin
          aw_queue[0].beat++;
        end
      end

      // Accept read addresses
      if (arvalid && arready) begin
        if (arid[6:5] != 2'b00) protocol_error($sformatf("ARID %h outside the read pool", arid));
        if (read_list.size() >= CW_RD_IDS)
          protocol_error($sformatf("more than %0d reads outstanding", CW_RD_IDS));
        if (arsize != CW_AXI_SIZE_32B || arburst != CW_AXI_BURST_INCR)
          protocol_error($sformatf("AR size %0d burst %0d", arsize, arburst));
        if (((araddr & 48'hfff) + (longint'(arlen) + 1) * 32 - (araddr & 31)) > 4096)
          protocol_error($sformatf("AR %h len %0d crosses 4 KB", araddr, arlen));
        burst.id = arid;
        burst.addr = araddr;
        burst.len = int'(arlen);
        burst.beat = 0;
        burst.ready_cycle = cycle + latency(read_latency_min, read_latency_max) +
            read_latency_ramp * ramp_reads++;
        burst.error = 0;
        burst.log_index = log_access(0, araddr, arlen, arid);
        burst.serial = next_read_serial++;

        // Slow reads can return the data as it was at the address handshake
        if (araddr < slow_read_hi && araddr >= slow_read_lo) begin
          burst.ready_cycle += slow_read_latency;
          if (slow_read_snapshot)
            for (int beat = 0; beat <= int'(arlen); beat++)
              for (int lane = 0; lane < 32; lane++)
                read_snapshot[burst.serial][beat][lane*8+:8] =
                    read_byte((((araddr >> 5) + beat) << 5) + lane);
        end
        read_list.push_back(burst);
      end

      // Drive write responses
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        index = gap() ? -1 : pick(write_list, 1);
        if (index >= 0) begin
          bvalid <= 1'b1;
          bid <= write_list[index].id;
          bresp <= write_list[index].error ? CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
          b_issued++;

          // An older burst still waiting means this B overtakes it in AW order
          if (index > 0) b_reordered++;
          commit_staged(write_list[index].serial);
          close_access(write_list[index].log_index);
          write_list.delete(index);
        end
      end

      // Drive read beats, interleaved across IDs
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        index = gap() ? -1 : pick(read_list);
        if (index >= 0) begin
          automatic longint unsigned line_addr = ((read_list[index].addr >> 5) + read_list[index].beat) << 5;
          logic [255:0] data;
          for (int lane = 0; lane < 32; lane++) data[lane*8+:8] = read_byte(line_addr + lane);
          if (read_snapshot.exists(read_list[index].serial))
            data = read_snapshot[read_list[index].serial][read_list[index].beat];
          rvalid <= 1'b1;
          rid <= read_list[index].id;
          rdata <= data;
          rresp <= in_ranges(line_addr, line_addr + 32, read_error_lo, read_error_hi) ?
              CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
          rlast <= (read_list[index].beat == read_list[index].len);
          if (read_list[index].beat == read_list[index].len) begin
            close_access(read_list[index].log_index);
            read_snapshot.delete(read_list[index].serial);
            read_list.delete(index);
          end
          else read_list[index].beat++;
        end
      end

      // Check the ready outputs the master holds high
      if (out_of_reset > 2 && (!bready || !rready))
        protocol_error("BREADY or RREADY low outside reset");
      out_of_reset++;

      // Randomize ready, holding W once the stall count runs out
      awready <= !gap() && !aw_hold && !(aw_gap_percent > 0 && $urandom_range(99) < aw_gap_percent);
      wready <= !gap() && w_stall_after != 0;
      arready <= !gap();
    end
  end

  initial begin
    cycle = 0;
    protocol_errors = 0;
    beats_written = 0;
    out_of_reset = 0;
    next_serial = 0;
    next_read_serial = 0;
    b_issued = 0;
    b_reordered = 0;
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    log_valid = 0;
  end

endmodule
