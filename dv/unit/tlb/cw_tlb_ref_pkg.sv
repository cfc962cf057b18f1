// Translation table reference model

package cw_tlb_ref_pkg;

  import cw_tlb_tb_pkg::*;

  typedef logic [CW_TTE_W-1:0] entry_t;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  // An entry that software has replaced and not yet invalidated
  typedef struct {
    entry_t entry;
    longint change;
    longint hidden_from;
  } retired_t;

  typedef struct {
    logic [CW_INV_KIND_W-1:0] kind;
    ctx_t ctx;
    page_t page;
    longint changes;
    longint command_cycle;
    longint at_cycle;
  } invalidation_t;

  class TranslationModel;
    logic [CW_ADDR_W-1:0] base;
    logic [CW_TT_SIZE_W-1:0] size;
    longint unsigned salt;
    int unsigned valid_percent = 92;
    ctx_t owners[4];
    entry_t written[page_t];
    retired_t retired[page_t][$];
    bit bad_beat[longint unsigned];
    int unsigned pending[page_t];
    longint changes = 0;

    function new(input longint unsigned seed_salt);
      salt = seed_salt;
      for (int i = 0; i < 4; i++) owners[i] = ctx_t'(mix(salt + 64'(i)));
      owners[1] = owners[0] ^ 8'h01;
    endfunction

    // Return the entry a page has before software writes it
    function entry_t initial_entry(input page_t page);
      longint unsigned h;
      entry_t e;
      h = mix({28'h0, page} ^ salt);
      e = entry_t'(mix(h));
      e[CW_TTE_VALID_BIT] = (h % 100) < 64'(valid_percent);
      e[CW_TTE_READ_BIT] = ((h >> 8) % 100) < 95;
      e[CW_TTE_WRITE_BIT] = ((h >> 16) % 100) < 90;
      e[CW_TTE_OWNER_LSB+:CW_CTX_W] = owners[h[25:24]];
      return e;
    endfunction

    function entry_t random_entry();
      entry_t e;
      e = {$urandom, $urandom};
      e[CW_TTE_VALID_BIT] = chance(90);
      e[CW_TTE_READ_BIT] = chance(95);
      e[CW_TTE_WRITE_BIT] = chance(90);
      e[CW_TTE_OWNER_LSB+:CW_CTX_W] = owners[$urandom%4];
      return e;
    endfunction

    function entry_t entry(input page_t page);
      return written.exists(page) ? written[page] : initial_entry(page);
    endfunction

    // Set an entry of a page that has not been looked up since reset
    function void preset(input page_t page, input entry_t value);
      written[page] = value;
    endfunction

    // Change an entry the way software does before an invalidation
    function void write(input page_t page, input entry_t value);
      retired_t r;
      r.entry = entry(page);
      r.change = changes;
      r.hidden_from = Never;
      retired[page].push_back(r);
      written[page] = value;
      changes++;
    endfunction

    function bit covers(input invalidation_t inv, input page_t page, input retired_t r);
      if (r.change >= inv.changes) return 0;
      case (inv.kind)
        CW_INV_PAGE: return page == inv.page;
        CW_INV_CTX:
        return r.entry[CW_TTE_VALID_BIT] && r.entry[CW_TTE_OWNER_LSB+:CW_CTX_W] == inv.ctx;
        default: return 1;
      endcase
    endfunction

    // Record a command in the cycle the unit samples it
    function void command(inout invalidation_t inv, input longint command_cycle);
      inv.changes = changes;
      inv.command_cycle = command_cycle;
      if (inv.kind != CW_INV_PAGE || !retired.exists(inv.page)) return;

      // Lookups after a page command must not see the entries it removes
      foreach (retired[inv.page][i]) begin
        if (covers(inv, inv.page, retired[inv.page][i]))
          retired[inv.page][i].hidden_from = command_cycle + 1;
      end
    endfunction

    // Drop the entries an invalidation removed
    function void complete(input invalidation_t inv);
      page_t emptied[$];
      foreach (retired[page]) begin
        for (int i = retired[page].size() - 1; i >= 0; i--) begin
          if (covers(inv, page, retired[page][i])) retired[page].delete(i);
        end
        if (retired[page].size() == 0) emptied.push_back(page);
      end
      foreach (emptied[i]) retired.delete(emptied[i]);
    endfunction

    // Reset clears every cached translation
    function void forget();
      retired.delete();
      pending.delete();
    endfunction

    function bit in_range(input page_t page);
      return page < page_t'(size);
    endfunction

    function longint unsigned beat_of(input page_t page);
      logic [CW_ADDR_W-1:0] address;
      address = base + (CW_ADDR_W'(page) << 3);
      return longint'(address[CW_ADDR_W-1:5]);
    endfunction

    function void mark_bad(input page_t page);
      bad_beat[beat_of(page)] = 1;
    endfunction

    function void clear_bad(input page_t page);
      bad_beat.delete(beat_of(page));
    endfunction

    function bit is_bad(input page_t page);
      return bad_beat.exists(beat_of(page));
    endfunction

    // Evaluate a lookup against one entry
    static function void outcome(input entry_t e, input ctx_t ctx, input bit needs_read,
                                 input bit needs_write, output bit fault, output frame_t frame);
      fault = !e[CW_TTE_VALID_BIT] || e[CW_TTE_OWNER_LSB+:CW_CTX_W] != ctx
          || (needs_read && !e[CW_TTE_READ_BIT]) || (needs_write && !e[CW_TTE_WRITE_BIT]);
      frame = e[CW_TTE_FRAME_LSB+:CW_FRAME_W];
    endfunction

    // Return whether a result is one that the rules allow, and describe the allowed ones
    function bit acceptable(input lookup_t l, input longint accepted, input bit fault,
                            input frame_t frame, output string allowed);
      bit f;
      frame_t x;
      entry_t candidates[$];
      if (!in_range(l.page)) begin
        allowed = "fault (page at or above TT_SIZE)";
        return fault;
      end
      if (is_bad(l.page)) begin
        allowed = "fault (walk read error)";
        return fault;
      end
      candidates.push_back(entry(l.page));
      if (retired.exists(l.page))
        foreach (retired[l.page][i]) begin
          if (retired[l.page][i].hidden_from > accepted)
            candidates.push_back(retired[l.page][i].entry);
        end
      allowed = "";
      foreach (candidates[i]) begin
        outcome(candidates[i], l.ctx, l.read, l.write, f, x);
        if (f && fault) return 1;
        if (!f && !fault && x == frame) return 1;
        allowed = {allowed, f ? " fault" : $sformatf(" frame 0x%09h", x)};
      end
      return 0;
    endfunction

    // Return the data beat that a walk read returns
    function logic [CW_BEAT_W-1:0] beat(input logic [CW_ADDR_W-1:0] address);
      logic [CW_BEAT_W-1:0] data;
      for (int j = 0; j < CW_BEAT_W / CW_TTE_W; j++) begin
        logic [CW_ADDR_W-1:0] byte_address;
        logic [CW_ADDR_W-1:0] offset;
        byte_address = {address[CW_ADDR_W-1:5], 5'd0} + CW_ADDR_W'(8 * j);
        offset = byte_address - base;
        if (byte_address >= base && offset[CW_ADDR_W-1:3] < (45'd1 << CW_PAGE_NUM_W))
          data[CW_TTE_W*j+:CW_TTE_W] = entry(page_t'(offset[CW_ADDR_W-1:3]));
        else data[CW_TTE_W*j+:CW_TTE_W] = {$urandom, $urandom};
      end
      return data;
    endfunction

    // Return whether a read serves an in-range page that a lookup is waiting for
    function bit read_wanted(input logic [CW_ADDR_W-1:0] address);
      for (int j = 0; j < CW_BEAT_W / CW_TTE_W; j++) begin
        logic [CW_ADDR_W-1:0] byte_address;
        logic [CW_ADDR_W-1:0] offset;
        page_t page;
        byte_address = {address[CW_ADDR_W-1:5], 5'd0} + CW_ADDR_W'(8 * j);
        offset = byte_address - base;
        if (byte_address < base) continue;
        page = page_t'(offset[CW_ADDR_W-1:3]);
        if (in_range(page) && pending.exists(page) && pending[page] != 0) return 1;
      end
      return 0;
    endfunction

  endclass

  TranslationModel model;

endpackage
