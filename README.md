# Conwy-RMA

Conwy-RMA is a remote-memory-access engine for an HPC processor die. A user process starts a put,
immediate put, notification put, get or remote atomic with one 16-byte posted store into a doorbell
page, or sends a 64-byte message into another context's receive ring with one 64-byte store. The engine reads the payload from host memory, carries it in 64-byte flits over a
credit-controlled network port to another node, writes the data there and reports completion in
per-context notification rings, or fetches remote memory back for a get or an atomic. The design is
Verilog-2005 for one 384 MHz clock on ASAP7, with 256 contexts and 4,096 nodes. This is release 1.1,
which is release 1.0 with the send and receive engine added, and its `VERSION` register reads
0x00000101. The layout of each unit and its state are given under Measured results and Known issues.

```
                                                                                      ┌────────┐
  doorbell AXI4 ──► cw_db ──► cw_cmdq ──► cw_req ───────── request VC ───────────────►│        │
                                            ▲                                         │        │
                                            │ tags                                    │        │
                                            ▼      claims,            puts, replies   │        │
                                         cw_gtrk ◄──────────► cw_cmp ◄───────────────►│ cw_net │ ◄══► network
                                                   write done   │     ACK, NACK       │        │
                                                                ▼ write gate          │        │
                                                              cw_rsp ◄───────────────►│        │
                                                                      gets, atomics   │        │
                                                                                      └────────┘

  register AXI4-Lite ──► cw_reg: node and context state, teardown, counters and error capture,
                         invalidations for cw_tlb, ring registers through cw_ntf, receive-ring
                         registers through cw_rcv, management writes from cw_cmp and reads from
                         cw_rsp
  cw_tlb: translation for cw_req, cw_rsp and both lanes of cw_cmp
  cw_rcv: receive rings, a slot for each send that cw_cmp receives
  cw_ntf: notification rings and MSIs for cw_req, cw_gtrk, cw_rsp and cw_cmp, and cw_cmp's
          receive records
  cw_axm ◄══► host AXI4: reads of cw_req, cw_rsp and cw_tlb, writes of cw_cmp, cw_rsp and cw_ntf
```

The interface is specified in [doc/interface.rst](doc/interface.rst), the structure in
[doc/architecture.rst](doc/architecture.rst), the review findings in
[doc/design_review.rst](doc/design_review.rst), the protocol models in
[doc/protocol_model.rst](doc/protocol_model.rst) and the tests in
[doc/verification.rst](doc/verification.rst).

## Features

Release 1.0 carries every command of the specification between nodes. Each feature below is in the
RTL and is checked at the top level by the two-node tests named with it, which `make test` runs.

- Doorbell decoder with every format and rights check, SLVERR for refused stores, W accepted only
  after its AW, B in AW order, and the teardown marker in the queue (`db_violations`).
- 512-entry command queue with reverse flow control on AWREADY, so that no doorbell is dropped
  (`queue_full`).
- Requester that translates the put source at decode, fetches payload in 256-byte bursts through
  32 reorder slots while the host returns reads out of order, rotates bytes to the destination
  alignment and sends the header as soon as the first burst has landed (`put_sizes`). A read error
  after the header has left ends the packet with an abort flit (`read_error_late`). Get, atomic,
  notification-put and management requests are one flit. It raises requester notifications and
  the error notifications of failures found at the origin, and ends the queued commands of a
  context in teardown with `ABORTED`, including those already waiting for a tag
  (`r3_4_all_tags_busy`).
- Get tracker with 256 tags and generations, a timeout scanner that visits one tag per cycle,
  per-tag write reservations and byte counts, and late-reply discard (`get_after_timeout`). It
  raises one notification request per completed get or atomic and per failed command, keeps one
  end code per tag (reply, timeout, NACK, write error or teardown, the first one wins), and ends
  every busy tag of a context in teardown with `ABORTED` (`r3_1_one_end_per_tag`).
- Responder that translates get sources and atomic targets, streams gets through 16 landing slots,
  serves management gets, and raises responder notifications (`get_sizes`). Fetch-add, swap and
  compare-and-swap run under an 8-entry hazard table (`atomics`, and `cas_race` for
  compare-and-swaps from both nodes on one word in consecutive cycles). A completer write of
  either lane is held only while it overlaps a word in the table, and an atomic waits only for the
  writes that passed the gate before its insert (`dr10_amo_put_word`).
- Network port with per-VC packet arbitration, flit-level VC arbitration, credit flow control,
  ingress buffers of 64 and 16 flits and resynchronization after reset (`perf_egress_wait`).
- Completer request lane that parses headers as they enter the ingress buffer and translates the
  destination there, issues each 256-byte chunk's write once its data is buffered, also while the
  chunk before it still streams, retires 64 operation slots in order, up to two a cycle, raises
  completer notifications (always for a notification put) after every B of the
  operation and of every older slot, writes management puts to the register file and answers every
  put with one ACK or NACK (`dr7_put_then_ntf_put`). The response lane checks context and
  incarnation, claims the tag, translates the local destination and writes get data in 256-byte
  chunks through 16 write slots (`stale_get`).
- Translation unit (1,024 entries, 4 ways, two-cycle hit, eight walks with hit under miss and
  joins, owner-context and read and write checks, invalidation by page, context or all with epoch
  counting) serving four clients, with walks ahead of payload reads for free read IDs
  (`xlat_random`, `release_tlb_capacity`, `release_tlb_walks`). An invalidation completes only
  after every operation that translated before it has finished its access (`xlat_inval_race`).
  A get that hits can still wait behind puts whose destination walks are open, so
  `walks_seven_busy` and `walks_full_stall` fail (see Known issues).
- Notification engine with one ring of 128-bit entries per context, ring state in a 256-entry RAM
  with forwarding between back-to-back operations, register accesses to ring state through the same
  pipeline, and overflow drop and flag (`ntf_ring_fill_gets`). Interrupt moderation by count and
  holdoff sends MSIs after the B of their entry (`irq_moderation_count`, `irq_moderation_holdoff`).
  Entry and MSI write errors are counted, captured and answered with an MSI (`ntf_write_error`).
- Per-operation fault containment. Every accepted command ends with exactly one completion or one
  error notification at its origin, and a failure at the destination returns as one NACK per
  operation (`error_ntf_all`).
- Teardown of a context by register command. The engine refuses the context's doorbells, aborts
  its queued commands and busy tags, drains its reserved writes and inbound work and then disables
  it (`teardown_remote_gets`). It never waits on a remote node or on `TIMEOUT` (`teardown_silent`).
- Remote management, in which management immediate puts and 4-byte gets reach the destination's
  register file, with the privilege checks at both ends (`mgmt_put_get`).
- Reset of one node alone in mid-traffic, after which its peer carries on, and the doorbell,
  register and network ports of the reset node take an access in the first cycle after reset
  (`reset_busy0`, `first_cycle`).
- AXI master with 32 read IDs, a write arbiter that grants a single-beat burst every cycle, and
  B and R steering (`perf_rate_ntf`).
