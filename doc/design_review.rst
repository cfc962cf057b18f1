Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. Each row below gives
the failing case, its severity, the fix now in the design and the tests, checkers, proofs or model
runs that cover it. A two-node test is run by ``make test`` from its regression list, and a unit
case by the unit testbench's own target (``make tlb-test`` or ``make ntf-test``). No test named here
is a known failure. Where a test cannot force the exact case from the pins, the row says so.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Node A is reset while its 4 KB put to node B is half delivered. B waits for the rest forever,
       or takes A's next header as payload.
     - high
     - Every beat carries an abort bit. The switch ends a cut packet with an abort beat, and a head
       beat inside a packet counts as one. The receiver drops the partial chunk, frees the slot and
       NACKs.
     - ``reset_node0``, ``reset_node1`` (a 4 KB put cut by the sender's reset, then traffic
       again), ``reset_busy0``, ``reset_busy1``.
   * - DR2
     - A node is reset, or a context torn down and enabled again, while replies are still in the
       network. A reused tag accepts an old reply, or the new owner sees an error it never caused.
     - high
     - Each context has an 8-bit incarnation set by software at enable, carried in requests and
       echoed in replies. The origin drops and counts a mismatch.
     - ``stale_nack`` (a NACK and an ACK in flight while the origin context is disabled and
       enabled with a new incarnation), ``stale_get`` (the same with get responses in flight),
       ``first_cycle`` (a stale ACK at reset end) and ``reset_gets0``, ``reset_gets1`` (reset of
       the origin with gets outstanding, then new gets on the same tags).
       ``teardown_remote_gets`` drops and counts the replies that arrive after the teardown has
       disabled the context. ``dr2_reenable_nack_in_flight`` enables a torn-down context again
       with a NACK still in flight. ``teardown_reenable_late`` enables it again under the same
       incarnation while old get responses are held, lets a new get take an old tag, and checks
       that the generation drops every old response.
   * - DR3
     - A get's last response passes the tag check and then misses in the TLB. The timeout frees the
       tag and a new get takes it. The old chunk is then counted against the new get.
     - high
     - The response lane reserves its write in the tag in the same update as the check. The scanner
       frees a tag only when nothing is reserved or waiting for a B. Every update carries the
       generation.
     - ``dr3_timeout_reserved`` (a chunk's write in flight when the timeout fires),
       ``get_after_timeout`` (responses after the timeout, dropped and counted, tag reused) and
       the message model (``make model``). ``dr3_timeout_walk_in_flight`` covers the variant
       with a destination walk in flight when the timeout fires. It cannot make a new get take
       the tag while the write is reserved, so it checks instead that the ``TIMEOUT`` entry
       follows the reserved write's B.
   * - DR4
     - A 4 KB put's payload read fails after the header has left and the destination also NACKs.
       The origin writes two error notifications.
     - medium
     - The abort bit carries poison. Once the header has left, the origin does not report the read
       error. The destination sends one NACK per operation, after its last B, with the first error.
     - ``read_error_late`` (abort flit, one NACK, no origin error) and ``read_error_first``
       (origin error, no packet). ``dr4_poison_second_fault`` covers the case with a second
       destination fault (a write error, then a page without write permission). The memory
       latencies, not the test, decide whether the write error's B comes before the abort flit.
   * - DR5
     - A TLB hit for page P2 waits in a client's return buffer behind a walk for P1. P2 is
       invalidated, the old epoch drains, and the stale frame is then used.
     - high
     - A translation is charged to the epoch in force when its lookup reads the set (or its walk
       issues) and keeps it while buffered.
     - ``xlat_inval_race`` (page, context and all invalidations racing operations that have already
       translated, with a hit waiting behind a miss, and the scoreboard that flags any access to an
       invalidated frame after the invalidation completes), ``tlb_join_stale_walk``,
       ``tlb_sweep_lookup_ahead``, and the translation unit testbench (``inv_hold``, random
       invalidations of all three kinds with held translations, ``make tlb-test``) and the
       pipeline model (``make model``).
   * - DR6
     - A notification reads a ring's state, software writes the read index, and the notification
       writes the whole word back. The read index is lost.
     - high
     - Every ring-state field has one writer. Register writes and scanner updates go through the
       notification pipeline with forwarding.
     - ``dr6_read_index_race`` (software writes ``RING_READ`` every few cycles while notifications
       stream into the same ring, checked against the reference model), and the notification
       engine testbench (``read_index``, ``make ntf-test``).
   * - DR7
     - A 4 KB put is followed by a notification put to the same context. The notification is written
       about 80 cycles before the put's last B.
     - medium
     - The request lane retires in arrival order, so a notification waits for every older slot's B.
     - ``dr7_put_then_ntf_put`` (a 4 KB put followed at once by a notification put, with the
       scoreboard checking that the entry's AW comes after every B of the put). In-order retire is
       asserted in the completer's checker and proved at 2 slots by ``make formal``.
   * - DR8
     - At one immediate put every two cycles with the completer notification on, the far node needs
       a single-beat write every cycle. A bubble per change of writer misses the rate.
     - high
     - The write arbiter grants a single-beat burst every cycle with no bubble between writers.
     - ``perf_rate`` with notification enables clear and ``perf_rate_ntf`` with the completer
       notification set and the far host accepting a write beat every cycle (0.527 commands per
       cycle in both).
   * - DR9
     - 4 KB puts to pages that miss the destination TLB stop the sender for each walk, giving about
       76% of the port.
     - high
     - The destination header is translated when it enters the ingress buffer, the request buffer
       is 64 flits, the requester translates at decode, and walks take precedence for read IDs.
     - ``perf_bandwidth`` with translation bypassed and ``perf_bandwidth_xlat`` with translation on
       and every put on a new page at both ends (97.7% in both).
   * - DR10
     - A fetch-add on word W is mid read-modify-write when an immediate put to W is written. The
       atomic's write overwrites the put.
     - medium
     - Completer writes wait on an overlapping atomic in the hazard table, and atomics wait on an
       overlapping completer write without its B.
     - ``dr10_amo_put_word`` (atomics, puts and immediate puts from both nodes on 12 words) and
       ``rsp_amo_put_same_word_race`` (an immediate put and a fetch-add on one word, the second
       doorbell delayed 0 to 11 cycles). The reference model accepts only results that fit one
       serial order.
   * - DR11
     - With operation slots in a RAM, the final B reaches the notification's AWVALID in 5 cycles.
     - medium
     - Slot B count, last-chunk, error and context are flops, and the descriptor is read in parallel
       with the ring state.
     - ``perf_ntf_latency`` (4 cycles from the final B of a put, immediate put or notification put
       to its entry's AWVALID).
   * - DR12
     - W arrives three cycles before AW. The decoder cannot check the beat until the address comes,
       and the doorbell-to-egress count reaches 12.
     - medium
     - WREADY stays low until the beat's AW has been accepted.
     - ``perf_latency`` with W presented three cycles before AW.

Second review
-------------

A second reading of the plan against the requirements found these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A put holds no tag at its origin. If the destination is reset while the payload is in its
       buffer, or a NACK arrives after the source context was torn down, the accepted put is never
       reported.
     - high
     - Every put takes a tag. The destination returns one ACK or NACK after the last B, and timeout
       and teardown cover puts as they cover gets.
     - ``put_dest_reset_timeout`` (the put ends with ``TIMEOUT``),
       ``gtrk_put_timeout_during_payload``, ``teardown_remote_gets`` (queued commands and busy
       tags end ``ABORTED``, tags that timed out first end ``TIMEOUT``), ``teardown_silent``
       (a put, an immediate put and a notification put to a node held in reset end ``ABORTED``),
       ``dr2_reenable_nack_in_flight`` (a put's NACK delivered after its context was torn down is
       dropped, and the put keeps its one ``ABORTED`` entry), and ``put_sizes``,
       ``random_traffic`` and ``nack_errors``, which check one ACK or NACK per put.
   * - R2-2
     - Two immediate puts from one context to one address take different slots and AXI IDs, so
       memory may perform the second first and leave the older value.
     - medium
     - Every request-lane data write uses one AXI ID, and B responses are matched to slots through a
       FIFO. Puts from one source to one address land in order.
     - ``same_address_order`` (host writes committed out of order across AXI IDs) and
       ``imm_put`` (overwrites from one context).
   * - R2-3
     - A put for context 7 waits in the ingress buffer behind a blocked get request. Context 7 is
       torn down, given to a new owner, and the put then writes the old owner's data.
     - high
     - Teardown refuses new inbound requests for the context and completes only when every inbound
       operation accepted before it has ended. The engine counts inbound operations by epoch, so
       the teardown waits for those of every context.
     - ``teardown_inbound_drain`` (the peer's puts and gets to the context in flight when the
       teardown starts) and the message model (``make model``).
   * - R2-4
     - The engine is reset in mid-burst while the AXI fabric stays live. The fabric takes the next
       write's beats as the rest of the old burst.
     - medium
     - The specification requires the integrator to reset the fabric ports with the engine and hold
       reset until their transactions are discarded. The testbench resets each node's memory model
       with the node.
     - ``reset_mid_burst`` and the reset tests, whose memory model is reset with its node.

Review of later changes
-----------------------

The later changes for bounded teardown, the exact atomic write gate, the timing of the origin's get
notification, the larger landing buffer and notification write errors were reviewed with only the
requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A get's last chunk is claimed and its write reserved, and in the next cycle the teardown ends
       the tag and steps its generation. The chunk's B then carries the old generation. It is either
       dropped, so the tag never frees and the teardown hangs, or accepted, so the get reports both
       ``ABORTED`` and its completion. The same happens when the teardown meets a tag that has
       already timed out, or comes in the cycle of a NACK or of the final B.
     - high
     - A tag ends once. Teardown, timeout, a NACK and a write error each set a first-wins end code
       that refuses every later claim. The one notification is written when nothing is reserved,
       and the generation steps only when the tag frees.
     - ``r3_1_one_end_per_tag`` starts the teardown at every cycle of a window around a last-chunk
       claim, a final B, a NACK and a timeout of one get, and checks one outcome per run, no entry
       before the data's B, the counters, the written bytes and that every teardown completes.
       The pins do not show the claim, B, NACK or timeout cycle, so each window is found by a
       measuring run and the test checks that it gives both outcomes. The timeout window assumes
       that the scanner visits tags in order. ``teardown_walk_in_flight`` covers a claimed chunk
       whose destination walk is in flight.
   * - R3-2
     - A request-lane chunk that covers word W passes the gate's check in cycle 10, but its AW
       waits for the master until cycle 19. A fetch-add on W inserted in cycle 10 takes an empty
       snapshot, reads W, the chunk lands, and the atomic's write-back loses the put's bytes. The
       B of chunk 0 can also release an atomic while chunk 1 of the same slot still covers W, and
       an atomic inserted in the cycle of a slot's last B can wait forever.
     - high
     - A write is outstanding from the cycle it passes the check. A check and an insert in the same
       cycle see each other, and an atomic waits while its snapshot bit is set and the slot still
       has a write outstanding.
     - ``gate_same_word`` (atomics, puts, immediate puts and get data on the same words from both
       nodes with AWREADY mostly low, checked for one serial order per word) and ``gate_sweep`` (a
       two-chunk put or get and a fetch-add on its word, swept across the check and the first
       chunk's B). These tests also pass on the earlier gate, so they do not force the case from
       the pins. ``gate_get_stream`` only shows that fetch-adds on other words are still answered
       while 4 KB gets land at their node. The hazard checker's ``a_read_req_drained`` and the
       ``haz_wait_older`` proof (``make formal``, 4 entries, bounded at 10 cycles) check it
       directly, and the checker caught the earlier counting in ``random_mixed`` seed 2.
       ``gate_last_b_sweep`` forces an insert into the cycle of a write's last B on both lanes,
       and into the cycle of the first chunk's B of a two-chunk put. It passes, but it also passed
       on the earlier gate, so the wait without end has not been reproduced from the pins, and the
       proofs state safety only. An atomic that waited forever would leave its command without an
       outcome, which the end-of-test checks of every two-node test fail.
   * - R3-3
     - The entry at index 10 of context 3 is answered SLVERR while the write index moves to 11.
       A consumer polling slot 10 by phase never moves on, the ring fills and later entries are
       dropped. With a count threshold of 4, no MSI is sent either.
     - medium
     - A failed entry sends the context's MSI whatever the moderation, a failed MSI keeps the
       interrupt pending until an MSI is answered OKAY, and software resynchronizes from
       ``RING_WRITE`` when ``RING_STATUS[1]`` is set.
     - ``ntf_write_error`` (a failed entry, a failed MSI and its retries, a failed entry at the
       count threshold, the software resynchronization, then normal traffic). It spaces the
       entries of one context apart, so several entries that arrive while a repeated MSI is owed
       are covered only by the notification engine testbench (``write_error`` and
       ``write_error_busy``, ``make ntf-test``).
   * - R3-4
     - A get of a context has left the queue before the teardown and waits for a tag. The teardown
       ends the context's tags, the get takes one and sends its request to a node in reset, so the
       teardown waits on the remote node again.
     - medium
     - A command of a context in teardown that reaches tag allocation ends ``ABORTED`` there and
       sends no packet.
     - ``r3_4_all_tags_busy`` (the context's gets hold all 256 tags at a node held in reset,
       ``TIMEOUT`` 0, and one more get waits for a tag).

Review of send and receive
--------------------------

The send and receive plan was reviewed before design work by one reviewer with only the
requirements and the plan. Five serious faults and one minor one were shown, and each is fixed in
the design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Context 9 is torn down while context 5 sends. The teardown marker travels as command 7 in
       the queue, so the requester takes the marker and the three entries behind it as a send, or
       a send as a marker. Doorbells answered OKAY get no outcome, a bogus packet leaves, the
       teardown never ends, or message bytes are decoded as commands.
     - high
     - Every queue entry carries a 2-bit kind (command, send data, marker), and a command code is
       decoded only in an entry of kind command.
     - ``send_s1_marker`` (a teardown while other contexts stream sends whose message bytes look
       like command entries and markers). The queue and requester checkers check the entry kinds.
   * - S2
     - The receive entry went to the receiver's notification ring. That ring is full, the entry is
       dropped, the completer still sends ACK, and the message is lost to the receiver.
     - high
     - The record is written in the slot itself, through the notification engine but outside the
       notification ring, so it is never dropped. It still counts towards the interrupt.
     - ``send_s2_ntf_full`` (sends to a context whose notification ring is full, every message
       found by polling the receive ring).
   * - S3
     - A one-slot ring gives slot 0 to a send whose packet is then cut by the sender's reset. No
       entry is written, the ring stays full and every later send is refused with ``RECV_FULL``.
     - high
     - Every slot given to a send gets exactly one record. A cut or failed message writes an error
       record (``READ`` or ``WRITE``) in its slot.
     - ``send_s3_cut`` (the sender's reset cuts a send on a one-slot ring, then traffic goes on,
       and a message write answered with an error).
   * - S4
     - Software disables a ring, moves its base and frees the old memory while a send given a slot
       at the old base waits behind a long put. The send then writes 64 bytes of memory that now
       belongs to someone else.
     - high
     - Each ring counts the slots whose record has not had its B. Base and size writes are ignored
       while the ring is enabled or the count is above zero, and ``RECV_STATUS[1]`` tells software
       when the ring has drained.
     - ``send_s4_move`` (a ring disabled and moved while sends are held behind a put whose
       destination walk is open). The receive unit's checker checks the count and that base and
       size hold while it is above zero.
   * - S5
     - The occupancy counts a send once. 128 sends fill the 512 entries while the occupancy reads
       128, AWREADY stays high and a doorbell is written into a full queue.
     - high
     - The occupancy counts entries, four for a send, with the decoder's reserved entries.
       AWREADY is low while no entry is free, and a send accepted with fewer than four entries
       free holds WREADY low until they are.
     - ``send_s5_queue`` (the queue filled with sends while the requester waits for tags, then
       16-byte doorbells and sends). The queue checker bounds the occupancy.
   * - S6
     - The far-side latency row of the send budget summed 9 cycles but stated 8.
     - low
     - The budget is given as a timeline from the last ingress beat, about 7 cycles.
     - ``send_far_latency``

Faults found in release 1.1
---------------------------

These faults were found in the release 1.1 RTL by running cases through it, after the review above.
Each has a test that failed on that RTL and passes now.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Eight receive rings owe 128 records whose B the host holds. The held B responses return one
       a cycle while register operations to the receive rings take the receive unit's pipeline,
       and the 16-place queue of record reports, served only in free pipeline cycles, overflows. A
       ring then owes a record for ever and never reads drained.
     - high
     - Record reports have no ready and never wait. Each is counted on arrival in a table of
       returned counts beside the ring table, and the owed count is slots given less records
       returned.
     - ``recv_record_reg_load`` (its third round), the receive unit's checker and proof
       (``rcv_recb_room``).
   * - F2
     - A get's response packet waits for its table walk while 32 or more replies arrive behind it.
       The response lane's 32 packet records wrap, the waiting packet looks cut, and the get ends
       with ``READ`` and nothing written.
     - high
     - The response lane holds the response VC before the monitor could reuse the record of the
       oldest packet that waits for its decision.
     - ``get_reply_flood`` seed 1, the response lane checker's ``a_record_window`` and
       ``a_ingress_heads``.
   * - F3
     - The destination's write engine loads a new AW only into an empty output register. At even
       write response latencies the completer entries take the write arbiter in the data writes'
       cycles, and the destination passes 0.43 to 0.49 commands per cycle.
     - medium
     - The request lane and the response lane buffer two AWs in a skid buffer, with the output and
       the ready registered.
     - ``perf_rate_ntf`` at each fixed write response latency of 1 to 8 cycles.
   * - F4
     - A notification put right behind a put of the same context waits only for the put's last B,
       but the retire logic takes one slot a cycle, so its entry comes 5 cycles after that B.
     - low
     - The slot behind the oldest retires with it when it waits for nothing else and the pair
       raises at most one notification request and one translation release.
     - ``perf_ntf_latency``, ``dr7_put_then_ntf_put``, the retire proof (``cmp_pair_order``,
       ``cmp_reply_tag``).
   * - F5
     - A short chunk or response packet behind a full one waits until the full one has streamed
       its beats, so its AWVALID comes 11 to 13 cycles after its last ingress beat.
     - medium
     - The request lane issues a chunk's AW while the beats of the chunk before it stream. The
       response lane decides the next packet while the previous one streams, and its beat FIFO
       holds a whole chunk so the next header is claimed and translated meanwhile.
     - ``perf_latency``, ``perf_latency_xlat``, ``perf_origin_latency``.
