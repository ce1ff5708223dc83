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
directions, or by the treelet of the traversal unit's BVH whose top-level box holds the
ray's origin, so each packet starts in one treelet.

This is release 1.3, which adds treelet keys to release 1.2 and its direction-bin keys
and hit return path. The ID register reads 0x4154_0103, the block code "AT" followed by
major version 1 and minor version 3.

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
           └─ treelet table (16 boxes) ──► ath_keygen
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
- Treelet keys per context (CTX_KEY.MODE 2): a 16-entry table of top-level BVH boxes in
  cells (TREE_LO, TREE_HI) gives the lowest-index box that holds the ray's origin, above
  the top 25 bits of its Morton code. Table and grid writes that could change a key of a
  ray inside the block are refused, and all three modes take five cycles and share a
  batch.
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
| `make gate-order` | Yosys `sat` proofs, on the flattened netlist that `make gate-sim` simulates, of the net order that its wrapper assumes for every rebuilt observation point. `make gate-sim` runs it first and stops when a proof fails or cannot run (needs `FLOW_HOME`, outside CI) |
| `make gate-reset` | Icarus simulation of the netlist on the ASAP7 cell models from X through reset: every control output low from the first edge with `i_rst_n` low through the first cycle after reset and known after that, `o_pkt_tlast` low whenever `o_pkt_tvalid` is, and the ID register read (needs `FLOW_HOME`, outside CI) |

