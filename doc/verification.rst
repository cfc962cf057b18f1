Verification plan
=================

The engine is verified at two levels. A two-node testbench runs two ``cw_rma`` instances joined by a
switch model, with a host memory model and drivers per node, and checks every result against one
transaction-level reference model. The requester, the translation unit and the notification engine,
the hardest units, also have testbenches of their own. Every unit carries a bound checker with
concurrent assertions, and every simulation runs with assertions on, random initial state
(``+verilator+rand+reset+2``) and a fixed seed. The tests and the reference model are written from
the interface specification and the top's ports, never from the RTL.

Running
-------

``make test`` builds the requester, translation unit, notification engine and two-node testbenches
once each, with coverage counters, and runs every case listed in ``mk/unit.mk``, ``mk/tlb.mk``,
``mk/ntf.mk`` and ``dv/tests/cases/regression.txt``. Each prints one line, and the run ends with
``N passed, N failed``. A test listed in a ``known_issues.txt`` file still runs and is reported as a
known failure with its reason. Any other failure, a build failure, a crash or a time-out fails the
target.

``make test`` then runs ``make tb-param-test``, which builds the two-node testbench into
``build/tb-param`` with ``DB_ID_W`` at 10, ``PARTNER_REQ_FLITS`` at 16 and ``PARTNER_RSP_FLITS`` at
32, without coverage and at ``-O0``, and runs the tests of ``dv/tests/cases/params.txt``. The
values are set in ``mk/test.mk`` and reach the top of the testbench as Verilator ``-G`` overrides.
You can build other values with ``make tb-build TB_BUILD=<folder>
TB_EXTRA_FLAGS="-GDB_ID_W=<n> ..."``, and a build folder is rebuilt when its flags change. The
testbench stops at start-up when ``PARTNER_REQ_FLITS`` or ``PARTNER_RSP_FLITS`` is below 16.

A line of ``regression.txt`` or ``params.txt`` holds a test name, a seed and, optionally, plusargs
for the run, for example ``ntf_basic 1 +NODE0=4095 +NODE1=2730``. The plusargs are shown on the
report line, and a tag made of their letters and digits keeps the log and coverage file of each run
apart. A known issue is matched by the test name alone, so it covers every line of that test.

Two-node testbench
------------------

.. list-table::
   :header-rows: 1

   * - Model
     - What it does
   * - Switch (``cw_tb_switch``)
     - Routes on the destination node number, loopback included. The two nodes are numbered 0
       and 1 unless a test renumbers them or you give other numbers with ``+NODE0=<n>`` and
       ``+NODE1=<n>``. A packet to a number that neither node has fails the run, except in a test
       that allows it, where the packet is dropped. Per-VC credits toward each node and credit
       returns from it, random forwarding and credit delay, in order per VC. It counts each
       node's flits per VC against ``PARTNER_REQ_FLITS`` or ``PARTNER_RSP_FLITS``, less the
       credits it has returned, and fails a flit beyond that count. When a node is reset it ends
       the packet it was delivering from that node with an abort flit and discards what it was
       delivering to it.
   * - Host memory (``cw_tb_mem``)
     - Sparse memory on the AXI4 master port. Configurable read and write latency, out-of-order
       completion across IDs, interleaved R beats, random ready and valid gaps, read and write error
       ranges, B responses held for an address range (and the later writes of the same ID behind
       them) until the test releases them, a log of every write, and a log of the cycle of every
       access (AR, AW, last R, B) for the translation scoreboard. It is reset with its node.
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
acknowledged. An entry's AW must come after the B of every data write of its operation and, for a
completer entry at the destination, of every older put from the same origin. No MSI comes before the
B of the entry that triggered it. The scoreboard takes the writes still open when the entry's
AWVALID rises and compares them when the entry's own W beat arrives. W beats follow AW order, so by
then every one of those writes has its strobes in, even one whose W had not been sent at the
AWVALID. A write counts over the bytes from its first to its last strobed byte, which means that a
write to other bytes of the same line never counts, and a write with a gap in its strobes counts
over the gap as well. An open write counts against a put only when its data can be that put's, so
the write of a younger operation to the same bytes does not hold back an older put's entry. Atomics
are linearizable per 8-byte word, which means that the old values
returned and the final value fit one serial order, with puts to the word free to fall anywhere in
it. The final memory images must match exactly.

A send's slot answer cannot be placed in time from the pins, because the slot request follows the
header's arrival by a time that depends on the request lane. The model keeps the answer open from
the arrival until the message write, the record or the NACK shows it, and allows every answer that a
``RECV_READ`` or ``RECV_CTRL`` value in force during that time gives. The answer shown then fixes
the write index, the record, the refused flag, ``CNT_RECV_FULL`` and the origin's outcome, which are
checked as for any other send.

No access uses a translation after its invalidation completes. A monitor on the register pins
bounds the completion from both sides. The done bit of ``INV_STATUS`` can be set at the earliest in
the cycle after the last old access ends, so an access at an invalidated page's old frame that
starts or ends in or after the cycle of the RVALID of the first read that shows the bit fails the
test. The AR handshake of the last read that shows the bit clear, or the AW handshake of
``INV_CMD`` when no read did, bounds the completion from below. An old access that ends between the
two bounds can be legal or late, and the pins cannot tell which. The translation tests count such
accesses in their log, together with the widest window. The register driver polls with one read
every 4 cycles, so the window is 5 cycles wide.

A holdoff MSI is checked from the pins, although the engine restarts the count in the cycle it
decides the MSI, which the pins do not show. The model places that decision between the earliest
deadline and the MSI's AWVALID, and no further back than the holdoff bound. An entry written after
the earliest decision, up to the last entry whose B came before the MSI, may belong to either
period. The early check starts the next period at the first such entry, taking its count as up to
32 cycles before its AWVALID and the units of the time base as starting within 4 cycles of the end
of reset. The lateness and missing-MSI checks start the period at the last such entry. An MSI
earlier than every legal deadline or later than the bound from every legal deadline fails, and so
does an entry that must belong to a later period and never gets its MSI.

On a context with both a count threshold and a holdoff, the pins do not show which of the two
decided an MSI. The model decides a count MSI at the entry that reaches the threshold only while no
entry of either period is pending and the earliest deadline is still ahead of that entry's AWVALID.
Otherwise it waits for the MSI and keeps every placement of the decision. A count decision falls at
an entry that reaches the threshold for some number of the entries of either period, and that
entry's B must come before the MSI. A holdoff decision is placed as above, before the count could
reach the threshold. Every entry between the earliest and the latest placement may then belong to
either period. An MSI that fits no placement fails the test. Only an MSI that fits no count
placement is measured against the holdoff bound, because a count MSI has no bound of its own.

The MSI owed after a failed entry write is decided at the next scanner visit or notification of the
context after the error report, and the pins show that cycle no better. The model keeps every
placement of the decision that the pins allow. An entry whose AWVALID is no later than two cycles
after the failed entry's B was counted before the decision. An entry whose AWVALID comes 32 or more
cycles after that point was counted after the report, so the decision falls at that entry at the
latest. In between, the decision can fall before or after each entry is counted, and at an entry
that reaches the count threshold it can be that entry's count MSI or a second MSI. A placement is
dropped when an MSI comes before the B of its entry or before the report, when it owes no MSI at
all, or when an MSI it expects is 400 cycles late. An MSI that leaves no placement, or a missing MSI
in every placement, fails the test. MSIs of one context are taken in the order they were decided.
The model does not place a failed entry on a context with a holdoff set and reports it as an error.

A command that a timeout or a teardown ended has its ACK or NACK taken out of ``CNT_ACK_RX`` or
``CNT_NACK_RX``, and its reply is counted as a drop when the model sees it leave the destination, or
when the command's end becomes known if the reply left first. After a timeout the drop is late.
After a teardown it is stale when the reply reaches the origin's port after the ``TD_STATUS`` read
that shows the end, and late or stale before that, because the pins do not show when the origin
takes the reply. The end-of-test check then holds each drop counter within its range and takes their
sum as the model counts it. A test that knows where a reply was held (in the switch, for example)
names its drop as late or stale, and the model counts it exactly.

The first-error capture is compared with the first error since the last clear, and the pins show
the cycle of a capture no better. The model places each error after its doorbell, after the NACK
leaves the destination for an error reported by NACK, and after the W beat of a failed notification
write. It takes the capture as no later than 16 cycles after the error entry's AWVALID, or after the
B of a failed notification write, a margin that the specification does not give. An error is ruled
out when another error since the last clear was certainly captured before it could happen, and
``ERR_INFO``, ``ERR_NODE`` and ``ERR_ADDR`` must match one of the errors left, with the address
that the interface specification gives in its table of captured addresses. Errors closer together
than the margin are all accepted, and so is any error that follows one whose entry a full ring
dropped. An ``ERR_INFO`` clear is taken from the register pins, as taking effect between its
handshake and its B, so a test that clears the capture by itself keeps the check exact.

The slot flags checker (``dv/checkers/cw_slot_flags_chk.sv``) is bound to every ``cw_slot_flags``,
the requester's reorder buffer and the responder's landing buffer, and models the slots from the
allocate, free and landing handshakes. It asserts that the count of slots in use, ``full``, the
fill positions, the landed and failed flags and, with ``TRACK_BUSY`` set, the busy flags match the
model, that slots are handed out and freed in ring order and never while full or twice, and that a
beat lands only up to the last beat of its burst. In the reorder buffer, which keeps no busy flags,
a beat must also land only in a slot in use. The landing buffer keeps busy flags and drops a beat
for a slot handed out in the same cycle, so it is not held to that rule.

