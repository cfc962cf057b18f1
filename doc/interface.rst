Conwy-RMA interface specification
=================================

Conwy-RMA is a remote-memory-access engine for 256 user contexts and 4,096 nodes. A user process
starts a put, get, immediate put, notification put or remote atomic with one 16-byte posted store
into a doorbell page, or sends a 64-byte message into another context's receive ring with one
64-byte store. The engine queues the command, reads the payload from host memory, carries it
in 64-byte flits through its network port to another node and writes the data and the notifications
there. Its architecture follows "A resource optimized remote-memory-access architecture for
low-latency communication" (Nüssle, Scherer, Brüning), Section 2, with the host interface replaced
by AXI4.

This document is what you see at the ports and registers. The testbench and the reference model
are written from it. Bit positions given here are also defined as named constants in
``rtl/include/cw_rma_defs.vh`` (RTL) and ``include/cw_rma_regs.h`` (software).

The whole engine runs on one clock, ``clk`` (384 MHz, 2.604 ns), with one active-low synchronous
reset, ``rst_n``.

Release
-------

This specification describes release 1.1, which is release 1.0 with the send and receive engine
added to it. The ``VERSION`` register reads 0x00000101. The engine carries every command of this specification
between nodes: put, immediate put, notification put, get, the three atomics and send, with
translation, notifications, receive rings, interrupt moderation, teardown and remote management.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. See `Reset`_.

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``DB_ID_W``
     - 8
     - ID width of the doorbell slave.
   * - ``PARTNER_REQ_FLITS``
     - 64
     - Flits of buffer that the network partner offers on the request VC (at least 16).
   * - ``PARTNER_RSP_FLITS``
     - 16
     - Flits of buffer that the network partner offers on the response VC (at least 16).