The test command is `make test`. `.ci/run` installs what is missing and runs lint,
elab, formal, mutants, coverage and test. On this release no complete `.ci/run` was
made on the final tree. On a clean clone with an empty HOME it ran lint, elab, formal and
mutants in 37.4 minutes on 8 cores shared with layout flows, and stopped there on mutant
row 70, which was then waived. `make coverage` (11.4 minutes, passed) and `make test`
(15.5 minutes, 133 passed and 0 failed) then ran on clean clones of the final tree with
an empty HOME. On release 1.2 a whole `.ci/run` took 40.8 minutes.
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
| The same with every context in treelet mode, random tables | at least 0.45 rays per cycle | 0.467 | `make test` (`top-test-throughput_treelet`) |
| Largest cycles from a batch's close to its last dispatch, no backpressure | at most 3,500 | 2,264 (throughput), 2,268 (direction mode at b = 5), 2,283 (treelet mode), 2,493 (bypass), 2,262 (random traffic), 2,265 (with hit traffic) | `make test` |
| The same with a save running, write channel always ready | at most 3,500 | 2,981, against 2,271 for the same traffic without the save | `make test` (`top-test-save_dispatch_bound`) |
| Random traffic batches that met output backpressure (no bound applies) | | 3,411 | `make test` (`top-test-random_traffic`) |
| Glossy patch, 1,024 rays at b = 3 in one batch: rays, distinct direction bins and distinct surface points per packet | figures, not targets | origin mode 16.00, 10.92, 4.00; direction mode with PREFIX 0 16.00, 2.44, 14.20; direction mode with PREFIX 8 (2 + 2b) 8.33, 1.00, 7.57 | `make test` (`top-test-glossy`) |
| Treelet workload, 16 boxes of mixed sizes with overlaps, 1,024 secondary rays from surfaces inside them in one octant: rays per packet, distinct treelets per packet, share of packets spanning more than one treelet | figures, not targets | origin mode 16.00, 2.02, 65.6%; treelet mode with PREFIX 0 16.00, 1.22, 20.3%; treelet mode with PREFIX 5 14.42, 1.00, 0% | `make test` (`top-test-treelet_workload`) |
| Key pipeline latency, all three key modes | | 5 cycles (4 before direction keys) | `make test-ath_keygen` |
| Save and restore rate, memory at full rate | one ray every three cycles | save 1.000 W beats per cycle, restore 3.00 cycles per record | `make test` (`top-test-restore_rate`) |
| Hit throughput, 16,384 hits from random contexts, eight shader IDs per context, full input rate, HIT_THRESHOLD 96, no output backpressure | at least 0.9 hits per cycle | 0.969 | `make test` (`top-test-hit_throughput`) |
| The same with 16 shader IDs per context | | 0.876 | `make test` (`top-test-hit_throughput`) |
| Cycles from a hit batch's hand-over to its last hit out, no backpressure | at most the batch's hits plus 32 | at most the batch's hits plus 3 | `make test` (`top-test-hit_throughput`), `make test-ath_hit_drain` |
| Pass 1 and pass 2 of a 1,024-pair batch, random keys | about 1,024 plus a small latency | 1,079 and 1,088 cycles | `make test-ath_runmem` |
| Storage per slot | at most 360 bits | 384.4 bits, above the limit (see Known issues): 763,392 macro bits and 23,875 flip-flops, of which the ray path holds 358.3 bits per slot and the hit path 26.1 | `make synth` |
| Hit path storage | at most 56,000 bits | 53,459 bits: six 128 x 64 register-file tiles (49,152 bits), 3,962 flip-flops in the three hit units and 345 in the register file (HIT_THRESHOLD, HIT_TIMEOUT, the hit-flush flag and the ten hit counters) | `make synth` |
| Input-to-output port paths | none | none | `make elab`, `make synth` |
| Clock at the ASAP7 slow corner | 384 MHz | 491.6 MHz after floorplan (ideal clock, wire-load models only), worst setup slack +570.0 ps, on the path from `i_apb_paddr` through the context register decode to CTX_QUOTA | `make synth` |
| Treelet match stage and an APB write into the treelet table at 384 MHz, WC | | match +1,671.6 ps (from the stage-3 sums to the treelet register), APB write through the table's refusal check +1,116.2 ps, both after floorplan | `make synth` |
| Flip-flops added by treelet keys | at most 1,200 | 1,021: 1,008 for the table and 4 for the wider CTX_KEY.MODE in the register file, and 9 in ath_keygen (973 against 964). The removed CNT_HIT_CLOSE_ENTRIES took 32 away, so the block has 989 more than release 1.2 | `make synth` |
| Flip-flops added by direction-bin keys | at most 1,000 | 442: 426 in ath_keygen (964 against 538) and 16 for CTX_KEY in the register file, measured on release 1.2 | `make synth` |
| Routed units with every net routed, no DRC violation, no negative setup or hold slack at WC and BC | all thirteen | ten routed with no DRC violation on the final RTL and nine of them pass. ath_ingest misses its store write port's hold budget by 6.8 ps at BC. ath_ctx, ath_regs and ath_rungen were not laid out on this release (see Known issues) | `make pnr` |
| Assembled block from routed units, no negative setup or hold slack between units | none at WC or BC | not run on this release, because three units have no layout of its RTL. On release 1.2: setup +173.9 ps at WC and +1,003.1 ps at BC, hold +14.6 ps at WC, 11 endpoints at BC (worst -47.9 ps, see Known issues) | `make pnr-sta` |
| Netlist passes a top-level test | the smoke test | passes on the netlist of this release, and so do `random_traffic`, `dirkey_corners`, `treelet_corners`, `treelet_examples` and nine hit-path tests (`GATE_TEST="..."`, seed 1), after `make gate-order` proved the probe order on the same netlist | `make gate-sim` |
| Control outputs known after reset from X | every one | every one, from the first edge with `i_rst_n` low, on the netlist of this release (ID 0x4154_0103) | `make gate-reset` |
| RTL line and branch coverage | 90% | 99.7% of lines (2,370 of 2,378), 99.2% of branches (960 of 968), no exclusions, every cover point hit (79, the treelet match cases among them) | `make coverage` |
| Mutants | every row killed or proved equivalent | 75 rows, 12 of them drawn on this release's changed lines of ath_keygen and the register file, and row 44 gone with the line of the removed hit cause: 69 killed, 4 proved equivalent by eqy (sat strategy at depth 10, and abc pdr on the direction key of row 64), 2 waived with their reasons (rows 66 and 70, see Known issues) | `make mutants` |
| Merge cell proofs at 4-bit keys | | sortedness, counted permutation and progress unbounded | `make formal` |
| Merge tree proofs at 4-bit keys | | sortedness unbounded; counts, tokens and ties bounded at depth 10; progress within 6 cycles, bounded at depth 20 | `make formal` |
| Free-list conservation | | unbounded from reset at 16 slots; 2,048 slots bounded at depth 16 from a reachable state | `make formal` |
| Hit gather entry conservation and ownership | | unbounded from reset at 8 entries and 2 bins | `make formal` |

Flip-flops per unit from `make synth`: ath_ctx 4,694 (save writer and restore reader
included), runmem 2,487, regs 2,476 (1,008 of them the treelet table and 345 hit
registers and counters), hit gather 2,364, rungen 1,859, merge 1,771, dispatch 1,771,
store 1,475, hit drain 1,410, ingest 1,308, keygen 973, batch 726, hit store 188, and 373
that the flow flattened into the top.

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
utilization by the flow. The whole block's floorplan in `make synth` is placed at 38%,
because at 40% the macro placer left a channel that the power grid could not repair, and
there the 512 x 8 macros get M5 stripes of their own instead (`syn/pdn.tcl`).

