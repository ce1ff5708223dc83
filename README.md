# Atherstone-RSU

Atherstone-RSU is a ray stream reorderer for the ray-tracing block of a mobile GPU's
shader cluster. It sits between the shaders and the traversal unit, takes one ray per
cycle, keeps the 282-bit payloads in 2,048 SRAM slots and sorts batches of up to 1,024
rays by context, direction octant and the Morton code of their origins. Rays leave in
packets of up to 16 that share a context, an octant and a neighbourhood, so the
traversal unit's BVH fetches stay coherent. A context can be saved to memory and
restored later, under the same or another context number, through a 128-bit AXI4
master.

```
 rays (AXI4-Stream) ──► ath_ingest ──payload──► ath_store (4 banks) ◄──read── ath_dispatch ──► packets (AXI4-Stream)
                          │  slot, fields                                   ▲    │
                          ▼                                                 │    └─► slots freed
                       ath_keygen ──► ath_batch ──► ath_rungen ──► ath_runmem bank 0 (runs of 16)
                       (4 stages)      │  bypass FIFO (32)            │ read scheduler, 8 leaf buffers
                                       │                              ▼
                                       │                          ath_merge (7 cells, 8-way)
                                       │                              │ pass 1 ─► bank 1 (runs of 128)
                                       └──────────────────────────────┴ pass 2 ─► ath_dispatch
 APB4 ──► ath_regs ──► ath_ctx (context states, close markers)
                          ├─ ath_ctx_save: diverted rays ──► 48-byte records ──► AXI4 AW, W, B
                          └─ ath_ctx_restore: AXI4 AR, R ──► records ──► ath_ingest restore port
```

## Features

- AXI4-Stream ray input and packet output at one ray per cycle, 256-bit TDATA and
  26-bit TUSER.
- Exact float-to-cell quantization with a per-context exponent and base, no
  multiplier, NaN and infinity handling, 35-bit keys.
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
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net, and no combinational path from an input port to an output port |
| `make mutants` | Deliberate one-line faults in copies of the RTL, each run against its test |
| `make coverage` | Line and branch coverage of the RTL over every test, with the cover points |
| `make formal` | SymbiYosys proofs of the merge cell, the merge tree and the free list |
| `make synth` | OpenROAD flow synthesis and floorplan on ASAP7, then the port path check and the storage report (needs `FLOW_HOME`, outside CI) |

The test command is `make test`. `.ci/run` installs what is missing and runs lint,
elab, formal, mutants, coverage and test, which took 33 minutes on 8 cores.
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and Yices,
eqy and Python 3 with NumPy are needed.

## Measured results

All simulation figures are from seed 1 and are printed as `MEASURE` lines by the
named test.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 16,384 rays from random contexts, full input rate, threshold 1024, no output backpressure | at least 0.45 rays per cycle | 0.466 | `make test` (`top-test-throughput`) |
| The same with one bypass context, its rays coherent | | 0.534 | `make test` (`top-test-throughput_bypass`) |
| The same with timeout 1,000 | | 0.467 | `make test` (`top-test-throughput_timeout`) |
| Largest cycles from a batch's close to its last dispatch, no backpressure | at most 3,500 | 2,286 (throughput), 2,498 (bypass), 2,262 (random traffic) | `make test` |
| The same with a save running, write channel always ready | at most 3,500 | 2,951, against 2,281 for the same traffic without the save | `make test` (`top-test-save_dispatch_bound`) |
| Random traffic batches that met output backpressure (no bound applies) | | 3,375 | `make test` (`top-test-random_traffic`) |
| Save and restore rate, memory at full rate | one ray every three cycles | save 1.000 W beats per cycle, restore 3.00 cycles per record | `make test` (`top-test-restore_rate`) |
| Pass 1 and pass 2 of a 1,024-pair batch, random keys | about 1,024 plus a small latency | 1,079 and 1,088 cycles | `make test-ath_runmem` |
| Storage per slot | at most 360 bits | 357.6 bits: 714,240 macro bits and 18,085 flip-flops | `make synth` |
| Input-to-output port paths | none | none | `make elab`, `make synth` |
| Clock at the ASAP7 slow corner | 384 MHz | 590 MHz after floorplan (ideal clock, wire-load models only) | `make synth` |
| RTL line and branch coverage | 90% | 99.8% of lines, 99.3% of branches, no exclusions | `make coverage` |
| Mutants | every row killed or proved equivalent | 36 of 38 killed, 2 proved equivalent by eqy (sat strategy, depth 10) | `make mutants` |
| Merge cell proofs at 4-bit keys | | sortedness, counted permutation and progress unbounded | `make formal` |
| Merge tree proofs at 4-bit keys | | sortedness unbounded; counts, tokens and ties bounded at depth 10; progress within 6 cycles, bounded at depth 20 | `make formal` |
| Free-list conservation | | unbounded from reset at 16 slots; 2,048 slots bounded at depth 16 from a reachable state | `make formal` |

Flip-flops per unit from `make synth`: ath_ctx 4,683 (save writer and restore reader
included), runmem 2,487, rungen 1,859, merge 1,771, dispatch 1,771, store 1,475, ingest
1,308, regs 1,098, batch 726, keygen 538, and 369 that the flow flattened into the top.

## Known issues

- `make pnr` has not been run: there is no placement, routing, DRC or gate-level check
  yet. Timing is only from the floorplan stage of `make synth`, with an ideal clock and
  no wire parasitics.
- Storage is 357.6 bits per slot against the 360-bit limit, a margin of about 4,900
  bits for everything that layout or later features add.
- With one bypass context whose rays have random octants, throughput is 0.417 rays per
  cycle, because bypass packets are then about one ray long and may start only once
  per 48 sorted rays. With coherent bypass rays it is 0.534.
- With timeout 1,000 at full input rate, batches close by timeout at about 964 rays,
  not full, because the input stalls for a few percent of the cycles while bank 0
  fills. Throughput is 0.467.
- A save raises the close-to-dispatch figure from 2,281 to 2,951 cycles on the same
  traffic, because the save writer takes a diverted ray only every three cycles. Both
  are inside the bound.
- Flip-flops above their unit budgets in the plan: ath_ctx 4,683 (budget 2,500, the two
  engines' record buffers), ath_dispatch 1,771 (budget 1,200). The block total of 18,085
  is within its budget of 23,040.
- The merge tree's counted permutation (counts, tokens and ties) is bounded at depth 10
  and its progress at depth 20, because abc pdr and k-induction did not converge on
  them in 14 to 29 minutes. The free list is unbounded only at 16 slots. See
  `doc/formal.rst`.
- The top-level testbench accepts either outcome for rays within 32 cycles of a
  context state change, and checks bypass packets that end early only loosely.
  CNT_RAYS_DROPPED after a save write error and after a stopped restore is checked
  only within a range. Requests that meet in one cycle are tested in the unit
  testbenches, not at the top.
- CI runs every test on seed 1 only. The save and restore tests were also run on seeds
  2 and 3.
