Conwy-RMA architecture
======================

Conwy-RMA splits remote memory access into a requester, a responder and a completer, as in "A
resource optimized remote-memory-access architecture for low-latency communication" (Nüssle,
Scherer, Brüning), Section 2. Every command passes the requester at its origin. A get or an atomic
is served by the responder at the remote node. Every operation is finished by a completer, which
writes the data and the notifications. The whole engine runs on one 384 MHz clock.

Block diagram
-------------

.. code-block:: text

     doorbell AXI4 slave                                 register AXI4-Lite slave
            |                                                       |
      +-----v-----+                                          +------v------+
      |  cw_db    |<-------- context flags, teardown --------|   cw_reg    |
      +-----+-----+                                          +--+-------+--+
            |                                     invalidation  |       | ring registers
      +-----v-----+                                             |       |
      |  cw_cmdq  |                 +----------+                |  +----v------+
      +-----+-----+                 |  cw_tlb  |<---------------+  |  cw_ntf   |
            |                       +--^---^---+                   | rings,    |
      +-----v-----+  lookups           |   |     lookups           | MSIs      |
      |  cw_req   |--------------------+   +------------+          +----^------+
      +--+-----+--+                                     |               |
         |     |  tags   +----------+           +-------+-------+       | notification
         |     +-------->| cw_gtrk  |<--claims--| cw_cmp        |       | requests from
         |               +----------+           | cw_rsp        |       | req, gtrk,
         |                                      +---^-------+---+       | rsp, cmp
         |  request VC   +--------------------+     |       |           |
         +-------------->|      cw_net        |-----+       | replies   |
                         |  egress and ingress|<------------+           |
                         +---------^----------+                         |
                                   | network port                       |
     +-------------------------------------------------------------------v--+
     |  cw_axm: reads of cw_req, cw_rsp, cw_tlb; writes of cw_cmp, cw_rsp,   |
     |  cw_ntf                                                              |
     +-----------------------------------+----------------------------------+
                                         | host AXI4 master

The responder (``cw_rsp``) sits beside the completer and uses the same master and network port. It
takes get and atomic requests from the request-VC ingress buffer and sends its replies on the
response VC. The translation unit (``cw_tlb``) serves the requester, the responder and both lanes
of the completer. The notification engine (``cw_ntf``) takes the notification requests of the
requester, the get tracker, the responder and the completer and writes ring entries and MSIs.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Doorbell decoder
     - ``cw_db``
     - Checks the doorbell beat and the source context, reserves a queue slot per AW, answers B in
       AW order.
   * - Command queue
     - ``cw_cmdq``
     - 512 commands in a ``cw_ram_fifo`` of one 1R1W RAM and three output slots. A command that
       finds the queue empty goes straight to the output slots. Counts reserved and stored entries.
   * - Requester
     - ``cw_req``
     - Checks and decodes commands, reads put payload in 256-byte bursts through 32 reorder slots,
       rotates bytes to destination alignment and builds packets. The header leaves once the first
       burst has landed (cut-through).
   * - Network port
     - ``cw_net``
     - Per-VC packet arbitration, flit-level VC arbitration with credit counters, ingress buffers of
       64 and 16 flits, packet demux, credit return. A request-VC packet of an unknown type is
       dropped whole and counted in ``CNT_ABORT_RX``.
   * - Completer
     - ``cw_cmp``
     - Request lane: parses headers as they enter the ingress buffer, owns 64 operation slots,
       writes 256-byte chunks once their data is buffered, retires in order, sends ACK or NACK.
       Response lane: replies and get responses at the origin.
   * - AXI master
     - ``cw_axm``
     - 32 read IDs with R steering, write arbitration that grants a single-beat burst every cycle,
       W in AW order, B steering.
   * - Register file and context control
     - ``cw_reg``
     - AXI4-Lite slave and remote management ports, node ID, enables, per-context flags and
       incarnations, counters, first-error capture, invalidation commands, teardown sequencing.
   * - Get tracker
     - ``cw_gtrk``
     - 256 tags for every command that sends a packet, generations, timeout scanner, late-reply
       discard, per-tag write reservations and byte counts, four held get completions,
       notification requests.
   * - Responder
     - ``cw_rsp``
     - Get streaming through 16 landing slots, atomics under an 8-entry hazard table, and the gate
       that holds completer writes behind atomics on the same word.
   * - Translation unit
     - ``cw_tlb``
     - 1,024-entry 4-way TLB, two-cycle hit, eight walks, invalidation by epochs, four clients.
   * - Notification engine
     - ``cw_ntf``
     - Ring state table with forwarding, overflow drop, interrupt moderation with a holdoff
       scanner on a reserved slot, MSI after the entry's B, notification write errors recorded in
       two 512-entry RAMs. Writes receive records at the address the completer gives and reports
       each record's B.
   * - Receive unit
     - ``cw_rcv``
     - Receive ring state of the 256 contexts in a ``cw_state_table`` behind a read, check and
       write-back pipeline: slot allocation, refusal of sends to a disabled or full ring, the count
       of slots owed a record, the receive-ring registers.

Each unit is one folder of ``rtl/`` with a ``.f`` file list, and its top module instantiates the
other modules of the folder:

