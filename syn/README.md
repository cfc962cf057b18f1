# ASAP7 synthesis and layout

The design is taken through the OpenROAD flow scripts on the ASAP7 platform with one clock of
2,604 ps (384 MHz). One configuration (`config.mk`) and one constraint file (`constraints.sdc`)
serve the whole design and each unit. The flow is found through `FLOW_HOME`.

## Synthesis

`make synth` synthesizes the full design (`cw_rma`) into `build/syn/` and prints the cell count and
the worst setup slack before placement. Set `CW_UNIT` to synthesize one unit instead, for example
`make synth CW_UNIT=req` for `cw_req`. Every unit can be synthesized this way (`db`, `cmdq`, `reg`,
`req`, `net`, `cmp`, `axm`, `gtrk`, `rsp`, `tlb`, `ntf` and `rcv`). Arrays over 4,096 bits are built from
the platform's register-file macros (`fakeregfile_128x64`, `fakeregfile_64x64` and
`fakeregfile_32x46`).

### Full design

`make synth` on the whole engine gives these figures before placement, on the present RTL, with
the mends of the completer and the receive unit (commit 06459a9, whose RTL is that of this tree).
The whole engine is mapped with ABC's area script (`ABC_AREA` in `config.mk`), because the speed
script that the units use spent about three hours in technology mapping on an earlier revision of
the design. The Yosys step took 26 minutes and its peak memory was 5.7 GB, on a machine that ran
layouts and the regression beside it.

| Figure | Value |
| --- | --- |
| Cells | 472,597, of which 76,923 flops |
| Macros | 83 (66 `fakeregfile_128x64`, 5 `fakeregfile_64x64`, 12 `fakeregfile_32x46`) |
| Worst setup slack, slow corner | +349.7 ps (13.4 % of the period), from the `rst_n` input to `u_tlb.u_inv.count_reg[1][15]` |
| Shortest period of the internal paths | 1,921.0 ps, so every register-to-register path has at least 683.0 ps of slack |

The release 1.1 RTL before those mends (commit 7025c9c) gave 469,333 cells, of which 76,322 flops,
76 macros (62 `fakeregfile_128x64`, 8 `fakeregfile_64x64`, 6 `fakeregfile_32x46`), +370.7 ps from
`rst_n` to `u_ntf.u_pipe.u_table.ex_known_reg` and a shortest internal period of 1,841.5 ps.

An earlier run on commit b2ad744, which is release 1.0 with send and receive before the common
state table, gave the figures below. The start and end of its worst internal path were read with
`report_checks -from [all_registers] -to [all_registers]` in OpenROAD on the run's `1_synth.odb`,
which was not repeated on the release run.

| Figure | Value on b2ad744 |
| --- | --- |
| Cells | 466,951, of which 76,322 flops |
| Macros | 76 (62 `fakeregfile_128x64`, 8 `fakeregfile_64x64`, 6 `fakeregfile_32x46`) |
| Worst setup slack, slow corner | +314.2 ps (12.1 % of the period), from the `rst_n` input to `u_reg.u_ctx.ctx_teardown[104]` |
| Shortest period of the internal paths | 2,009.6 ps, so every register-to-register path has at least 594.4 ps of slack |
| Worst register-to-register path | +594.4 ps, from `u_cmp.u_resp.u_rwrite.m_wdone_tag[3]` to `u_reg.u_ctx.ctx_teardown[104]` |

In both runs the worst path starts at `rst_n`, which arrives 931 ps into the cycle under the port
budget (150 ps of latency and 781 ps of input delay). In the run of b2ad744 the worst internal path
ends in the register block's teardown state and starts at the completer's write-done tag. The flow's
report gives the shortest internal period (`report_clock_min_period` in `1_Post_synthesis.rpt`), and
the start and end of the worst internal path were read with `report_checks -from [all_registers]
-to [all_registers]` in OpenROAD on the run's `1_synth.odb`.

The completer starts a message write straight from the receive unit's registered slot answer.
Every path from those registers (`u_rcv.ans_*`) has at least 1,635.2 ps of slack in the same
OpenROAD session on the run of b2ad744, so that path is far from the worst.

Release 1.0 (RTL of commit f04fe51) gave 452,282 cells, of which 73,291 flops, 71 macros, +364.7 ps
worst setup slack from `rst_n` and at least 665.6 ps on every register-to-register path. Send and
receive add 17,051 cells, 3,031 flops and 5 macros. Four of the macros hold the receive unit's ring
table and one comes from the completer's slot descriptors, which grew from 113 to 130 bits.

An earlier full run, of the RTL before the shared output and queue modules, the open-write limit
of the notification engine and the local-first register issue, was mapped with the speed script and
gave 482,186 cells and +293.4 ps. The unit figures and sums below were measured before this
release's changes to the get tracker, the notification engine, the hazard gate and the landing
buffer.

The flow flattens the design, so the run gives no count per unit. The units are measured one at a
time below.

### Units

These figures were measured with `make synth CW_UNIT=<unit>` for each unit, with the same
configuration and constraints as the full design. Slack is at the slow corner before placement.

