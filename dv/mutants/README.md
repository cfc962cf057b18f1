# Mutant table

Each row of `table.tsv` is a deliberate one-line fault in a copy of the RTL. `make mutants` copies
the tree once per row to `build/mutants/<id>/`, replaces the old text with the new text on the given
line and runs the test of the row against that copy. The committed tree is never changed.

## Running

```
make mutants
make mutants MUTANTS_IDS="6 9"
MUTANTS_JOBS=2 make mutants
```

The runner first copies the unmutated tree to `build/mutants/baseline/`, lints it and runs there
every test that the rows will run. If any of them fails there, the run stops, because its rows would
be killed by the failure and not by the fault. The rows then run `MUTANTS_JOBS` at a time (one per
core by default), each building only the testbench its test needs. The rows with two-node tests
start first, longest test first, then the unit rows and last the proofs, so that both cores stay
busy to the end.

The baseline and every copy use the coverage builds of `make test` (`make cov-tb-build` and the
like, in `build/cov/`), and all of them share the compiler cache of `make test` (`CCACHE_DIR`,
`build/ccache` by default). The baseline takes the testbenches of `make test` along and builds one
only if a source changed after it was built. A copy recompiles only the files that its fault
changed and takes the rest from the cache, because the testbench compiles each generated file on
its own. A fault that changes a generated header, such as the class of the design's root,
recompiles every file, because the precompiled header of the testbench includes them all. A fault
that does not build stops the build of its row's testbench, so only the proof rows are linted on
their own. The coverage counters add no state that the design reads, so a row sees the same test
as `make test` runs.

A two-node test runs with `+ERROR_LIMIT=1` and stops at its first error, which already decides the
row (the testbench otherwise stops at 20 errors, and its error counts never fall). A test is
stopped after five times its unmutated run time, and at least 300 s, unless you set
`MUTANTS_TIMEOUT` in seconds. The floor leaves a hung two-node run the time to reach its own
200,000-cycle traffic timeout on a loaded 2-core machine, so the hang is reported by the testbench.

You get one line per mutant as it finishes, the summary `N killed, N survived, N not counted` and the
results in `build/mutants/results.tsv`. The target fails if a row survives without an equivalence
proof, an added test that kills it or a waiver, if a proof does not pass, if a row was not run, and
if a row ends any other way (a wall-clock time-out, a build error or a line that is gone), because
none of these is a kill. A row that no longer builds or whose line is gone must leave the table.

## Columns

| Column | Contents |
| --- | --- |
| `id` | Row number, never reused |
| `file`, `line` | RTL file and line of the fault |
| `old text`, `new text` | Text replaced on that line and its replacement |
| `test` | `unit-test` for the requester unit testbench, `tlb-test` for the translation unit testbench, `ntf-test` for the notification engine unit testbench, or `tb:<name>:<seed>` for one two-node test |
| `result` | Outcome of the last full run |
| `survivor` | How a row that survived its own test is settled, empty for the others |

The first six columns are fixed when the row is drawn, except that `line` follows the line when
the file is edited around it. The old text and new text of such a row are not changed. A row
leaves the table only if it does not build or its line is gone, and later draws only add rows
(`make mutants-draw`). The draw gives rows of the requester `unit-test`, rows of the translation
unit `tlb-test` and rows of the notification engine `ntf-test`. Rows of the other units get the
two-node test in `MUTANTS_TB_TEST`, for example:

```
make mutants-draw MUTANTS_COUNT=4 MUTANTS_UNITS=ntf
MUTANTS_TB_TEST=tb:random_mixed_errors:1 make mutants-draw MUTANTS_COUNT=2 MUTANTS_UNITS="rsp reg"
```

Half of the drawn lines come from control logic, rounded up, unless `MUTANTS_CONTROL` gives their
number, and `MUTANTS_SEED` (30 by default) seeds the draw. `MUTANTS_BASE` names a commit, and the
draw then takes only lines added or changed since that commit (the new side of each hunk of
`git diff -U0`). `MUTANTS_EXCLUDE` lists files of the units to leave out, for example:

