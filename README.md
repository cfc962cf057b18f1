# Conwy-RMA

Conwy-RMA is a remote-memory-access engine for an HPC processor die. A user process starts a put,
immediate put, get or remote atomic with one 16-byte posted store into a doorbell page. The engine
reads the payload from host memory, carries it in 64-byte flits over a credit-controlled network
port to another node and writes it there, or fetches remote memory back for a get or an atomic. The
design is Verilog-2005 for one 384 MHz clock on ASAP7, with 256 contexts and 4,096 nodes.

```
   doorbell AXI4 ──► cw_db ──► cw_cmdq ──► cw_req ──► cw_net ══ network ══ cw_net ──► cw_cmp ──► host AXI4
                                             │ tags     ▲  ▲                  │   └──► cw_rsp (gets, atomics)
                                          cw_gtrk ◄─────┼──┼── cw_cmp ◄── response VC ◄──┘
   register AXI4-Lite ──► cw_reg (context flags, counters, error capture)
                     cw_axm: host AXI4 master shared by cw_req, cw_rsp (reads) and cw_cmp, cw_rsp (writes)
                     cw_tlb: translation unit, tested on its own, not yet in the engine
```

The interface is specified in [doc/interface.rst](doc/interface.rst), the structure in
[doc/architecture.rst](doc/architecture.rst), and the review findings in
[doc/design_review.rst](doc/design_review.rst).

## Features

This release carries put, immediate put, get and the three remote atomics between nodes with
translation bypassed:

- Doorbell decoder with every format and rights check, SLVERR for refused stores, W accepted only
  after its AW, B in AW order.
- 512-entry command queue with reverse flow control on AWREADY.
- Requester that fetches payload in 256-byte bursts through 32 reorder slots, rotates bytes to the
  destination alignment and sends the header as soon as the first burst has landed. A read error
  after the header has left ends the packet with an abort flit. Get and atomic requests are one
  flit. Every packet-sending command holds a tag.
- Get tracker with 256 tags and generations, a timeout scanner that visits one tag per cycle,
  per-tag write reservations and byte counts, late-reply discard and one notification request per
  completed get or atomic and per failed command.
- Responder that streams gets through 8 landing slots, several bursts and gets in flight, rotated
  to the requester's alignment in response packets of at most five flits. Fetch-add, swap and
  compare-and-swap run under an 8-entry hazard table, and completer writes to a word in the table
  are held back.
- Network port with per-VC packet arbitration, flit-level VC arbitration, credit flow control,
  ingress buffers of 64 and 16 flits and resynchronization after reset. The response VC serves the
  responder and the completer packet by packet.
- Completer request lane that parses headers as they enter the ingress buffer, writes 256-byte
  chunks once their data is buffered, retires 64 operation slots in order and answers every put
  with one ACK or NACK. The response lane checks context and incarnation, claims the tag and writes
  get data in 256-byte chunks through 16 write slots.
- AXI master with 32 read IDs, a write arbiter that grants a single-beat burst every cycle, and
  B and R steering.
- Register file with global and per-context control, error counters and first-error capture.
- Translation unit (1,024 entries, 4 ways, two-cycle hit, eight walks with hit under miss and
  joins, invalidation by page, context or all with epoch counting), tested in its own testbench
  and not yet connected to the engine's clients.

Notification put, remote management, the notification engine, interrupts and teardown are
specified in doc/interface.rst and come in a later release, and so does translation in the engine.

## Measured results

Figures are clock cycles in simulation, measured against the requirements' limits.

| Target (requirement) | Limit | Measured | Make target (test) |
| --- | --- | --- | --- |
| Immediate put, doorbell W handshake to first egress beat, AW first and W three cycles before AW | 10 cycles | 7 cycles | `make test` (`perf_latency`) |
| Last ingress beat to the data write's AWVALID, translation bypassed | 10 cycles | 6 cycles | `make test` (`perf_latency`) |
| Final B to the notification's AWVALID | 4 cycles | not measured, no notification engine yet | |
| 10,000 immediate puts from 64 contexts, notifications clear | 0.5 commands per cycle | 0.527 commands per cycle over 18,980 cycles | `make test` (`perf_rate`) |
| 4 KB puts with 77-cycle host reads, translation bypassed | 90% of 32 bytes per cycle | 97.7% (31.26 bytes per cycle) | `make test` (`perf_bandwidth`), also 97.7% in `make unit-test` (`throughput_4k`) |
| Egress arbiter wait under random backpressure | 64 cycles | 8 cycles reply wait, 16 cycles request held back by replies (seen from the pins) | `make test` (`perf_arbiter`) |
| Translation hit, lookup handshake to result, warm TLB | 2 cycles | 2 cycles on every checked hit, 1.0 lookups per cycle from four clients | `make tlb-test` (`hit_latency`) |
| Stream of 4 KB gets with 77-cycle host reads, translation bypassed | no limit set | 20.57 bytes per cycle (64.3% of 32), limited by the 8 landing slots | `make test` (`perf_get_bandwidth`) |