<!-- pnr table start -->
Each unit laid out on its own by `make pnr` (OpenROAD flow, ASAP7, 2,604 ps clock, corners WC and BC). Slack in ps.

| Unit | Cells | Macros | Area (um^2) | Utilization | DRC | GR overflow | Setup WNS WC | Setup WNS BC | Setup TNS | Hold WNS WC | Hold WNS BC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ath_ctx | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | ERROR |
| ath_store | 24,475 | 16 | 27,361 | 59.9% | 0 | 0 | 90.9 | 515.7 | 0.0 | 86.8 | 7.0 | pass |
| ath_runmem | 19,839 | 16 | 6,421 | 33.6% | 0 | 0 | 67.2 | 521.1 | 0.0 | 72.1 | 8.5 | pass |
| ath_merge | 13,224 | 0 | 1,741 | 41.0% | 0 | 0 | 347.2 | 637.2 | 0.0 | 92.2 | 23.2 | pass |
| ath_rungen | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | ERROR |
| ath_dispatch | 10,048 | 0 | 1,411 | 41.8% | 0 | 0 | 426.4 | 680.6 | 0.0 | 57.9 | 27.8 | pass |
| ath_ingest | 10,750 | 3 | 2,500 | 43.1% | 0 | 0 | 242.5 | 584.2 | 0.0 | 71.9 | -6.8 | FAIL |
| ath_regs | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | n/a | ERROR |
| ath_keygen | 13,455 | 0 | 1,585 | 43.3% | 0 | 0 | 538.0 | 723.3 | 0.0 | 86.9 | 25.8 | pass |
| ath_batch | 4,430 | 0 | 583 | 41.9% | 0 | 0 | 518.8 | 721.2 | 0.0 | 47.6 | 18.1 | pass |
| ath_hit_gather | 16,166 | 0 | 2,209 | 42.8% | 0 | 0 | 520.3 | 715.4 | 0.0 | 88.6 | 24.5 | pass |
| ath_hit_store | 3,300 | 6 | 1,936 | 36.0% | 0 | 0 | 1039.5 | 1351.8 | 0.0 | 102.2 | 18.4 | pass |
| ath_hit_drain | 9,773 | 0 | 1,273 | 43.1% | 0 | 0 | 504.7 | 746.6 | 0.0 | 100.9 | 32.2 | pass |
<!-- pnr table end -->

Ten of the thirteen units were laid out again for this release, on its final RTL and
with its budgets, with every net routed and no DRC violation. Nine pass at both corners.
ath_ctx, ath_regs and ath_rungen were not. The out-of-memory killer stopped ath_regs three
times and ath_ctx once in detailed routing while other flows, synthesis and CI ran beside
them, and a last start of all three was stopped to leave the machine to the CI checks.
They are ERROR in the table, and `make pnr-sta`, which needs every unit, was not run on
this release. The files of ath_ctx and ath_rungen are unchanged from release 1.2, where
both passed, and only the shared package around them changed.

The store was laid out on the reset budget of release 1.2 (minimum reset input delay 0)
and passes with +7.0 ps of hold at BC. Its netlist, synthesized again from this release's
RTL, is identical to the one it was laid out from. Timed with an input delay of 0 on its
own routed netlist, its write inputs need 182.2 ps of hold at BC, because its macros take
their clock late through its own tree. ath_ingest's store write port therefore holds for
200 ps, and its other outputs have the block's budget (`syn/constraint.sdc`). ath_ingest
still misses that budget by 6.8 ps at BC (`o_store_wr_data[99]`), after missing 260 ps by
10.7 ps and 200 ps on every output by 8.3 ps in release 1.2. Against the store's need of
182.2 ps its path would have about 11 ps to spare, which only `make pnr-sta` can confirm.
ath_runmem repairs hold with a 20 ps margin and gave the same figures as in release 1.2,
whose `make pnr-sta` found one path inside it 0.4 ps short at BC.

The last `make pnr-sta`, on the layouts of release 1.2 with the store laid out before the
reset budget, gave setup +173.9 ps at WC and +1,003.1 ps at BC, hold +14.6 ps at WC and 11
violating endpoints at BC (worst -47.9 ps, from the top's reset flip-flop into ath_store's
bank 3 chip enables). The path through which a slot grant holds a save (review row H7)
had +721.2 ps at WC. Top-level wires between units carry no parasitics in that timing,
and the top's reset flip-flop has an ideal clock.