.. list-table::
   :header-rows: 1

   * - Unit top
     - Submodules
   * - ``cw_db``, ``cw_cmdq``, ``cw_rcv``
     - None
   * - ``cw_req``
     - ``cw_req_dec``, ``cw_req_rd``, ``cw_req_rob``, ``cw_req_seq``, ``cw_req_ntf``
   * - ``cw_net``
     - ``cw_net_src_fifo`` (three), ``cw_net_src_arb``, ``cw_net_vc_arb``, ``cw_net_rx``,
       ``cw_net_rx_buf`` (two), ``cw_net_req_demux``, ``cw_net_credit_ret``
   * - ``cw_cmp``
     - ``cw_cmp_parse``, ``cw_cmp_recv``, ``cw_cmp_write``, ``cw_cmp_slot``, ``cw_cmp_reply``,
       ``cw_cmp_release``,
       ``cw_cmp_resp`` (response lane, with ``cw_cmp_rwrite`` and its own ``cw_cmp_release``)
   * - ``cw_gtrk``
     - ``cw_gtrk_pool``, ``cw_gtrk_scan``, ``cw_gtrk_hold``, ``cw_gtrk_ntf``, and ``cw_gtrk_pick``
       inside the pool and the notification stage
   * - ``cw_rsp``
     - ``cw_rsp_in``, ``cw_rsp_get`` (with ``cw_rsp_get_out``), ``cw_rsp_amo`` (with
       ``cw_rsp_haz``)
   * - ``cw_axm``
     - ``cw_axm_rd``, ``cw_axm_wr``
   * - ``cw_reg``
     - ``cw_reg_axil``, ``cw_reg_mgmt``, ``cw_reg_issue``, ``cw_reg_td``, ``cw_reg_ctx``,
       ``cw_reg_err``
   * - ``cw_tlb``
     - ``cw_tlb_array``, ``cw_tlb_walk``, ``cw_tlb_inv``, ``cw_tlb_rbuf``
   * - ``cw_ntf``
     - ``cw_ntf_arb``, ``cw_ntf_scan``, ``cw_ntf_pipe``, ``cw_ntf_out``

The top, ``cw_rma``, holds one instance of each unit, and its only logic is the masking of the
completer lanes' AWVALID and AWREADY by the hazard gate (see `Hazard table and write gate`_). Common cells in
``rtl/common`` are ``cw_ram_1r1w`` and ``cw_ram_1rw`` (RAM wrappers, with ``cw_ram_1r1w_tiled`` for
the ASAP7 macros), ``cw_fifo`` (flop FIFO), ``cw_ram_fifo`` (RAM FIFO), ``cw_skid`` (skid buffer),
``cw_rr_arb`` (round-robin arbiter), ``cw_epoch_count`` (open inbound operations per epoch, in the
completer and the responder), ``cw_flit_out`` (flit packing and the port flit queue, in the
requester and the responder), ``cw_slot_flags`` (slot allocation and landed flags, in the
requester and the responder) and ``cw_state_table`` (per-context state RAM with forwarding, in the
receive unit and the notification engine). ``cw_ram_1rw`` has one port, gives its read data one
cycle after an enabled read and holds it while the enable is low or during a write. No
``cw_ram_1rw`` is instantiated. ``cw_fifo`` and
``cw_ram_fifo`` take their pointer step from ``rtl/include/cw_fifo_ptr.vh``, and the register file,
the receive unit and the notification engine merge the written bytes of a register write with the
function of ``rtl/include/cw_byte_merge.vh``. Shared widths, opcodes and
layouts are in ``rtl/include/cw_rma_defs.vh``. Every module and bound checker includes that file in
its body and declares its ports after the include (non-ANSI port lists), so that port widths and
field positions use its names.

Put path
--------

An immediate put takes this path through an idle engine, 7 cycles from the doorbell W handshake to
the first egress beat against the specification's limit of 10 (``make test``, ``perf_latency``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Decoder register
     - 1
   * - Context flag check
     - 1
   * - Queue bypass into the output slots
     - 1
   * - Requester decode and header
     - 2
   * - Egress arbitration and output register
     - 2

A put reads its payload in 256-byte-aligned bursts. Each burst reserves one of 32 reorder slots
(8 beats of 32 bytes in one 256 x 256 RAM) before its read is issued, so R data is never stalled.
The read engine runs ahead of the packet builder across commands. With 77 cycles of read latency
about 80 beats must be in flight to fill the port, and the 32 slots hold 256. The packet builder
sends the header once the first burst has landed and then each payload beat as soon as the source
bytes it needs have landed, rotating them from source to destination alignment. A read error after
the header has left ends the packet with an abort flit. The rotation, the pairing of beats into
flits, the port flit queue and the flit space reserved at issue are one common module
(``cw_flit_out``), which the responder's packet builder instantiates as well. The bits that travel
beside each flit are a parameter, so the requester's queue carries head, tail and abort and the
responder's head, tail and end. The reorder slots are handed out and their landed and failed flags
kept by ``cw_slot_flags``, which the responder's landing slots share.

