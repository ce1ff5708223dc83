Atherstone-RSU test plan
========================

We verify the reorderer at two levels. Each unit has its own self-checking testbench
(``dv/unit/<unit>``, run by ``make test-<unit>``) with a reference model of that unit.
The top-level testbench (``dv/top``) is built once and runs one test per ``+test=NAME``
(``make top-test-NAME``). Its scoreboard models the whole block and checks the ports
and the observation points of ``doc/interface.rst`` in every cycle, so every top-level
test checks ordering, payloads, packets, batch sizes and close causes, the slot
invariant, register reads and the idle AXI master, whatever it was written for.
``make test`` runs all of them with seed 1.

``make coverage`` builds the same testbenches with Verilator line and branch coverage,
runs every test once with the same seed and plusargs, merges the data with
``verilator_coverage`` and reports the RTL figures. The report is written to
``build/coverage/report.txt``.

Verification items
------------------

Normal operation comes first, then the special cases. Unit tests are named by their
make target and top-level tests by their ``+test`` name.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Both streams follow AXI4-Stream rules: valid is held, the beat does not change
       while stalled, no X on a handshake
     - Packet sink and scoreboard in every top-level test. ``random_traffic`` and
       ``reset_mid`` add random backpressure and input gaps
   * - Every admitted ray leaves once, with TDATA, ray ID, context and flags [3:0] as
       received, flag [4] set for a NaN and flags [7:5] holding the octant
     - Scoreboard in every top-level test
   * - Keys: octant from the sign bits, exact cells for every float (denormals, ±0,
       infinities, values far off the grid), Morton interleave, NaN key
     - ``test-ath_keygen`` (boundary sweep, specials, random floats), ``corner_octant``,
       ``corner_far`` and the four ``cells_*`` runs, which compare the block with keys
       from ``dv/scripts/cells.py``. ``cells_spec_examples`` holds the examples of the
       specification
   * - A configuration write applies to rays that enter keygen after it
     - ``test-ath_keygen`` (configuration changes between items)
   * - A batch leaves in key order and equal keys keep their arrival order
     - Scoreboard on the sorted stream, ``identical_1024``, ``test-ath_rungen``,
       ``test-ath_merge``, ``test-ath_runmem``
   * - Batch closes by FILL, MARKER, STANDING, PRESSURE and TIMEOUT, counted under the
       highest-priority cause
     - Scoreboard (size and cause of every batch). ``identical_1024`` and ``throughput``
       (fill), ``smoke`` and ``flush_after_last`` (marker), ``abort_after_last`` and
       ``abort_pass2_stalled`` (standing), ``pressure_stall`` and ``quota_max``
       (pressure), ``timeout_one`` and ``throughput_timeout`` (timeout). Several causes
       in one cycle only in ``test-ath_batch`` (collisions)
   * - A marker that finds the batch empty is dropped, and THRESHOLD written below the
       open count closes the batch with its next ray
     - ``test-ath_batch`` (markers and the random cases). ``abort_output_held`` and
       ``throughput`` also meet an empty batch
   * - Pressure, standing and timeout act only while the batch fills the sort memory,
       so one pressure episode closes one batch
     - ``test-ath_batch`` (timeout_bank_busy, pressure_episode), ``throughput_timeout``,
       ``pressure_stall``
   * - Sorted packets end on a context, octant or Morton prefix change, at 16 rays, at
       the batch end and before a ray that is not output
     - Scoreboard TLAST model, ``test-ath_dispatch``, ``identical_1024`` (64 full
       packets), ``random_traffic`` (PREFIX 1 to 9)
   * - Bypass rays keep their order, bypass packets follow their own end rules, and a
       streaming batch gives bypass at most one packet per 48 sorted rays
     - Scoreboard, ``test-ath_dispatch`` (bypass_share_full_batches), ``test-ath_batch``
       (bypass), ``random_traffic``, ``throughput_bypass``
   * - The fate of a ray is taken from its context state at dispatch
     - ``test-ath_dispatch`` (fates_full_rate, states_changing, which include SAVING),
       ``abort_after_last``, ``abort_pass2_stalled``, ``abort_output_held``
   * - Command table, refused and illegal commands, CMD_ERROR
     - ``test-ath_ctx`` (command_table, illegal_commands), ``registers``
   * - Close markers keep command order behind earlier rays, and a waiting flush
       absorbs the next one
     - ``test-ath_ctx`` (marker_order), ``test-ath_ingest`` (marker_ordering),
       ``flush_after_last``, ``abort_after_last``
   * - An abort completes only when its marker is taken, its context holds no slot and
       dispatch holds none of its rays
     - ``test-ath_ctx`` (abort_completion), ``abort_after_last``,
       ``abort_pass2_stalled``, ``abort_output_held``
   * - Rays of a disabled or aborting context are discarded at the input, counted and
       flagged, and never stall the stream
     - ``test-ath_ingest`` (discard_disabled_aborting), ``reset_mid``
   * - Quotas: the admission rule, reservations by active contexts only, refused quota
       writes, a quota lowered below the occupancy
     - ``test-ath_ingest`` (quota and reservation cases), ``quota_max`` with the
       scoreboard's maximum and reservation checks, ``test-ath_regs`` (refused writes)
   * - Free plus occupied slots equal 2,048 in every cycle
     - Scoreboard in every top-level test
   * - A store read returns the newest payload, also when its write still waits or is
       accepted in the same cycle
     - ``test-ath_store`` (read after write via skid, follow every write)
   * - Registers: reset values, access kinds, byte strobes, legal ranges, PSLVERR, RW1C,
       counters, clear against event, set against clear, ``o_irq`` timing
     - ``test-ath_regs``, ``registers``
   * - Reset: no port offers or accepts a transfer in reset, both ports work in the
       first cycle after it, and every register is back at its reset value
     - ``reset_mid`` and the reset case of every unit test
   * - The idle AXI master keeps its valids low, its other outputs at zero and BREADY
       and RREADY high
     - ``tb_top`` check in every cycle of every top-level test
   * - Stream and restore input share ingest round robin
     - ``test-ath_ingest`` (round_robin_arbitration), with the restore input driven by
       the testbench. Not covered at the top level
   * - At least 0.45 rays per cycle, and every ray out within 3,500 cycles of its
       batch closing
     - ``throughput``, ``throughput_bypass``, ``throughput_timeout``. The bound is also
       checked in ``random_traffic`` without backpressure
   * - At most 360 bits of SRAM and flip-flops per slot
     - Not covered by simulation. It needs ``make synth``, which ``make test`` and
       ``make coverage`` do not run
   * - Save and restore: records, bursts, write and read errors, SAVE_RECORDS and
       RESTORE_RECORDS
     - Not covered. The engines are not built in this release, and only their refusal
       and their register reads are tested. Planned cases: a save completes only after
       its last write response, with the last ray held at the writer; an error on a
       middle beat of a restore admits exactly the records before it and RESTORE_RECORDS
       says how many; SAVE_RECORDS after a save of 300 rays of which some went out
       first; errors on the first and a middle burst with several outstanding, then a
       new save and restore at once; a memory that serializes reads and writes with a
       full store