The state table checker (``dv/checkers/cw_state_table_chk.sv``) is bound to every
``cw_state_table``, the receive ring table and the notification ring table. It asserts that every
read reaches the execute stage one cycle later and the write-back stage one cycle after that with
its context and new word, that both stages are empty after reset and that the registered forwarding
selects name exactly the write-back stage and the last word written when their contexts match. A
shadow of the written words, cleared in reset, gives the word that the execute stage must see, the
word of the write-back stage for the same context, else the last word written, else zero. Cover
points count the execute words taken from each source. The notification engine testbench compiles
this checker with ``cw_ntf_chk``, and ``make formal`` proves the same properties on a table of 4
entries (``state_table``, see Formal proofs).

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
   * - ``db_wlast_clear``
     - Every command kind in each presentation order (AW first, together, W three cycles ahead)
       with ``WLAST`` clear on its only beat, first alone and then each followed at once by a good
       doorbell of the same kind. Each is answered SLVERR and counted in ``CNT_DB_REJECT``, and
       nothing is sent, read, written or captured in ``ERR_INFO`` for it. Every good doorbell
       behind one is accepted, sends its packet and writes its entries.
   * - ``origin_errors``
     - Bad length and page crossing at the origin.
   * - ``nack_errors``, ``nack_write``
     - Destination refusals and a write error, each answered by one NACK.
   * - ``read_error_first``, ``read_error_late``
     - A payload read error before the header leaves (origin error) and after it (abort flit,
       destination NACK, one outcome).
   * - ``queue_full``
     - 600 doorbells while the switch withholds credits: AWREADY stays low, nothing is dropped and
       exactly ``PARTNER_REQ_FLITS`` request flits leave before the credits return.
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
     - The message model's counterexamples (see the Protocol models document).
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
       cycle after reset. The reset tests wait 150 to 300 cycles after queuing translated traffic,
       then for the next table read the node issues (at most 4,000 cycles), and reset the node
       while that read has no data yet. A test fails if no table read is open at the node when the
       reset comes.
   * - ``walks_seven_busy``
     - Node 0's table reads are held for 800 cycles while four puts to its completer request lane
       and three of its gets miss. A put and a get that hit must read their payload before the
       first walk returns, with seven walks open. An eighth miss must take the free walk at once,
       and then a get that hits, and a put that hits behind a miss joining a busy walk, must also
       read their payload before the first return, with eight walks open.
   * - ``walks_full_stall``
     - Eight walks busy, held for 400 cycles with their returns 100 cycles apart, and a ninth miss
       at the responder, the requester and the completer request lane in turn. The ninth table read
       must come after the first return. A hit at another client may wait for the first walk to
       return and must read its payload before the second. A put and an immediate put from the
       same context behind the ninth miss must land last, and each missing page costs one table
       read.
   * - ``walks_full_inval``
     - Invalidation by page, by context and of all entries while eight walks are busy, the last two
       with a ninth miss waiting. A second ``INV_CMD`` is refused, the command completes only after
       every walk begun before it has returned, and the changed pages are walked again and use
       their new frames.
   * - ``walks_full_faults``
     - Eight walks at once, six of them faulting (entry not valid, table read error, wrong owner,
       missing permission), joins on two faulting walks, a requester miss with no free walk and a
       page past ``TT_SIZE``. Counters, first-error captures and NACKs must match the faults.
       Entries that were not valid or were read with an error are walked again, and entries that
       refused the access are held and hit.
   * - ``ntf_basic``, ``error_ntf_all``
     - Each notification kind for each command both ways, the notification put end to end, and one
       error entry for each origin error, NACK code, timeout, poison and ``ABORTED``.
   * - ``ntf_ring_fill_gets``
     - A ring filling while gets stream in: drops, overflow flag and counter, and entries again
       after software advances ``RING_READ``.
   * - ``dr6_read_index_race``, ``dr7_put_then_ntf_put``
     - ``RING_READ`` written every few cycles while entries stream into the ring, and a notification
       put right behind a 4 KB put to the same context, whose entry must come after the put's last
       B and at most 4 cycles after it.
   * - ``scoreboard_held_w``
     - Immediate puts with completer entries into neighbouring bytes of one 32-byte line. Node 1
       takes one W beat and then holds W, so that an entry raises AWVALID while newer data writes
       wait for their W. The test fails if no entry does, and each held write must count for the
       B-before-entry check over the bytes of its own put and no other put's.
   * - ``irq_moderation_count``, ``irq_moderation_holdoff``
     - MSIs by count threshold and by holdoff timer, each after the B of its entry.
   * - ``teardown_remote_gets``, ``teardown_inbound_drain``
     - Teardown of a context whose gets are outstanding at the remote node. The gets end
       ``ABORTED`` and the teardown completes before the held responses arrive, which are then
       dropped as stale. Gets that timed out before the teardown keep their ``TIMEOUT``. Then
       teardown while the peer's puts and gets to the context are in flight.
   * - ``teardown_silent``
     - Gets, puts, an immediate put, a notification put and atomics outstanding at a node held in
       reset, with ``TIMEOUT`` 0. The teardown completes and each command ends ``ABORTED`` once.
   * - ``teardown_walk_in_flight``
     - Teardown while a get's only chunk is claimed and its destination walk is held. The teardown
       waits for the chunk's write, and the ``ABORTED`` entry follows its B.
   * - ``teardown_reenable_late``
     - Gets whose responses are held in the switch end ``ABORTED``, and the context is enabled again
       with the same incarnation. A new get takes one of the old tags, the old responses are then
       delivered, dropped and counted in ``CNT_LATE_DROP`` without a write, and the new get
       completes.
   * - ``r3_1_one_end_per_tag``
     - The teardown started at every cycle of a window around a get's last-chunk claim, its final B,
       its NACK and its timeout. Each run has one outcome, no entry before the data's B, counters
       and written bytes that fit the outcome and a teardown that completes. Each window must
       produce both outcomes, and the claim window both a dropped chunk and a kept write ahead of
       ``ABORTED``. The pins show neither the cycle of the internal event nor the cycle in which the
       ``TD_CMD`` write takes effect, so the window is placed from a measuring run without
       teardown.
   * - ``r3_4_all_tags_busy``
     - 257 gets of one context to a node held in reset, ``TIMEOUT`` 0. The first 256 hold every
       tag, the last waits for one. The teardown completes, every get ends ``ABORTED`` and the last
       sends no packet.
   * - ``td_queued_origin_errors``
     - Commands of one context that would fail at the origin (``BAD_LENGTH``, ``PAGE_CROSS``,
       ``BAD_ALIGN``, ``XLAT_FAULT`` of a put's source, ``READ`` of its first burst and management
       commands of the wrong length) and good ones wait in the command queue behind four 4 KB puts
       and 40 immediate puts of another context, and the puts hold node 0's egress and the 32
       reorder slots. The context is torn down while they wait. Each command must end with exactly
       one ``ABORTED`` entry and send nothing, origin failures of a third context queued behind
       them keep their own codes, and ``CNT_LOCAL_ERR`` and the capture of the first ``ABORTED``
       command must match. Note that with fewer commands ahead, up to 21 commands counted from the
       first put kept their length, page and alignment errors. The specification does not say how
       a command that has passed the queue's head ends when its origin check failed before the
       teardown, so the test keeps its commands further back.
   * - ``mgmt_put_get``
     - Management immediate puts and gets, allowed and denied, with their register effects.
   * - ``mgmt_entries``
     - Management immediate puts with the completer entry and management gets with the responder
       entry, both ways and from node 0 to itself. The model expects each entry exactly once, with
       the register offset as its address, and the test counts the entries of each ring from the
       pins. Refused puts and gets with the same enables write only their error entry.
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
   * - ``ntf_msi_retry_burst``
     - Bursts of entries to a context of node 1 that owes the MSI of a failed MSI write, with
       moderation off. While the MSI address still fails, every MSI of a 24-entry burst must fail,
       count in ``CNT_NTF_ERR`` and follow the B of an entry whose AWVALID came after the B of the
       MSI before it. Once the address answers OKAY, the next 16-entry burst sends exactly one MSI
       and the burst after it none. Every entry must be written with its phase, the first capture
       is kept, and count moderation works again afterwards.
   * - ``ntf_entry_error_burst``, ``ntf_entry_error_burst_count``
     - The seventh entry of a 16-entry burst to one ring answered SLVERR, twice with moderation
       off, and once with a count threshold of 4 and the interrupt bit on every entry. Only that
       write fails, the capture holds its slot, and an MSI follows its B. Without moderation each
       burst sends exactly one MSI. With the threshold the burst sends 4 MSIs, or 5 where the
       failed entry's MSI is decided at or just after an entry that reaches the threshold and is
       sent on its own, and the model checks every MSI against each placement of that decision.
       Every other slot of the ring must have its phase when software resynchronizes.
   * - ``ntf_msi_owed_teardown``
     - An MSI owed after a failed MSI write when its context is torn down. With no entry in
       flight the teardown completes without an MSI and ``RING_STATUS[1]`` stays set, and the first
       entry after the context is enabled again sends the MSI, the later ones none. When the
       teardown writes an ``ABORTED`` entry to the context, that entry sends the MSI and nothing is
       owed after the re-enable.
   * - ``ntf_teardown_failed_entry``
     - A context of node 1 torn down while it owes the MSI of a failed entry. Each of 72 runs sends
       8 entries to the ring with the fifth answered SLVERR, holds the B of every entry until all 8
       writes are issued, and writes ``TD_CMD`` at an offset from 300 cycles before to 112 cycles
       after the release of those B responses. The MSI B is delayed by 60 cycles, and the runs
       must place ``TD_CMD`` in each window: before the failed entry's B, between that B and the
       MSI's AWVALID, while the MSI write is open, and after its B. Every teardown must end within
       600 cycles of the later of ``TD_CMD`` and the release, a bound the specification does not
       give, and after the last entry B. Exactly one MSI must follow the failed entry's B, and none
       may follow the re-enable. Each slot must be written once with only the failed one answered
       SLVERR, and ``CNT_NTF_ERR``, ``RING_STATUS[1]`` and the ``NTF_WRITE`` capture must report
       it. The log gives the window and the order of the MSI against the ``TD_STATUS`` reads of
       every run. Each finished teardown is checked as in the other teardown tests (``TD_STATUS``,
       ``STATUS``, ``CTX_CTRL`` and the cleared done bit). In seed 1 (``make tb-test``) every
       teardown ended at most 115 cycles after the later of ``TD_CMD`` and the release. In the 66
       runs with ``TD_CMD`` before the MSI's B, a ``TD_STATUS`` read issued no more than 3 cycles
       before that B still showed busy, and the done bit was first returned 4 to 7 cycles after it.
       Seeds 2 and 3, run by hand on the test before it shared those end checks, gave the same
       windows and orders.
   * - ``ntf_holdoff_bound``
     - Requester, responder, completer and get tracker entries with the interrupt bit stream into
       12 contexts of node 1, each with a holdoff of 2 units. Every holdoff MSI is checked against
       the holdoff bound of the interface specification (see the measurements below).
   * - ``ntf_count_holdoff_load``
     - Contexts 0 to 3 of both nodes with a count threshold of 4 and a holdoff of 2 units. 24
       bursts of 8 to 48 puts, gets and immediate puts with random notification enables, 7 in 8 of
       them with the interrupt bit, go from either node to either node with up to 1,200 idle
       cycles between bursts. Every MSI must fit a count or holdoff placement of the model, every holdoff MSI must
       meet the holdoff bound, and no context may owe an MSI once every period has run out. The
       test prints the MSIs of each kind per node and fails with fewer than 40 count MSIs or 40
       holdoff MSIs. MSIs that fit both kinds are counted apart.
   * - ``ntf_threshold_lowered``
     - The count threshold of a context of node 1 lowered while entries are pending. Lowered from 8
       to 3 with 5 entries pending, neither the ``IRQ_MOD`` write nor a following entry without the
       interrupt bit may send an MSI, and the next interrupting entry must. Lowered from 8 to 4 with
       2 pending, the MSI must come at the fourth entry. Entries counted while the threshold is 0
       count once a threshold of 2 is set, and the count then restarts.
   * - ``ntf_holdoff_cancel``
     - A holdoff of 4 units on a context of node 1. It runs out once with two entries pending and
       sends its MSI. Two more entries start it again, and ``IRQ_MOD`` is set to 0 before the
       earliest deadline (624 cycles before it with seed 1), after which no MSI may come for 1,500
       cycles past the deadline. The holdoff set again with the two entries pending must not
       start, neither then nor at a third entry. A threshold of 4 must then send the MSI at the
       fourth pending entry, and the next entry starts the timer, whose MSI must come.
   * - ``ntf_pending_saturate``
     - 65,536 interrupting entries into one ring of node 1 with moderation off, from notification
       puts of node 0 and zero-length puts of node 1 that fail with ``BAD_LENGTH``, while software
       empties the ring after every 8,192. A 16-bit count that wraps then holds 0 and one that
       saturates holds 0xffff, so a threshold of 0xffff must send the MSI at the next entry. The
       count must then restart and reach a threshold of 2 at the second entry.
   * - ``ntf_msi_addr_sampled``
     - ``MSI_ADDR`` of node 1 moved around count MSIs of one context. Moved while the B of the entry
       that reached the threshold is held, after the entry's AWVALID, the MSI must go to the old
       address. Moved between the first pending entry and the one that reaches a threshold of 2,
       it must go to the new address. Moved after the MSI's W beat while its B is held, the MSI is
       not written again and the next one must go to the new address. Each MSI's address and data
       are taken from its W beat.
   * - ``inv_cmd_kind3``
     - Six pages of node 1, owned by three contexts and each in a table beat of its own, are walked
       once cold and not again warm. They are moved to new frames, and ``INV_CMD`` is written with
       kind 3 and the first page's context in its field and page in ``INV_PAGE``, while a write
       through the first page's old translation waits 1,500 cycles for its B. ``INV_STATUS`` must
       read busy, ``STATUS[1]`` set, ``INV_CMD`` zero, and a second command must be answered SLVERR.
       The done bit must set only after the held write's B and clear with a write of 1 to it. Every
       page must then take exactly one new walk at the host port and write its new frame.
   * - ``ntf_open_write_limit``, ``ntf_open_write_limit_cmp``
     - 640 entries offered to contexts 1 to 8 of node 1 while node 1's host holds the B of every
       write into the rings. The entry writes open at the pins must reach 508 and never exceed it,
       no entry may be written while they stay held, the write indices must have moved past every
       written entry, and every entry must be written once the B responses return.
       ``ntf_open_write_limit`` takes requester entries of immediate puts and error entries of
       zero-length puts from node 1's own doorbells, and ``ntf_open_write_limit_cmp`` takes
       completer entries of notification puts from node 0.
   * - ``ntf_open_msi_limit``
     - The same 640 requester and error entries, each interrupting under a threshold of 1, while
       node 1's host holds the B of its MSI address only. Neither the open entry writes nor the open
       MSIs may exceed 508, the intake must stop at one of the two limits and stay stopped, and
       every context must get one MSI per entry after the release.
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
       busy as well. Note that ``gate_sweep`` and ``gate_same_word`` also pass on the earlier
       gate, so they check the gate under this stimulus but do not reproduce the
       R3-2 case from the pins.
   * - ``gate_last_b_sweep``
     - A write lands at node 1 with its B held, and a fetch-add from node 0 or node 1 follows on a
       word of node 1. The B is released 0 to 23 cycles after the fetch-add's header reaches node 1,
       one cycle later on each run, so the write's last B moves across the atomic's insert. Four
       writes are swept: a one-chunk put on the word, a two-chunk put with the word in its second
       chunk (both B responses held and released together), get data on the word (response lane)
       and a one-chunk put beside the word. Node 1's memory commits each burst at its B, and
       translation is bypassed. Each run must be answered within 4,000 cycles of the fetch-add's
       doorbell, return the value the write left in the word (the put beside it leaves the word
       unchanged), leave that value plus the operand, land every other byte of the write, and read
       the word no earlier than the last B. Each sweep must also contain runs that read the word
       at a fixed delay after the header and runs whose read follows the B, so the release has
       crossed the insert. The responder's checker prints a ``GATE_B_INSERT`` line for every insert
       in the cycle of a completer B, with the writes then outstanding, and a ``GATE_B_INSERTS``
       count at the end of every two-node log. In this test the insert comes 9 cycles after the
       header, so each sweep has one run with the insert in the cycle of the last B, and the
       two-chunk sweeps also one in the cycle of the first chunk's B. Note that the test passes on
       the earlier gate as well, so it forces the cycle but does not tell the two gates apart. It
       does not force a check and an insert in one cycle, nor an insert while a write that passed
       the check waits for AWREADY, and it runs on an idle engine with one write in flight.
   * - ``release_registers``
     - Node 1's register map: ``ID`` at every byte address of its word, ``VERSION``, writes to
       read-only registers answered OKAY with no effect, every unmapped global address and context
       offsets +0x24 to +0x3c answered SLVERR with zero data and no effect, the fields of the
       global and the last context's registers, ``RING_SIZE`` above 15 stored as 15, counter and
       ``ERR_INFO`` clears, and every register zero after a reset. A monitor on the pins times each
       access. A read must answer 2 cycles after AR, a write's B at most 2 cycles after AW and W,
       and the ring, interrupt and MSI registers within 16 cycles.
   * - ``release_register_strobes``
     - Partial writes of node 1's registers: bytes merged under their strobes, a counter cleared
       and ``ERR_INFO`` released only with a strobe on the bit that does it, no ``INV_CMD`` or
       ``TD_CMD`` without a strobe, and a teardown that takes its context from the written lane
       alone.
   * - ``release_high_contexts``
     - Every command with every notification enable between contexts 192 to 255 of both nodes,
       with data, atomic words and the MSI address above address bit 43. The rings of this test
       stay at their default places below bit 43.
   * - ``release_unsupported``
     - A management notification put, a management put and an atomic request carrying a get
       command, placed on node 1's ingress. Each must get one NACK with ``UNSUPPORTED``, nothing
       is written, and the NACKs are dropped at node 0 as stale.
   * - ``release_tlb_capacity``
     - 1,024 puts from consecutive source pages of node 0, four to each TLB set, then the same
       1,024 puts again. The first pass must read the table exactly once per page and the second
       pass not at all.
   * - ``release_tlb_walks``
     - Table reads of node 0 held for 400 cycles while 24 misses arrive at its completer request
       lane, responder and response lane. Exactly eight walks must be in flight at the peak. Then,
       with three walks waiting, a put from a page already in the TLB must read its payload before
       they return. Fewer than eight walks are used there, because a miss that finds no free walk
       holds the lookup pipeline.
   * - ``release_payload_bursts``
     - A 4 KB put read as 16 aligned 256-byte bursts, with its header on the egress pins before
       the last payload beat returns. Then 4 KB puts with 400-cycle reads, which must keep all 32
       read IDs busy, and mixed traffic in which every AR and AW on both nodes must stay within 8
       beats and one 256-byte block.
   * - ``release_reset_ports``
     - Each node reset alone for 24 cycles in mid-traffic. From the second reset cycle on, every
       READY and valid output of its doorbell, register, host and network ports and its credit
       output must be low. Traffic then runs again.
   * - ``ring_high_top``
     - Node 1's 8-entry ring is placed so that its last slot is 0xffff_ffff_fff0, filled, sent 3
       entries that must be dropped and wrapped twice, then moved to the single slot at
       0xffff_ffff_fff0, where each of 4 rounds lands one entry with the phase flipped and drops
       the next. The test keeps its own count of landed and dropped notification puts and reads
       every live slot back from host memory, and ``RING_WRITE``, ``CNT_OVERFLOW``, the overflow
       flag and the MSIs by count must match it. A 32,768-entry ring based at 0xffff_fff8_0000 then
       takes all 16 entries that every command kind both ways gives it, with an error entry among
       them, and exactly 5 MSIs at a threshold of 3.
   * - ``ring_high_bits``
     - Three rings on each node at bases that set address bits above 43 (0x8fff_ffff_ffc0 and
       0x7fff_ffff_ffe0, whose slots carry into bits 44 to 47, 0x0800_0000_0000, 0x5555_5555_5550,
       0xaaaa_aaaa_aaa0 and 0xffff_0000_0000), 4 to 32 entries each, with count or holdoff
       moderation and node 1's MSI address at 0xffff_ffff_fffc. Three rounds of every command
       both ways with every notification and the interrupt bit fill the small rings and wrap the
       others. After each round every ring is compared with the model and emptied.
   * - ``ntf_event_order``
     - Requester and responder entries against the event each one reports, timed from the pins.
       The requester entry of a put must follow the last beat of its payload reads, which land 80
       cycles apart, for a 4 KB, a 3,796-byte and a 700-byte put. The requester entries of an
       immediate put, a get, a notification put and each atomic must follow the tail of their
       request packet, held for 1,500 cycles behind two 4 KB puts that use up node 0's request
       credits. The responder entries of a 4 KB get, a short get and a fetch-add must follow the
       tail of the last response packet, with node 1's egress held the same way.
   * - ``timeout_units``
     - Puts, fetch-adds and gets whose replies the switch holds, with ``TIMEOUT`` at 3 and 8. A
       reply arriving about 300 cycles before (``TIMEOUT`` - 1) x 256 cycles after the request's
       tail must complete the command. With the reply held past the timeout, the ``TIMEOUT``
       entry's AWVALID must come between (``TIMEOUT`` - 1) x 256 and (``TIMEOUT`` + 2) x 256 + 64
       cycles after the tail. The specification gives the unit but not the sweep time of the tag
       scanner, so the window allows one unit early and two late. With ``TIMEOUT`` at 0, replies
       held 5,000 cycles complete. In runs of the ``make tb-build`` binary with seeds 1 and 2, the
       ``TIMEOUT`` entries came 774 to 1,029 cycles after the tail with ``TIMEOUT`` at 3, and 2,248
       to 2,250 cycles with 8.
   * - ``nodes_4095_2730``, ``nodes_0_4095``
     - The nodes are numbered 4095 and 2730, then 0 and 4095, through ``NODE_ID``. Every command
       with every notification enable on both routes and both loopbacks, with interrupts on some,
       then 120 random commands. Each ring entry's peer node, a remote ``NODE_ID`` read by a
       management get and ``ERR_NODE`` after a NACK must give the node numbers.
   * - ``nodes_absent``
     - Every command from the nodes numbered 4095 and 2730 to the absent numbers 4094, 682 and 0,
       with ``TIMEOUT`` at 4 and atomics, 8-byte immediate puts and puts of up to 256 bytes
       between the two nodes around them. The switch drops each of these packets. Each command must
       end once with a ``TIMEOUT`` entry naming the absent node, and each node's ``ERR_NODE`` must
       hold one of the absent numbers it sent to. The contexts then carry 60 random commands with
       ``TIMEOUT`` at 0.
   * - ``partner_credits``
     - For each node and VC in turn the switch holds back its credit returns, while 4 KB puts
       (request VC) or 4 KB gets from the peer (response VC) queue more flits than the partner
       gives. The flits sent must reach ``PARTNER_REQ_FLITS`` or ``PARTNER_RSP_FLITS`` and still
       equal it 1,000 cycles later, and the traffic must finish once the credits return.
   * - ``rules_counter_clear``
     - ``CNT_DB_REJECT`` holding 3 is cleared at each cycle from 8 before to 8 after the W handshake
       of a refused doorbell, and ``CNT_ACK_RX`` at each cycle from 10 before to 10 after an ACK's
       last beat at node 0. Every run must leave 1 or 0, the earliest run 1 and the latest 0, with
       one change between them.
   * - ``rules_err_clear``
     - With a ``BAD_LENGTH`` held in the capture, an ``ERR_INFO`` clear at each cycle from 8
       before to 12 after the W handshake of a second erroneous doorbell. Every run must leave the
       second error captured with its fields or all four registers zero, the earliest run the first
       and the latest the second, with one change.
   * - ``rules_capture_priority``
     - Two errors of node 0 from different sources, the second started at each cycle over a window
       of 29 cycles that puts their pin events (doorbell W handshake, NACK's last ingress beat, the
       SLVERR B of a failed write) from 14 cycles apart one way to 14 the other: a requester
       ``BAD_LENGTH`` against a ``CTX_DISABLED`` NACK, a get whose local write fails against the
       NACK, and the NACK against a failed requester entry write. Every run must capture one of the
       two whole, the earlier error at both ends of the window, with one change, and the counters
       and the model's first-error check must hold in every run.
   * - ``rules_td_end``
     - A teardown of an idle context of node 1, held until an inbound put with a 200-cycle write B
       has ended. A ``CTX_CTRL`` write that sets the enable bit, and then a ``TD_STATUS`` write that
       clears the done bit, at each cycle from 12 before to 12 after the put's ACK leaves node 1.
       The completion must clear the enable of an earlier write and keep the written incarnation
       and privileged bit, and the done bit must stay set after an earlier clear. Both sweeps must
       change at the same pin gap, because the completion wins over the ``CTX_CTRL`` write in its
       cycle and the done event over the clear.
   * - ``rules_inv_done``
     - An invalidation of all entries at node 1, held by a translated immediate put whose write B
       takes 200 cycles, with an ``INV_STATUS`` write that clears the done bit at each cycle from 12
       before to 12 after that B. ``INV_STATUS`` is also read back to back from the command on, and
       no read may show the invalidation idle before that B. The done bit must stay set after an
       earlier clear, with one change across the window.
   * - ``rules_done_read``
     - The teardown and the invalidation of ``rules_td_end`` and ``rules_inv_done`` with a single
       read of ``TD_STATUS`` or ``INV_STATUS`` at each cycle from 12 before to 12 after the event
       that holds them. The done bit read once the engine is idle must be set in every run. In these
       runs a read of ``INV_STATUS`` 3 cycles after the B showed neither busy nor done, and one a
       cycle later showed done, while ``TD_STATUS`` changed both bits in one step.
   * - ``rules_mgmt_race``, ``rules_mgmt_race_latency``
     - A management put or get from node 0 to node 1's ``INV_PAGE_LO`` and to the ``MSI_DATA`` of
       context 200, with a local write or read of the same register at each cycle from 8 cycles
       before the request reaches node 1 to 4 cycles after its reply leaves. The final value must be
       one of the two writes, a local read after the local write must fit the order the final value
       shows, a remote read must return the old value or the local write, and a local read the old
       value or the remote write, and each sweep must show both orders.
       ``rules_mgmt_race_latency`` repeats the sweeps with every local access timed at the pins
       against the register response times.
   * - ``first_error_exact``
     - 34 errors of node 0, one at a time with the engine idle between them: every origin
       requester error (bad lengths of puts, gets, immediate puts and both management commands,
       page crossings of either address and both, misaligned atomics, a source translation fault,
       a read error before the header), NACKs of every destination code the origin can cause
       (translation faults at the completer and responder, read errors at the responder and by an
       abort flit, write errors of a put, an atomic and a management put, a management get of an
       unmapped register, disabled context, unprivileged context, disabled node), a write error and
       a translation fault at the origin's response lane, a timeout, an immediate put and a
       notification put aborted by a teardown, and failed entry and MSI writes. Each is raised
       while the capture holds the one before, which must stay, and again after a clear, when
       ``ERR_INFO``, ``ERR_NODE`` and ``ERR_ADDR`` must equal the fields and the address that
       the interface specification gives.
   * - ``perf_latency``, ``perf_rate``, ``perf_bandwidth``, ``perf_bandwidth_reordered``,
       ``perf_arbiter``, ``perf_get_bandwidth``, ``perf_latency_xlat``, ``perf_bandwidth_xlat``,
       ``perf_ntf_latency``, ``perf_rate_ntf``, ``perf_origin_latency``, ``perf_get_put_bandwidth``
     - The target measurements below.
   * - ``send_basic``
     - Receive rings of 16 slots on six contexts of each node, three of them with records counted
       towards the interrupt (count threshold 1 or 3, or a holdoff). A first send is checked from
       the test's own bookkeeping, every record field and the phase included. Rounds of sends then
       go from node 0 to node 1, from node 1 to node 0 and from node 0 to itself, with random
       source contexts, every combination of the interrupt and requester enables and every
       doorbell presentation order, and forty more go both ways at once. Every ring and new slot
       is compared with the model after each round.
   * - ``send_slverr``
     - Good sends mixed with every refused send shape: a 16-byte beat, one 32-byte beat, AWSIZE 4
       or 3, FIXED, WRAP or reserved burst, AWLEN 2, address bit 5 or bit 0 set, a strobe missing
       in either beat, ``WLAST`` on the first beat or missing on the second, commands 0 to 6 in a
       64-byte burst, the management or bypass bit on a send from a privileged context, a source
       context never enabled, disabled, in teardown or torn down, and the global enable clear.
       Each is answered SLVERR with nothing queued, ``CNT_DB_REJECT`` counts them, B comes in AW
       order and every good send is delivered.
   * - ``send_ring_states``
     - A disabled ring (``RECV_DISABLED``, with the error and requester entries at the origin),
       a full ring (``RECV_FULL``, the refused flag and ``CNT_RECV_FULL``), slots returned and
       sends taken again, base and size writes ignored while the ring is enabled and while a
       record's B is held by the host, drained polled, the ring moved and used again.
   * - ``send_ring_sizes``, ``send_wrap``
     - Rings of 1, 8, 2^14 and 2^15 slots, each made full and one slot short of full through the
       read index, and a one-slot ring returned four times. A four-slot ring through six laps,
       checking slot index and phase on every lap, with refusals on the odd laps.
   * - ``send_s1_marker``, ``send_s2_ntf_full``, ``send_s3_cut``, ``send_s4_move``,
       ``send_s5_queue``
     - The review cases S1 to S5 (see the Design review document). ``send_s1_marker`` tears a
       context down while other contexts send messages whose 16-byte chunks read as valid command
       entries and a marker, and checks every packet that leaves and one outcome per command.
       ``send_s2_ntf_full`` polls every message from the receive ring while the notification ring
       of the same context overflows. ``send_s3_cut`` cuts a send on a one-slot ring with the
       sender's reset and then fails a message write. ``send_s4_move`` disables and moves a ring
       while three sends wait behind a put whose destination walk is held for 4,000 cycles, and
       checks that nothing lands in the old ring after drained. ``send_s5_queue`` fills the
       queue with sends and 16-byte commands while every tag is held, and checks where the
       doorbells stop.
   * - ``send_write_errors``, ``send_irq``
     - A message write and a record write answered with an error: the error record, the NACK and
       the origin's entry, and the notification write error with its forced MSI and the drain.
       MSIs from records under count and holdoff moderation.
   * - ``send_teardown_recv``, ``send_teardown_send``
     - Teardown of the receiving context and of the sending context with sends queued, waiting for
       a tag, in flight and given slots. Each send has one outcome, and the teardown ends.
   * - ``send_reset_node0``, ``send_reset_node1``
     - Reset of each node alone in mid-send traffic both ways, then traffic again, and a send
       doorbell and a receive-ring register access in the first cycle after the reset.
   * - ``send_timeout_nack``
     - A send whose NACK arrives after its timeout. The origin writes ``TIMEOUT`` once and counts
       the late NACK.
   * - ``send_short_put``
     - Puts whose tail comes early, placed on node 1's ingress between sends: four on the header
       flit and two after one and three payload flits. Each is ended as a cut packet with one
       ``READ`` NACK and nothing written.
   * - ``send_random_mixed``
     - Random sends among puts, gets, atomics, immediate puts, notification puts and management
       accesses between both nodes, with memory backpressure, switch delays, host read and write
       errors, rings of random sizes whose read indices a background task advances, and some
       rings disabled. Seeds 1 to 8 queue 500 commands in each of three phases. The longer run
       (seed 9, ``+MIX_COMMANDS=1800 +MIX_TEARDOWNS=2``) queues 1,800 in each phase and, between
       phases, tears down two contexts with their own sends and puts in flight and enables them
       again with a new incarnation.
   * - ``send_latency``, ``send_far_latency``, ``send_record_latency``, ``send_rate``
     - The send target measurements below.
   * - ``recv_record_reg_load``
     - Eight 16-slot receive rings at node 1 take sends while node 1's host holds the B of every
       record. The held B responses then return one per cycle while a read and a write of the
       receive-ring registers are always in flight, each access presented in the cycle after the
       previous one is answered. The first two rounds send six messages to each ring, and the third
       sixteen, so that 128 record B responses return in a row. Every message and record must match
       the model, ``RECV_STATUS[31:16]`` must read 0 after the last B, and drained must read 1 once
       ``RECV_CTRL[0]`` is cleared.
   * - ``get_reply_flood``
     - A get of 1 to 256 bytes goes to a cold local page while node 0's host reads take 77 cycles,
       and 16 to 64 immediate puts are queued right behind it. Their ACKs, and in later rounds 40
       atomic responses or 40 NACKs, reach node 0 while the get's response waits for its walk. The
       get's bytes must equal its source at node 1, and its completer entry must follow the B with
       no error entry. In the last round the walk takes 3,000 cycles and ``TIMEOUT`` is 2, so the
       tag times out after its response was claimed. The claimed response must still be written
       and the one ``TIMEOUT`` entry must follow its B. That round has no replies behind the get.

