# Atherstone-RSU

Atherstone-RSU is a ray stream reorderer for the ray-tracing block of a mobile GPU's
shader cluster, or of a pair of clusters that share one instance. It sits between the
shaders and the traversal unit, takes up to one ray per cycle from one or two ray inputs,
keeps the 282-bit payloads in 2,048 SRAM slots (154 bits in the FP16 build) and
sorts batches of up to 1,024
rays by context, direction octant and the Morton code of their origins. Rays leave in
packets of up to 16 that share a context, an octant and a neighbourhood, so the
traversal unit's BVH fetches stay coherent. A context can be saved to memory and
restored later, under the same or another context number, through a 128-bit AXI4
master. On the way back, a hit return path regroups the traversal unit's hit results
into packets of up to 16 that share a context and a shader ID. A context can also sort
by direction first, for glossy reflection rays that leave one small patch in a spread of
directions, or by the treelet of the traversal unit's BVH whose top-level box holds the
ray's origin, so each packet starts in one treelet.

This is release 1.5, which adds a second ray input to release 1.4 and its FP16 payload
option, treelet keys, direction-bin keys and hit return path. Two shader clusters can now
share one block, each on its own AXI4-Stream ray input. Every context belongs to one input
(CTX_CFG.PORT), and both packet outputs carry that input in TDEST. A build with
`PAYLOAD_FP16 = 1` keeps the eight floats of every ray as binary16 in a store of about half
the size, and behaves exactly as the default build would on the ray rounded to binary16,
with the same ports and the same cycle timing. The ID register reads 0x4154_0105 in both
builds, the block code "AT" followed by major version 1 and minor version 5, and
CONFIG.PAYLOAD_FP16 tells software which build it talks to. Every unit of the FP32 build
is laid out with this release's port budgets on the final RTL, and the assembled FP32 block
meets setup and hold at both corners, ports included. Three of the FP16 build's layouts
predate the final RTL (see "Layout" and "Known issues").

```
 rays, input 0 ───────► ath_ingest ──payload──► ath_store (4 banks) ◄──read── ath_dispatch ──► packets, TDEST (AXI4-Stream)
 rays, input 1 ──────┘    │  slot, fields                                   ▲    │
 (AXI4-Stream)            ▼  4-head round robin                             │    └─► slots freed
                       ath_keygen ──► ath_batch ──► ath_rungen ──► ath_runmem bank 0 (runs of 16)
                       (5 stages)      │  bypass FIFO (32)            │ read scheduler, 8 leaf buffers
                                       │                              ▼
                                       │                          ath_merge (7 cells, 8-way)
                                       │                              │ pass 1 ─► bank 1 (runs of 128)
                                       └──────────────────────────────┴ pass 2 ─► ath_dispatch
 APB4 ──► ath_regs ──► ath_ctx (context states, close markers)
           └─ treelet table (16 boxes) ──► ath_keygen
                          ├─ ath_ctx_save: diverted rays ──► 48-byte records ──► AXI4 AW, W, B
                          └─ ath_ctx_restore: AXI4 AR, R ──► records ──► ath_ingest restore head

 hits (AXI4-Stream) ──► ath_hit_gather ──record, link──► ath_hit_store (256 entries, 1R1W)
                          │ 32 bins in key order              ▲ list walk, one read per cycle
                          └──── bin table at hand-over ──► ath_hit_drain ──► hit packets, TDEST (AXI4-Stream)
                                                              └─► entries freed
```

ath_ingest keeps a two-entry buffer per ray input, a one-record restore head and a
one-marker head, and moves one of the four heads per cycle, round robin among those that
can move. A ray that waits for its context's quota holds up only its own input. In the FP16
build, ath_ingest rounds every ray to binary16 on its way into an input buffer or the
restore head, the store keeps 154-bit words, and ath_dispatch widens the
read data back to singles before the output beat and the save writer. Neither adds a
cycle.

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
- FP16 payload option (`PAYLOAD_FP16`, default 0): the store keeps binary16 floats in
  512 x 154 banks of 256 x 128 and 256 x 32 macros, which brings the block with its hit
  path to 256 bits per slot. Rounding is roundTiesToEven with the specification's rules
  for overflow, underflow, single subnormals and NaN payloads, and widening is exact, so
  every output ray is the input ray rounded to binary16, bit-exact, in singles.
- Second ray input for a cluster pair: each input has its own two-entry buffer and
  TREADY, the block takes up to one ray per cycle from both, and a round robin over the two
  input heads, a restore head and a marker head moves one per cycle. Each context belongs to
  one input (CTX_CFG.PORT). A ray on the other input is discarded and flagged (WRONG_PORT),
  a ray that waits for its context's quota holds up only its own input, and close markers
  follow only the rays they must, so one cluster's quota never stalls the other. Both packet
  outputs carry the owning input in TDEST. An integration with one cluster ties
  `i_ray1_tvalid` low.
- APB4 registers with one interrupt and event counters. The APB response comes from
  flip-flops with one wait state, and no input port reaches an output port
  combinationally. The C header is `sw/ath_rsu_regs.h`.

