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

Each test named by the rows is first built and run without a fault under
`build/mutants/base/`, and it must pass there, or its rows fail with that result. A row
starts from a copy of this tree and its object folder with the file times kept. In these
builds `verilate.sh` stands in for Verilator. It sets the generated C++ aside, verilates
without file grouping and puts back every file that came out the same, so make recompiles
only the few files that the fault changed and reuses the Verilator runtime and the
precompiled headers. Such a build verilates on one thread for most of its time, so make
runs the rows one per core (`PARALLEL`), each with two compile jobs (`MUTANT_JOBS`). Tests with more rows start first, and a row
marked equivalent counts three times, because its proof runs in the row's own slot as soon
as the test has passed on it.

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