Doorbell slave (``s_db_``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

An AXI4 slave with 256-bit data and 48-bit addresses in a 2^43-byte window. Only address bits
[42:0] are decoded. AxLOCK, AxCACHE, AxPROT, AxQOS and the user signals are not used and are not
ports.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_db_awid``, ``s_db_awaddr``, ``s_db_awlen``, ``s_db_awsize``, ``s_db_awburst``
     - in
     - ``DB_ID_W``, 48, 8, 3, 2
     - Write address.
   * - ``s_db_awvalid`` / ``s_db_awready``
     - in / out
     - 1
     - AWREADY is low while no entry of the 512-entry command queue, which every context shares,
       is free. A command takes one entry and a send four. Commands still inside the decoder count
       as queued, and commands that have left the queue for the requester no longer count, so more
       than 512 commands can be accepted while the request VC has no credit.
   * - ``s_db_wdata``, ``s_db_wstrb``, ``s_db_wlast``
     - in
     - 256, 32, 1
     - Write data. The command data is ``WDATA[127:0]``, and a send's message is both beats.
   * - ``s_db_wvalid`` / ``s_db_wready``
     - in / out
     - 1
     - WREADY stays low until the beat's AW has been accepted. For a send it also stays low
       until the queue has the send's other three entries free.
   * - ``s_db_bid``, ``s_db_bresp``
     - out
     - ``DB_ID_W``, 2
     - OKAY for an accepted doorbell, SLVERR for a refused one. Responses come in AW order.
   * - ``s_db_bvalid`` / ``s_db_bready``
     - out / in
     - 1
     -
   * - ``s_db_arid``, ``s_db_araddr``, ``s_db_arlen``, ``s_db_arsize``, ``s_db_arburst``
     - in
     - ``DB_ID_W``, 48, 8, 3, 2
     - Read address. Every read is refused.
   * - ``s_db_arvalid`` / ``s_db_arready``
     - in / out
     - 1
     -
   * - ``s_db_rid``, ``s_db_rdata``, ``s_db_rresp``, ``s_db_rlast``
     - out
     - ``DB_ID_W``, 256, 2, 1
     - ARLEN+1 beats, each SLVERR with zero data, RLAST on the last.
   * - ``s_db_rvalid`` / ``s_db_rready``
     - out / in
     - 1
     -

Register slave (``s_reg_``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AXI4-Lite slave with 32-bit data and a 16-bit address. AW and W may come in either order. One
write and one read are processed at a time. An address that is not mapped is answered SLVERR and
has no effect (reads return zero).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``s_reg_awaddr``, ``s_reg_awvalid`` / ``s_reg_awready``
     - in, in / out
     - 16, 1
   * - ``s_reg_wdata``, ``s_reg_wstrb``, ``s_reg_wvalid`` / ``s_reg_wready``
     - in, in, in / out
     - 32, 4, 1
   * - ``s_reg_bresp``, ``s_reg_bvalid`` / ``s_reg_bready``
     - out, out / in
     - 2, 1
   * - ``s_reg_araddr``, ``s_reg_arvalid`` / ``s_reg_arready``
     - in, in / out
     - 16, 1
   * - ``s_reg_rdata``, ``s_reg_rresp``, ``s_reg_rvalid`` / ``s_reg_rready``
     - out, out, out / in
     - 32, 2, 1

Host master (``m_axi_``)
~~~~~~~~~~~~~~~~~~~~~~~~

An AXI4 master with 256-bit data, 48-bit addresses and 7-bit IDs. It carries payload reads and
writes, notifications, translation table walks and MSI writes. Every burst is INCR with AxSIZE = 5
(32 bytes) and at most 8 beats, and never crosses a 256-byte boundary. RREADY and BREADY are always
high outside reset.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 7, 48, 8, 3, 2
     - ``awid[6:4]`` is the writing unit (see `AXI IDs`_).
   * - ``m_axi_awvalid`` / ``m_axi_awready``
     - out / in
     - 1
     -
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid`` / ``m_axi_wready``
     - out, out, out, out / in
     - 256, 32, 1, 1
     - W beats follow AW order.
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid`` / ``m_axi_bready``
     - in, in, in / out
     - 7, 2, 1
     -
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 7, 48, 8, 3, 2
     - ``arid[4:0]`` is one of 32 read IDs, ``arid[6:5]`` is zero.
   * - ``m_axi_arvalid`` / ``m_axi_arready``
     - out / in
     - 1
     - At most 32 reads are outstanding.
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_rvalid`` /
       ``m_axi_rready``
     - in, in, in, in, in / out
     - 7, 256, 2, 1, 1
     - Beats of different IDs may interleave.

AXI IDs
^^^^^^^

.. list-table::
   :header-rows: 1

   * - ``awid[6:4]``
     - Writer
     - ``awid[3:0]``
   * - 0
     - Completer request lane (put data)
     - Always 0. One ID keeps writes from one lane to one address in order.
   * - 1
     - Completer response lane (get and atomic response data)
     - Write slot.
   * - 2
     - Responder (atomic writes)
     - Hazard table entry.
   * - 3
     - Notification engine (entries and MSI)
     - Write slot.

Network egress (``m_net_``) and ingress (``s_net_``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each direction carries one 256-bit beat per cycle with a valid bit and no ready. The receiver
grants buffer space in credits.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_net_valid``
     - out
     - 1
     - Beat present.
   * - ``m_net_data``
     - out
     - 256
     - Beat data.
   * - ``m_net_vc``
     - out
     - 1
     - Virtual channel, 0 request, 1 response.
   * - ``m_net_head``
     - out
     - 1
     - First beat of a packet.
   * - ``m_net_tail``
     - out
     - 1
     - Last beat of a packet.
   * - ``m_net_abort``
     - out
     - 1
     - Set with ``tail``: the packet is cut or its payload poisoned.
   * - ``s_net_credit_valid``, ``s_net_credit_vc``
     - in
     - 1, 1
     - The partner returns one flit of credit on the given VC.
   * - ``s_net_valid``, ``s_net_data``, ``s_net_vc``, ``s_net_head``, ``s_net_tail``,
       ``s_net_abort``
     - in
     - 1, 256, 1, 1, 1, 1
     - Ingress beats, same meaning as egress.
   * - ``m_net_credit_valid``, ``m_net_credit_vc``
     - out
     - 1, 1
     - The engine returns one flit of credit on the given VC.

Link rules:

* A flit is 64 bytes, sent as two beats in consecutive cycles on one VC. A packet is a whole number
  of flits. The VC can change only at a flit boundary, so flits of a request packet and a response
  packet may interleave.
* ``head`` is set on the first beat of the first flit, ``tail`` on the second beat of the last flit.
* ``abort`` is set only together with ``tail``, on the second beat of a flit. The data of that flit
  is meaningless. A receiver discards the partial chunk of the packet (see `Abort and cut packets`_).
* One credit is one flit of buffer on one VC. A sender sends a flit only while it holds a credit
  for the flit's VC. Credits are returned one per pulse, at most one per cycle.
* The engine's ingress buffer holds 64 flits on the request VC and 16 flits on the response VC, so
  the partner's counters start at those values. The engine returns exactly one credit for every flit
  it received, stored or dropped, once the flit's buffer space is free.
* The engine's egress counters start at ``PARTNER_REQ_FLITS`` and ``PARTNER_RSP_FLITS``.

Doorbells
---------

A doorbell is a 16-byte posted store, or a 64-byte store for a send. The address carries routing
and rights and the data carries the operands. Supervisory software maps each user a page whose upper bits fix the source context,
destination node and context and the privileged bits, so a user can only issue what its pages allow.

Address layout
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [47:43]
     - Ignored (window base)
   * - [42:31]
     - Destination node
   * - [30:23]
     - Destination context
   * - [22:15]
     - Source context
   * - [14]
     - Management
   * - [13]
     - Interrupt
   * - [12]
     - Translation bypass
   * - [11:9]
     - Command
   * - [8]
     - Requester notification enable
   * - [7]
     - Responder notification enable
   * - [6]
     - Completer notification enable
   * - [5:0]
     - Reserved, must be zero

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Command
   * - 0
     - Put
   * - 1
     - Get
   * - 2
     - Immediate put
   * - 3
     - Notification put
   * - 4
     - Fetch-add, 64-bit
   * - 5
     - Swap, 64-bit
   * - 6
     - Compare-and-swap, 32-bit
   * - 7
     - Send (a 64-byte store, see `Send and receive`_)

Acceptance checks
~~~~~~~~~~~~~~~~~

The decoder answers SLVERR and queues nothing when any of these holds. Otherwise it answers OKAY
and the command enters the queue. Each refusal increments ``CNT_DB_REJECT``.

* A command 0 to 6 with ``AWLEN`` not 0, ``AWSIZE`` not 4 (16 bytes), or ``AWBURST`` 3.
* A command 0 to 6 whose ``WSTRB`` is not exactly ``0x0000ffff``, or whose ``WLAST`` is clear.
* A send (command 7) with ``AWLEN`` not 1, ``AWSIZE`` not 5 (32 bytes) or ``AWBURST`` not INCR,
  a ``WSTRB`` other than ``0xffffffff`` on either beat, ``WLAST`` set on the first beat or clear on
  the second.
* Address bits [5:0] are not zero.
* The global enable (``CTRL[0]``) is clear.
* The source context is not enabled, or it is in teardown.
* Management or translation bypass is set and the source context is not privileged.
* Management is set and the command is neither an immediate put nor a get.
* Management or translation bypass is set on a send.

The decoder takes every W beat of a burst, whatever its shape, before it answers B.

Command data
~~~~~~~~~~~~

Bits not listed are ignored.

.. list-table::
   :header-rows: 1

   * - Command
     - Bits
     - Field
   * - Put, get
     - [47:0]
     - Source address. For a get this is the address at the remote node.
   * -
     - [95:48]
     - Destination address. For a get this is the local address.
   * -
     - [108:96]
     - Length in bytes, 1 to 4,096.
   * - Immediate put
     - [63:0]
     - Value. Byte *i* is written at destination address + *i*.
   * -
     - [111:64]
     - Destination address.
   * -
     - [115:112]
     - Length in bytes, 1 to 8. The bytes must lie in one naturally aligned 8-byte word.
   * - Notification put
     - [63:0]
     - 64-bit value, placed in the destination's notification.
   * -
     - [71:64]
     - 8-bit value, placed in the destination's notification.
   * - Fetch-add, swap
     - [63:0]
     - Operand (addend or new value).
   * -
     - [111:64]
     - Target address, 8-byte aligned.
   * - Compare-and-swap
     - [31:0]
     - Compare value.
   * -
     - [63:32]
     - Swap value.
   * -
     - [111:64]
     - Target address, 4-byte aligned.
   * - Send
     - Both beats
     - The 64-byte message. Byte *i* is ``WDATA[8(i mod 32)+7:8(i mod 32)]`` of beat i / 32.

The requester checks the operands before it sends anything. A failure ends the command with an
error at the origin (see `Errors`_).

* Put and get: length 0 or above 4,096 is ``BAD_LENGTH``. A source or destination range that crosses
  a 4 KB page (address bits [11:0] + length > 4,096) is ``PAGE_CROSS``.
* Immediate put: length 0, above 8, or address bits [2:0] + length > 8 is ``BAD_LENGTH``.
* Atomics: a target that is not naturally aligned is ``BAD_ALIGN``.

Every put, get, immediate put and notification put moves bytes, so each side needs one translation.
An address is a network logical address (NLA) unless the bypass bit is set, in which case it is a
physical address.

Packets
-------

Packet types
~~~~~~~~~~~~

Bit 3 of the type is the VC.

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - VC
     - Length in flits
   * - 0
     - Put
     - request
     - 1 + payload, at most 65
   * - 1
     - Immediate put
     - request
     - 1
   * - 2
     - Notification put
     - request
     - 1
   * - 3
     - Get request
     - request
     - 1
   * - 4
     - Atomic request
     - request
     - 1
   * - 5
     - Send
     - request
     - 2
   * - 8
     - Get response
     - response
     - 1 + payload, at most 5
   * - 9
     - Atomic response
     - response
     - 1
   * - 10
     - NACK
     - response
     - 1
   * - 11
     - ACK
     - response
     - 1

Header flit
~~~~~~~~~~~

Every packet starts with a header flit. In every packet, the destination fields name where the
packet goes and the source fields name where it comes from, so in a response the origin of the
command is the destination.

.. list-table:: First beat
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [3:0]
     - Type
     - Packet type.
   * - [15:4]
     - Destination node
     - Routing key of the switch.
   * - [27:16]
     - Source node
     -
   * - [35:28]
     - Destination context
     - For responses, ACK and NACK, the origin's source context.
   * - [43:36]
     - Source context
     -
   * - [51:44]
     - Incarnation
     - Requests carry the source context's incarnation. Responses, ACK and NACK echo it.
   * - [52]
     - Management
     -
   * - [53]
     - Privileged
     - The source context is privileged at the origin.
   * - [54]
     - Interrupt
     - From the doorbell.
   * - [55]
     - Bypass
     - From the doorbell.
   * - [58:56]
     - Notification enables
     - [58] requester, [57] responder, [56] completer.
   * - [61:59]
     - Command
     - Command code of the doorbell.
   * - [74:62]
     - Length
     - Put: bytes of payload. Get request: bytes requested. Get response: bytes in this packet.
       Immediate put: 1 to 8. Send: 64. ACK and NACK: echo.
   * - [122:75]
     - Destination address
     - Where the bytes are written. In a get request, the origin's local address (the responder
       uses only bits [7:0]). ACK and NACK echo the put's destination address.
   * - [170:123]
     - Source address
     - Where the bytes are read. In a get request, the remote address.
   * - [178:171]
     - Tag
     - Origin tag. Echoed in responses, ACK and NACK.
   * - [186:179]
     - Generation
     - Generation of the tag. Echoed.
   * - [198:187]
     - Offset
     - Byte offset of a get response packet within the get.
   * - [202:199]
     - Error
     - Error code of a NACK, zero otherwise.
   * - [255:203]
     - Reserved
     - Zero when sent, ignored when received.

.. list-table:: Second beat
   :header-rows: 1

   * - Bits
     - Contents
   * - [127:0]
     - The command data of the doorbell (immediate value, notification-put values, atomic operands).
   * - [63:0]
     - Atomic response: the old value (a 32-bit compare-and-swap returns it in [31:0]).
   * - [255:128]
     - Reserved, zero.

Payload
~~~~~~~

Payload bytes travel in destination alignment. Payload beat *k* carries destination bytes
[(D & ~31) + 32k, (D & ~31) + 32k + 31], where D is the destination address of the packet, so the
completer writes beats straight to memory with strobes. A packet of L bytes has
n = ceil(((D mod 32) + L) / 32) payload beats. When n is odd, one pad beat follows, so the packet is
whole flits. Bytes outside [D, D + L) and the pad beat are meaningless. The requester and the
responder rotate bytes from source to destination alignment.

A get response carries at most 256 bytes, cut at the destination's 256-byte boundaries, with its own
header, offset and length, so no response packet holds the response VC for more than five flits.

Header fields of gets and atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields not named here are as in the header table. Every reply echoes the request's incarnation, tag,
generation, command, interrupt bit and notification enables, swaps the node and context fields, and
carries the replying node as source node.

.. list-table::
   :header-rows: 1

   * - Packet
     - Length
     - Destination address
     - Source address
     - Second beat
   * - Get request
     - Bytes requested
     - The origin's local address. The responder uses only bits [7:0], for the byte alignment and
       the chunk boundaries.
     - The remote source address.
     - Command data.
   * - Get response
     - Bytes in this packet
     - The request's destination address plus the offset.
     - The request's source address plus the offset.
     - Zero.
   * - Atomic request
     - 8, or 4 for compare-and-swap
     - The target address at the remote node.
     - Zero.
     - Command data (operand, or compare and swap values).
   * - Atomic response
     - Echo
     - Echo of the target address.
     - Zero.
     - [63:0] old value. A compare-and-swap returns the old 32-bit word in [31:0] and zero in
       [63:32].
   * - NACK from the responder
     - Echo
     - Echo of the request's destination address.
     - Echo of the request's source address.
     - Zero.

A get of L bytes to local address D is answered by response packets in offset order. The first
covers local bytes [D, min(D + L, (D | 255) + 1)) and each later one the next 256-byte-aligned
block of local addresses, so every packet is one AXI burst at the origin.

Abort and cut packets
~~~~~~~~~~~~~~~~~~~~~

The origin sets abort on a flit in place of payload whose memory read failed after the header had
left. The switch sets it when it cuts a packet because one end was reset. A receiver treats an abort
beat, or a head beat that arrives inside an open packet, as the end of a cut packet. It writes no
part of the chunk that was not complete, writes nothing more for that operation, releases the
operation's slot and translation, and ends the operation with error ``READ``: the completer sends
one NACK for a request packet, and the origin's response lane turns a cut response into an error
notification for its tag.

Operations
----------

Put
~~~

The requester checks the command, translates the source (read permission, owner equal to the source
context), reads the payload in 256-byte-aligned bursts, and sends the header once the first burst
has landed. Payload beats follow in order as bursts land. At the destination the completer's request
lane parses the header as it is written into the ingress buffer, checks the destination context,
translates the destination (write permission, owner equal to the destination context), writes each
256-byte-aligned chunk with one burst once the chunk's data is all in the buffer, and counts the B
responses. After the last B it writes the completer notification, if enabled, and returns one ACK.
If anything failed it writes no completer notification and returns one NACK with the first error.

The origin has 256 tags and holds one for every put. An ACK frees the tag. A NACK frees it and
writes the error notification. A put whose ACK or NACK does not arrive before the timeout ends with
``TIMEOUT``, and one whose tag is busy when its context is torn down ends with ``ABORTED``. The
requester notification of a put is written after the last payload beat has been read, so the source
buffer may then be reused.

Immediate put
~~~~~~~~~~~~~

One header flit. The destination writes one single-beat burst with strobes for the length.
Replies and notifications are as for a put.

Notification put
~~~~~~~~~~~~~~~~

One header flit. The destination writes a completer notification to the destination context's ring
whose data field is the 64-bit value and whose auxiliary field is the 8-bit value, whatever the
notification enable bits say, and returns ACK. The notification waits until every older operation of
the request lane has all its B responses, so it never overtakes the data of an earlier put.

Get
~~~

The requester allocates a tag and sends a one-flit get request with the remote source address, the
length, the local destination address, the tag and generation. The responder translates the
source (read permission, owner equal to the request's destination context), reads it in 256-byte
bursts, rotates the bytes to the destination alignment and sends 256-byte response packets. A
failure at the responder is returned as a NACK with its error. The origin's response lane checks the
tag, generation, incarnation and context, translates the local destination (write permission, owner
equal to the origin context), writes each packet and counts bytes and B responses. When every byte
has been written and every B is back, the tag is freed and the completer notification is written.

Atomics
~~~~~~~

The requester allocates a tag and sends a one-flit atomic request. The responder translates the
target (read and write permission), waits while its hazard table (8 entries, compared on address
bits [47:3]) holds the same 8-byte word, inserts the word, reads it, computes the new value, writes
it, waits for the B, removes the entry and sends the atomic response with the old value. A
compare-and-swap whose compare fails writes nothing. The old value is placed in the origin's
completer notification, which is always written for an atomic.

Notifications
-------------

Every context has a ring of 128-bit entries in host memory. An entry is written with one 16-byte
write at ring base + 16 x (write index mod size).

.. list-table:: Notification entry
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [63:0]
     - Data
     - Address of the operation at this side (put, get, immediate put), the 64-bit value
       (notification put), or the old value (atomic, origin completer notification).
   * - [71:64]
     - Auxiliary
     - 8-bit value of a notification put, or the error code of an error entry.
   * - [83:72]
     - Peer node
     - The other node of the operation.
   * - [91:84]
     - Peer context
     - The other context of the operation.
   * - [94:92]
     - Command
     -
   * - [96:95]
     - Kind
     - 0 requester, 1 responder, 2 completer, 3 error.
   * - [109:97]
     - Length
     - Bytes of the operation.
   * - [126:110]
     - Reserved
     - Zero.
   * - [127]
     - Phase
     - 1 during the first pass through the ring, flipped on each wrap.

The fields of an entry depend on its kind and command. The peer is the node and context at the
other end of the operation, and the length is that of the command (8 for fetch-add and swap, 4 for
compare-and-swap, 0 for a notification put, 64 for a send).

.. list-table:: Entry contents
   :header-rows: 1

   * - Kind
     - Ring
     - Written
     - Data
     - Auxiliary
   * - Requester
     - Source context, origin
     - Put: after the last payload beat has been read. Other commands: after the packet's tail has
       left.
     - Put: source address. Get: local destination address. Immediate put: destination address.
       Notification put: the 64-bit value. Atomic: target address. Send: message bytes [7:0].
     - Notification put: the 8-bit value. Otherwise 0.
   * - Responder
     - Request's destination context, remote node
     - After the tail of the last response packet or of the atomic response has been handed to
       the network port, where at most its last two flits may still wait for a credit.
     - Get: source address at the responder. Atomic: target address.
     - 0
   * - Completer, destination
     - Destination context
     - After every B of the operation and of every older operation of the request lane. Writes
       of younger operations, also to the same bytes, may still be waiting for their B.
     - Put and immediate put: destination address. Notification put: the 64-bit value.
     - Notification put: the 8-bit value. Otherwise 0.
   * - Completer, origin
     - Source context
     - Get: after every byte has been written and every B is back. Atomic: when the response
       arrives.
     - Get: local destination address. Atomic: the old value (for compare-and-swap, zero-extended
       32 bits).
     - 0
   * - Error
     - Source context, origin
     - When the failure is known, after every reserved write of the tag has its B.
     - The command's destination address (put and immediate put destination, get local
       destination, atomic target). Zero for a notification put. Message bytes [7:0] for a send.
     - Error code

A request packet has left when the requester has handed its tail to the network port, where at
most the packet's last two flits may still wait for a credit. Addresses in entries are the
command's addresses as written in the doorbell, network logical or, with the bypass bit, physical.
The length of an error entry is the command's length field as written, even when that length is
the error.

Ring rules:

* The size is 2^n entries, n from 0 to 15 (``RING_SIZE``). The write and read indices count entries
  modulo 2^16. The ring is full when write index - read index (mod 2^16) equals the size.
* The phase of an entry is the inverse of bit n of the write index it was written at, so software
  polls memory for the expected phase and never reads the write index.
* Software advances the read index by writing ``RING_READ``. That write enters the notification
  pipeline as an operation of its own, so it cannot be lost to a notification that read the ring
  state before it.
* A notification for a full ring is dropped, the context's overflow flag (``RING_STATUS[0]``) is set
  and ``CNT_OVERFLOW`` incremented. The engine never stalls the response path on a full ring.
* Notifications to one context from one lane appear in the ring in the order the lane retires them.

Interrupt moderation and MSI:

* A notification written for a command with the interrupt bit adds one to its context's pending
  count. The holdoff timer starts at the first pending notification.
* An MSI is one 32-bit write of the context's ``MSI_DATA`` to the global ``MSI_ADDR``. It is issued
  when the pending count reaches the count threshold (``IRQ_MOD[15:0]``, 0 disables the count) or the
  holdoff (``IRQ_MOD[31:16]`` x 256 cycles, 0 disables the timer) expires with a pending count above
  zero, and only after the B of the notification write that triggered it. The pending count and
  timer restart in the cycle the MSI is decided, so an entry counted after that cycle belongs to
  the next MSI even when it is written to memory before the MSI.

The notification engine settles these points:

* A ``RING_SIZE`` field [4:0] above 15 is stored as 15, and bits [31:5] are ignored. The ring
  registers take byte strobes, writes of ``RING_WRITE`` are ignored, and ``RING_STATUS[0]`` clears
  when a write has bit 0 set under its strobe.
* A dropped entry does not count towards the interrupt. The pending count saturates at 0xffff, and
  the count threshold is compared (count at or above the threshold) each time an interrupting entry
  is written, so a lowered threshold takes effect at the next such entry.
* The holdoff timer counts whole units of 256 cycles of a time base that starts at reset, and its
  deadline is fixed when it starts. The deadline is the first cycle of the unit that is the holdoff
  after the unit in which the first pending entry was counted, so it falls between
  (holdoff - 1) x 256 + 1 and holdoff x 256 cycles after that entry. Setting the holdoff to 0 while
  the timer runs cancels it without an MSI. A holdoff set while entries are pending and the timer is
  off starts at the next restart of the count.
* A context is armed while its holdoff timer runs. The deadline is checked at every notification to
  an armed context and by a scanner that visits the armed contexts in turn. A scanner request that
  has waited 3 cycles takes the next pipeline slot alone whenever the MSI queue has a free place,
  and notifications always leave the last place of that queue to the scanner.
* The holdoff bound is stated at ``m_axi_awvalid``. Let A be the largest number of contexts that
  at once have a holdoff set and an interrupting entry written since their last MSI, or have had a
  notification write answered with an error and no MSI since. Let W be the longest time from a
  notification write's ``m_axi_awvalid`` to its B (or, for a write still open, to the current
  cycle), the cycles in which the host holds AWREADY or WREADY low included, plus 32 cycles for the
  AXI master's arbitration. Both are taken from the deadline to the MSI. A holdoff MSI's
  ``m_axi_awvalid`` is then high no later than 32 + A x (W + 4) + 16 x W cycles after its deadline,
  whatever the load of the notification sources.
* ``MSI_ADDR`` is sampled when the MSI is decided. The MSI data is placed in its 4-byte lane of the
  beat and an entry in its 16-byte half, with strobes for those bytes only.
* An MSI may be written ahead of entries queued after its trigger. The engine stops taking
  notifications while 508 entry writes or 508 MSIs wait for their B.

Notification write errors
~~~~~~~~~~~~~~~~~~~~~~~~~

An entry write or an MSI write answered with a ``BRESP`` other than OKAY is a notification write
error. The engine then does the following, in the cycle of the B or shortly after:

* ``CNT_NTF_ERR`` is incremented and the context's write-error flag (``RING_STATUS[1]``) is set. The
  flag clears when a write of ``RING_STATUS`` has bit 1 set under its strobe.
* The first-error registers capture the error when they are free, with code ``NTF_WRITE``, the
  ring's context, the entry's command (0 for an MSI), bit 15 clear, ``ERR_NODE`` zero and the
  address of the failed write in ``ERR_ADDR``. It has the lowest capture priority.
* A failed entry counts as written. The write index has already moved past it, the entry stays
  counted in the ring's occupancy until software moves the read index past it, and its contents in
  memory are unknown.
* A failed entry write sends the context's MSI after that B, whatever the count threshold and the
  holdoff and whether or not the command had the interrupt bit. The MSI is decided at the next
  scanner visit of the context or at its next notification, whichever comes first. The pending
  count and timer then restart as for any MSI. An MSI that moderation decided for the same entry
  is the same MSI, and no second one is sent. Failures reported while the context already owes the
  MSI of a failed entry are paid by that one MSI.
* A failed MSI write leaves the interrupt pending. The next entry written to the context after the
  report, with or without the interrupt bit, sends the MSI again after its B whatever the
  moderation. The debt is paid by the next MSI decided for the context and owed again if that MSI
  fails too, so it lasts until an MSI write of the context is answered OKAY.
* The flags and the debts take effect two cycles after the B. A report in the same cycle as a
  ``RING_STATUS`` clear or an MSI decision for the context wins over it. Teardown of a context
  waits until it owes no MSI after a failed entry.

Because software polls the ring by phase, a failed entry would stop a polling consumer at that
slot. When the MSI handler finds ``RING_STATUS[1]`` set, clear it, then read ``RING_WRITE`` and
treat every slot from your read index up to that write index as written. Skip slots whose phase is
not the expected one, and move ``RING_READ`` to the write index.

Send and receive
----------------

A send carries a 64-byte message from a user process to a context at another node. The sender
writes the message with one 64-byte store into its doorbell page, with command 7 in the address.
The destination engine places the message in the next free slot of the destination context's
receive ring, which the receiver's supervisory software has set up in host memory, and then writes
a receive record into the same slot. The receiver polls its ring by the record's phase bit, as it
polls a notification ring. A send needs no host read at the origin and no translation at either
end.

Send at the origin
~~~~~~~~~~~~~~~~~~

An accepted send takes four consecutive queue entries: the first holds the routing fields and
message bytes [15:0], and the other three hold bytes [63:16]. The decoder writes the four entries in
consecutive cycles, and no other entry comes between them. The requester takes a tag for the send,
as for a put, and sends a SEND packet on the request VC: a header flit and one payload flit. The
header leaves as soon as the first entry has been decoded. Sends leave in queue order with the
other commands.

The SEND header carries type 5, the destination and source nodes and contexts, the source
context's incarnation, the interrupt bit and notification enables of the doorbell, command 7,
length 64, the tag and its generation. Both addresses, the offset, the error code and the
management, privileged and bypass bits are zero, and so is the header's second beat. The payload
flit carries message bytes [31:0] in its first beat and [63:32] in its second, byte *i* in lane
*i* mod 32.

The tag is held until the ACK, a NACK, the timeout or a teardown, and the send then ends with
exactly one of the following at the origin:

.. list-table::
   :header-rows: 1

   * - End
     - At the origin
   * - ACK
     - Nothing more. The tag is freed.
   * - NACK
     - One error entry with the NACK's code.
   * - Timeout
     - One error entry with ``TIMEOUT``. A later ACK or NACK is dropped and counted in
       ``CNT_LATE_DROP``.
   * - Teardown of the source context
     - One error entry with ``ABORTED``, for a send still queued, waiting for a tag, or holding a
       busy tag. A queued send sends nothing.

The requester notification of a send, if enabled, is written after the packet's tail has left. Its
data field, and that of a send's error entry, is message bytes [7:0], which software can use to
find the send to repeat. Both entries have command 7, length 64 and the destination node and
context as peer. ``ERR_ADDR`` captures zero for a send. The responder and completer notification
enables of a send are ignored.

Receive rings
~~~~~~~~~~~~~

A context's receive ring holds 2^n slots of 128 bytes (n from 0 to 15, ``RECV_SIZE``) at a
physical, 128-byte aligned base (``RECV_BASE``). Slot *k* starts at base + 128 *k*. Its bytes
[63:0] hold the message and bytes [79:64] hold the receive record. Bytes [127:80] are never
written.

The engine keeps a 16-bit write index (``RECV_WRITE``) and software a 16-bit read index
(``RECV_READ``), both modulo 2^16. A send is given slot write index mod 2^n, and the write index
then advances. The ring is full when write index - read index (mod 2^16) equals 2^n. Software
returns slots by writing ``RECV_READ``.

The record is 128 bits in the layout of a notification entry:

.. list-table:: Receive record
   :header-rows: 1

   * - Bits
     - Field
     - Contents
   * - [63:0]
     - Data
     - Message bytes [7:0]. Zero in an error record.
   * - [71:64]
     - Auxiliary
     - Zero, or the error code of an error record (``READ`` or ``WRITE``).
   * - [83:72]
     - Peer node
     - The sending node.
   * - [91:84]
     - Peer context
     - The sending context.
   * - [94:92]
     - Command
     - 7.
   * - [96:95]
     - Kind
     - 2 (completer) for a delivered message, 3 (error) for a failed one.
   * - [109:97]
     - Length
     - 64.
   * - [125:110]
     - Slot
     - The slot index, write index mod 2^n at allocation.
   * - [126]
     - Reserved
     - Zero.
   * - [127]
     - Phase
     - The inverse of bit n of the write index at allocation, so 1 during the first pass.

Every slot that is given to a send gets exactly one record, so software never finds a hole that it
cannot see past. A record of kind error means that the slot's message bytes are not valid. The
record is written after the message's B, with one 16-byte write.

To set up a ring, write ``RECV_BASE_LO``, ``RECV_BASE_HI`` and ``RECV_SIZE`` while the ring is
disabled, set ``RECV_READ`` to ``RECV_WRITE`` (the write index is kept when a ring is disabled),
and then set ``RECV_CTRL[0]``. Writes of the base and size are ignored while the ring is enabled or
while a slot is still owed its record. To move or free a ring, clear ``RECV_CTRL[0]``, wait until
``RECV_STATUS[1]`` (drained) reads 1, and only then reuse the memory or write the new base and
size. A send that was given a slot before the ring was disabled still writes its message and
record there, and drained stays 0 until that record's B.

Send at the destination
~~~~~~~~~~~~~~~~~~~~~~~

The completer's request lane parses the SEND header as it is written into the ingress buffer and
checks it in the order of `Errors`_: global enable (``NODE_DISABLED``), destination context enabled
and not in teardown (``CTX_DISABLED``), then the management bit (``UNSUPPORTED``). The header's
length and addresses are ignored. A send that passes asks the receive unit for a slot of the
destination context. The receive unit refuses it with ``RECV_DISABLED`` when the ring is not
enabled, and with ``RECV_FULL`` when the ring is full, which also sets the context's refused flag
(``RECV_STATUS[0]``) and increments ``CNT_RECV_FULL``. A refused send writes nothing and is answered
by one NACK with its code.

The answer follows the ring state at the slot request, not at the header's arrival. The request
can follow the header by many cycles while older operations of the request lane are served, and a
``RECV_READ`` or ``RECV_CTRL`` write that takes effect in that time decides the answer. A send whose
header reached a full ring may therefore still be given a slot, and one whose header reached an
enabled ring may be refused with ``RECV_DISABLED``. Whichever answer is given, the write index, the
record, the refused flag, ``CNT_RECV_FULL`` and the origin's entry all follow it.

An accepted send writes its message with one 2-beat burst at the slot's address, physical and not
translated, through the same atomic hazard gate as every completer write. When the write's B and
those of every older operation of the request lane have returned, the lane writes the record at
slot address + 64 and answers with ACK. The record is written whatever the completer notification
enable says.

A send that was given its slot and then fails still writes a record, of kind error, and is answered
by one NACK with the same code: ``READ`` when its packet was cut (an abort beat, or a head beat
inside the packet, for example after the sender's reset), and ``WRITE`` when the message write was
answered with an error. The first failure wins in the order node, context, management, slot, data.

A record is written by the notification engine but outside the notification ring. It is never
dropped and does not move ``RING_WRITE``. It counts towards the destination context's interrupt
when the doorbell's interrupt bit was set, and its MSI follows the record's B, as for an entry. A
record write answered with an error is a notification write error (see `Notification write
errors`_) with command 7 and the record's address. The slot still counts as returned for drained.
When the MSI handler finds ``RING_STATUS[1]`` set, treat every slot up to ``RECV_WRITE`` whose
record does not show the expected phase as failed, as for a notification ring.

A send is charged to the inbound epoch like a put, so a teardown waits for it, and the teardown's
end also waits for the record's B.

Translation
-----------

The NLA space is one global space of 4 KB pages. The translation table is a flat array of 8-byte
entries at ``TT_BASE``. Page number P = NLA[47:12] uses the entry at ``TT_BASE`` + 8P. A page number
at or above ``TT_SIZE`` faults without a memory read.

.. list-table:: Translation table entry
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Valid
   * - [1]
     - Read permitted
   * - [2]
     - Write permitted
   * - [3]
     - Reserved
   * - [11:4]
     - Owner context
   * - [47:12]
     - Frame number (physical address bits [47:12])
   * - [63:48]
     - Reserved

A translation succeeds when the entry is valid, the owner is the context on whose behalf the access
is made, and the access has its permission (read for a put's source and a get's source, write for
every destination, both for an atomic target). Otherwise the operation fails with ``XLAT_FAULT``.
The physical address is the frame number followed by NLA[11:0].

The TLB holds 1,024 entries, 4 ways of 256 sets. A hit answers two cycles after the request. Up to
eight walks are in flight, and lookups that hit are answered while they run (hit under miss) unless
a miss waits for a free walk. A miss costs one 8-byte read of the table. The completer and the
responder take request-VC packets in arrival order, so a get or atomic waits behind earlier puts
whose destination walk is open, even when its own lookup would hit. At the origin, replies that
arrive behind a get response packet waiting for its walk are taken only up to a bound, and the
rest wait for that walk, so their tags can time out meanwhile.

Invalidation: software writes ``INV_PAGE`` and then ``INV_CMD`` (one page, every entry of one
context, or all). ``INV_STATUS[0]`` (busy) clears one cycle before ``INV_STATUS[1]`` (done) sets,
and once busy reads 0 no operation holds a translation that the invalidation removed. Software may
then reuse the frames. One invalidation runs at a time.

The translation unit settles these points, which its testbench checks:

* The set index is page number bits [7:0]. A fill replaces a valid way that holds the same page,
  else the first invalid way, else the pseudo-LRU victim. Entries that are not valid, and walk read
  errors, fault the waiting lookups and are never filled.
* A walk reads the 32-byte beat that holds the entry (``TT_BASE + 8P`` with bits [4:0] cleared,
  ``TT_BASE[2:0]`` ignored).
* Every lookup is charged to the epoch in force in the cycle it is accepted, which is its set-read
  cycle, joiners included. Each client's in-order return buffer holds 8 results, and a client's
  lookups are refused while its 8 places are taken.
* A page invalidation reads its set in the command cycle, and a fill reads its set and writes it
  back in the next cycle, because the RAM has no write mask. No lookup is accepted in those read
  cycles, and a clear or fill written in a lookup's set-read cycle is forwarded to that lookup.
* Every invalidation command marks all walks in flight stale. A fill whose write falls in a command
  cycle is dropped. An invalidation of all entries clears the valid bits in its command cycle, and a
  context invalidation sweeps one set per cycle, sharing the read port with lookups.
* ``inv_done`` pulses one cycle after the old epoch's count is seen to be zero.
* A table read answered with an error faults every waiting lookup with ``XLAT_FAULT``. A page
  number at or above 2^32 is always at or above ``TT_SIZE`` and faults without a read.

Every memory access of the engine is translated except those of a command with the bypass bit,
which only a privileged context may set: a put's source at the origin (read, at decode), a put's or
immediate put's destination (write, as the header enters the ingress buffer), a get's source
(read) and an atomic's target (read and write) at the responder, and a get's local destination at
the origin (write, for each response packet). A management get's local destination is translated
like that of any get. Notification puts and the register access of a management command at the
destination are never translated.

Errors
------

Every accepted command ends in exactly one of two ways. Success writes each enabled notification
once. Failure writes one error notification (kind 3, the code in the auxiliary field) to the source
context's ring at the origin and no completer notification anywhere.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised by
     - Outcome
   * - 1
     - ``BAD_LENGTH``
     - Origin requester
     - Error notification. Nothing sent.
   * - 2
     - ``PAGE_CROSS``
     - Origin requester
     - Error notification. Nothing sent.
   * - 3
     - ``BAD_ALIGN``
     - Origin requester (atomics)
     - Error notification. Nothing sent.
   * - 4
     - ``XLAT_FAULT``
     - Origin requester (source), destination completer, remote responder, origin response lane
     - At the origin an error notification. Remotely a NACK, which the origin turns into one.
   * - 5
     - ``READ``
     - Origin requester, remote responder, any receiver of a cut packet
     - Before the header leaves, an error notification at the origin. After, an abort flit. The
       destination NACKs and the origin does not notify the read error itself.
   * - 6
     - ``WRITE``
     - Destination completer, origin response lane
     - NACK, or an error notification at the origin.
   * - 7
     - ``TIMEOUT``
     - Origin tag scanner
     - Error notification. Late replies for the tag are dropped and counted.
   * - 8
     - ``ABORTED``
     - Origin requester and get tracker during teardown
     - Error notification for each queued command of the context, each command waiting for a tag
       and each command whose tag is busy when the teardown starts.
   * - 9
     - ``CTX_DISABLED``
     - Destination completer or responder
     - NACK. The destination context is disabled or in teardown.
   * - 10
     - ``MGMT_DENIED``
     - Destination completer or responder
     - NACK. A management packet that is not privileged or names an unprivileged context.
   * - 11
     - ``NODE_DISABLED``
     - Destination completer or responder
     - NACK. The destination's global enable is clear.
   * - 12
     - ``UNSUPPORTED``
     - Destination completer or responder
     - NACK. A packet that a correct origin never sends (the management bit on a put or
       notification put, or an atomic request whose command is not an atomic).
   * - 13
     - ``NTF_WRITE``
     - Notification engine
     - Never in a notification. A notification entry, receive record or MSI write answered with an
       error, captured in ``ERR_INFO`` only (see `Notification write errors`_).
   * - 14
     - ``RECV_FULL``
     - Destination receive unit
     - NACK. The destination context's receive ring is full.
   * - 15
     - ``RECV_DISABLED``
     - Destination receive unit
     - NACK. The destination context's receive ring is not enabled.

A destination sends exactly one ACK or NACK for every request packet it parses, after the last B of
the operation, carrying the first error. A NACK or response is dropped at the origin, and
``CNT_STALE_DROP`` incremented, when its destination context is disabled there or its incarnation
differs from the context's current one. A response whose tag is free or whose generation differs is
dropped and ``CNT_LATE_DROP`` incremented. A reply that meets both rules counts as stale. Every error
found at the origin increments ``CNT_LOCAL_ERR``, every NACK sent ``CNT_NACK_TX``, every NACK
received ``CNT_NACK_RX``. ``CNT_DB_REJECT`` counts refused doorbell writes, not doorbell reads.

A command that a timeout or a teardown ends drops every reply that still arrives for it, and an ACK
or NACK dropped this way counts in neither ``CNT_ACK_RX`` nor ``CNT_NACK_RX``. You can tell from the
command's end whether its ACK or NACK was taken: an error notification with ``TIMEOUT`` or
``ABORTED`` means that it was dropped. After a timeout a reply counts in ``CNT_LATE_DROP``. After a
teardown it counts in ``CNT_LATE_DROP`` when the origin takes it before the teardown completes and
in ``CNT_STALE_DROP`` after. The port does not show on which side of the completion the origin took
a reply that arrived before ``TD_STATUS[1]`` read 1, so for such replies only the sum of the two
counters is defined. A reply that arrives after ``TD_STATUS[1]`` has read 1 counts in
``CNT_STALE_DROP``, unless the context has been enabled again under the same incarnation.

The first failure of this node's own commands after ``ERR_INFO`` was cleared is captured in
``ERR_INFO``, ``ERR_NODE`` and ``ERR_ADDR``: an error found at the origin, or a NACK received.
Refused doorbells and NACKs this node sends are not captured. The context is the command's source
context and the node its destination node. The address is the one at fault:

.. list-table::
   :header-rows: 1

   * - Error
     - Captured address
   * - ``BAD_LENGTH``
     - Destination address
   * - ``PAGE_CROSS``
     - The crossing address, the source address when both cross
   * - ``READ`` at the origin
     - Source address
   * - ``BAD_ALIGN`` of an atomic at the origin
     - The atomic's target address
   * - ``UNSUPPORTED`` at the origin
     - Destination address of the command, zero when it has none
   * - Any NACK
     - The put's destination address, echoed by the NACK
   * - ``XLAT_FAULT`` of a put's source at the origin
     - Source address
   * - ``TIMEOUT``, and ``READ``, ``WRITE`` or ``XLAT_FAULT`` found by the origin's response lane
     - The command's destination address (put destination, get local destination, atomic target)
   * - ``ABORTED``
     - The command's destination address (as for ``TIMEOUT``), zero for a notification put
   * - Any error of a send
     - Zero

When several sources report in one cycle, the requester's error is captured first, then the get
tracker's, then a NACK, then a notification write error. A counter that two sources increment in
one cycle counts both events.

A destination checks a request in this order and reports the first failure: global enable
(``NODE_DISABLED``), destination context (``CTX_DISABLED``), management or an unsupported type
(``MGMT_DENIED`` or ``UNSUPPORTED``), translation (``XLAT_FAULT``) or, for a send, the receive slot
(``RECV_DISABLED``, ``RECV_FULL``), length and page (``BAD_LENGTH``, ``PAGE_CROSS``), then the data
writes (``READ`` for a cut or poisoned packet, ``WRITE``).

Registers
---------

All registers are 32 bits at word addresses. Address bits [1:0] are ignored, and write strobes
select the bytes written. Reset clears every stored register to zero. A read answers two cycles
after the AR handshake, and B comes two cycles after both AW and W are held, except for the
per-context ring, interrupt and MSI registers (offsets +0x04 to +0x20), which are kept by the
notification engine, and the receive-ring registers (offsets +0x24 to +0x3c), which are kept by
the receive unit. Both answer within 16 cycles.

* Counters saturate at 0xffffffff. A write with any strobe set clears a counter. An event in the
  same cycle as the clear leaves the counter at 1.
* A write to a read-only register is answered OKAY and changes nothing.
* An address that is not mapped reads zero with SLVERR and ignores writes with SLVERR.
* A write of ``ERR_INFO`` with bit 31 set clears the capture and its fields. An error in the same
  cycle is captured. When an origin error and a NACK arrive in the same cycle, the origin error is
  captured.
* ``INV_CMD`` and ``TD_CMD`` start a command only when the write has at least one strobe set, and
  fields in byte lanes that are not written read as zero. A write of either while its command is
  busy is answered SLVERR, with or without strobes. Reads of either register return zero. An
  ``INV_CMD`` kind of 3 invalidates all entries.
* ``TD_CMD`` for a context that is not enabled runs a full teardown. A write of ``CTX_CTRL`` in the
  cycle a teardown completes does not set the enable bit that the completion clears.
* The done bits of ``INV_STATUS`` and ``TD_STATUS`` stay set when a done event meets a write that
  clears them. ``TD_STATUS[15:8]`` keeps the last context after the teardown ends.
* A ``RECV_SIZE`` write whose value after the byte strobes is above 15 stores 15. Writes of
  ``RECV_WRITE`` are ignored, and ``RECV_STATUS[0]`` clears when a write has bit 0 set under its
  strobe. Writes of ``RECV_BASE_LO``, ``RECV_BASE_HI`` and ``RECV_SIZE`` are answered OKAY and
  ignored while ``RECV_CTRL[0]`` is set or a slot of the ring is owed its record.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x43574d41.
   * - 0x0004
     - ``CTRL``
     - RW
     - [0] global enable. While clear, doorbells are refused and inbound requests are NACKed.
   * - 0x0008
     - ``NODE_ID``
     - RW
     - [11:0] this node's number, placed in every packet's source node.
   * - 0x000c
     - ``STATUS``
     - RO
     - [0] teardown busy, [1] invalidation busy.
   * - 0x0010
     - ``TIMEOUT``
     - RW
     - [15:0] tag timeout in units of 256 cycles, 0 disables. Each busy tag's age is compared
       with the current value, so a write applies to busy tags at once and 0 stops their
       timeouts.
   * - 0x0014
     - ``VERSION``
     - RO
     - [15:8] major and [7:0] minor release, 0x00000101 for release 1.1.
   * - 0x0020, 0x0024
     - ``TT_BASE_LO``, ``TT_BASE_HI``
     - RW
     - Translation table base, bits [31:3] and [47:32].
   * - 0x0028
     - ``TT_SIZE``
     - RW
     - Number of table entries.
   * - 0x0030
     - ``INV_CMD``
     - WO
     - [1:0] 0 page, 1 context, 2 all, [15:8] context. A write starts an invalidation.
   * - 0x0034, 0x0038
     - ``INV_PAGE_LO``, ``INV_PAGE_HI``
     - RW
     - NLA page number, bits [31:0] and [35:32].
   * - 0x003c
     - ``INV_STATUS``
     - RO, W1C
     - [0] busy, [1] done (write 1 to clear).
   * - 0x0040
     - ``TD_CMD``
     - WO
     - [7:0] context. A write starts its teardown.
   * - 0x0044
     - ``TD_STATUS``
     - RO, W1C
     - [0] busy, [1] done (write 1 to clear), [15:8] context.
   * - 0x0050, 0x0054
     - ``MSI_ADDR_LO``, ``MSI_ADDR_HI``
     - RW
     - MSI address, bits [31:2] and [47:32].
   * - 0x0080
     - ``CNT_DB_REJECT``
     - RW
     - Doorbells answered SLVERR.
   * - 0x0084
     - ``CNT_LOCAL_ERR``
     - RW
     - Errors found at this node as origin (requester checks, reads before the header, timeouts).
   * - 0x0088
     - ``CNT_NACK_TX``
     - RW
     - NACKs sent.
   * - 0x008c
     - ``CNT_NACK_RX``
     - RW
     - NACKs received and accepted.
   * - 0x0090
     - ``CNT_STALE_DROP``
     - RW
     - Responses, ACKs and NACKs dropped for context or incarnation.
   * - 0x0094
     - ``CNT_LATE_DROP``
     - RW
     - Responses dropped for a free tag or a generation mismatch.
   * - 0x0098
     - ``CNT_ABORT_RX``
     - RW
     - Packets received cut or aborted, and request-VC packets of an unknown type, which are
       dropped whole.
   * - 0x009c
     - ``CNT_OVERFLOW``
     - RW
     - Notifications dropped on full rings.
   * - 0x00a0
     - ``CNT_ACK_RX``
     - RW
     - ACKs received and accepted.
   * - 0x00a4
     - ``CNT_NTF_ERR``
     - RW
     - Notification entry, receive record and MSI writes answered with an error.
   * - 0x00a8
     - ``CNT_RECV_FULL``
     - RW
     - Sends refused because the receive ring was full.
   * - 0x00c0
     - ``ERR_INFO``
     - RO, W1C
     - [3:0] code, [11:4] context, [14:12] command, [15] reported by NACK, [31] valid. Writing
       bit 31 clears the capture.
   * - 0x00c4
     - ``ERR_NODE``
     - RO
     - [11:0] peer node of the first error.
   * - 0x00c8, 0x00cc
     - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - RO
     - Address of the first error, bits [31:0] and [47:32].

Per-context registers
~~~~~~~~~~~~~~~~~~~~~

Context *c* has 64 bytes at 0x4000 + 0x40 x *c*.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - ``CTX_CTRL``
     - RW
     - [0] enable, [1] privileged, [15:8] incarnation, [16] teardown in progress (RO).
   * - +0x04, +0x08
     - ``RING_BASE_LO``, ``RING_BASE_HI``
     - RW
     - Ring base, bits [31:4] and [47:32].
   * - +0x0c
     - ``RING_SIZE``
     - RW
     - [4:0] log2 of the ring size in entries, 0 to 15.
   * - +0x10
     - ``RING_WRITE``
     - RO
     - [15:0] hardware write index.
   * - +0x14
     - ``RING_READ``
     - RW
     - [15:0] software read index.
   * - +0x18
     - ``RING_STATUS``
     - RO, W1C
     - [0] overflow, [1] write error.
   * - +0x1c
     - ``IRQ_MOD``
     - RW
     - [15:0] count threshold, [31:16] holdoff in units of 256 cycles.
   * - +0x20
     - ``MSI_DATA``
     - RW
     - MSI data of the context.
   * - +0x24, +0x28
     - ``RECV_BASE_LO``, ``RECV_BASE_HI``
     - RW
     - Receive ring base, bits [31:7] and [47:32].
   * - +0x2c
     - ``RECV_SIZE``
     - RW
     - [3:0] log2 of the receive ring size in slots, 0 to 15.
   * - +0x30
     - ``RECV_CTRL``
     - RW
     - [0] enable.
   * - +0x34
     - ``RECV_WRITE``
     - RO
     - [15:0] hardware write index.
   * - +0x38
     - ``RECV_READ``
     - RW
     - [15:0] software read index.
   * - +0x3c
     - ``RECV_STATUS``
     - RO, W1C
     - [0] refused for a full ring (write 1 to clear), [1] drained, set while no slot of the ring
       is owed its record, whether or not the ring is enabled, [31:16] slots given to sends whose
       record has not had its B.

A plain write that clears ``CTX_CTRL[0]`` refuses the context's new doorbells and drops its replies
as stale. Commands already accepted still leave and end only by ``TIMEOUT``, never while
``TIMEOUT`` is 0, so a context with work in flight is stopped with ``TD_CMD``.

Software sets a new incarnation each time it enables a context. Every request packet carries the
source context's incarnation, and replies from before a teardown or a reset are then dropped.

Teardown and management
-----------------------

Writing ``TD_CMD`` starts the teardown of one context. From then on the decoder refuses the
context's doorbells, the completer and responder NACK new inbound requests for it with
``CTX_DISABLED``, the receive unit clears the context's ring enable, and the requester turns each of its queued commands into an ``ABORTED`` error
notification as it reaches the head of the queue, ahead of every other origin check. A command of
the context that has passed the head but has no tag yet when the teardown starts also ends
``ABORTED`` when it reaches tag allocation, and sends no packet. A command holds its tag from the
cycle its header enters the requester's four-flit output queue (a put's header waits for its first
payload burst to land). After the ``TD_CMD`` handshake only packets already in that queue or in the
network port can still leave, and each of them ends ``ABORTED`` unless a reply ended it first.

The teardown ends every busy tag of the context itself. Each such command (put, immediate put,
notification put, get or atomic) ends with exactly one ``ABORTED`` error notification. A tag ends at
most once. Teardown, timeout, a NACK and a failure found by the response lane each set the tag's end
code, the first of them wins, and a tag with an end code refuses every later reply. A reply claimed
before the end code was set keeps its reserved write, and the tag's one notification is written
after that write's B. For a reply that reaches the origin before its tag's end code is set, whether
it is claimed (a cut one then counting only in ``CNT_ABORT_RX``) or refused and counted in
``CNT_LATE_DROP`` is free. The tag's generation steps when it frees, so every later reply for it is
dropped and counted in ``CNT_LATE_DROP``. An ended get or atomic may still have taken effect at the
remote node, and part of a get's data may have been written locally.

Teardown completes when all of the following hold, and then the context is disabled and
``TD_STATUS[1]`` sets:

* every command queued before the ``TD_CMD`` write has passed the requester,
* every tag of the context is free, which waits only for the B of writes already reserved,
* every inbound operation that the completer or responder accepted before the command has ended,
  which waits only for its own memory accesses and for its reply to be handed to the network port
  (at most its last two flits may still wait there for a credit),
* every notification for the context has been written.

None of these waits for a remote node or for ``TIMEOUT``, so a teardown ends with ``TIMEOUT`` at 0
and every peer silent. Inbound operations are counted by epoch, not by context, so the teardown also
waits for the inbound operations of other contexts accepted before it. While a teardown waits, the
ring of the context still takes its ``ABORTED`` entries and the notifications of operations that end.
One teardown runs at a time.

A send to the context that was given its slot before the teardown started still writes its message
and record, and the teardown waits for the record's B. A send that asks for a slot after the
enable was cleared is refused with ``RECV_DISABLED``. The ring's write index and base are kept, so
software that enables the context and its ring again sets ``RECV_READ`` first.

A management immediate put or a management get reaches the destination's register file instead of
memory, at the register offset given by the destination address (immediate put) or the source
address (get), bits [15:0]. Both move exactly 4 bytes at a 4-byte aligned register address,
otherwise the origin requester fails the command with ``BAD_LENGTH``. The local destination of a
management get is not checked. The register access at the destination is never translated, and a
management get's local destination at the origin is translated unless the bypass bit is set, like
that of any get. The origin's decoder requires a privileged source context and refuses the
management bit on every other command (see `Acceptance checks`_). The destination requires the
packet's privileged bit and a privileged destination context, and NACKs with ``MGMT_DENIED``
otherwise. A register access that the register file would answer with SLVERR is NACKed with
``WRITE`` (put) or ``READ`` (get). A management get's 4 bytes are written at the origin like any get
response. Remote register accesses and the local AXI4-Lite slave reach the register file one at a
time. A local access to a global register is never held back by a remote access, so it keeps the
response times given in `Registers`_, and a remote access that arrives in the same cycle takes
effect after it. Accesses to the ring, interrupt and MSI registers from either side are served in
turn.

At the destination, the management bit on a put or notification put is answered with
``UNSUPPORTED``, and a management immediate put or get that is not 4 bytes at a 4-byte aligned
address with ``BAD_LENGTH`` (after the ``MGMT_DENIED`` check). A management immediate put writes its
completer notification, if enabled, once the register write has succeeded, and a management get its
responder notification like a 4-byte get.

Reset
-----

``rst_n`` clears every piece of control state: the command queue, tags, TLB valid bits, epochs,
operation slots, ring write indices, every receive ring's enable, indices, count and refused flag,
registers and credit counters. RAM contents are not cleared and
are never used before they are written. From the first clock edge with ``rst_n`` low until reset
ends, every READY output is low, no credit is returned and no valid is driven. After reset the
egress counters start at the partner's depth, and the ingress drops beats until the next head beat.

The integrator must reset the AXI fabric ports on all three AXI interfaces and the network
partner's port together with the engine, and hold ``rst_n`` until their outstanding transactions are
discarded. Otherwise a burst cut by reset leaves the fabric expecting W beats, and late R data for a
reused ID would be taken as payload.

A reset of one node loses that node's work in flight. Its peers see the following and continue:

* A packet that the reset node was sending is ended by the switch with an abort beat, so the peer
  discards the partial chunk and NACKs to a node whose contexts are disabled. The NACK is dropped
  there.
* A packet the switch was delivering to the reset node is discarded.
* Operations of the peer whose replies the reset node will never send end with ``TIMEOUT``.
* Replies to the reset node's old commands arrive with an old incarnation or for a disabled context,
  and are dropped and counted.
* A send that the reset node was sending and that was given its slot gets an error record
  (``READ``) in that slot, so the peer's ring never keeps a slot without a record.

Ordering
--------

Where requests meet on one address or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two puts or immediate puts from one source context to one destination address
     - They land in issue order. Commands leave the queue in order, the request VC is in order, and
       the destination writes them with one AXI ID.
   * - Two puts from different sources to one address
     - The order is free. The final bytes are those of one of them, byte by byte per write.
   * - Put followed by a notification put to the same context
     - The notification is written after every B of the put.
   * - Two notifications to one ring
     - Entries from one lane appear in the lane's retire order. Entries from different lanes and
       units are in the order the notification arbiter takes them.
   * - Register write to ring state against notifications
     - The write takes effect at one point in the stream of notifications to that ring. Neither is
       lost.
   * - Two atomics on one 8-byte word
     - Serialized by the hazard table. The result equals some order of the two.
   * - Compare-and-swaps from two nodes on one word in consecutive cycles
     - One succeeds first, the other sees its result.
   * - Put (or get response) and atomic on one word
     - A completer write of either lane waits for an overlapping atomic, and an atomic waits for
       every completer write that passed the gate before or in the cycle of its insert and has no B.
       The result is one order or the other, and no byte of either is lost.
   * - Get and put or atomic on one address
     - Not ordered. A get may return bytes from before or after the write.
   * - Two replies for one tag
     - Only replies with the tag's current generation are used. A reply after timeout is dropped.
       The scanner frees a timed-out tag only when no write for it is reserved or waiting for a B.
   * - Invalidation against operations in flight
     - An operation that translated before the invalidation completes its access with the old
       translation. The invalidation completes after the last such access has finished.
   * - Teardown against queued and outstanding work
     - Queued commands and busy tags of the context end ``ABORTED`` unless a reply, a NACK or a
       timeout ended the tag first. Inbound requests arriving after the start are NACKed. See
       `Teardown and management`_.
   * - W before AW at the doorbell
     - WREADY stays low until the AW is accepted. The beat then passes the same checks.
   * - Sends to one destination context
     - Slots are given, and records written, in the order the sends arrive at the destination.
       Sends from one source context to one node arrive in queue order.
   * - Put, immediate put or notification put followed by a send from one source context to one
       node
     - The send's record is written after every B of the earlier operation. Its message write
       may be issued before the earlier put's last B.
   * - Sends to different nodes
     - Not ordered.
   * - Write of ``RECV_READ`` or ``RECV_CTRL`` in the cycle a slot is given
     - Register operations and slot requests pass through one pipeline, one per cycle. Each takes
       effect at one point in that order, and neither is lost.
   * - Base or size write against sends in flight
     - Ignored while the ring is enabled or a slot is owed its record, so a send never writes
       outside the ring that gave it its slot.
   * - Teardown of the receiving context against sends
     - A send given its slot before the start completes with its record and ACK. Later sends are
       refused with ``CTX_DISABLED`` at the header check, or with ``RECV_DISABLED``.
   * - Teardown of the sending context against its sends
     - Queued sends end ``ABORTED`` and send nothing. A send holding a tag ends ``ABORTED`` at the
       origin, and its message may still be delivered and recorded at the destination.
   * - Reset of the sending node against a send in flight
     - The switch cuts the packet with an abort beat. A send given its slot writes an error record
       (``READ``) and its NACK is dropped at the reset node.
   * - Reset of the receiving node against sends to it
     - Its rings are disabled by the reset. The sender's sends end with ``TIMEOUT``, or with a NACK
       once the node is running again.

Protocol rules
--------------

These rules were settled with the protocol models (the Protocol models document gives each model,
its size and the counterexample behind each rule). They bind the get tracker, the responder and the
translation unit.

* A tag's timeout counts from the cycle in which the last beat of its request packet leaves the
  requester.
* A tag fails by timeout, NACK, teardown or a failure found by the response lane. A failed tag
  drops every later reply for it (ACK, atomic response and chunks alike) and is freed, with its one
  error notification, only when no write of it is reserved or waiting for a B. The error code is
  that of the first cause, and a cause in the same cycle as a claim is seen by that claim. The
  generation increments when a tag is freed, and reset clears every generation.
* A timed-out put or atomic may still take effect at the destination. Its error notification means
  that the outcome is unknown.
* A get that fails at the responder ends with one NACK in place of its remaining chunks. Chunks
  already sent are written at the origin before the NACK is acted on.
* The hazard table grants completer writes and atomics in one update per cycle. A completer write
  waits only for an overlapping atomic in the table. A write counts as outstanding from the cycle it
  passes the gate's check until its B, and an atomic waits only for outstanding writes that passed
  the check before or in the cycle of its insert. The request lane issues its AWs in arrival order,
  so a chunk held by the hazard table holds the chunks behind it.
* A put refused during teardown still takes an operation slot, so its NACK keeps arrival order.
  Inbound operations are counted by epoch, not by context, as a rule below gives.
* Requests carry only the source incarnation. Software must not enable a torn-down context again
  until its peers have stopped sending to it, and must not reuse an incarnation while packets that
  carry it may still be in the network.
* In the translation unit, valid bits are sampled in the set-read cycle. A miss with no joinable and
  no free walk holds the compare stage. A stale walk takes no joiners. A request that joins a walk
  in the cycle the walk returns takes its result in that cycle. A walk that returns in the cycle of
  an invalidation command is stale and is not filled. A sweep marks walks stale when it starts and
  flips the epoch after it has cleared its last set.
* A tag ends only after the tail of its request packet has left the requester. A destination with
  no write to make may NACK a put before the put's tail has arrived, and the origin then waits for
  the tail before it frees the tag.
* A request that passes the node, context and management checks and has no bypass bit is looked up
  in the translation unit even if a later check fails, so ``XLAT_FAULT`` is reported ahead of
  ``BAD_LENGTH``, ``PAGE_CROSS``, ``BAD_ALIGN`` and a cut request. The response lane reports
  ``XLAT_FAULT`` ahead of a cut or malformed response packet.
* A client releases a translation at once when the operation ends without an access, after the
  last R beat of a put's or get's source, after the B of an atomic's write (or its read when a
  compare-and-swap writes nothing), after a get chunk's B, and at the retire of a request-lane
  operation.
