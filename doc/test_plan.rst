Atherstone-RSU test plan
========================

We verify the reorderer at two levels. Each unit has its own self-checking testbench
(``dv/unit/<unit>``, run by ``make test-<unit>``) with a reference model of that unit.
The top-level testbench (``dv/top``) is built once and runs one test per ``+test=NAME``
(``make top-test-NAME``). ``make test`` runs all of them with seed 1.

Every top-level test runs the same checkers, whatever it was written for:

* The scoreboard models the whole block and checks the ports and the observation points
  of the interface specification in every cycle: ordering, payloads, packets, batch sizes and
  close causes, the slot invariant and every register read. It also models both engines.
  It checks the address of every write and read burst against the save or restore area,
  every save record against the admitted rays of the saving context, every restored ray
  against memory as it was at the RESTORE, and the record counts, engine ends and
  IRQ_STATUS bits that software reads.
* The AXI4 memory model (``tb_axi_memory.sv``) checks the master side of the protocol:
  valid held and payload stable until the handshake, no X, INCR bursts of 16-byte beats
  with ID 0, the cache and protection values of the specification, at most 16 beats, no
  burst across 4 KB, WSTRB all ones, no W beat before its AW, WLAST, at most four bursts
  outstanding per direction, and BREADY or RREADY never low while a response is offered
  from the second cycle after reset. Tests that do not use the engines leave it in its
  idle mode, where any AWVALID, WVALID or ARVALID fails the test.
* ``tb_top`` checks that every ready and valid output and ``o_irq`` are low in each cycle
  that follows an edge with ``i_rst_n`` low, which includes the first cycle after reset.

``make coverage`` builds the same testbenches with Verilator line and branch coverage,
runs every test once with the same seed and plusargs, merges the data with
``verilator_coverage`` and reports the RTL figures. The report is written to
``build/coverage/report.txt`` (under the folder given by ``BUILD``).

Verification items
------------------

Unit tests are named by their make target and top-level tests by their ``+test`` name.
Case names of a unit testbench are given in parentheses.

Sorting and packets
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Both streams follow AXI4-Stream rules: valid is held, the beat does not change
       while stalled, no X on a handshake
     - Packet sink and scoreboard in every top-level test. ``random_traffic``,
       ``reset_mid`` and ``round_trip`` add random backpressure and input gaps
   * - Every admitted ray leaves once, on the output or as a save record, with TDATA,
       ray ID, context and flags [3:0] as received, flag [4] set for a NaN and flags
       [7:5] holding the octant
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
   * - A store read returns the newest payload, also when its write still waits or is
       accepted in the same cycle
     - ``test-ath_store`` (read after write via skid, follow every write)
   * - At least 0.45 rays per cycle, and every ray out within 3,500 cycles of its
       batch closing
     - ``throughput``, ``throughput_bypass``, ``throughput_timeout``. The bound is also
       checked in ``random_traffic`` without backpressure
   * - The 3,500-cycle bound holds with a save running
     - ``save_dispatch_bound`` runs the throughput traffic twice, the second time with
       a save of context 3 halfway through, and checks the bound in both runs
   * - At most 360 bits of SRAM and flip-flops per slot
     - Not covered by simulation. It needs ``make synth``, which ``make test`` and
       ``make coverage`` do not run