Seed soak
---------

The tests that draw random traffic, resets, teardowns or timeouts were also run on seeds that
``regression.txt`` does not use, each run started from the ``make tb-build`` binary (no coverage)
as a regression line would start it, for example ``build/tb/obj/Vcw_tb_top +TEST=random_mixed
+SEED=117 +verilator+seed+117 +verilator+rand+reset+2 +NODE0=17 +NODE1=3000``.

.. list-table::
   :header-rows: 1

   * - Tests
     - Seeds and node numbers
     - Runs
     - Result
   * - ``random_traffic``, ``random_errors``, ``random_mixed``, ``random_mixed_errors``,
       ``xlat_random``, ``xlat_inval_race``
     - 101 to 130, each with nodes 0 and 1, 4095 and 2730, and 17 and 3000 (seed 101 with nodes 0
       and 1 twice)
     - 546
     - All passed
   * - 46 further tests: the reset, teardown, timeout, atomic race, ring, moderation, node number,
       walk and egress wait tests
     - 101 (28 of them) and 102 to 121 with nodes 0 and 1, and 102 to 106 also with the two other
       pairs (not for the two node number tests)
     - 1,388
     - 12 failed, all ``reset_ntf0`` or ``reset_ntf1`` (seeds 106, 108, 112, 113, 115 and 117),
       each again on a second run
   * - ``reset_ntf0``, ``reset_ntf1`` after the fixes below
     - 101 to 160, and 101 to 110 also with the two other pairs
     - 160
     - All passed
   * - 11 teardown tests after the fixes
     - 101 to 115
     - 165
     - All passed
   * - The six random tests of the first row after the fixes
     - 131 to 200, and every fifth seed of ``random_mixed``, ``random_mixed_errors`` and
       ``xlat_random`` also with the two other pairs
     - 504
     - All passed
   * - The 46 further tests after the fixes
     - 122 to 131
     - 460
     - All passed
   * - ``reset_ntf0``, ``reset_ntf1`` and 12 teardown tests (``teardown_remote_gets``,
       ``teardown_inbound_drain``, ``teardown_silent``, ``teardown_walk_in_flight``,
       ``teardown_reenable_late``, ``td_queued_origin_errors``, ``cover_aborts``,
       ``ntf_msi_owed_teardown``, ``r3_1_one_end_per_tag``, ``r3_4_all_tags_busy``,
       ``dr2_reenable_nack_in_flight``, ``error_ntf_all``) with the teardown packet rule below
     - 101 to 105
     - 70
     - All passed
   * - ``reset_ntf0``, ``reset_ntf1`` with that rule
     - 106 to 160, and 101 to 110 also with the two other pairs
     - 150
     - All passed
   * - The 31 tests of ``regression.txt`` named ``random_*``, ``reset_*``, ``teardown_*``,
       ``dr*``, ``r3_*``, ``gate_*`` and ``xlat_random``, with that rule
     - 201 to 215 with nodes 0 and 1, and 201 to 205 also with nodes 4095 and 2730
     - 620
     - All passed
   * - ``td_queued_origin_errors``, ``cover_aborts``, ``ntf_msi_owed_teardown``,
       ``error_ntf_all`` with that rule
     - 201 to 215 with nodes 0 and 1, and 201 to 205 also with nodes 4095 and 2730
     - 80
     - All passed