| Unit | Cells | Macros | Worst setup slack (ps) | Worst path | Shortest internal period (ps) |
| --- | --- | --- | --- | --- | --- |
| `cw_db` | 4,857 | none | +872.1 | `cmdq_space` input to `cmdq_reserve` output | 604.9 |
| `cw_cmdq` | 4,327 | 12 `fakeregfile_128x64` | +1,297.8 | `s_release` input to `used_reg[9]` | 578.9 |
| `cw_reg` | 23,493 | none | +868.2 | `nack_rx_valid` input to `u_err.count_reg[3][0]` | 916.2 |
| `cw_req` | 60,412 | 8 `fakeregfile_128x64` | +885.9 | `s_cmd_data[99]` input to `u_seq.u_cmd_fifo.data_reg[14][63]` | 1,122.1 |
| `cw_net` | 32,900 | 4 `fakeregfile_128x64`, 6 `fakeregfile_32x46` | +777.5 | `rst_n` input to `m_net_credit_valid` output | 603.9 |
| `cw_cmp` | 76,925 | 5 `fakeregfile_64x64`, 6 `fakeregfile_32x46` | +672.9 | `s_req_head` input to `s_req_ready` output | 1,093.3 |
| `cw_axm` | 8,929 | none | +688.7 | `s_wr_awvalid[0]` input to `s_wr_wready[1]` output | 582.2 |
| `cw_gtrk` | 127,228 | 6 `fakeregfile_128x64` | +430.3 | `td_ctx[6]` input to `td_tags_clear` output | 1,233.8 |
| `cw_rsp` | 77,716 | 4 `fakeregfile_64x64` | +514.3 | `cw_awaddr[86]` input to `cw_awblock[1]` output | 1,099.7 |
| `cw_tlb` | 37,275 | 10 `fakeregfile_128x64` | +679.6 | `s_inv_valid` input to `s_lk_ready[1]` output | 1,292.7 |
| `cw_ntf` | 22,888 | 14 `fakeregfile_128x64` | +137.9 | `s_ntf_valid[1]` input to `td_idle` output | 1,395.0 |
| `cw_rcv` | 7,339 | 8 `fakeregfile_128x64` | +806.4 | `rst_n` input to `s_slot_ready` output | 949.1 |

The `cw_ntf` row was measured on the RTL of commit 0d2ad4b, which has the send and receive engine
and the common state table (`make synth CW_UNIT=ntf`). The `cw_cmp` and `cw_rcv` rows are of the
present RTL, with the mends of the completer and the receive unit (`make synth CW_UNIT=cmp` on
commit 90c26d9 and `make synth CW_UNIT=rcv` on commit e6f742f). On commit 0d2ad4b they gave
72,874 cells, 8 macros and +639.7 ps for `cw_cmp`, and 4,971 cells, 4 macros and +826.7 ps for
`cw_rcv`. The receive unit grew by its two tables of returned record counts, each two macros, and
the completer by the second retire, the split descriptor banks, the AW buffers and the deeper
beat FIFO of the response lane. The other rows are of the RTL before send and receive.
On commit ee4a48a, before the state table was shared, the same `cw_ntf` run gave 22,823 cells and
+228.2 ps on the same path, with the same 3,452 flops and 14 macros. The two netlists differ in how
ABC mapped the fan-out of the granted context, which costs 90 ps on this port path before placement.
The internal period went from 1,444.6 ps to 1,395.0 ps.

The worst path of every unit starts at a port. Note that a path from an input straight to an output
of one unit is given both port delays of 781 ps, which leaves 1,042 ps for the unit's own logic. The
`cw_ntf` figure is such a path, with about 904 ps of logic from `s_ntf_valid[1]` through the
arbiter's grant to `td_idle`.
Its slack is under 10 % of the period only under these unit-level port budgets. In the full design
the path runs between registers of other units, and the full run above has no internal path with
less than 594.4 ps of slack.

The get tracker is the largest unit because its per-tag state outside its two RAMs is kept in flops.
That is the flags, generations, reservations, byte counts, error codes, a copy of the source context
and the timeout age, about 15,900 bits for the 256 tags.

The sums below are of the earlier rows, with 14,703 cells and 6 macros in `cw_ntf`, from before the
engine gained its records of open writes for notification write errors (8 more macros), and
66,935 cells and 7 macros in `cw_cmp`. They are compared with an earlier full run of 456,728 cells
and 63 macros, and `cw_rcv` is not in them. The `cw_ntf` row now includes the room check that
counts the operation in the execute stage against the open-write limit, which adds two 10-bit
increments ahead of the compares that feed the notification arbiter.

The units add up to 458,775 cells and 63 macros, 2,047 cells more than that earlier full run. The units
hold 71,087 flops and the full design 70,354, so the full run removes 733 flops that it finds
constant, unused or equal to another flop once the units are joined. Examples are 480 bits of the
completer's source FIFO in `cw_net`, 64 bits of read tags in `cw_axm` and 68 bits of the entry queue
in `cw_ntf`. The other 1,314 cells are logic that the full run removes or restructures across unit
boundaries. The top level itself adds only the gating of the completer's AW requests, and the flat
netlist names no unit for its combinational cells, so that difference cannot be split by unit.

No path is pipelined in this release. Every register-to-register path of the full run of commit
06459a9 has at least 683.0 ps (26.2 %) of setup slack. The worst path, at 13.4 %, starts at the
`rst_n` input.

### Arrays of 4,096 bits and more

Every array of 4,096 bits and more is a `cw_ram_1r1w` instance, apart from the get tracker's
timeout age, which is kept in flops (see below). No `cw_ram_1rw` is instantiated.

| Array | Instance | Words x bits | Macros |
| --- | --- | --- | --- |
| Command queue | `u_cmdq.u_fifo.u_ram` | 512 x 167 | 12 `fakeregfile_128x64` |
| Requester reorder buffer | `u_req.u_rob.u_ram` | 256 x 256 | 8 `fakeregfile_128x64` |
| Ingress buffer, request VC | `u_net.u_req_buf.u_fifo.u_ram` | 128 x 256 | 4 `fakeregfile_128x64` |
| Ingress buffer, response VC | `u_net.u_rsp_buf.u_fifo.u_ram` | 32 x 256 | 6 `fakeregfile_32x46` |
| Completer operation queue | `u_cmp.u_parse.u_op_queue.u_ram` | 64 x 144 | 3 `fakeregfile_64x64` |
| Completer slot descriptors | `u_cmp.u_slot.g_bank[0].u_desc_ram`, `u_cmp.u_slot.g_bank[1].u_desc_ram` | 2 x 32 x 130 | 3 `fakeregfile_32x46` each |
| Completer slot values | `u_cmp.u_slot.u_value_ram` | 64 x 72 | 2 `fakeregfile_64x64` |
| Tag descriptors | `u_gtrk.u_desc` | 256 x 113 | 4 `fakeregfile_128x64` |
| Atomic old values | `u_gtrk.u_value` | 256 x 64 | 2 `fakeregfile_128x64` |
| Responder landing buffer | `u_rsp.u_get.u_land_ram` | 128 x 256 | 4 `fakeregfile_128x64` |
| TLB | `u_tlb.u_array.u_ram` | 256 x 296 | 10 `fakeregfile_128x64` |
| Ring table | `u_ntf.u_pipe.u_table.u_state` | 256 x 179 | 6 `fakeregfile_128x64` |
| Open entry writes | `u_ntf.u_out.u_entry_info` | 512 x 57 | 4 `fakeregfile_128x64` |
| Open MSI writes | `u_ntf.u_out.u_msi_info` | 512 x 54 | 4 `fakeregfile_128x64` |
| Receive ring table | `u_rcv.u_table.u_state` | 256 x 95 | 4 `fakeregfile_128x64` |
| Returned record counts | `u_rcv.u_returned.u_state` | 256 x 16 | 2 `fakeregfile_128x64` |
| Returned record counts, copy for the ring pipeline | `u_rcv.u_returned_copy` | 256 x 16 | 2 `fakeregfile_128x64` |