Contexts, quotas and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - The fate of a ray is taken from its context state at dispatch
     - Scoreboard (a saved ray must have been taken while its context was SAVING, an
       output ray while it was not), ``test-ath_dispatch`` (fates_full_rate,
       states_changing), ``abort_after_last``, ``abort_pass2_stalled``,
       ``abort_output_held``. ``save_ingest_stalled`` and ``save_pass2_stalled`` check
       that exactly the rays dispatch took before the SAVE leave on the output
   * - Command table, refused and illegal commands, CMD_ERROR
     - ``test-ath_ctx`` (command_table, illegal_commands), ``registers``
   * - Close markers keep command order behind earlier rays, and a waiting flush
       absorbs the next one
     - ``test-ath_ctx`` (marker_order), ``test-ath_ingest`` (marker_ordering),
       ``flush_after_last``, ``abort_after_last``, ``save_after_last``
   * - An abort completes only when its marker has passed the input, its context holds
       no slot, dispatch holds none of its rays, no restore into it drains and it holds
       no hit, in the first cycle all of these hold. A save waits for held hits the
       same way, and its final short burst does not
     - ``test-ath_ctx`` (abort_completion, restore_abort, held_hits, and held hits
       driven at random against the model), ``abort_after_last``,
       ``abort_pass2_stalled``, ``abort_output_held``, ``abort_restore``
   * - Rays of a disabled or aborting context are discarded at the input, counted and
       flagged, and never stall the stream
     - ``test-ath_ingest`` (discard_disabled_aborting), ``reset_mid``,
       ``disable_inside`` (DISABLE with sorted and bypass rays inside and the output
       held: no ray taken after the DISABLE leaves, slots freed, counts exact, the
       context works again)
   * - Quotas: the admission rule, reservations by active contexts only, refused quota
       writes, a quota lowered below the occupancy
     - ``test-ath_ingest`` (quota and reservation cases), ``quota_max`` with the
       scoreboard's maximum and reservation checks, ``quota_lowered`` (MAX written
       below the occupancy, then raised and lowered again under traffic),
       ``test-ath_regs`` (refused writes)
   * - Free plus occupied slots equal 2,048 in every cycle
     - Scoreboard in every top-level test
   * - Registers: reset values, access kinds, byte strobes, legal ranges, PSLVERR, RW1C,
       counters, clear against event, set against clear, ``o_irq`` timing. The hit path
       registers, HIT_FLUSH, the hit counters and status. An unaligned address gives
       PSLVERR with no effect. A COUNTER_CLEAR against events in the cycles before, at
       and after its decode cycle, and a read against the events of its own cycle
     - ``test-ath_regs`` (every case, each counter on its own, unaligned, clear_timing,
       and 6,000 random accesses against its model), ``registers``, ``irq_causes``
       (every IRQ_STATUS cause on its own, exact ``o_irq`` timing, masking, W1C),
       ``counter_clear_traffic`` (COUNTER_CLEAR under port events)
   * - THRESHOLD written below the open count, a marker behind the threshold ray, a
       context field written with rays inside
     - ``batch_close_rules``
   * - Every APB access has exactly one wait state. The access is decoded in its first
       access cycle, and PRDATA and PSLVERR come with PREADY in the second
     - ``test-ath_regs`` compares PREADY, PRDATA and PSLVERR with its model in every
       cycle, and its wait_state case changes FREE_COUNT in the decode cycle.
       ``registers`` checks one wait state and reads a command's effect in the next
       access. The APB master of the top level accepts up to 16 wait states, so the
       other top-level tests do not check the count

