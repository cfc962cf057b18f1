Protocol models
===============

Two Murphi models check the ordering and replay rules of the engine. They were
written and run before the RTL of the get tracker, responder and translation
unit. The message model follows every packet of gets, puts and atomics between
two nodes, with timeouts, teardown and resets. The translation model steps the
translation unit cycle by cycle with all of its tables. Both are at the
smallest size at which requests collide, and both end clean with the rules
given below. Each counterexample found on the way is listed as a directed test
for the RTL.

Running the models
------------------

You run both models with ``make model``. The target is not part of CI. It
translates each model with rumur (Debian package ``rumur``), compiles the
verifier with ``cc -O2 -mcx16 -lpthread``, runs it on two threads under a
limit of 300 seconds and prints one line per run. The target fails if a
verifier reports an error, a deadlock or a liveness violation, or does not
finish in time. Logs and verifiers are placed in ``build/model/``.

Each rule that was changed by a finding is a constant at the top of its model
(``NACK_DRAINS_TAG`` for example). Set one to ``false`` to get the rule as first
written and see its counterexample again.

Message model
-------------

Node 0 is the origin and node 1 the target. Node 0 has a doorbell queue of one
command, a requester, the get tracker with two tags and the response lane of
its completer. Node 1 has the request lane of its completer with two operation
slots, one AXI write ID for all request-lane writes, the responder with its
hazard table and one word of memory that puts and atomics both write. The
request and response virtual channels are in-order queues. Both nodes have two
contexts, and a command from source context c goes to destination context c.

Commands are puts, gets and atomics:

* A put is a header carrying the first chunk, which writes the shared word,
  and a tail carrying the second chunk. The tail can be poisoned. The target
  sends one ACK or NACK after the operation's last B.
* A get is answered by two response chunks, each written at the origin after a
  translation delay and acknowledged by its own B. The responder may fail on
  either chunk.
* An atomic enters the hazard table, reads the word, writes it, removes its
  entry after the B and returns the old value.

The timeout may fire for any busy tag at any time, so every timing of the
scanner is covered. Software can tear down one context on either node, enable a
context again with a new incarnation, and reset either node once per run. A
reset of the origin in the middle of a put makes the switch end the packet with
an abort, and a reset of the target makes its ingress drop beats until the next
head.

A packet that the receiving state does not expect is an error, for example a
tail without an open packet outside the resynchronization after a reset, or a
head inside an open packet.

The model checks the following:

* every accepted command ends exactly once, in success or failure, unless its
  own node is reset, and a pending command is always held by the queue or by a
  tag
* a response is accepted only for the command that owns the tag
* no get data is written or acknowledged after its command has ended
* no notification (ACK, completer notification or error notification) is
  written before every B of its data
* no target write lands in a context after its teardown has completed
* puts from one source land on one word in arrival order
* no other write lands on the word between an atomic's read and its write
* no state is reached from which no rule can fire before every command has
  ended.

Translation model
-----------------

The translation model is one rule per clock cycle. In each cycle the inputs are
a lookup from either client, the return of a walk, an invalidation command and
an access by the client at the head of its return buffer. Every update in the
cycle reads the state as it was at the start of the cycle, as the registers in
the RTL do.

The pipeline has the parts the architecture gives it:

* the set read in the first cycle, charged to the epoch then in force
* the compare in the second cycle, which answers a hit, joins a pending walk or
  issues a new one
* two walks in flight, each with its page, the page-table entry it read, its
  stale flag and its epoch
* an in-order return buffer of two entries per client
* the two epoch counters and the epoch bit
* invalidation by page, and by sweep over the sets one per cycle.

Software changes the page table before it writes the invalidation command.
Each page-table entry carries a version, and a walk reads it in the cycle it is
issued, which is the worst case for a stale walk. When an invalidation
completes, the versions it was started for become the lowest that any later
access may use.

The model checks that no access uses a translation older than the last
completed invalidation of its page, that every waiting request has its walk,
that each epoch counter equals the number of translations and walks charged to
it, and, as a liveness property, that from every state a state is reachable
in which every request has been answered and no invalidation is running.

Sizes and results
-----------------