In the netlist of the full run above (commit 06459a9) each of these instances has exactly the
macros in the table, 83 in all (counted by instance path in `1_2_yosys.v`). The run leaves no
register array over 4,096 bits in flops. Its largest array in flops is the get tracker's timeout age
(`u_gtrk.u_scan.age_reg`, 256 x 16), at exactly 4,096 bits, followed by the requester's command
FIFO (`u_req.u_seq.u_cmd_fifo.data_reg`) at 4,080 bits, counted by flop name in `1_2_yosys.v`.

The landing buffer grew from 64 x 256 to 128 x 256 after the unit runs, so the `cw_rsp` row of the
units table is from the 64 x 256 buffer and has not been measured again.

The tables with one entry per context or per tag sit where the architecture places them, with one
exception. The architecture keeps the get tracker's issue time and contexts in its tag table RAM,
while the RTL keeps the timeout age and a copy of each tag's source context in flops beside the
descriptor RAM. The age has three writers and the teardown check compares every tag's context at
once, and both tables are at or under the 4,096-bit macro threshold. The user guide's RAM section
gives the same reason. The ring table, the TLB ways and the tag descriptors are in RAM, and their
per-entry valid, armed and pseudo-LRU bits are in flops as the architecture states.

## Reduced sizes

The four largest units, `cw_gtrk`, `cw_req`, `cw_cmp` and `cw_rsp`, are laid out at reduced sizes,
because each of them synthesizes to more than the 40,000 cells that a layout run may hold. `cw_tlb`
is under that limit at 37,275 cells and is laid out at its shipped size, like the other six units.
A reduced size lowers only the number of stored entries, such as tags, slots, table entries and
queue places. Every port, packet field and AXI ID keeps its shipped width, and every array keeps at
least two entries.

The defines of `cw_req`, `cw_cmp` and `cw_rsp` are set as low as these rules allow, because the
layout run time grows with the cell count and most of it is detailed routing (see Run time). Units
of 22,000 to 30,000 cells took 83 to 138 minutes on 2 or 3 cores of the project's machines, and
detailed routing needs 9 to 14 GB, so only one or two units can run at once. A count is not set lower where a smaller array would fall under
4,096 bits and move from macros into flops, which adds more cells than it removes. The reorder
buffer of `cw_req` and the landing buffer of `cw_rsp` therefore keep 4 slots each.

Set `CW_REDUCED=1` to build a unit at its reduced size, for example
`make synth CW_UNIT=gtrk CW_REDUCED=1`. `config.mk` then adds the unit's list of defines
(`CW_PNR_DEFINES_gtrk` and so on) to `VERILOG_DEFINES`. The other units, `cw_tlb` among them, have
no list and keep their full size. `pnr_unit.sh` always sets `CW_REDUCED=1`, so `make pnr` lays out
each of these four units at its reduced size and the rest at full size. Without `CW_REDUCED=1`,
`make synth` builds the shipped sizes, and lint, elaboration, simulation and the proofs never see
the reduced values.

Each define sits in `cw_rma_defs.vh` in the form `CW_<name>_SIZE` and keeps its shipped value unless
it is given on the command line.

| Unit | Define | Shipped | Reduced | Sets |
| --- | --- | --- | --- | --- |
| `cw_gtrk` | `CW_TAG_INDEX_W_SIZE` | 8 | 3 | Tags held, as a power of two (256 and 8) |
| `cw_cmp` | `CW_CMP_SLOTS_SIZE` | 64 | 2 | Request lane operation slots and B FIFO places |
| | `CW_CMP_QUEUE_DEPTH_SIZE` | 64 | 2 | Operation queue and destination lookup queue |
| | `CW_CMPRSP_BEATS_SIZE` | 6 | 2 | Response lane payload beat FIFO |
| | `CW_CMPRSP_WSLOTS_SIZE` | 16 | 2 | Response lane write slots |
| `cw_rsp` | `CW_LAND_SLOT_W_SIZE` | 4 | 2 | Landing slots, as a power of two (16 and 4) |
| | `CW_HAZ_INDEX_W_SIZE` | 3 | 1 | Hazard table and atomic entries, as a power of two (8 and 2) |
| | `CW_RSP_WAIT_DEPTH_SIZE` | 4 | 2 | Requests waiting for translation |
| | `CW_OUT_FLITS_SIZE` | 4 | 2 | Outgoing flit queue |
| `cw_req` | `CW_REQ_SLOTS_SIZE` | 32 | 4 | Reorder-buffer slots |
| | `CW_REQ_CMD_DEPTH_SIZE` | 16 | 2 | Command queue |
| | `CW_REQ_FETCH_DEPTH_SIZE` | 16 | 2 | Fetch queue and translation result queue |
| | `CW_OUT_FLITS_SIZE` | 4 | 2 | Outgoing flit queue |

The tag field of a packet keeps `CW_TAG_W` (8) bits in a reduced `cw_gtrk`, and the write slot
number keeps the 4-bit AXI sub-ID in a reduced `cw_cmp`. The get tracker refuses a claim or write
end whose tag is above its range, so a faulty peer cannot reach the state of another tag.