Save and restore
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - A save writes one 48-byte record per ray, with TDATA and the TUSER as received
       and zeros above the TUSER, and ends with SAVE_DONE, the context DISABLED and
       SAVE_RECORDS and CNT_RAYS_SAVED giving the records written
     - Scoreboard on every W beat. ``save_basic`` (44 rays, records in key order),
       ``save_after_last``, ``round_trip``, ``save_4k``, ``restore_rate``,
       ``test-ath_ctx_save``, ``test-ath_ctx`` (save_completion)
   * - A save completes only once the context has drained and every write response is
       in. A ray waiting at the input for a slot at the SAVE, and rays that arrive
       after it, are saved too
     - Scoreboard (SAVE_DONE read while a ray of the context is still inside, or with a
       response due, fails). ``save_ingest_stalled`` (store full, the waiting ray and
       the ray on the input at the SAVE must be saved), ``save_pass2_stalled``,
       ``save_after_last``, ``test-ath_ctx`` (save_completion)
   * - SAVE_RECORDS holds until the next SAVE, and a restore of that many records resumes
       the context
     - ``save_records_resume`` (also a save of an empty context, which writes nothing
       and reads 0)
   * - A restore reads RESTORE_COUNT records in order, replaces the context field,
       ignores bits [127:26] of beat 2 and ends with RESTORE_DONE and RESTORE_RECORDS
       equal to RESTORE_COUNT
     - Scoreboard. ``restore_basic`` (random bits above the TUSER), ``restore_4k``,
       ``round_trip`` (into another context under stream traffic),
       ``save_records_resume``, ``test-ath_ctx_restore``, ``test-ath_ctx`` (restore,
       round_trip)
   * - A RESTORE with RESTORE_COUNT 0 completes in the cycle after the command
     - ``test-ath_ctx_restore`` (counts 0, 1 and 2). Not covered at the top level
   * - Stream and restore share the input round robin
     - ``test-ath_ingest`` (round_robin_arbitration) with the restore port driven by the
       testbench. At the top level, ``round_trip`` restores under stream traffic and
       checks that every ray of both leaves, but the alternation itself is not checked
   * - Bursts: INCR of 16-byte beats, at most 16 beats, contiguous from the area base,
       at most four outstanding per engine
     - Memory model and scoreboard in every save and restore test.
       ``save_error_middle`` must reach four write bursts outstanding.
       ``test-ath_ctx_save`` and ``test-ath_ctx_restore`` check the same rules on their
       own memories
   * - A write burst shorter than 16 beats ends on a 4 KB boundary or is the last of its
       save
     - Scoreboard (a burst after a short one that did not end on 4 KB fails).
       ``save_4k``, ``engine_busy`` and the error and reset tests check every burst
       run. ``test-ath_ctx_save`` (short_last, and shorter bursts only after
       ``i_drained``)
   * - Bursts never cross a 4 KB boundary
     - Memory model in every test. ``save_4k`` and ``restore_4k`` use areas three
       records and 16 bytes below a boundary, ``save_basic`` and ``restore_basic``
       areas that cross one. ``test-ath_ctx_save`` (page_boundary) and
       ``test-ath_ctx_restore`` (4 KB boundary cases)
   * - A B response with no write burst due, or an R beat with no read burst due, is
       taken and ignored and sets STRAY_B or STRAY_R
     - ``test-ath_ctx_save`` (stray_b: strays while idle, between AW and WLAST, with
       WLAST ahead of AW and with SLVERR, around clean and failing saves),
       ``test-ath_ctx_restore`` (stray beats while idle, in the cycle of an AR
       handshake, around clean, failing and stopped restores), ``test-ath_regs``
       (the two bits). Not covered at the top level
   * - RREADY is high in every cycle outside reset and never waits
     - Memory model (RREADY low with RVALID high fails) in every test.
       ``restore_error_beat`` and ``save_restore_serialized`` fail on any cycle with
       RREADY low outside reset. ``test-ath_ctx_restore`` checks RREADY and the room
       rule
   * - With memory at full rate the reader offers one record every three cycles and
       the writer sends one W beat per cycle
     - ``restore_rate`` (300 records, 12 cycles of slack for each),
       ``test-ath_ctx_restore`` (latency sweep), ``test-ath_ctx_save`` (full_rate)
   * - A save and a restore run at once
     - ``save_restore_serialized`` (a memory that serves one transaction at a time,
       with the store full), ``save_restore_target``, ``engine_busy``,
       ``save_error_first`` and ``save_error_middle`` (a restore during the failing
       save)
   * - Write errors: the context turns ABORTING in the cycle after the response, no
       burst is issued after it, the W beats of issued bursts are still sent, and the
       save ends with SAVE_ERROR alone once every response is in. SAVE_RECORDS gives
       the records acknowledged before the error
     - Scoreboard (the context state read after the response, and no burst offered
       after it). ``save_slverr`` (SLVERR
       on the second burst), ``save_error_first`` (SLVERR on the first burst with more
       outstanding), ``save_error_middle`` (DECERR on a middle burst with four
       outstanding). Both error tests also check CNT_RAYS_SAVED, CNT_RAYS_DROPPED and a
       clean save right after. ``test-ath_ctx`` (save_error,
       command_meets_write_error), ``test-ath_ctx_save`` (error_first, error_timing,
       error_middle, after_failure)
   * - Read errors: the record with the error and every later one are discarded, no
       burst is issued after it, every beat due is drained, and RESTORE_ERROR comes
       with RESTORE_RECORDS giving the records admitted
     - ``restore_decerr`` (DECERR on a middle beat), ``restore_error_beat`` (SLVERR on
       beat 1 of a record inside the third burst, then a restore that resumes from that
       record), ``test-ath_ctx`` (restore_error), ``test-ath_ctx_restore`` (first,
       middle and last beats, and every beat from 24 to 71 at full rate)
   * - Engine refusals: SAVE while the save engine is busy or of the restore's target,
       RESTORE while a restore runs or into a context that is not ACTIVE, DISABLE of the
       restore's target. The next command is accepted once the end bit is set
     - ``engine_busy`` (also rewrites SAVE_ADDR, RESTORE_ADDR and RESTORE_COUNT while
       the engines run), ``save_restore_target``, ``save_error_first`` and
       ``save_error_middle`` (SAVE refused until SAVE_ERROR, RESTORE into the failing
       context refused), ``registers`` (disabled contexts), ``test-ath_ctx``
       (save_refusals, command_table, restore)
   * - A stopped restore: ABORT of the target stops new bursts, drains the beats due,
       sets neither RESTORE_DONE nor RESTORE_ERROR, and ABORT_DONE waits for the reader
     - ``abort_restore`` (bursts outstanding at the ABORT, then a clean restore),
       ``abort_restore_full`` (the reader's buffer full at the ABORT, CNT_RAYS_DROPPED
       exact), ``test-ath_ctx`` (restore_abort, restore_abort_offer: no record taken
       after the ABORT, restore_abort_last_take), ``test-ath_ctx_restore`` (stops with
       and without a ray on offer, the offer withdrawn, with bursts outstanding and
       during an error drain)
   * - A FLUSH in the cycle in which a waiting flush leaves a full marker queue
     - ``test-ath_ctx`` (flush_meets_full_queue)
   * - The restore reader never has more than four read bursts outstanding
     - ``restore_burst_limit`` (bursts of 16, 8, 1, 8 and 3 beats near a 4 KB
       boundary at long latency, so the limit binds)

