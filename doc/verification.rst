Verification plan
=================

The engine is verified at two levels. A two-node testbench runs two ``cw_rma`` instances joined by a
switch model, with a host memory model and drivers per node, and checks every result against one
transaction-level reference model. The requester, the translation unit and the notification engine,
the hardest units, also have testbenches of their own. Every unit carries a bound checker with concurrent assertions, and
every simulation runs with assertions on, random initial state (``+verilator+rand+reset+2``) and a
fixed seed. The tests and the reference model are written from doc/interface.rst and the top's
ports, never from the RTL.

Running
-------

``make test`` builds the requester, translation unit, notification engine and two-node testbenches
once each and runs every case listed in ``mk/unit.mk``, ``mk/tlb.mk``, ``mk/ntf.mk`` and
``dv/tests/cases/regression.txt``. Each prints one line, and the run ends with
``N passed, N failed``. A test listed in a ``known_issues.txt`` file still runs and is reported as a
known failure with its reason. Any other failure, a build failure, a crash or a time-out fails the target.

Two-node testbench
------------------

.. list-table::
   :header-rows: 1

   * - Model
     - What it does
   * - Switch (``cw_tb_switch``)
     - Routes on the destination node, loopback included. Per-VC credits toward each node and
       credit returns from it, random forwarding and credit delay, in order per VC. When a node is
       reset it ends the packet it was delivering from that node with an abort flit and discards
       what it was delivering to it.
   * - Host memory (``cw_tb_mem``)
     - Sparse memory on the AXI4 master port. Configurable read and write latency, out-of-order
       completion across IDs, interleaved R beats, random ready and valid gaps, read and write error
       ranges, a log of every write, and a log of the cycle of every access (AR, AW, last R, B) for
       the translation scoreboard. It is reset with its node.
   * - Doorbell driver (``cw_tb_db_drv``)
     - 16-byte stores with AW first, AW and W together, or W up to N cycles before AW, and raw
       stores that break the format.
   * - Register driver (``cw_tb_reg_drv``)
     - AXI4-Lite accesses. Every offset comes from ``include/cw_rma_regs.h`` through DPI-C, so a
       mismatch between the header and the RTL fails a test.
   * - Translation table (``cw_tb_xlat``)
     - The table of each node, written into host memory directly, the translation or fault of
       every access, and the invalidation scoreboard.
   * - Reference model (``cw_tb_model``)
     - Predicts every packet, reply, memory image, ring entry, MSI, counter and first-error capture
       from the accepted doorbells.