Both ``reset_ntf`` failures were testbench faults, and the design did what the Teardown and
management section specifies. The first traffic phase of the test still had requests for ctx 6 of
the reset node in the network when the test started the teardown of that context. The destination
NACKed those that arrived after the ``TD_CMD`` write with ``CTX_DISABLED``, while the model had
fixed their outcome at the doorbell. The test now waits until ctx 6 has answered every request sent
to it before it starts the teardown. In the second fault a put of the torn-down context had its
tag and had sent its header before the ``TD_CMD`` write, and its tail left after it because its
payload reads were slow. The teardown ended it ``ABORTED`` after the tail, as a busy tag. The model
took a command whose tail had not yet left for a queued one, which must end without a packet, so it
expected no ``ABORTED`` entry. The model now treats such a command as a busy tag once its packet
ends. With these fixes every line of ``regression.txt`` passed except the nine lines that were then
known failures, three of which the notification intake and register issue fixes have since cleared. No design failure was found, so no seed was added to ``regression.txt``.

The model has since been given a tighter teardown packet rule. It takes the B of the ``TD_CMD``
write as the latest start of the teardown and fails a request packet of the torn-down context whose
tag was taken after that B. The pins show this when the previous holder of the tag sent its tail
after the B, when the command is a put whose first payload read was issued after the B, or when an
earlier request packet of the same node shows either of these or had its doorbell after the B. The
last two bounds rest on doc/architecture.rst and not on the interface specification (README, known
issue Model teardown packet rule). A command that had read its payload before the start, or reads
none, and took its tag after the start still passes as a busy tag unless a packet ahead of it shows
a later tag. The last two rows of the table were run with this rule, and so was every line of
``regression.txt`` (194 passed, and the 6 failures are the known issues). In the 240 runs with a
teardown no request packet of a torn-down context left after the B, so the rule never had to refuse
one. In 145 of them a later request packet of the node showed a tag taken after the B, after which
any later packet of the context would have failed. You can see these counts in the line ``teardown
packet rule`` that each run prints at its end. To show that the rule can fail, a test in a copy of
the testbench that is not kept fed the model synthetic request packets of a torn-down context after
the B. The model failed each of four packets, one for a command whose doorbell came after the B, one
for a put whose first payload read came after it, one for a reused tag whose previous holder sent
its tail after it and one behind a put of another context that read its payload after it. It passed
a fifth packet of a busy tag whose read and doorbell came before the teardown.