* The completer charges an inbound operation to the inbound epoch when it parses the header and ends
  it when the reply's tail has been handed to the network port and its notification request, if any,
  has been taken. The responder charges a request when its second beat is accepted and ends it in
  the same way.
* The responder starts a response packet only while it has room to queue the request's
  notification, so a notification engine that stops taking requests holds get responses. The
  engine stops only on host write backpressure.
* ``CNT_LATE_DROP`` counts every reply that the get tracker refuses: free tag, generation mismatch
  or a tag that has already failed. ``CNT_LOCAL_ERR`` also counts timeouts and the failures found by
  the origin's response lane (``READ`` for a cut or malformed response, ``WRITE``, ``XLAT_FAULT``).
* The response lane drops a reply whose header flit is cut, without a claim, and the network port
  counts it in ``CNT_ABORT_RX``. A get response is written only when it ended without abort, its
  beat count fits its length and alignment, it holds 1 to 256 bytes within one 256-byte block, and
  its destination address bits [7:0] equal those of the tag's local address plus the offset.
  Otherwise nothing of it is written and the tag fails with ``READ``.
* The responder checks a request in the destination order of `Errors`_: ``NODE_DISABLED``,
  ``CTX_DISABLED``, ``UNSUPPORTED`` (management, or an atomic request whose command is not an
  atomic), ``XLAT_FAULT``, then ``BAD_LENGTH`` and ``PAGE_CROSS`` of a get's source or
  ``BAD_ALIGN`` of an atomic's target, then ``READ`` for a request cut by an abort.