Reset and port timing
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Every ready and valid output and ``o_irq`` are low from the first edge with
       ``i_rst_n`` low through the first cycle after reset, and the ports work from
       the second cycle
     - ``tb_top`` and the memory model at every reset of every top-level test.
       ``reset_mid`` offers a ray and an APB read in the first cycle after reset. The
       ray must be accepted in the second cycle after reset and the read must end with
       PREADY in the third. Nothing counts as an input stall in that cycle
   * - Every register is back at its reset value after a reset in traffic
     - ``reset_mid``, and the reset case of every unit test
   * - Reset in mid-save and mid-restore abandons the engine, clears SAVE_RECORDS and
       RESTORE_RECORDS, and leaves the master idle until a new command
     - ``reset_mid_save`` (two or more write bursts outstanding) and
       ``reset_mid_restore`` (read bursts outstanding). Both offer a ray and an APB read
       in the first cycle after reset, check that the master offers nothing until the
       next command, then run a full save and restore. ``test-ath_ctx`` (reset_mid_traffic),
       ``test-ath_ctx_save`` (reset_mid_save), ``test-ath_ctx_restore`` (reset in
       mid-restore)
   * - A transfer at the first edge with ``i_rst_n`` low still takes place at the port,
       and every register is at its reset value after it
     - ``reset_edge`` (a ray, a packet beat and an APB read at that edge, an APB write
       in the first cycle after reset)
   * - The netlist leaves reset with every control output known, and runs traffic
     - ``make gate-reset`` (Icarus from X) and ``make gate-sim`` (smoke test on the
       netlist), both outside CI
   * - No combinational path from an input port to an output port, ``i_rst_n``
       included
     - ``make elab`` checks the combinational cone of every input on the Yosys
       synthesis view, and ``make synth`` checks the netlist with
       ``syn/port_paths.tcl``. Neither is part of ``make test``, and ``make synth``
       runs outside CI

Cover points
------------

The cover points are ``cover property`` statements in two testbench files that only the
coverage build compiles. ``dv/coverage/tb_cover_top.sv`` is bound into ``ath_rsu`` and
``dv/coverage/tb_cover_batch.sv`` into ``ath_batch``, so the batch points count in
``test-ath_batch`` as well as in the top-level tests. The counts are the hits summed
over every run of ``make coverage`` (seed 1), taken from the merged coverage data.

