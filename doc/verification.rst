Verification plan
=================

The engine is verified at two levels. A two-node testbench runs two ``cw_rma`` instances joined by
a switch model, with a host memory model and drivers per node, and checks every result against one
transaction-level reference model. The requester, the hardest unit of the put path, also has a
testbench of its own. Every unit carries a bound checker with concurrent assertions, and every
simulation runs with assertions on, random initial state (``+verilator+rand+reset+2``) and a fixed
seed. The tests and the reference model are written from doc/interface.rst and the top's ports,
never from the RTL.

Running
-------

``make test`` builds the requester testbench and the two-node testbench once each and runs every
case listed in ``dv/unit/req/run_cases.sh`` and ``dv/tests/cases/regression.txt``. Each prints one
line, and the run ends with ``N passed, N failed``. A test listed in a ``known_issues.txt`` file
still runs and is reported as a known failure with its reason. Any other failure, a build failure,
a crash or a time-out fails the target.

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
       ranges, and a log of every write. It is reset with its node.
   * - Doorbell driver (``cw_tb_db_drv``)
     - 16-byte stores with AW first, AW and W together, or W up to N cycles before AW, and raw
       stores that break the format.
   * - Register driver (``cw_tb_reg_drv``)
     - AXI4-Lite accesses. Every offset comes from ``include/cw_rma_regs.h`` through DPI-C, so a
       mismatch between the header and the RTL fails a test.
   * - Reference model (``cw_tb_model``)
     - Predicts every packet, reply, memory image, counter and first-error capture from the
       accepted doorbells.

The scoreboard checks these invariants of the requirements that apply to the first release:
every accepted command has exactly one outcome (ACK, NACK or origin error), destination bytes equal
source bytes, nothing is written that no command asked for, and no reply is sent before the last B
of its operation. The final memory images must match exactly.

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
     - Every doorbell format and rights violation, bypass missing and unsupported commands, each
       answered SLVERR with nothing queued.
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
     - A destination with its global enable clear, and a management immediate put.
   * - ``foreign_request``
     - Request-VC packets of an unknown type and a get request injected ahead of puts. The unknown
       packets are dropped and counted, and the puts behind them are written and acknowledged.
   * - ``reset_mid_burst``, ``reg_reset``
     - Reset of a node in the middle of a write burst, and with register accesses in flight.
   * - ``perf_latency``, ``perf_rate``, ``perf_bandwidth``, ``perf_arbiter``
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
     - ``perf_latency``
     - Immediate put and a 64-byte put at an idle destination.
   * - One command every two cycles
     - ``perf_rate``
     - 10,000 immediate puts from 64 contexts, accepted doorbells per cycle.
   * - 4 KB puts at 90% of 32 bytes per cycle
     - ``perf_bandwidth``, and the requester testbench's ``throughput_4k``
     - Payload bytes per cycle with 77-cycle host reads.
   * - Egress arbiter wait at most 64 cycles
     - ``perf_arbiter``
     - The arbiter cannot be seen from the pins. The test measures how long a reply waits with a
       credit after its put's last B, and how long a request packet is held back by replies.

Requester testbench
-------------------

The requester testbench (``dv/unit/req``) drives commands, answers reads from a model of host
memory with configurable latency, reordering across tags, interleaved beats and error bursts, and
checks every packet against its own prediction of headers, payload bytes in destination alignment,
pad beats, abort flits and error reports. Its cases sweep every length from 1 to 64 and 255 to 257
over all 32 x 32 alignments, 4,095 and 4,096 bytes over every alignment pair, page ends, read errors
on the first and later bursts, reset in mid-traffic, a slow sink and long random runs, and measure
the 4 KB throughput and the immediate-put rate.

Tests still to write
--------------------

These tests need units of later releases. They stand in the known-issues list of the README until
they are written.

.. list-table::
   :header-rows: 1

   * - Test
     - Source
     - Stimulus and expected result
   * - ``gtrk_put_timeout_during_payload``
     - Message model
     - A 4 KB put whose payload takes longer to leave than the shortest timeout. No timeout before
       its last beat leaves.
   * - ``gtrk_get_nack_after_chunk``
     - Message model
     - A get whose second burst fails at the responder while the first chunk's write is held. The
       chunk's B comes before the one error notification.
   * - ``rsp_amo_put_same_word_race``
     - Message model
     - An immediate put and a fetch-add to one word, swept across the hazard check cycle. Memory
       and the old value match one order.
   * - ``tlb_join_stale_walk``, ``tlb_join_returning_walk``, ``tlb_sweep_lookup_ahead``,
       ``tlb_inval_fill_same_cycle``
     - Translation model
     - See doc/protocol_model.rst, section Findings and directed tests.
   * - ``put_dest_reset_timeout``
     - Second review, case 1
     - Node 1 is reset with a put's payload in its ingress buffer. The put ends at the origin with
       ``TIMEOUT``.
   * - ``teardown_inbound_drain``
     - Second review, case 3
     - A put for context 7 waits behind a blocked get request while context 7 is torn down. The
       teardown completes only after the put's NACK, and the new owner sees nothing.
   * - Requirement corner cases
     - Requirements
     - A ring filling while gets stream in, an invalidation racing an operation that has already
       translated, a get response after its timeout, compare-and-swaps from two nodes on one word in
       consecutive cycles, and teardown of a context whose gets are outstanding remotely.

Mutation tests
--------------

``make mutants`` applies each planted fault of ``dv/mutants/table.tsv`` to a copy of the tree and
runs the test named in its row. These are deliberate test bugs, never switches in the product. The
lines were drawn once with ``shuf`` by ``scripts/mutants.sh``, half in control logic, and each fault
was picked from a fixed list of operators. A build error or a wall-clock time-out is not a kill; a
failed check, an assertion or the testbench's cycle watchdog is.
The table's columns, the ways a survivor is settled and the rows removed are described in
``dv/mutants/README.md``.