```
MUTANTS_BASE=f04fe51 MUTANTS_EXCLUDE=rtl/ntf/cw_ntf_pipe.v MUTANTS_TB_TEST=tb:send_basic:1 \
    make mutants-draw MUTANTS_COUNT=7 MUTANTS_UNITS="db cmdq req gtrk cmp net ntf"
```

A two-node test passes only if the testbench exits with 0, prints `PASS <name>` and prints no line
starting with `FAIL`. A unit test passes only if every case passes.

## Survivors

A row that survives its test is settled in the `survivor` column in one of three ways:

| Entry | Meaning |
| --- | --- |
| `eqy dv/mutants/eqy/<id>.eqy` | The mutant is equivalent. The runner runs this proof instead of the test. |
| `test <test>` | A further test kills the mutant. The runner runs it after the row's own test. |
| `waived: <reason>` | Neither a proof nor a test is possible. At most two rows may be waived. |

The proof scripts are run from the mutant copy. They read the mutated file from its own path and the
unmutated file from `gold/`, where the runner places it, and compare the unit module. Unchanged
submodules are read in full, derived at the parameters of their instances by `hierarchy -top` and
then emptied into black boxes by `blackbox A:top %n`. Do not read a box with `-lib`, because such a
box keeps the port widths of its default parameters, and only the low bits of a wider instance port
would be compared. The unit itself is elaborated at its default parameters, which are the ones
`cw_rma` gives it.

The runner proves a script with `scripts/mutant_equiv.sh`, which reads only the `[gold]` and
`[gate]` sections and the `gold-nomatch` names of the script. It builds both sides in Yosys and
checks with `scripts/box_widths.py` that every port of every black box has the width of the signal
its instance connects, so a box at other widths fails the row. It turns every black box into ports
(its outputs become inputs shared by both sides and its inputs are compared), unmaps enables and
resets into logic and then cuts every register the same way. The two sides are joined into a miter,
which is written as AIGER and proved by `dprove` of ABC. With no register left the proof is a
combinational check of every output and every register input, from any state the two sides share. A
register named in `gold-nomatch` is not cut and stays on both sides, starting from zero, and
`dprove` searches for an inductive invariant over those registers. A proof passes only on
`UNSATISFIABLE` or `Networks are equivalent`, and an undecided or broken proof fails the row. The
work files are placed in `build/mutants/<id>/equiv/`.

In `make mutants MUTANTS_IDS="11 13 16 21 36 37"` with `MUTANTS_JOBS=2` on a loaded machine, rows
11, 13, 16, 21, 36 and 37 took 22, 17, 17, 24, 37 and 35 s, the copy of the tree included. eqy took
1,096, 956 and 681 s for rows 21, 36 and 37 in an earlier 2-core `make mutants`, on the earlier
scripts that read their boxes with `-lib`, most of it spent starting one SymbiYosys run per
partition (1,164 partitions for row 21).

`MUTANTS_PROVER=eqy` runs the scripts through eqy instead, but the installed eqy cannot run the
current scripts. It reads its id files back with shell quoting, which drops the backslash from the
name of a derived box (`$paramod$<hash>\cw_fifo`), and it stops while partitioning with `No matched
IDs for module`, so the rows fail. The `[match]`, `[partition]` and `[strategy]` sections are read
by eqy only. Use the `sby` strategy there. The `sat` strategy of the installed eqy passes designs
whose registers differ (a register loading `d` against one loading `!d`), so it proves nothing about
sequential logic. Set `TMPDIR=/tmp` if you run a proof by hand.