At the destination the request lane parses each header from the ingress monitor when it is written
into the buffer, so the destination translation can overlap the payload still draining ahead of it.
It writes each 256-byte-aligned chunk with one burst. The chunk's AW is issued once the buffer
holds the beats still owed to earlier chunks and the whole flit that ends the chunk, so the W
channel never waits for the network, and a chunk's AW can go out while the beats of the chunk
before it still stream. A two-place skid buffer holds the AWs, so the next one is prepared while
one waits at the AXI master's write arbiter. All request-lane writes use one AXI ID, so B responses return in AW
order and a FIFO of slot numbers matches them to slots. B counts, last-chunk, error and context
flags of the 64 slots are flops, so the final B reaches the retire logic in one cycle. Slots retire
in arrival order, up to two a cycle. The slot behind the oldest retires with it when it waits for
no other B and the pair raises at most one notification request and one translation release, so a
notification put released by a put's final B raises its entry in the same cycle as the put would.
Each slot sends one ACK or NACK. A retired slot waits for its reply in one of two lanes chosen by
slot parity, and the slot descriptors are kept in two banks the same way.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Type
   * - Command queue
     - 512 x 167
     - 1R1W
   * - Requester reorder buffer
     - 256 x 256
     - 1R1W
   * - Ingress buffer, request VC
     - 128 x 256 data and 128 x 3 flags
     - 1R1W
   * - Ingress buffer, response VC
     - 32 x 256 data and 32 x 3 flags
     - 1R1W
   * - Completer operation queue
     - 64 x 143
     - 1R1W
   * - Completer lookup queue
     - 64 x 44
     - 1R1W
   * - Completer slot descriptors and values
     - 2 banks of 32 x 130, and 64 x 72
     - 1R1W
   * - Completer slot requests
     - 64 x 8
     - 1R1W
   * - Responder landing buffer
     - 128 x 256
     - 1R1W
   * - Hazard table descriptors, operands and old values
     - 8 x 203, 8 x 64 and 8 x 64
     - 1R1W
   * - TLB
     - 256 x 296
     - 1R1W
   * - Tag descriptors and atomic old values
     - 256 x 113 and 256 x 64
     - 1R1W
   * - Receive ring table
     - 256 x 95
     - 1R1W
   * - Returned record counts and their copy
     - 256 x 16 and 256 x 16
     - 1R1W
   * - Ring table
     - 256 x 179
     - 1R1W
   * - Open entry writes and open MSI writes
     - 512 x 56 and 512 x 54
     - 1R1W

RAMs are reached only through the wrappers. In simulation a wrapper is a behavioural array. For the
ASAP7 flow, arrays of 4,096 bits and more are tiled onto the platform's 1R1W ``fakeregfile`` macros.

The ingress buffers are ``cw_ram_fifo`` instances that read ahead into three output slots without
waiting on the consumer. Their three flag bits are kept in a separate RAM, which stays in flops.
The completer's operation and lookup queues are ``cw_ram_fifo`` instances that keep the head in the
RAM's read register and read the next entry on a pop. A push into an empty queue goes straight to a
head register.

Two per-tag fields of the get tracker are kept in flops beside the tag descriptor RAM. The timeout
age (256 x 16, exactly 4,096 bits) is cleared at allocation and when the request tail leaves, and is
advanced by the scanner, so it needs three write ports and a clear in reset. The source context of
each tag (256 x 8) is compared with the teardown context for all tags at once. Neither table is over
the 4,096-bit macro threshold. The receive unit's two tables of returned record counts are exactly
at it, so they are built from macros.

The receive ring table and the notification ring table are ``cw_state_table`` instances. The table
reads the word of an operation's context in the cycle the operation is granted and gives it to the
execute stage one cycle later. Every operation writes its new word back one cycle after execute,
reads included. The operations in the execute and write-back stages at the time of a read have not
yet written the RAM, so an operation on the same context takes the word of the write-back stage or
the last word written instead. Both context compares are made in the read stage and registered, to
keep them off the execute stage's path. The RAM is never cleared. A vector of 256 flops, cleared in
reset, marks the contexts written since, and an unwritten context reads as zero.

Send path
---------

A send doorbell is one 64-byte burst. Each accepted AW reserves one queue entry. When a send's
address has passed its checks and reaches the head of the decoder, it reserves its other three
entries, and WREADY is low until the queue has them. AWREADY is low in that one cycle as well, so
that a cycle never reserves more entries than the registered space flags promise. The decoder holds
both beats, checks them and the context in the next cycle, and writes the four entries in the four
cycles after that. The last beat of a following burst is held while a send still has entries to
write, so nothing comes between them.

.. list-table:: Idle send, cycle T is the handshake of the second W beat
   :header-rows: 1

   * - Cycle
     - Event
   * - T + 1
     - Context flag check
   * - T + 2
     - Entry 0 written, into the queue's output slots when the queue is empty
   * - T + 3 to T + 5
     - Entries 1 to 3 written, B valid at T + 3
   * - T + 4
     - The requester takes entry 0, takes a tag and queues the header flit
   * - T + 7
     - First egress beat, 7 cycles against the limit of 10 (``make test``, ``send_latency``)

The requester takes the four entries of a send in consecutive cycles and the next command in the
cycle after, instead of one command every two cycles, so back-to-back sends fill the port at one
every four cycles. The header is queued once entry 0 is decoded and the payload flit once entry 3
is read, and the requester notification waits for the tail. Message bytes [7:0] go with the tag to
the get tracker, which keeps them in the descriptor for the error entry.

At the destination the request lane parses the SEND header from the ingress monitor like a put
header. After the node, context and management checks it queues a slot request for the
destination context in ``cw_cmp_recv``, which sends it to the receive unit while it has room for
the answer (four answers). The write engine takes the answer in operation order where a put takes
its translation. A refusal ends the operation like a translation fault, and an accepted send
writes its two beats at the slot address once its payload flit is buffered. The operation slot
keeps the slot address, slot index and phase, and the lane builds the record at retire and hands
it to the notification engine with the address of the record. A cut packet or a failed write turns
the record into an error record.

The receive unit takes one operation a cycle, picked in the order teardown start, register
operation and slot request. Record B reports have no ready and can come in every cycle for as long
as the host returns held B responses, so they do not enter that pipeline. Each report is counted in
a second state table of returned records (read, increment, write back, with forwarding) in the
cycle it arrives. The ring table keeps the slots given, and the owed count is given less returned.
A copy of the returned counts, written with that table, is read by the ring pipeline with
forwarding from the report pipeline, so a report counts for every operation taken from the next
cycle on. Drained compares the two counts, which keeps the subtract off the ring lock's forwarding
loop. The pipeline reads the ring table in its first stage and registers the forwarding
compares against the operations in execute and write-back. The execute stage selects the state
from the write-back result, the last word written or the RAM, and computes the full test
(write index - read index against 2^n), the slot, the phase and the next state. The write-back
stage writes the RAM and adds the slot offset to the base, and the answer leaves registered three
cycles after the request. A per-context valid bit in flops, cleared by reset, makes a context that
has not been written since reset read as zero, so reset clears every ring at once.