`cw_tlb` has two such defines, which no list in `config.mk` sets. `CW_TLB_SET_W_SIZE` is the
set index width (8, for 256 sets) and `CW_TLB_WALKS_SIZE` the number of table walks open at once
(8). `config.mk` passes to the flow only the defines of its lists, so `make synth CW_UNIT=tlb
CW_TLB_SET_W_SIZE=4` still builds the shipped unit. A smaller `cw_tlb` is built by giving it a list on
the command line, for example `make synth CW_UNIT=tlb CW_REDUCED=1
"CW_PNR_DEFINES_tlb=-DCW_TLB_SET_W_SIZE=4 -DCW_TLB_WALKS_SIZE=2"` for 16 sets and 2 walks. It keeps
its four ways, four clients, 8-place return buffers and the full page, frame, context and permission
fields. Only the split between set index and tag moves, so the stored tag gains the bits that the
set index loses, 32 bits instead of 28 at 16 sets. The walk count must be a power of two of at least
2, because the walk number indexes the walk table and travels in the low bits of the read tag. With
2 walks a third miss holds the compare stage until a walk returns, as a ninth miss does at the
shipped size.

A reduced unit is built for layout only. The completer's operation queue takes a push without a
ready, because the 64 request credits of the ingress buffer bound the operations it can hold, and
the destination lookup queue is as deep as the operation queue. Below 64 places both queues can
overflow in operation. At 64 places, with the other `cw_cmp` values of the table, the unit has
44,952 cells (`make synth CW_UNIT=cmp CW_REDUCED=1
"CW_PNR_DEFINES_cmp=-DCW_CMP_SLOTS_SIZE=2 -DCW_CMPRSP_BEATS_SIZE=2 -DCW_CMPRSP_WSLOTS_SIZE=2"`),
over the 40,000 of one run, mostly because the 64 x 44 lookup queue is kept in flops. The layout
therefore uses 2 places. The checkers
also assume the shipped sizes (for example the 64-slot allocation order in `cw_cmp_chk`), and the
testbench does not run at the reduced sizes. `cw_tlb_chk` takes the walk count from the
defines and passes lint with `cw_tlb` at 16 sets and 2 walks, but it has not been simulated at
those sizes.

Each reduced unit passes `verilator --lint-only -Wall` with its defines from `config.mk`, both
without `CW_ASAP7_MACROS` and with it and the macro models in `syn/models`.

### Results

The reduced cell counts come from `make synth CW_UNIT=<unit> CW_REDUCED=1`, with the same
configuration and constraints as the shipped rows in the units table above. Slack is at the slow
corner before placement. The flow does not synthesize again when only the defines change, so
remove the unit's folders under `$(BUILD)/syn` (`results`, `logs`, `reports` and `objects`) before
you measure another size.

| Unit | Cells, shipped | Cells, reduced | Macros, reduced | Worst setup slack (ps) |
| --- | --- | --- | --- | --- |
| `cw_gtrk` | 127,228 | 18,621 | none | +189.9 |
| `cw_cmp` | 66,935 | 31,404 | none | +696.7 |
| `cw_rsp` | 77,716 | 46,468 | 6 `fakeregfile_32x46` | +608.1 |
| `cw_req` | 60,412 | 27,405 | 6 `fakeregfile_32x46` | +452.9 |

The `cw_cmp` row predates the removal of the `cw_cmp_queue` wrapper. On the RTL of the release the
layout run synthesized the reduced `cw_cmp` to 31,487 cells (Layout, Results). With the RTL of the
table, the earlier reduced sizes gave 31,712 cells in `cw_req` (8 slots, 4-place queues) and 39,568 in `cw_cmp` (4 operation slots, 32-place queues, 4 write slots).

`cw_gtrk` is laid out with 8 tags to shorten its run. At 16 tags, the size of its earlier layout,
it has 29,485 cells and +111.1 ps of slack (`make synth CW_UNIT=gtrk CW_REDUCED=1
CW_PNR_DEFINES_gtrk=-DCW_TAG_INDEX_W_SIZE=4`).

The worst path of the reduced `cw_gtrk` runs from the `wdone_tag` input through the end of a get
to the `ntf_ctx` output, so both port delays of 781 ps apply to it. The shipped `cw_rsp` count was
measured with the earlier 64 x 256 landing buffer.

Most of the remaining cells of the reduced `cw_req`, `cw_cmp` and `cw_rsp` are in datapath that
does not scale with a count. In `cw_req` this is mainly the command decoder and the egress rotation
and flit building, and in `cw_cmp` the response lane's packet registers and the header parsing. The
reduced `cw_rsp` stays over 40,000 cells with every structure kept. Its hazard table, landing slots
and queues are already at two to four entries, and the rest is mainly the get output's rotation and
flit building and the atomic request FIFO, which holds two whole flits.

An array that stays over 4,096 bits is still built from macros, but the wrapper picks the macro by
depth, so a shallower array can take a smaller macro than the shipped one. The landing buffer (32 x
256) and the reorder buffer (32 x 256) are built from `fakeregfile_32x46`. The completer operation
queue (2 x 143) and the get tracker's descriptor and old-value arrays at 8 tags fall under 4,096
bits and are kept in flops.

A reduced unit keeps the width of every datapath, so adders, rotators, address compares and header
parsing are timed as shipped. Wide selects and compares across all entries shrink with the count,
and the paths that the reduced run does not time at their shipped depth are these.

| Unit | Paths not timed at shipped depth |
| --- | --- |
| `cw_gtrk` | The teardown check of every tag's context (the shipped worst path, `td_ctx` to `td_tags_clear`), the claim check and the reservation, byte and generation updates, which select among 8 tags instead of 256, the free-tag and end-stage picks, and the reads of the descriptor and old-value macros |
| `cw_cmp` | Slot allocation, retirement and the B FIFO (2 slots instead of 64), the write slot pick (2 instead of 16), and the operation and lookup queues at 2 places, with the operation queue in flops instead of macros |
| `cw_rsp` | The completer write gate, which compares each AW with 2 hazard entries instead of 8 (the shipped worst path, `cw_awaddr` to `cw_awblock`), the atomic entry picks, and the landing slot picks over 4 slots instead of 16 |
| `cw_req` | The command queue write and read selects over 2 places instead of 16 (the shipped worst path ends in `u_seq.u_cmd_fifo.data_reg`), and the slot allocation and release walk over 4 slots instead of 32 |