A fault that only changes a reset value cannot be settled with every register cut, even when the
value is never seen. Such a row is either waived with its reason, or proved as rows 11 and 21 are,
with the register and every state register that decides when it is read named in `gold-nomatch`
(row 21 lists `plan_state_reg`, `plan_valid_reg` and `plan_last_reg`, row 11 `state_reg` and
`abandon_reg`), so they stay sequential on both sides. For eqy, a net must also be left unmatched under each of its names (row 21 lists `take`,
`plan_take` and `op_header`), because a matched one is a free input. The miter ignores names that
are not registers.

`make mutants-control` checks that the proofs can fail. It applies the fault of a killed row to a
copy and runs a proof script of the same module on it: row 23 (the reset value of
`plan_valid_reg`) with the script of row 21, row 35 (the inverted reset of `cw_ntf_pipe`) with
the script of row 36, and row 6 (the inverted reset of `abandon_reg`) with the script of row 11.
The target passes only if ABC finds a counterexample for each, so a miter that fails to build does
not count. It takes about a minute and is not part of `make ci`. With the `gold-nomatch` lines removed from the script of row 21,
the proof of row 21 itself fails as well, because the cut register then shows its changed reset
value.

## Quick tests

`quick.tsv` names, for some rows, a test that was measured to kill the row sooner than its own test:
one case of a unit testbench (`unit-test:<case>:<seed>`, and the same for `tlb-test` and
`ntf-test`) in place of all its cases, or a shorter two-node test. It must be a test that
`make test` runs. The runner runs it first, and a kill there settles the row. If the row survives
it, the runner checks the row's own test on the unmutated tree and runs it, then the added test of
the survivor column, as it does for a row without a quick test, and the result line names the quick
test that missed. The file leaves the table's columns as they were drawn. Set `MUTANTS_QUICK_OFF=1`
to run every row with its own test.

You measure candidates with `bash scripts/run_mutants.sh --measure <id> <test>...`, which builds the
mutant once and prints, for each test in turn, whether it kills the mutant and how long it ran.

## Outcomes

| Result | Counted as |
| --- | --- |
| `killed` | Killed. A failed check, an assertion or the cycle watchdog of the testbench. |
| `survived` | Survived. The test passed on the mutant. |
| `equivalent` | Survived, with a passing proof |
| `proof failed` | Not counted, and the target fails |
| `build error`, `line gone` | Not counted. The row must leave the table. |
| `wall-clock time-out` | Not counted |
| `build killed` | Not counted. A tool of the build was killed from outside, for example when the machine ran out of memory, so the row must be run again. |
| `baseline failure` | Not counted. The row's own test or added test, run after its quick test missed, fails on the unmutated tree. |

## Rows removed

| id | Reason |
| --- | --- |
| 17 | The fault turns the loop over write clients in `cw_axm_wr.v` into a loop without end. Verilator builds it, but Yosys cannot elaborate it (`make elab` fails), so the mutated design does not build and the row leaves the table. |
| 24, 26 | The faults turn the loops over landing slots in `cw_rsp_get.v` and over hazard entries in `cw_rsp_amo.v` into loops without end. Verilator builds them and the simulation hangs at one time step, and Yosys stops with its unroll limit exhausted (`make elab` fails), so the mutated designs do not build and the rows leave the table. The draw no longer offers loop headers. |
| 2, 7, 14, 15 | Their lines are gone: `cw_reg_err.v`, `cw_reg.v` and `cw_req_seq.v` were changed for the tracker's errors, tags, and get and atomic requests. Four rows were drawn over the requester and the register file in their place (rows 30 to 33). |
| 25, 31 | Their lines are gone. The length check of row 25 moved from `cw_rsp.v` to `cw_rsp_in.v` and was rewritten to also refuse a management request of the wrong shape. The write condition of row 31 in `cw_reg_axil.v` became `wr_answer`, because an access is now held until the register file answers it. Two rows were drawn over the responder and the register file in their place (rows 38 and 39, both in the responder), together with four rows over the notification engine (rows 34 to 37). |
| 1, 10, 18, 33 | Their lines are gone. Literal widths and lengths in `cw_cmp_write.v` (rows 1 and 18), `cw_cmp_parse.v` (row 10) and `cw_req_rd.v` (row 33) were replaced by named constants, so the old text of each fault no longer exists. Four rows were drawn in their place over the completer, the requester and the common library (rows 40 to 43), all outside control logic, so that the table keeps 16 control rows and 14 others. |
| 45, 51 | Their lines are gone. The completer's retire (row 45, `cw_cmp_slot.v`) now retires up to two slots a cycle and keeps each retired slot in a lane of its own, so the single retired-record flag `ret_rec_reg` is gone. The receive unit (row 51, `cw_rcv.v`) counts record B reports in a table of their own instead of queueing them for its ring pipeline, so the slot ready no longer waits for a report's turn. Two rows were drawn over the lines added or changed by those mends since commit 1ac5b02 (`MUTANTS_BASE=1ac5b02`, `MUTANTS_SEED=32`, one row each for `rcv` and `cmp`), rows 56 and 57, both in control logic, so the table keeps 23 control rows of 42. |

