// Tests with every translation walk busy

  localparam int WALKS = 8;
  localparam int WALK_LATENCY = 400;
  localparam int WALK_STAGGER = 100;
  localparam int LOOKUP_SETTLE = 24;

  // Table reads and payload reads seen at the host pins
  typedef struct {
    longint unsigned addr;
    int id;
    longint ar_cycle;
    longint r_cycle;
    bit error;
  } walk_read_t;

  typedef struct {
    longint unsigned addr;
    longint cycle;
    int walks_open;
  } walk_host_read_t;

  bit walk_watch = 0;
  walk_read_t walk_reads[NODES][$];
  walk_host_read_t walk_host_reads[NODES][$];
  int walk_open[NODES];
  int walk_open_peak[NODES];
  longint walk_ingress_tails[NODES];
  longint walk_ingress_replies[NODES];

  // Pages of node 0 that stay in its TLB, and the pages at node 1 they work with
  longint unsigned walk_warm_src[3];
  longint unsigned walk_warm_get;
  longint unsigned walk_warm_dst;
  longint unsigned walk_warm_local;
  longint unsigned walk_far_dst;
  longint unsigned walk_far_src;
  longint unsigned walk_far_get;
  longint unsigned walk_far_local;

  for (genvar n = 0; n < NODES; n++) begin : g_walk_watch
    always @(posedge clk) begin
      if (!rst_n[n] || !walk_watch) begin
        walk_open[n] = 0;
      end else begin
        // Close the oldest open table read of the ID at its last beat
        if (g_node[n].axi_rvalid && g_node[n].axi_rready && g_node[n].axi_rlast) begin
          bit closed;
          closed = 0;
          foreach (walk_reads[n][i])
            if (!closed && walk_reads[n][i].r_cycle < 0 &&
                walk_reads[n][i].id == int'(g_node[n].axi_rid)) begin
              walk_reads[n][i].r_cycle = cycle;
              walk_reads[n][i].error = g_node[n].axi_rresp != CW_AXI_RESP_OKAY;
              walk_open[n]--;
              closed = 1;
            end
        end

        // Open a table read, or log a payload read with the walks open at its AR
        if (g_node[n].axi_arvalid && g_node[n].axi_arready) begin
          if (g_node[n].axi_araddr >= TT_ADDR && g_node[n].axi_araddr < TT_ADDR + TT_SPAN) begin
            walk_reads[n].push_back('{g_node[n].axi_araddr, int'(g_node[n].axi_arid), cycle, -1,
                                      0});
            walk_open[n]++;
            if (walk_open[n] > walk_open_peak[n]) walk_open_peak[n] = walk_open[n];
            if (walk_open[n] > WALKS)
              tb_error($sformatf("node %0d has %0d table reads in flight, limit %0d", n,
                                 walk_open[n], WALKS));
          end else begin
            walk_host_reads[n].push_back('{g_node[n].axi_araddr, cycle, walk_open[n]});
          end
        end
        if (in_valid[n] && in_tail[n] && in_vc[n] == CW_VC_REQ) walk_ingress_tails[n]++;
        if (in_valid[n] && in_tail[n] && in_vc[n] != CW_VC_REQ) walk_ingress_replies[n]++;
      end
    end
  end

  // Print the table reads and payload reads of node 0 since a cycle
  function automatic void walk_dump(longint since);
    if (!$test$plusargs("WALK_DEBUG")) return;
    foreach (walk_reads[0][i])
      if (walk_reads[0][i].ar_cycle >= since)
        $display("[%0d] walk %h id %0d AR %0d R %0d error %0d", cycle, walk_reads[0][i].addr,
                 walk_reads[0][i].id, walk_reads[0][i].ar_cycle, walk_reads[0][i].r_cycle,
                 walk_reads[0][i].error);
    foreach (walk_host_reads[0][i])
      if (walk_host_reads[0][i].cycle >= since)
        $display("[%0d] read %h AR %0d with %0d walks open", cycle, walk_host_reads[0][i].addr,
                 walk_host_reads[0][i].cycle, walk_host_reads[0][i].walks_open);
  endfunction

  // Map a page on a table beat and a TLB set of its own
  function automatic longint unsigned walk_page(int node, int owner, bit read, bit write,
                                                bit valid = 1);
    next_xlat_page[node] = (next_xlat_page[node] + 3) & ~longint'(3);
    return xlat_page(node, owner, read, write, valid);
  endfunction

  function automatic longint unsigned walk_beat(longint unsigned page_nla);
    return model.xlat.entry_addr(TT_ADDR, page_nla >> 12) & ~longint'(31);
  endfunction

  // Index of the first table read of a page at or after a cycle, -1 when none
  function automatic int walk_of(int node, longint unsigned page_nla, longint since);
    foreach (walk_reads[node][i])
      if (walk_reads[node][i].ar_cycle >= since &&
          (walk_reads[node][i].addr & ~longint'(31)) == walk_beat(page_nla))
        return i;
    return -1;
  endfunction

  function automatic int walks_for(int node, longint unsigned page_nla, longint since);
    int total = 0;
    foreach (walk_reads[node][i])
      if (walk_reads[node][i].ar_cycle >= since &&
          (walk_reads[node][i].addr & ~longint'(31)) == walk_beat(page_nla))
        total++;
    return total;
  endfunction

  function automatic int walks_since(int node, longint since);
    int total = 0;
    foreach (walk_reads[node][i]) if (walk_reads[node][i].ar_cycle >= since) total++;
    return total;
  endfunction

  // Return cycles of the table reads begun in a window, earliest first
  function automatic void walk_returns(int node, longint from, longint last,
                                       ref longint returns[$]);
    returns.delete();
    foreach (walk_reads[node][i])
      if (walk_reads[node][i].ar_cycle >= from && walk_reads[node][i].ar_cycle <= last) begin
        if (walk_reads[node][i].r_cycle < 0)
          tb_error($sformatf("node %0d table read %h never returned", node,
                             walk_reads[node][i].addr));
        else returns.push_back(walk_reads[node][i].r_cycle);
      end
    returns.sort();
  endfunction

  // First payload read of a page's frame at or after a cycle, -1 when none
  function automatic longint frame_read(int node, longint unsigned page_nla, longint since,
                                        output int walks_open);
    longint unsigned frame = model.xlat.frame_of(node, page_nla >> 12);
    walks_open = -1;
    foreach (walk_host_reads[node][i])
      if (walk_host_reads[node][i].cycle >= since && (walk_host_reads[node][i].addr >> 12) == frame)
      begin
        walks_open = walk_host_reads[node][i].walks_open;
        return walk_host_reads[node][i].cycle;
      end
    return -1;
  endfunction

  task automatic wait_frame_read(int node, longint unsigned page_nla, longint since, int limit,
                                 output longint read_cycle, output int walks_open);
    for (int i = 0; i < limit; i++) begin
      read_cycle = frame_read(node, page_nla, since, walks_open);
      if (read_cycle >= 0) return;
      tick(1);
    end
    read_cycle = frame_read(node, page_nla, since, walks_open);
  endtask

  task automatic wait_walks_open(int node, int count, int limit = 3000);
    int waited = 0;
    while (walk_open[node] < count && waited < limit) begin
      tick(1);
      waited++;
    end
    if (walk_open[node] < count)
      tb_error($sformatf("node %0d has %0d table reads open after %0d cycles, expected %0d", node,
                         walk_open[node], waited, count));
    else $display("[%0d] node %0d: %0d table reads open", cycle, node, walk_open[node]);
  endtask

  // Wait until request packets and replies have ended at a node's ingress, then give their
  // lookups time
  task automatic wait_ingress(int node, longint tails_before, int packets,
                              longint replies_before = 0, int replies = 0);
    int waited = 0;
    while ((walk_ingress_tails[node] < tails_before + packets ||
            walk_ingress_replies[node] < replies_before + replies) && waited < 3000) begin
      tick(1);
      waited++;
    end
    if (walk_ingress_tails[node] < tails_before + packets ||
        walk_ingress_replies[node] < replies_before + replies)
      tb_error($sformatf("node %0d: %0d request packets and %0d replies did not arrive", node,
                         packets, replies));
    tick(LOOKUP_SETTLE);
  endtask

  function automatic bit listed(longint unsigned value, longint unsigned values[$]);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  // Wait until node 0 has taken every doorbell, then give the requester's lookup time
  task automatic wait_doorbells();
    while (!g_node[0].u_db.idle()) tick(1);
    tick(LOOKUP_SETTLE);
  endtask

  // Put with the completer notification, so the lane's retire order is checked
  function automatic void walk_put(int src_node, int dst_node, int src_ctx, int dst_ctx,
                                   longint unsigned src, longint unsigned dst, int len);
    db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_PUT, 0, 0, 0, CMP_NTF),
             put_data(src, dst, len));
  endfunction

  // Physical address of an NLA as the table maps it now
  function automatic longint unsigned walk_phys(int node, longint unsigned nla);
    return (model.xlat.frame_of(node, nla >> 12) << 12) | (nla & 12'hfff);
  endfunction

  // Tables, warm pages and slow table reads at node 0
  task automatic walks_setup(int latency);
    cw_tb_xlat_pkg::access_log_on = 1;
    walk_watch = 1;
    mem_timing(6, 12, 4, 8, 0);
    switch_delays(0, 0);
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    for (int k = 0; k < 3; k++) walk_warm_src[k] = xlat_page(0, 1, 1, 0);
    walk_warm_get = xlat_page(0, 4, 1, 0);
    walk_warm_dst = xlat_page(0, 3, 0, 1);
    walk_warm_local = xlat_page(0, 5, 0, 1);
    walk_far_dst = xlat_page(1, 2, 0, 1);
    walk_far_src = xlat_page(1, 2, 1, 0);
    walk_far_get = xlat_page(1, 4, 1, 0);
    walk_far_local = xlat_page(1, 2, 0, 1);

    $display("[%0d] warm the TLBs of both nodes", cycle);
    for (int k = 0; k < 3; k++)
      xput(0, 1, 1, 2, walk_warm_src[k], get_slice(1, walk_far_dst, 64), 64);
    xget(1, 0, 2, 4, walk_warm_get, get_slice(1, walk_far_local, 64), 64);
    walk_put(1, 0, 2, 3, walk_far_src, get_slice(0, walk_warm_dst, 64), 64);
    xget(0, 1, 5, 4, walk_far_get, get_slice(0, walk_warm_local, 64), 64);
    wait_done();
    slow_walks(0, latency, 1);
    for (int n = 0; n < NODES; n++) walk_open_peak[n] = 0;
  endtask

  // Misses at node 0's completer request lane (puts from node 1), response lane (gets from
  // node 0) and responder (gets from node 1), each on a cold page of its own
  task automatic walks_open_cold(int puts, int gets_out, int gets_in,
                                 ref longint unsigned put_pages[$],
                                 ref longint unsigned out_pages[$],
                                 ref longint unsigned in_pages[$]);
    for (int i = 0; i < puts; i++) begin
      longint unsigned page = walk_page(0, 3, 0, 1);
      put_pages.push_back(page);
      walk_put(1, 0, 2, 3, walk_far_src + 64 * i, page + 256, 64);
    end
    for (int i = 0; i < gets_out; i++) begin
      longint unsigned page = walk_page(0, 5, 0, 1);
      out_pages.push_back(page);
      xget(0, 1, 5, 4, walk_far_get + 64 * i, page + 512, 64);
    end
    for (int i = 0; i < gets_in; i++) begin
      longint unsigned page = walk_page(0, 4, 1, 0);
      in_pages.push_back(page);
      xget(1, 0, 2, 4, page + 128, get_slice(1, walk_far_local, 64), 64);
    end
    wait_walks_open(0, puts + gets_out + gets_in);
  endtask

  // Every page of a list must have been walked a given number of times since a cycle
  function automatic void expect_walks(longint unsigned pages[$], int count, longint since,
                                       string what);
    foreach (pages[i])
      if (walks_for(0, pages[i], since) != count)
        tb_error($sformatf("%s page %h: %0d table reads, expected %0d", what, pages[i],
                           walks_for(0, pages[i], since), count));
  endfunction

  // Check a hit issued behind a miss that found no free walk. It may wait for the first walk to
  // return, because the miss holds the lookup until then, but must be served before the second.
  function automatic void expect_held_hit(string what, longint hit, longint first, longint second);
    string side = hit > first ? "after" : "before";
    if (hit < 0) begin
      tb_error($sformatf("%s: no payload read", what));
      return;
    end
    $display("[%0d] %s read its payload at cycle %0d, %0d cycles %s the first walk returned",
             cycle, what, hit, hit > first ? hit - first : first - hit, side);
    if (hit >= second)
      tb_error($sformatf("%s served at cycle %0d, after the second walk returned (%0d)", what, hit,
                         second));
  endfunction

  // Check a hit issued while a walk was free or no miss waited. It must be served before any walk
  // returns, with the expected number of walks open at its payload read.
  function automatic void expect_free_hit(string what, longint hit, int open_at, int open_expected,
                                          longint first);
    $display("[%0d] %s read its payload at cycle %0d with %0d walks open", cycle, what, hit,
             open_at);
    if (hit < 0) tb_error($sformatf("%s made no payload read", what));
    else if (hit >= first)
      tb_error($sformatf("%s served at cycle %0d, after the first walk returned (%0d)", what, hit,
                         first));
    else if (open_at != open_expected)
      tb_error($sformatf("%s saw %0d walks open, expected %0d", what, open_at, open_expected));
  endfunction

  // Eight walks open, a ninth miss at one client and hits behind it at others
  task automatic stall_round(int round);
    longint unsigned puts[$];
    longint unsigned outs[$];
    longint unsigned ins[$];
    longint unsigned cold[$];
    longint unsigned ninth;
    longint unsigned order_dst;
    longint start = cycle;
    longint since = cycle;
    longint opened;
    longint returns[$];
    longint hit_get;
    longint hit_src[2];
    int open_at;
    int ninth_walk;
    logic [63:0] order_value = random_word();
    string client = round == 0 ? "responder" : round == 1 ? "requester" : "completer request lane";

    // Stagger the walks so that their returns lie WALK_STAGGER cycles apart
    g_node[0].u_mem.ramp_reads = 0;
    g_node[0].u_mem.read_latency_ramp = WALK_STAGGER;
    $display("[%0d] round %0d: eight misses at the completer request lane and response lane",
             cycle, round);
    walks_open_cold(5, 3, 0, puts, outs, ins);
    g_node[0].u_mem.read_latency_ramp = 0;
    opened = cycle;

    // Ninth miss, which finds no free walk
    $display("[%0d] round %0d: ninth miss at the %s", cycle, round, client);
    if (round == 0) begin
      longint tails = walk_ingress_tails[0];
      ninth = walk_page(0, 4, 1, 0);
      xget(1, 0, 2, 4, ninth + 64, get_slice(1, walk_far_local, 64), 64);
      wait_ingress(0, tails, 1);
    end else if (round == 1) begin
      ninth = walk_page(0, 1, 1, 0);
      order_dst = get_slice(1, walk_far_dst, 64);
      xput(0, 1, 1, 2, ninth + 128, order_dst, 64);
      wait_doorbells();
    end else begin
      longint tails = walk_ingress_tails[0];
      ninth = walk_page(0, 3, 0, 1);
      xput(1, 0, 2, 3, walk_far_src + 1024, ninth + 256, 64);
      wait_ingress(0, tails, 1);
    end
    if (walk_open[0] != WALKS)
      tb_error($sformatf("%0d walks open when the ninth miss arrived, expected %0d", walk_open[0],
                         WALKS));

    // Hits behind it at the clients that have no miss of their own
    since = cycle;
    if (round != 1)
      for (int k = 0; k < 2; k++)
        xput(0, 1, 1, 2, walk_warm_src[k] + 64 * round, get_slice(1, walk_far_dst, 64), 64);
    if (round != 0) xget(1, 0, 2, 4, walk_warm_get + 256 + 64 * round,
                         get_slice(1, walk_far_local, 64), 64);

    // A later command of the same context to the same address must land last. The older one of
    // the pair goes without a completer notification, because the scoreboard would count the
    // younger command's write to the same bytes against that entry.
    if (round == 1)
      xput(0, 1, 1, 2, walk_warm_src[2] + 512, order_dst, 64);
    if (round == 2) begin
      order_dst = ninth + 256 + 8;
      ximm(1, 0, 2, 3, order_value, order_dst, 8);
    end

    // A hit behind the misses of the completer request lane
    walk_put(1, 0, 2, 3, walk_far_src + 2048 + 64 * round, get_slice(0, walk_warm_dst, 64), 64);
    wait_done(100000);

    // Compare the pins with the walk returns
    walk_dump(start);
    walk_returns(0, start, opened, returns);
    if (returns.size() != WALKS) begin
      tb_error($sformatf("round %0d: %0d table reads opened, expected %0d", round, returns.size(),
                         WALKS));
      return;
    end
    $display("[%0d] round %0d: walks returned at cycles %0d to %0d", cycle, round, returns[0],
             returns[WALKS-1]);
    ninth_walk = walk_of(0, ninth, opened);
    if (ninth_walk < 0) begin
      tb_error($sformatf("round %0d: the ninth miss made no table read", round));
    end else begin
      $display("[%0d] round %0d: ninth walk issued at cycle %0d, %0d cycles after the first return",
               cycle, round, walk_reads[0][ninth_walk].ar_cycle,
               walk_reads[0][ninth_walk].ar_cycle - returns[0]);
      if (walk_reads[0][ninth_walk].ar_cycle <= returns[0])
        tb_error($sformatf("round %0d: ninth walk at cycle %0d before any walk returned", round,
                           walk_reads[0][ninth_walk].ar_cycle));
    end
    if (round != 1)
      for (int k = 0; k < 2; k++) begin
        hit_src[k] = frame_read(0, walk_warm_src[k], since, open_at);
        expect_held_hit($sformatf("round %0d requester hit %0d", round, k), hit_src[k], returns[0],
                        returns[1]);
      end
    if (round != 0) begin
      hit_get = frame_read(0, walk_warm_get, since, open_at);
      expect_held_hit($sformatf("round %0d responder hit", round), hit_get, returns[0], returns[1]);
    end

    // Same-context order, read back from memory
    if (round == 1) begin
      longint unsigned phys = walk_phys(1, order_dst);
      longint unsigned source = walk_phys(0, walk_warm_src[2] + 512);
      for (int b = 0; b < 64; b++)
        if (mem_byte(1, phys + b) != cw_tb_xlat_pkg::host_byte(0, source + b)) begin
          tb_error($sformatf("round 1: byte %0d of the put behind the ninth miss was overwritten by the older put",
                             b));
          break;
        end
    end
    if (round == 2 && mem_word(0, walk_phys(0, order_dst)) != order_value)
      tb_error($sformatf("round 2: immediate put behind the ninth miss reads %h, expected %h",
                         mem_word(0, walk_phys(0, order_dst)), order_value));

    // One table read per missing page, the hits and the join none
    cold = puts;
    foreach (outs[i]) cold.push_back(outs[i]);
    cold.push_back(ninth);
    expect_walks(cold, 1, start, $sformatf("round %0d", round));
    if (walks_since(0, start) != WALKS + 1)
      tb_error($sformatf("round %0d: %0d table reads for %0d missing pages", round,
                         walks_since(0, start), WALKS + 1));
  endtask

  // Eight walks open and a ninth miss at each of three clients
  task automatic test_walks_full_stall();
    walks_setup(WALK_LATENCY);
    for (int round = 0; round < 3; round++) stall_round(round);
    $display("[%0d] at most %0d walks in flight", cycle, walk_open_peak[0]);
    if (walk_open_peak[0] != WALKS)
      tb_error($sformatf("at most %0d walks in flight, expected %0d", walk_open_peak[0], WALKS));
    slow_walks(0, 0);
    xlat_scoreboard();
  endtask

  // Hits with seven walks busy, the eighth walk, then hits with all eight busy and no miss waiting
  task automatic test_walks_seven_busy();
    longint unsigned puts[$];
    longint unsigned outs[$];
    longint unsigned ins[$];
    longint unsigned eighth;
    longint since = cycle;
    longint returns[$];
    longint hit[4];
    int open_at[4];
    int eighth_walk;
    string what[4] = '{"requester hit with seven walks busy", "responder hit with seven walks busy",
                       "responder hit with eight walks busy", "requester hit behind a join"};
    int open_expected[4] = '{WALKS - 1, WALKS - 1, WALKS, WALKS};
    walks_setup(2 * WALK_LATENCY);

    $display("[%0d] seven misses at the completer request lane and response lane", cycle);
    since = cycle;
    walks_open_cold(4, 3, 0, puts, outs, ins);

    $display("[%0d] hit at the requester with seven walks busy", cycle);
    xput(0, 1, 1, 2, walk_warm_src[0] + 64, get_slice(1, walk_far_dst, 64), 64);
    wait_frame_read(0, walk_warm_src[0], cycle, 300, hit[0], open_at[0]);

    $display("[%0d] hit at the responder with seven walks busy", cycle);
    xget(1, 0, 2, 4, walk_warm_get + 512, get_slice(1, walk_far_local, 64), 64);
    wait_frame_read(0, walk_warm_get, cycle, 300, hit[1], open_at[1]);

    $display("[%0d] eighth miss at the completer request lane", cycle);
    eighth = walk_page(0, 3, 0, 1);
    walk_put(1, 0, 2, 3, walk_far_src + 1024, eighth + 256, 64);
    wait_walks_open(0, WALKS, 300);

    $display("[%0d] hit at the responder with eight walks busy", cycle);
    xget(1, 0, 2, 4, walk_warm_get + 1024, get_slice(1, walk_far_local, 64), 64);
    wait_frame_read(0, walk_warm_get, cycle, 300, hit[2], open_at[2]);

    // A miss that joins a busy walk holds nothing behind it
    begin
      longint tails = walk_ingress_tails[0];
      $display("[%0d] miss on a page with a walk in flight, then a hit at the requester", cycle);
      walk_put(1, 0, 2, 3, walk_far_src + 1536, puts[0] + 1024, 64);
      wait_ingress(0, tails, 1);
    end
    xput(0, 1, 1, 2, walk_warm_src[1] + 64, get_slice(1, walk_far_dst, 64), 64);
    wait_frame_read(0, walk_warm_src[1], cycle, 300, hit[3], open_at[3]);
    wait_done(100000);

    walk_dump(since);
    walk_returns(0, since, cycle, returns);
    if (returns.size() != WALKS) begin
      tb_error($sformatf("%0d table reads, expected %0d", returns.size(), WALKS));
      return;
    end
    $display("[%0d] first walk returned at cycle %0d", cycle, returns[0]);
    foreach (hit[k]) expect_free_hit(what[k], hit[k], open_at[k], open_expected[k], returns[0]);
    eighth_walk = walk_of(0, eighth, since);
    if (eighth_walk < 0 || walk_reads[0][eighth_walk].ar_cycle >= returns[0])
      tb_error("the eighth miss did not take the free walk before the others returned");
    puts.push_back(eighth);
    expect_walks(puts, 1, since, "completer");
    expect_walks(outs, 1, since, "response lane");
    slow_walks(0, 0);
    xlat_scoreboard();
  endtask

  // Invalidation of one kind while eight walks are busy
  task automatic inval_round(int kind, bit hold);
    longint unsigned puts[$];
    longint unsigned outs[$];
    longint unsigned ins[$];
    longint unsigned changed[$];
    longint unsigned kept[$];
    longint unsigned old_frames[$];
    longint unsigned ninth;
    longint since = cycle;
    longint command_start;
    longint done_cycle;
    longint after;
    logic [31:0] status;
    logic [31:0] unused;
    logic [1:0] resp;
    int polls = 0;
    int walked_again = 0;
    $display("[%0d] invalidation kind %0d%s with eight walks busy", cycle, kind,
             hold ? " and a ninth miss waiting" : "");
    walks_open_cold(5, 3, 0, puts, outs, ins);
    if (hold) begin
      longint tails = walk_ingress_tails[0];
      ninth = walk_page(0, 3, 0, 1);
      walk_put(1, 0, 2, 3, walk_far_src + 512, ninth + 1024, 64);
      wait_ingress(0, tails, 1);
    end

    // Change the entries the command removes, then write it
    case (kind)
      CW_INV_PAGE: changed.push_back(puts[0]);
      CW_INV_CTX: changed = outs;
      default: begin
        changed.push_back(puts[1]);
        changed.push_back(outs[1]);
      end
    endcase
    foreach (changed[i]) old_frames.push_back(remap(0, changed[i], 0));
    foreach (puts[i]) if (!listed(puts[i], changed)) kept.push_back(puts[i]);
    foreach (outs[i]) if (!listed(outs[i], changed)) kept.push_back(outs[i]);
    command_start = cycle;
    reg_write(0, reg_offset("CW_REG_INV_PAGE_LO"), 32'(puts[0] >> 12));
    reg_write(0, reg_offset("CW_REG_INV_PAGE_HI"), 32'(puts[0] >> 44));
    reg_write(0, reg_offset("CW_REG_INV_CMD"), kind | (5 << INV_CTX_SHIFT));

    // A second command while this one waits for the walks is refused
    reg_try(0, 1, reg_offset("CW_REG_INV_CMD"), CW_INV_ALL, CW_AXI_RESP_SLVERR, unused, resp);
    if (resp != CW_AXI_RESP_SLVERR)
      tb_error($sformatf("second INV_CMD with the walks busy answered %0d, expected SLVERR", resp));
    reg_expect(0, "CW_REG_INV_STATUS", 32'h1, 32'h3);
    reg_expect(0, "CW_REG_STATUS", 32'h2, 32'h2);
    do begin
      reg_read(0, reg_offset("CW_REG_INV_STATUS"), status);
      polls++;
    end while (!status[1] && polls < 5000);
    done_cycle = cycle;
    if (!status[1]) tb_error($sformatf("invalidation kind %0d never completed", kind));
    if (status[0]) tb_error($sformatf("INV_STATUS %h busy together with done", status));
    $display("[%0d] invalidation kind %0d done after %0d polls, %0d cycles after the command",
             cycle, kind, polls, done_cycle - command_start);
    reg_write(0, reg_offset("CW_REG_INV_STATUS"), 32'h2);
    foreach (old_frames[i])
      model.xlat.retire_frame(0, old_frames[i] << 12, done_cycle,
                              $sformatf("invalidation kind %0d with eight walks busy", kind));

    // Lookups charged before the command include every walk's waiting operation
    foreach (walk_reads[0][i])
      if (walk_reads[0][i].ar_cycle >= since && walk_reads[0][i].ar_cycle < command_start &&
          (walk_reads[0][i].r_cycle < 0 || walk_reads[0][i].r_cycle >= done_cycle))
        tb_error($sformatf("invalidation done at cycle %0d before the walk of %h returned (%0d)",
                           done_cycle, walk_reads[0][i].addr, walk_reads[0][i].r_cycle));
    if (hold) begin
      int w = walk_of(0, ninth, since);
      if (w < 0 || walk_reads[0][w].r_cycle < 0 || walk_reads[0][w].r_cycle >= done_cycle)
        tb_error($sformatf("invalidation done at cycle %0d before the held miss's walk returned",
                           done_cycle));
    end
    wait_done(100000);
    foreach (old_frames[i]) reuse_frame(0, old_frames[i]);

    // Use every page again. The changed ones must walk and use their new frames
    after = cycle;
    foreach (puts[i]) walk_put(1, 0, 2, 3, walk_far_src + 64 * i, puts[i] + 2048, 64);
    foreach (outs[i]) xget(0, 1, 5, 4, walk_far_get + 64 * i, outs[i] + 3072, 64);
    wait_done(100000);
    expect_walks(changed, 1, after, $sformatf("invalidation kind %0d changed", kind));
    foreach (kept[i]) begin
      int count = walks_for(0, kept[i], after);
      if (count > 1)
        tb_error($sformatf("page %h walked %0d times after the invalidation", kept[i], count));
      walked_again += count;
    end
    $display("[%0d] %0d changed pages walked again, %0d of %0d other pages whose walks were in flight",
             cycle, changed.size(), walked_again, kept.size());
  endtask

  // Each kind of invalidation while eight walks are busy
  task automatic test_walks_full_inval();
    walks_setup(WALK_LATENCY);
    inval_round(CW_INV_PAGE, 0);
    inval_round(CW_INV_CTX, 1);
    inval_round(CW_INV_ALL, 1);
    slow_walks(0, 0);
    xlat_scoreboard();
  endtask

  // Faults on several of eight walks at once at every client
  task automatic test_walks_full_faults();
    longint unsigned bad_owner;
    longint unsigned read_only;
    longint unsigned unreadable;
    longint unsigned unreadable_local;
    longint unsigned no_source;
    longint unsigned beyond;
    longint unsigned invalid[2];
    longint unsigned broken[2];
    longint unsigned good[2];
    longint unsigned missed[$];
    longint unsigned refetched[$];
    longint unsigned filled[$];
    longint unsigned err_addr[$];
    int err_ctx[$];
    int err_cmd[$];
    longint since;
    longint retry;
    longint tails;
    longint replies;
    logic [31:0] info;
    logic [31:0] peer;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    walks_setup(WALK_LATENCY);
    for (int n = 0; n < NODES; n++) clear_counters(n);

    // Pages whose walks fault: not valid, a read error on the table beat, a wrong owner or a
    // missing permission
    invalid[0] = walk_page(0, 3, 0, 1, 0);
    invalid[1] = walk_page(0, 5, 0, 1, 0);
    for (int k = 0; k < 2; k++) begin
      longint unsigned beat;
      broken[k] = walk_page(0, k == 0 ? 3 : 5, 0, 1);
      beat = walk_beat(broken[k]);
      for (int p = 0; p < 4; p++) model.xlat.walk_fails[0][(broken[k] >> 12) + p] = 1;
      read_error_range(0, beat, beat + 32);
    end
    bad_owner = walk_page(0, 6, 0, 1);
    read_only = walk_page(0, 3, 1, 0);
    unreadable = walk_page(0, 4, 0, 1);
    no_source = walk_page(0, 1, 0, 1);
    good[0] = walk_page(0, 3, 0, 1);
    good[1] = walk_page(0, 5, 0, 1);
    beyond = (XLAT_PAGE0 + XLAT_PAGES + 16) << 12;
    unreadable_local = get_slice(1, walk_far_local, 64);
    since = cycle;

    // Eight walks: one for the responder, five for the completer request lane's puts and two for
    // the response lane's gets. The responder's get goes first, because a get behind the puts waits
    // in the request VC until their walks return.
    $display("[%0d] eight misses, six of them faulting", cycle);
    xget(1, 0, 2, 4, unreadable + 256, unreadable_local, 64);
    walk_put(1, 0, 2, 3, walk_far_src, invalid[0] + 64, 64);
    walk_put(1, 0, 2, 3, walk_far_src, broken[0] + 64, 64);
    walk_put(1, 0, 2, 3, walk_far_src, bad_owner + 64, 64);
    walk_put(1, 0, 2, 3, walk_far_src, read_only + 64, 64);
    walk_put(1, 0, 2, 3, walk_far_src, good[0] + 64, 64);
    xget(0, 1, 5, 4, walk_far_get, invalid[1] + 128, 64);
    xget(0, 1, 5, 4, walk_far_get, broken[1] + 128, 64);
    wait_walks_open(0, WALKS);

    // Joins on two faulting walks
    $display("[%0d] joins on two faulting walks", cycle);
    tails = walk_ingress_tails[0];
    replies = walk_ingress_replies[0];
    walk_put(1, 0, 2, 3, walk_far_src + 64, invalid[0] + 1024, 64);
    xget(0, 1, 5, 4, walk_far_get + 64, broken[1] + 1024, 64);
    wait_ingress(0, tails, 1, replies, 1);

    // A requester miss with no free walk, a page past TT_SIZE and a good get behind them
    $display("[%0d] a requester fault, a page past the table and a good get", cycle);
    walk_put(0, 1, 1, 2, no_source + 32, get_slice(1, walk_far_dst, 64), 64);
    walk_put(1, 0, 2, 3, walk_far_src + 128, beyond + 64, 64);
    xget(0, 1, 5, 4, walk_far_get + 128, good[1] + 128, 64);
    wait_done(100000);

    // Counters and first errors from the specification
    $display("[%0d] check the error counters and captures", cycle);
    reg_expect(0, "CW_REG_CNT_NACK_TX", 7);
    reg_expect(0, "CW_REG_CNT_LOCAL_ERR", 4);
    reg_expect(0, "CW_REG_CNT_NACK_RX", 0);
    reg_expect(0, "CW_REG_CNT_ACK_RX", 0);
    reg_expect(1, "CW_REG_CNT_NACK_RX", 7);
    reg_expect(1, "CW_REG_CNT_ACK_RX", 1);
    reg_expect(1, "CW_REG_CNT_LOCAL_ERR", 0);
    reg_expect(1, "CW_REG_CNT_NACK_TX", 0);
    for (int n = 0; n < NODES; n++) begin
      bit matched = 0;
      err_addr.delete();
      err_ctx.delete();
      err_cmd.delete();

      // Node 0: its requester's source fault and its response lane's faults
      if (n == 0) begin
        err_addr.push_back(no_source + 32);
        err_addr.push_back(invalid[1] + 128);
        err_addr.push_back(broken[1] + 128);
        err_addr.push_back(broken[1] + 1024);
        err_ctx = '{1, 5, 5, 5};
        err_cmd = '{CW_CMD_PUT, CW_CMD_GET, CW_CMD_GET, CW_CMD_GET};
      end else begin
        // Node 1: the NACKs of its puts and of its get
        err_addr.push_back(invalid[0] + 64);
        err_addr.push_back(broken[0] + 64);
        err_addr.push_back(bad_owner + 64);
        err_addr.push_back(read_only + 64);
        err_addr.push_back(invalid[0] + 1024);
        err_addr.push_back(beyond + 64);
        err_addr.push_back(unreadable_local);
        err_ctx = '{2, 2, 2, 2, 2, 2, 2};
        err_cmd = '{CW_CMD_PUT, CW_CMD_PUT, CW_CMD_PUT, CW_CMD_PUT, CW_CMD_PUT, CW_CMD_PUT,
                    CW_CMD_GET};
      end
      reg_read(n, reg_offset("CW_REG_ERR_INFO"), info);
      reg_read(n, reg_offset("CW_REG_ERR_NODE"), peer);
      reg_read(n, reg_offset("CW_REG_ERR_ADDR_LO"), addr_lo);
      reg_read(n, reg_offset("CW_REG_ERR_ADDR_HI"), addr_hi);
      $display("[%0d] node %0d ERR_INFO %h ERR_NODE %h ERR_ADDR %h", cycle, n, info, peer,
               {addr_hi[15:0], addr_lo});
      foreach (err_addr[i])
        if (info[31] && info[3:0] == CW_ERR_XLAT_FAULT && info[15] == (n == 1) &&
            info[11:4] == err_ctx[i] && info[14:12] == err_cmd[i] &&
            peer[11:0] == model.node_numbers[1 - n] &&
            {addr_hi[15:0], addr_lo} == err_addr[i][47:0])
          matched = 1;
      if (!matched)
        tb_error($sformatf("node %0d first error capture %h %h %h is none of the %0d faults", n,
                           info, peer, {addr_hi[15:0], addr_lo}, err_addr.size()));
    end

    // One table read per missing page, none for the joins or the page past the table
    missed = '{invalid[0], invalid[1], broken[0], broken[1], bad_owner, read_only, unreadable,
               no_source, good[0], good[1]};
    expect_walks(missed, 1, since, "faulting round");
    if (walks_since(0, since) != missed.size())
      tb_error($sformatf("%0d table reads for %0d missing pages", walks_since(0, since),
                         missed.size()));

    // Entries that are not valid and beats read with an error are never filled, so the same
    // commands walk again. Valid entries that refused the access are held and hit.
    slow_walks(0, 0);
    retry = cycle;
    $display("[%0d] the faulting commands again", cycle);
    walk_put(1, 0, 2, 3, walk_far_src + 192, invalid[0] + 2048, 64);
    walk_put(1, 0, 2, 3, walk_far_src + 192, broken[0] + 2048, 64);
    walk_put(1, 0, 2, 3, walk_far_src + 192, bad_owner + 2048, 64);
    walk_put(1, 0, 2, 3, walk_far_src + 192, read_only + 2048, 64);
    xget(0, 1, 5, 4, walk_far_get + 192, invalid[1] + 2048, 64);
    xget(0, 1, 5, 4, walk_far_get + 192, broken[1] + 2048, 64);
    xget(1, 0, 2, 4, unreadable + 2048, get_slice(1, walk_far_local, 64), 64);
    walk_put(0, 1, 1, 2, no_source + 2048, get_slice(1, walk_far_dst, 64), 64);
    wait_done(100000);
    refetched = '{invalid[0], invalid[1], broken[0], broken[1]};
    filled = '{bad_owner, read_only, unreadable, no_source};
    expect_walks(refetched, 1, retry, "not filled");
    expect_walks(filled, 0, retry, "filled");

    // Software makes the invalid entries valid without an invalidation
    retry = cycle;
    $display("[%0d] the entries made valid, and the commands again", cycle);
    model.xlat.map(0, invalid[0] >> 12, 3, model.xlat.frame_of(0, invalid[0] >> 12), 0, 1, 1);
    model.xlat.map(0, invalid[1] >> 12, 5, model.xlat.frame_of(0, invalid[1] >> 12), 0, 1, 1);
    walk_put(1, 0, 2, 3, walk_far_src + 256, invalid[0] + 3072, 64);
    xget(0, 1, 5, 4, walk_far_get + 256, invalid[1] + 3072, 64);
    wait_done(100000);
    refetched = '{invalid[0], invalid[1]};
    expect_walks(refetched, 1, retry, "made valid");
    xlat_scoreboard();
  endtask

  `CW_TB_TEST("walks_full_stall", test_walks_full_stall())
  `CW_TB_TEST("walks_seven_busy", test_walks_seven_busy())
  `CW_TB_TEST("walks_full_inval", test_walks_full_inval())
  `CW_TB_TEST("walks_full_faults", test_walks_full_faults())
