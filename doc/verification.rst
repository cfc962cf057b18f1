Verification plan
=================

The engine is verified at two levels. A two-node testbench runs two ``cw_rma`` instances joined by a
switch model, with a host memory model and drivers per node, and checks every result against one
transaction-level reference model. The requester and the translation unit, the hardest units, also
have testbenches of their own. Every unit carries a bound checker with concurrent assertions, and
every simulation runs with assertions on, random initial state (``+verilator+rand+reset+2``) and a
fixed seed. The tests and the reference model are written from doc/interface.rst and the top's
ports, never from the RTL.

Running
-------

``make test`` builds the requester testbench, the translation unit testbench and the two-node
testbench once each and runs every case listed in ``mk/unit.mk``, ``mk/tlb.mk`` and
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

The scoreboard checks these invariants of the requirements as far as this release builds them:
every accepted command has exactly one outcome (ACK, NACK, origin error, or one entry on the get
tracker's notification request bus), destination bytes equal source bytes, nothing is written that
no command asked for, no reply is sent before the last B of its operation, a get's notification
request comes only after every byte of it was written and acknowledged, and atomics are
linearizable per 8-byte word: the old values returned and the final value fit one serial order,
with puts to the word free to fall anywhere in it. The final memory images must match exactly.
Until the notification engine is built, the outcomes at the origin are read from the get tracker's
notification request wires inside each node (``ntf_trk_*``).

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
   * - ``dr10_amo_put_word``
     - Atomics, puts and immediate puts on one word from two nodes. Memory and old values fit one
       order.
   * - ``reset_gets0``, ``reset_gets1``, ``first_cycle_get``
     - Reset of each node alone with gets and atomics in flight at both ends, then traffic again,
       and a get in the first cycle after reset.
   * - ``stale_get``
     - The origin context is disabled and enabled again with a new incarnation while get responses
       are in flight. They are dropped and counted.
   * - ``perf_latency``, ``perf_rate``, ``perf_bandwidth``, ``perf_arbiter``, ``perf_get_bandwidth``
     - The target measurements below, and the get stream bandwidth, which has no limit.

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

Tests still to write
--------------------

These tests need units that are not in the engine yet. They stand in the known-issues list of the
README until they are written.

.. list-table::
   :header-rows: 1

   * - Test
     - Source
     - Stimulus and expected result
   * - ``teardown_inbound_drain``
     - Second review, case 3
     - A put for context 7 waits behind a blocked get request while context 7 is torn down. The
       teardown completes only after the put's NACK, and the new owner sees nothing.
   * - Requirement corner cases
     - Requirements
     - A ring filling while gets stream in, an invalidation racing an operation that has already
       translated (at the top level, with translation in the engine), and teardown of a context
       whose gets are outstanding remotely.

Mutation tests
--------------

``make mutants`` applies each planted fault of ``dv/mutants/table.tsv`` to a copy of the tree and
runs the test named in its row. These are deliberate test bugs, never switches in the product. The
lines were drawn once with ``shuf`` by ``scripts/mutants.sh``, half in control logic, and each fault
was picked from a fixed list of operators. A build error or a wall-clock time-out is not a kill; a
failed check, an assertion or the testbench's cycle watchdog is.
The table's columns, the ways a survivor is settled and the rows removed are described in
``dv/mutants/README.md``.