The scoreboard checks the invariants of the requirements. Every accepted command yields exactly one
completion or error notification, read from the ring entries that the engine writes into host
memory, and requester, responder and completer entries appear when enabled, in each lane's order,
with the right phase, and are dropped only for a full ring. Destination bytes equal source bytes,
and nothing is written that no command asked for. No notification is written before its data is
acknowledged: an entry's AW must come after the B of every data write of its operation and, for a
completer entry at the destination, of every older put from the same origin. No MSI comes before
the B of the entry that triggered it. Atomics are linearizable per 8-byte word: the old values
returned and the final value fit one serial order, with puts to the word free to fall anywhere in
it. No access uses a translation after its invalidation completes: once ``INV_STATUS`` reads done,
an access that starts, or ends, at an invalidated page's old frame fails the test. Completion is
taken as the cycle the done bit is first read back, polled with back-to-back reads, so an access
between the true completion and that read is not caught. The final memory images must match
exactly.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``put_sizes``
     - Puts of 1 to 4,096 bytes over every source and destination alignment modulo 32, up to the
       page end, loopback included.
   * - ``imm_put``
     - Immediate puts of 1 to 8 bytes at every offset of the word, with overwrites from one context.
   * - ``random_traffic``
     - Two-way traffic from 64 contexts with random gaps and delays on every channel.
   * - ``random_errors``
     - Random traffic with origin errors, disabled contexts, read errors and write errors.
   * - ``db_violations``
     - Every doorbell format and rights violation, the management bit on other commands, and the
       reserved command, each answered SLVERR with nothing queued. A put without bypass from a
       context with no table entry ends with ``XLAT_FAULT`` at the origin.
   * - ``origin_errors``
     - Bad length and page crossing at the origin.
   * - ``nack_errors``, ``nack_write``
     - Destination refusals and a write error, each answered by one NACK.
   * - ``read_error_first``, ``read_error_late``
     - A payload read error before the header leaves (origin error) and after it (abort flit,
       destination NACK, one outcome).
   * - ``queue_full``
     - 600 doorbells while the switch withholds credits: AWREADY stays low and nothing is dropped.
   * - ``reset_node0``, ``reset_node1``
     - Reset of one node while a 4 KB put is half delivered, then traffic again.
   * - ``reset_busy0``, ``reset_busy1``
     - Reset of one node while doorbells are still arriving.
   * - ``first_cycle``
     - An access on the doorbell, register and network ingress ports in the first cycle after
       reset.
   * - ``same_address_order``
     - Immediate puts from one context to one address, with host writes committed out of order
       across AXI IDs.
   * - ``stale_nack``
     - A NACK and an ACK in flight while the origin context is disabled and enabled again with a
       new incarnation.
   * - ``node_disabled``, ``mgmt_put``
     - A destination with its global enable clear, and a management immediate put that writes a
       register at the destination, with ``BAD_LENGTH`` and a refusal at the decoder.
   * - ``foreign_request``
     - Request-VC packets of unknown types injected ahead of puts. The unknown packets are dropped
       and counted, and the puts behind them are written and acknowledged.
   * - ``reset_mid_burst``, ``reg_reset``
     - Reset of a node in the middle of a write burst, and with register accesses in flight.
   * - ``get_sizes``
     - Gets of 1 to 4,096 bytes over source and destination alignments both ways, both directions.
   * - ``atomics``
     - Each atomic, compare-and-swap that succeeds and fails, 4-byte compare-and-swap in both halves
       of a word.
   * - ``random_mixed``, ``random_mixed_errors``
     - Puts, immediate puts, gets and atomics from several contexts both ways with random
       backpressure, then with read and write errors at both ends, disabled contexts and a disabled
       node.
   * - ``cas_race``
     - Compare-and-swaps from two nodes on one word in consecutive cycles. One succeeds, the other
       sees its result.
   * - ``get_after_timeout``
     - Get responses held past the timeout. One ``TIMEOUT`` outcome, the late responses dropped and
       counted, and the tag reused safely.
   * - ``put_dest_reset_timeout``
     - The destination is reset with a put's payload in its ingress buffer. The put ends with
       ``TIMEOUT`` at the origin.
   * - ``gtrk_put_timeout_during_payload``, ``gtrk_get_nack_after_chunk``,
       ``rsp_amo_put_same_word_race``
     - The message model's counterexamples (doc/protocol_model.rst).
   * - ``dr3_timeout_reserved``
     - A get chunk whose write is in flight when the timeout fires. The tag is not reused before
       the B, and the get ends once with ``TIMEOUT``.
   * - ``dr3_timeout_walk_in_flight``
     - A get chunk that passed the tag check and waits for a slow destination walk when the timeout
       fires. The get ends once with ``TIMEOUT`` after the chunk's B, and the tag is then reused.
   * - ``dr2_reenable_nack_in_flight``
     - A torn-down context enabled again with a new incarnation while a NACK of its old put is
       held in the switch. The NACK is dropped and counted as stale when the old tag has a new
       owner.
   * - ``dr4_poison_second_fault``
     - Poisoned 4 KB puts whose destination also finds a write error or a page without write
       permission. One NACK with the first error, one error entry, no read error at the origin.
   * - ``dr10_amo_put_word``
     - Atomics, puts and immediate puts on one word from two nodes. Memory and old values fit one
       order.
   * - ``reset_gets0``, ``reset_gets1``, ``first_cycle_get``
     - Reset of each node alone with gets and atomics in flight at both ends, then traffic again,
       and a get in the first cycle after reset.
   * - ``stale_get``
     - The origin context is disabled and enabled again with a new incarnation while get responses
       are in flight. They are dropped and counted.
   * - ``xlat_basic``, ``xlat_random``
     - Every command with translation on, warm and cold TLB, every size class, a few bypass commands
       mixed in, then random traffic with random table contents (invalid entries, wrong owners,
       missing permissions, pages beyond ``TT_SIZE``) at both ends.
   * - ``xlat_inval_race``
     - Invalidations of a page, a context and all entries racing operations that have already
       translated, including a hit waiting behind a miss, with the scoreboard on.
   * - ``tlb_join_stale_walk``, ``tlb_join_returning_walk``, ``tlb_sweep_lookup_ahead``,
       ``tlb_inval_fill_same_cycle``
     - The translation pipeline model's counterexamples, lined up from the pins with slow table
       reads. Each test says in a comment what the pins cannot force.
   * - ``xlat_walk_error``, ``inv_busy_slverr``
     - A table read answered with an error at each client, and a second ``INV_CMD`` while one runs.
   * - ``xlat_reset0``, ``xlat_reset1``, ``first_cycle_xlat``
     - Reset of each node alone with walks and an invalidation in flight, and an access in the first
       cycle after reset.
   * - ``ntf_basic``, ``error_ntf_all``
     - Each notification kind for each command both ways, the notification put end to end, and one
       error entry for each origin error, NACK code, timeout, poison and ``ABORTED``.
   * - ``ntf_ring_fill_gets``
     - A ring filling while gets stream in: drops, overflow flag and counter, and entries again
       after software advances ``RING_READ``.
   * - ``dr6_read_index_race``, ``dr7_put_then_ntf_put``
     - ``RING_READ`` written every few cycles while entries stream into the ring, and a notification
       put right behind a 4 KB put to the same context.
   * - ``irq_moderation_count``, ``irq_moderation_holdoff``
     - MSIs by count threshold and by holdoff timer, each after the B of its entry.
   * - ``teardown_remote_gets``, ``teardown_inbound_drain``
     - Teardown of a context whose gets are outstanding at the remote node, answered and then with
       the remote node silent, and teardown while the peer's puts and gets to the context are in
       flight.
   * - ``mgmt_put_get``
     - Management immediate puts and gets, allowed and denied, with their register effects.
   * - ``reset_ntf0``, ``reset_ntf1``, ``first_cycle_ntf``
     - Reset of each node alone with notifications, MSIs and a teardown in flight, and a register
       and a doorbell access in the first cycle after reset.
   * - ``perf_egress_wait``, ``perf_egress_wait_slow``
     - Both nodes send each other 1,000 mixed commands (puts up to 4 KB, 4 KB and shorter gets,
       atomics, immediate puts), so every egress source of each node is busy at once, with random
       credit return delays and random credit holds on both VCs. The slow variant returns every
       credit after 200 cycles.
   * - ``ntf_write_error``
     - Host memory answers SLVERR to one ring entry, then to the MSI address, then to an entry that
       reaches the count threshold. The model expects ``CNT_NTF_ERR``, ``RING_STATUS[1]`` and its
       clear, the ``NTF_WRITE`` capture, an MSI after every failed entry whatever the moderation,
       and the MSI sent again after each later entry until one is answered OKAY. The test then
       resynchronizes the ring as software does and runs mixed traffic with moderation.
   * - ``ntf_holdoff_bound``
     - Requester, responder, completer and get tracker entries with the interrupt bit stream into
       12 contexts of node 1, each with a holdoff of 2 units. Every holdoff MSI is checked against
       the holdoff bound of doc/interface.rst (see the measurements below).
   * - ``gate_get_stream``
     - Serial fetch-adds from node 0 on words of node 1, idle and while 96 gets of 4 KB land at
       node 1. Both latencies and the stream's bandwidth are printed without a limit.
   * - ``gate_same_word``
     - Atomics, puts, immediate puts and get data on six words of node 1 from both nodes, with
       node 1's AWREADY low in 70% of cycles and slow B responses. Every word must fit one serial
       order, so a lost put or get byte fails the test.
   * - ``gate_sweep``
     - A two-chunk put or get whose second chunk covers a word, and a fetch-add on that word
       issued 0 to 15 cycles later (0 to 90 for get data), and a put whose first chunk's B latency
       is swept. Node 1's AWREADY is held low in stretches of 16 to 32 cycles, so a chunk past the
       gate's check waits for the master. The pins cannot place an insert in the exact cycle of a
       check or of a B, so the timing is swept instead, and each sweep must see both orders. A
       second pass lands two 4 KB gets at node 1 around every pair, so the master's write port is
       busy as well. Note that ``gate_sweep`` and ``gate_same_word`` also pass on the release
       before the exact gate, so they check the gate under this stimulus but do not reproduce the
       R3-2 case from the pins.
   * - ``perf_latency``, ``perf_rate``, ``perf_bandwidth``, ``perf_arbiter``, ``perf_get_bandwidth``,
       ``perf_latency_xlat``, ``perf_bandwidth_xlat``, ``perf_ntf_latency``, ``perf_rate_ntf``,
       ``perf_get_put_bandwidth``
     - The target measurements below.