The last two rows of the table were run after the rule was added, and no seed was added to
``regression.txt`` because none failed. Fourteen of their tests tear down a context and print the
``teardown packet rule`` line. Their 280 runs answered 2,540 ``TD_CMD`` writes. Again no request
packet of a torn-down context left after the B, so the rule refused none. In 53 runs, all of
``reset_ntf0``, ``reset_ntf1`` or ``td_queued_origin_errors``, a later request packet of the node
showed a tag taken after the B. The other teardown tests never reached that state. These runs
therefore show that the rule raises no false failure, but they do not exercise a refusal. Note that
``regression.txt`` lists no stress test.

Measurements
------------

Each measurement prints its figure against the specification's limit and fails when it is missed.
The conditions are those of the interface specification, section Targets and their measurement.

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
     - Immediate puts, 64-byte puts and puts of 32 x k + 257 bytes (k = 1 to 7) at an idle
       destination, translation bypassed and with a TLB hit. The longer puts make a partial first
       chunk, a full chunk and a one-byte last chunk, and every chunk is timed from the second beat
       of the flit that holds its last byte. For even k the last chunk ends in a flit with a pad
       beat.
   * - Final B to the notification's AWVALID, at most 4 cycles
     - ``perf_ntf_latency``
     - Completer entries of an immediate put and a put at the destination, of a notification put
       sent right behind a put of 8 to 300 bytes to the same context, timed from that put's final
       B, and of a get at its origin.
   * - Last ingress beat of a get response to its data write's AWVALID, at most 10 cycles
     - ``perf_origin_latency``
     - 200-byte gets, and gets of 257, 513 and 769 bytes whose response packets arrive back to
       back, at an idle origin, translation bypassed and with a TLB hit. Every packet is timed.
   * - Last ingress beat of an atomic response to the completer entry's AWVALID, at most 10 cycles
     - ``perf_origin_latency``
     - Fetch-adds at an idle origin.
   * - One command every two cycles
     - ``perf_rate``, ``perf_rate_ntf``
     - 10,000 immediate puts from 64 contexts, accepted doorbells per cycle, with notification
       enables clear, and with the completer notification set and the far host taking AW and W in
       every cycle, at each fixed write response latency of 1 to 8 cycles after the last W beat.
       Each latency is a run of its own, chosen by ``+B_LATENCY``, and the test checks at the pins
       that every B comes exactly that many cycles after its last W beat.
   * - 4 KB puts at 90% of 32 bytes per cycle
     - ``perf_bandwidth``, ``perf_bandwidth_xlat``, ``perf_bandwidth_reordered``, and the requester
       testbench's ``throughput_4k``
     - Payload bytes per cycle with 77-cycle host reads, translation bypassed, and with translation
       on and every put on a new page at both ends. ``perf_bandwidth_reordered`` has the host
       return the beats of all open reads in random interleave. It and ``perf_bandwidth`` also
       print the longest idle of node 0's egress while a command waits (``PERF
       egress_idle_with_work``, not a limit).
   * - 4 KB gets at 90% of 32 bytes per cycle
     - ``perf_get_bandwidth``, ``perf_get_put_bandwidth``
     - Get response payload bytes per cycle at node 0's ingress, 4 KB gets served by node 1 with
       77-cycle host reads and translation bypassed. ``perf_get_put_bandwidth`` runs the same gets
       with 4 KB puts from node 0 to node 1 at the same time and also counts the put payload at
       node 1's ingress. The puts travel opposite to the get data, because both streams on one link
       could not reach 90% each. Both tests are known failures (``dv/tests/known_issues.txt``).
   * - Holdoff MSI at most 32 + A x (W + 4) + 16 x W cycles after its deadline
     - ``ntf_holdoff_bound``
     - The test takes the MSI's ``m_axi_awvalid``, places the deadline from the
       ``m_axi_awvalid`` of the latest entry that may have started the period and a time base
       started when reset ends, and takes A (contexts armed at once) and W as their largest values
       over the whole run. Its W runs from a notification write's AW handshake to its B, so it
       leaves out the 32 cycles of arbitration and the cycles of waiting for AWREADY, which the
       specification counts.
   * - Register read 2 cycles after AR, B 2 cycles after AW and W, ring, interrupt and MSI
       registers within 16 cycles
     - ``release_registers``
     - A monitor on node 1's register pins times every access of the test, about 300 in all, and
       prints the ``PERF register_read`` and ``PERF ring_register`` lines.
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
   * - Send, last doorbell W handshake to the first egress beat, at most 10 cycles
     - ``send_latency``
     - Nine idle sends from node 0 to node 1, three each with AW first, AW and W together, and W
       three cycles first, from the second W handshake to the first egress beat.
   * - Last ingress beat of a send to its message write's AWVALID, at most 10 cycles
     - ``send_far_latency``
     - The same nine sends, from the SEND packet's last beat at node 1's ingress to the message
       write's ``m_axi_awvalid``. This is also review row S6.
   * - Final B of a send's message write to its record's AWVALID, at most 4 cycles
     - ``send_record_latency``
     - The same nine sends, from the message write's B to the record's ``m_axi_awvalid``.
   * - One send every four cycles
     - ``send_rate``
     - 10,000 sends from contexts 0 to 63 at node 0 to contexts 0 to 63 at node 1, every ring 256
       slots, port unthrottled, accepted sends (second W handshake) per cycle from the first to
       the last acceptance.

Requirements and their tests
----------------------------

