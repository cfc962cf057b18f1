// Translation table model

package cw_tb_xlat_pkg;
  import cw_tb_pkg::*;

  // Host accesses seen by a memory model, from address handshake to last R or B
  typedef struct {
    bit write;
    longint unsigned addr;
    int beats;
    longint start;
    longint finish;
    int id;
  } access_t;

  // Frames that an invalidation took away, the last cycle an old access may still run, and the
  // last cycle the done bit was seen clear (-1 if not known)
  typedef struct {
    int node;
    longint unsigned lo;
    longint unsigned hi;
    longint done_cycle;
    longint clear_cycle;
    string what;
  } stale_frame_t;

  // Bytes the testbench places in host memory directly (tables, copied frames)
  byte unsigned host_fill_data[NODES][longint unsigned];

  access_t access_log[NODES][$];
  bit access_log_on = 0;

  function automatic byte unsigned host_byte(int node, longint unsigned addr);
    if (host_fill_data[node].exists(addr)) return host_fill_data[node][addr];
    return init_byte(node, addr);
  endfunction

  class cw_tb_xlat;
    longint unsigned table_base[NODES];
    longint unsigned tt_base[NODES];
    longint unsigned tt_size[NODES];
    logic [63:0] entries[NODES][longint unsigned];
    bit walk_fails[NODES][longint unsigned];
    stale_frame_t stale[$];
    int old_uses;
    int window_uses;
    longint window_widest;
    int errors;
    int faults_predicted;
    int translations;
    longint cycle;

    function new();
      errors = 0;
      faults_predicted = 0;
      translations = 0;
      for (int n = 0; n < NODES; n++) begin
        table_base[n] = 0;
        tt_base[n] = 0;
        tt_size[n] = 0;
      end
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 20) $display("[%0d] ERROR xlat: %s", cycle, text);
    endfunction

    // Registers go back to zero with the node, the table stays in memory
    function void node_reset(int node);
      tt_base[node] = 0;
      tt_size[node] = 0;
    endfunction

    function longint unsigned entry_addr(longint unsigned base, longint unsigned page);
      return (base & ~longint'(7)) + 8 * page;
    endfunction

    // Write one entry of the table that software keeps at table_base
    function void set_entry(int node, longint unsigned page, logic [63:0] value);
      longint unsigned addr = entry_addr(table_base[node], page);
      entries[node][page] = value;
      for (int b = 0; b < 8; b++) host_fill_data[node][addr+b] = value[b*8+:8];
    endfunction

    function logic [63:0] make_entry(bit valid, bit read, bit write, int owner,
                                     longint unsigned frame);
      logic [63:0] value = '0;
      value[CW_TTE_VALID_BIT] = valid;
      value[CW_TTE_READ_BIT] = read;
      value[CW_TTE_WRITE_BIT] = write;
      value[CW_TTE_OWNER_LSB+:CW_CTX_W] = owner[CW_CTX_W-1:0];
      value[CW_TTE_FRAME_LSB+:CW_PAGE_NUM_W] = frame[CW_PAGE_NUM_W-1:0];
      return value;
    endfunction

    function void map(int node, longint unsigned page, int owner, longint unsigned frame,
                      bit read = 1, bit write = 1, bit valid = 1);
      set_entry(node, page, make_entry(valid, read, write, owner, frame));
    endfunction

    // Entry as the engine reads it through TT_BASE
    function logic [63:0] entry(int node, longint unsigned page);
      longint unsigned addr = entry_addr(tt_base[node], page);
      logic [63:0] value;
      for (int b = 0; b < 8; b++) value[b*8+:8] = host_byte(node, addr + b);
      return value;
    endfunction

    // Predict one access: the physical address, or 1 for XLAT_FAULT
    function bit translate(int node, int ctx, longint unsigned nla, bit need_read, bit need_write,
                           output longint unsigned phys);
      longint unsigned page = (nla & 48'hffff_ffff_ffff) >> 12;
      logic [63:0] value;
      translations++;
      phys = nla;
      if (page >= tt_size[node] || walk_fails[node].exists(page)) begin
        faults_predicted++;
        return 1;
      end
      value = entry(node, page);
      if (!value[CW_TTE_VALID_BIT] || int'(value[CW_TTE_OWNER_LSB+:CW_CTX_W]) != ctx ||
          (need_read && !value[CW_TTE_READ_BIT]) || (need_write && !value[CW_TTE_WRITE_BIT])) begin
        faults_predicted++;
        return 1;
      end
      phys = {value[CW_TTE_FRAME_LSB+:CW_PAGE_NUM_W], nla[11:0]};
      return 0;
    endfunction

    function longint unsigned frame_of(int node, longint unsigned page);
      logic [63:0] value = entries[node][page];
      return longint'(value[CW_TTE_FRAME_LSB+:CW_PAGE_NUM_W]);
    endfunction

    // Invalidation scoreboard

    // Record a frame that no access may touch after done_cycle
    function void retire_frame(int node, longint unsigned frame_addr, longint done_cycle,
                               string what, longint clear_cycle = -1);
      stale.push_back('{node, frame_addr, frame_addr + 4096, done_cycle, clear_cycle, what});
    endfunction

    // Flag accesses to retired frames that start after completion or are still running then
    function int check_stale(longint now, bit report = 1);
      int bad = 0;
      cycle = now;
      old_uses = 0;
      window_uses = 0;
      window_widest = 0;
      foreach (stale[s]) begin
        if (stale[s].clear_cycle >= 0 && stale[s].done_cycle - stale[s].clear_cycle > window_widest)
          window_widest = stale[s].done_cycle - stale[s].clear_cycle;
        foreach (access_log[stale[s].node][a]) begin
          access_t access = access_log[stale[s].node][a];
          longint unsigned hi = (access.addr & ~longint'(31)) + 32 * access.beats;
          longint finish = (access.finish < 0) ? now : access.finish;
          string open_note = (access.finish < 0) ? ", still open" : "";
          if (access.addr >= stale[s].hi || hi <= stale[s].lo) continue;
          if (access.start <= stale[s].done_cycle && finish <= stale[s].done_cycle) old_uses++;

          // Count old accesses that end where the pins cannot order them against completion
          if (stale[s].clear_cycle >= 0 && finish > stale[s].clear_cycle &&
              finish <= stale[s].done_cycle)
            window_uses++;
          if (access.start > stale[s].done_cycle || finish > stale[s].done_cycle) begin
            if (bad < 10 && report)
              error($sformatf("node %0d %s at %h (%0d beats, cycles %0d to %0d%s) uses frame %h after %s, whose old accesses end by cycle %0d",
                              stale[s].node, access.write ? "write" : "read", access.addr,
                              access.beats, access.start, finish, open_note, stale[s].lo,
                              stale[s].what, stale[s].done_cycle));
            bad++;
          end
        end
      end
      return bad;
    endfunction

  endclass

endpackage