* The responder starts a get response packet only once every source beat it carries has landed,
  and a read error fails the whole burst. The get then ends with one NACK ``READ`` (offset 0) in
  place of its remaining packets. Packets sent before it are written at the origin as usual.
* The atomic engine reads and writes the 32-byte beat that holds the word, with strobes for the
  word alone. An atomic waits, before its read, for the B of every completer write of either lane
  that passed the gate's check before or in the cycle of its insert, overlapping or not. Each hazard
  entry keeps a snapshot of the response lane's write slots with a write outstanding at its insert,
  and a snapshot bit stops holding the atomic once that slot's B has come. The request lane's writes
  share one AXI ID, so their B responses return in pass order and the entry keeps the count of that
  lane's writes outstanding at its insert instead. Neither lane is held by an atomic's wait, only by
  an overlapping live word. Replies from different hazard entries may leave in any order.
* Replies carry zero in the management, privileged and bypass bits.

Targets and their measurement
-----------------------------

The targets of the doorbell latency, the far-side latencies, the command rate, the 4 KB put
bandwidth and the egress arbiter wait are the customer specification's figures. The origin-side
latencies of gets and atomics and the 4 KB get bandwidth are added here with the limits of their
put-side counterparts. The testbench measures each in clock cycles.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measurement conditions
   * - Immediate put, doorbell W handshake to the first egress beat
     - 10 cycles
     - Idle engine, credits available. Once with AW before W, once with W presented three cycles
       before AW. Counted from the W handshake cycle to the cycle ``m_net_valid`` is first high.
   * - Last ingress beat to the data write's AWVALID
     - 10 cycles
     - Idle destination, TLB hit, and once more with translation bypassed. From the cycle of the
       second beat of the flit that holds the last byte of the packet (or of a 256-byte chunk) at
       ``s_net`` to the cycle ``m_axi_awvalid`` is high for its write. The count starts there
       because a chunk is written only once that flit is known not to be aborted.
   * - Final B to the notification's AWVALID
     - 4 cycles
     - At the destination of a put, immediate put or notification put, and at the origin of a get
       (the node that writes its data). From the cycle of the last B of the operation to the cycle
       ``m_axi_awvalid`` is high for its completer notification.
   * - Last ingress beat of a get response to its data write's AWVALID
     - 10 cycles
     - At the origin, idle, with a TLB hit and once more with translation bypassed. From the cycle
       of the last beat of the response packet at ``s_net`` to the cycle ``m_axi_awvalid`` is high
       for its write.
   * - Last ingress beat of an atomic response to the completer entry's AWVALID
     - 10 cycles
     - At the origin, idle. From the cycle of the last beat of the atomic response at ``s_net`` to
       the cycle ``m_axi_awvalid`` is high for its completer notification.
   * - One command every two cycles
     - 0.5 commands per cycle
     - 10,000 immediate puts from 64 contexts, node 0 to node 1, port unthrottled (switch without
       delay, memory always ready with fixed latency). Accepted doorbells per cycle from the first
       to the last acceptance. Run once with notification enables clear, once with the completer
       notification set and the far host accepting one write beat every cycle.
   * - 4 KB put bandwidth
     - 90% of 32 bytes per cycle
     - 4 KB puts with host read latency of 77 cycles, port unthrottled. Payload bytes delivered per
       cycle at the destination port. Run with translation bypassed, and with translation on and
       every put on a new page at both ends.
   * - 4 KB get bandwidth
     - 90% of 32 bytes per cycle
     - A stream of 4 KB gets from node 0 served by node 1, host read latency of 77 cycles, port
       unthrottled, translation bypassed. Payload bytes per cycle arriving at node 0's ingress. Run
       alone, and again with a 4 KB put stream from node 0 to node 1 at the same time, so that the
       get data and the put data cross the link in opposite directions and each must stay at or
       above the limit.
   * - Send, last doorbell W handshake to the first egress beat
     - 10 cycles
     - Idle engine, credits available, with AW before W, AW and W together, and W first. From the
       handshake of the second W beat to the cycle ``m_net_valid`` is first high.
   * - Last ingress beat of a send to its message write's AWVALID
     - 10 cycles
     - Idle destination, ring enabled and not full. From the cycle of the last beat of the SEND
       packet at ``s_net`` to the cycle ``m_axi_awvalid`` is high for the message write.
   * - Final B of a send's message write to its record's AWVALID
     - 4 cycles
     - Idle destination. From the cycle of the message write's B to the cycle ``m_axi_awvalid`` is
       high for the record.
   * - One send every four cycles
     - 0.25 sends per cycle
     - 10,000 sends from 64 source contexts at node 0 to 64 destination contexts at node 1, port
       unthrottled, rings never full. Accepted send doorbells per cycle from the first to the last
       acceptance.
   * - Egress arbiter wait
     - 64 cycles
     - Full random backpressure on credits and memory. The longest time a packet's head is ready at
       the egress arbiters before its first beat leaves, counting the cycles in which its VC holds
       at least one credit. Cycles without a credit are not counted, because the partner's
       backpressure holds every source of the VC alike and no arbiter can bound it. The limit
       therefore assumes no particular credit return rate, and is also measured with every credit
       returned 200 cycles late.
