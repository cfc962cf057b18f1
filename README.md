# Conwy-RMA

Conwy-RMA is a remote-memory-access engine for an HPC processor die. A user process starts a put or
an immediate put with one 16-byte posted store into a doorbell page. The engine reads the payload
from host memory, carries it in 64-byte flits over a credit-controlled network port to another node
and writes it there. The design is Verilog-2005 for one 384 MHz clock on ASAP7, with 256 contexts
and 4,096 nodes.

```
   doorbell AXI4 ──► cw_db ──► cw_cmdq ──► cw_req ──► cw_net ══ network ══ cw_net ──► cw_cmp ──► host AXI4
   register AXI4-Lite ──► cw_reg (context flags, counters)      ▲ ACK/NACK ◄── response VC ──┘
                     cw_axm: host AXI4 master shared by cw_req (reads) and cw_cmp (writes)
```

The interface is specified in [doc/interface.rst](doc/interface.rst), the structure in
[doc/architecture.rst](doc/architecture.rst), and the review findings in
[doc/design_review.rst](doc/design_review.rst).

## Features

This release carries put and immediate put between nodes with translation bypassed:

- Doorbell decoder with every format and rights check, SLVERR for refused stores, W accepted only
  after its AW, B in AW order.
- 512-entry command queue with reverse flow control on AWREADY.
- Requester that fetches payload in 256-byte bursts through 32 reorder slots, rotates bytes to the
  destination alignment and sends the header as soon as the first burst has landed. A read error
  after the header has left ends the packet with an abort flit.
- Network port with per-VC packet arbitration, flit-level VC arbitration, credit flow control,
  ingress buffers of 64 and 16 flits and resynchronization after reset.
- Completer request lane that parses headers as they enter the ingress buffer, writes 256-byte
  chunks once their data is buffered, retires 64 operation slots in order and answers every put
  with one ACK or NACK. The response lane checks context and incarnation and counts the replies.
- AXI master with 32 read IDs, a write arbiter that grants a single-beat burst every cycle, and
  B and R steering.
- Register file with global and per-context control, error counters and first-error capture.

Gets, atomics, notification puts, remote management, the translation unit, the get tracker, the
responder, the notification engine and teardown are specified in doc/interface.rst and come in
later releases.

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
| Get, atomics, notification put, remote management | Not built. The decoder refuses these commands with SLVERR. |
| Translation unit | Not built. A doorbell without the bypass bit is refused with SLVERR, and the completer NACKs a put without it (`XLAT_FAULT`). |
| Get tracker | Not built. Puts carry tag 0 and no timeout, so a put whose destination is reset with its payload in flight, or whose reply is lost, ends with no outcome at the origin. |
| Notification engine | Not built. Replies and errors are counted and the first one captured in registers, but no notification or MSI is written. Ring, interrupt-moderation and MSI-data registers answer SLVERR. |
| Teardown | Not built. Its registers answer SLVERR. |
| Final B to notification AWVALID, rate run with the completer notification set, 4 KB run with translation on | Not measured, because the units they need are not built. |
| Egress arbiter wait | Measured from the pins only. The arbiter's own wait is not observed, and with a partner that returns credits very slowly it can exceed 64 cycles. |
| Tests not written: `gtrk_put_timeout_during_payload`, `gtrk_get_nack_after_chunk`, `rsp_amo_put_same_word_race`, `tlb_join_stale_walk`, `tlb_join_returning_walk`, `tlb_sweep_lookup_ahead`, `tlb_inval_fill_same_cycle` | Counterexamples of the protocol models (doc/protocol_model.rst). They need the get tracker, responder and translation unit. |
| Tests not written: `put_dest_reset_timeout`, `teardown_inbound_drain` and the requirements' corner cases for rings, invalidation, late responses, compare-and-swap and teardown | They need units of later releases (doc/verification.rst). |
| Layout | `cw_db`, `cw_cmdq` and `cw_axm` are laid out with no violation. `cw_reg`, `cw_cmp`, `cw_net` and `cw_req` have not completed a layout run (syn/README.md). |
| Coverage and formal targets | Not yet in CI. They join once every unit runs at the top level. |
| Mutants | 18 of the 30 are drawn, over the units of this release, and row 17 left the table because its design does not elaborate. The rest are drawn with later units. Rows 9 and 11 are waived because each changes only a reset value that no output or later state can see, and eqy compares the register itself (reasons in the table). |

## Build and test

Test command: `make ci`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build and the checkers |
| `make elab` | Yosys (read_slang) elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and two-node tests with assertions on, random initial state, fixed seeds, and the target measurements |
| `make mutants` | Planted-fault runs of the landed units against their tests |
| `make model` | Murphi models of the protocol and the translation pipeline (outside CI) |
| `make synth` | ASAP7 synthesis of the full design (outside CI) |
| `make ci` | `lint`, `elab`, `test` and `mutants` |

Verilator 5.052, slang, Yosys with read_slang, and for the models rumur (Debian package) are used.