Deadlock freedom
----------------

Request packets may wait for response-VC credits, because the responder and the completer's request
lane send on the response VC. Response packets wait only for memory accesses at the origin, its
writes and the table walk of a get response's local destination, and these always complete. No unit
makes the response path wait on the request path. The response lane never waits on the request lane,
and the AXI master's write arbiter serves every writer in turn. The response VC therefore always
drains, and then the request VC drains too. The completer's two lanes are separate clients of the
translation unit and do not block each other.

The request VC buffer at the destination is 64 flits, so a destination walk of about 85 cycles
(43 flits of payload) is absorbed without stopping the sender.

Unit interfaces
---------------

The units talk over valid/ready streams unless a table says otherwise. A pulse is one cycle long.
Widths are the names of ``rtl/include/cw_rma_defs.vh``.

Requester and get tracker
~~~~~~~~~~~~~~~~~~~~~~~~~

Every put, immediate put, notification put, get and atomic that sends a packet holds a tag from the
cycle its header is pushed to the output stage. A command that fails at the origin before its header
leaves takes no tag. The requester holds the header while no tag is free. A command whose context
is in teardown (``ctx_teardown``) when it reaches tag allocation takes no tag and sends no packet.
It ends there with an ``ABORTED`` error notification, and a put first drains the bursts already
read for it.

.. list-table::
   :header-rows: 1

   * - Signal (tracker side)
     - Dir
     - Meaning
   * - ``alloc_avail``, ``alloc_tag``, ``alloc_gen``
     - out
     - A free tag and its generation, from a register. Stable until taken.
   * - ``alloc_take`` with ``alloc_ctx``, ``alloc_cmd``, ``alloc_node``, ``alloc_peer_ctx``,
       ``alloc_addr``, ``alloc_len``, ``alloc_irq``, ``alloc_ntf_en``
     - in
     - Pulse: the tag is taken. The descriptor holds the source context, command, destination node
       and context, the local address (put destination, get local destination, atomic target) and
       the length.
   * - ``sent_valid``, ``sent_tag``
     - in
     - Pulse: the tail beat of the tag's request packet left the requester. The timeout counts
       from here.

Completer response lane and get tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The response lane checks the context and incarnation of every reply first, then claims the tag.
One claim is taken per cycle and its result returns exactly two cycles later, in claim order. A
claim checks that the tag is busy, that the generation matches and that the tag has not failed, and
in the same update reserves a write (``CW_CLM_CHUNK``), completes an atomic (``CW_CLM_AMO``), frees
a put's tag (``CW_CLM_ACK``) or fails the tag with the NACK's code (``CW_CLM_NACK``). A claim that
is not accepted changes nothing and the lane counts it as a late drop.

.. list-table::
   :header-rows: 1

   * - Signal (tracker side)
     - Dir
     - Meaning
   * - ``clm_valid``, ``clm_kind``, ``clm_tag``, ``clm_gen``, ``clm_err``, ``clm_value``,
       ``clm_ofs``
     - in
     - Pulse: one claim. ``clm_value`` is the atomic's old value, ``clm_ofs`` the chunk's byte
       offset within the get.
   * - ``clm_res_valid``, ``clm_res_ok``, ``clm_res_addr``, ``clm_res_ctx``
     - out
     - Pulse two cycles after the claim: accepted or not, and for a chunk the local address
       (descriptor address plus offset) and the owning context.
   * - ``wdone_valid``, ``wdone_tag``, ``wdone_gen``, ``wdone_bytes``, ``wdone_err``
     - in
     - Pulse: a reserved write has ended, after its B, or without a write when the chunk was cut
       (``CW_ERR_READ``) or refused. Bytes count only when ``wdone_err`` is zero.