The line numbers of rows 1, 3, 6, 10 to 13, 18, 21 to 23, 27 to 30, 32 and 33 were updated when
the table was realigned, because their files were edited around them. Their old text and new text
are unchanged.

The line numbers of rows 22, 28, 29, 34 to 37 and 39 were updated again when the get tracker, the
notification engine and the responder's hazard gate were changed, with their old and new text
unchanged. No row lost its line. The proofs of rows 36 and 37 pass on the changed notification
pipeline.

The get tracker and the requester were given size defines for reduced layouts. The lines of rows 29 and 32 are still there but were renamed (`clm_tag` became `clm_index`,
and the constant `5'd0` became `{SLOT_W{1'b0}}`), so their old and new text were rewritten to the
new names with the same fault (`==` to `!=`, and a reset pointer of 0 to 1).

The shared output, slot flag and RAM FIFO modules moved the lines of rows 4, 5 and 32 into the common library (`cw_ram_fifo.v`, `cw_flit_out.v` and `cw_slot_flags.v`), where the same text now serves every unit that instantiates the module. The naming pass moved rows 6, 11, 12, 20, 28 and 29, and renamed `cur_widx` in the old and new text of row 37 to `cur_write_index`. Their faults are unchanged.

The mends of the completer's write engines, its retire and the receive unit moved the lines of rows
6, 11, 40, 42, 43, 53, 54 and 55 with their text unchanged. The proof of row 11 still passes on
the changed write engine, whose abandon flag is now read only in the data state.

The draw of rows 40 to 43 set `MUTANTS_CONTROL=0` and `MUTANTS_SEED=31`, because the 26 rows left held 16 control rows.

The common state table took the ring RAM, the vector of written contexts, the execute and
write-back valid flags and the forwarding out of `cw_ntf_pipe.v` and left the lines of rows 35, 36
and 37 in the file, so they moved to lines 391, 242 and 243 with their text unchanged. The reset of
row 35 now clears the register answer and drop flags of the write-back stage, because the stage's
valid flag is reset inside `cw_state_table`. The proofs of rows 36 and 37 read
`rtl/common/cw_state_table.v` and box the table (`u_table`) in place of its RAM. After the move,
`make mutants MUTANTS_IDS="35 36 37" MUTANTS_JOBS=2` killed row 35 with `ntf-test` and proved rows
36 and 37 equivalent, with every box port at the width of its instance, and `make mutants-control
MUTANTS_CONTROLS="35:dv/mutants/eqy/36.eqy"` refuted the fault of row 35 with the script of row 36.
At the move no row lay in `cw_rcv.v` or `cw_reg.v`.

## Rows on send and receive

