# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults drawn once by
`draw.sh` with `shuf` (fixed seed) across the units' RTL, half on control lines. Each
row gives the file and line, the old and new text, and the test expected to catch it.
`run.sh` applies each fault to a copy of the tree under `build/mutants/` and runs that
test; the product RTL is never changed. A kill is a failing test run, including an
assertion or the cycle watchdog. A build error or a wall-clock time-out is no kill.
A ninth column of `equivalent` marks a survivor that cannot change any output of its unit,
and it may go on to say how the proof is set up. `run.sh` then calls `equiv.sh ID`, which
proves the mutated unit equivalent to the original with eqy, and the row passes only if the
proof does. Any other text in the ninth column is the reason a surviving row is waived.

eqy matches the nets of the two designs by name and proves each partition with the sat
strategy at depth 10. `nomatch.txt` names, per row, the nets that differ between the designs
and must not be matched. When they include registers, the partition that holds them is
sequential. Where k-induction cannot close such a partition, because a stalled stage can
hold an unreachable value for any number of cycles, `pdr.txt` names it for abc pdr instead.
These are eqy's partition names, so a renamed net leaves the row unproved rather than
passing it.
