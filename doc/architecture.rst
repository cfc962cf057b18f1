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

                 doorbell AXI4 slave             register AXI4-Lite slave
                        |                                   |
                  +-----v-----+                      +------v------+
                  |  cw_db    |<---- context flags --|   cw_reg    |
                  +-----+-----+                      | (cw_ctx)    |
                        | 165-bit command            +------^------+
                  +-----v-----+                             | error events
                  |  cw_cmdq  |  512 x 165 1R1W             |
                  +-----+-----+                             |
                        |                                   |
   +----------+   +-----v-----+        +----------+   +-----+-----+
   | cw_tlb   |<->|  cw_req   |<-tags->| cw_gtrk  |<->|  cw_cmp   |
   | (later)  |   | reorder   |        | (later)  |   | request & |
   +----^-----+   | 256 x 256 |        +----------+   | response  |
        |         +--+-----+--+                       |  lanes    |
        |     reads  |     | request VC               +--+---^--+-+
        |            |   +-v---------------------+  writes|   |  | response VC
        |            |   |        cw_net         |<------+---+--+ (ACK, NACK)
        |            |   | egress arbitration,   |       |   |
        |            |   | credits, ingress 64 + |-------+---+ ingress to the lanes
        |            |   | 16 flit buffers       |       |
        |            |   +---^------------+------+       |
        |            |       |            |              |
        |            |   network port (64-byte flits, request and response VCs)
   +----v------------v-------v---------------------------v--+
   |                     cw_axm (AXI4 master)               |
   +---------------------------+----------------------------+
                               | host AXI4 master, 256-bit, 7-bit IDs

The responder (``cw_rsp``) and the notification engine (``cw_ntf``) sit beside the completer and
use the same master and network port. Units marked later are specified but not in the first release.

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
     - 512 commands in one 1R1W RAM with an output register. Counts reserved and stored slots.
   * - Requester
     - ``cw_req``
     - Checks and decodes commands, reads put payload in 256-byte bursts through 32 reorder slots,
       rotates bytes to destination alignment and builds packets. Cut-through: the header leaves
       once the first burst has landed.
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
     - AXI4-Lite slave, node ID, enables, per-context flags and incarnations, counters, first-error
       capture.
   * - Get tracker (later)
     - ``cw_gtrk``
     - 256 tags for every put, get and atomic, generations, timeout scanner, late-reply discard.
   * - Responder (later)
     - ``cw_rsp``
     - Get streaming, atomics under an 8-entry hazard table.
   * - Translation unit (later)
     - ``cw_tlb``
     - 1,024-entry 4-way TLB, two-cycle hit, eight walks, invalidation by epochs.
   * - Notification engine (later)
     - ``cw_ntf``
     - Ring state table, overflow drop, interrupt moderation, MSI.

Common cells are ``cw_ram_1r1w`` and ``cw_ram_1rw`` (RAM wrappers), ``cw_fifo`` (flop FIFO),
``cw_skid`` (skid buffer) and ``cw_rr_arb`` (round-robin arbiter). Shared widths, opcodes and
layouts are in ``rtl/include/cw_rma_defs.vh``.

Put path
--------

An immediate put takes this path through an idle engine, within the 10-cycle budget from the
doorbell W handshake to the first egress beat:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Decoder register
     - 1
   * - Context flag check
     - 1
   * - Queue write
     - 1
   * - Queue read and output register
     - 2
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
the header has left ends the packet with an abort flit.

At the destination the request lane parses each header from the ingress monitor when it is written
into the buffer, so the destination translation can overlap the payload still draining ahead of it.
It writes each 256-byte-aligned chunk with one burst once all its data is buffered, so the W channel
never waits for the network. All request-lane writes use one AXI ID, so B responses return in AW
order and a FIFO of slot numbers matches them to slots. B counts, last-chunk, error and context
flags of the 64 slots are flops, so the final B reaches the retire logic in one cycle. Slots retire
in arrival order and each sends one ACK or NACK.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Type
   * - Command queue
     - 512 x 165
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
   * - Completer slot descriptors
     - 64 x about 100
     - 1R1W
   * - Responder landing buffer (later)
     - 64 x 256
     - 1R1W
   * - TLB (later)
     - 256 x 300
     - 1R1W
   * - Tag table (later)
     - 256 x about 100
     - 1R1W
   * - Ring table (later)
     - 256 x about 128
     - 1R1W

RAMs are reached only through the wrappers. In simulation a wrapper is a behavioural array. For the
ASAP7 flow, arrays over 4,096 bits are tiled onto the platform's 1R1W ``fakeregfile`` macros.

Deadlock freedom
----------------

Request packets may wait for response-VC credits, because the responder and the completer's request
lane send on the response VC. Response packets wait only for memory writes at the origin, and memory
writes always complete. No unit makes the response path wait on the request path: the response lane
never waits on the request lane, and the AXI master's write arbiter serves every writer in turn. The
response VC therefore always drains, and then the request VC drains too. The completer's two lanes
are separate clients of the translation unit and do not block each other.

The request VC buffer at the destination is 64 flits, so a destination walk of about 85 cycles
(43 flits of payload) is absorbed without stopping the sender.