The send and receive engine added 1,578 lines to `rtl/` after release 1.0 (commit f04fe51, counted
with `git diff --numstat f04fe51 -- rtl/`), and 1,739 once the common state table was moved out of
`cw_rcv.v`, `cw_ntf_pipe.v` and `cw_reg.v`. Twelve rows were drawn over the lines it added or
changed, about one for every 145 lines, with `MUTANTS_BASE=f04fe51` and seed 30.

Rows 44 to 50 were drawn with the command given above, over the requester, the completer, the
doorbell unit, the command queue, the get tracker, the network and the notification engine less
`cw_ntf_pipe.v` (817 changed lines, 129 of them candidates). Rows 51 to 55 were drawn after the
state table moved, over the receive unit, the register file, `cw_ntf_pipe.v` and the common
library (773 changed lines, 93 candidates):

```
MUTANTS_BASE=f04fe51 \
    MUTANTS_EXCLUDE="rtl/ntf/cw_ntf_arb.v rtl/ntf/cw_ntf_scan.v rtl/ntf/cw_ntf_out.v rtl/ntf/cw_ntf.v" \
    MUTANTS_TB_TEST=tb:send_ring_states:1 make mutants-draw MUTANTS_COUNT=5 MUTANTS_UNITS="rcv reg ntf common"
```

The two-node rows of the first draw run `send_basic` seed 1, whose line coverage on the unmutated
tree reaches every one of their lines. Those of the second draw run `send_ring_states` seed 1,
which also fills, disables and reads back the receive rings. The requester rows run `unit-test`,
whose five send cases drive the requester with sends. The random draw put no row in `cw_db`, `cw_cmdq`,
the get tracker, the network or `cw_reg`.

| Row | Line | Result |
| --- | --- | --- |
| 44 | `cw_req_dec.v` reset of the open send flag inverted | Killed by `unit-test` (`send_alone`) |
| 45 | `cw_cmp_slot.v` receive record select inverted | Killed by `send_basic` (record field assertion) |
| 46 | `cw_cmp_recv.v` reset of the open answer count inverted | Killed by `send_basic` (open answer assertion) |
| 47 | `cw_cmp_parse.v` management check of a send inverted | Killed by `send_basic` (send NACKed `UNSUPPORTED`) |
| 48 | `cw_req_dec.v` pacing condition, `||` to `&&` | Killed by `unit-test` |
| 49 | `cw_req_dec.v` open send flag, `&&` to `||` | Killed by `unit-test` (`send_teardown`) |
| 50 | `cw_cmp_parse.v` length check of puts, `||` to `&&` | Survives `send_basic`, killed by the added test `send_short_put` (`cw_cmp_chk` data assertion) |
| 51 | `cw_rcv.v` slot request ready, `&&` to `||` | Killed by `send_ring_states` (`cw_rcv_chk`) |
| 52 | `cw_state_table.v` forwarding select swapped | Killed by `send_ring_states` (`cw_state_table_chk`) |
| 53 | `cw_rcv.v` full ring refusal inverted | Killed by `send_ring_states` (`cw_rcv_chk`) |
| 54 | `cw_rcv.v` read index taken one bit up | Killed by `send_ring_states` (`cw_rcv_chk`) |
| 55 | `cw_rcv.v` reset value of the register answer flag | Killed by `send_ring_states` (`cw_rcv_prop_chk`) |

Row 50 drops puts and immediate puts from the early-tail check, which only a malformed packet
reaches, so no send test can kill it. `send_short_put` places puts whose tail comes early on node
1's ingress between sends and expects one `READ` NACK for each and nothing written, as for a cut
packet. A put whose tail comes with the header flit is ended by the write engine even without the
check, so the test also cuts two puts after one and three payload flits, before their first chunk
is complete. On those the mutant starts a chunk and fails `cw_cmp_chk`. The completer does not count
these packets in `CNT_ABORT_RX`, and the specification does not say whether a packet that ends
early is one received cut.