- Register file with global and per-context control, error counters and first-error capture, and
  the local AXI4-Lite slave served ahead of both management ports (`release_registers`,
  `mgmt_put_get`, `reg_reset`, `rules_mgmt_race_latency`).
- Send and receive. A 64-byte store with command 7 sends a message to another context's receive
  ring, a ring of 128-byte slots that the receiver's software places in host memory. The decoder
  takes the store as one 2-beat burst and writes four queue entries, each marked as a command,
  send data or teardown marker, and the queue counts entries with the decoder's reservations
  (`send_slverr`, `send_s1_marker`, `send_s5_queue`). The requester sends a header flit and one
  payload flit under a tag, with no host read and no translation. The new receive unit `cw_rcv`
  keeps each context's ring in a 256-entry RAM behind a read, check and write-back pipeline with
  forwarding, counts the record B responses that the notification engine reports in a table of
  their own in the cycle each arrives (`recv_record_reg_load`), gives slots in arrival order, refuses a send to a disabled or full ring with a NACK,
  and ignores base and size writes until the ring has drained (`send_basic`, `send_ring_states`,
  `send_wrap`, `send_s4_move`). The completer writes the message with one 2-beat burst and then a
  receive record in the slot itself, outside the notification ring, or an error record when the
  packet was cut or the write failed (`send_s2_ntf_full`, `send_s3_cut`, `send_write_errors`).
  Records count towards the interrupt, and teardown and reset of either node end every send with
  one outcome (`send_irq`, `send_teardown_recv`, `send_teardown_send`, `send_reset_node0`). The
  receive unit and the notification engine keep their per-context state in one common table with
  forwarding (`cw_state_table`), so back-to-back operations on one ring each see the last word
  written (`cover_slot_burst`). Random sends run among every other command, host errors and
  teardowns, 2,070 of them in the longer run (`send_random_mixed` seeds 1 to 9).

## Measured results

Figures are clock cycles in simulation, measured against the limits of the interface
specification (doc/interface.rst, section Targets and their measurement). The customer
specification gives the idle latencies at the far side and from the doorbell, the command rate, the
4 KB put bandwidth and the egress arbiter wait. The interface specification adds the origin side of gets and atomics and
the 4 KB get bandwidth, with the same limits as their put-side counterparts, and the four send
targets of the send budget.

| Target | Specification's limit | Measured | Make target (test) |
| --- | --- | --- | --- |
| Immediate put, doorbell W handshake to first egress beat, with AW first, AW and W together, and W three cycles before AW | 10 cycles | 7 cycles | `make test` (`perf_latency`) |
| Last ingress beat to the data write's AWVALID, TLB hit, immediate puts, 64-byte puts and every chunk of puts with a partial first chunk, a full chunk and a one-byte last chunk | 10 cycles | 6 cycles, and 4 to 5 for each chunk of the longer puts | `make test` (`perf_latency_xlat`) |
| Last ingress beat to the data write's AWVALID, translation bypassed, the same puts | 10 cycles | 6 cycles, and 4 to 5 for each chunk of the longer puts | `make test` (`perf_latency`) |
| Final B to the notification's AWVALID, completer entry at the destination of a put and an immediate put, and of a notification put behind a put of 8 to 300 bytes from that put's final B | 4 cycles | 4 cycles | `make test` (`perf_ntf_latency`) |
| 10,000 immediate puts from 64 contexts, notifications clear | 0.5 commands per cycle | 0.527 commands per cycle over 18,980 cycles | `make test` (`perf_rate`) |
| 10,000 immediate puts from 64 contexts, completer notification set, far host taking AW and W every cycle, each B a fixed 1 to 8 cycles after its last W beat | 0.5 commands per cycle | 0.527 commands per cycle over 18,980 cycles at every one of the eight latencies | `make test` (`perf_rate_ntf` with `+B_LATENCY=1` to `8`) |
| 4 KB puts with 77-cycle host reads, translation bypassed | 90% of 32 bytes per cycle | 97.7% (31.26 bytes per cycle) | `make test` (`perf_bandwidth`), also 97.7% in `make unit-test` (`throughput_4k`) |
| 4 KB puts with 77-cycle host reads, translation on, every put on a new page at both ends, cold TLB | 90% of 32 bytes per cycle | 97.7% (31.26 bytes per cycle) | `make test` (`perf_bandwidth_xlat`) |
| 4 KB puts with 77-cycle host reads returned in random interleave across read IDs, translation bypassed | 90% of 32 bytes per cycle | 96.3% (30.82 bytes per cycle) | `make test` (`perf_bandwidth_reordered`) |
| Egress arbiter wait, all three sources of both nodes busy, random credit return delays and holds on both VCs | 64 cycles | 19 cycles by the network port's checker (completer replies, with requests at 2 and responder packets at 6), and 27 cycles from the pins including the path to them. Counting the cycles without a credit as well, an earlier run gave 1,145 cycles with a 200-cycle credit return, a figure that the present test does not print | `make test` (`perf_egress_wait` seeds 1 to 4, `perf_egress_wait_slow` seeds 1 and 2) |
| Translation hit, lookup handshake to result, warm TLB | 2 cycles | 2 cycles on every checked hit, 1.0 lookups per cycle from four clients | `make tlb-test` (`hit_latency`) |
| Stream of 4 KB gets with 77-cycle host reads, translation bypassed | 90% of 32 bytes per cycle | 25.60 bytes per cycle (80.0% of 32), not met because a 256-byte response packet takes 10 beats on the port | `make test` (`perf_get_bandwidth`) |
| Final B to the origin's completer entry of a get, idle | 4 cycles | 4 cycles | `make test` (`perf_ntf_latency`) |
| Last ingress beat of a get response to its data write's AWVALID at the origin, idle, translation bypassed, 200-byte gets and every packet of gets of 257, 513 and 769 bytes whose packets arrive back to back | 10 cycles | 8 cycles (4 for a single packet and for all but the last packet of a longer get) | `make test` (`perf_origin_latency`) |
| Last ingress beat of a get response to its data write's AWVALID at the origin, idle, TLB hit, the same gets | 10 cycles | 10 cycles (4 for a single packet and for all but the last packet of a longer get) | `make test` (`perf_origin_latency`) |
| Last ingress beat of an atomic response to the origin's completer entry AWVALID, idle | 10 cycles | 9 cycles | `make test` (`perf_origin_latency`) |
| Stream of 4 KB gets node 1 to node 0 with a 4 KB put stream node 0 to node 1 | 90% of 32 bytes per cycle each way | Gets 24.86 bytes per cycle (77.7%), not met for the reason above, and puts 31.03 (97.0%) | `make test` (`perf_get_put_bandwidth`) |
| Holdoff MSI after its deadline, four notification sources saturated | 32 + A x (W + 4) + 16 x W cycles, 892 in both runs | 89 cycles (seed 1), 115 (seed 2) at the AXI pins | `make test` (`ntf_holdoff_bound`) |
| Register access, AR handshake to R valid and AW and W to B valid | 2 cycles, and 16 for the ring, interrupt, MSI and receive-ring registers | 2 cycles, and at most 5 for the ring, interrupt, MSI and receive-ring registers, over 294 accesses | `make test` (`release_registers`) |
| Send, last doorbell W handshake to first egress beat, with AW first, AW and W together, and W three cycles before AW | 10 cycles | 7 cycles | `make test` (`send_latency`) |
| Last ingress beat of a send to its message write's AWVALID | 10 cycles | 5 cycles | `make test` (`send_far_latency`) |
| Final B of a send's message write to its record's AWVALID | 4 cycles | 4 cycles | `make test` (`send_record_latency`) |
| 10,000 sends from 64 source contexts to 64 destination contexts, port unthrottled | 0.25 sends per cycle | 0.250 sends per cycle over 39,997 cycles | `make test` (`send_rate`), also 0.2500 in `make unit-test` (`send_rate`) |
| Fetch-add latency, idle and with a 4 KB get stream landing at the same node | none | 66 cycles idle, mean 83.1 and at most 87 under the stream | `make test` (`gate_get_stream`) |