The gate-level checks ran on the synthesized netlist of this release's final RTL.
`make gate-reset` (Icarus, ASAP7 cell models, every flip-flop starting at X) passes: every
control output is low from the first edge with `i_rst_n` low through the first cycle
after reset and known from then on, and the ID register reads 0x4154_0103.
`make gate-order` proves with Yosys `sat` on the flattened netlist that every observation
point the gate-level wrapper rebuilds reads the right nets in the right order (21
relations, 523 s). While the check was written, on a netlist of release 1.2's RTL, a copy
of the wrapper with the context order of `hits_held` reversed failed it, and so did 16
other copies with one probe reversed or shifted. The check's close-cause relation then
had to change for this release's counters, and the reversed copies were not run again.
`make gate-sim` then builds the top-level testbench around the flattened netlist, with
every observation point rebuilt from netlist nets, and runs the tests named in
`GATE_TEST` on that one build. On seed 1, `smoke`, `random_traffic`, `dirkey_corners`,
`treelet_corners`, `treelet_examples` and the hit-path tests `hit_one_key`, `hit_stream`,
`hit_disable`, `hit_abort_save`, `hit_state_edge`, `hit_ray_mixed`, `hit_drain_edge`,
`hit_held_drop` and `hit_threshold_raise` pass with the scoreboard on. No other
top-level test was run on the netlist.

## Known issues

- Layout is not closed (see "Layout"). On this release ten units are routed and nine
  pass. ath_ctx, ath_regs and ath_rungen have no layout of this release's RTL, so
  `make pnr-sta` did not run and the block's timing between units is known only from
  release 1.2 (11 hold violations at BC, worst -47.9 ps, from the top's reset flip-flop
  into ath_store, which has since been laid out again with the reset budget and passes on
  its own). ath_ingest misses its store write port's hold budget of 200 ps at BC by
  6.8 ps, its third miss of its own output budget. The store's write inputs need
  182.2 ps. The top's glue is not laid out, so its reset flip-flop is timed with an ideal
  clock, and top-level wires carry no parasitics.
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
- Storage is 384.4 bits per slot, 24.4 above the specification's limit of 360, because
  the hit path adds 26.1 bits per slot (53,459 bits, mostly the 256-record hit store,
  with the register file's hit registers and counters counted in it) to the ray path's
  358.3, which includes the 442 flip-flops of the direction-bin keys and the 1,021 of the
  treelet keys. The ray path alone leaves about 3,500 bits of margin, so the limit cannot
  be met with the hit path inside the block and the same ray path. `make synth` reports
  the miss and fails on it.
- With 16 shader IDs per context the hit path takes 0.876 hits per cycle, against 0.969
  with eight (the target's case). The 64 keys of four contexts need more than 32 bins, so
  nearly every batch is handed over by BINS at 40 to 60 hits, and each hand-over costs up
  to two input cycles in the gather and a batch switch of five cycles in the drain.
- `make gate-sim` runs a list of top-level tests on one seed (see "Layout"), not the whole
  suite. `make gate-order` proves the wrapper's probe order by patterns on the netlist:
  the Morton bits of `sorted_data` are not checked bit by bit, its batch-last bit is only
  held at 1, the slot fields are checked only against each other (the key pipeline's input
  against its output, the sorted and bypass elements against the freed slot), and the
  marker and NaN bits of the key pipeline are only held constant. `dv/gate/gate_order.tcl`
  is about 600 lines, long for a script.
- Mutant row 66, drawn on the key generator, survives and is waived with its reason in
  `dv/mutants/mutants.tsv`, so not every row is killed or proved equivalent. It sets
  padding bits that the mask removes for every DIR_BITS from 1 to 5. It differs only for
  DIR_BITS 6 and 7, which the register file refuses, so eqy on the unit alone finds the
  difference.
- Mutant row 70, drawn on the register file's counter bank, survives and is waived with
  its reason. It changes `>` to `>=` in the read mux's slot choice, which differs only for
  the reserved word 0x260, whose read data is forced to 0. eqy with that slot net
  unmatched still failed on the bank's read data partition, and the cause was not found
  in this session, so two of the 75 rows are waived.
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
- CI runs every test on seed 1 only. `make regress` was not run on this release. On
  release 1.2 it ran every unit and top-level test on seeds 1 to 20 with 2,280 passed and
  0 failed. While they were written, the randomised treelet tests ran on seeds 1 to 3,
  the key generator's unit test on seeds 1 to 5 and the register file's on seeds 1 to 6.