Every feature and figure of the requirements for release 1.0 is listed here with the two-node tests
that check it against the reference model or a stated limit. A test that only drives traffic is not
named. The invariants marked "every test" are checked by the scoreboard and the end-of-test checks
(``final_checks``) of every two-node run.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Tests
     - What is checked
   * - 256 user contexts
     - ``release_high_contexts``, ``random_traffic``, ``perf_rate``
     - Contexts 192 to 255 carry every command with every notification, and 64 contexts carry
       random traffic. Packets, memory and ring entries match the model.
   * - 4,096 nodes
     - ``nodes_4095_2730``, ``nodes_0_4095``, ``nodes_absent``
     - Traffic between nodes numbered 4095 and 2730, and 0 and 4095, matches the model, with every
       12-bit node field of the packets and entries checked, and a command to an absent number ends
       with ``TIMEOUT``. The tests that build headers or check node fields by hand
       (``ntf_basic``, ``mgmt_put_get``, ``node_disabled``, ``foreign_request``, ``first_cycle``,
       ``first_cycle_get``, ``release_registers``, ``release_unsupported``, ``ring_high_top`` and
       ``walks_full_faults``) take the node numbers of the run and are listed a second time with
       ``+NODE0=4095 +NODE1=2730``. Every other test runs on nodes 0 and 1. The testbench has two
       nodes, so no test runs traffic among three or more.
   * - Put, get, immediate put, notification put and the three atomics, each from one 16-byte
       posted store
     - ``put_sizes``, ``imm_put``, ``get_sizes``, ``atomics``, ``ntf_basic``
     - Every packet, memory image and ring entry is compared with the model, over every size class
       and alignment.
   * - Doorbell address and data fields (destination node and context, source context,
       management, interrupt, bypass, command, three notification enables)
     - ``db_violations``, ``ntf_basic``, ``mgmt_put_get``, ``xlat_basic``, ``irq_moderation_count``
     - The model decodes every field from the doorbell and predicts the packet header, the
       translation, the notifications and the MSIs that follow from it.
   * - Doorbell slave: one fully strobed 16-byte beat in a 2^43-byte window, SLVERR for anything
       else, source context checked against the page
     - ``db_violations``, ``db_wlast_clear``, ``first_cycle``
     - Every burst, size, strobe, ``WLAST``, alignment and rights violation is answered SLVERR with
       nothing queued and counted in ``CNT_DB_REJECT``. Reads return ARLEN+1 SLVERR beats of zero.
       Address bits [47:43] are ignored.
   * - One shared 512-entry command queue, AWREADY low when full, nothing dropped
     - ``queue_full``
     - 600 doorbells from 64 contexts with egress blocked. At least 512 are accepted, AWREADY then
       stays low, and every accepted command completes once egress is released.
   * - One new operation every two cycles
     - ``perf_rate``, ``perf_rate_ntf``
     - 10,000 immediate puts from 64 contexts must reach 0.5 accepted doorbells per cycle.
   * - Requester: packets, 256-byte payload bursts, 32 in flight, header ahead of the payload,
       beats reordered by AXI ID
     - ``put_sizes``, ``random_traffic``, ``release_payload_bursts``
     - Payload bytes match the source for every alignment with R beats returned out of order. A
       4 KB put is read in 16 aligned 256-byte bursts, its header leaves before the last payload
       beat, and long reads keep all 32 read IDs busy.
   * - Host master: 256-bit AXI4, 48-bit addresses, at most 32 reads outstanding, bursts of at
       most 8 beats within 256 bytes
     - Every test, ``release_payload_bursts``, ``release_high_contexts``, ``ring_high_top``,
       ``ring_high_bits``
     - The host memory model fails a 33rd outstanding read, a read ID outside the pool and a wrong
       size or burst type. The release tests check every AR and AW against the 8-beat and
       256-byte rules and place payload, atomic words and MSIs above address bit 43. The ring
       tests place rings and MSIs up to the top of the 48-bit space.
   * - Get tracker: 256 tags, per-tag timeout, late responses discarded
     - ``r3_4_all_tags_busy``, ``get_after_timeout``, ``dr3_timeout_reserved``,
       ``dr3_timeout_walk_in_flight``, ``stale_get``, ``timeout_units``
     - 256 gets hold every tag and the 257th waits. A timed-out get ends once with ``TIMEOUT``,
       its late responses are dropped and counted, and the tag is reused safely. The timeout
       expires within one unit before and two units after ``TIMEOUT`` x 256 cycles from the
       request's tail, a reply one unit early completes, and 0 disables the timeout.
   * - Responder: streamed get responses, 64-bit fetch-add and swap, 32-bit compare-and-swap,
       serialized per address by the hazard table
     - ``get_sizes``, ``atomics``, ``cas_race``, ``dr10_amo_put_word``, ``gate_same_word``,
       ``gate_sweep``, ``gate_last_b_sweep``
     - Get data, old values and final words match the model, and every atomic word fits one
       serial order.
   * - Completer: put and response data written, notification only after every B of its
       operation
     - Every test, ``dr7_put_then_ntf_put``, ``perf_ntf_latency``, ``scoreboard_held_w``
     - The scoreboard fails an entry whose AW comes before the B of any data write of its
       operation or of an older put from the same origin.
   * - Translation: own NLA space, one memory read per miss, 4 KB pages, owner and read and write
       checks
     - ``xlat_basic``, ``xlat_random``, ``xlat_walk_error``, ``release_tlb_capacity``
     - Every access uses the frame the table model predicts, faults end with ``XLAT_FAULT``, and
       each missing page costs exactly one table read.
   * - Operations of at most 4 KB that never cross a page, so one translation each
     - ``origin_errors``, ``first_error_exact``, ``put_sizes``, ``get_sizes``
     - A length above 4,096 ends with ``BAD_LENGTH`` and a range over a page end with
       ``PAGE_CROSS`` at the origin, with nothing sent. Puts and gets that end at the page end
       complete.
   * - TLB of 1,024 entries in 4 ways
     - ``release_tlb_capacity``
     - 1,024 pages, four to a set, are all held: the second pass makes no table read.
   * - Two-cycle TLB hit
     - ``perf_latency_xlat``, ``make tlb-test`` (``hit_latency``)
     - The pins cannot show the lookup. The unit testbench checks 2 cycles on every hit, and
       ``perf_latency_xlat`` holds the destination path with a hit to 10 cycles.
   * - Eight misses in flight with hit under miss
     - ``release_tlb_walks``, ``walks_seven_busy``, ``walks_full_stall``
     - The number of table reads in flight must reach eight and never exceed it. While a walk is
       free, or no miss waits for one, a hit at another client must read its payload before any
       walk returns. Behind a miss that found all eight busy, it may wait for the first return and
       must read its payload before the second. ``walks_seven_busy`` and ``walks_full_stall`` are
       known failures, because a get that hits waits in the request VC behind puts whose
       destination walks are open. ``release_tlb_walks`` passes.
   * - Invalidation completes only when no operation holds the old translation
     - ``xlat_inval_race``, ``tlb_join_stale_walk``, ``tlb_join_returning_walk``,
       ``tlb_sweep_lookup_ahead``, ``tlb_inval_fill_same_cycle``, ``inv_busy_slverr``,
       ``inv_cmd_kind3``
     - The invalidation scoreboard fails any access to an old frame that starts or ends in or after
       the RVALID cycle of the first ``INV_STATUS`` read that shows done. ``inv_cmd_kind3`` checks
       that kind 3 invalidates every entry whatever its context and page fields say.
   * - Notifications at the requester, the responder and the completer
     - ``ntf_basic``, ``error_ntf_all``, ``mgmt_entries``
     - Each kind of entry for each command both ways, written when its enable bit is set and
       compared with the model, and the error entry of each origin error, NACK code, timeout and
       ``ABORTED``.
   * - Requester and responder notifications written after the event they report (the source
       read for a put, so the buffer can be reused, otherwise the packet's tail handed to the
       network port, where at most its last two flits may still wait for a credit)
     - ``ntf_event_order``
     - Each entry's AWVALID must come after the last payload read beat of its put, or after the
       tail of its request or last response packet on the egress pins. That is stricter than the
       rule, which lets the last two flits wait in the network port for a credit, and it holds in
       the test's cases, also while the test holds a node's egress.
   * - Notification ring of 128-bit entries per context
     - ``ntf_basic``, ``error_ntf_all``, ``dr6_read_index_race``, ``ring_high_top``,
       ``ring_high_bits``
     - Every entry's address, fields and phase match the model, with ``RING_READ`` written while
       entries stream in. The model finds each entry's ring from the ring registers, so rings can
       be placed anywhere in the 48-bit space, up to the slot at 0xffff_ffff_fff0.
   * - Ring overflow flags the context and drops the entry without stalling
     - ``ntf_ring_fill_gets``, ``ring_high_top``
     - 40 gets into an 8-entry ring. ``CNT_OVERFLOW`` is 32, ``RING_STATUS[0]`` sets, every get
       completes, and entries flow again after ``RING_READ`` moves. A full ring at the top of the
       address space drops exactly the entries that find it full.
   * - Interrupt moderation by count and holdoff timer
     - ``irq_moderation_count``, ``irq_moderation_holdoff``, ``ntf_holdoff_bound``,
       ``ntf_write_error``, ``ntf_msi_retry_burst``, ``ntf_entry_error_burst``,
       ``ntf_entry_error_burst_count``, ``ntf_msi_owed_teardown``, ``ntf_teardown_failed_entry``,
       ``ntf_threshold_lowered``, ``ntf_holdoff_cancel``, ``ntf_pending_saturate``,
       ``ntf_msi_addr_sampled``, ``ntf_count_holdoff_load``
     - Every MSI is predicted by the model and must follow the B of its entry. Holdoff MSIs are
       checked against the specification's bound, also on contexts that have a count threshold as
       well, under traffic from both nodes. The MSIs owed after failed entry and MSI writes
       are counted from the pins during bursts of entries and across a teardown. The rules that
       the notification engine settles are tested one by one: a lowered threshold taking effect at
       the next interrupting entry, a holdoff of 0 cancelling the timer while the entries stay
       pending, the pending count saturating at 0xffff, and ``MSI_ADDR`` sampled at the decision of
       a count MSI.
   * - Notification intake stops while 508 entry writes or 508 MSIs wait for their B
     - ``ntf_open_write_limit``, ``ntf_open_write_limit_cmp``, ``ntf_open_msi_limit``
     - The open entry writes and MSIs are counted at node 1's host pins from AW handshake to B
       while the host holds the B responses, and every entry and MSI must follow once they return.
       The notification checker counts them from their push to their B in every run and asserts
       that neither count exceeds 508 (``a_entry_open_limit``, ``a_msi_open_limit``).
   * - Network port: 64-byte flits, request and response VCs, credits, framing and arbitration
     - Every test, ``foreign_request``, ``perf_egress_wait``, ``partner_credits``, ``queue_full``
     - The model parses every egress beat and the switch fails a flit sent without credit. Every
       credit must be back at the end of each run. With credits withheld, each VC must use exactly
       the partner's count.
   * - Parameters ``DB_ID_W``, ``PARTNER_REQ_FLITS`` and ``PARTNER_RSP_FLITS``
     - The tests of ``dv/tests/cases/params.txt`` in ``make tb-param-test``
     - The same checks at ``DB_ID_W`` 10, ``PARTNER_REQ_FLITS`` 16 and ``PARTNER_RSP_FLITS`` 32. The
       doorbell driver checks every ``BID`` and ``RID`` at the full width, and ``queue_full``
       sends 600 doorbells from one node, so the IDs reach bit 9.
   * - Privileged check for remote management access
     - ``mgmt_put_get``, ``mgmt_put``, ``mgmt_entries``, ``db_violations``
     - Allowed management puts and gets change and read registers and write their completer and
       responder entries when enabled. Unprivileged sources are refused at the decoder, and
       unprivileged packets or contexts are NACKed ``MGMT_DENIED``.
   * - Remote register accesses against the local AXI4-Lite slave
     - ``rules_mgmt_race``, ``rules_mgmt_race_latency``, ``rules_mgmt_ring_race``
     - Management puts and gets against local writes and reads of one register in the same
       cycles. The final value is one of the two writes, every read fits one order, and every
       local access to a global register is answered in 2 cycles. ``rules_mgmt_ring_race`` sweeps
       a local ring register against a remote global register, a local global register against
       a remote MSI register, and both sides on one ``IRQ_MOD``, with every local answer within
       its limit and every management access ending with an ACK or response and its requester
       entry.
   * - Fault containment, error notifications and remote NACKs with their codes
     - ``origin_errors``, ``nack_errors``, ``nack_write``, ``read_error_first``,
       ``read_error_late``, ``error_ntf_all``, ``random_errors``, ``random_mixed_errors``,
       ``cover_refusals``, ``release_unsupported``, ``first_error_exact``
     - Each failing command ends with one error entry with the predicted code, the others
       complete, and counters and the first-error capture match the model. ``first_error_exact``
       checks the capture of each error code the origin can be made to raise, with its address.
   * - Teardown aborts queued commands and drains outstanding gets
     - ``cover_aborts``, ``teardown_remote_gets``, ``teardown_silent``, ``teardown_inbound_drain``,
       ``r3_1_one_end_per_tag``, ``r3_4_all_tags_busy``, ``td_queued_origin_errors``,
       ``ntf_teardown_failed_entry``
     - Queued and outstanding commands end ``ABORTED`` once, queued commands that would fail at
       the origin included, and the teardown completes with ``TIMEOUT`` 0 and the peer silent. A
       teardown of a context that owes the MSI of a failed entry ends, and that MSI is sent before
       the context is enabled again.
   * - Register file
     - ``release_registers``, ``release_register_strobes``, ``reg_reset``, ``rules_counter_clear``,
       ``rules_err_clear``, ``rules_capture_priority``, ``rules_td_end``, ``rules_inv_done``,
       ``rules_done_read``, every test
     - The map, responses, field widths, byte strobes, reset values and response times of the
       specification, and the rules for a clear, a write or a second error that meets an event in
       the same cycle, swept across the event. Every run ends by comparing every counter and the
       first-error capture with the model. Counter saturation is not tested, because a counter
       would need 2^32 events.
   * - No port accepts a transfer in reset
     - ``release_reset_ports``, ``reg_reset``
     - Every READY and valid output of the node in reset is low from its second reset cycle.
   * - Each reset alone, in mid-traffic, and an access in the first cycle after it
     - ``reset_node0``, ``reset_node1``, ``reset_busy0``, ``reset_busy1``, ``reset_gets0``,
       ``reset_gets1``, ``xlat_reset0``, ``xlat_reset1``, ``reset_ntf0``, ``reset_ntf1``,
       ``reset_mid_burst``, ``first_cycle``, ``first_cycle_get``, ``first_cycle_xlat``,
       ``first_cycle_ntf``
     - The surviving node drains, cut packets are counted, and traffic after the reset matches
       the model.
   * - Every accepted command yields exactly one completion or error notification
     - Every test
     - Each ring entry is matched to one command, and each command must have its one outcome at
       the end.
   * - Destination bytes equal source bytes
     - Every test
     - The final memory images of both nodes must equal the model's byte for byte.
   * - No notification before its data is acknowledged
     - Every test, ``scoreboard_held_w``
     - Checked from the B, AW and W pins, every write over its strobed bytes, including writes whose
       W comes after the entry's AWVALID.
   * - Atomics linearizable per address
     - Every test, ``cas_race``, ``dr10_amo_put_word``
     - Old values and final words must fit one serial order per word.
   * - No access uses a translation after its invalidation completes
     - Every test with translation on, ``xlat_inval_race``
     - The invalidation scoreboard, with completion bounded by the RVALID of the first
       ``INV_STATUS`` read that shows done, and the old accesses that end in the 5 cycles it cannot
       order counted in the log.
   * - Corner cases: a ring filling while gets stream in, an invalidation racing a translated
       operation, a get response after its timeout, compare-and-swaps from two nodes on one word in
       consecutive cycles, teardown with gets outstanding remotely
     - ``ntf_ring_fill_gets``, ``xlat_inval_race``, ``get_after_timeout``, ``cas_race``,
       ``teardown_remote_gets``
     - As in the rows above.
   * - Immediate put, doorbell W handshake to first egress beat, 10 cycles
     - ``perf_latency``
     - Measured with AW first, together and W three cycles early.
   * - Last ingress beat to the data write's AWVALID, 10 cycles with a TLB hit
     - ``perf_latency_xlat``, ``perf_latency``
     - Measured with a hit and with translation bypassed, for every chunk of puts that have a full
       chunk before a one-byte last chunk.
   * - Final B to the notification's AWVALID, 4 cycles
     - ``perf_ntf_latency``
     - Measured for a put, an immediate put and a notification put behind a put at the
       destination, and a get at its origin.
   * - 4 KB puts at 90% of the port with 77-cycle host reads
     - ``perf_bandwidth``, ``perf_bandwidth_xlat``, ``perf_bandwidth_reordered``
     - Payload bytes per cycle, translation bypassed and on, and with reads returned out of order.
   * - A send/receive small-message engine sharing the context table
     - ``send_basic``, ``send_ring_states``, ``send_random_mixed`` and the send tests above
     - Every slot's message and record, every refusal and every origin entry of a send match the
       model. The doorbell, queue, requester, completer, receive unit and notification engine
       checkers run in every test.
   * - Egress arbiter wait at most 64 cycles under full random backpressure
     - ``perf_egress_wait``, ``perf_egress_wait_slow``, every test
     - The network port's checker asserts the limit in every run, and the egress tests also
       measure it from the pins.
   * - One 384 MHz clock on ASAP7
     - ``make synth``, ``make pnr``
     - Not a simulation test. The README gives the slack and which layouts are done.