The doorbell rate counts accepted doorbells from the first to the last acceptance, so it includes
the fill of the 512-entry queue. The egress port itself carries one immediate put every two cycles.
The egress arbiter wait counts the cycles a packet's head waits at the arbiters while its VC holds
a credit, as doc/interface.rst defines it. The network port's checker asserts the limit in every
two-node run and prints the largest wait of each source at the end (the `EGRESS_WAIT` line of each
log). The `perf_egress_wait` tests also measure it from the pins, from the event that makes each
packet ready, and fail above 64 cycles.

The requester sends packets in command order, and a put's header waits until the whole first
burst of its payload has landed. When the host returns the beats of all open reads in random
interleave, that burst can land after most of the reads issued behind it, and the request egress
stays idle while the later bursts fill the reorder slots. In `perf_bandwidth_reordered` the egress
is idle for 263 cycles before the first header, against 99 in `perf_bandwidth` with in-order reads
(the `egress_idle_with_work` line), and the bandwidth from the first header on is 96.3%. The same
wait is seen in the two-node tests whose host model reorders reads, such as `reset_ntf0` and
`reset_ntf1`.

`make coverage` finds 99.0% of the line points (786 of 794, 2 excluded) and 99.0% of the branch
points (1,432 of 1,446) of `rtl/` hit by the runs of `make test` in the CI run of Build and test,
against 90% each, and all 117 cover points of the verification plan hit, the 16 of send and receive
among them (doc/verification.rst, section Coverage). `make formal` passes 10 SymbiYosys proofs: the command
queue with its send and marker entries, the AXI master's read IDs, the network port's egress
credits and credit return, the completer's in-order retire, the translation unit's epochs and the
common state table's forwarding are proved in full with pdr, and the get tracker's tags
(16 cycles), the hazard table (10 cycles) and the receive unit's slots, drain count and ring lock
(12 cycles) are proved to a bounded depth. All are described in doc/verification.rst.

Synthesis of the full design for ASAP7 (`make synth`) on the present RTL (commit 06459a9) gives
472,597 cells, of which 76,923 flops, and 83 register-file macros, with +349.7 ps worst setup
slack (13.4% of the period) at the slow corner before placement, on a path from the `rst_n` input
to the translation unit's invalidation counters. The shortest period of the internal paths is
1,921.0 ps, so every register-to-register path has at least 683.0 ps. The mends of the completer
and the receive unit add 3,264 cells, 601 flops and 7 macros to the release 1.1 RTL before them
(commit 7025c9c, 469,333 cells, 76 macros, +370.7 ps), and send and receive added 17,051 cells and
5 macros to release 1.0 (452,282 cells, 71 macros, +364.7 ps). On this netlist `make gls-reset`
sees the 17 control outputs known for 64 cycles after reset in Icarus, and 960 unknown values
without reset. `make gls-test` runs `imm_put`, `send_basic`, `send_wrap`, `send_ring_states`,
`send_slverr`, `dr7_put_then_ntf_put` and `perf_origin_latency` on the flattened netlist in
Verilator, and all seven pass, the last with the same per-packet latencies as the RTL.

The receive unit, the notification engine and the completer were synthesized alone. The
notification engine row is of the release RTL, commit 0d2ad4b. The receive unit and completer rows
are of the present RTL, with the mends of the record reports, the response lane, the write engine
and the retire (commits e6f742f and 90c26d9, whose `cw_rcv` and `cw_cmp` RTL is that of this tree).

| Unit | Make target | Cells | Macros | Worst setup slack before placement |
| --- | --- | --- | --- | --- |
| `cw_rcv` | `make synth CW_UNIT=rcv` | 7,339 | 8 | +806.4 ps, `rst_n` input to `s_slot_ready` output |
| `cw_ntf` | `make synth CW_UNIT=ntf` | 22,888 | 14 | +137.9 ps, `s_ntf_valid[1]` input to `td_idle` output |
| `cw_cmp` | `make synth CW_UNIT=cmp` | 76,925 | 11 | +672.9 ps, `s_req_head` input to `s_req_ready` output |

The completer passes the registered slot answer of `cw_rcv` straight into the start of its write
engine. In the `cw_cmp` run of commit 0d2ad4b the worst path from the answer inputs to a register has +1,042.8 ps with
the answer arriving at 931 ps under the input port budget, and in the full run of b2ad744 every path
from the receive unit's answer registers has at least +1,635.2 ps. Both figures were read with
`report_checks` on the synthesized database, outside a make target, so the answer is not
registered again.

The macros of each array are those of the array audit in syn/README.md. The whole engine is mapped
with ABC's area script, which took 23 to 33 minutes where the speed script took about three hours on an
earlier revision. Each unit is also synthesized alone (`make synth CW_UNIT=<unit>`). The per-unit
table and the array audit are in [syn/README.md](syn/README.md).

The layout is run unit by unit from one configuration and constraint file (`make pnr`), because the
full design is past the 40,000 cells up to which the specification takes a block whole. The units
under 40,000 cells are laid out at full size, and the four largest (`cw_gtrk`, `cw_req`, `cw_cmp`
and `cw_rsp`) at reduced counts of tags, slots and entries with every datapath at full width
(syn/README.md, Reduced sizes). A unit passes when every net is routed, the router leaves no DRC
violation and setup and hold slack are positive at the slow (WC) and fast (BC) corners at 384 MHz.
The figures are printed by `make pnr-summary` after `make pnr CW_UNIT=<unit>`, on the commit of
each row. The rows of `cw_rcv` and `cw_cmp` are of the present RTL, with the mends of the record
reports, the response lane, the write engine and the retire, and their RTL has not changed since
those commits. The other rows of the units that send and receive changed are of the release 1.1
RTL before those mends, which their units still have. The mends also changed the RAM wrapper,
which now builds arrays of exactly 4,096 bits from macros, and at the shipped sizes only `cw_rcv`
has such arrays. The units that send and receive did not change keep their rows of release 1.0
(commit f04fe51). `cw_req` has no layout on the release 1.1 RTL, `cw_cmdq` and `cw_reg` have runs
that did not finish, and `cw_net` has two runs that did not reach detailed routing (Known
issues).