Cover points
------------

The cover points are ``cover property`` statements in two testbench files that only the
coverage build compiles. ``dv/coverage/tb_cover_top.sv`` is bound into ``ath_rsu`` and
``dv/coverage/tb_cover_batch.sv`` into ``ath_batch``, so the batch points count in
``test-ath_batch`` as well as in the top-level tests. The counts are the hits summed
over every run of ``make coverage`` (seed 1), taken from the merged coverage data.

.. list-table::
   :header-rows: 1
   :widths: 28 47 12 13

   * - Name
     - What it shows
     - File
     - Count
   * - ``cp_close_fill``
     - A batch closes by FILL
     - top
     - 54
   * - ``cp_close_fill_1024``
     - A batch of 1,024 rays closes by FILL
     - top
     - 54
   * - ``cp_close_marker``
     - A batch closes by MARKER
     - top
     - 24
   * - ``cp_close_timeout``
     - A batch closes by TIMEOUT
     - top
     - 18
   * - ``cp_close_pressure``
     - A batch closes by PRESSURE
     - top
     - 6
   * - ``cp_close_standing``
     - A batch closes by STANDING
     - top
     - 1
   * - ``cp_close_several_causes``
     - Two or more close causes hold in the closing cycle
     - batch
     - 210
   * - ``cp_marker_on_empty_batch``
     - A close marker finds the batch empty
     - batch
     - 41
   * - ``cp_threshold_below_count``
     - THRESHOLD is at or below the count of the open batch
     - batch
     - 1
   * - ``cp_batch_waits_for_bank``
     - A non-empty batch waits while the sort memory is busy (cycles)
     - batch
     - 150,640
   * - ``cp_bypass_full``
     - The bypass FIFO holds 32 rays (cycles)
     - batch
     - 4,423
   * - ``cp_store_full``
     - Every slot is held (cycles)
     - top
     - 475
   * - ``cp_alloc_wait``
     - A ray starts waiting at the input for a slot or quota
     - top
     - 7
   * - ``cp_quota_wait``
     - A ray waits with more than 1,024 slots free, so on its quota (cycles)
     - top
     - 697
   * - ``cp_input_stall``
     - Ray TVALID high and TREADY low (cycles)
     - top
     - 85,413
   * - ``cp_output_stall``
     - Packet TVALID high and TREADY low (cycles)
     - top
     - 7,692
   * - ``cp_packet``
     - A packet ends (TLAST beat transferred)
     - top
     - 9,338
   * - ``cp_full_packet``
     - A 16-ray packet ends
     - top
     - 3,863
   * - ``cp_prefix_break``
     - A sorted packet ends only because the Morton prefix changes
     - top
     - 1,293
   * - ``cp_bypass_in_batch``
     - A bypass ray is taken while a sorted batch streams
     - top
     - 3,236
   * - ``cp_drop_input``
     - A ray is discarded at the input
     - top
     - 284
   * - ``cp_drop_dispatch``
     - A ray is dropped at dispatch
     - top
     - 1,115
   * - ``cp_drop_both``
     - Drops at the input and at dispatch in the same cycle
     - top
     - 25
   * - ``cp_nan_ray``
     - An admitted ray holds a NaN
     - top
     - 96
   * - ``cp_abort_done``
     - An abort completes
     - top
     - 3
   * - ``cp_cmd_error``
     - A command is refused
     - top
     - 3
   * - ``cp_apb_error``
     - An APB access ends with PSLVERR
     - top
     - 36
   * - ``cp_irq_rise``
     - ``o_irq`` rises
     - top
     - 2
   * - ``cp_reset_with_rays``
     - Reset is asserted with slots in use, after the first reset of the run
     - top
     - 1

