# Atherstone-RSU

Atherstone-RSU is a ray stream reorderer for the ray-tracing block of a mobile GPU's
shader cluster. It sits between the shaders and the traversal unit, takes one ray per
cycle, keeps the 282-bit payloads in 2,048 SRAM slots and sorts batches of up to 1,024
rays by context, direction octant and the Morton code of their origins. Rays leave in
packets of up to 16 that share a context, an octant and a neighbourhood, so the
traversal unit's BVH fetches stay coherent. A context can be saved to memory and
restored later, under the same or another context number, through a 128-bit AXI4
master. On the way back, a hit return path regroups the traversal unit's hit results
into packets of up to 16 that share a context and a shader ID. A context can also sort
by direction first, for glossy reflection rays that leave one small patch in a spread of
directions.

This is release 1.2, which adds direction-bin keys to release 1.1 and its hit return
path. The ID register reads 0x4154_0102, the block code "AT" followed by major version 1
and minor version 2.

```
 rays (AXI4-Stream) ──► ath_ingest ──payload──► ath_store (4 banks) ◄──read── ath_dispatch ──► packets (AXI4-Stream)
                          │  slot, fields                                   ▲    │
                          ▼                                                 │    └─► slots freed
                       ath_keygen ──► ath_batch ──► ath_rungen ──► ath_runmem bank 0 (runs of 16)
                       (5 stages)      │  bypass FIFO (32)            │ read scheduler, 8 leaf buffers
                                       │                              ▼
                                       │                          ath_merge (7 cells, 8-way)
                                       │                              │ pass 1 ─► bank 1 (runs of 128)
                                       └──────────────────────────────┴ pass 2 ─► ath_dispatch
 APB4 ──► ath_regs ──► ath_ctx (context states, close markers)
                          ├─ ath_ctx_save: diverted rays ──► 48-byte records ──► AXI4 AW, W, B
                          └─ ath_ctx_restore: AXI4 AR, R ──► records ──► ath_ingest restore port

 hits (AXI4-Stream) ──► ath_hit_gather ──record, link──► ath_hit_store (256 entries, 1R1W)
                          │ 32 bins in key order              ▲ list walk, one read per cycle
                          └──── bin table at hand-over ──► ath_hit_drain ──► hit packets (AXI4-Stream)
                                                              └─► entries freed
```

## Features

- AXI4-Stream ray input and packet output at one ray per cycle, 256-bit TDATA and
  26-bit TUSER.
- Exact float-to-cell quantization with a per-context exponent and base, no
  multiplier, NaN and infinity handling, 35-bit keys.
- Direction-bin keys per context (CTX_KEY): the dominant axis of the direction and two
  bins of 1 to 5 bits from the other axes, exact for every float with no multiplier or
  divider, above the top bits of the origin's Morton code. Both key modes take the same
  five cycles, and contexts of both modes share a batch.
- Two-pass merge sort of key and slot pairs: four streaming merge stages make runs
  of 16, one 8-way look-ahead merge tree makes runs of 128 and then the batch.
- Batches close on a fill threshold, a close marker (flush, abort or save), a timeout,
  store pressure or a standing abort or save.
- Per-context quotas (reserved minimum and maximum), bypass FIFO for coherent rays,
  Morton-prefix packet breaks.
- Context save and restore: a save diverts the context's rays into 48-byte records
  written in INCR bursts of up to 16 beats with four outstanding, and a restore reads
  them back into the input with a new context number. Write and read errors, engine
  refusals, aborts of a restore's target and 4 KB boundaries are handled as the
  specification states.
- Hit return path: 128-bit hits with a 42-bit TUSER gather in an open batch of up to 32
  bins keyed by context and shader ID, in a 256-entry store with one write per hit, and
  leave in key order and arrival order in packets of up to 16. Batches are handed over
  on a fill threshold, a hit-flush, a hit of an aborting or saving context, a full bin
  table, a full store or a timeout. An abort or save completes only once the context
  holds no hit, so no stale hit meets the context's next work.
- APB4 registers with one interrupt and event counters. The APB response comes from
  flip-flops with one wait state, and no input port reaches an output port
  combinationally. The C header is `sw/ath_rsu_regs.h`.