| Unit | Commit | Size | Cells in layout | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Routed, DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cw_db` | ee4a48a | full | 9,733 | 659.9 | 88.3 | 868.8 | 15.5 | yes, 0 | pass |
| `cw_rcv` | 0e4069c | full | 8,198 and 8 macros | 709.4 | 52.2 | 945.7 | 11.5 | yes, 0 | pass |
| `cw_ntf` | 04bfc9e | full | 25,838 and 14 macros | 57.8 | 90.9 | 583.3 | 27.9 | yes, 0 | pass |
| `cw_gtrk` | ee4a48a | reduced, 8 tags | 19,549 | 27.0 | 75.7 | 523.4 | 18.0 | yes, 0 | pass |
| `cw_cmdq` | 4c6400f | full | | | | | | no | not routed: the first run stopped in detailed placement (DPL-0036) at 40 % core utilization, and the second, at 30 %, was stopped in detailed routing to free memory; 5,702 cells and a pass at release 1.0 |
| `cw_reg` | 04bfc9e | full | | | | | | no | not routed: the run was stopped in detailed routing to free memory; 23,479 cells and a pass at release 1.0 |
| `cw_net` | 1423514 | full | | | | | | no | not routed, two runs, the best routed figure is -20.3 ps hold BC at release 1.0 |
| `cw_req` | | reduced, 4 slots | | | | | | | not run on release 1.1, 32,346 cells and a pass at release 1.0 |
| `cw_cmp` | 06459a9 | reduced, 2 slots | 41,292 | 415.5 | 75.1 | 748.6 | 34.9 | yes, 0 | pass |
| `cw_axm` | f04fe51 | full | 11,386 | 623.6 | 70.8 | 857.7 | 0.2 | yes, 0 | pass, unchanged since release 1.0 |
| `cw_tlb` | f04fe51 | full | 38,062 and 10 macros | 310.8 | 99.0 | 708.2 | 30.1 | yes, 0 | pass, unchanged since release 1.0 |
| `cw_rsp` | f04fe51 | reduced | 49,364 and 6 macros | 490.1 | 56.5 | 794.0 | 4.7 | yes, 0 | pass, unchanged since release 1.0 |

## Known issues

Each row is a target that is missed or not measured, a case that the tests cannot force or check, a
limit of the documents or of coverage, or a weakness of the design.

| Item | Reason |
| --- | --- |
| Get completion entry latency under load | The origin's completer entry of a get comes 4 cycles after its final B (`make test`, `perf_ntf_latency`) when the get's entry is held and no other tracker request is offered to the engine. A get that finds the four held entries taken, or ends while the tracker's queue is not empty, ends through the end stage, which reads the tag's descriptor and queues the entry before the engine takes it. No test measures the latency of that path. |
| 4 KB get bandwidth | A get response packet holds at most 256 bytes and takes 10 beats on the port, so a stream of 4 KB gets carries at most 80% of the port against the 90% that the interface specification asks. `perf_get_bandwidth` measures 25.60 bytes per cycle and `perf_get_put_bandwidth` 24.86 (77.7%) for its gets (`make test`), and both are listed in dv/tests/known_issues.txt. A longer packet would hold an ACK or NACK longer at the egress arbiters, 70 cycles at 1 KB against the limit of 64, and a 512-byte packet would carry only 88.9% (doc/architecture.rst, Responder get streaming). |
| Egress wait without credits | The egress arbiter wait is counted over the cycles in which the packet's VC holds a credit, because a partner that returns no credit holds every source of that VC alike and no arbiter can bound that wait. Counting every cycle, an earlier run of `perf_egress_wait_slow` gave a longest wait of 1,145 cycles with every credit returned 200 cycles late, far above the specification's 64. The present test prints only the wait with a credit held. |
| Teardown waits for all inbound work | Inbound operations are counted by epoch, not by context, so a teardown waits for every operation accepted before it, of any context. The wait is bounded, because the teardown switches the epoch as it starts and operations accepted after that are charged to the new one, but steady inbound traffic to other contexts delays the teardown. |
| Holdoff bound | The bound of 32 + A x (W + 4) + 16 x W cycles covers the worst order of queued writes and is far above the lateness measured, at most 251 cycles against a bound of 3,640 in the `backpressure` case of `make ntf-test`, which measures at the notification engine's own write port. `ntf_holdoff_bound` measures it at `m_axi_awvalid`, where the interface specification states it, but takes A and W as their largest values over the whole run, takes W from each notification write's AW handshake to its B, leaving out the 32 cycles of arbitration and the cycles of waiting for AWREADY that the specification counts, and cannot see lateness hidden by the rounding of the deadline to a 256-cycle unit. |
| Holdoff early check | The pins do not show the cycle in which the engine counts an entry. The reference model takes the count as at most 32 cycles before the entry's AWVALID, and the 256-cycle units as starting within 4 cycles of the end of reset. The specification states neither, so an entry held longer inside the engine would make a legal holdoff MSI fail as early. In the runs of `ntf_holdoff_bound` in `make test` the closest MSI came 21 cycles after its earliest deadline (seed 1). |
| Count threshold with a holdoff | The pins do not show whether the count or the holdoff decided an MSI on a context that has both. The reference model keeps every placement of the decision that the interface specification allows (doc/verification.rst), so an engine that counted an entry of either period passes, and an MSI that fits both kinds is accepted as either. Such an MSI is not measured against the holdoff bound, because the specification gives a count MSI no bound. Once the earliest deadline has passed, a count MSI that the engine failed to send is seen only when no MSI comes at all. `ntf_count_holdoff_load` passes in `make test` (seed 1, 68 count MSIs, 101 holdoff MSIs and 96 of either kind). Run by hand on a copy of the tree whose test could also set the model's threshold and holdoff from plusargs, it also passed with seed 2 (49 of 271 MSIs of either kind). With the model expecting a threshold of 5 or 3 or a holdoff of 3 units it failed on misplaced MSIs. With a holdoff of 1 unit it failed only because just 6 MSIs were then certain count MSIs, against the 40 it requires, since every holdoff MSI still came within the bound of the shorter deadline. |
| Holdoff late side | The holdoff bound (892 cycles in both runs of `ntf_holdoff_bound`, `make test`) is longer than the 512-cycle holdoff, so the decision of a holdoff MSI can lie far back and many entries may belong to either period. Run by hand, outside `make test`, a model expecting a holdoff one unit shorter still passes `ntf_holdoff_bound` and `irq_moderation_holdoff`, and the loss of a context's last MSI passes when all its entries may belong to the period before. Losing every MSI from cycle 5,000 of `ntf_holdoff_bound` seed 1 fails. |
| Gate tests against the old gate | `gate_last_b_sweep` forces an atomic's insert into the cycle of a write's last B. It holds the B of a write at node 1 and releases it 0 to 23 cycles after the header of a fetch-add on the word, one cycle later on each run, for a one-chunk put, a two-chunk put with the word in its second chunk, get data and a put beside the word, with the fetch-add from either node. In each of the 8 sweeps the responder's checker reports one insert in the cycle of the last B (9 cycles after the header), and the two-chunk sweeps also one in the cycle of the first chunk's B. Every run returned the right old value and final word within the cycle limit. The test also passed, with no assertion failure, when run by hand on a copy of the tree whose responder was taken back to the earlier gate, where `random_mixed` seed 2 fails the hazard assertions (`haz_wait_older` and `a_read_rsp_drained` among them). So the hold-forever of review case R3-2 has not been reproduced, and no test tells the two gates apart from the pins. `gate_sweep` and `gate_same_word` also passed on the earlier gate. The sweep relies on the fixed delay from header to insert of an idle responder with translation bypassed, and it does not force a check and an insert in one cycle, nor an insert while a write that passed the check waits for AWREADY (doc/design_review.rst, R3-2). |
| Request egress wait behind a late first burst | The requester sends packets in command order and sends a put's header only once the whole first 256-byte burst of its payload has landed. A host that returns the beats of all open reads in random interleave can deliver that burst after most of the up to 32 bursts read ahead behind it, so the request egress stays idle and every command queued behind the put waits, an immediate put included: 263 cycles before the first header in `perf_bandwidth_reordered` (`make test`), against 99 with in-order reads. The 4 KB put bandwidth stays at 96.3%, because the host read channel keeps delivering during the wait. Neither the customer specification nor the interface specification limits this wait. Giving the payload reads one AXI ID would return them in issue order, at the cost of the host's freedom to reorder them. |
| Origin-side latency under load | The origin figures above are taken on an idle engine, as the specification states them. The monitor `cw_origin_perf_chk` pairs a response with the next write of its write client, so its figures in busy runs (up to 281 cycles in `xlat_random`, `make test`) are not latencies, and no limit is asserted under load. |
| Timing of the fast get completion | A get's held entry goes from the response lane's write-done register through the hold lookup and the tag state into the notification arbiter in one cycle. Before placement the path has at least 581 ps of slack at the slow corner, like every register-to-register path of `make synth`. The layout of the reduced `cw_gtrk` (`make pnr CW_UNIT=gtrk`) times the tracker's part, from the `wdone_tag` input to the `ntf_entry` output, with +33.5 ps at the slow corner under the 781 ps port delays at both ends. That run selects among 8 tags instead of 256 (an earlier run at 16 tags had +12.3 ps), and the whole path across the units has not been timed after placement. |
| R3-1 test windows | `r3_1_one_end_per_tag` cannot see the internal claim, B, NACK or timeout cycle from the pins. It sweeps the teardown over windows found by a measuring run and checks that each window gives both outcomes. The timeout window assumes the scanner visits tags in order. |
| Model teardown window | For 20,000 cycles after its reply, an ended command of a torn-down context may still match an `ABORTED` entry, so the model would not catch a second outcome of a put whose ACK was already taken. |
| Model teardown packet rule | The pins do not show when the origin takes a tag. The reference model takes a teardown as started by the B of its `TD_CMD` write and reports a request packet of the torn-down context whose tag was taken after that B. A tag was taken after the B when the previous holder of the same tag sent its tail after the B, when the command is a put whose first payload read was issued after the B, or when an earlier request packet of the same node shows either of these or had its doorbell after the B. Each bound follows from doc/interface.rst (Teardown and management), where a command holds its tag from the cycle its header enters the requester's four-flit output queue and a put's header waits for its first payload burst to land. A command that read its payload before the start, or reads none, and took its tag after the start still passes as a busy tag when no packet ahead of it shows a later tag, because its packet looks like that of a busy tag whose payload reads were slow (`reset_ntf0` and `reset_ntf1` reach that case, doc/verification.rst, Seed soak). A tag taken between the `TD_CMD` handshake and its B also passes. |
| Notification write error test | The pins do not show where the engine decides the MSI of a failed entry. The reference model therefore keeps every placement that the specification and the pins allow, taking an entry's count as at most 32 cycles before its AWVALID, but it does not place that MSI on a context with a holdoff set, and no test fails an entry there. The model also owes the repeated MSI of a failed MSI from that MSI's write rather than from its error report, which accepts an entry between the two as the one that sends it. `ntf_msi_retry_burst` checks that order from the pins instead. |
| MSI owed across a teardown | An MSI owed after a failed MSI write is kept through a teardown of the context, so the first entry after the context is enabled again sends it. `ntf_msi_owed_teardown` checks this with no entry in flight and with the teardown's `ABORTED` entry paying the MSI. `ntf_teardown_failed_entry` tears down a context that owes the MSI of a failed entry, with `TD_CMD` placed before the failed entry's B, before the MSI's AWVALID, while the MSI write is open and after its B. Every teardown ended, exactly one MSI was sent before the re-enable and none after it. In every run the teardown stayed busy until 3 cycles or less before the MSI's B, so the order that the specification also allows, an MSI decided before the end and written after it, was never reached. The test issues every entry of a burst before the teardown starts, so no request arrives during it, and it never fails the owed MSI itself, which would turn the debt into that of a failed MSI. |
| Notification engine size | The engine keeps the context, command and address of every open entry and MSI write in two 512-entry RAMs to report write errors, which adds 8 macros (`make synth`, syn/README.md). |
| Notification timing of the AXI master output | An entry that finds the write client idle is presented to the AXI master straight from the engine's second stage, so the full check, the master's write arbitration and its output register fall in one cycle. Its slack is in the synthesis figures above. Synthesized alone, `cw_ntf` has +137.9 ps on the port path from `s_ntf_valid[1]` to `td_idle` (`make synth CW_UNIT=ntf`), because the unit run gives both ends the 781 ps port delays. |
| Scoreboard gaps | The invalidation scoreboard places the completion between the AR of the last `INV_STATUS` read that shows the done bit clear and the RVALID of the first read that shows it set. With the register driver's one read every 4 cycles, that leaves 5 cycles in which an access at an old frame can end and be either legal or late, because the pins cannot tell which. The translation tests count such accesses in their log. The B-before-entry check counts a write with a gap in its strobes over the gap as well. |
| First-error capture check | The pins do not show the cycle of a capture. The reference model therefore places each error between its doorbell (for a NACK, the NACK leaving the destination, and for a failed notification write, its W beat) and its error entry's AWVALID (for a failed notification write, its B), and allows the capture up to 16 cycles after that, a margin the specification does not give. When errors come closer together than that, `check_counters` accepts any of them as the first, and it accepts any error that follows one whose entry a full ring dropped. `first_error_exact` raises every code the origin can raise from the pins except `UNSUPPORTED`, which only a packet that a correct origin never sends can cause and whose NACK would need a live tag to be captured, and `READ` found by the origin's response lane, which needs a cut or malformed response. |
| Tag timeout rounding | The specification gives the timeout in units of 256 cycles from the request's tail but not how late within a unit it may expire. `timeout_units` (`make test`) allows one unit early and two late, and measured expiries up to 261 cycles past `TIMEOUT` x 256 (1,029 cycles at `TIMEOUT` 3), so a programmed timeout of T units can last T + 1. |
| `MSI_ADDR` of a holdoff MSI | `ntf_msi_addr_sampled` moves `MSI_ADDR` around count MSIs only. A holdoff MSI, or the MSI owed after a failed entry, is decided somewhere between its deadline or error report and its own AWVALID, which the pins do not show, so a move of `MSI_ADDR` in that window could be checked against neither address. |
| Same-cycle register rules | Because the pins show neither the cycle in which an event takes effect in the engine nor that of a register write, `rules_counter_clear`, `rules_err_clear`, `rules_capture_priority`, `rules_td_end` and `rules_inv_done` sweep the write, or the second error, across the event one cycle at a time (doc/verification.rst). An engine that resolved the shared cycle the other way would only move the change of outcome by one cycle, so the counter clear, the `ERR_INFO` clear, the capture priority and the `INV_STATUS` done bit are not checked in that cycle. `rules_td_end` assumes that `CTX_CTRL` and `TD_STATUS` take a write the same number of cycles after its handshake. A read of `INV_STATUS` in the one cycle between the clear of busy and the set of done shows neither (`rules_done_read`), as the specification states. |
| Review tests that cannot force their case | `dr3_timeout_walk_in_flight` cannot make a new get take the tag while its chunk's write is reserved, because the tag pool would have to wrap during the walk, and checks instead that the `TIMEOUT` entry follows the reserved write's B. `dr4_poison_second_fault` cannot choose whether the write error's B comes before the abort flit, and it sets the expected NACK code itself, because the reference model predicts a read error for every poisoned put. The translation counterexamples at the top level are lined up from the pins and cannot force the exact cycle of each event. |
| Get tracker size | Every per-tag counter is a flop. The timeout age and a copy of each tag's source context are flops too, rather than fields of the tag table RAM, because the age has three writers and the teardown check reads every tag's context at once (doc/architecture.rst, syn/README.md). Synthesized alone, before this release's changes to the tracker, the unit had 127,228 cells (`make synth CW_UNIT=gtrk`), most of them these counters and their selection logic. |
| `cw_net` hold at the fast corner | On the RTL of release 1.0 the full-size `cw_net` was routed with no router DRC violation and met setup at both corners and hold at the slow one, but missed hold at the fast corner by 20.3 ps on the `m_net_data[235]` output, which a register drives through one buffer (`make pnr CW_UNIT=net`, syn/README.md, `cw_net`). Hold repair works on clock delays estimated before detailed routing, and the routed tree reaches the launching registers earlier than the estimate. Two runs on the release 1.1 RTL gave the repair a larger margin in `syn/config.mk` instead of another port latency, and neither reached detailed routing. The first repaired to 80 ps at clock tree synthesis and after global routing, and stopped at clock tree synthesis with RSZ-0060 after 7,348 hold buffers, because at that stage the inputs also look short of hold. The second kept 20 ps at clock tree synthesis and repaired to 60 ps after global routing only (`syn/route_hold_margin.tcl`). It was stopped after 2,340 iterations of that repair, about 40 minutes in, while the worst endpoint, the `m_cmprsp_data[212]` output, stayed at +22.3 ps under global-routing parasitics and the repair still worked through the other 2,973 endpoints one buffer at a time. A restart of the second run was ended during global routing to free the machine's memory for the release synthesis and the CI run. The best routed figure is still the -20.3 ps of release 1.0. The port paths between units are timed only in the synthesis of the full design, before placement, and the real margin of these outputs depends on the clock tree of the whole engine, which has not been built. |
| Port clock latency of a unit run | One latency serves both corners and both directions. A larger latency adds to input hold slack what it takes from output hold slack, because the 0 ps output minimum delay moves with the virtual edge. In the final layouts the latest register of the tree is reached at 322 ps in `cw_net` against its 250 ps latency, and at 212 ps in `cw_reg`, 286 ps in `cw_tlb` and 300 ps in the reduced `cw_rsp` against 150 ps (`report_clock_skew` in `6_finish.rpt` of `make pnr`), so the output hold of those units is checked optimistically at the slow corner. The port paths must be checked again at the top level. |
| Reduced `cw_rsp` size | At its reduced size (`make synth CW_UNIT=rsp CW_REDUCED=1`) the responder still has 46,468 cells, over the 40,000 of one layout run. Its counts are at 2 to 4 entries already, and the rest is the get output's rotation and a 2-entry atomic FIFO of whole flits, which do not scale with a count. |
| 4,096 nodes at the top level | The testbench has two nodes, so no test runs traffic among three or more. `nodes_4095_2730` and `nodes_0_4095` renumber the two nodes through `NODE_ID`, the tests that build headers or check node fields by hand run a second time with `+NODE0=4095 +NODE1=2730`, and every other test runs on nodes 0 and 1 (doc/verification.rst). The specification gives no rule for a packet to a number that no node has, so the switch model drops it and `nodes_absent` expects `TIMEOUT`. It gives none either for a packet whose destination differs from the receiver's `NODE_ID`. The engine does not compare a packet's destination node with `NODE_ID` and takes such a packet as its own, which was seen when the requests of `release_unsupported` were addressed to node 1 on a node numbered 4095. Apart from the stale replies that `first_cycle` and `first_cycle_get` place on a node's ingress in its first cycle after reset, no regression test sends one. |
| Counter saturation | A counter saturates at 0xffffffff only after 2^32 events, which no test reaches, so the line is excluded from coverage with that reason (dv/cover/exclusions.txt). |
| Ring placement | The reference model finds an entry's ring from the ring registers, and `ring_high_top` and `ring_high_bits` place rings at the top of the 48-bit space and above bit 43. The specification does not say what happens to a ring that runs past 2^48 or to rings that overlap, and no test places either. The top slot of a 32,768-entry ring is not reached, because it takes 32,767 entries, and no test moves a ring or the MSI address while entries are in flight. |
| Hit under miss with eight walks busy | A miss that finds all eight walks busy may hold the lookups of the other clients until the first walk returns, which the tests allow. A get that hits also waits, even with a walk free, behind every put ahead of it in node 0's request VC whose destination misses. The responder takes its requests from the request-VC ingress buffer in arrival order (doc/architecture.rst, Responder), and a put's chunks leave that buffer only once its destination translation has returned. `walks_seven_busy` fails on this (seeds 1 and 2), and so does `walks_full_stall`, where a get that hits behind the ninth miss reads its payload 448 to 653 cycles after the first return against the second return about 100 cycles after it (`make test`). For the same reason the ninth miss of `walks_full_stall` at the responder reaches the translation unit only after the walks of the puts in front of it, so that round does not test a held responder miss. `release_tlb_walks` shows a hit served with three walks open. The interface specification states this order (Translation), and a responder fed from the header parse at the buffer's write side would remove the wait. |
| RTL reading | A reading of the RTL for style found hand-built queues, logic written twice, short names and literal widths. The queues and the shared outputs and slot flags were moved onto the common `cw_ram_fifo`, `cw_flit_out` and `cw_slot_flags`, the ring tables of the receive unit and the notification engine onto `cw_state_table`, and the byte merge of a register write in `cw_reg`, `cw_rcv` and `cw_ntf_pipe` onto one function in `rtl/include/cw_byte_merge.vh`. Two structures stay hand-built, each with its reason in a comment. `cw_tlb_rbuf` returns in order but is filled out of order, and the fast completion of `cw_gtrk_ntf` keeps its own register because the common skid buffer would add a cycle to the 4-cycle final-B-to-entry path. `cw_gtrk_ntf` also still keeps a context array in step with a FIFO. |
| Bounded proofs | In `make formal` the get tracker proof (4 tags) is bounded at 16 cycles, the hazard table proof (4 entries) at 10 cycles and the receive unit proof (2 contexts, rings up to 8 slots) at 12 cycles, because pdr did not close them within 5 minutes or closed them only on some builds. The completer retire proof runs at 2 slots. The network and translation proofs are on sub-units (`cw_net_vc_arb`, `cw_net_credit_ret`, `cw_tlb_inv`), not the whole unit. |
| Mutants | The table holds 42 rows, 23 in control logic, after the rows whose lines are gone were replaced by later draws, twelve rows (44 to 55) were drawn over the lines that send and receive added, and rows 45 and 51, whose lines the mends of the completer's retire and the receive unit's record reports removed, were replaced by rows 56 and 57 drawn over the lines those mends added (dv/mutants/README.md). In the CI run on commit dada57c, as on e3e9531, 34 rows were killed (rows 6, 12, 43 and 50 by their added tests), 6 were proved equivalent (rows 11, 13, 16, 21, 36 and 37) and rows 9 and 42 are waived. Row 9 sets the egress tail bit in reset, while `m_net_valid` is low and no receiver reads it. Row 42 changes the reset value of the response lane's open-packet flag, which is read only for a beat before the first head after reset, and the network port keeps no such beat. The equivalence proofs cut every register into a port pair, except that the registers kept sequential in rows 11 and 21 start from zero on both sides, so those proofs cover runs from that state only. Every boxed submodule is derived at the parameters of its instance before it is boxed, and a box port of another width than its instance fails the row. `make mutants-control`, outside `make ci`, shows that the proof scripts refute three faults of killed rows. |
| Mutant equivalence prover | The specification names eqy or mcy for the proof of an equivalent mutant. The installed eqy drops the backslash from the name of a derived black box when it reads its id files back and stops with `No matched IDs for module`, so `MUTANTS_PROVER=eqy` fails the six equivalent rows. `make mutants` proves them instead with a Yosys miter and ABC's `dprove` (`scripts/mutant_equiv.sh`, dv/mutants/README.md). |
| Layout of the send changes | The send and receive engine changed `cw_db`, `cw_cmdq`, `cw_req`, `cw_gtrk`, `cw_cmp`, `cw_ntf`, `cw_reg` and `cw_net` and added `cw_rcv`. `cw_req` has not been laid out on the release 1.1 RTL, because its detailed routing needs 11 to 12 GB and the memory of the machine went to the other layouts, the synthesis of the full design and the regression. Its row of release 1.0 is the latest, and it gained the send packetizer since then. The first run of `cw_cmdq` stopped in detailed placement (DPL-0036) at the 40 % core utilization of release 1.0, and its second run at 30 % and the run of `cw_reg` were stopped in detailed routing to free memory, so neither unit has a routed layout on the release 1.1 RTL either. `cw_net` is listed on its own above. `cw_rcv` and `cw_cmp` were laid out on the present RTL and pass (Measured results). The completer passes the registered slot answer of `cw_rcv` straight into its write engine's start, which is timed only in synthesis (Measured results), and no layout has timed the path across the two units. |
| Origin write latency with a TLB hit | The one-byte last packet of a get of 257 to 769 bytes, right behind a full packet, reaches AWVALID exactly 10 cycles after its last ingress beat with a TLB hit (`perf_origin_latency`), so it has no margin. With several gets in flight, a notification entry write that wins the AXI master's write arbiter in that cycle makes it 11, which was seen in a test run by hand outside `make test`. The specification's limit is for an idle origin. |
| Same patterns in other units | The faults mended in the completer and the receive unit were looked for elsewhere in `rtl/` by reading, not by tests. The request lane's 128 cut flags in `cw_cmp_parse.v` are indexed by a 7-bit packet count like the response lane's records, but a packet's flag is freed only when the write engine has taken its beats from the 64-flit ingress buffer, so at most about 66 are live, which no test forces. The queues without a ready in `cw_cmp_recv.v`, `cw_cmp_parse.v` and `cw_ntf_out.v` are bounded by their answer space, the request credits or a room check. `cw_rsp_amo.v` and `cw_ntf_out.v` present their next write only after the current one has been accepted, which was not analysed for cycles lost at the AXI master's write arbiter, and `cw_req_rd.v` releases the translations of its reorder slots one slot a cycle, which has no latency target. |
| Several completer entries at one B | The slot behind the oldest retires with it only when the pair raises at most one notification request, and one request is raised a cycle. When one B makes two completer entries due, such as a put with its completer notification and a notification put right behind it, the second entry's AWVALID comes 5 cycles after the B, and a third and later ones follow the replies at one every two cycles. `perf_ntf_latency` measures one entry made due by each B. The 5 and the later figures were seen in a test run by hand outside `make test` (entries at B + 4, B + 5 and B + 7 behind one put), so the 4-cycle limit is not met for the second and later entries of such a group. |
| Replies behind a waiting get response | The completer's response lane keeps the end, cut flag and beat count of each response-VC packet in 32 records. So that the record of a get response packet waiting for its translation is never reused, the lane holds the response VC once 13 more replies have been taken behind that packet, and the rest wait for its walk. Replies behind a slow walk can therefore time out. `get_reply_flood` checks the get itself with up to 64 replies behind it, and its round whose tag times out during a 3,000-cycle walk has no replies behind it, because the puts of those replies then end by `TIMEOUT` where the reference model expects their ACK. |
| Send margins | `send_rate` measures exactly the 0.25 sends per cycle of the limit and `send_record_latency` exactly its 4 cycles, so any added cycle on either path fails them. |
| Send doorbell and queue | AWREADY is low for one cycle when a send reserves its other three entries, besides while the queue is full, so that no cycle reserves more than the registered space flags promise. `send_s5_queue` checks where the doorbells stop relative to a first round, because the queue's count is not visible at the pins. No test sets `WLAST` on both beats of a send, because the testbench counts W-before-AW by the `WLAST` pin. |
| Send cases the tests do not force | No test makes a send pass the context check at the header just before a teardown and then find its ring disabled, so `RECV_DISABLED` is seen only for rings left disabled. The reference model keeps each slot answer open until the message write, the record or the NACK shows it, and assumes that the completer issues message writes in slot order. It holds a base or size write made while an open answer may be a slot until the answers show whether a slot was owed, and judges it against the count at the record's B without the receive unit's pipeline delay. The receive unit's checker follows the unit's internal issue signals, so it is a white-box model of the pipeline. |
| Drop counts after a teardown | The specification defines only the sum of `CNT_LATE_DROP` and `CNT_STALE_DROP` for a reply that reaches the origin before `TD_STATUS` shows the teardown's end, and the reference model checks each counter against its range and their sum exactly. A reply that reaches the origin's port after that read is predicted stale by a hook in the testbench, which no regression run has yet exercised, because no reply crossed that read in flight. |
| Early tail of a put | A put whose tail flit arrives before its length is reached is answered with one `READ` NACK and writes nothing (`send_short_put`). The specification does not say whether such a packet counts in `CNT_ABORT_RX`, the engine does not count it, and the test does not check that counter. |
| Known failures by test name | `dv/tests/known_issues.txt` names a test, not a seed, so a failure of any seed of a listed test is taken as known. Every listed test is a release 1.0 target or walk case, and no send test is listed. |
| Send closure | The receive unit proof is bounded at 12 cycles and runs at 2 contexts, because pdr stalled at frame 6. It takes record reports in any cycle, each for a slot that is owed its record. The queue proof includes the entry-kind rule in full. The twelve mutant rows over the lines that send and receive added (rows 44 to 55) are killed, row 50 by the added test `send_short_put` (dv/mutants/README.md). The thirty earlier rows of the table were moved to their lines after the send changes, and the start condition of the completer's write engine was split over two lines so that the line of row 40 stays whole. |
| CI time | The CI run on commit dada57c took 72.6 minutes on an 8-core machine with the default job counts and an empty compiler cache (Build and test): 37.8 minutes in `make test` and 31.3 in `make mutants`. That is over the hour that CI allows and more than twice the half hour that the specification aims at, on a machine of 8 cores where CI is to run on 2. An earlier run on commit e3e9531, with `TB_JOBS=4` and `MUTANTS_JOBS=2` on the same kind of machine, took 54.5 minutes (27.6 and 24.7); the two runs were not made on one machine, so the difference is not explained. No run held to 2 cores was timed. The last mutant row of the run, 46, took 27 minutes alone, because a fault that changes the generated class of `cw_rma` recompiles the whole testbench; most of every row's time is its Verilator build. The runner does not lint the test rows, rebuilds no testbench in its baseline after `make test`, stops a two-node test at its first error and runs a measured quicker killing test first where `dv/mutants/quick.tsv` lists one. Cutting the time further needs fewer seeds in the test stage or mutant builds that leave the generated headers alone, and neither was done. |

## Build and test

Test command: `make ci`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build and the checkers, and on the translation unit with its checker |
| `make elab` | Yosys (read_slang) elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | The requester, translation unit and notification engine testbenches and the two-node tests, with assertions on, random initial state, fixed seeds, and the target measurements, then `make tb-param-test` |
| `make tb-param-test` | The two-node testbench built in `build/tb-param` with `DB_ID_W` at 10, `PARTNER_REQ_FLITS` at 16 and `PARTNER_RSP_FLITS` at 32, without coverage and at `-O0`, and the tests of `dv/tests/cases/params.txt` |
| `make coverage` | Merges the coverage data of the last `make test` and reports line and branch coverage per unit and the cover points (doc/verification.rst, section Coverage) |
| `make formal` | SymbiYosys proofs of the command queue, network credits, AXI read IDs, completer retire, translation epochs, state table, get tracker tags, hazard table and receive unit, at small sizes (doc/verification.rst) |
| `make mutants` | The 42 planted faults of `dv/mutants/table.tsv`, each in a copy of the tree against its test |
| `make model` | Murphi models of the protocol and the translation pipeline (outside CI) |
| `make unit-test`, `make tlb-test`, `make ntf-test` | The requester, translation unit or notification engine testbench alone, built without coverage (`make test` runs all three with coverage) |
| `make mutants-control` | Three faults of killed rows against the proof scripts, which must refute each (outside CI) |
| `make synth` | ASAP7 synthesis of the full design, or of one unit with `CW_UNIT=<unit>` (outside CI) |
| `make pnr` | ASAP7 layout unit by unit, the four largest at reduced sizes (outside CI) |
| `make gls-reset`, `make gls-test` | The synthesized netlist leaving reset from unknown state in Icarus, and the tests of `dv/tests/cases/gls.txt` (`imm_put`, four send tests, `dr7_put_then_ntf_put` and `perf_origin_latency`, or `GLS_TEST=<name>`) on the flattened netlist in Verilator (outside CI) |
| `make ci` | `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` |

`make ci` runs its stages in the order of the table and prints a `[ci]` line when each stage
starts and ends, with its minutes, and at the end the minutes of every stage on one line, so you can
see in a CI log where the time goes. The stages share their work where they can:

- `make test` builds the two-node testbench while the three unit testbenches build and run their
  cases, and then runs the two-node tests one per core (`TB_JOBS` sets another count).
- `make test` and `make coverage` share one coverage build and one set of runs.
- `make mutants` takes the coverage testbenches of `make test` into its baseline and builds its
  copies with the same coverage flags, so the compiler cache that `make test` filled in
  `build/ccache` gives each copy all but the few files its fault changed, unless the fault changes
  a generated header.
- The equivalent mutant rows are proved with a miter and ABC in under a minute each
  (dv/mutants/README.md).

The PERF figures of `perf_latency`, `perf_rate`, `perf_bandwidth`, `perf_ntf_latency` and
`perf_latency_xlat` are identical with and without the coverage counters. `perf_arbiter` draws
random traffic, and it draws the same traffic in both builds (doc/verification.rst, section
Coverage).

`bash .ci/run`, which runs `make ci`, was run on a clean clone of commit dada57c with an empty HOME,
and so an empty compiler cache, on an 8-core machine with the default job counts (8 two-node runs
and 8 mutant rows at a time), and every stage passed. The commits after it change this README and
dv/mutants/README.md only. Its 251 two-node runs gave 6 failures, all listed in
dv/tests/known_issues.txt, the unit testbenches passed 35, 38 and 31 cases, the 7 runs of
`make tb-param-test` and the 10 proofs passed, coverage was 99.0 % of lines and branches with 117 of 117
cover points, and `make mutants` killed 34 rows, proved 6 equivalent and left the 2 waived rows. The
`[ci]` lines of its log give the stages:

| Stage | Minutes |
| --- | --- |
| `make lint` | 0.3 |
| `make elab` | 0.3 |
| `make test`, with the coverage builds, the renumbered runs and `make tb-param-test` | 37.8 |
| `make coverage` | 0.2 |
| `make formal` | 2.7 |
| `make mutants`, 42 rows | 31.3 |

The flow uses Verilator 5.052, slang, Yosys with read_slang and its ABC (`yosys-abc`), SymbiYosys
with bitwuzla for the bounded proofs, eqy, and rumur (Debian package) for the models. ccache (Debian
package) caches the testbench builds when it is present. Synthesis and layout use the OpenROAD flow
scripts found through `FLOW_HOME`, and `make gls-reset` uses Icarus Verilog.
