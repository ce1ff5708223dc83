# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults drawn once by
`draw.sh` with `shuf` (fixed seed) across the units' RTL, half on control lines. Each
row gives the file and line, the old and new text, and the test expected to catch it.
`run.sh` applies each fault to a copy of the tree under `build/mutants/` and runs that
test; the product RTL is never changed. A kill is a failing test run, including an
assertion or the cycle watchdog. A build error or a wall-clock time-out is no kill.
A ninth column of `equivalent` marks a survivor that cannot change any output of its unit,
and it may go on to say how the proof is set up. `run.sh` then calls `equiv.sh ID`, which
proves the mutated unit equivalent to the original with eqy or sby, and the row passes only if the
proof does. Any other text in the ninth column is the reason a surviving row is waived.

Each row starts from the build of its test that `make test` made and from that test's run
there, which must have passed, or the row fails with that result. The row copies the tree and
the build with the file times kept under `build/mutants/`, applies its fault and builds again
with `verilate.sh` in place of Verilator. It sets the generated C++ aside, verilates and puts
back every file that came out the same. The unit builds do not group their generated files,
so make recompiles only the few files that the fault changed and reuses the Verilator runtime
and the precompiled headers. Such a build verilates on one thread for most of its time, and
the rows and their compile jobs share the job server of the calling make (`make -j`), or
`PARALLEL` jobs when it has none. Tests with more rows start first, and a row marked
equivalent counts three times, because its proof runs in the row's own slot as soon as the
test has passed on it.

eqy matches the nets of the two designs by name and proves each partition with the sat
strategy at depth 10. `nomatch.txt` names, per row, the nets that differ between the designs
and must not be matched. When they include registers, the partition that holds them is
sequential. Where k-induction cannot close such a partition, because a stalled stage can
hold an unreachable value for any number of cycles, `pdr.txt` names it for abc pdr instead.
These are eqy's partition names, so a renamed net leaves the row unproved rather than
passing it.

A row listed in `sby.txt` is proved with sby instead. Both designs are flattened under the top
that the list names, either a harness here that adds the unit's input rules (`keygen_legal.sv`)
or an RTL module below the unit, and joined by `equiv_make`, so both read the gold value of
each net matched by name. `equiv_simple` proves most matches, `equiv_assert.v` turns the rest
into assertions, and abc pdr proves them without a bound. `nomatch.txt` applies to these rows
too.