The results below were measured with two verifier threads. Run times vary
with the load on the machine.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - states
     - rules fired
     - time
   * - ``cw_msg``
     - 2 nodes, 2 contexts, 2 tags, 2 commands, 1 reset, 1 teardown
     - 3,596,462
     - 15,286,683
     - 42 to 58 s
   * - ``cw_msg_wide``
     - as ``cw_msg`` with 3 commands and no reset or teardown
     - 2,243,637
     - 9,069,243
     - 28 to 34 s
   * - ``cw_tlb``
     - 2 clients, 2 walks, 2 pages in 2 sets of 1 way, 2 lookups per client,
       2 invalidations
     - 438,648
     - 2,674,982
     - 88 to 102 s

The message model with three commands and both a reset and a teardown does not
finish in five minutes. The third command multiplies the state count by about
75 at the other sizes, so the message model is checked at the two sizes above.
Most of the translation model's time is spent on the liveness property.

Two deliberate faults were used to confirm that the checks can fail. With the
freeing of failed tags disabled, the message model reports a deadlock. With
walks for one page never returning, the translation model reports the liveness
violation.

Rules decided for the specification
-----------------------------------

The architecture left the following rules open or stated them in a way that
fails. The models use the rules as given here, and the specification states
them.

Get tracker
~~~~~~~~~~~

* Every put-type operation holds a tag, as gets and atomics do. A tag's
  timeout counts from the cycle in which the last beat of its request packet
  leaves the requester.
* A tag fails by timeout, by NACK or by teardown. A failing tag is marked, every
  later response for it is dropped (ACK, atomic response and chunks alike), and
  it is freed with its one error notification only when no write of it is
  reserved or waiting for its B. The error code is that of the first cause.
* The generation of a tag increments whenever the tag is freed by a failure. A
  tag freed by success keeps its generation, because no response of it is
  left in the network. The RTL steps the generation at every free. The extra
  step after a success refuses nothing, because no response of that tag is
  left to refuse.
* A reset clears all generations to zero. Responses from before the reset are
  refused because their context is disabled or their incarnation differs.
  Software must give a context a new incarnation each time it enables it, and
  must not reuse an incarnation while packets that carry it may still be in
  the network.
* A timed-out put may still be written at the destination, and a timed-out
  atomic may still have taken effect. Its error notification says only that
  the outcome is unknown.

Responder and hazard table
~~~~~~~~~~~~~~~~~~~~~~~~~~

* A get that fails at the responder ends with one NACK in place of its
  remaining chunks. Chunks already sent are written at the origin before the
  NACK is acted on, and the get ends in failure.
* The hazard table grants completer writes and atomics in one update per cycle.
  A completer write to a word passes the gate in the same cycle that it sees no
  atomic on the word in the table, and an atomic enters the table in the same
  cycle that it sees no completer write to the word that has passed and has no B.
* A completer write waits only for an atomic that is in the table, and an atomic
  waits only for completer writes that have passed the gate, so the two never
  wait for each other.
* The model counted a write from its AW handshake. The RTL counts it from the
  cycle it passes the gate's check, because a write whose AW waits for the
  master after its check would otherwise land under an atomic inserted in that
  wait and lose its bytes to the atomic's write-back. The model was not run
  again with this change.
* The request lane issues its AWs in arrival order. A chunk held by the hazard
  table holds the chunks behind it, so that one AXI ID keeps two puts to one
  word in order.

Teardown at the target
~~~~~~~~~~~~~~~~~~~~~~

* The per-context inbound count increments when the completer accepts a header
  or the responder accepts a request, and decrements when the operation's ACK
  or NACK, last response chunk or atomic response is sent. Requests refused
  during teardown are not counted.
* The RTL counts inbound operations per epoch rather than per context, so a
  teardown waits for every inbound operation accepted before it, of any
  context. That is a stronger condition than the model's, which keeps the
  per-context count.
* A put refused during teardown still takes an operation slot, so that its NACK
  keeps arrival order and its payload beats are consumed.
* A request is bound to the context as it is when the request is accepted.
  Requests still in the network when a context is torn down and enabled again
  reach its new owner, because requests carry the source incarnation only.
  Software must not enable a torn-down context again until its peers have
  stopped sending to it.

Translation unit
~~~~~~~~~~~~~~~~

* The valid bits are sampled in the set-read cycle, together with the RAM
  data.
* A miss that finds no joinable walk and no free walk holds the compare stage,
  and no new lookup is accepted while it holds. Its epoch charge stays as it
  was.
