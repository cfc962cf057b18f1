// Translation unit cases

// Warm pages, then hits from one client and from all four
task automatic case_hit_latency();
  page_t pages[4];
  longint reads_before;
  longint accepted_before;
  configure_memory(20, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);

  // Fill four pages, the first two in one set
  pages[0] = good_page(17);
  pages[1] = good_page(17);
  pages[2] = good_page(200);
  pages[3] = good_page(-1);
  foreach (pages[i]) lookup_owner(0, pages[i]);
  wait_results();
  reads_before = reads_accepted;

  // Single lookups on an idle unit
  for (int i = 0; i < 16; i++) begin
    lookup_owner(i % Clients, pages[i%4], -1, 1);
    wait_results();
  end
  $display("[%0d] single hits: latency %0d to %0d cycles", cycle_count, hit_latency_min,
           hit_latency_max);

  // Back to back from one client
  for (int i = 0; i < 64; i++) lookup_owner(1, pages[$urandom%4], -1, 1);
  wait_results();

  // Every client at once, one lookup per cycle in total
  first_accept_mark = -1;
  accepted_before   = lookups_accepted;
  for (int c = 0; c < Clients; c++)
    for (int i = 0; i < 64; i++) lookup_owner(c, pages[$urandom%4], -1, 1);
  wait_results();
  $display(
      "[%0d] four clients: %0d hits accepted in %0d cycles, %.3f per cycle", cycle_count,
      lookups_accepted - accepted_before, last_accept_cycle - first_accept_mark + 1,
      real'(lookups_accepted - accepted_before) / real'(last_accept_cycle - first_accept_mark + 1));
  if (real'(lookups_accepted - accepted_before) < 0.95 * real'(last_accept_cycle - first_accept_mark + 1))
    report_error("four clients with warm pages were not accepted at one lookup per cycle");
  if (reads_accepted != reads_before)
    report_error($sformatf("%0d walk reads during hits on a warm TLB", reads_accepted - reads_before
                 ));

  // Fill all four ways of every set after a reset, then look every page up again
  reset_unit(4);
  begin
    page_t all_pages[$];
    for (int way = 0; way < CW_TLB_WAYS; way++)
    for (int set = 0; set < CW_TLB_SETS; set++) all_pages.push_back(good_page(set));
    foreach (all_pages[i]) lookup_owner(i % Clients, all_pages[i]);
    wait_results();
    reads_before = reads_accepted;
    foreach (all_pages[i]) lookup_owner((i + 1) % Clients, all_pages[i]);
    wait_results();
    if (reads_accepted != reads_before)
      report_error($sformatf(
                   "%0d walk reads when %0d filled pages were looked up again",
                   reads_accepted - reads_before,
                   all_pages.size()
                   ));
    $display("[%0d] %0d pages filled, four in every set, then looked up again with %0d walk reads",
             cycle_count, all_pages.size(), reads_accepted - reads_before);
  end
endtask

// Lookups of one missing page share its walk
task automatic case_joins();
  page_t  page;
  entry_t e;
  longint start;
  configure_memory(80, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 10);

  // Spaced lookups from every client with different rights
  page = fresh_page(-1);
  e = good_entry(model.owners[0]);
  e[CW_TTE_WRITE_BIT] = 1'b0;
  model.preset(page, e);
  start = cycle_count + 2;
  lookup(0, page, model.owners[0], 1, 0, -1, 0, start);
  lookup(1, page, model.owners[0], 0, 1, -1, 0, start + 4);
  lookup(2, page, model.owners[1], 1, 0, -1, 0, start + 8);
  lookup(3, page, model.owners[0], 1, 1, -1, 0, start + 12);
  lookup(0, page, model.owners[0], 1, 0, -1, 0, start + 16);
  wait_results();
  expect_reads(page, 1, "spaced joins");

  // Every client in the same cycle
  page  = good_page(-1);
  start = cycle_count + 2;
  for (int c = 0; c < Clients; c++) lookup(c, page, model.owners[c%2], 1, 0, -1, 0, start);
  lookup(0, page, model.owners[0], 0, 1, -1, 0, start);
  wait_results();
  expect_reads(page, 1, "back-to-back joins");

  // One client, back to back
  page = good_page(-1);
  for (int i = 0; i < 6; i++) lookup_owner(2, page);
  wait_results();
  expect_reads(page, 1, "one client joins");

  // Joins on several walks at once
  begin
    page_t pages[4];
    foreach (pages[i]) pages[i] = good_page(-1);
    for (int i = 0; i < 24; i++) lookup_owner(i % Clients, pages[(i/3)%4]);
    wait_results();
    foreach (pages[i]) expect_reads(pages[i], 1, "interleaved joins");
  end