The port delays are the same as for the shipped units, so a path from a port through the reduced
logic is checked against the same 1,042 ps budget as in the shipped run.

## Layout

The full design synthesizes to about 452,000 cells, which is past the 40,000 cells up to which the
specification takes a block whole, so the layout is done unit by unit. The seven units under
40,000 cells, `cw_tlb` among them, keep their full size, and the four over it, `cw_gtrk`, `cw_req`,
`cw_cmp` and `cw_rsp`, are laid out at the reduced sizes above.

| Command | Result |
| --- | --- |
| `make -j2 pnr` | Lays out every unit, two at a time, the full-size units first and smallest first, where the memory allows two (see Run time) |
| `make pnr CW_UNIT=cmdq` | Lays out one unit |
| `make pnr-summary` | Prints the table again from the reports in `build/pnr/` |
| `PNR_RESUME=1 syn/pnr_unit.sh <unit> build/pnr/<unit>` | Continues a stopped run from the stage results in its folder, keeping the earlier log as `flow.before_resume.log` |

Each unit runs in `build/pnr/<unit>/` with 2 cores (`PNR_NPROC`). A run ends with a per-corner
report (`pnr_report.tcl`) on the extracted parasitics of the final layout, and the table below is
printed from it. A unit passes when every net is routed, the router reports no DRC violation, and
the worst setup and hold slack are positive at both the slow (WC) and the fast (BC) corner. A missing
report or a figure that cannot be read is a failure. The worst path at each corner is kept in
`setup_WC.rpt`, `hold_WC.rpt`, `setup_BC.rpt` and `hold_BC.rpt`. The unit folder also holds
`stages.txt`, with the wall-clock minutes of every flow stage, and `steps.txt`, with every flow
command that took a minute or more.

| Column | Meaning |
| --- | --- |
| cells | Standard cells in the final layout, without fill and tap cells |
| macros | Register-file macros |
| latency | Port clock latency in ps (`CW_PORT_LATENCY`, see Constraints) |
| setup WC, hold WC, setup BC, hold BC | Worst slack in ps |
| routed | Every net has a routed wire |
| drc | Violations left by the detailed router |
| minutes | Wall-clock minutes of the flow stages |
| cores | Cores given to the run (`NUM_CORES`) |

### Results of release 1.1

The send and receive engine changed `cw_db`, `cw_cmdq`, `cw_req`, `cw_gtrk`, `cw_cmp`, `cw_net`,
`cw_ntf` and `cw_reg` and added `cw_rcv`. Each run below was made with `make pnr CW_UNIT=<unit>` on
the commit in its row. Apart from the rows of `cw_rcv` and `cw_cmp` (see below), the unit's RTL at
that commit is the RTL of release 1.1, and no file under the unit's folder has changed since. The
shared include file has since gained two size defines for the proofs, whose defaults give the same
widths. `cw_axm`, `cw_tlb` and `cw_rsp` did
not change and keep their rows of release 1.0 below. The hold margins of `cw_db`, `cw_gtrk` and
`cw_net` are those of `config.mk` (Constraints, Hold margins).

