// Partner credit tests

  // Withhold one VC's credits of a node and queue more flits on it than the partner gives. Exactly
  // the partner's count must leave, because the egress counter starts at that count and a waiting
  // packet is sent within 64 cycles while its VC holds a credit.
  task automatic credits_used(int node, int vc);
    int peer = 1 - node;
    int limit = u_switch.partner_depth(vc);
    int owed;
    longint start = cycle;
    $display("[%0d] node %0d VC %0d credits withheld, %0d flits allowed", cycle, node, vc, limit);
    u_switch.credit_stop[node][vc] = 1;

    // Queue 4 KB puts for the request VC, or 4 KB gets from the peer for the response VC
    if (vc == CW_VC_REQ)
      for (int i = 0; i < limit / 65 + 2; i++)
        put(node, peer, 1, 1, src_page(16 * node + i), dst_page(peer), 4096);
    else
      for (int i = 0; i < limit / 80 + 2; i++)
        get(peer, node, 2, 2, src_page(16 * node + 8 + i), dst_page(peer), 4096);

    // Wait for the egress to use its credits, then for any flit beyond them
    while (u_switch.credit_owed[node][vc] < limit && cycle - start < 20000) tick(16);
    tick(1000);
    owed = u_switch.credit_owed[node][vc];
    $display("[%0d] node %0d VC %0d sent %0d flits on %0d credits", cycle, node, vc, owed, limit);
    if (owed != limit)
      tb_error($sformatf("node %0d VC %0d sent %0d flits with credits withheld, expected %0d", node,
                         vc, owed, limit));

    // Return the credits and let the traffic finish
    u_switch.credit_stop[node][vc] = 0;
    wait_done();
  endtask

  task automatic test_partner_credits();
    mem_timing(4, 20, 2, 10, 0);
    for (int node = 0; node < NODES; node++)
      for (int vc = 0; vc < 2; vc++) credits_used(node, vc);
  endtask

  `CW_TB_TEST("partner_credits", test_partner_credits())