endtask

// Hits for other clients while walks are outstanding
task automatic case_hit_under_miss();
  page_t warm;
  page_t cold[$];
  longint earlier;
  int hits;
  configure_memory(20, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  warm = good_page(-1);
  lookup_owner(1, warm);
  wait_results();

  // One walk outstanding
  configure_memory(120, 0, 100, 0, 0);
  cold.push_back(good_page(-1));
  lookup_owner(0, cold[0]);
  do @(posedge clk); while (reads_outstanding == 0);
  earlier = results_delivered;
  for (int i = 0; i < 40; i++) lookup_owner(1, warm, -1, 1);
  do @(posedge clk); while (outstanding[1].size() != 0 || lookup_queue[1].size() != 0);
  hits = int'(results_delivered - earlier);
  if (outstanding[0].size() == 0)
    report_error("hits did not finish while the walk was outstanding");
  $display(
      "[%0d] hit under miss: %0d hits answered in %0d to %0d cycles with a walk of 120 cycles outstanding",
      cycle_count, hits, hit_latency_min, hit_latency_max);
  wait_results();

  // Eight walks outstanding
  for (int i = 0; i < 8; i++) cold.push_back(good_page(-1));
  for (int i = 1; i <= 8; i++) lookup_owner(i % 2 == 0 ? 0 : 2, cold[i]);
  do @(posedge clk); while (reads_outstanding < 8 && cycle_count - last_progress < 200);
  earlier = results_delivered;
  for (int i = 0; i < 40; i++) lookup_owner(1, warm, -1, 1);
  for (int i = 0; i < 20; i++) lookup_owner(3, warm, -1, 1);
  do
    @(posedge clk);
  while (outstanding[1].size() != 0 || lookup_queue[1].size() != 0 || outstanding[3].size() != 0 ||
         lookup_queue[3].size() != 0);
  if (reads_outstanding != 8)
    report_error($sformatf(
                 "%0d walks outstanding when the hits finished, expected 8", reads_outstanding));
  $display("[%0d] hit under miss: %0d hits answered with %0d walks outstanding", cycle_count,
           results_delivered - earlier, reads_outstanding);
  wait_results();
endtask

// A client that takes no results must not hold up the others
task automatic case_client_stall();
  page_t warm[3];
  longint earlier;
  configure_memory(30, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  foreach (warm[i]) begin
    warm[i] = good_page(-1);
    lookup_owner(i + 1, warm[i]);
  end
  wait_results();

  // Stop client 0 with hits and misses queued behind its first result
  res_ready_percent[0] = 0;
  for (int i = 0; i < 24; i++) lookup_owner(0, i % 3 == 0 ? good_page(-1) : warm[i%3]);
  wait_cycles(200);
  earlier = results_delivered;
  for (int c = 1; c < Clients; c++)
    for (int i = 0; i < 100; i++) lookup_owner(c, warm[(c+i)%3], -1, 1);
  do
    @(posedge clk);
  while (!(outstanding[1].size() == 0 && lookup_queue[1].size() == 0 && !offering[1] &&
           outstanding[2].size() == 0 && lookup_queue[2].size() == 0 && !offering[2] &&
           outstanding[3].size() == 0 && lookup_queue[3].size() == 0 && !offering[3]));
  $display("[%0d] %0d hits for clients 1 to 3 answered while client 0 took no results",
           cycle_count, results_delivered - earlier);

  // Let client 0 drain
  res_ready_percent[0] = 100;
  wait_results();
endtask

// Sixteen misses at once keep eight walks in flight
task automatic case_eight_walks();
  configure_memory(150, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 8);
  reads_peak = 0;
  for (int i = 0; i < 16; i++) lookup_owner(i % Clients, good_page(-1));
  wait_results();
  if (reads_peak != CW_TLB_WALKS)
    report_error($sformatf("peak of %0d walks outstanding, expected %0d", reads_peak, CW_TLB_WALKS
                 ));
  $display("[%0d] 16 misses: peak %0d walks outstanding", cycle_count, reads_peak);

  // Join walks while every walk is in use
  begin
    page_t pages[CW_TLB_WALKS];
    foreach (pages[i]) begin
      pages[i] = good_page(-1);
      lookup_owner(0, pages[i]);
    end
    do
    @(posedge clk);
    while (reads_outstanding < CW_TLB_WALKS && cycle_count - last_progress < 200);
    for (int i = 0; i < 3 * CW_TLB_WALKS; i++) lookup_owner(1 + i % 3, pages[i%CW_TLB_WALKS]);
    wait_results();
    foreach (pages[i]) expect_reads(pages[i], 1, "joins with every walk in use");
  end

  // Throttled and reordered
  configure_memory(60, 80, 40, 20, 1);
  configure_clients(50, 10, 0, 30);
  for (int i = 0; i < 96; i++) lookup_owner(i % Clients, good_page(-1));
  wait_results();
endtask

// Every fault condition, the page limit and the entry's place in the beat
task automatic case_faults();
  page_t pages[$];
  longint earlier;
  configure_memory(15, 10, 80, 10, 1);
  configure_clients(80, 20, 0, 10);
  for (int kind = 0; kind < 24; kind++) begin
    page_t  page;
    entry_t e;
    page = fresh_page(-1);
    page[1:0] = 2'(kind);
    e = {$urandom, $urandom};
    e[CW_TTE_OWNER_LSB+:CW_CTX_W] = model.owners[kind%2];
    e[CW_TTE_VALID_BIT] = (kind % 8) != 0;
    e[CW_TTE_READ_BIT] = (kind % 3) != 1;
    e[CW_TTE_WRITE_BIT] = (kind % 5) < 3;
    model.preset(page, e);
    pages.push_back(page);
  end
  for (int pass = 0; pass < 2; pass++)
    foreach (pages[i])
      for (int rights = 1; rights < 4; rights++)
        for (int c = 0; c < 2; c++)
          lookup((i + rights + c) % Clients, pages[i], model.owners[c], rights[0], rights[1]);
  wait_results();

  // Pages at and above the limit fault without a read
  earlier = reads_accepted;
  pages.delete();
  pages.push_back(page_t'(model.size));
  pages.push_back(page_t'(model.size) + 1);
  pages.push_back(page_t'(model.size) + 4096);
  pages.push_back(36'h1_0000_0003);
  pages.push_back({CW_PAGE_NUM_W{1'b1}});
  foreach (pages[i]) model.preset(pages[i], good_entry(model.owners[0]));
  foreach (pages[i]) for (int c = 0; c < Clients; c++) lookup_owner(c, pages[i]);
  wait_results();
  if (reads_accepted != earlier)
    report_error($sformatf("%0d walk reads for pages at or above TT_SIZE", reads_accepted - earlier
                 ));

  // The last page below the limit translates
  model.preset(page_t'(model.size) - 1, good_entry(model.owners[0]));
  lookup_owner(0, page_t'(model.size) - 1);
  wait_results();
  if (last_result[0].fault) report_error("last page below TT_SIZE faulted");
endtask

// Walk read errors fault every waiting lookup and are not kept
task automatic case_read_errors();
  page_t bad [$];
  page_t good[$];
  configure_memory(20, 30, 90, 10, 1);
  configure_clients(90, 10, 0, 20);
  for (int i = 0; i < 8; i++) begin
    bad.push_back(good_page(-1));
    model.mark_bad(bad[i]);
    good.push_back(good_page(-1));
  end
  for (int round = 0; round < 3; round++)
    for (int i = 0; i < 8; i++) begin
      lookup_owner($urandom % Clients, bad[i]);
      lookup_owner($urandom % Clients, good[i]);
      lookup_owner($urandom % Clients, bad[i]);
    end
  wait_results();
  foreach (bad[i])
    if (reads_of(bad[i]) == 0) report_error($sformatf("no walk read for page 0x%09h", bad[i]));

  // The same pages translate once the table reads cleanly
  foreach (bad[i]) model.clear_bad(bad[i]);
  foreach (bad[i]) lookup_owner(i % Clients, bad[i]);
  wait_results();
  $display("[%0d] %0d read errors returned", cycle_count, read_errors_returned);
endtask

// A long-held translation keeps every kind of invalidation busy
task automatic case_inv_hold();
  configure_memory(20, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  for (int kind = 0; kind < 4; kind++) begin
    page_t  page;
    page_t  other;
    longint released;
    page  = good_page(-1);
    other = good_page(-1);
    lookup_owner(0, page);
    wait_results();

    // Hold the translation, or an unrelated fault, for 1,500 cycles
    if (kind < 3) lookup_owner(0, page, 1500);
    else lookup(0, other, model.owners[1], 1, 0, 1500);
    wait_results();
    move_frame(page);
    invalidate(kind < 3 ? CW_INV_KIND_W'(kind) : CW_INV_PAGE, owner(page), page);
    do @(posedge clk); while (held[0].size() != 0);
    released = cycle_count;
    do @(posedge clk); while (inv_running);
    $display("[%0d] kind %0d: translation released at %0d, inv_done %0d cycles later", cycle_count,
             kind, released, done_cycle - released);
    if (done_cycle - released > 600)
      report_error($sformatf("inv_done %0d cycles after the last release", done_cycle - released));
    lookup_owner(1, page);
    wait_results();
    expect_frame(1, page, "after invalidation");
  end
endtask

// A lookup after a page invalidation must not join the walk it made stale
task automatic case_join_stale_walk();
  configure_memory(60, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  for (int kind = 0; kind < 3; kind++) begin
    page_t  page;
    longint reads_before;
    page = good_page(-1);
    reads_before = reads_accepted;
    lookup_owner(0, page);
    do @(posedge clk); while (reads_accepted == reads_before);
    move_frame(page);
    invalidate(CW_INV_KIND_W'(kind), owner(page), page);
    do @(posedge clk); while (!inv_running);
    wait_cycles(3);
    if (reads_outstanding == 0) report_error("walk returned before the second lookup");
    lookup_owner(1, page, 300);
    wait_results();
    expect_frame(1, page, "lookup after the invalidation");
    expect_reads(page, 2, "stale walk");
    wait_inv_idle();
    lookup_owner(2, page);
    wait_results();
    expect_frame(2, page, "lookup after inv_done");
  end
endtask

// The second lookup meets the walk in each cycle around its return
task automatic case_join_returning_walk();
  int latency;
  latency = 30;
  configure_memory(latency, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  for (int same = 0; same < 2; same++)
    for (int gap = 0; gap <= latency + 10; gap++) begin
      page_t  page;
      longint start;
      page  = good_page(-1);
      start = cycle_count + 2;
      lookup_owner(0, page, -1, 0, start);
      lookup_owner(same != 0 ? 0 : 1, page, -1, 0, start + longint'(gap));
      wait_results();
      if (reads_of(page) > 2 || (gap + 8 < latency && reads_of(page) != 1))
        report_error($sformatf("second lookup %0d cycles later: %0d walk reads", gap, reads_of(page)
                     ));
    end
endtask

// Keep hitting pages in sets that a sweep reaches late
task automatic case_sweep_lookup_ahead();
  configure_memory(20, 0, 100, 0, 0);
  configure_clients(100, 0, 5, 60);
  for (int kind = int'(CW_INV_CTX); kind <= int'(CW_INV_ALL); kind++)
    for (int round = 0; round < 2; round++) begin
      page_t  late;
      page_t  middle;
      longint stop;
      late   = good_page(CW_TLB_SETS - 1 - round);
      middle = good_page(CW_TLB_SETS / 2);
      lookup_owner(0, late);
      lookup_owner(1, middle);
      wait_results();
      move_frame(late);
      move_frame(middle);
      invalidate(CW_INV_KIND_W'(kind), owner(late), late);
      stop = -1;
      while (stop < 0 || cycle_count < stop) begin
        @(posedge clk);
        if (stop < 0 && !inv_running && inv_requests.size() == 0) stop = cycle_count + 100;
        if (lookup_queue[0].size() == 0) lookup_owner(0, late);
        if (lookup_queue[1].size() == 0) lookup_owner(1, middle);
        if (lookup_queue[2].size() == 0 && chance(30)) lookup_owner(2, late);
      end
      wait_results();
      lookup_owner(3, late);
      wait_results();
      expect_frame(3, late, "after the sweep");
    end
endtask

// Move a page invalidation across the cycles around its walk's return
task automatic case_inval_fill_same_cycle();
  int latency;
  latency = 24;
  configure_memory(latency, 0, 100, 0, 0);
  configure_clients(100, 0, 0, 4);
  for (int kind = int'(CW_INV_PAGE); kind <= int'(CW_INV_ALL); kind += 2)
    for (int offset = -4; offset <= 4; offset++) begin
      page_t  page;
      longint reads_before;
      longint returned;
      page = good_page(-1);
      reads_before = reads_accepted;
      lookup_owner(0, page);
      do @(posedge clk); while (reads_accepted == reads_before);
      returned = last_read_accept_cycle + longint'(latency);
      move_frame(page);
      invalidate(CW_INV_KIND_W'(kind), owner(page), page, returned + longint'(offset));
      wait_inv_idle();
      if (running.command_cycle != returned + longint'(offset))
        report_error(
            $sformatf(
            "command sent at %0d, wanted %0d", running.command_cycle, returned + longint'(offset)));
      wait_results();
      lookup_owner(1, page);
      wait_results();
      expect_frame(1, page, $sformatf("command %0d cycles from the walk return", offset));
      expect_reads(page, 2, $sformatf("command %0d cycles from the walk return", offset));
    end
endtask

// Build a page pool with crowded sets, scattered pages and pages above the limit
task automatic build_pool(input int crowded_sets, input int scattered, input int bad_pages);
  int in_range_count;
  pool.delete();
  for (int s = 0; s < crowded_sets; s++) begin
    int set;
    set = int'(random_range(0, CW_TLB_SETS - 1));
    for (int i = 0; i < 6; i++) pool.push_back(fresh_page(set));
  end
  for (int i = 0; i < scattered; i++) pool.push_back(fresh_page(-1));
  in_range_count = pool.size();

  // Pages alone in their set are never evicted
  solo_page.delete();
  foreach (pool[i]) begin
    bit alone;
    alone = 1;
    foreach (pool[j]) begin
      if (j != i && pool[j][CW_TLB_SET_W-1:0] == pool[i][CW_TLB_SET_W-1:0]) alone = 0;
    end
    if (alone) solo_page[pool[i]] = 1;
  end
  pool.push_back(page_t'(model.size) + page_t'(random_range(0, 100)));
  pool.push_back(page_t'({$urandom, $urandom}) | 36'h1_0000_0000);
  for (int i = 0; i < bad_pages; i++) model.mark_bad(pool[$urandom%in_range_count]);
endtask

task automatic random_lookup(input int client);
  page_t page;
  ctx_t ctx;
  int rights;
  page = pool[$urandom%pool.size()];
  ctx = chance(85) ? owner(page) : model.owners[$urandom%4];
  rights = int'(random_range(1, 3));
  lookup(client, page, ctx, rights[0], rights[1]);
endtask

// Keep every client's queue topped up until the count is used
task automatic random_traffic(input int count);
  int issued;
  issued = 0;
  while (traffic_on && issued < count) begin
    @(posedge clk);
    for (int c = 0; c < Clients; c++) begin
      if (lookup_queue[c].size() < 2 && issued < count) begin
        random_lookup(c);
        issued++;
      end
    end
  end
endtask

// Change table entries now and then, each change followed by an invalidation that covers it
task automatic random_software(input int low_gap, input int high_gap);
  while (software_on) begin
    page_t changed[$];
    bit same_owner;
    ctx_t old_owner;
    int count;
    wait_cycles(int'(random_range(low_gap, high_gap)));
    if (!software_on) break;
    count = int'(random_range(1, 3));
    same_owner = 1;
    for (int i = 0; i < count; i++) begin
      page_t  page;
      entry_t e;
      page = pool[$urandom%(pool.size()-2)];
      e = model.entry(page);
      if (i == 0) old_owner = e[CW_TTE_OWNER_LSB+:CW_CTX_W];
      if (!e[CW_TTE_VALID_BIT] || e[CW_TTE_OWNER_LSB+:CW_CTX_W] != old_owner) same_owner = 0;
      if (chance(70)) begin
        e[CW_TTE_FRAME_LSB+:CW_FRAME_W] = frame_t'({$urandom, $urandom});
        if (chance(20)) e[CW_TTE_READ_BIT] = chance(90);
        if (chance(20)) e[CW_TTE_WRITE_BIT] = chance(85);
        if (chance(10)) e[CW_TTE_VALID_BIT] = chance(85);
      end else e = model.random_entry();
      model.write(page, e);
      changed.push_back(page);
    end
    if (count == 1 && chance(60)) invalidate(CW_INV_PAGE, old_owner, changed[0]);
    else if (same_owner && chance(70)) invalidate(CW_INV_CTX, old_owner, changed[0]);
    else invalidate(CW_INV_ALL, ctx_t'($urandom), changed[0]);
    wait_inv_idle();
  end
endtask

task automatic configure_random();
  configure_memory(int'(random_range(2, 100)), chance(50) ? 0 : int'(random_range(1, 120)), chance(
                   30) ? 100 : int'(random_range(20, 100)), chance(50) ? 0 : int'(random_range(1, 40
                   )), chance(80));
  for (int c = 0; c < Clients; c++) begin
    res_ready_percent[c] = chance(25) ? 100 : int'(random_range(20, 100));
    lookup_gap_percent[c] = chance(40) ? 0 : int'(random_range(1, 70));
    hold_min[c] = int'(random_range(0, 10));
    hold_max[c] = hold_min[c] + int'(random_range(0, 80));
  end
  $display("[%0d] memory latency %0d+%0d, AR ready %0d%%, R gaps %0d%%, reorder %0d", cycle_count,
           mem_latency, mem_jitter, mem_ready_percent, mem_gap_percent, mem_reorder);
  for (int c = 0; c < Clients; c++)
    $display(
        "[%0d] client %0d: result ready %0d%%, lookup gaps %0d%%, hold %0d to %0d",
        cycle_count,
        c,
        res_ready_percent[c],
        lookup_gap_percent[c],
        hold_min[c],
        hold_max[c]
    );
endtask

task automatic case_random(input int count, input int bad_pages, input bit dense);
  if (dense) build_pool(2, 3, bad_pages);
  else build_pool(6, 8, bad_pages);
  for (int phase = 0; phase < 3; phase++) begin
    configure_random();
    traffic_on  = 1;
    software_on = 1;
    fork
      random_traffic(count);
      random_software(dense ? 10 : 50, dense ? 100 : 600);
    join_any
    software_on = 0;
    wait fork;
    wait_quiet();
    $display(
        "[%0d] phase %0d done: %0d results, %0d walk reads, %0d invalidations, %0d lookups of resident pages",
        cycle_count, phase, results_delivered, reads_accepted, inv_completed, resident_lookups);
  end
endtask

// Reset with walks, results and an invalidation in flight, then look up at once
task automatic case_reset_traffic();
  longint first_cycle_min;
  longint first_cycle_max;
  first_cycle_min = 1000000;
  first_cycle_max = 0;
  build_pool(6, 8, 2);
  for (int round = 0; round < 8; round++) begin
    longint limit;
    longint released;
    configure_random();
    mem_latency = int'(random_range(30, 90));
    traffic_on  = 1;
    software_on = 1;
    fork
      random_traffic(1000000);
      random_software(20, 200);
    join_none
    wait_cycles(int'(random_range(200, 1500)));
    limit = cycle_count + 3000;
    while (!(inv_running && reads_outstanding != 0) && cycle_count < limit) @(posedge clk);
    $display("[%0d] reset %0d with %0d walks outstanding, invalidation running %0d", cycle_count,
             round, reads_outstanding, inv_running);
    software_on = 0;
    traffic_on  = 0;
    rst_n <= 1'b0;
    inv_requests.delete();
    for (int c = 0; c < Clients; c++) lookup_queue[c].delete();
    wait_cycles(int'(random_range(2, 8)));
    model.forget();
    first_accept_mark = -1;

    // Queue one lookup per client so that each is offered in the first cycle out of reset
    for (int c = 0; c < Clients; c++) random_lookup(c);
    rst_n <= 1'b1;
    released = cycle_count + 1;
    @(posedge clk);
    if (inv_busy !== 1'b0) report_error("inv_busy high in the first cycle after reset");
    wait_results();
    if (first_accept_mark - released + 1 < first_cycle_min)
      first_cycle_min = first_accept_mark - released + 1;
    if (first_accept_mark - released + 1 > first_cycle_max)
      first_cycle_max = first_accept_mark - released + 1;
    wait fork;
    wait_quiet();
  end
  $display("[%0d] first lookup after each reset accepted in cycle %0d to %0d with rst_n high",
           cycle_count, first_cycle_min, first_cycle_max);
endtask

task automatic run_case(input string name);
  case (name)
    "hit_latency": case_hit_latency();
    "joins": case_joins();
    "hit_under_miss": case_hit_under_miss();
    "eight_walks": case_eight_walks();
    "client_stall": case_client_stall();
    "faults": case_faults();
    "read_errors": case_read_errors();
    "inv_hold": case_inv_hold();
    "tlb_join_stale_walk": case_join_stale_walk();
    "tlb_join_returning_walk": case_join_returning_walk();
    "tlb_sweep_lookup_ahead": case_sweep_lookup_ahead();
    "tlb_inval_fill_same_cycle": case_inval_fill_same_cycle();
    "reset_traffic": case_reset_traffic();
    "random": case_random(30000, 0, 0);
    "random_errors": case_random(12000, 3, 0);
    "random_dense": case_random(20000, 1, 1);
    default: report_error($sformatf("unknown test %s", name));
  endcase
endtask