Measurements
------------

Each measurement prints its figure against the requirement's limit and fails when it is missed.
The conditions are those of doc/interface.rst, section Targets and their measurement.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - What is counted
   * - Doorbell W handshake to the first egress beat, at most 10 cycles
     - ``perf_latency``
     - Immediate put on an idle engine, with AW first, with AW and W together, and with W three
       cycles before AW.
   * - Last ingress beat to the data write's AWVALID, at most 10 cycles
     - ``perf_latency``, ``perf_latency_xlat``
     - Immediate put and a 64-byte put at an idle destination, translation bypassed and with a TLB
       hit.
   * - Final B to the notification's AWVALID, at most 4 cycles
     - ``perf_ntf_latency``
     - Completer entries of an immediate put, a put and a notification put at the destination. The
       origin's entry of a get is printed without a limit.
   * - One command every two cycles
     - ``perf_rate``, ``perf_rate_ntf``
     - 10,000 immediate puts from 64 contexts, accepted doorbells per cycle, with notification
       enables clear, and with the completer notification set and the far host accepting a write
       beat every cycle.
   * - 4 KB puts at 90% of 32 bytes per cycle
     - ``perf_bandwidth``, ``perf_bandwidth_xlat``, and the requester testbench's ``throughput_4k``
     - Payload bytes per cycle with 77-cycle host reads, translation bypassed, and with translation
       on and every put on a new page at both ends.
   * - 4 KB gets at 90% of 32 bytes per cycle
     - ``perf_get_bandwidth``, ``perf_get_put_bandwidth``
     - Get response payload bytes per cycle at node 0's ingress, 4 KB gets served by node 1 with
       77-cycle host reads and translation bypassed. ``perf_get_put_bandwidth`` runs the same gets
       with 4 KB puts from node 0 to node 1 at the same time and also counts the put payload at
       node 1's ingress. The puts travel opposite to the get data, because both streams on one link
       could not reach 90% each.
   * - Holdoff MSI at most 32 + A x (W + 4) + 16 x W cycles after its deadline
     - ``ntf_holdoff_bound``
     - The bound is stated at the notification engine's own write port, which the pins do not
       show. The test takes the MSI's ``m_axi_awvalid``, places the deadline from the
       ``m_axi_awvalid`` of the first pending entry and a time base started when reset ends, and
       takes A (contexts armed at once) and W (a notification write's AWVALID to its B) as their
       largest values over the whole run, so the bound it applies is never tighter than the
       specification's.
   * - Egress arbiter wait at most 64 cycles
     - Every two-node test, through the network port's checker, ``perf_egress_wait``,
       ``perf_egress_wait_slow`` and ``perf_arbiter``
     - The checker counts, per source (requester, completer replies, responder), the cycles in
       which a packet's head waits at the egress arbiters while its VC holds a credit, asserts that
       the count never exceeds 64, and prints the largest count, and the largest wait including
       cycles without a credit, as an ``EGRESS_WAIT`` line at the end of every run. ``perf_arbiter``
       also measures from the pins how long a reply waits with a credit after its put's last B.
       The ``perf_egress_wait`` tests measure every packet from the pin event that makes it ready
       (doorbell, first read burst, last B or source beats) to its head on the egress pins,
       counting only cycles with a credit on its VC, so their figure also holds the engine's own
       path to the pins.

Requester testbench
-------------------

The requester testbench (``dv/unit/req``) drives commands, answers reads from a model of host
memory with configurable latency, reordering across tags, interleaved beats and error bursts, and
checks every packet against its own prediction of headers, payload bytes in destination alignment,
pad beats, abort flits and error reports. Its cases sweep every length from 1 to 64 and 255 to 257
over all 32 x 32 alignments, 4,095 and 4,096 bytes over every alignment pair, page ends, read errors
on the first and later bursts, reset in mid-traffic, a slow sink and long random runs, and measure
the 4 KB throughput and the immediate-put rate.

Translation unit testbench
--------------------------

The translation unit has a testbench of its own (``dv/unit/tlb``, ``make tlb-test``) with its own
model of the translation table. Four client models send lookups with random backpressure and
release each result after a random hold, and a walk memory answers out of order with random latency
and read errors. It checks every result against the table entry in force, per-client order, the
two-cycle hit, at most eight walks, joins, hit under miss, that an invalidation completes only after
every translation charged before it is released and that nothing removed is used after it
completes, reset in mid-traffic with a lookup in the first cycle after it, and the four
counterexamples of the translation pipeline model (``tlb_join_stale_walk``,
``tlb_join_returning_walk``, ``tlb_sweep_lookup_ahead``, ``tlb_inval_fill_same_cycle``). The
pseudo-LRU victim is not specified, so the model never requires a hit on a page that may have been
evicted.

Notification engine testbench
-----------------------------

The notification engine has a testbench of its own (``dv/unit/ntf``, ``make ntf-test``) with its
own model of the rings. It drives the four request sources, register operations and host write
backpressure, and checks every entry and MSI against the model: ring address, phase, drops on a
full ring, per-context order, forwarding between back-to-back operations on one context, register
writes racing notifications, MSIs by count and by holdoff, MSI after its entry's B, reset in
mid-traffic, one request per cycle and the latency from request to the entry's AWVALID.

The testbench answers a share of the writes with SLVERR (none in ``latency`` and ``rate``, 30% in
``write_error``) and checks each error report, the write-error flag and the MSIs that failed
entries and failed MSIs owe. The ``failed_writes`` case walks one context without moderation
through a failed entry, a failed MSI, its repeat and its payment. The bound checker asserts the
holdoff bound of the specification on every MSI decided after a deadline, and each case prints the
largest lateness it saw with the bound that applied.

Mutation tests
--------------

``make mutants`` applies each planted fault of ``dv/mutants/table.tsv`` to a copy of the tree and
runs the test named in its row. These are deliberate test bugs, never switches in the product. The
lines were drawn once with ``shuf`` by ``scripts/mutants.sh``, half in control logic, and each fault
was picked from a fixed list of operators. A build error or a wall-clock time-out is not a kill; a
failed check, an assertion or the testbench's cycle watchdog is. A two-node run stops as failed
once it has counted 20 errors, so a broken design ends in simulated cycles rather than by running
every later phase to its own timeout.
The table's columns, the ways a survivor is settled and the rows removed are described in
``dv/mutants/README.md``.
