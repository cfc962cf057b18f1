// Translation unit testbench shared state

package cw_tlb_tb_pkg;

  `include "cw_rma_defs.vh"

  typedef logic [CW_PAGE_NUM_W-1:0] page_t;
  typedef logic [CW_FRAME_W-1:0] frame_t;
  typedef logic [CW_CTX_W-1:0] ctx_t;

  // One lookup as a client offers it
  typedef struct {
    page_t  page;
    ctx_t   ctx;
    bit     read;
    bit     write;
    bit     expect_hit;
    int     hold;
    longint offer_at;
  } lookup_t;

  // One lookup after its handshake
  typedef struct {
    lookup_t lookup;
    longint  accepted;
    longint  first_valid;
    longint  delivered;
    bit      fault;
    frame_t  frame;
    bit      epoch;
    longint  release_at;
    longint  released;
  } record_t;

  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;
  longint cycle_count = 0;

  // Client state, indexed by client
  lookup_t lookup_queue[CW_TLB_CLIENTS][$];
  bit offering[CW_TLB_CLIENTS];
  record_t outstanding[CW_TLB_CLIENTS][$];
  record_t held[CW_TLB_CLIENTS][$];
  int res_ready_percent[CW_TLB_CLIENTS] = '{default: 100};
  int lookup_gap_percent[CW_TLB_CLIENTS] = '{default: 0};
  int hold_min[CW_TLB_CLIENTS] = '{default: 0};
  int hold_max[CW_TLB_CLIENTS] = '{default: 0};
  record_t last_result[CW_TLB_CLIENTS];

  // Client statistics
  longint lookups_accepted = 0;
  longint results_delivered = 0;
  longint faults_delivered = 0;
  longint last_accept_cycle = -1;
  longint first_accept_mark = -1;
  longint hit_checks = 0;
  int hit_latency_min = 1000000;
  int hit_latency_max = 0;

  // Memory knobs
  int mem_latency = 10;
  int mem_jitter = 0;
  int mem_ready_percent = 100;
  int mem_gap_percent = 0;
  bit mem_reorder = 0;

  // Memory statistics
  int reads_outstanding = 0;
  int reads_peak = 0;
  longint reads_accepted = 0;
  longint read_errors_returned = 0;
  longint last_read_accept_cycle = -1;
  int reads_of_beat[longint unsigned];

  // Pages alone in their set that a clean walk has filled, with the first cycle they must hit
  bit solo_page[page_t];
  longint resident_from[page_t];
  longint last_command_cycle = -1;
  longint resident_lookups = 0;

  // Epoch seen while no invalidation runs, -1 when not yet known
  int known_epoch = -1;
  bit inv_in_progress = 0;
  longint last_progress = 0;

  function automatic void report_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("[%0d] ERROR: %s", cycle_count, message);
    if (error_count == error_print_limit) $display("[%0d] further errors not printed", cycle_count);
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Return a 64-bit hash of a key
  function automatic longint unsigned mix(input longint unsigned key);
    longint unsigned x;
    x = key + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // Check the epoch of a result against the one in force
  function automatic void note_epoch(input bit epoch, input int client);
    if (inv_in_progress) return;
    if (known_epoch < 0) known_epoch = int'(epoch);
    else if (int'(epoch) != known_epoch)
      report_error($sformatf(
                   "client %0d result epoch %0d, expected %0d with no invalidation running",
                   client,
                   epoch,
                   known_epoch
                   ));
  endfunction

  function automatic bit clients_idle();
    for (int i = 0; i < CW_TLB_CLIENTS; i++) begin
      if (lookup_queue[i].size() != 0 || offering[i] || outstanding[i].size() != 0
          || held[i].size() != 0)
        return 0;
    end
    return 1;
  endfunction

  function automatic bit results_idle();
    for (int i = 0; i < CW_TLB_CLIENTS; i++) begin
      if (lookup_queue[i].size() != 0 || offering[i] || outstanding[i].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Return the first acceptance cycle of the lookups waiting for a page, or -1
  function automatic longint oldest_waiting(input page_t page);
    longint oldest;
    oldest = -1;
    for (int c = 0; c < CW_TLB_CLIENTS; c++) begin
      foreach (outstanding[c][i]) begin
        if (outstanding[c][i].lookup.page == page
            && (oldest < 0 || outstanding[c][i].accepted < oldest))
          oldest = outstanding[c][i].accepted;
      end
    end
    return oldest;
  endfunction

  function automatic lookup_t make_lookup(input page_t page, input ctx_t ctx, input bit read,
                                          input bit write);
    lookup_t l;
    l.page = page;
    l.ctx = ctx;
    l.read = read;
    l.write = write;
    l.expect_hit = 0;
    l.hold = -1;
    l.offer_at = 0;
    return l;
  endfunction

endpackage