In the CI run on commit be53fa9, `make mutants` killed rows 44 to 49 and 51 to 55, and row 50
survived the earlier form of `send_short_put`, which cut its puts only on the header flit. The
present test was then built into a copy of the tree with row 50's fault, outside the runner, and
stopped on the `cw_cmp_chk` assertion, and it passes on the unmutated tree. `make mutants
MUTANTS_IDS=50` on commit 2fbea65 then killed the row through the runner, in 86 s. In the CI run
on commit e3e9531, `make mutants` killed rows 44, 46 to 50 and 52 to 57 (rows 45 and 51 have left
the table), with row 50 killed by `send_short_put`, and the CI run on commit dada57c killed the
same rows.

Row 46 took 1,494 s of the run on e3e9531 and 1,633 s of the run on dada57c. Its fault lets
Verilator drop the count register, so the class of `cw_rma` changes, and with it the precompiled
header, and every generated file was compiled again. Rows whose fault leaves the headers alone
compile only their own few files.


## Box widths

The proof scripts used to read their submodules with `read_verilog -lib`, at the widths of the
default parameters. The table lists the box ports whose instance has another width. Where the
instance port was wider, only its low bits were compared, and the high bits of a box output were
tied to zero on both sides. The arbiter of row 16 and the flit output of row 21 had the widths of
their instances.

| Row | Unit | Box | Port | Default width | Instance width |
| --- | --- | --- | --- | --- | --- |
| 11 | `cw_cmp_write` | `u_w_skid` (`cw_skid`) | `s_data`, `m_data` | 8 | 289 |
| 13 | `cw_db` | `u_aw_fifo` (`cw_fifo`) | `s_data`, `m_data` | 8 | 54 |
| 13 | `cw_db` | `u_b_fifo` (`cw_fifo`) | `s_data`, `m_data` | 8 | 10 |
| 13 | `cw_db` | `u_b_fifo` (`cw_fifo`) | `count` | 3 | 5 |
| 16 | `cw_axm_wr` | `u_aw_skid` (`cw_skid`) | `s_data`, `m_data` | 8 | 63 |
| 16 | `cw_axm_wr` | `u_w_skid` (`cw_skid`) | `s_data`, `m_data` | 8 | 289 |
| 16 | `cw_axm_wr` | `u_order` (`cw_fifo`) | `s_data`, `m_data` | 8 | 3 |
| 21 | `cw_rsp_get_out` | `u_rec_fifo` (`cw_fifo`) | `s_data`, `m_data` | 8 | 139 |
| 36, 37 | `cw_ntf_pipe` | `u_state` (`cw_ram_1r1w`) | `wr_addr`, `rd_addr` | 6 | 8 |
| 36, 37 | `cw_ntf_pipe` | `u_state` (`cw_ram_1r1w`) | `wr_data`, `rd_data` | 32 | 179 |

All six rows pass again with every box at the widths of its instance. For rows 13, 16, 36 and 37
the elaborated gold and gate netlists are the same, so their miters hold no logic and the widths
could not change the verdict. Rows 11 and 21 keep registers sequential and are now proved on the
full ports.

Faults that flip a single high bit of a wide box input were applied by hand to copies of the tree
and proved with the script of each row: the top bit of `u_w_skid.s_data` (row 11), of
`u_aw_fifo.s_data` (row 13) and of `u_rec_fifo.s_data` (row 21), bit 286 of `u_w_skid.s_data` (row
16) and bit 7 of `u_state.rd_addr` (rows 36 and 37). The scripts with `-lib` boxes called every one
of them equivalent, and the current scripts refute every one.

The two-node testbench builds `cw_rma` with `DB_ID_W=10` (mk/test.mk), while `cw_rma` and the
proof of row 13 use 8. Run by hand with `hierarchy -top cw_db -chparam DB_ID_W 10`, the proof of
row 13 passes at that width as well.