The tracker takes ``wdone`` in the cycle it arrives. A tag succeeds when every byte of a get has
been written, an atomic's response has been claimed or an ACK has been claimed. It fails when a
NACK is claimed, a write or read error is reported, the timeout expires or its context is torn
down. Each of these only sets the tag's end code, and the first one wins. In one cycle a write
error is taken ahead of a timeout and a timeout ahead of teardown. A claim in a cycle that sets the
code is refused, as is every later claim, so a NACK never meets another cause. Once nothing is
reserved the tag ends exactly once. The tracker raises one notification request (the error for a
failure, else the completion, and nothing for a put's ACK), frees the tag and steps its generation.
The B of a write reserved before the code was set still matches, and every later reply is late.

A tag ends in one of three places:

* An atomic or an ACK claimed after the request's tail has left ends at its claim. The claim's
  descriptor read builds the entry, which is written to the tracker's output queue in the claim
  stage.
* A get whose completer notification is enabled ends in the cycle of its final ``wdone`` when its
  entry is held (see below), no other write is reserved and no other request is offered to the
  engine. The request goes to the engine in that cycle, combinationally from ``wdone``, and the
  tag frees in the same cycle. From the final B the budget is the AXI master's B register (1),
  the lane's ``wdone`` register (1) and the engine's two stages to AWVALID (2).
* Every other tag waits in the end stage, which picks one ready tag per cycle, reads its
  descriptor when no claim uses the port and queues the entry.

Every chunk claim reads the tag's descriptor to form the write address. The first chunk claim of a
get that finds a free entry in a four-entry table (``cw_gtrk_hold``) also stores the get's
completion entry there, so the final B does not wait for a descriptor read. The entry is dropped
when the tag frees. A get that finds the table full ends through the end stage.

Notification requests
~~~~~~~~~~~~~~~~~~~~~

A notification request carries the context whose ring takes the entry, the interrupt bit of the
command and the 128-bit entry with the phase bit clear (``ntf_valid``, ``ntf_ready``, ``ntf_ctx``,
``ntf_irq``, ``ntf_entry``). Four units raise them, each on a stream of its own into the
notification engine (``cw_ntf``), indexed by ``CW_NTF_SRC_*``:

.. list-table::
   :header-rows: 1

   * - Source
     - Unit
     - Entries
   * - ``CW_NTF_SRC_REQ``
     - ``cw_req``
     - Requester notifications, and error notifications of failures found before the header left
       (checks, source translation, read error, ``ABORTED``).
   * - ``CW_NTF_SRC_TRK``
     - ``cw_gtrk``
     - Completer notifications of gets and atomics at the origin, error notifications of every tag
       that fails (NACK, timeout, response-lane errors).
   * - ``CW_NTF_SRC_RSP``
     - ``cw_rsp``
     - Responder notifications.
   * - ``CW_NTF_SRC_CMP``
     - ``cw_cmp``
     - Completer notifications of puts, immediate puts and notification puts, from the request lane
       in retire order.

A source keeps at most its output register of requests outside the engine's view, so that the
teardown check below sees every request of a context either in the source or in the engine.

Notification engine
~~~~~~~~~~~~~~~~~~~

The engine arbitrates the four sources and its own operations round-robin, one per cycle, reads the
ring state of the context, forwards the state of an operation on the same context still in the
pipeline, and writes each entry with one single-beat burst of write client ``CW_WR_CLIENT_NTF``
(sub-ID ``CW_NTF_SUB_ENTRY``). MSIs use the same client with sub-ID ``CW_NTF_SUB_MSI``. The budget
from the final B of a completer operation to the notification's AWVALID is: request register in
the completer (1), arbitration and ring state read (1), address and overflow check (1), AXI master
output register (1).

The holdoff scanner walks the contexts in groups of eight, one group per cycle, and asks for a slot
for each context in the group that is armed or owed an MSI after a failed entry. It takes a free
slot at once. After three cycles without one, its request is urgent and takes the next slot alone,
without moving the round-robin order of the other requesters. Notifications leave the last place
of the 8-entry MSI queue free, so a scanner visit is held only while that place is taken.
Notifications also wait while 508 entry writes or 508 MSIs are open between their push and their B,
and scanner visits while 508 MSIs are. The open counts include the operation in the execute stage,
which passed the check one cycle before its push.

Every entry and MSI write keeps its context, address, command and whether an MSI was decided with
it in one of two 512-entry RAMs, indexed by the low bits of its sequence number. The RAM is read at
the write's B. A B other than OKAY is reported one cycle later to the register file (count and
first-error capture) and to the execute stage, which keeps three flags per context in registers
beside the ring state: the write-error flag read as ``RING_STATUS[1]``, an MSI owed after a failed
entry, which the scanner or the next notification of the context pays, and an MSI owed after a
failed MSI, which the next entry written pays. A report in the same cycle as a clear or an MSI
decision for the context wins.

Register accesses to ring state enter the same pipeline as operations of their own. The register
file sends one operation per access of a per-context register at offsets +0x04 to +0x20 and waits
for its answer before it answers the AXI4-Lite access. Answers come back in order, one per
operation, writes included.

.. list-table::
   :header-rows: 1

   * - Signal (engine side)
     - Dir
     - Meaning
   * - ``s_rop_valid`` / ``s_rop_ready``, ``s_rop_write``, ``s_rop_ctx``, ``s_rop_index``,
       ``s_rop_wdata``, ``s_rop_wstrb``
     - in / out
     - One register operation. ``s_rop_index`` is (offset - 4) / 4 of the per-context register
       (``CW_ROP_*``).
   * - ``m_rop_valid``, ``m_rop_rdata``
     - out
     - Pulse: the operation has taken effect, with the read data (zero for a write).
   * - ``msi_addr``
     - in
     - ``MSI_ADDR`` from the register file.
   * - ``overflow``
     - out
     - Pulse: an entry was dropped on a full ring (``CNT_OVERFLOW``).
   * - ``write_err_valid``, ``write_err_ctx``, ``write_err_cmd``, ``write_err_addr``
     - out
     - Pulse one cycle after a B other than OKAY on an entry or MSI write, with the ring's context,
       the entry's command (0 for an MSI) and the address of the write (``CNT_NTF_ERR``,
       ``NTF_WRITE`` capture).
   * - ``td_ctx``, ``td_idle``
     - in, out
     - ``td_idle`` is high while no operation for context ``td_ctx`` is in the pipeline, no entry
       or MSI of it waits for its B or for its error report, and it owes no MSI after a failed
       entry.

Translation clients
~~~~~~~~~~~~~~~~~~~