The counts below come from a full ``make coverage`` run with seed 1 over 12 unit tests
and 43 top-level runs.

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
     - 99
   * - ``cp_close_fill_1024``
     - A batch of 1,024 rays closes by FILL
     - top
     - 99
   * - ``cp_close_marker``
     - A batch closes by MARKER
     - top
     - 54
   * - ``cp_close_timeout``
     - A batch closes by TIMEOUT
     - top
     - 18
   * - ``cp_close_pressure``
     - A batch closes by PRESSURE
     - top
     - 11
   * - ``cp_close_standing``
     - A batch closes by STANDING
     - top
     - 23
   * - ``cp_close_several_causes``
     - Two or more close causes hold in the closing cycle
     - batch
     - 210
   * - ``cp_marker_on_empty_batch``
     - A close marker finds the batch empty
     - batch
     - 59
   * - ``cp_threshold_below_count``
     - THRESHOLD is at or below the count of the open batch
     - batch
     - 1
   * - ``cp_batch_waits_for_bank``
     - A non-empty batch waits while the sort memory is busy (cycles)
     - batch
     - 223,126
   * - ``cp_bypass_full``
     - The bypass FIFO holds 32 rays (cycles)
     - batch
     - 4,423
   * - ``cp_store_full``
     - Every slot is held (cycles)
     - top
     - 1,769
   * - ``cp_alloc_wait``
     - A ray starts waiting at the input for a slot or quota
     - top
     - 55
   * - ``cp_quota_wait``
     - A ray waits with more than 1,024 slots free, so on its quota (cycles)
     - top
     - 703
   * - ``cp_input_stall``
     - Ray TVALID high and TREADY low (cycles)
     - top
     - 157,650
   * - ``cp_output_stall``
     - Packet TVALID high and TREADY low (cycles)
     - top
     - 13,458
   * - ``cp_packet``
     - A packet ends (TLAST beat transferred)
     - top
     - 13,173
   * - ``cp_full_packet``
     - A 16-ray packet ends
     - top
     - 6,256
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
     - 287
   * - ``cp_drop_dispatch``
     - A ray is dropped at dispatch
     - top
     - 1,650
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
     - 4
   * - ``cp_cmd_error``
     - A command is refused
     - top
     - 20
   * - ``cp_apb_error``
     - An APB access ends with PSLVERR
     - top
     - 36
   * - ``cp_irq_rise``
     - ``o_irq`` rises
     - top
     - 7
   * - ``cp_reset_with_rays``
     - Reset is asserted with slots in use, after the first reset of the run
     - top
     - 2
   * - ``cp_save_start``
     - A SAVE is accepted
     - top
     - 24
   * - ``cp_restore_start``
     - A RESTORE is accepted
     - top
     - 20
   * - ``cp_save_error``
     - A save ends with SAVE_ERROR
     - top
     - 3
   * - ``cp_restore_error``
     - A restore ends with RESTORE_ERROR
     - top
     - 2
   * - ``cp_restore_stopped``
     - A restore stopped by ABORT has drained and ends
     - top
     - 1
   * - ``cp_write_outstanding_max``
     - Four write bursts are outstanding, counted at the ports from the AW handshake to
       the B handshake (cycles)
     - top
     - 3,267
   * - ``cp_write_cut_4k``
     - A write burst of fewer than 16 beats ends on a 4 KB boundary
     - top
     - 11
   * - ``cp_read_cut_4k``
     - A read burst of fewer than 16 beats ends on a 4 KB boundary
     - top
     - 36

``cp_store_full`` is hit by ``abort_pass2_stalled``, which sets WATERMARK to 0 so that
pressure cannot close the second batch early, and waits until every slot is held.

A final save or restore burst that happens to end on a 4 KB boundary also counts as a
cut for ``cp_write_cut_4k`` and ``cp_read_cut_4k``. ``save_4k`` and ``restore_4k`` place
their areas so that the bursts are cut in the middle of the run.

Code coverage
-------------

A line counts as covered when some run executed it, in any instance. A branch is one
arm of an ``if``, ``case`` or ``?:``, as Verilator marks them. The figures below come
from the same full ``make coverage`` run as the cover point counts.

.. list-table::
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL (``rtl/*.sv``)
     - 1,697 of 1,700 (99.8%)
     - 705 of 710 (99.3%)
   * - ``rtl/ath_dispatch.sv``
     - 161 of 164 (98.2%)
     - 42 of 45 (93.3%)
   * - ``rtl/ath_freelist.sv``
     - 77 of 77
     - 34 of 36 (94.4%)
   * - Every other file
     - 100%
     - 100%

``rtl/ath_pkg.sv`` has no coverage points. ``dv/coverage/exclusions.txt`` holds no
exclusion, so every line and branch counts.

Open items
----------

* ``rtl/ath_freelist.sv``: the ``?:`` arms that take a gathered slot in bypass mode
  (``gather_cnt_r`` at 1 or more while ``bypass`` is high) were never taken. We have
  not shown that they are unreachable, so they stay in the totals.
* ``rtl/ath_dispatch.sv``: Verilator counted no hit on the three arms of ``fate_of``,
  although every output ray passes the FATE_OUT arm and ``test-ath_dispatch`` drives
  every context state. The arms end in ``return``, which we suspect leaves the function
  before the arm is counted. They stay in the totals as not covered.
* The top level does not check the round-robin order between the stream and restore,
  or the exact wait-state count on most APB accesses. Equal keys from the stream and
  from a restore may leave in either order, so the scoreboard accepts any interleaving
  that keeps each source's own order.
* The scoreboard mispredicts a counter clear under traffic (it applies APB writes at
  PREADY, a cycle after the decode), counts bypass rays dropped at dispatch after a
  DISABLE as input discards, and treats an unaligned APB address as mapped.
  ``disable_inside`` works around the first two with its own exact checks.
* Save records are matched to rays by content, so their order against dispatch order is
  not checked.
* The scoreboard does not compare flags [7:4] of a restored ray with the record,
  because the specification does not say whether they are kept.
* The slot cost and the absence of port-to-port paths on the netlist need
  ``make synth``, which runs outside CI.