Send and receive, the first of the later hardware features of the requirements, is built. The
others (triggered operations, barrier and reduction offload, 2 MB pages, selective retransmission)
are not.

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

Coverage
--------

``make test`` builds every testbench under ``build/cov`` with Verilator's ``--coverage-line`` and
``--coverage-user``, and each run writes its own data file into ``build/cov/data``. The same runs
serve the tests and the coverage, so no testbench is built or run twice. ``make coverage`` then
checks that every case of the four lists left a data file, parses every line of every file, merges
them with ``verilator_coverage`` into ``build/cov/report/merged.dat``, writes the annotated sources
to ``build/cov/report/annotated`` and prints the figures per unit (each folder of ``rtl/``) and for
the whole of ``rtl/``. The script is ``dv/cover/cov_report.py``. It fails on a missing data file, a
line it cannot parse, a unit without data, an exclusion that matches no point, a cover point not hit
or a figure below its target. The points never reached are listed in
``build/cov/report/missed.txt``. ``make tb-build`` keeps a build without coverage in ``build/tb``
for single test runs, and the mutant copies use the coverage builds.

Points
~~~~~~

Verilator 5.052 places these points. Only points in files under ``rtl/`` count, because
``dv/cover/cw_cover.vlt`` turns line coverage off for the testbenches, checkers and cover modules.
A point is summed over the instances of its module and over the testbenches, so it counts as hit
when any run reaches it in either node or in a unit testbench.

.. list-table::
   :header-rows: 1

   * - Type
     - Option
     - Placed on
   * - ``line``
     - ``--coverage-line``
     - Each statement block of an ``always`` or ``initial`` block. Each arm of an ``if`` whose
       ``else`` is another ``if`` (an ``if`` / ``else if`` / ``else`` chain, the last ``else``
       included). Each ``case`` item, ``default`` included.
   * - ``branch``
     - ``--coverage-line``
     - Both arms of every other ``if``, with an ``else`` point even when the source has no
       ``else``. Both arms of every ``?:`` operator, in continuous assignments too.
   * - ``user``
     - ``--coverage-user``
     - Each ``cover property``, counting the clock edges at which it holds.
   * - ``expr``
     - ``--coverage-expr``
     - Each combination of the terms of a condition that decides it. Not enabled, and not part of
       the figures.

A continuous assignment without ``?:`` has no point. The line figure is the share of ``line``
points hit and the branch figure the share of ``branch`` points hit, each after exclusions. Both
targets are 90% of the whole of ``rtl/``.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cover/exclusions.txt`` with the source line, the point type and
the reason. An excluded point leaves the figures and is counted in the report's ``excl`` columns.

Cover points
~~~~~~~~~~~~

The cover points are concurrent ``cover property`` statements in modules bound from
``dv/cover/``. They read the top's pins and the units' ports where that expresses the point, and
internal signals only for the TLB, notification pipeline, hazard table and teardown sequencer. The
two-node testbench binds all of them, and the translation unit and notification engine testbenches
bind the modules of their own unit.

``cw_send_cov`` reads the wires between the doorbell decoder, the command queue, the requester,
the completer and the notification engine. ``cw_rcv_cov`` reads only the ports of the receive unit
and follows each ring from them. The enable is taken from ``RECV_CTRL`` writes and teardown starts.
The records owed are counted from accepted slot answers and record B reports, which gives a lower
bound of the unit's own count, so a write counted as made on a ring that owes records never met a
drained ring. A ring counts as drained once a ``RECV_STATUS`` read, made while the ring was
disabled and after it was seen owing records, returns drained, and it stays so until the next
enable. A refused flag counts as set from its ``RECV_FULL`` answer, unless a clear was written
while that request was in flight. Each of these points is counted one cycle after the edge at
which it is decided.

.. list-table::
   :header-rows: 1

   * - Module (bound to)
     - Points
   * - ``cw_rma_cov`` (``cw_rma``)
     - Each command with success (its completer entry) and with each error code it can get, each
       notification kind, a ring overflow, abort flits out and in, a full command queue holding
       ``AWREADY`` low, and a reset of each node with traffic on its pins.
   * - ``cw_ntf_cov`` (``cw_ntf_pipe``)
     - A notification dropped on a full ring, an MSI by count and an MSI by holdoff.
   * - ``cw_tlb_cov`` (``cw_tlb``)
     - Hit, miss, join, hit under miss, walk fault, eight walks in flight and each invalidation
       kind.
   * - ``cw_rsp_cov`` (``cw_rsp_amo``)
     - A hazard-table hit, the write gate holding a completer write, compare-and-swap success and
       failure.
   * - ``cw_net_cov`` (``cw_net``)
     - Zero credits on each VC with a packet waiting for it.
   * - ``cw_reg_cov`` (``cw_reg``)
     - A late and a stale reply dropped, a management put and a management get.
   * - ``cw_td_cov`` (``cw_reg_td``)
     - The start and end of a teardown, the marker sent, and a wait on each condition of the
       finish (marker, tags, inbound work, notifications).
   * - ``cw_send_cov`` (``cw_rma``)
     - Each queue entry kind taken by the requester (command, send data, teardown marker), a
       send's first W beat held until the queue has its other three entries free, a delivered
       record, an error record of a cut packet (``READ``) and of a failed message write
       (``WRITE``), and a record that counts towards the interrupt.
   * - ``cw_rcv_cov`` (``cw_rcv``)
     - Each refusal (``RECV_DISABLED``, ``RECV_FULL``), a write that clears a set refused flag, a
       wrap to slot 0 with each flip of the phase, a slot request or register operation taken one
       or two cycles after a record report of its context, a base or size write on a disabled ring
       that still owes records, and one after such a ring has read drained.

The error codes each command can get are these. ``UNSUPPORTED`` is left out because a correct
origin never sends such a packet, and ``NTF_WRITE`` never appears in an entry.

.. list-table::
   :header-rows: 1

   * - Command
     - Error codes
   * - Put
     - ``BAD_LENGTH``, ``PAGE_CROSS``, ``XLAT_FAULT``, ``READ``, ``WRITE``, ``TIMEOUT``,
       ``ABORTED``, ``CTX_DISABLED``, ``NODE_DISABLED``
   * - Get
     - As a put, and ``MGMT_DENIED``
   * - Immediate put
     - ``BAD_LENGTH``, ``XLAT_FAULT``, ``WRITE``, ``TIMEOUT``, ``ABORTED``, ``CTX_DISABLED``,
       ``MGMT_DENIED``, ``NODE_DISABLED``
   * - Notification put
     - ``TIMEOUT``, ``ABORTED``, ``CTX_DISABLED``, ``NODE_DISABLED``
   * - Fetch-add, swap, compare-and-swap
     - ``BAD_ALIGN``, ``XLAT_FAULT``, ``READ``, ``WRITE``, ``TIMEOUT``, ``ABORTED``,
       ``CTX_DISABLED``, ``NODE_DISABLED``

The tests of ``dv/tests/cw_tb_cover.svh`` reach points that no other test reaches.
``cover_timeouts`` times out an immediate put, a notification put, a swap and a compare-and-swap.
``cover_aborts`` queues six rounds of every command kind on a context behind a stalled put and
tears the context down, so the last rounds end ``ABORTED``. ``cover_refusals`` sends a
notification put, a swap and a compare-and-swap to a disabled context, and atomics to words whose
read or write fails at the destination.
``cover_slot_burst`` holds the B of every receive record at node 1 while 24 sends fill a ring,
and holds 24 more sends at the switch. It then lets both go, so that the record reports arrive
while the slot requests of the sends are taken, and the returned counts of reports one and two
cycles old are forwarded into them. The receive unit counts reports outside its ring pipeline,
and a slot request comes at most every fourth cycle, so slots are no longer given to one context
in consecutive cycles, and the plan has no point for that. It checks that the ring owes the 24 records while they are held, every slot's message and
record, drained after the burst, and the counters of both nodes, and it repeats this four times
with the sends released 0, 8, 16 and 24 cycles ahead of the B.

Results
~~~~~~~

``make test`` followed by ``make coverage`` in the CI run of the release measured these figures,
with all 117 cover points of the plan hit. Two line points are excluded.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points hit
     - Branch points hit
   * - ``axm``
     - 16 of 16 (100%)
     - 36 of 36 (100%)
   * - ``cmdq``
     - 2 of 2 (100%)
     - 4 of 4 (100%)
   * - ``cmp``
     - 128 of 133 (96.2%)
     - 225 of 232 (97.0%)
   * - ``common``
     - 59 of 59 (100%)
     - 122 of 122 (100%)
   * - ``db``
     - 17 of 17 (100%)
     - 37 of 38 (97.4%)
   * - ``gtrk``
     - 58 of 58 (100%)
     - 188 of 190 (98.9%)
   * - ``net``
     - 37 of 38 (97.4%)
     - 71 of 74 (95.9%)
   * - ``ntf``
     - 43 of 43 (100%)
     - 106 of 106 (100%)
   * - ``rcv``
     - 26 of 26 (100%)
     - 44 of 44 (100%)
   * - ``reg``
     - 123 of 123 (100%)
     - 110 of 112 (98.2%)
   * - ``req``
     - 78 of 79 (98.7%)
     - 140 of 140 (100%)
   * - ``rsp``
     - 134 of 135 (99.3%)
     - 206 of 206 (100%)
   * - ``tlb``
     - 69 of 69 (100%)
     - 106 of 106 (100%)
   * - all of ``rtl/``
     - 790 of 798 (99.0%)
     - 1,395 of 1,410 (98.9%)

The points never reached include the responder's ``PAGE_CROSS`` check, which a correct origin never
lets a request reach, the saturation of the pending interrupt count at 0xffff and of a tag's timeout
age, and the ``default`` arm of the completer response lane's write state machine. Of the 23 points
missed in the release run (``build/cov/report/missed.txt``), 12 are in the completer's parse and
write engine, among them the write engine's arms for a stray beat and for a head inside a packet,
which a well-formed packet never has.

The 16 points of ``cw_send_cov`` and ``cw_rcv_cov`` are hit in the full ``make test`` of the CI
run above. They were first measured on the send tests of ``regression.txt`` and
``cover_slot_burst`` alone, run from the ``make cov-tb-build`` binary, which hit 63 of the 117
points, these 16 among them. The tests below hit each point in that measurement, leaving out the
send tests that then failed on the reference model.

.. list-table::
   :header-rows: 1

   * - Point
     - Passing tests that hit it
   * - ``queue_command``, ``queue_send_data``, ``record_delivered``
     - Every send test
   * - ``queue_marker``
     - ``send_slverr``, ``send_s5_queue``, ``send_teardown_recv``
   * - ``send_waits_for_queue``
     - ``send_s5_queue``
   * - ``record_error_read``
     - ``send_s3_cut``, ``send_reset_node0``, ``send_reset_node1``
   * - ``record_error_write``
     - ``send_write_errors``, ``send_irq``, ``send_s3_cut``, ``send_random_mixed`` seed 2
   * - ``record_interrupt``
     - ``send_basic``, ``send_irq``, ``send_s2_ntf_full``, ``send_wrap`` and others
   * - ``recv_disabled``
     - ``send_ring_states``, ``send_s4_move``, ``send_teardown_recv``, ``send_random_mixed`` seed 2
   * - ``recv_full``
     - ``send_ring_states``, ``send_ring_sizes``, ``send_wrap``, ``send_s3_cut`` and others
   * - ``refused_flag_clear``
     - ``send_ring_states``
   * - ``ring_wrap_phase_clear``, ``ring_wrap_phase_set``
     - ``send_wrap``, ``send_ring_sizes``, ``send_s2_ntf_full``, ``send_s3_cut`` and others
   * - ``report_then_op``
     - ``cover_slot_burst``, ``recv_record_reg_load``
   * - ``move_ignored_not_drained``, ``move_after_drain``
     - ``send_ring_states``, ``send_s4_move``

