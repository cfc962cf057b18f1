# ASAP7 synthesis and layout

The design is taken through the OpenROAD flow scripts on the ASAP7 platform with one clock of
2,604 ps (384 MHz). One configuration (`config.mk`) and one constraint file (`constraints.sdc`)
serve the whole design and each unit. The flow is found through `FLOW_HOME`.

## Synthesis

`make synth` synthesizes the full design (`cw_rma`) into `build/syn/` and prints the cell count and
the worst setup slack before placement. Set `CW_UNIT` to synthesize one unit instead, for example
`make synth CW_UNIT=req` for `cw_req`. The units synthesized this way so far are `db`, `cmdq`,
`reg`, `req`, `net`, `cmp`, `axm` and `gtrk`. Arrays over 4,096 bits are built from the platform's
register-file macros (`fakeregfile_128x64`, `fakeregfile_64x64` and `fakeregfile_32x46`).

### Full design

`make synth` on the whole engine, with the translation unit and the notification engine in it,
gives these figures before placement.

| Figure | Value |
| --- | --- |
| Cells | 458,231 |
| Macros | 63 (46 `fakeregfile_128x64`, 11 `fakeregfile_64x64`, 6 `fakeregfile_32x46`) |
| Worst setup slack, slow corner | +391 ps, from the `rst_n` input to the translation unit's epoch counters |
| Shortest period of the internal paths | 1,451 ps |

The flow flattens the design, so the run gives no count per unit. The get tracker's per-tag
counters are the largest part; a synthesis of the tracker alone gave about 122,000 cells.

## Layout

The full design synthesizes to about 458,000 cells, which is past the 40,000 cells that the flow
routes in reasonable time on a shared machine, so the layout is done unit by unit. Every unit keeps
its full size.

| Command | Result |
| --- | --- |
| `make -j2 pnr` | Lays out every unit, two at a time, smallest first |
| `make pnr CW_UNIT=cmdq` | Lays out one unit |
| `make pnr-summary` | Prints the table again from the reports in `build/pnr/` |

Each unit runs in `build/pnr/<unit>/` with 2 cores (`PNR_NPROC`). A run ends with a per-corner
report (`pnr_report.tcl`) on the extracted parasitics of the final layout, and the table below is
printed from it. A unit passes when every net is routed, the router reports no DRC violation, and
the worst setup and hold slack are positive at both the slow (WC) and the fast (BC) corner. A missing
report or a figure that cannot be read is a failure. The worst path at each corner is kept in
`setup_WC.rpt`, `hold_WC.rpt`, `setup_BC.rpt` and `hold_BC.rpt`.

| Column | Meaning |
| --- | --- |
| cells | Standard cells in the final layout, without fill and tap cells |
| macros | Register-file macros |
| setup WC, hold WC, setup BC, hold BC | Worst slack in ps |
| routed | Every net has a routed wire |
| drc | Violations left by the detailed router |
| minutes | Wall-clock time of the flow run |

### Results

The table gives the units that have been laid out to the end with this configuration. The run
times are wall-clock minutes on 2 cores of a shared machine.

| Unit | Cells after synthesis | Cells in layout | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Routed | Router DRC | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cw_db` | 4,774 | 6,267 | 858.2 | 97.9 | 956.9 | 5.1 | yes | 0 | 29.9 |
| `cw_cmdq` | 4,327 | 5,997 (12 macros) | 1,038.9 | 75.5 | 1,353.3 | 16.8 | yes | 0 | 50.9 |
| `cw_axm` | 9,282 | 11,643 | 599.1 | 53.6 | 836.4 | 1.0 | yes | 0 | 66.2 |

`cw_axm` was laid out before the flop FIFO entries were cleared in reset, which adds reset logic to
its 4-entry write-order FIFO. `cw_reg`, `cw_cmp`, `cw_net` and `cw_req` have not been laid out to
the end.

## Constraints

Every input except `clk` and every output has its own minimum and maximum delay. The maximum delays
are 30 % of the period (781 ps) and the minimum delays are 50 ps for inputs and 0 ps for outputs.
There are no false paths or multicycle paths.

The port delays are referenced to a virtual clock (`clk_io`) with a source latency of 150 ps. The
registers that drive and receive the ports sit in other units on the same clock tree, so they see
an insertion delay too. Without it, an input that feeds a register or a macro directly races the
full clock tree (150 ps to 260 ps in `cw_cmdq`), and hold repair at clock tree synthesis stops
with RSZ-0060 after it runs out of buffers. The value is the register insertion delay of `cw_cmdq`
at the fast corner. Note that a unit with a shorter tree of its own is checked optimistically at
its ports. The tree of `cw_db` is 82 ps at the fast corner, so its port hold slack is about 70 ps
better than a balanced top level would give. The port paths must be checked again at the top level.

Hold is repaired after clock tree synthesis and again after global routing with a margin of 20 ps
(`HOLD_SLACK_MARGIN`). Detailed routing adds wire delay that is not repaired afterwards, so the
margin must cover it.

## Gate-level checks

`make gls` runs two checks on the synthesized netlist in `build/syn/`, so run `make synth` first.

| Target | Check |
| --- | --- |
| `make gls-reset` | Icarus runs the netlist with the ASAP7 cell models and the macro models in `models/`. Every flop starts unknown, reset is held for 16 cycles with all inputs idle, and every valid and ready of the five port groups and `m_net_credit_valid` must be known for 64 cycles afterwards. The same run without reset must report unknown outputs, which shows that the check can fail. |
| `make gls-test` | Yosys flattens the netlist with the cell functions from Liberty (`gls_flatten.tcl`), and Verilator runs one top-level test (`GLS_TEST`, `imm_put` by default) of the two-node testbench on it. |

Note that the unit checkers are left out of `gls-test`, because they bind to unit modules that no
longer exist in a flat netlist. The flattened netlist gets the three top-level parameters back at
their synthesized values (`DB_ID_W` 8, `PARTNER_REQ_FLITS` 64, `PARTNER_RSP_FLITS` 16) so that the
testbench can instantiate it, and a testbench that sets other values will not match the netlist.
