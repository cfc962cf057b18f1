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

The runner first copies and lints the unmutated tree in `build/mutants/baseline/` and runs every test
the rows name. If any of them fails there, the run stops, because its rows would be killed by the
failure and not by the fault. The rows then run `MUTANTS_JOBS` at a time (one per core by default),
each building only the testbench its test needs. The rows with two-node tests start first, longest
test first, then the unit rows and last the proofs, so that both cores stay busy to the end.

The baseline and every copy use the coverage builds of `make test` (`make cov-tb-build` and the
like, in `build/cov/`), and all of them share the ccache in `build/ccache`. After `make test`, as in
`make ci`, the baseline compiles nothing, and a copy recompiles only the few files its fault
changed, because the testbench compiles each generated file on its own. The coverage counters add
no state that the design reads, so a row sees the same test as `make test` runs. A test is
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
number, and `MUTANTS_SEED` (30 by default) seeds the draw.

A two-node test passes only if the testbench exits with 0, prints `PASS <name>` and prints no line
starting with `FAIL`. A unit test passes only if every case passes.

## Survivors

A row that survives its test is settled in the `survivor` column in one of three ways:

| Entry | Meaning |
| --- | --- |
| `eqy dv/mutants/eqy/<id>.eqy` | The mutant is equivalent. The runner runs this proof instead of the test. |
| `test <test>` | A further test kills the mutant. The runner runs it after the row's own test. |
| `waived: <reason>` | Neither a proof nor a test is possible. At most two rows may be waived. |

The proof scripts are run from the mutant copy. They read the mutated file from its own path and
the unmutated file from `gold/`, where the runner places it, and compare the unit module. Unchanged
submodules are read with `-lib` as black boxes.

The runner proves a script with `scripts/mutant_equiv.sh`, which reads only the `[gold]` and
`[gate]` sections and the `gold-nomatch` names of the script. It builds both sides in Yosys, turns
every black box into ports (its outputs become inputs shared by both sides and its inputs are
compared), unmaps enables and resets into logic and then cuts every register the same way. The
two sides are joined into a miter, which is written as AIGER and proved by `dprove` of ABC. With
no register left the proof is a combinational check of every output and every register input,
from any state the two sides share. A register named in `gold-nomatch` is not cut and stays on
both sides, starting from zero, and `dprove` searches for an inductive invariant over those
registers. A proof passes only on `UNSATISFIABLE` or `Networks are equivalent`, and an undecided or
broken proof fails the row. The work files are placed in `build/mutants/<id>/equiv/`.

In a 2-core `make mutants` on a loaded machine the proofs of rows 21, 36 and 37 took 29, 26 and
26 s. eqy took 1,096, 956 and 681 s on the same scripts in an earlier 2-core `make mutants`, most of it
spent starting one SymbiYosys run per partition (1,164 partitions for row 21). Set
`MUTANTS_PROVER=eqy` to run the scripts through eqy instead. The `[match]`, `[partition]` and
`[strategy]` sections are read by eqy only. Use the `sby` strategy there. The `sat` strategy of the
installed eqy passes designs whose registers differ (a register loading `d` against one loading
`!d`), so it proves nothing about sequential logic. Set `TMPDIR=/tmp` if you run a proof by hand.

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

## Outcomes

| Result | Counted as |
| --- | --- |
| `killed` | Killed. A failed check, an assertion or the cycle watchdog of the testbench. |
| `survived` | Survived. The test passed on the mutant. |
| `equivalent` | Survived, with a passing proof |
| `proof failed` | Not counted, and the target fails |
| `build error`, `line gone` | Not counted. The row must leave the table. |
| `wall-clock time-out` | Not counted |

## Rows removed

| id | Reason |
| --- | --- |
| 17 | The fault turns the loop over write clients in `cw_axm_wr.v` into a loop without end. Verilator builds it, but Yosys cannot elaborate it (`make elab` fails), so the mutated design does not build and the row leaves the table. |
| 24, 26 | The faults turn the loops over landing slots in `cw_rsp_get.v` and over hazard entries in `cw_rsp_amo.v` into loops without end. Verilator builds them and the simulation hangs at one time step, and Yosys stops with its unroll limit exhausted (`make elab` fails), so the mutated designs do not build and the rows leave the table. The draw no longer offers loop headers. |
| 2, 7, 14, 15 | Their lines are gone: `cw_reg_err.v`, `cw_reg.v` and `cw_req_seq.v` were changed for the tracker's errors, tags, and get and atomic requests. Four rows were drawn over the requester and the register file in their place (rows 30 to 33). |
| 25, 31 | Their lines are gone. The length check of row 25 moved from `cw_rsp.v` to `cw_rsp_in.v` and was rewritten to also refuse a management request of the wrong shape. The write condition of row 31 in `cw_reg_axil.v` became `wr_answer`, because an access is now held until the register file answers it. Two rows were drawn over the responder and the register file in their place (rows 38 and 39, both in the responder), together with four rows over the notification engine (rows 34 to 37). |
| 1, 10, 18, 33 | Their lines are gone. Literal widths and lengths in `cw_cmp_write.v` (rows 1 and 18), `cw_cmp_parse.v` (row 10) and `cw_req_rd.v` (row 33) were replaced by named constants, so the old text of each fault no longer exists. Four rows were drawn in their place over the completer, the requester and the common library (rows 40 to 43), all outside control logic, so that the table keeps 16 control rows and 14 others. |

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

The draw of rows 40 to 43 set `MUTANTS_CONTROL=0` and `MUTANTS_SEED=31`, because the 26 rows left held 16 control rows.

The proof scripts read a parameterized submodule with `read_verilog -lib`, which gives the black box the widths of its default parameters. Where a box port is wider in the instance, only its low bits are compared, so the proofs of rows 11, 13, 16, 21, 36 and 37 may leave the high bits of such ports unchecked. This was found for the record FIFO of row 21 and has not been checked for the other rows.