The specification is `doc/interface.rst`. Unit notes are in `doc/design/`, the review
table in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the proofs in
`doc/formal.rst`.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis views of both builds |
| `make test` | Every unit test and top-level test, the unit tests of the FP16 build and its top-level subset (`top16-test-NAME`, under random output backpressure except where a target is measured), ending in one `N passed, N failed` line |
| `make regress SEEDS="1 2 3"` | Every unit and top-level test of both builds on each seed, one summary line per seed and a total, failing if a test fails that is not a listed known failure (outside CI) |
| `make elab` | Yosys elaboration of both builds: no latch, combinational loop, undriven or multiply driven net, and no combinational path from an input port to an output port |
| `make mutants` | Deliberate one-line faults in copies of the RTL, each run against its test |
| `make coverage` | Line and branch coverage of the RTL over every test of both builds, merged, with the cover points |
| `make formal` | SymbiYosys proofs of the merge cell, the merge tree, the free list, the hit gather and the binary16 converters |
| `make synth` | OpenROAD flow synthesis and floorplan on ASAP7, then the port path check and the storage report (`PAYLOAD_FP16=1` for the FP16 build; needs `FLOW_HOME`, outside CI) |
| `make pnr` | Layout of each unit with the OpenROAD flow on ASAP7, two at a time (`PNR_JOBS`) with the units that hold SRAM macros one after the other, then `make pnr-sta` and `make pnr-report` (`PAYLOAD_FP16=1` lays out the FP16 build's four units; needs `FLOW_HOME`, outside CI) |
| `make pnr-sta` | OpenSTA timing of the assembled block: the top-level glue and every unit's routed netlist with its parasitics, at WC and BC |
| `make pnr-report` | The layout table below from the flow's reports; `README=1` writes it into this file |
| `make gate-sim` | The top-level smoke test in Verilator on the synthesized netlist, mapped by Yosys into the Liberty functions of its cells, with the observation points read at unit ports and the scoreboard on (`GATE_TEST` picks other tests, `PAYLOAD_FP16=1` takes the FP16 build's netlist and testbench with the FP16 subset's output backpressure; needs `FLOW_HOME`, outside CI) |
| `make gate-reset` | Icarus simulation of the netlist on the ASAP7 cell models from X through reset: every control output low from the first edge with `i_rst_n` low through the first cycle after reset and known after that, the hit ports among them, each TLAST low whenever its TVALID is, and the ID and CONFIG reads, CONFIG bit 0 matching the build (`PAYLOAD_FP16=1` for the FP16 build; needs `FLOW_HOME`, outside CI) |

The test command is `make test`. `.ci/run` installs what is missing, runs lint, elab,
coverage, formal and mutants in one `make -j` over every core, and then `make test`, whose
summary line closes the log. Each testbench is built once, with coverage counters, and each
test runs once. A run leaves its log, its coverage data and a PASS or FAIL line under
`build/runs/seed1/`. `make coverage` merges the data of those runs, `make test` counts their
results, and each mutant row starts from the unit build and the passed run of its test. A
run is repeated only when its testbench or its inputs changed or when it failed. Verilator's
compile jobs, the runs, the proofs and the mutant rows all take their slots from the one job
server. The unit builds do not group their generated files, so a mutant row recompiles only
the C++ that its fault changed.

Every top-level test runs in a fork of its own, which Verilator compiles into a C++ function
of its own, and the testbench is built without Verilator's gate optimization (`-fno-gate`),
which took most of Verilator's own single-threaded time on it. Its C++ goes to 16 compiler
runs (`TOP_GROUPS`) whatever the number of jobs, because a few very large files compile far
slower than many small ones. The C++ that runs only once, such as construction and the table
of coverage points, is compiled without optimization. At `-O1` gcc took 9 CPU minutes on the
top-level coverage table alone, and 11 seconds at `-O0`.

`.ci/run` on a clean clone of this release's final testbench and RTL, with an empty HOME
and `CI=true`, passed in 12 minutes 22 seconds on an 8-core machine that was otherwise idle
but for its first few seconds: lint, elab, formal, 92 mutant rows (none surviving),
coverage (99.7% of lines, 98.8% of branches, all 102 cover points hit) and 201 tests
passed, 0 failed. Its CPU time was not recorded. An earlier tree of this release took 6
minutes 18 seconds and 49 CPU minutes on the same kind of machine, and release 1.4 took 42
minutes, when every testbench was built twice or three times. The layouts on this machine
also ran slower than the earlier ones, so the machines may differ. From that CPU time, a
dedicated 2-core machine would need about 25 to 35 minutes. That is an estimate and was not
measured.

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and Yices,
eqy and Python 3 with NumPy are needed.

## Measured results

All simulation figures are from seed 1 and are printed as `MEASURE` lines by the
named test.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 16,384 rays from random contexts, full input rate, threshold 1024, no output backpressure | at least 0.45 rays per cycle | 0.467 | `make test` (`top-test-throughput`) |
| Throughput, both inputs at full rate with random contexts split between them, 16,384 rays, no output backpressure | at least 0.45 rays per cycle, each input at least 45% of the admissions | 0.464, input 0 50.0% and input 1 50.0%, close to last dispatch at most 2,263 cycles | `make test` (`top-test-dual_throughput`) |
| The same with input 1 idle | at least 0.45 rays per cycle, unchanged | 0.467, close to last dispatch at most 2,273 cycles | `make test` (`top-test-dual_input1_idle`) |
| Input 1 at full rate while input 0's context is held at MAX 64, THRESHOLD 1024 (review row P1) | no PRESSURE close, at least 0.45 rays per cycle on input 1 | 0.462 rays per cycle on input 1, all 8 batches closed by FILL. With input 1 stopped, 7 PRESSURE closes, each `ev_close` 17 cycles after the batch's last ray joined | `make test` (`top-test-dual_pressure_other_input`) |
| The same with one bypass context, its rays coherent | | 0.535 | `make test` (`top-test-throughput_bypass`) |
| The same with timeout 1,000 | | 0.467 | `make test` (`top-test-throughput_timeout`) |
| The same with hit traffic at full rate on the hit ports | at least 0.45 rays per cycle | 0.468, with 0.969 hits per cycle beside it | `make test` (`top-test-throughput_hits`) |
| The same with every context in direction mode at b = 5, directions uniform over the sphere | at least 0.45 rays per cycle | 0.466 | `make test` (`top-test-throughput_direction`) |
| The same with every context in treelet mode, random tables | at least 0.45 rays per cycle | 0.467 | `make test` (`top-test-throughput_treelet`) |
| Largest cycles from a batch's close to its last dispatch, no backpressure | at most 3,500 | 2,264 (throughput), 2,268 (direction mode at b = 5), 2,283 (treelet mode), 2,493 (bypass), 2,262 (random traffic), 2,265 (with hit traffic) | `make test` |
| The same with a save running, write channel always ready | at most 3,500 | 2,981, against 2,271 for the same traffic without the save | `make test` (`top-test-save_dispatch_bound`) |
| The same when a SAVE closes a batch holding 1,000 rays of the saving context and a full batch of another context closes behind it (review row F2) | at most 3,500 | 4,160 for the batch behind the save, above the target (see Known issues), against 2,234 without the save. The save delays it by 1,926 cycles, where the specification gives about 2D = 2,000. The same in the FP16 build | `make test` (`top-test-save_delay_bound`, `top16-test-save_delay_bound`) |
| Random traffic batches that met output backpressure (no bound applies) | | 3,411 | `make test` (`top-test-random_traffic`) |
| FP16 build: throughput as above | at least 0.45 rays per cycle | 0.467, close to last dispatch at most 2,264 cycles | `make test` (`top16-test-throughput`) |
| FP16 build: random traffic with the phases of the FP32 test, one of them under random output backpressure (ready 60% of cycles) | at most 3,500 for batches that met no backpressure | 2,262 over the 11 of 17 batches that met none. The 6 that met backpressure took at most 3,385 | `make test` (`top16-test-random_traffic`) |
| Glossy patch, 1,024 rays at b = 3 in one batch: rays, distinct direction bins and distinct surface points per packet | figures, not targets | origin mode 16.00, 10.92, 4.00; direction mode with PREFIX 0 16.00, 2.44, 14.20; direction mode with PREFIX 8 (2 + 2b) 8.33, 1.00, 7.57 | `make test` (`top-test-glossy`) |
| Treelet workload, 16 boxes of mixed sizes with overlaps, 1,024 secondary rays from surfaces inside them in one octant: rays per packet, distinct treelets per packet, share of packets spanning more than one treelet | figures, not targets | origin mode 16.00, 2.02, 65.6%; treelet mode with PREFIX 0 16.00, 1.22, 20.3%; treelet mode with PREFIX 5 14.42, 1.00, 0% | `make test` (`top-test-treelet_workload`) |
| Key pipeline latency, all three key modes | | 5 cycles (4 before direction keys) | `make test-ath_keygen` |
| Save and restore rate, memory at full rate | one ray every three cycles | save 1.000 W beats per cycle, restore 3.00 cycles per record | `make test` (`top-test-restore_rate`) |
| Hit throughput, 16,384 hits from random contexts, eight shader IDs per context, full input rate, HIT_THRESHOLD 96, no output backpressure | at least 0.9 hits per cycle | 0.969 | `make test` (`top-test-hit_throughput`) |
| The same with 16 shader IDs per context | | 0.876 | `make test` (`top-test-hit_throughput`) |
| Cycles from a hit batch's hand-over to its last hit out, no backpressure | at most the batch's hits plus 32 | at most the batch's hits plus 3 | `make test` (`top-test-hit_throughput`), `make test-ath_hit_drain` |
| Pass 1 and pass 2 of a 1,024-pair batch, random keys | about 1,024 plus a small latency | 1,079 and 1,088 cycles | `make test-ath_runmem` |
| Storage per slot | at most 360 bits | 384.9 bits, above the limit (see Known issues): 763,392 macro bits and 24,826 flip-flops, of which the ray path holds 358.8 bits per slot and the hit path 26.1. The second input added 0.5 bits per slot | `make synth` |
| Storage per slot, FP16 build | at most 360 bits | 256.2 bits: 501,248 macro bits (eight 256 x 128 and eight 256 x 32 macros in the store among them) and 23,418 flip-flops, of which the ray path holds 230.1 bits per slot and the hit path 26.1 | `make synth PAYLOAD_FP16=1` |
| Hit path storage | at most 56,000 bits | 53,464 bits: six 128 x 64 register-file tiles (49,152 bits) and the flip-flops of the three hit units and of the register file's hit registers and counters | `make synth` |
| Input-to-output port paths | none | none | `make elab`, `make synth` |
| Clock at the ASAP7 slow corner, FP16 build | 384 MHz | 502.0 MHz after floorplan (ideal clock, wire-load models only), worst setup slack +520.1 ps, on the path from `i_apb_paddr` through the context register decode to CTX_QUOTA | `make synth PAYLOAD_FP16=1` |
| Widening stages of the FP16 build at 384 MHz, WC | | into the key pipeline +1,948.9 ps (from the output stage to keygen's first stage), into the beat buffer +1,839.0 ps (from the store's read register), both after floorplan | `make synth PAYLOAD_FP16=1` |
| Clock at the ASAP7 slow corner | 384 MHz | 505.7 MHz after floorplan (ideal clock, wire-load models only), worst setup slack +509.5 ps, on the path from `i_apb_paddr` through the context register decode to CTX_QUOTA | `make synth` |
| Input round robin into the output stage at 384 MHz, WC | | +1,369.8 ps (FP32) and +1,372.4 ps (FP16) after floorplan, to the output stage's payload and slot. The worst path starts at the top's reset flip-flop and runs through the batch unit's and the key pipeline's ready chain into the move decision. In the FP16 build, rounding into the input buffers has +1,067.0 ps (from `i_ray1_tdata`) and into the restore head +1,464.8 ps | `make synth`, `make synth PAYLOAD_FP16=1` |
| Treelet match stage and an APB write into the treelet table at 384 MHz, WC | | match +1,627.0 ps (from the stage-3 sums to the treelet register), APB write through the table's refusal check +1,171.1 ps, both after floorplan, the same in both builds | `make synth` |
| Flip-flops added by treelet keys | at most 1,200 | 1,021: 1,008 for the table and 4 for the wider CTX_KEY.MODE in the register file, and 9 in ath_keygen (973 against 964). The removed CNT_HIT_CLOSE_ENTRIES took 32 away, so the block has 989 more than release 1.2 | `make synth` |
| Flip-flops added by direction-bin keys | at most 1,000 | 442: 426 in ath_keygen (964 against 538) and 16 for CTX_KEY in the register file, measured on release 1.2 | `make synth` |
| Routed units with every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every unit, in both builds where it depends on the build | all thirteen units of the FP32 build pass on the final RTL. Of the FP16 build's four, ath_ingest was laid out again on the final RTL and passes. Its ath_store, ath_dispatch and ath_regs passed on the RTL before the units gated their outputs with their reset, and were not laid out again (see Layout) | `make pnr`, `make pnr PAYLOAD_FP16=1` |
| Assembled block from routed units, no negative setup or hold slack between units | none at WC or BC | FP32 build on the final RTL: no negative slack. Setup +255.0 ps at WC and +1,072.5 ps at BC, hold +7.6 ps at WC and +12.3 ps at BC, ports included. Worst setup between units +393.5 ps at WC (review row H7, from the key generator through the batch unit and ath_ingest into the save writer), worst hold between units +82.5 ps at WC and +20.7 ps at BC, context states through the input round robin +785.4 ps at WC. The ports ask inputs held until 178.9 ps (WC) and 111.8 ps (BC) after the edge at `i_clk`, and outputs change from 290.2 ps (WC) and 155.3 ps (BC). FP16 build: not timed on the final RTL, because three of its four layouts were not redone (see Known issues) | `make pnr-sta` |
| Netlist passes a top-level test | the smoke test | Not run on the netlists of the final RTL. On the netlists of the RTL before the units' reset gates (seed 1): FP32 `smoke`, `random_traffic`, `treelet_corners`, `dirkey_corners`, `hit_one_key`, `hit_stream`, `hit_disable`, `hit_abort_save`, `hit_state_edge`, `hit_ray_mixed`, `dual_tdest`, `dual_throughput` (0.464 rays per cycle, each input 0.500 of the moves, every move placed by `in_move`), `dual_reset_mid`, `dual_wrong_port`, `reset_one_edge` and `reset_edge_command`; FP16 `smoke`, `fp16_rounding_ports`, `fp16_round_trip`, `fp16_nan_rays`, `dual_fp16_full_rate` and `reset_one_edge` under the FP16 subset's output backpressure | `make gate-sim` |
| Control outputs known after reset from X | every one | every one, from the first edge with `i_rst_n` low, on the netlists of the final RTL in both builds (ID 0x4154_0105). The netlists with ath_ingest and ath_dispatch kept as modules passed on the RTL before the units' reset gates and were not rerun | `make gate-reset`, `make gate-reset GATE_KEEP=1` |
| RTL line and branch coverage | 90% | 99.7% of lines (2,576 of 2,585), 98.8% of branches (1,017 of 1,029), over every test of both builds merged, with two exclusions (the empty X arm of each converter's check block, which Verilator cannot reach), every cover point hit (102, among them each input head winning, each pair of heads contending, a marker waiting on each source, a PRESSURE close by the wait term and a wrong-input discard on each input) | `make coverage` |
| Mutants | every row killed or proved equivalent | 92 rows: rows 80 to 82 left with their lines, row 78 moved onto the one line that now serves both builds, and twelve rows (91 to 102) drawn on this release's new and changed lines of the input unit, the batch unit and the register file. None survived `make mutants` in the CI run, the equivalent rows proved by eqy (sat strategy at depth 10, and abc pdr on the direction key of row 64) and row 66 by sby after `equiv_make` (see Known issues), none waived | `make mutants` |
| Merge cell proofs at 4-bit keys | | sortedness, counted permutation and progress unbounded | `make formal` |
| Merge tree proofs at 4-bit keys | | sortedness unbounded; counts, tokens and ties bounded at depth 10; progress within 6 cycles, bounded at depth 20 | `make formal` |
| Free-list conservation | | unbounded from reset at 16 slots; 2,048 slots bounded at depth 16 from a reachable state | `make formal` |
| Hit gather entry conservation and ownership | | unbounded from reset at 8 entries and 2 bins | `make formal` |
| Binary16 converters | | complete over every input (combinational, depth 1): rounding a widened value gives it back, NaNs by the quieting rule; rounding keeps the sign and makes no NaN; both converters equal independent models | `make formal` |
| Input heads and close markers, 4 contexts, the real input buffers and arbiter | | unbounded from reset (abc pdr): one move per cycle, the exact round-robin winner, a head that can move in four cycles in a row moves in one of them, a marker never moves ahead of an entry it must follow and its follow bits are set exactly by the rule, nothing lost or duplicated; the same properties as SVA in a Verilator run on three seeds | `make formal` |
| Binary16 converters against an independent model | | 4,590,510 checks: every binary16 value, every single exponent with mantissas around each rounding boundary, thresholds, NaN payloads and 4 million random singles, every rounding class reached | `make test` (`test-ath_fp16`) |

Flip-flops per unit from `make synth`: ath_ctx 4,694 (save writer and restore reader
included), runmem 2,487, regs 2,546 (1,008 of them the treelet table and 345 hit
registers and counters), hit gather 2,364, ingest 2,166 (1,308 in release 1.4, before the second
input buffer and the restore head), rungen 1,859, dispatch
1,785, merge 1,771, store 1,475, hit drain 1,415, keygen 973, batch 730, hit store 188, and
373 that the flow flattened into the top. In the FP16 build (`make synth PAYLOAD_FP16=1`)
ingest has 1,398, because its buffers and restore head keep the rounded halves, and the
store 835. The other units are as in the FP32 build.

## Layout

The block is about 154,000 cells after synthesis, well past what the flow takes whole, so
`make pnr` lays out each of the thirteen units on its own with the stock OpenROAD flow
on ASAP7, from one configuration (`syn/config.mk`) and the block's SDC
(`syn/constraint.sdc`). Every unit port gets the block's port budgets, which the
specification gives under "Port timing", with two exceptions: a unit's reset input may
change right after the clock at its flip-flops, because the top's reset flip-flop drives it
without a clock tree, and ath_ingest's store write outputs hold for 200 ps (see below).
Each unit is routed and timed at the WC and BC corners with its own clock tree. `make pnr-sta` then times the assembled block from the
routed units, and `make pnr-report` reads the flow's reports into the table below.
A unit passes when its flow ran to the end, its route has no DRC or antenna violation
and no global route overflow, and its setup and hold slack are not negative at either
corner. A missing, cut short or unreadable report fails the unit. The report also fails
when a unit that the top instantiates was not laid out, and in the FP16 build when one of
the FP32 layouts that its block takes for the other nine units fails.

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

### Release 1.5

Every unit of the FP32 build was laid out on the final RTL with this release's port
budgets by `make pnr-unit-NAME`, two flows at a time and never two units with SRAM macros
together, in a checkout that started with no layout results. All thirteen pass. In this
RTL, ath_regs, ath_ctx, ath_dispatch, ath_hit_gather and ath_hit_drain gate their ready,
valid and interrupt outputs with their own reset input, as ath_ingest already did. The
top's reset flip-flop drives that input, and each unit's layout repairs the hold of the
path from it to the output against the unit's own clock tree. The eight units whose RTL
did not change gave the same figures as their earlier layouts. On a machine shared with
simulation runs for the first three hours, the units without macros took 23 to 50
minutes of running time (ath_hit_gather was stopped for 20 minutes while the store routed,
to keep memory free), ath_hit_store 35, ath_ingest 48, ath_runmem 74 and ath_store 72.

<!-- pnr table start -->
Each unit laid out on its own by `make pnr` (OpenROAD flow, ASAP7, 2,604 ps clock, corners WC and BC). Slack in ps.

| Unit | Cells | Macros | Area (um^2) | Utilization | DRC | GR overflow | Setup WNS WC | Setup WNS BC | Setup TNS | Hold WNS WC | Hold WNS BC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ath_ctx | 26,619 | 0 | 3,706 | 42.1% | 0 | 0 | 259.0 | 581.5 | 0.0 | 30.9 | 24.1 | pass |
| ath_store | 22,089 | 16 | 27,188 | 59.6% | 0 | 0 | 45.5 | 496.8 | 0.0 | 53.1 | 12.3 | pass |
| ath_runmem | 19,688 | 16 | 6,410 | 33.6% | 0 | 0 | 76.2 | 515.1 | 0.0 | 67.3 | 27.6 | pass |
| ath_merge | 13,225 | 0 | 1,741 | 41.0% | 0 | 0 | 349.6 | 634.2 | 0.0 | 55.4 | 30.4 | pass |
| ath_rungen | 12,296 | 0 | 1,736 | 41.3% | 0 | 0 | 508.6 | 698.6 | 0.0 | 68.0 | 30.4 | pass |
| ath_dispatch | 10,061 | 0 | 1,409 | 42.5% | 0 | 0 | 406.0 | 665.2 | 0.0 | 42.9 | 30.3 | pass |
| ath_ingest | 15,581 | 3 | 3,153 | 43.8% | 0 | 0 | 35.1 | 489.7 | 0.0 | 60.3 | 7.9 | pass |
| ath_regs | 19,102 | 0 | 2,569 | 42.9% | 0 | 0 | 255.0 | 640.2 | 0.0 | 46.0 | 35.9 | pass |
| ath_keygen | 13,457 | 0 | 1,585 | 43.3% | 0 | 0 | 537.1 | 722.8 | 0.0 | 58.4 | 34.1 | pass |
| ath_batch | 4,496 | 0 | 592 | 41.9% | 0 | 0 | 533.8 | 726.0 | 0.0 | 29.0 | 11.8 | pass |
| ath_hit_gather | 16,155 | 0 | 2,209 | 42.7% | 0 | 0 | 330.3 | 629.6 | 0.0 | 42.0 | 31.3 | pass |
| ath_hit_store | 3,320 | 6 | 1,938 | 36.1% | 0 | 0 | 1045.0 | 1356.3 | 0.0 | 54.7 | 16.6 | pass |
| ath_hit_drain | 9,688 | 0 | 1,266 | 42.9% | 0 | 0 | 495.6 | 706.3 | 0.0 | 51.0 | 29.6 | pass |
<!-- pnr table end -->

ath_ingest passes with +35.1 ps of setup at WC, its worst path running from its reset
input (the block's reset flip-flop, which gates the heads' valids) through the round robin
to `o_admit`, and +7.9 ps of hold at BC against the 200 ps that its store write port holds
for.

`make pnr-sta` times the assembled FP32 block from the thirteen routed netlists with their
parasitics and finds no negative slack: setup +255.0 ps at WC and +1,072.5 ps at BC, and
hold +7.6 ps at WC and +12.3 ps at BC, ports included. Between units, hold is worst with
+20.7 ps at BC (rungen's output register into the run memory's bank 0 write data) and
+82.5 ps at WC. The worst setup path between units has +393.5 ps at WC and is the path
through which a slot grant holds a save (review row H7), from the key generator through
the batch unit and ath_ingest into the save writer. The path from the context states
through the round robin has +785.4 ps at WC. The same run gives what the block's ports
ask of the surroundings, counted from the edge at `i_clk`: inputs held until 178.9 ps at
WC and 111.8 ps at BC (`i_axi_rvalid` the latest), and outputs changing from 290.2 ps at
WC and 155.3 ps at BC (`o_apb_prdata` the earliest). The outputs that the units gate
with their reset no longer change first.

<!-- pnr fp16 table start -->
The FP16 build's units whose RTL depends on the build, each laid out on its own by `make pnr PAYLOAD_FP16=1` (OpenROAD flow, ASAP7, 2,604 ps clock, corners WC and BC). Slack in ps.

| Unit | Cells | Macros | Area (um^2) | Utilization | DRC | GR overflow | Setup WNS WC | Setup WNS BC | Setup TNS | Hold WNS WC | Hold WNS BC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ath_store | 15,084 | 16 | 15,284 | 47.5% | 0 | 0 | 269.4 | 605.3 | 0.0 | 68.2 | 13.0 | pass |
| ath_ingest | 17,387 | 3 | 3,180 | 42.0% | 0 | 0 | 32.9 | 475.5 | 0.0 | 63.3 | 5.3 | pass |
| ath_dispatch | 11,267 | 0 | 1,496 | 42.7% | 0 | 0 | 527.9 | 726.5 | 0.0 | 45.5 | 28.8 | pass |
| ath_regs | 18,944 | 0 | 2,554 | 42.8% | 0 | 0 | 208.2 | 697.1 | 0.0 | 52.5 | 34.2 | pass |
<!-- pnr fp16 table end -->

ath_ingest's FP16 layout above is from the final RTL and gave the same figures as before
(+32.9 ps of setup at WC and +5.3 ps of hold at BC, 37 minutes). The FP16 ath_store,
ath_dispatch and ath_regs rows are from layouts of the RTL before the units gated their
outputs with their reset, and were not redone. ath_store's RTL did not change, while
ath_dispatch and ath_regs gained the reset gate and dispatch's bypass share fix. Their
earlier layouts are not in this checkout, so `make pnr-sta PAYLOAD_FP16=1` was not run
on the final RTL.

On the RTL before, `make pnr-sta PAYLOAD_FP16=1` timed the assembled FP16 block from
these four and the FP32 build's other nine of that RTL: setup +303.1 ps at WC and
+1,066.8 ps at BC. Every path between units meets hold, the worst again with +20.7 ps at
BC and +82.5 ps at WC (rungen into the run memory, which both builds share). The worst
setup path between units has +499.5 ps at WC, from the key generator through the batch
unit and ath_ingest into the save writer (review row H7), and the context-state path through the round robin has +864.5 ps. Hold fails at
13 output ports at WC (worst -71.4 ps) and 15 at BC (worst -64.7 ps), all from the top's
reset flip-flop, as in the FP32 build of that RTL. The ports ask inputs held until
174.4 ps (WC) and 109.1 ps (BC), and outputs change from 147.7 ps (WC) and 71.3 ps (BC).

### Release 1.4

Release 1.4's layouts passed all thirteen units and the FP16 build's four. ath_store took
2 hours and 15.9 GB in detailed routing on a machine shared with other layouts, and
ath_runmem was stopped twice by the out-of-memory killer in detailed routing, at 8.3 and
10.6 GB, while other layouts ran beside it. `make pnr-sta` was clean in both builds: FP32
setup +235.2 ps at WC and +1,061.6 ps at BC and hold +57.9 ps at WC and +7.0 ps at BC,
FP16 setup +262.9 ps at WC and +1,066.1 ps at BC and hold +62.9 ps at WC and +9.7 ps at
BC, with the worst hold between units +33.2 ps (FP32) and +42.9 ps (FP16) at BC.

ath_ingest's store write port holds for 200 ps at BC. The flow repairs hold on global-route
parasitics, and detailed routing took about 27 ps back on that port in three layouts, so
the unit repairs with a 40 ps margin (`syn/config.mk`). The budget covers the store's
need, because the store's macros take their clock late through its own tree. Registering
the write port inside the store was not tried. ath_runmem repairs with 40 ps too, chosen
while an earlier block timing script dropped each unit's wire from its clock port to its
clock tree roots. `make pnr-sta` reads each unit's parasitics under the top-level net above
its port and joins them through the top-level nets, which have no wire of their own. The
top's reset flip-flop has an ideal clock and the top-level wires only pin loads, because
the glue is not laid out.

The FP16 build's units go to a work folder of their own with `make pnr PAYLOAD_FP16=1`,
which lays out only ath_store, ath_ingest, ath_dispatch and ath_regs, whose RTL depends on
the build. `make pnr-sta PAYLOAD_FP16=1` links the other nine units' FP32 layouts into that
folder and times the FP16 block from them. The FP16 store's die is 168 x 214 um against
the FP32 store's 234 x 214 um.

The gate-level checks ran on the netlists of both builds from the flow's synthesis step.
`make gate-reset` (Icarus, ASAP7 cell models, every flip-flop starting at X) passes on
both: every control output, the hit ports' among them, is low from the first edge with
`i_rst_n` low through the first cycle after reset and known from then on, each TLAST is low
whenever its TVALID is, the ID register reads 0x4154_0105 and CONFIG bit 0 matches the
build. It passes as well on the netlists of both builds with ath_ingest and ath_dispatch
named in `SYNTH_KEEP_MODULES` too (`GATE_KEEP=1`), which flattens their own submodules into
them. The build of the reset testbench stops on a block input that it leaves unconnected.

The gate-level testbench reads every observation point of the specification at a port of a
unit that drives or takes it (`dv/gate/tb_gate_rsu.sv`). For example `kg_in_data` is the
key generator's `i_data` and `free_slot` is dispatch's `o_free_slot`. The units it reads
(ath_ingest, ath_keygen, ath_batch, ath_dispatch, ath_hit_gather and ath_hit_drain) stay
modules of their own in the block's netlist, and a module's ports keep their names and the
bit order of their declaration through synthesis, so no net has to be placed by hand and
the order needs no proof. Yosys maps the cells to their Liberty functions without
flattening these modules. The mapping step stops if one of the units is missing, and the
wrapper stops on a port whose width is not the testbench type's. The three per-context
points (`occupancy`, `hits_held` and `ctx_state`) are unpacked arrays, which the front end
flattens into one port vector with context 0 in the top bits. A copy of the wrapper with
the contexts of all three reversed stops `smoke` at its first context state check. The FP16
build's key generator takes the widened floats on `i_data` as in the RTL, so both builds
share the wrapper.

On this release's final netlists, `make gate-sim` passes on seed 1 with `smoke`,
`random_traffic`, `treelet_corners`, `dirkey_corners`, `hit_one_key`, `hit_stream`,
`hit_disable`, `hit_abort_save`, `hit_state_edge`, `hit_ray_mixed`, `dual_tdest`,
`dual_throughput`, `dual_reset_mid`, `dual_wrong_port`, `reset_one_edge` and
`reset_edge_command` on the FP32 netlist, and with `smoke`, `fp16_rounding_ports`,
`fp16_round_trip`, `fp16_nan_rays`, `dual_fp16_full_rate` and `reset_one_edge` on the FP16
netlist (`PAYLOAD_FP16=1`), with the final testbench. The mapping took 35 to 44 s, the
Verilator build 2 to 4 minutes and `random_traffic` 14 s. No other top-level test was run
on these netlists.

## Known issues

- Three of the FP16 build's four unit layouts (ath_store, ath_dispatch and ath_regs) were
  not redone on the final RTL, so `make pnr PAYLOAD_FP16=1` and `make pnr-sta
  PAYLOAD_FP16=1` have not run on it. ath_dispatch and ath_regs changed after those
  layouts (the reset gate on their outputs, and dispatch's bypass share). On the RTL
  before, the FP16 block failed hold at the outputs that the top's reset flip-flop then
  gated (-71.4 ps at WC, -64.7 ps at BC), the failure that the reset gates inside the units
  removed from the FP32 block. ath_store's FP32 layout alone took 72 minutes and most of
  the machine's memory.
- ath_ingest's own layout has +35.1 ps of setup at WC (FP32, from its reset input through
  the round robin to `o_admit`) and +32.9 ps (FP16), against +212.3 ps in release 1.4, with the block's port
  budgets on both ends. These outputs feed the context unit and the counters in the same
  cycle, so they were not registered. In the assembled block the real neighbours leave
  the context-state path +785.4 ps (FP32) and the H7 path +393.5 ps. The FP16 block gave
  +864.5 ps and +499.5 ps on the RTL before the units' reset gates.
- The top-level model places every move at the heads on the head that `in_move` names, but
  it checks the round robin only against input heads that hold a ray to discard, because it
  does not decide whether a waiting ray could have taken a slot. A FLUSH is checked against
  restored records only for the oldest waiting record that the restore head had surely
  taken.
- A FLUSH marker follows every earlier ray, so it waits for a ray that its quota holds at
  either input, and later markers wait behind it. The specification states this, and
  `dual_abort_save_other_waits` shows a FLUSH waiting 400 cycles.
- The block's timing from routed units (`make pnr-sta`) has no top-level parasitics. The
  top's glue is not laid out, so its reset flip-flop is timed with an ideal clock, and the
  wires between units carry only pin loads. The worst hold path between units is +20.7 ps
  at BC in the FP32 build (rungen's output register into the run memory's bank 0 write
  data). A reset flip-flop per unit, which would put every reset path on a unit's own clock
  tree, was not tried.
- ath_runmem repairs hold with a 40 ps margin (`syn/config.mk`), chosen while
  `make pnr-sta` timed its register-to-macro paths about 9 ps short of the unit's own
  report. The difference came from the block timing script, which dropped every unit's
  wire from its clock port to its clock tree roots. It now joins the units' parasitics
  through the top-level nets. This release's layout of the unit has +27.6 ps of hold at BC.
  The unit was not laid out again with a 20 ps margin.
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
  Liberty functions of its cells, mapped by Yosys. `make gate-reset` runs the cell
  models themselves in Icarus.
- Storage is 384.9 bits per slot in the FP32 build, 24.9 above the specification's limit
  of 360 (737,280 bits), and no arrangement of the same structures meets it. Memories
  exactly as wide and deep as their data (2,048 payloads of 282 bits, two key banks of
  1,024 x 46, 2,048 free-list entries of 11 bits and 256 hit records of 170 bits) already
  take 737,792 bits before any flip-flop, and the least tiling of the platform's macros,
  with a two-port hit store, takes 738,816. The build's macros hold 763,392 bits, because
  the stock widths round each word up, and its 24,826 flip-flops come on top. The ray path
  alone holds 358.8 bits per slot, 2,526 bits under the limit, and the hit path adds 26.1
  (53,464 bits, within its own budget of 56,000). `make synth` reports the miss and fails
  on it. The FP16 build meets the limit.
- With 16 shader IDs per context the hit path takes 0.876 hits per cycle, against 0.969
  with eight (the target's case). The 64 keys of four contexts need more than 32 bins, so
  nearly every batch is handed over by BINS at 40 to 60 hits, and each hand-over costs up
  to two input cycles in the gather and a batch switch of five cycles in the drain.
- `make gate-sim` runs a list of top-level tests on one seed (see "Layout"), not the whole
  suite. Its testbench needs ath_ingest, ath_keygen, ath_batch and ath_dispatch to stay
  modules in the block's netlist, which the flow does because each is above the platform's
  minimum keep size. The X that `make gate-reset` once found after reset on a netlist with
  ath_ingest and ath_dispatch named in `SYNTH_KEEP_MODULES` as well came from a reset
  testbench that left the second ray input unconnected. The floating `i_ray1_tvalid`
  reached input 1's buffer valid flip-flop (`g_input[1].u_buffer.head_valid_r`) at the
  first edge after reset, and from there the packet and write channel valids, on either
  netlist structure. The testbench now drives every input and stops on an unconnected one,
  and both structures pass (`make gate-reset GATE_KEEP=1` runs the kept one).
- Mutant row 66 is proved equivalent with sby after Yosys `equiv_make`
  (`dv/mutants/sby.txt`), not with eqy like the others. Row 66 is proved through a
  harness that holds DIR_BITS of every context in 1 to 5, as the register file does. That
  is more than the key generator's own assertion, which holds only for rays in direction
  mode, and without it the internal direction key of an origin-mode ray differs for
  DIR_BITS 6 or 7. The proof starts every flip-flop at zero, as eqy does.
- The key generator always runs five division steps and keeps the top b bits of the
  quotient, which gives the same bin as b steps. The two-step stage was timed on its own
  at 1,097 ps at WC after synthesis (`doc/design/keygen.rst`).
- A save waits for a ray that takes a slot in the cycle it would complete (review row
  H7). That path runs from the batch unit's ready through the key pipeline's ready chain
  and the input's slot grant into the context unit's state, across four units.
  `make pnr-sta` from the routed units gives it +393.5 ps at WC in the FP32 build, and
  gave +499.5 ps in the FP16 build on the RTL before the units' reset gates.
- With one bypass context whose rays have random octants, throughput is 0.417 rays per
  cycle, because bypass packets are then about one ray long and may start only once
  per 48 sorted rays. With coherent bypass rays it is 0.535.
- With timeout 1,000 at full input rate, batches close by timeout at about 964 rays,
  not full, because the input stalls for a few percent of the cycles while bank 0
  fills. Throughput is 0.467.
- A save raises the close-to-dispatch figure from 2,271 to 2,981 cycles on the same
  traffic, because the save writer takes a diverted ray only every three cycles. Both
  are inside the bound.
- A SAVE that closes a batch holding 1,000 rays of the saving context delays the next
  batch by 1,926 cycles, so a full batch of another context behind it has its last ray
  out 4,160 cycles after its close, 660 above the 3,500-cycle target, with neither the
  packet output nor the write channel backpressured (review row F2). A 48-byte record
  takes three W beats of the 128-bit master, so this follows from the bus width, and the
  specification states the bound only for batches that no save delays.
- The top-level FP16 test `fp16_bypass_skid` sends bypass rays at full rate beside sorted
  traffic, so reads meet writes that wait in the store's skid, but it cannot see from the
  ports whether a given read was served from a skid entry. It fails unless some bypass
  rays are taken at the shortest delay after their write while a sorted batch dispatches,
  which a skid read needs. The store's own testbench checks 4,142 reads from a skid entry
  in the FP16 build.
- In the FP16 build, dispatch keeps singles in its five-entry beat buffer. Keeping the
  binary16 words there would save about 640 flip-flops, but it would put the widening on
  the output path.
- Verilator inlines a module's function or task at every call site, so the top-level
  testbench keeps its shared functions as static class methods, compiled once, and sends
  its repeated table writes from one call site. That brought its C++ from 1.11 to 0.66
  million lines. The largest test functions are now `treelet_write_rules`,
  `treelet_grid_rules` and `dirkey_write_rules` at about 16,000 lines each. Tasks that
  wait stay in the module, because as class methods they changed the order in which the
  tests draw random numbers and with it their figures on the same seed.
- Flip-flops above their unit budgets in the plan: ath_ctx 4,694 (budget 2,500, the two
  engines' record buffers), ath_dispatch 1,785 (budget 1,200). Release 1.4's ray path
  total of 18,547 was within its budget of 23,040. The block now has 951 more flip-flops
  than release 1.4 (24,826 against 23,875 in `make synth`), 858 of them in ath_ingest, and
  the plan budgeted about 1,000 for the second input.
- The merge tree's counted permutation (counts, tokens and ties) is bounded at depth 10
  and its progress at depth 20, because abc pdr and k-induction did not converge on
  them in 14 to 29 minutes. The free list is unbounded only at 16 slots. See
  `doc/formal.rst`.
- When a context starts or stops admitting rays, the input unit holds every headroom
  grant in that cycle and the next, until its headroom flags have caught up, also when
  the change frees reserved slots. Contexts below their own minimum still get slots. The
  specification now states this, and a ray that waits in those cycles counts for the wait
  term of PRESSURE, so an open batch that has stopped growing for 16 cycles can close then.
  This costs at most two slot grants per state change and was not measured.
- CI runs every test on seed 1 only. The final testbench and RTL ran the whole suite on
  seed 1, and the tests that changed with them on seeds 1 to 3. On the testbench and RTL
  before, `make regress` ran the whole suite of both builds (156 FP32 and 42 FP16 tests,
  unit tests included) on seeds 1, 2, 3 and 7 and every run passed (792 runs, 0 failed). Seeds 4 and 5 passed
  (396 runs) on the testbench before its last change, the short-burst rule of the save
  model. `bypass_state_change` passed seeds 1 to 40 after that change, `reset_one_edge`
  seeds 1 to 40 (FP32) and 1 to 12 (FP16) and `reset_edge_command` seeds 1 to 8 before
  it. The release 1.4 regressions reached seed 17 on the top-level tests.
- The scoreboard places a bypass packet among dropped and diverted sorted rays by the
  order of their slot frees, because a bypass ray can wait in dispatch after its take while
  sorted rays pass it (interface specification, "Packets"). It does not restart its share
  count at a dropped or diverted bypass ray, as the block does, so the check is looser
  there. It skips the check when every ray of the batch ahead of the bypass packet was
  dropped or diverted and the batch's last ray has not yet left the sorted stream.
  `reset_one_edge` alone hardly reaches the share: on a copy of the RTL with the share
  planted at 24 rays it passed seeds 1, 2, 20 and 23, while `throughput_bypass` and
  `random_traffic` failed.
- `reset_one_edge` reads every register that has a reset value (108 of them) after each
  of its seven one-edge resets, and fails unless each register it can follow held another
  value at some reset. In the rounds in traffic the models do not know SAVE_RECORDS during
  a save, the IRQ_STATUS bits other than CMD_ERROR, or STATUS bits 8 to 12 and HIT_STATUS
  bits 16 and 17, and some counters are often still 0 before the reset, so for those the
  directed case is the readback that can fail. Its check of the cycle in which the probe
  read starts checks the stimulus, not the block.
- Verilator 5.052 can evaluate a `case` selector that calls `$urandom` once per item (a
  four-way `case ($urandom % 4)` took its items 25%, 18%, 14% and 42% of the time), so
  every testbench draws into a variable before the case. Nothing in CI stops the pattern
  from coming back. With uniform draws `treelet_random` makes fewer large boxes and on
  seed 1 no longer reaches overlapping entries by itself. `treelet_corners`, which the
  test plan names for them, and four other treelet tests still reach them.