Coverage counters and cover modules add no state that the design reads. The ``PERF`` lines of
``perf_latency``, ``perf_rate``, ``perf_bandwidth``, ``perf_ntf_latency`` and ``perf_latency_xlat``
are identical in the builds with and without coverage. ``perf_arbiter`` draws random traffic, and
it draws the same traffic in both builds. Its logs from the ``make tb-build`` binary and from the
coverage build of ``make test`` agree line for line apart from Verilator's closing report. The
specification's limit of 64 cycles applies to the first two figures:

.. list-table::
   :header-rows: 1

   * - Seed
     - ``egress_request_starve``
     - ``egress_reply_wait``
     - ``egress_idle_with_work``
     - ACKs at node 0 and node 1
   * - 1
     - 20 cycles
     - 7 cycles
     - 239 cycles
     - 199 and 201
   * - 2
     - 14 cycles
     - 6 cycles
     - 101 cycles
     - 212 and 188

The simulation CPU time of the perf tests is the same with and without coverage within the noise of
the machine, and the cost of coverage is in the builds.

The two-node tests make every random draw in a statement of its own, into a named variable, because
SystemVerilog does not define the order in which the arguments of a call or the operands of an
expression are evaluated, and two draws in one call could be swapped by another build. Keep to this
when you add a test. A draw in the condition of ``?:``, ``&&`` or ``||`` and one in the operand it
selects are ordered by the language and may share an expression. ``random_word``, ``random_beat``,
``random_mem_timing``, ``random_switch_delays`` and ``random_ntf_put`` make their draws in a fixed
order for the common cases.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal``, two at a time, and prints one line per
proof with its name, engine, result and reach (``full`` for an unbounded proof, otherwise the depth
in cycles), then ``N passed, N failed``. A failed, undecided or broken proof, or a missing ``sby``,
fails the target. The work directories and logs are placed in ``build/formal``. The whole target
took about 2 minutes on 2 cores (``taskset -c 0,1 make formal``) before the receive unit proof was
added. With it, ``make formal`` took 4.8 minutes on a machine shared with other work (load average
about 23 on 8 cores), 4.3 of them in the receive unit proof, and no run on an idle machine has been
timed since.

Each proof runs one unit in a small harness (``dv/formal/cw_<unit>_fv.sv``). The harness starts in
reset and constrains the inputs the way the neighbouring units drive them, for example a credit only
for a flit the partner holds, or a B only for a write that was issued. The properties are kept in
bound checkers (``dv/checkers/cw_<unit>_prop_chk.sv``). Under the ``FORMAL`` define each property is
a clocked assertion of one expression, because Yosys accepts no implication or sequence. Otherwise
the same property is a concurrent assertion, and it runs in every two-node test. A property has the
same name in both forms.

Proofs run at small sizes. Queue depths and credit counts are parameters of the harness. The
completer's slot count, the TLB's set count, the hazard table's entry count, the get tracker's tag
count, the context count and the receive ring size field are set through six defines that you must
leave unset in every other build, apart from the reduced layout builds of ``syn/config.mk``, which
set the completer's slot count and the hazard table's entry count. The tag define also narrows the
tag field, and the context define the context fields, so each is only for a proof of the get tracker
or the receive unit alone.

.. list-table::
   :header-rows: 1

   * - Define
     - Shipped
     - In the proof
   * - ``CW_CMP_SLOTS_SIZE``
     - 64
     - 2
   * - ``CW_TLB_SET_W_SIZE``
     - 8 (256 sets)
     - 1 (2 sets)
   * - ``CW_HAZ_INDEX_W_SIZE``
     - 3 (8 entries)
     - 2 (4 entries)
   * - ``CW_TAG_W_SIZE``
     - 8 (256 tags)
     - 2 (4 tags)
   * - ``CW_CTX_W_SIZE``
     - 8 (256 contexts)
     - 1 (2 contexts)
   * - ``CW_RECV_LOG_W_SIZE``
     - 4 (rings up to 2^15 slots, 16-bit indices)
     - 2 (rings up to 8 slots, 4-bit indices)

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - What they state
     - Size
     - Reach
   * - ``cmdq``
     - ``cmdq_pop_nonempty``, ``cmdq_pop_order``, ``cmdq_head_wait``, ``cmdq_space_full``,
       ``cmdq_space_open``, ``cmdq_space_send_full``, ``cmdq_space_send_open``,
       ``cmdq_send_push_run``, ``cmdq_send_push_owned``, ``cmdq_send_pop_run``,
       ``cmdq_send_pop_owned``, ``cmdq_marker_kept``
     - Every entry pops once, in push order, and the head is valid within 3 cycles of an entry
       being stored. ``s_space`` is low whenever reservations and entries fill the queue, so the
       decoder holds AWREADY low, and high otherwise, and ``s_space_send`` likewise for the three
       further entries of a send. A send command entry is followed by exactly three send data
       entries, pushed in the next three cycles and popped as the next three entries, a send data
       entry appears nowhere else, and a pushed marker pops as a marker.
     - Depth 4, which puts an entry through the RAM
     - full (pdr)
   * - ``axm_rd``
     - ``axm_rd_id_unique``
     - No AR carries an ID whose last R beat has not been seen.
     - 32 IDs, 3 clients
     - full (pdr)
   * - ``net_vc_arb``
     - ``net_credit_bound``, ``net_flit_credit``
     - The flits held by the partner never exceed its buffer, and no flit starts without a credit.
     - 4 request and 2 response credits
     - full (pdr)
   * - ``net_credit_ret``
     - ``net_credit_extra``, ``net_credit_return``, ``net_credit_turn``
     - Every credit returned pays for a freed flit. While a credit is owed one leaves every cycle,
       and a VC that is owed waits at most one cycle behind the other.
     - 4 and 2 flits
     - full (pdr)
   * - ``cmp_slot``
     - ``cmp_retire_order``, ``cmp_retire_drained``, ``cmp_pair_order``, ``cmp_pair_drained``,
       ``cmp_free_quiet``, ``cmp_ntf_retired``, ``cmp_raise_retired``, ``cmp_reply_owed``,
       ``cmp_reply_tag``, ``cmp_reply_bound``, ``cmp_entry_ctx``
     - Slots retire oldest first, up to two a cycle, each once the B of its last write has
       arrived (the final B may come in the retire cycle), and the second of a pair only behind
       the first. No slot that has retired keeps a write open, and a notification is raised only
       at a retire or after the management write that follows it. Every retired slot gets
       exactly one reply, in retire order, and every entry carries its own slot's context.
     - 2 slots
     - full (pdr)
   * - ``tlb_inv``
     - ``tlb_inv_drained``, ``tlb_inv_flipped``
     - When ``inv_done`` pulses, no lookup or walk charged to the epoch in force at the command is
       still held, and new work is charged to the other epoch.
     - 2 sets
     - full (pdr)
   * - ``rsp_haz``
     - ``haz_one_live``, ``haz_gate_live``, ``haz_wait_older``
     - No two live entries hold one word, and no completer write is let through the gate while its
       bytes cover a live word or the word being inserted. A live entry waits while any write let
       through before its insert has no B.
     - 4 entries, 16 response-lane slots, addresses within 512 bytes
     - 10 cycles (smtbmc)
   * - ``gtrk``
     - ``gtrk_tag_unique``, ``gtrk_stale_claim``, ``gtrk_free_unreserved``
     - A tag is handed out again only after it is freed. A claim succeeds only if its tag is live
       with the claim's generation in the cycle the claim is checked. A tag is freed only when none
       of its chunk writes is reserved, counted from the claim results and write completions.
     - 4 tags
     - 16 cycles (smtbmc)
   * - ``state_table``
     - ``a_read_to_ex``, ``a_ex_from_read``, ``a_ex_to_wb``, ``a_wb_from_ex``,
       ``a_reset_quiet``, ``a_fwd_wb``, ``a_fwd_last``, ``a_forward``
     - Every read reaches execute and then write-back one cycle apart, and both stages are empty
       after reset. The forwarding selects name exactly the write-back stage and the last word
       written, and execute always gets the last word written for its entry, or zero before the
       first write.
     - 4 entries of 3 bits, any read and any new word every cycle
     - full (pdr)
   * - ``rcv``
     - ``rcv_take_order``, ``rcv_reg_ready``, ``rcv_ans_timing``, ``rcv_reg_timing``,
       ``rcv_ans_code``, ``rcv_alloc_open``, ``rcv_refuse_full``, ``rcv_alloc_next``,
       ``rcv_alloc_slot``, ``rcv_alloc_addr``, ``rcv_count_match``, ``rcv_count_wrap``,
       ``rcv_recb_owed``, ``rcv_recb_room``, ``rcv_base_locked``, ``rcv_size_locked``,
       ``rcv_reg_read``
     - A slot is given only to an enabled ring that is not full, and every other request is
       refused with the right code. Two slots given to one context in consecutive cycles are
       consecutive, and every slot, phase and address is the ring's write index at that point.
       The drain count in ``RECV_STATUS`` equals the slots given minus the record Bs reported, every
       report reaches the table of returned counts two cycles after it arrives, whatever the other
       operations, no record B arrives for a ring that owes none, and the count never reaches
       2^16. Base and
       size read back unchanged while the ring is enabled or owes a record, and every register
       read matches the model.
     - 2 contexts, rings up to 8 slots
     - 12 cycles (smtbmc)

The command queue proof numbers the pushes in the low 3 data bits and compares only those bits,
because every data bit takes the same path through the queue. The completer proof charges each B to
the slot at the head of the unit's own AW-order FIFO, a plain ``cw_fifo``. The completer proof at 4
slots and the hazard table proof at 8 entries did not close within 5 minutes, so they run at 2 slots
and 4 entries. The hazard table proof is bounded because the time pdr takes to close it swings from
under a minute to over ten when unrelated definitions change. The translation proof does not have
this problem because its harness also asserts that the unit's epoch counts equal its own, which
gives pdr the invariant directly. The get tracker proof is bounded because pdr did not close it
within 5 minutes at 4 tags. Its harness lets claims and write completions arrive with any tag and
generation, stale ones included, but completes a chunk write only after its claim has returned.
The state table keeps both forms of its properties in its simulation checker
(``cw_state_table_chk``), and its harness leaves every input free.

The receive unit proof checks the unit at its ports only. Its checker rebuilds the order in which
the unit takes operations (a teardown start, then a register operation, then a slot request),
applies every record B report to its context in the cycle it arrives, keeps every context's ring
state as the specification defines it, and
compares each answer 3 cycles and each register read 2 cycles after the operation was taken. Base,
size, enable and read index are set through register writes with any strobes, so the proof covers
the forwarding of back-to-back operations to one context as well as the byte merge. The harness
reports a record B only for a slot that was given, in any cycle and beside any other operation,
and checks that every report reaches the table of returned counts two cycles later. Register write
data is free in bits [8:0] and 31 and zero
elsewhere, which still reaches every field and the size clamp. pdr did not close this proof within
5 minutes with all properties or with them split in groups, so it is bounded at 12 cycles. That
depth reaches a full ring, a ring that wraps, a base write refused while a record is owed and a
count read after a record B. The proof runs at 2 contexts, which still puts operations on one
context and on the other back to back, because at 4 contexts the same depth took 4 times as long.

Mutation tests
--------------

``make mutants`` applies each planted fault of ``dv/mutants/table.tsv`` to a copy of the tree and
runs the test named in its row. These are deliberate test bugs, never switches in the product. The
lines were drawn once with ``shuf`` by ``scripts/mutants.sh``, half in control logic, and each fault
was picked from a fixed list of operators. A build error or a wall-clock time-out is not a kill, but a
failed check, an assertion or the testbench's cycle watchdog is. A two-node run stops as failed once
it has counted 20 errors (``+ERROR_LIMIT=<n>`` sets another limit, and the mutant runner gives 1),
so a broken design ends in simulated cycles rather than by running every later phase to its own
timeout. Twelve rows cover the lines that send and receive added after release 1.0. The table's columns, the ways a survivor is settled and the rows
removed are described in the Mutant table notes in ``dv/mutants``.