The doorbell rate counts accepted doorbells from the first to the last acceptance, so it includes
the fill of the 512-entry queue. The egress port itself carries one immediate put every two cycles.

Synthesis of the full design for ASAP7 (`make synth`) gives 133,158 cells and 33 register-file
macros with +715 ps worst setup slack at the slow corner before placement. The layout is done unit
by unit at full size from one configuration and constraint file (`make pnr`), and
[syn/README.md](syn/README.md) gives the results. Started from unknown values in Icarus, the
synthesized netlist leaves reset with all 17 control outputs known (`make gls-reset`), and it passes
the `imm_put` top-level test in Verilator (`make gls-test`).

## Known issues

Each line is a feature not yet built, a test not yet written, or a target not yet met or measured.

| Item | Reason |
| --- | --- |
| Notification put, remote management | Not built. The decoder refuses these commands with SLVERR. |
| Translation in the engine | The translation unit passes its own testbench but is not connected to its four clients. A doorbell without the bypass bit is refused with SLVERR, the completer NACKs a put without it and the responder a get or atomic without it (`XLAT_FAULT`). The top-level runs with translation on, the invalidation corner case and the translation half of the scoreboard wait for it. |
| Notification engine | Not built. The get tracker raises its notification requests, which the testbench checks on the request bus, but no ring entry or MSI is written. Requester and responder notifications are not raised. Ring, interrupt-moderation and MSI-data registers answer SLVERR. |
| Teardown | Not built. Its registers answer SLVERR. |
| Final B to notification AWVALID, rate run with the completer notification set, 4 KB run with translation on | Not measured, because the units they need are not in the engine. |
| Egress arbiter wait | Measured from the pins only. The arbiter's own wait is not observed, and with a partner that returns credits very slowly it can exceed 64 cycles. |
| Tests not written: `teardown_inbound_drain` and the requirements' corner cases for rings and teardown | They need units of a later release (doc/verification.rst). The translation counterexamples run in the unit testbench only. |
| Atomic wait on the response lane | The hazard gate does not see the response lane's write slots, so an atomic that finds any response-lane write outstanding waits for all of them and holds that lane's new writes meanwhile. The result is correct, but a saturated get stream slows atomics and the reverse. |
| Get tracker size | Every per-tag counter is a flop, as the architecture places it. A synthesis of the unit alone gave about 122,000 cells, most of them the 256 age and byte counters and their selection logic. Full-design synthesis has not been rerun. |
| Layout | `cw_db`, `cw_cmdq` and `cw_axm` are laid out with no violation. `cw_reg`, `cw_cmp`, `cw_net` and `cw_req` have not completed a layout run, and the get tracker, responder and translation unit have not been laid out (syn/README.md). |
| Named widths in port lists | The units of the first release keep literal widths in their port lists. The new units and the requester and register file top modules use the names of the shared definitions in non-ANSI port lists, because the include file sits inside the module body. One style for every unit is still to be chosen. |
| Coverage and formal targets | Not yet in CI. They join once every unit runs at the top level. |
| Mutants | 26 of the 30 are in the table, drawn over the units of both releases and the translation unit. Rows 17, 24 and 26 left it because their designs do not elaborate, rows 2, 7, 14 and 15 because the requester and register file changes removed their lines, and the remaining rows are drawn with the notification engine. 21 are killed, rows 13, 16 and 21 are proved equivalent with eqy, and rows 9 and 11 are waived because each changes only a reset value that no output or later state can see (reasons in the table). |

## Build and test

Test command: `make ci`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build and the checkers, and on the translation unit with its checker |
| `make elab` | Yosys (read_slang) elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | The requester and translation unit testbenches and the two-node tests, with assertions on, random initial state, fixed seeds, and the target measurements |
| `make mutants` | Planted-fault runs of the landed units against their tests |
| `make model` | Murphi models of the protocol and the translation pipeline (outside CI) |
| `make synth` | ASAP7 synthesis of the full design (outside CI) |
| `make ci` | `lint`, `elab`, `test` and `mutants` |

A full `bash .ci/run` on a clean clone took 22 minutes on 6 cores. On 2 cores (`taskset -c 0,1`) the same suite took 36 minutes, measured before the last four mutant rows were exchanged for four new ones.

Verilator 5.052, slang, Yosys with read_slang, eqy and SymbiYosys, ccache (Debian package, used for the testbench builds when present) and for the models rumur (Debian package) are used.
