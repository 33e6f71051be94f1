<!-- ========================================================================
     README.md
     Mutant table of deliberate test bugs
     ======================================================================== -->

# Mutants

Every row of mutants.tsv is a deliberate test bug: a one-line fault that is
applied to a copy of the tree under build/mutants/ and never to the product.
The columns are the row id, the unit, whether the line is control or data
logic, the file and line, the old text, the new text and the test that must
catch it.

`draw.py` drew the lines once with `shuf` over the RTL of the units, 15 control
and 15 data lines, and took each line's fault from its fixed operator list. The
table was committed before any run. A row leaves it only if it does not build
or its line is gone, and later draws only add rows.

When the scheduler, timing checker, admission arbiter, register file and port
were rewritten, eight rows (m01, m02, m09, m10, m15, m18, m23, m29) lost their
lines and left the table. A second draw then added m31 to m46, 8 control and 8
data lines over the units qos, scrub, ref, port, regs, sched, chan and rmw, with
the same operators. Rows in the native port's files name test-port-nat. The
second draw was run once before its rows were committed, against the rule
above, and its rows were not changed after that run.

m31 left the table when the admission choice of stk_qos was rebuilt around
its late count compares and its line was gone.

m04, m06 and m45 moved with the split of stk_sched into its own modules and
now name stk_sched_issue and stk_sched_select, with their old and new text
unchanged. At the same time m07, m13, m14, m17, m20, m22, m30, m33, m38 and m40
took the current line numbers of their unchanged text, which earlier edits of
their files had moved.

The spare-cycle refresh reformatted the two statements of stk_sched_row that
m30 and m39 change: the assignment of m30 gained alignment spaces, and the
term of m39 gained a closing parenthesis when a second term was added. Both
rows now hold the statement's present text with the same operator change
(`==` to `!=`) and its present line. m14, m36 and m42 took their new line
numbers with their text unchanged.

When stk_regs came to decode the error-log pulses in the APB setup phase,
the statement of m35 took the setup-phase write decode as its first term and
moved from line 136 to line 138 of stk_regs_err. The row holds the present
statement with the same operator change (`==` to `!=`).
When stk_power came to register the admission strobe, the idle-cycle statement
of m43 took the registered admission (`admit_q`) in place of `enq_valid_i`. The
row now holds the statement's present text with the same operator change
(`!=` to `==` on the self-refresh state) and its present line. m37 took its new
line number with its text unchanged.

When the row select came to take the bank of a registered ACT that readiness
refuses, stk_sched_row gained the refused-ACT mask ahead of the issue check.
m14, m36, m39 and m42 took their new line numbers with their text unchanged,
and no row's line changed.

A third draw added m47 to m54, 4 control and 4 data lines of the
refresh-management unit (rtl/rfm), with the same operators and its test
test-rfm, when that unit's own tests first ran.

`make mutants` (`run.py`) builds the models of each row's test in the mutant
copy (`make mutant-models-<test>`, from the list `TEST_MODELS_<test>` beside
each test) and then runs the test, which must build nothing more. `run.py
--rows m04 m06` runs the named rows only, and `--units` selects by unit. A failing
test, the testbench's cycle watchdog included, kills the mutant. A model that
does not build, a test that would build a model left out of its list, or a
wall-clock time-out is not a kill. The run fails unless every mutant is
killed, except the rows named in MUTANT_KNOWN_SURVIVORS (mutants.mk), each of
which is a known issue until a new test kills it or a proof shows it
equivalent, and the rows named in MUTANT_EQUIVALENT.

## Equivalence proofs

A row in MUTANT_EQUIVALENT has a hand-written proof in equiv/ that the mutated
RTL behaves exactly as the original. `make mutants-equiv` (`equiv.py`) copies
rtl/ twice into `$(BUILD)/mutants-equiv/<id>/`, once unchanged as `gold` and
once with the row applied as `gate`, copies the row's proof files beside them
and runs the proof there. A `<id>.eqy` file is run by eqy and a `<id>.sby` file
by SymbiYosys. The row counts as proved only when the tool ends with PASS.
FAIL, UNKNOWN, a time-out, a tool error, a missing proof file or a line that is
gone fail the target. `make mutants` runs `mutants-equiv` and the rows
(`make mutants-rows`), in parallel under `make -j`, and still runs the test of
every proved row. A test that fails on a proved row fails the run,
because the test and the proof then disagree.

The proofs are listed below.

| Row | Files | Method | Extent |
|---|---|---|---|
| m03 | m03.eqy | eqy on stk_amap, registers matched by name, one partition per matched net, abc pdr on each partition | Unbounded, at the stk_axi configuration |
| m44 | m44.eqy | eqy on stk_port_wmerge, as for m03 | Unbounded, at the default parameters |
| m37 | m37.sby, m37_miter.sv | Miter of both copies of stk_power on shared inputs, reset forced low in the first cycle, outputs asserted equal in every cycle, abc pdr | Unbounded, from reset |

m03 and m44 move a loop bound one past the end of an array. The extra pass
writes outside the array, which has no effect, so both netlists are the same.
m37 changes the reset value of `by_request_q`. The flag is read only in the
entry and self-refresh states, and every path to them passes through the
active state, where the flag is written. The miter's registers start from
arbitrary values, and the forced reset puts both copies in their reset state.

`make mutants-equiv` takes about five minutes on this machine, most of it in
the stk_amap proof.
