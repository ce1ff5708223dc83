# Atherstone-RSU

Atherstone-RSU is a ray stream reorderer for the ray-tracing block of a mobile GPU's
shader cluster. It sits between the shaders and the traversal unit, takes one ray per
cycle, keeps the 282-bit payloads in 2,048 SRAM slots and sorts batches of up to 1,024
rays by context, direction octant and the Morton code of their origins. Rays leave in
packets of up to 16 that share a context, an octant and a neighbourhood, so the
traversal unit's BVH fetches stay coherent.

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
 APB4 ──► ath_regs ──► ath_ctx (context states, close markers)    AXI4 master (save and restore)
```

## Features

- AXI4-Stream ray input and packet output at one ray per cycle, 256-bit TDATA and
  26-bit TUSER.
- Exact float-to-cell quantization with a per-context exponent and base, no
  multiplier, NaN and infinity handling, 35-bit keys.
- Two-pass merge sort of key and slot pairs: four streaming merge stages make runs
  of 16, one 8-way look-ahead merge tree makes runs of 128 and then the batch.
- Batches close on a fill threshold, a close marker (flush or abort), a timeout,
  store pressure or a standing abort.
- Per-context quotas (reserved minimum and maximum), bypass FIFO for coherent rays,
  Morton-prefix packet breaks.
- APB4 registers with one interrupt and event counters. The C header is
  `sw/ath_rsu_regs.h`.

The specification is `doc/interface.rst`. Unit notes are in `doc/design/` and the
review table in `doc/design_review.rst`.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make test` | Every unit test and top-level test, ending in one `N passed, N failed` line |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | Deliberate one-line faults in copies of the RTL, each run against its test |
| `make coverage` | Line and branch coverage of the RTL over every test, with the cover points |
| `make formal` | SymbiYosys proofs of the merge cell, the merge tree and the free list |
| `make synth` | OpenROAD flow synthesis on ASAP7 (needs `FLOW_HOME`, outside CI) |

The test command is `make test`. `.ci/run` installs what is missing and runs lint,
elab, formal, mutants, coverage and test, which took 22 minutes on 8 cores. Verilator
5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, eqy and Python 3 with
NumPy are needed.

## Measured results

All figures are from seed 1. The rays-per-cycle and latency figures are printed as
`MEASURE` lines by `make test`.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 16,384 rays from random contexts, full input rate, threshold 1024, no output backpressure | at least 0.45 rays per cycle | 0.466 | `make test` (`top-test-throughput`) |
| The same with one bypass context, its rays coherent | | 0.534 | `make test` (`top-test-throughput_bypass`) |
| The same with timeout 1,000 | | 0.467 | `make test` (`top-test-throughput_timeout`) |
| Largest cycles from a batch's close to its last dispatch, no backpressure | at most 3,500 | 2,286 (throughput), 2,498 (bypass), 3,361 (random traffic) | `make test` |
| Pass 1 and pass 2 of a 1,024-pair batch, random keys | about 1,024 plus a small latency | 1,079 and 1,088 cycles | `make test-ath_runmem` |
| Storage per slot | at most 360 bits | 355.8 bits: 714,240 macro bits and 14,476 flip-flops | `make synth` |
| Clock at the ASAP7 slow corner | 384 MHz | 389 MHz after floorplan (ideal clock, no wire load) | `make synth` |
| RTL line and branch coverage | 90% | 99.8% of lines, 99.1% of branches | `make coverage` |
| Mutants | every row killed or proved equivalent | 26 of 30 killed, 4 proved equivalent by eqy (sat strategy, depth 10) | `make mutants` |
| Merge cell proofs at 4-bit keys | | sortedness and progress unbounded, counted permutation bounded at depth 10 | `make formal` |
| Merge tree and free-list proofs | | bounded: tree at depth 10 (progress 16), free list at depth 16 | `make formal` |

## Known issues

- Save and restore are not built. SAVE and RESTORE are refused with CMD_ERROR, and the
  AXI4 master stays idle. The rules for them are in the specification, but the review
  findings on save and restore (table rows 2, 3, 5, 6, 13 and 14) are not covered by a
  test.
- `make pnr` has not been run: there is no placement, routing, DRC or gate-level reset
  check yet. Timing is only from the floorplan stage of `make synth`, with an ideal
  clock and no wire load.
- With one bypass context whose rays have random octants, throughput is 0.417 rays per
  cycle, because bypass packets are then about one ray long and may start only once
  per 48 sorted rays. With coherent bypass rays it is 0.534.
- With timeout 1,000 at full input rate, batches close by timeout at about 964 rays,
  not full, because the input stalls for a few percent of the cycles while bank 0
  fills. Throughput is 0.467.
- The worst close-to-dispatch figure under random traffic with random contexts is
  3,361 cycles, close to the 3,500 bound.
- Flip-flops above their unit budgets: ath_store 2,600 (budget 1,900) and
  ath_dispatch 1,771 (budget 1,200). The block total of 14,476 is within its budget.
- The merge tree and free-list proofs are bounded, and the free-list proof starts from
  a reachable state after 2,046 allocations, not from reset, because the free list has
  no slot-count parameter for a small unbounded proof. See `doc/formal.rst`.
- The top-level testbench accepts either outcome for rays within 32 cycles of a
  context state change, and checks bypass packets that end early only loosely.
  Requests that meet in one cycle are tested in the unit testbenches, not at the top.