The specification is `doc/interface.rst`. Unit notes are in `doc/design/`, the review
table in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the proofs in
`doc/formal.rst`.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make test` | Every unit test and top-level test, ending in one `N passed, N failed` line |
| `make regress SEEDS="1 2 3"` | Every unit test and top-level test on each seed, one summary line per seed and a total, failing if a test fails that is not a listed known failure (outside CI) |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net, and no combinational path from an input port to an output port |
| `make mutants` | Deliberate one-line faults in copies of the RTL, each run against its test |
| `make coverage` | Line and branch coverage of the RTL over every test, with the cover points |
| `make formal` | SymbiYosys proofs of the merge cell, the merge tree, the free list and the hit gather |
| `make synth` | OpenROAD flow synthesis and floorplan on ASAP7, then the port path check and the storage report (needs `FLOW_HOME`, outside CI) |
| `make pnr` | Layout of each unit with the OpenROAD flow on ASAP7, then `make pnr-sta` and `make pnr-report` (needs `FLOW_HOME`, outside CI) |
| `make pnr-sta` | OpenSTA timing of the assembled block: the top-level glue and every unit's routed netlist with its parasitics, at WC and BC |
| `make pnr-report` | The layout table below from the flow's reports; `README=1` writes it into this file |
| `make gate-sim` | The top-level smoke test in Verilator on the synthesized netlist, flattened by Yosys into the Liberty functions of its cells, scoreboard on (`GATE_TEST` picks another test; needs `FLOW_HOME`, outside CI) |
| `make gate-reset` | Icarus simulation of the netlist on the ASAP7 cell models from X through reset: every control output low from the first edge with `i_rst_n` low through the first cycle after reset and known after that, `o_pkt_tlast` low whenever `o_pkt_tvalid` is, and the ID register read (needs `FLOW_HOME`, outside CI) |

The test command is `make test`. `.ci/run` installs what is missing and runs lint,
elab, formal, mutants, coverage and test. On this release, `.ci/run` on a clean clone with
an empty HOME took 40.8 minutes on 8 cores shared with two layout flows, of which
coverage took 12.9 minutes.
The top-level testbench runs every test in a fork of its own, which Verilator compiles
into a C++ function of its own, so the build splits into about 50 files that compile in
parallel, and it is built without Verilator's gate optimization (`-fno-gate`), which took
most of Verilator's own single-threaded time on it. On a shared 8-core machine under a
load of about 11, a clean top-level build takes 2 minutes 12 seconds with `JOBS=4` and
2 minutes 37 seconds with `JOBS=2`. Before, with all tests in one function of 205,000
lines, it took 16 minutes 26 seconds and 16 minutes 47 seconds, nearly all of it one
compiler process on that file.
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and Yices,
eqy and Python 3 with NumPy are needed.

## Measured results

All simulation figures are from seed 1 and are printed as `MEASURE` lines by the
named test.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 16,384 rays from random contexts, full input rate, threshold 1024, no output backpressure | at least 0.45 rays per cycle | 0.467 | `make test` (`top-test-throughput`) |
| The same with one bypass context, its rays coherent | | 0.535 | `make test` (`top-test-throughput_bypass`) |
| The same with timeout 1,000 | | 0.467 | `make test` (`top-test-throughput_timeout`) |
| The same with hit traffic at full rate on the hit ports | at least 0.45 rays per cycle | 0.468, with 0.969 hits per cycle beside it | `make test` (`top-test-throughput_hits`) |
| The same with every context in direction mode at b = 5, directions uniform over the sphere | at least 0.45 rays per cycle | 0.466 | `make test` (`top-test-throughput_direction`) |
| Largest cycles from a batch's close to its last dispatch, no backpressure | at most 3,500 | 2,264 (throughput), 2,268 (direction mode at b = 5), 2,493 (bypass), 2,262 (random traffic), 2,265 (with hit traffic) | `make test` |
| The same with a save running, write channel always ready | at most 3,500 | 2,981, against 2,271 for the same traffic without the save | `make test` (`top-test-save_dispatch_bound`) |
| Random traffic batches that met output backpressure (no bound applies) | | 3,411 | `make test` (`top-test-random_traffic`) |
| Glossy patch, 1,024 rays at b = 3 in one batch: rays, distinct direction bins and distinct surface points per packet | figures, not targets | origin mode 16.00, 10.92, 4.00; direction mode with PREFIX 0 16.00, 2.44, 14.20; direction mode with PREFIX 8 (2 + 2b) 8.33, 1.00, 7.57 | `make test` (`top-test-glossy`) |
| Key pipeline latency, both key modes | | 5 cycles (4 before direction keys) | `make test-ath_keygen` |
| Save and restore rate, memory at full rate | one ray every three cycles | save 1.000 W beats per cycle, restore 3.00 cycles per record | `make test` (`top-test-restore_rate`) |
| Hit throughput, 16,384 hits from random contexts, eight shader IDs per context, full input rate, HIT_THRESHOLD 96, no output backpressure | at least 0.9 hits per cycle | 0.969 | `make test` (`top-test-hit_throughput`) |
| The same with 16 shader IDs per context | | 0.876 | `make test` (`top-test-hit_throughput`) |
| Cycles from a hit batch's hand-over to its last hit out, no backpressure | at most the batch's hits plus 32 | at most the batch's hits plus 3 | `make test` (`top-test-hit_throughput`), `make test-ath_hit_drain` |
| Pass 1 and pass 2 of a 1,024-pair batch, random keys | about 1,024 plus a small latency | 1,079 and 1,088 cycles | `make test-ath_runmem` |
| Storage per slot | at most 360 bits | 383.9 bits, above the limit (see Known issues): 763,392 macro bits and 22,886 flip-flops, of which the ray path holds 357.8 bits per slot and the hit path 26.1 | `make synth` |
| Hit path storage | at most 56,000 bits | 53,491 bits: six 128 x 64 register-file tiles (49,152 bits), 3,962 flip-flops in the three hit units and 377 in the register file (HIT_THRESHOLD, HIT_TIMEOUT, the hit-flush flag and the eleven hit counters) | `make synth` |
| Input-to-output port paths | none | none | `make elab`, `make synth` |
| Clock at the ASAP7 slow corner | 384 MHz | 444.4 MHz after floorplan (ideal clock, wire-load models only), worst setup slack +353.9 ps, on the path from `i_apb_paddr` through the context register decode to CTX_QUOTA | `make synth` |
| Flip-flops added by direction-bin keys | at most 1,000 | 442: 426 in ath_keygen (964 against 538) and 16 for CTX_KEY in the register file | `make synth` |
| Routed units with every net routed, no DRC violation, no negative setup or hold slack at WC and BC | all thirteen | all thirteen routed with no DRC violation on the final RTL; twelve pass, ath_ingest misses its own output hold budget by 8.3 ps at BC (see Known issues) | `make pnr` |
| Assembled block from routed units, no negative setup or hold slack between units | none at WC or BC | setup +173.9 ps at WC and +1,003.1 ps at BC; hold +14.6 ps at WC, 11 endpoints at BC (worst -47.9 ps, see Known issues) | `make pnr-sta` |
| Netlist passes a top-level test | the smoke test | passes on the netlist of this release, and so do `random_traffic`, `dirkey_corners` and nine hit-path tests (`GATE_TEST="..."`, seed 1) | `make gate-sim` |
| Control outputs known after reset from X | every one | every one, from the first edge with `i_rst_n` low, on the netlist of this release (ID 0x4154_0102) | `make gate-reset` |
| RTL line and branch coverage | 90% | 99.8% of lines (2,268 of 2,273), 99.2% of branches (922 of 929), no exclusions, every cover point hit | `make coverage` |
| Mutants | every row killed or proved equivalent | 64 rows, 14 of them drawn on the changed lines of ath_keygen and the register file: 59 killed, 4 proved equivalent by eqy (sat strategy at depth 10, and abc pdr on the direction key of row 64), 1 waived with its reason (row 66, see Known issues) | `make mutants` |
| Merge cell proofs at 4-bit keys | | sortedness, counted permutation and progress unbounded | `make formal` |
| Merge tree proofs at 4-bit keys | | sortedness unbounded; counts, tokens and ties bounded at depth 10; progress within 6 cycles, bounded at depth 20 | `make formal` |
| Free-list conservation | | unbounded from reset at 16 slots; 2,048 slots bounded at depth 16 from a reachable state | `make formal` |
| Hit gather entry conservation and ownership | | unbounded from reset at 8 entries and 2 bins | `make formal` |

Flip-flops per unit from `make synth`: ath_ctx 4,694 (save writer and restore reader
included), runmem 2,487, hit gather 2,364, rungen 1,859, merge 1,771, dispatch 1,771,
regs 1,496 (377 of them hit registers and counters), store 1,475, hit drain 1,410,
ingest 1,308, keygen 964, batch 726, hit store 188, and 373 that the flow flattened into
the top.

## Layout

The block is about 140,000 cells after synthesis, well past what the flow takes whole, so
`make pnr` lays out each of the thirteen units on its own with the stock OpenROAD flow
on ASAP7, from one configuration (`syn/config.mk`) and the block's SDC
(`syn/constraint.sdc`). Every unit port gets the block's port budgets, which the
specification gives under "Port timing", except for the few named below. Each unit is routed and timed at the WC and BC
corners with its own clock tree. `make pnr-sta` then times the assembled block from the
routed units, and `make pnr-report` reads the flow's reports into the table below.

The store, the run memory and the hit store have a fixed core with their macros in two
rows, one along the bottom and one along the top (`syn/macro_rows.tcl`). The signal pins
of a macro are all on one edge, so neighbours face each other across a 14 um channel and
stand back to back with the next pair. The standard cells sit in the channels and in the
band between the rows. The run memory's 512 x 8 macros are 4.18 um wide, narrower than
the 5.4 um pitch of the M5 power stripes that reach their M4 power pins, so each one is
moved right until a VDD and VSS pair lies over it. The other units are placed at 40% core
utilization by the flow, and so is the whole block's floorplan in `make synth`, where the
512 x 8 macros get M5 stripes of their own instead (`syn/pdn.tcl`).

<!-- pnr table start -->
Each unit laid out on its own by `make pnr` (OpenROAD flow, ASAP7, 2,604 ps clock, corners WC and BC). Slack in ps.

| Unit | Cells | Macros | Area (um^2) | Utilization | DRC | GR overflow | Setup WNS WC | Setup WNS BC | Setup TNS | Hold WNS WC | Hold WNS BC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ath_ctx | 26,526 | 0 | 3,694 | 42.0% | 0 | 0 | 360.5 | 630.2 | 0.0 | 86.2 | 46.1 | pass |
| ath_store | 23,946 | 16 | 27,324 | 59.9% | 0 | 0 | 406.5 | 658.2 | 0.0 | 84.5 | 11.8 | pass |
| ath_runmem | 19,839 | 16 | 6,421 | 33.6% | 0 | 0 | 67.2 | 521.1 | 0.0 | 72.1 | 8.5 | pass |
| ath_merge | 13,217 | 0 | 1,741 | 41.0% | 0 | 0 | 554.8 | 723.7 | 0.0 | 103.3 | 51.5 | pass |
| ath_rungen | 12,287 | 0 | 1,735 | 41.3% | 0 | 0 | 598.7 | 729.2 | 0.0 | 100.5 | 49.4 | pass |
| ath_dispatch | 10,042 | 0 | 1,410 | 41.8% | 0 | 0 | 611.6 | 760.1 | 0.0 | 58.0 | 28.1 | pass |
| ath_ingest | 11,053 | 3 | 2,525 | 43.5% | 0 | 0 | 216.9 | 577.9 | 0.0 | 70.0 | -8.3 | FAIL |
| ath_regs | 11,310 | 0 | 1,509 | 42.7% | 0 | 0 | 181.9 | 817.8 | 0.0 | 105.2 | 51.5 | pass |
| ath_keygen | 10,169 | 0 | 1,242 | 42.0% | 0 | 0 | 509.3 | 697.9 | 0.0 | 100.8 | 49.5 | pass |
| ath_batch | 4,425 | 0 | 583 | 41.9% | 0 | 0 | 523.2 | 722.9 | 0.0 | 104.2 | 51.5 | pass |
| ath_hit_gather | 16,010 | 0 | 2,177 | 42.8% | 0 | 0 | 503.6 | 711.6 | 0.0 | 92.5 | 45.2 | pass |
| ath_hit_store | 3,292 | 6 | 1,936 | 36.0% | 0 | 0 | 1040.5 | 1355.6 | 0.0 | 103.1 | 18.2 | pass |
| ath_hit_drain | 9,765 | 0 | 1,273 | 43.0% | 0 | 0 | 502.7 | 746.1 | 0.0 | 97.8 | 48.7 | pass |
<!-- pnr table end -->

Every unit was routed on the final RTL of this release, with every net routed and no DRC
violation. Twelve pass with positive setup and hold slack at both corners. ath_ingest
misses its own output hold budget at BC by 8.3 ps (below). ath_hit_gather, ath_hit_drain
and ath_ingest were laid out again after the fixes of review rows H8 to H10 and 21. The
FILL and TIMEOUT compares of the gather now sit in front of its hand-over decision, and
its threshold and timeout inputs come straight from register-file flip-flops, so in the
gather's own layout they get a tenth of the period instead of a third
(`syn/constraint.sdc`). `make pnr-sta` times the real path.

`make pnr-sta` then timed the block from the thirteen routed units and found hold
violations between units at BC. Three unit budgets were changed for them
(`syn/constraint.sdc`, `syn/config.mk`): the reset input of every unit has a minimum
delay of 0, because the top's reset flip-flop has no clock tree in front of it; the
outputs of ath_ingest hold for 200 ps, because its write data reaches the store's macros,
whose clock comes late through the store's tree; and ath_runmem and ath_ingest repair
hold with a 20 ps margin, because paths inside them into macro pins came out 2 to 6 ps
short in the block timing. ath_ingest, ath_runmem and ath_ctx were laid out again with
these budgets. The other ten units were laid out before the change, with a minimum
reset input delay of 260 ps. The store, at about 95 minutes and 15 GB on its own, was
not laid out again in this round.

ath_ingest missed its output hold budget in both attempts, by 10.7 ps with a budget of a
tenth of the period (260 ps) and by 8.3 ps with 200 ps, because at BC each hold buffer
adds only about 11 ps and the flow left the last few short. In the block the paths from
ath_ingest into the store pass.

`make pnr-sta` on the final layouts:

| Corner | Setup worst (ps) | Setup violating | Hold worst (ps) | Hold violating |
|---|---|---|---|---|
| WC | +173.9 | 0 | +14.6 | 0 |
| BC | +1,003.1 | 0 | -47.9 | 11 |

Ten of the eleven hold violations run from the top's reset flip-flop into ath_store
(worst -47.9 ps, into the chip enables of the bank 3 macros), which was laid out before
the reset budget. The eleventh is inside ath_runmem, -0.4 ps into a macro's write data,
where the unit's own report has +8.5 ps. The path through which a slot grant holds a
save (review row H7) runs from `u_keygen` through `u_batch`, back through `u_keygen` and
`u_ingest` into `u_ctx`, with +721.2 ps at WC. Top-level wires between units carry no
parasitics in this timing, only pin loads.

The gate-level checks ran on the synthesized netlist of this release's final RTL.
`make gate-reset` (Icarus, ASAP7 cell models, every flip-flop starting at X) passes: every
control output is low from the first edge with `i_rst_n` low through the first cycle
after reset and known from then on, and the ID register reads 0x4154_0102. `make gate-sim`
builds the top-level testbench around the flattened netlist, with every observation point
rebuilt from netlist nets, and runs the tests named in `GATE_TEST` on that one build. On
seed 1, `smoke`, `random_traffic`, `dirkey_corners` and the hit-path tests `hit_one_key`,
`hit_stream`, `hit_disable`, `hit_abort_save`, `hit_state_edge`, `hit_ray_mixed`,
`hit_drain_edge`, `hit_held_drop` and `hit_threshold_raise` pass with the scoreboard on.
The order of the rebuilt `hits_held`, `ctx_state` and hit store read nets was checked
with Yosys `sat` on the netlist before the hit-path fixes of this release, and a copy of
the wrapper with any of them reversed failed three of those hit tests. No other
top-level test was run on the netlist.

## Known issues

- Layout is not closed (see "Layout"), after two attempts at the budgets this round.
  `make pnr-sta` finds 11 hold violations at BC: ten from the top's reset flip-flop into
  ath_store (worst -47.9 ps), which was laid out before the reset budget and needs one
  more run of about 95 minutes on a machine of its own, and one of -0.4 ps inside
  ath_runmem. ath_ingest misses its own output hold budget at BC by 8.3 ps, while its
  paths into the store pass in the block. The top's glue is not laid out, so its reset
  flip-flop is timed with an ideal clock, and top-level wires carry no parasitics. Ten
  units were laid out before the reset budget changed (see "Layout").
- The scoreboards follow rays and hits through the observation points of the
  specification (input head, key pipeline, bypass FIFO, slot frees, context states and
  the hit store's read port), so admissions, keys, fates and counters are predicted in
  the cycle the specification gives. On the hit path, TLAST is checked against the known
  fate of the next hit of its bin on every beat, and the held-hit count is compared for
  equality in every cycle. The hit store's read observation point was set from
  simulation by the testbench and then read against `ath_hit_drain`. A few save rounds
  of `bypass_state_change` have nothing to save on some seeds (seeds 1 and 5 have one
  each), and the test allows at most four of its 24.
- Verilator runs the ASAP7 flip-flop cell models wrongly (some flip-flops take the value
  their D input gets at the same edge), so `make gate-sim` simulates the netlist as the
  Liberty functions of its cells, flattened by Yosys. `make gate-reset` runs the cell
  models themselves in Icarus.
- Storage is 383.9 bits per slot, 23.9 above the specification's limit of 360, because
  the hit path adds 26.1 bits per slot (53,491 bits, mostly the 256-record hit store,
  with the register file's hit registers and counters counted in it) to the ray path's
  357.8, which includes the 442 flip-flops of the direction-bin keys. The ray path alone leaves about 4,500 bits of margin, so the limit
  cannot be met with the hit path inside the block and the same ray path. `make synth`
  reports the miss and fails on it.
- With 16 shader IDs per context the hit path takes 0.876 hits per cycle, against 0.969
  with eight (the target's case). The 64 keys of four contexts need more than 32 bins, so
  nearly every batch is handed over by BINS at 40 to 60 hits, and each hand-over costs up
  to two input cycles in the gather and a batch switch of five cycles in the drain.
- CNT_HIT_CLOSE_ENTRIES never counts. The drain is idle only once it has freed every
  entry, so when no entry is free at a hand-over the batch holds 224 hits and FILL ranks
  first. The gather's own testbench reaches the cause with a drain model that breaks that
  rule, and the specification says so.
- `make gate-sim` has run twelve of the top-level tests on this release's netlist, nine
  of them with hit traffic, on seed 1 only. The net order its wrapper assumes for the
  rebuilt probes was checked by hand with Yosys `sat` on the netlist before this
  release's hit-path fixes, not on the final one, and no make target checks it.
- Mutant row 66, drawn on the key generator, survives and is waived with its reason in
  `dv/mutants/mutants.tsv`, so not every row is killed or proved equivalent. It sets
  padding bits that the mask removes for every DIR_BITS from 1 to 5. It differs only for
  DIR_BITS 6 and 7, which the register file refuses, so eqy on the unit alone finds the
  difference.
- The key generator always runs five division steps and keeps the top b bits of the
  quotient, which gives the same bin as b steps. The two-step stage was timed on its own
  at 1,097 ps at WC after synthesis (`doc/design/keygen.rst`).
- A save waits for a ray that takes a slot in the cycle it would complete (review row
  H7). That path runs from the batch unit's ready through the key pipeline's ready chain
  and the input's slot grant into the context unit's state, across four units.
  `make pnr-sta` from the routed units gives it +721.2 ps at WC.
- With one bypass context whose rays have random octants, throughput is 0.417 rays per
  cycle, because bypass packets are then about one ray long and may start only once
  per 48 sorted rays. With coherent bypass rays it is 0.534.
- With timeout 1,000 at full input rate, batches close by timeout at about 964 rays,
  not full, because the input stalls for a few percent of the cycles while bank 0
  fills. Throughput is 0.467.
- A save raises the close-to-dispatch figure from 2,271 to 2,981 cycles on the same
  traffic, because the save writer takes a diverted ray only every three cycles. Both
  are inside the bound.
- Flip-flops above their unit budgets in the plan: ath_ctx 4,694 (budget 2,500, the two
  engines' record buffers), ath_dispatch 1,771 (budget 1,200). The ray path's total of
  18,547 is within its budget of 23,040.
- The merge tree's counted permutation (counts, tokens and ties) is bounded at depth 10
  and its progress at depth 20, because abc pdr and k-induction did not converge on
  them in 14 to 29 minutes. The free list is unbounded only at 16 slots. See
  `doc/formal.rst`.
- When a context starts or stops admitting rays, the input unit holds every headroom
  grant in that cycle and the next, until its headroom flags have caught up, also when
  the change frees reserved slots. Contexts below their own minimum still get slots.
  This costs at most two slot grants per state change and was not measured.
- CI runs every test on seed 1 only. `make regress SEEDS="1 ... 20"` ran every unit and
  top-level test of this release, on its final RTL, on seeds 1 to 20: 2,280 passed and 0
  failed (114 tests per seed).