``cp_store_full`` is hit by ``abort_pass2_stalled``, which sets WATERMARK to 0 so that
pressure cannot close the second batch early, and waits until every slot is held.

Code coverage
-------------

A line counts as covered when some run executed it, in any instance. A branch is one
arm of an ``if``, ``case`` or ``?:``, as Verilator marks them. The figures below come
from ``make coverage`` with seed 1 over all 10 unit tests and 21 top-level runs.

.. list-table::
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL (``rtl/*.sv``)
     - 1,344 of 1,347 (99.8%)
     - 577 of 582 (99.1%)
   * - ``rtl/ath_dispatch.sv``
     - 161 of 164 (98.2%)
     - 42 of 45 (93.3%)
   * - ``rtl/ath_freelist.sv``
     - 77 of 77
     - 34 of 36 (94.4%)
   * - Every other file
     - 100%
     - 100%

``rtl/ath_pkg.sv`` has no coverage points. The exclusions are listed with their reasons
in ``dv/coverage/exclusions.txt`` and printed in the report. They take 9 lines and 5
branches of ``rtl/ath_ctx.sv`` out of the totals, all of them save and restore paths
whose engine inputs are tied off in this release. Line 226 holds the RESTORE decision
itself, so a covered line is removed with the empty arm that would accept the command.

Open items
----------

* ``rtl/ath_freelist.sv`` lines 116 and 117: the ``?:`` arms that take a gathered slot
  in bypass mode (``gather_cnt_r`` at 1 or more while ``bypass`` is high) are never
  taken. We have not shown that they are unreachable, so they stay in the totals.
* ``rtl/ath_dispatch.sv`` lines 108 to 110: Verilator counts no hit on the three arms
  of ``fate_of``, although every output ray passes the FATE_OUT arm and
  ``test-ath_dispatch`` drives every context state. The arms end in ``return``, which
  we suspect leaves the function before the arm is counted. They stay in the totals as
  not covered.
* Save and restore are not covered, and the slot cost needs ``make synth``.