Each client unit carries the stream signals of the translation unit's client table with its own
prefix: ``m_lk_*``, ``s_res_*`` and ``m_rel_*`` in ``cw_req`` and ``cw_rsp``, ``m_qlk_*``,
``s_qres_*``, ``m_qrel_*`` (request lane) and ``m_rlk_*``, ``s_rres_*``, ``m_rrel_*`` (response
lane) in ``cw_cmp``. A command or packet with the bypass bit is not translated. A client releases a
translation (``rel_valid`` with the result's epoch) once the last access that used it has finished:
last R beat for a source, last B for a destination, and at once for a fault or an operation that
ends without an access.

.. list-table::
   :header-rows: 1

   * - Client
     - Lookup
     - Owner, permission
     - Fault
   * - ``cw_req``
     - Put source, at decode
     - Source context, read
     - Error notification ``XLAT_FAULT``, nothing sent, no tag
   * - ``cw_rsp``
     - Get source, atomic target
     - Request's destination context, read (get) or read and write (atomic)
     - NACK ``XLAT_FAULT``
   * - ``cw_cmp`` request lane
     - Put and immediate put destination, as the header enters the ingress buffer
     - Destination context, write
     - NACK ``XLAT_FAULT``
   * - ``cw_cmp`` response lane
     - Get destination at the origin, per response packet after its claim
     - Tag's context (``clm_res_ctx``), write, bypass from ``clm_res_bypass``
     - Write done with ``XLAT_FAULT``, the tag fails

The get tracker keeps the command's bypass bit in the tag (``alloc_bypass``) and returns it with a
chunk's claim result (``clm_res_bypass``). The AXI master serves the walk client
``CW_RD_CLIENT_TLB`` ahead of the payload clients whenever a read ID is free.

Management access
~~~~~~~~~~~~~~~~~

A management immediate put reaches the register file through the completer's request lane, a
management get through the responder. Both are 4-byte accesses at destination address bits
[15:2].

.. list-table::
   :header-rows: 1

   * - Signal (register file side)
     - Dir
     - Meaning
   * - ``s_mw_valid`` / ``s_mw_ready``, ``s_mw_addr``, ``s_mw_data``, ``s_mw_strb``
     - in / out
     - A register write from the request lane.
   * - ``m_mw_done``, ``m_mw_err``
     - out
     - Pulse: the write has taken effect, ``m_mw_err`` when it would have been answered SLVERR.
   * - ``s_mr_valid`` / ``s_mr_ready``, ``s_mr_addr``
     - in / out
     - A register read from the responder.
   * - ``m_mr_valid``, ``m_mr_data``, ``m_mr_err``
     - out
     - Pulse: the read data, ``m_mr_err`` when it would have been answered SLVERR.

A local access to a global register is issued in the cycle after its handshake without
arbitration, so it is answered two cycles after the handshake. The slave's ring accesses and the
two management ports are arbitrated round-robin, and a management access is issued only in a cycle
in which the slave issues nothing. The slave issues on each channel at most once in three cycles,
so a management access waits at most two cycles for it. A management access never shares a cycle
with a local one, so the writes of the two sides, teardown commands included, are ordered.

Ring operations are started one at a time, in grant order. A global access can be issued while a
ring operation is open, and the engine's answer can then meet a direct answer on another port, so
each port takes its own read data and error.

Teardown
~~~~~~~~

``TD_CMD`` sets the context's teardown flag (``ctx_teardown``), which the decoder, the completer
and the responder see at once, and then runs these steps. The teardown completes when all of them
hold in one cycle, after which the register file clears the context's enable and teardown flags and
sets ``TD_STATUS[1]``.

.. list-table::
   :header-rows: 1

   * - Step
     - Signals
     - Meaning
   * - Queue marker
     - ``td_mark_valid`` / ``td_mark_ready``, ``td_mark_ctx`` into ``cw_db``, ``td_marker_done``
       from ``cw_req``
     - The decoder pushes a marker command (code 7, source context ``td_mark_ctx``) behind every
       doorbell it has already accepted. The requester passes the marker through its pipeline in
       command order and pulses ``td_marker_done`` once every command ahead of it has sent its
       packet tail or failed and its notification requests have been taken by the engine.
   * - Tags
     - ``td_ctx`` and ``ctx_teardown`` into ``cw_gtrk``, ``td_tags_clear``
     - The tracker sets the end code ``ABORTED`` on every busy tag of the context that has none,
       one cycle after the context's teardown flag is seen. A tag then waits only for the B of its
       reserved writes and for its request's tail. The step holds when no tag of the context is
       busy and no notification request of it waits in the tracker.
   * - Inbound work
     - ``inb_epoch`` into ``cw_cmp`` and ``cw_rsp``, ``inb_open[1:0]`` from each
     - Every inbound operation is charged to ``inb_epoch`` when the completer accepts its header or
       the responder its request. It ends when the tail of its ACK, NACK, last response packet or
       atomic response has been handed to the network port and its notification request, if any,
       has been taken by the engine.
       ``inb_open[e]`` is high while an operation of epoch ``e`` is open. ``TD_CMD`` flips the
       epoch and the step holds when the old epoch has no open operation in either unit.
   * - Notifications
     - ``td_ctx``, ``td_idle`` of ``cw_ntf``
     - No operation of the context is in the engine.

Responder
~~~~~~~~~

The responder takes get and atomic requests from the request-VC ingress buffer, reads with read
client ``CW_RD_CLIENT_RSP`` and writes atomics with write client ``CW_WR_CLIENT_RSP``. It sends get
responses, atomic responses and NACKs as whole packets on the response VC, where the network port
arbitrates it against the completer's replies packet by packet. Read tags with bit
``CW_RSP_RD_AMO_BIT`` set belong to the atomic engine (low bits: hazard entry), the others to the
get streamer (low bits: landing slot).

Hazard table and write gate
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Completer writes pass the responder's hazard gate on their way to the AXI master. Each completer
lane presents its AW to the gate and holds it stable until the handshake. The gate raises
``cw_awblock`` while the write covers a 32-byte beat that holds a live word of the hazard table, or
the word an atomic inserts in the same cycle. The top level masks the lane's AWVALID towards the AXI
master and its AWREADY with ``cw_awblock``. The table holds at most one live entry per word.

.. list-table::
   :header-rows: 1

   * - Signal (at ``cw_rsp``)
     - Dir
     - Meaning
   * - ``cw_awvalid``, ``cw_awaddr``, ``cw_awlen``
     - in
     - The AW each lane presents, index 0 for the request lane and 1 for the response lane.
   * - ``cw_awslot``
     - in
     - Write slot (``awid[3:0]``) of the response lane's AW.
   * - ``cw_awblock``
     - out
     - The lane's AW has not passed and covers a live or inserted word.
   * - ``cw_awfire``
     - in
     - AW handshake of each lane at the AXI master.
   * - ``cw_bvalid``, ``cw_bid``
     - in
     - B of each lane and its sub-ID.

The first cycle in which a presented AW is not blocked is its pass. The write counts as outstanding
from its pass until its B, and the gate never blocks it again. An atomic on a word the write covers
may enter the table while the write still waits for the master's write port, and that atomic then
waits for the write's B. Blocking the write at that point instead would leave the two waiting for
each other.

An atomic inserted in cycle t waits, before its read, for the B of every completer write that passed
in cycle t or earlier, overlapping or not. A pass and a B of cycle t are both part of the snapshot
taken at the insert. The two lanes are tracked as follows.

.. list-table::
   :header-rows: 1

   * - Lane
     - Outstanding writes
     - Entry snapshot at insert
     - Atomic released when
   * - Request
     - A count of writes passed and not answered. The lane's writes share one AXI ID, so their B
       responses return in pass order.
     - The count
     - The snapshot count has been decremented to zero by the lane's B responses.
   * - Response
     - One bit per write slot, set at the pass and cleared by the slot's B. A slot has at most one
       write outstanding.
     - The 16 slot bits
     - No snapshot bit is set on a slot that still has its write outstanding.

The request lane keeps a count of its outstanding writes instead of a snapshot per slot. The count
is exact, because that lane's B responses return in pass order and the first B responses after the
insert therefore answer exactly the writes that passed before it.

A snapshot bit is dropped with its slot's B, so a later write that reuses the slot does not hold the
atomic. Neither lane is held by a waiting atomic, only by a live word that its write overlaps. Chunk
1 of a put that covers the word and passed before the insert keeps the atomic waiting after chunk
0's B, because the count includes both.

Responder get streaming
~~~~~~~~~~~~~~~~~~~~~~~

The get streamer (``cw_rsp_get``) cuts each get into 256-byte-aligned bursts of at most 8 beats and
gives every burst a landing slot before its AR is issued, so R data is never stalled. The landing
buffer holds 16 slots of 8 beats in one 128 x 256 ``cw_ram_1r1w``. Slots are handed out and freed
in ring order, so ``CW_LAND_SLOTS`` must be a power of two. Slot allocation, fill positions and the
busy, landed and failed flags are kept by ``cw_slot_flags``, the module of the requester's reorder
slots, with its busy flags turned on. The read engine runs ahead of the packet builder across gets,
and up to 16 gets whose reads have started wait in the descriptor queue. The builder
(``cw_rsp_get_out``) starts a response packet only once every source beat it carries has landed,
rotates the beats to the origin's alignment through ``cw_flit_out``, and frees a slot after its last
beat is read.

A slot is held from its AR to the read of its last beat, which is about 100 cycles with 77-cycle
host reads. The builder takes one burst every 10 cycles, and about 10 slots must be in use to keep
the port busy. The other 6 slots cover spread in the read latency.

A get response packet holds at most 256 bytes, so it takes 10 beats on the port (a two-beat header
flit and four payload flits) and a stream of 4 KB gets can deliver at most 25.6 bytes per cycle, 80%
of the port. The 16 slots reach that limit. Release 1.0 does not meet the interface specification's
target of 90% for 4 KB gets.

The length is set by the wait of completer replies at the egress arbiters. The completer and the
responder share the response VC, whose arbiter grants them whole packets in turn, and the VC arbiter
alternates flits of the two VCs while both have a flit and a credit. An ACK or NACK that reaches the
arbiter just as a responder packet of F flits is granted therefore waits for F response flits and
F + 1 request flits, which is 4F + 2 cycles counted as the specification counts the wait. A longer
packet raises the bandwidth, because its header flit is a smaller share of it, and raises this wait
by 4 cycles per flit. The longest waits of the requester (2 cycles) and the responder (6 cycles)
were the same at every length tried.

.. list-table::
   :header-rows: 1

   * - Response packet
     - Flits
     - Longest wait of an ACK or NACK, limit 64 cycles
     - 4 KB get bandwidth, limit 28.8 bytes per cycle (90%)
   * - 256 bytes, release 1.0
     - 5
     - 22 cycles derived, 22 measured (``perf_egress_wait`` seed 3)
     - 25.6 bytes per cycle (80.0%) derived, 25.60 measured (``perf_get_bandwidth``)
   * - 512 bytes, trial build
     - 9
     - 38 cycles derived, 36 measured (``perf_egress_wait`` seeds 1 to 4) and 38 on seed 11
     - 28.44 bytes per cycle (88.9%) derived, 28.44 measured (``perf_get_bandwidth``)
   * - 1 KB, trial build
     - 17
     - 70 cycles derived, over 64 measured (``perf_egress_wait`` seed 1, stopped by the network
       port checker)
     - 30.12 bytes per cycle (94.1%) derived, 30.12 measured (``perf_get_bandwidth``)

No length meets both limits. A 512-byte packet keeps the wait within 64 cycles, but its header
still takes one beat in nine, so the stream stays below 90%. A 1 KB packet passes 90%, but a reply
can then wait 70 cycles. By the same count only lengths of 576 to 896 bytes would meet both, and
none of them is a power of two, which the cuts and slots of the responder and the block check of the
response lane assume.

The bandwidth is measured with 24 gets of 4 KB from node 0 served by node 1, 77-cycle host reads and
translation bypassed. The 16-flit response-VC ingress buffer at the origin does not hold the stream
below the derived figure at either trial length. At 512 bytes the trial build reaches 28.44 bytes
per cycle with 16 slots and also with 8 slots, the 4 KB of the release's landing buffer. At 1 KB it
reaches 30.12 with 16 slots of 1 KB but only 27.77 (86.8%) with 4 slots, so that length would also
need a larger landing buffer.

The measured waits are the count of the network port checker (the ``EGRESS_WAIT`` line). The pin
measurement of ``perf_egress_wait``, which adds the path from the ready event, gives 27 cycles at
256 bytes, 43 at 512 bytes and 72 to 75 at 1 KB, where the test fails. The trial builds set the get
response length of the responder, the completer's response lane, their checkers and the reference
model to 512 bytes or 1 KB, and read each packet with one host burst, longer than the 8 beats the
host interface allows. They are not part of the release.

The responder shares the AXI master's 32 read IDs with the requester and the translation walks.
There is no fixed split. The responder can hold at most 24 IDs (16 landing slots and one read per
hazard entry), and the requester at most 32 (one per reorder slot). The master serves walks first
and grants the requester and the responder in round-robin order. While both wait, each is granted
at least every second ID that the walks leave, and neither is starved. The AXI master's
checker asserts this alternation (``payload_alternates``). A read ID is held for about 90 cycles,
and a 4 KB get stream needs about 9 IDs and a 4 KB put stream about 11. Either stream still has
enough while the other runs.

Completer response lane
~~~~~~~~~~~~~~~~~~~~~~~

The lane writes get data with write client ``CW_WR_CLIENT_CMP_RSP``. ``awid[3:0]`` is one of 16
write slots, each with at most one write outstanding. A chunk's AW is issued only once the whole
response packet is in the ingress buffer, which the lane sees on the response-VC monitor of the
network port (``mon_rsp_valid``, ``mon_rsp_head``, ``mon_rsp_tail``, ``mon_rsp_abort``).

Translation unit
~~~~~~~~~~~~~~~~

Four clients (``CW_TLB_CLIENT_REQ``, ``_RSP``, ``_CMPREQ``, ``_CMPRSP``) each have a request stream
and a result stream. Results come back in each client's request order.

.. list-table::
   :header-rows: 1

   * - Signal (translation side, one per client)
     - Dir
     - Meaning
   * - ``lk_valid`` / ``lk_ready``, ``lk_page``, ``lk_ctx``, ``lk_read``, ``lk_write``
     - in / out
     - A lookup of NLA page ``lk_page`` for context ``lk_ctx`` with the permissions it needs.
   * - ``res_valid`` / ``res_ready``, ``res_frame``, ``res_fault``, ``res_epoch``
     - out / in
     - The frame, or a fault, and the epoch the translation is charged to. A hit with its result
       taken at once answers two cycles after the lookup handshake.
   * - ``rel_valid``, ``rel_epoch``
     - in
     - Pulse: the access that used a translation (fault or not) has finished, and its charge is
       released.

The walk reads use read client ``CW_RD_CLIENT_TLB`` with one-beat reads of 32 bytes, the entry being
the 8 bytes at ``TT_BASE + 8P`` within the beat. Invalidation comes from the register file as a
command pulse (``inv_valid``, ``inv_kind``, ``inv_ctx``, ``inv_page``) and is answered by
``inv_busy`` and a ``inv_done`` pulse.

Receive slots and records
~~~~~~~~~~~~~~~~~~~~~~~~~

The completer's request lane asks the receive unit (``cw_rcv``) for a slot of a send's destination
context. The receive unit answers every request, in request order, with no ready, so the lane
bounds the requests it has outstanding by the answers it can hold.

.. list-table::
   :header-rows: 1

   * - Signal (receive side)
     - Dir
     - Meaning
   * - ``slot_valid`` / ``slot_ready``, ``slot_ctx``
     - in / out
     - A slot request for context ``slot_ctx``.
   * - ``ans_valid``, ``ans_code``, ``ans_addr``, ``ans_slot``, ``ans_phase``
     - out
     - The answer: ``CW_ERR_NONE`` with the slot's physical address, slot index and record phase,
       or ``CW_ERR_RECV_DISABLED`` or ``CW_ERR_RECV_FULL``.
   * - ``recb_valid``, ``recb_ctx``
     - in
     - Pulse from the notification engine: a record of context ``recb_ctx`` has had its B. It can
       come in every cycle and is counted in the cycle it arrives.
   * - ``rcvop_valid`` / ``rcvop_ready``, ``rcvop_write``, ``rcvop_ctx``, ``rcvop_index``,
       ``rcvop_wdata``, ``rcvop_wstrb``
     - in / out
     - A register access from the register file to receive-ring register ``rcvop_index``
       (``CW_RCVOP_*``, per-context offset 0x24 + 4 x index).
   * - ``rcvop_done``, ``rcvop_rdata``
     - out
     - Pulse: the access has taken effect, with the read data.
   * - ``td_start``, ``td_ctx``
     - in
     - Pulse from the register file in the first cycle in which ``td_ctx`` names a teardown that
       has just started. The ring's enable is cleared.
   * - ``recv_full``
     - out
     - Pulse: a send was refused for a full ring (``CNT_RECV_FULL``).

The completer hands a send's record to the notification engine on its notification stream
(``CW_NTF_SRC_CMP``) with ``ntf_cmp_rec`` set and the record's address in ``ntf_cmp_rec_addr``.
The entry carries its own phase bit. The queue between the decoder and the command queue counts
entries: ``cmdq_reserve`` and ``cmdq_release`` are counts of 0 to 4 entries a cycle,
``cmdq_space`` says that one entry is free and ``cmdq_space_send`` that three are. The requester
passes message bytes [7:0] of a send to the get tracker with the tag (``tag_msg``), for the error
entry.