* A stale walk takes no new requests. A miss to its page issues a new walk.
* A request that joins a walk in the cycle in which the walk returns takes the
  walk's result in that cycle.
* A walk that returns in the cycle of an invalidation command counts as stale
  and is not filled.
* A sweep marks the walks in flight as stale when it starts and flips the epoch
  in the cycle after it has cleared its last set. A page invalidation does both
  in its command cycle.
* Walks are charged at issue to the epoch in force. Because one invalidation
  runs at a time and completes only when the old epoch's count is zero, the
  other counter is always zero when a new invalidation starts.

Findings and directed tests
---------------------------

Each finding below is a counterexample to the rule as first written. The fixed
rule is given in the previous section. Every one runs as a two-node test of
``make test``, and the four translation findings also run as cases of the
translation unit testbench (``make tlb-test``), where their cycles can be set
directly.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - test
     - stimulus
     - expected
   * - ``gtrk_put_timeout_during_payload``
     - A 4 KB put with the host read latency set so that the payload takes
       longer to leave than the shortest timeout (1, that is 256 cycles).
       First written, the tag could time out and be reused while its payload
       was still being sent.
     - No timeout is counted before the put's last beat leaves. The put ends
       with its ACK when the destination answers in time.
   * - ``gtrk_get_nack_after_chunk``
     - A 512-byte get whose responder read fails on the second burst, with the
       first chunk's write at the origin held by a B response 800 cycles late.
       First written, the NACK freed the tag and the first chunk was written
       afterwards.
     - The first chunk's write and B complete before the single error
       notification (CW_ERR_READ). Nothing is written for the tag after that.
   * - ``rsp_amo_put_same_word_race``
     - An immediate put and a fetch-add to one destination word, sent back to
       back and repeated with the fetch-add reaching the responder in each of
       the cycles around the put's hazard check.
       First written, each side checked the other and then acted a cycle
       later, so the put landed inside the atomic and was lost.
     - Memory holds the result of one order of the two, and the fetch-add's
       old value matches that order.
   * - ``tlb_join_stale_walk``
     - Client A misses on page P. Software changes P's entry and invalidates
       P while the walk is in flight. Client B then misses on P before the
       walk returns.
       First written, B joined the stale walk and used the old frame after the
       invalidation had completed.
     - B gets the new frame from a walk of its own, and no access after the
       status bit sets uses the old frame.
   * - ``tlb_join_returning_walk``
     - Two lookups of one missing page, the second compared in the cycle in
       which the first one's walk returns.
       First written, the second request waited for a walk that had already
       gone and was never answered.
     - Both lookups are answered with the walk's result, in request order.
   * - ``tlb_sweep_lookup_ahead``
     - A sweep invalidation while a client keeps hitting a page in a set that
       the sweep has not reached yet.
       First written, the epoch flipped at the start of the sweep, the hit was
       charged to the new epoch, and it was used after the sweep completed.
     - No access after the status bit sets uses the old frame.
   * - ``tlb_inval_fill_same_cycle``
     - A page invalidation whose command cycle is moved across the cycles
       around the return of a walk for that page.
       First written, the fill and the clear fell in one cycle and the fill
       won, leaving the old frame in the TLB.
     - The walk is not filled, and later lookups of the page miss and walk
       again.

What the models leave out
-------------------------

The message model leaves out:

* traffic from node 1 to node 0, so the two directions never share a network
  port or a deadlock cycle through it
* data values, immediate puts as a type of their own, compare-and-swap and
  swap (the fetch-add stands for every atomic), and atomics that fail
* credits, flits and multi-flit response packets, so a cut response is the
  same as a lost one
* notification rings, interrupts, notification puts, management packets and
  requester notifications
* translation, except as the delay between a write's reservation and its
  issue, and the faults it reports
* origin checks of length and page crossing
* more than one command in the doorbell queue, more than one reset and more than
  one teardown per run, and the two together with three commands.

The translation model leaves out:

* the 256 sets of 4 ways, replacement and pseudo-LRU (each page has a set of
  one way)
* the owner-context and permission checks, and the page-number limit
* six of the eight walks and two of the four clients
* invalidation of one context (the sweep clears every set it visits), and a
  second invalidation command while one is running
* more than one memory access per translation (each translation is used once
  and then released).
