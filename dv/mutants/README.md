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

`make mutants` (`run.py`) lints each mutant copy and runs its test. A failing
test, the testbench's cycle watchdog included, kills the mutant. A build error
or a wall-clock time-out is not a kill. The run fails unless every mutant is
killed, except the rows named in MUTANT_KNOWN_SURVIVORS (mutants.mk), each of
which is a known issue until a new test kills it or eqy proves it equivalent.