| Unit | Commit | Cells after synthesis | Cells in layout | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Routed | Router DRC | Minutes | Cores | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cw_db` | ee4a48a | 8,264 | 9,733 | 659.9 | 88.3 | 868.8 | 15.5 | yes | 0 | 65.0 | 2 | pass |
| `cw_rcv` | 0e4069c | 7,339 | 8,198 (8 macros) | 709.4 | 52.2 | 945.7 | 11.5 | yes | 0 | 25.6 | 2 | pass |
| `cw_ntf` | 04bfc9e | 22,888 | 25,838 (14 macros) | 57.8 | 90.9 | 583.3 | 27.9 | yes | 0 | 72.5 | 4 | pass |
| `cw_gtrk`, reduced | ee4a48a | 19,573 | 19,549 | 27.0 | 75.7 | 523.4 | 18.0 | yes | 0 | 63.3 | 2 | pass |
| `cw_cmdq` | 4c6400f | 4,815 | | | | | | no | | | 1 | first run stopped in detailed placement, second stopped in detailed routing to free memory |
| `cw_reg` | 04bfc9e | | | | | | | no | | | 3 | stopped in detailed routing to free memory |
| `cw_net` | 1423514 | 31,712 at release 1.0 | none | | | | | no | | | 4 | two runs stopped before detailed routing, see `cw_net` |
| `cw_req`, reduced | | | | | | | | | | | | not run |
| `cw_cmp`, reduced | 06459a9 | 36,123 | 41,292 | 415.5 | 75.1 | 748.6 | 34.9 | yes | 0 | 79.8 | 3 | pass |

The rows of `cw_rcv` (commit 0e4069c) and `cw_cmp` (commit 06459a9) are of the present RTL, with
the mends of the receive unit's record reports and of the completer's response lane, write engine
and retire. Neither unit's RTL has changed since. The mends changed no other unit's RTL, apart from
the completer's beat count in the shared include file and the RAM wrapper, which now builds arrays
of exactly 4,096 bits from macros. At the shipped sizes only `cw_rcv` has such arrays. The other rows are of the release 1.1 RTL before the mends.
The first run of `cw_cmp` was killed by the kernel in detailed routing, at 12.5 GB, when the
machine ran out of memory beside the regression and the netlist flattening, and it was continued
from its global routing result (`PNR_RESUME=1`). Its minutes are the sum of the stage times, with
the detailed routing of the continued run in place of the 23.8 minutes of the killed one.

The runs shared an 8-core machine with simulations and other layouts, so their minutes are longer
than those of release 1.0. `cw_req` was not laid out on the release 1.1 RTL, because
its detailed routing needs 11 to 12 GB and the machine's memory went to the runs above, the
synthesis of the full design, the gate-level build and the regression. The second run of `cw_cmdq`
and the run of `cw_reg` were stopped in detailed routing for the same reason, and a run stopped for
memory is not counted as an attempt at the unit.

`cw_cmdq` first stopped in detailed placement (DPL-0036) on commit ee4a48a, with 35 cells that
could not be placed in the rows beside its twelve macros at the core utilization of 40 % that
release 1.0 used. It is given 30 % in `config.mk`.

### Results of release 1.0

Every unit was laid out on the RTL of commit f04fe51, which is the RTL of release 1.0 (no file
under `rtl/` has changed since), with `config.mk` of commit 0885566, which is that of the release.
`cw_db`, `cw_cmdq` and `cw_axm` ran with `config.mk` of commit 1c0d48b, which differs from it only
in the port latency of `cw_net`. The figures are printed by `make pnr-summary` from the run of
`make pnr CW_UNIT=<unit>`. `cw_db`, `cw_cmdq` and `cw_axm` ran on one core each, `cw_gtrk` on two,
and `cw_net` and `cw_tlb` on four. The other units ran to global routing on two to eight cores,
were held there so that one large unit routed at a time, and were continued from their global routing result (`PNR_RESUME=1`) on eight cores.
The minutes are the sum of the stage times in `stages.txt`, without the time a run was held at the
start of detailed routing (30.7 minutes in `cw_tlb` and 5.0 in `cw_rsp`). For `cw_db`, `cw_cmdq`,
`cw_axm` and `cw_gtrk` they are the whole run as `run.txt` gives it. Where the cores column has two
figures, the first is for the stages up to global routing and the second for detailed routing and
the stages after it.

| Unit | Cells after synthesis | Cells in layout | Port latency (ps) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Routed | Router DRC | Minutes | Cores |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `cw_db` | 4,857 | 6,386 | 150 | 709.4 | 89.8 | 896.8 | 4.2 | yes | 0 | 18.5 | 1 |
| `cw_cmdq` | 4,579 | 5,702 (12 macros) | 150 | 994.7 | 83.6 | 1,318.7 | 11.7 | yes | 0 | 32.8 | 1 |
| `cw_reg` | 23,474 | 23,479 | 150 | 804.6 | 70.0 | 1,302.2 | 18.3 | yes | 0 | 31.8 | 2, 8 |
| `cw_ntf` | 23,440 | 26,955 (14 macros) | 150 | 33.6 | 97.6 | 545.7 | 22.0 | yes | 0 | 36.7 | 2, 8 |
| `cw_gtrk`, reduced | 18,621 | 18,079 | 150 | 33.5 | 65.6 | 541.3 | 2.7 | yes | 0 | 33.8 | 2 |
| `cw_axm` | 8,929 | 11,386 | 150 | 623.6 | 70.8 | 857.7 | 0.2 | yes | 0 | 38.0 | 1 |
| `cw_net` | 31,712 | 36,467 (10 macros) | 250 | 677.4 | 104.0 | 832.0 | -20.3 | yes | 0 | 49.8 | 4 |
| `cw_tlb` | 37,275 | 38,062 (10 macros) | 150 | 310.8 | 99.0 | 708.2 | 30.1 | yes | 0 | 58.1 | 4 |
| `cw_req`, reduced | 27,405 | 32,346 (6 macros) | 150 | 277.9 | 66.3 | 651.1 | 29.8 | yes | 0 | 41.0 | 2 to 8, 8 |
| `cw_cmp`, reduced | 31,487 | 35,516 | 150 | 520.4 | 60.8 | 783.9 | 22.8 | yes | 0 | 36.9 | 2 to 8, 8 |
| `cw_rsp`, reduced | 46,468 | 49,364 (6 macros) | 150 | 490.1 | 56.5 | 794.0 | 4.7 | yes | 0 | 46.6 | 4, 8 |

Every unit passes except `cw_net`, which misses hold at the fast corner by 20.3 ps (see `cw_net`
below).

The worst setup path of `cw_gtrk` runs from the `wdone_tag` input through the end of a get to the
`ntf_entry` output, so it is given both port delays of 781 ps and has 1,042 ps for its logic. The
reduced `cw_gtrk` selects among 8 tags where the shipped unit selects among 256, so that path is
shallower than the shipped one (see Reduced sizes). An earlier run at 16 tags, before the shared
context match, had +12.3 ps on the same path. The worst setup path of `cw_tlb` runs from the read
row register of its entry array to the `s_lk_ready[2]` output, and its worst path between
registers has +539.4 ps. That of the reduced `cw_rsp` runs from the `cw_awaddr` input through the
completer write gate to the `cw_awblock` output, with both port delays. The worst setup path of
`cw_reg` runs from the `abort_rx` input to an error counter (`u_err.count_reg`). That of `cw_ntf` runs from `rst_n` to the `td_idle` output, also a path between two ports with both
delays, and its worst path between registers has +618.4 ps. The worst setup paths of `cw_req`
(from the `ctx_teardown` input to the `tag_take` output) and `cw_cmp` (from the `s_rres_fault` input
to the `s_rres_ready` output) are port-to-port paths as well.

### `cw_net`

`config.mk` gives `cw_net` a core utilization of 30 % and a macro halo of 5 µm, against 40 % and
2 µm for the other units, so that the router has free tracks around its ten macros and the
crossbar of flits between them. An earlier layout at 40 % and 2 µm was stopped after its first
pass of detailed routing with 11,568 violations. In the wider floorplan global routing has no
overflow on any layer. It uses 12.8 % of the routing resources, 25.6 % on M2 and 23.4 % on M3. The
first pass of detailed routing leaves 10,482 violations, nearly all on M2 around the cell pins
(5,409 end-of-line keep-out, 1,401 recheck, 905 end-of-line and 557 shorts). They are local, and
the router clears them in five more passes (1,578, 900, 30, 1 and 0).

The unit has been laid out to the end twice in this floorplan. Both runs miss hold at the fast
corner, each on an output that a register drives through one buffer.

| Port latency (ps) | Cells in layout | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Worst hold path |
| --- | --- | --- | --- | --- | --- | --- |
| 350 | 39,098 (10 macros) | 683.0 | 99.8 | 869.6 | -45.4 | `u_rx.m_data[0]` to the `mon_req_data[0]` output |
| 250 | 36,467 (10 macros) | 677.4 | 104.0 | 832.0 | -20.3 | `u_vc_arb.m_net_data[235]` to the `m_net_data[235]` output |

In the second run the tree reaches the launching register at 169 ps at the fast corner, and the
register and the output buffer add 61 ps, so the data leaves 20 ps before the 250 ps virtual edge.
Hold repair did not see the path, because it works on clock delays estimated before detailed
routing. The latest register of the tree was reached at 437 ps at clock tree synthesis and at
322 ps in the final layout (`report_clock_skew` in `4_cts_final.rpt` and `6_finish.rpt`), so the
launches were estimated late and the output paths looked safe. After clock tree synthesis the
repair inserted 4,774 hold buffers, and after global routing it found no violation. A latency near the tree's delay at the fast corner would meet output hold but would move the
problem to the inputs, where an earlier run with 150 ps stopped at clock tree synthesis with
RSZ-0060. Two further runs on the release 1.1 RTL, on commits ee4a48a and 1423514, gave the repair a
larger margin instead of another latency.

| Run | Hold margin | End |
| --- | --- | --- |
| 1 | 80 ps at clock tree synthesis and after global routing | RSZ-0060 at clock tree synthesis after 7,348 hold buffers, with the worst endpoint (`u_rx.m_data[47]`) still 33 ps short of the margin |
| 2 | 20 ps at clock tree synthesis, 60 ps after global routing | Stopped after 2,340 iterations of the repair after global routing, about 40 minutes in, with about 1,200 buffers added there and the worst endpoint (`m_cmprsp_data[212]`) unchanged at +22.3 ps over most of them |

Neither reached detailed routing, so the routed figure of the unit is still the -20.3 ps above. At
clock tree synthesis the repair sees the register of the second run's worst output at 257 ps at
the fast corner, and the routed tree of release 1.0 reached such registers at about 170 ps, so
the estimate is late by far more than any margin that the inputs allow at that stage. Under the
parasitics of global routing the same output starts at +9.9 ps, and in release 1.0 an output that
left global routing above the 20 ps margin ended 20.3 ps short, so the 60 ps margin of the second
run was expected to leave a few picoseconds at best. Repairing hold after detailed routing, with an
incremental global and detailed route of the changed nets, was not tried. The miss is listed in the
README's known issues.

### Run time

Most of a run is detailed routing. The flow computes pin access before global routing, and
detailed routing reuses those access points (`-no_pin_access`, below). The figures are wall-clock
minutes from `stages.txt` and the router log of each run, and the memory is the peak of the
detailed routing stage in its log. `cw_db`, `cw_cmdq`, `cw_axm` and `cw_gtrk` are not in the
table, because their stage logs were not kept. Their whole runs took the minutes of the table
above.

| Unit | Threads in detailed routing | Global routing | Detailed routing | Peak memory of detailed routing (GB) |
| --- | --- | --- | --- | --- |
| `cw_reg` | 8 | 5.7 | 18.5 | 9.7 |
| `cw_ntf` | 8 | 7.0 | 19.6 | 12.0 |
| `cw_net` | 4 | 4.2 | 35.6 | 14.1 |
| `cw_tlb` | 4 | 5.2 | 37.5 | 13.3 |
| `cw_req`, reduced | 8 | 6.6 | 21.1 | 11.0 |
| `cw_cmp`, reduced | 8 | 7.8 | 16.4 | 11.7 |
| `cw_rsp`, reduced | 8 | 7.7 | 24.0 | 17.2 |

Detailed routing of `cw_net`, `cw_tlb` and `cw_rsp` needs 13 to 17 GB, so on a machine of 24 GB
run these units alone (`make pnr CW_UNIT=<unit>`), and `make -j2 pnr` only where the memory allows
it. `cw_reg` needed 8.3 GB on 2 threads in an earlier run and 9.7 GB on 8, so a unit that runs
alone can be given every core (`PNR_NPROC`).

Hold repair after clock tree synthesis took 23 seconds in `cw_net`, which inserted 4,774 buffers.
Placement and clock tree synthesis take under 10 minutes in every unit.

Two settings were tried on `cw_db` alone.

| Setting | Result on `cw_db` |
| --- | --- |
| `PLACE_DENSITY` 0.45 instead of 0.60 | Passed with 6,345 cells, setup WC 679.9 ps and hold BC 3.6 ps. Detailed routing needed 18 % less CPU time (2,180 s against 2,672 s), and the whole run took 34.9 minutes against 48.0, part of which is the load of the machine. |
| Detailed routing with `-no_pin_access`, from the global routing result of the passing run | The router reused the access points stored in the database and gave the same violation count in every iteration, ending at 0. The step took 23.2 minutes against 31.1, with 1,915 s of CPU time against 2,672 s. |

`config.mk` uses the second setting. It is given through `DETAILED_ROUTE_ARGS`, which replaces
every argument that the flow passes to the router, so the variable repeats the flow's own ASAP7
arguments (64 iterations, a DRC report every 5) and adds `-no_pin_access`. Every layout of the
table above used it. The density stays at 0.60.

## Constraints

Every input except `clk` and every output has its own minimum and maximum delay. The maximum delays
are 30 % of the period (781 ps) and the minimum delays are 50 ps for inputs and 0 ps for outputs.
There are no false paths or multicycle paths.

The port delays are referenced to a virtual clock (`clk_io`) whose source latency stands for the
clock insertion delay of the registers in the neighbouring units, which drive and receive the ports
from the same clock tree. `config.mk` sets this latency per unit (`CW_PORT_LATENCY_<unit>`) to the
register insertion delay of the unit's own tree. You can read that delay from `report_clock_skew`
and the worst hold path in `4_cts_final.rpt` of a run. A unit without its own value uses 150 ps,
the insertion delay of `cw_cmdq` at the fast corner.

| Unit | Port latency (ps) | Reason |
| --- | --- | --- |
| `cw_net` | 250 | Its final tree is about 170 ps at the fast corner and up to 322 ps at the slow one in its wider floorplan |
| Every other unit | 150 | Tree of `cw_cmdq` at the fast corner |

A latency shorter than the unit's tree makes every input that feeds a register or a macro directly
race the whole tree. A run of `cw_net` with 150 ps stopped at clock tree synthesis with RSZ-0060,
because hold repair ran out of buffers. The latency works on the outputs the other way round. Their
minimum delay of 0 ps is referenced to the later virtual edge, so each extra picosecond of latency
is one picosecond less hold slack at an output. A unit whose tree differs from its latency is
therefore checked optimistically at one side of its ports, and the port paths must be checked
again at the top level.

### Hold margins

Hold is repaired after clock tree synthesis and again after global routing with a margin of 20 ps
(`HOLD_SLACK_MARGIN`). Detailed routing adds wire delay that is not repaired afterwards, so the
margin must cover it. In `cw_net` the clock delays of the final layout were shorter than the
estimates that the repair used, by more than the margin (see `cw_net`). Three units repair to
other margins.

| Unit | At clock tree synthesis (ps) | After global routing (ps) | Reason |
| --- | --- | --- | --- |
| `cw_db`, `cw_gtrk` | 40 | 40 | Release 1.0 ended at +4.2 and +2.7 ps at the fast corner with 20 ps |
| `cw_net` | 20 | 60 | Release 1.0 missed output hold by 20.3 ps with 20 ps, and 80 ps at clock tree synthesis stops the run |
| Every other unit | 20 | 20 | |

The margin after global routing is set by `syn/route_hold_margin.tcl`, which the flow runs before
global routing (`PRE_GLOBAL_ROUTE_TCL`) and which replaces `HOLD_SLACK_MARGIN` with
`CW_ROUTE_HOLD_MARGIN` where `config.mk` gives the unit one.

## Gate-level checks

`make gls` runs two checks on the synthesized netlist in `build/syn/`, so run `make synth` first.

| Target | Check |
| --- | --- |
| `make gls-reset` | Icarus runs the netlist with the ASAP7 cell models and the macro models in `models/`. Every flop starts unknown, reset is held for 16 cycles with all inputs idle, and every valid and ready of the five port groups and `m_net_credit_valid` must be known for 64 cycles afterwards. The same run without reset must report unknown outputs, which shows that the check can fail. |
| `make gls-test` | Yosys flattens the netlist with the cell functions from Liberty (`gls_flatten.tcl`), Verilator builds the two-node testbench around it once, and every test of `dv/tests/cases/gls.txt` runs on that build. The target fails if any test fails. |

The list holds `imm_put`, `send_basic`, `send_wrap`, `send_ring_states` and `send_slverr`, each at
seed 1, so the netlist carries immediate puts, sends in both directions, a receive ring through
several laps, full and disabled rings that refuse sends, and doorbells answered with SLVERR. Give
`GLS_TEST=<name>` (and `GLS_SEED`) to run one test instead, for example `make gls-test
GLS_TEST=send_basic`. The flattened netlist and the testbench build are file targets, so a second
run on the same netlist goes straight to the tests. Each test has its own log in `build/gls/logs`.

Note that the unit checkers are left out of `gls-test`, because they bind to unit modules that no
longer exist in a flat netlist. The flattened netlist gets the three top-level parameters back at
their synthesized values (`DB_ID_W` 8, `PARTNER_REQ_FLITS` 64, `PARTNER_RSP_FLITS` 16) so that the
testbench can instantiate it, and a testbench that sets other values will not match the netlist.

Both checks pass on the netlist of the full run above (472,597 cells, commit 06459a9), whose RTL
is that of this tree, with the list of `dv/tests/cases/gls.txt` of commit 6c3ab0a. `make
gls-reset` saw the 17 control outputs known for 64 cycles after reset and 960 unknown values
without reset. `make gls-test` passed all seven tests, in 17, 74, 49, 37, 36, 27 and 43 s in the
order of the table below, and each checked the counts of the table. `perf_origin_latency` gave the
per-packet latencies of the RTL testbench (4 and 10 cycles with a TLB hit, 4 and 8 bypassed). The
Verilator build of that netlist took 17 minutes on the loaded machine.

The release run of commit 7025c9c (469,333 cells) passed both checks with the first five tests,
in 16, 59, 54, 28 and 27 s.

The same checks passed on the netlist of commit b2ad744 (466,951 cells). The top level's ports are
those of release 1.0, so `gls_tb.v` checks the same 17 control outputs. The table gives the run of
commit 06459a9.

| Test | Cycles | Checked | Run time (s) |
| --- | --- | --- | --- |
| `imm_put` | 2,457 | 135 commands, 270 packets | 17 |
| `send_basic` | 9,557 | 77 sends, 77 records | 74 |
| `send_wrap` | 6,530 | 33 sends, 30 records | 49 |
| `send_ring_states` | 4,545 | 22 sends, 16 records | 37 |
| `send_slverr` | 4,179 | 18 sends, 18 records | 36 |
| `dr7_put_then_ntf_put` | 3,729 | 6 commands, 3 ring entries | 27 |
| `perf_origin_latency` | 5,469 | 17 commands, 17 ring entries, 46 packets | 43 |

Where fewer records than sends were checked, a full or disabled ring refused the rest. In the run of
commit b2ad744 flattening took 4.8 minutes, and in that of 06459a9 about 5. The Verilator front end
took about 10 minutes and holds about 10 GB until the C++
compile has finished, so do not run other large jobs beside it on a machine of 24 GB. The compile on 2 threads
took about 22 minutes on a loaded machine. Release 1.0 passed both checks as well, with `imm_put`
alone in `gls-test`.
