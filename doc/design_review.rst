Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who
worked concrete cases through it. A second review of the plan added three cases on
save and restore. Rows 15 and 16 came later, one from working a save through the
input buffer while the engines were designed and one from the synthesis timing report.
Rows 17 and 18 came from directed cases added to the context unit's testbench after
the design was complete. Row 21 came from a read of the RTL against the specification. Rows P1 to P6 came from the
review of the second ray input's plan.
Every fault is listed below with its fix and the test or run that covers it. Test names are the ``+test=`` names of the top-level
testbench (``make test``) or unit tests (``make test-<unit>``).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With the timeout off, three rays are accepted and FLUSH is written while they
       are still in keygen. The close reaches the batch unit first, and the rays sit
       in an open batch that nothing closes, so a save or abort never completes.
     - High
     - Flush, abort and save enter at ingest as a close marker behind the last
       accepted ray. A batch holding a ray of an aborting or saving context closes
       by the standing cause.
     - ``flush_after_last``, ``abort_after_last``, ``save_after_last``
   * - 2
     - A save gets SLVERR on one of four outstanding bursts, a new save starts, and
       the old responses are counted as the new one's. A restore error likewise
       leaves read beats that the next restore takes as records.
     - High
     - After an error no new bursts are issued, responses are still counted, and the
       engine completes only with nothing outstanding. A busy engine refuses
       commands. A failed save turns the context to aborting.
     - ``save_error_first``, ``save_error_middle`` (four bursts outstanding),
       ``restore_error_beat``, ``save_slverr``, ``restore_decerr``, ``test-ath_ctx_save``,
       ``test-ath_ctx_restore``
   * - 3
     - A ray of context c waits at ingest when SAVE of c arrives, and treating c as
       not active discards a ray already presented. A save of a context being
       restored loses the rest of the restore.
     - Medium
     - Saving contexts still admit rays, which are saved. A save of a restore's
       target is refused, and an abort stops the restore. A save completes only once
       its marker has passed the input into the key pipeline, so a ray waiting at the
       input head for a slot is saved, not discarded (row 15).
     - ``save_ingest_stalled``, ``save_restore_target``, ``abort_restore``,
       ``test-ath_ctx``
   * - 4
     - Minimums {0, 700, 700, 700} with three idle contexts. Context 0 never gets a
       slot, the open batch is empty so pressure never fires, and the stream stops.
     - Medium
     - Quota writes with a minimum above the maximum, a maximum of 0 or minimums
       over 1024 in total are refused. Only active contexts reserve.
     - ``test-ath_regs`` (refused writes), ``test-ath_ingest`` and ``quota_max``
   * - 5
     - Store full, a context saving and a restore reading. The memory serves one
       transaction at a time, restore data cannot enter ingest, RREADY stays low and
       the save's writes wait behind the read.
     - Medium
     - A read burst is issued only when the restore buffer has room for all of its
       beats, so RREADY never waits.
     - ``save_restore_serialized`` (memory serializes reads and writes, RREADY checked
       high in every cycle by the memory model), ``test-ath_ctx_restore``
   * - 6
     - A save diverts rays at three write beats each, so sorted rays of other
       contexts wait and the 3,500-cycle bound is missed while a save runs.
     - High
     - Records go out in INCR bursts of up to 16 beats with four outstanding. The
       bound is stated with neither output backpressured.
     - ``save_dispatch_bound`` prints the bound with a save running beside the figure
       without it, ``restore_rate`` measures one W beat per cycle
   * - 7
     - One context in bypass at a quarter of the input. Bypass packets may not go in
       pass 2, the bypass FIFO fills and blocks sorted rays, and throughput falls to
       about 0.42.
     - Medium
     - During pass 2 a bypass packet may start after every 48 sorted rays.
     - ``throughput_bypass``
   * - 8
     - The quota grant, a sum of three clamped differences and a compare, is a
       one-cycle loop of about 2.95 ns against 2.604 ns.
     - Medium
     - The grant uses only registered flags updated incrementally.
     - ``test-ath_ingest``, and ``make synth``: no negative slack anywhere in the block at
       384 MHz at the slow corner after floorplan, with an ideal clock and no wire load
   * - 9
     - With a five-cycle pick-to-refill loop, four-entry leaf buffers drain one leaf
       at 0.8 pairs per cycle, which 1,024 identical keys and Morton-ordered input
       hit.
     - Low
     - Leaf buffers are as deep as the loop.
     - ``test-ath_runmem`` (cycles per pass), ``identical_1024``
   * - 10
     - Timeout 1,000 at full rate. The next batch's timer starts while bank 0 is
       still read by pass 1, so every batch times out at about 60 rays.
     - Medium
     - The timeout counts only while the open batch fills bank 0.
     - ``throughput_timeout``, ``test-ath_batch``
   * - 11
     - Store pressure with the output stalled. After the intended close, every ray
       that still gets a slot is closed at once as a one-ray batch.
     - Medium
     - Pressure, timeout and the standing cause act only while the open batch fills
       bank 0, so one episode closes one batch per turn of bank 0.
     - ``pressure_stall``, ``test-ath_batch``
   * - 12
     - Save and abort report done while the context's rays are still inside. Dispatch
       frees a slot when it reads the payload, so occupancy reaches zero while the
       ray is still in the output register or the save writer.
     - High
     - Completion also needs the close marker taken by ingest, no ray of the context
       held by dispatch and, for a save, an empty save writer with every response
       received.
     - ``test-ath_ctx``, ``abort_output_held``, ``save_pass2_stalled``,
       ``save_basic``
   * - 13
     - A restore gets an error on one beat. Whether the records before and after it
       are admitted is not defined, so corrupt or duplicate rays can result.
     - Medium
     - The first record with an error and every later one are discarded, and
       RESTORE_RECORDS reports how many were admitted.
     - ``restore_error_beat`` (and its resume from that record), ``restore_decerr``,
       ``test-ath_ctx_restore``
   * - 14
     - Software cannot learn how many records a save wrote, so a restore of the
       context reads the wrong number.
     - Medium
     - SAVE_RECORDS holds the number of records written by the last save.
     - ``save_records_resume``, ``round_trip``
   * - 15
     - Store full and SAVE of context c while a ray of c waits at the input head for a
       slot. Ingest has taken the close marker into its input buffer behind the ray, and
       c holds no slot, so the save completes, c turns DISABLED and the waiting ray is
       discarded at the head.
     - High
     - The marker counts as gone only once it has passed the input into the key
       pipeline, which happens after every ray ahead of it has been admitted or
       discarded.
     - ``save_ingest_stalled``, ``test-ath_ctx`` (marker held inside the input)
   * - 16
     - ``make synth`` finds the worst path of the block from ``i_apb_paddr`` through the
       register decode to ``o_apb_pslverr``, 36 ps inside the two port budgets before
       any wire, and every port handshake gated combinationally with ``i_rst_n``.
     - Medium
     - The APB response comes from flip-flops with one wait state, the reset is
       registered once at the top, and no input port reaches an output port.
     - ``make elab`` and ``make synth`` (port path checks), ``registers``,
       ``reset_mid``, ``test-ath_regs``
   * - 17
     - All four contexts active and the input holding the markers off. FLUSH and
       ABORT of the four contexts fill the five-entry marker queue, and a FLUSH arrives
       in the cycle the input takes the waiting flush. The new flush is not merged, but
       the queue refuses the push because it ignores its own pop, so the flush is lost
       and every later FLUSH is merged into a marker that no longer exists.
     - High
     - The queue has six entries, one more than the five markers that can wait, so a
       push always finds room. The specification states that no accepted command loses
       its marker.
     - ``test-ath_ctx`` (a FLUSH meeting a full marker queue, queue overflow and count
       assertions)
   * - 18
     - RESTORE with the input holding the records off, then ABORT of the target. The
       record on offer stays on offer and is taken behind the abort marker. It can
       still wait in the input buffer after the abort completes, be admitted once the
       context is enabled again and be restored a second time by a restore resumed
       from RESTORE_RECORDS.
     - High
     - A stop withdraws the record on offer at the next clock edge, so a record of a
       stopped restore can only be taken in the ABORT's cycle, ahead of the marker, and
       is discarded at the input. An ABORT in the cycle the last record is taken stops
       the restore, and RESTORE_DONE means every record was taken by the input.
     - ``test-ath_ctx`` (ABORT with a record on offer and at the last record, no record
       taken or offered after a stop), ``test-ath_ctx_restore``
   * - 19
     - Gate-level reset from X. ``o_pkt_tlast`` came straight from the dispatch output
       buffer's storage, which is not reset, so it stayed X through reset and until the
       first packet, and in the first cycle of reset even once gated by the buffer's
       valid.
     - Medium
     - TLAST is gated by the buffer's valid, which dispatch gates with its reset, and
       the specification lists it with the outputs that are low in reset.
     - ``make gate-reset`` (outside CI), the port assertion in ``ath_rsu``
   * - 20
     - Unit layout with a 20 ps minimum input delay. Every input bit that goes straight
       to a register needed hold padding for the unit's whole clock insertion delay
       (about 230 ps), and the context unit ran out of hold buffers in clock tree
       synthesis.
     - Medium
     - Each port's minimum delay counts from the clock pin of a flip-flop in the unit
       that the port reaches (inputs change 25 ps after it, outputs hold 20 ps), so it
       follows the unit's own clock tree, and ``make pnr-sta`` times the paths between
       units with the real trees.
     - ``make pnr``, ``make pnr-sta`` (outside CI)
   * - 21
     - Context 1 is DISABLED with minimum 1,024 while context 0 streams and holds 1,100
       slots, 948 of them free. Context 1 turns ACTIVE, but in that cycle the headroom
       flags still count the old admitting set, so context 0 takes a slot out of the
       1,024 that context 1 now reserves.
     - Low
     - In the cycle the set of ACTIVE and SAVING contexts changes, no slot is granted
       from headroom, only below a context's own minimum. A new minimum is not held in
       its own cycle, because the grant of that cycle is judged by the old quota.
     - ``test-ath_ingest`` (reservation_by_state, assertion ``a_grant_within_rule``)

Hit return path
---------------

The plan of the hit return path had the same kind of review before its design began,
by a reviewer who had no part in it. Rows H1 to H5 are its findings. Row H6 came from
reading the context unit against the hit gather while the two were integrated. Row H7 is
the same hazard for rays at the input, found by the top-level test ``bypass_state_change``.
Rows H8 to H10 came from a later read of the hit drain and gather against the cycle rules
of the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Context 2 has 12 hits in the open batch while the drain is busy. ABORT of
       context 2 completes on zero slot occupancy, software enables the context again,
       and the 12 stale hits leave later as results of the new work. A save likewise
       completes before its held hits leave, and they are then dropped.
     - High
     - A held-hit count per context. ABORT and SAVE complete only when slot occupancy
       and held hits are both zero. A hit of an aborting or saving context in the open
       batch is a hand-over cause (STANDING).
     - ``hit_abort_save``, ``test-ath_ctx``
   * - H2
     - Two single-port banks with a write skid. The drain reads bank 0 and the gather's
       write to bank 0 goes to the skid, and in the next cycle both need bank 0 again,
       so the gather stalls about one cycle in three (0.67 hits per cycle).
     - Medium
     - The store is built from 1R1W register-file macros, so the gather's write and
       the drain's read never share a port.
     - ``hit_throughput``
   * - H3
     - Reporting the hit path beside the 360-bit figure changes the target. With it
       the block stores about 383 bits per ray slot.
     - Medium
     - The hit store is halved to 256 entries. ``make synth`` reports the whole-block
       figure against the limit with the ray and hit shares beside it, and the excess
       is a listed known miss.
     - ``make synth`` storage report (outside CI)
   * - H4
     - HIT_TIMEOUT 0. The last hit is accepted at cycle 100 and a hit-flush arrives at
       cycle 101 while the hit is still in the match stage. The open batch looks empty,
       the flush is consumed, and the hit waits for traffic that never comes.
     - Medium
     - The open batch counts as not empty from the cycle a hit is admitted, and the
       flush stays pending until every hit admitted before it has been handed over.
     - ``hit_flush_offsets``, ``test-ath_hit_gather``
   * - H5
     - A new bin's rank found by counting the set bits of 32 less-than results after
       the 18-bit compares takes 2.4 to 3.1 ns against 2.6 ns.
     - Low
     - The insertion point comes straight from the registered less-than results and
       every bin above it moves up one place.
     - Synthesis timing of ``ath_hit_gather`` in ``make synth`` (outside CI)
   * - H6
     - A hit of a saving context is admitted in the cycle in which the save completes.
       The held-hit count rises only in the next cycle, so the save completes, the
       context is enabled again, and the hit later leaves as a result of the new work.
     - Medium
     - The gather tells the context unit which context admits a hit in the current
       cycle, and an abort or save does not complete in that cycle.
     - ``test-ath_ctx`` (a hit admitted with no hit held holds the abort)
   * - H7
     - A ray of a saving context takes a slot at the input head in the cycle in which the
       save completes. CTX_OCC still reads 0 in that cycle, so the context turns DISABLED
       with the ray inside, and the ray can later leave as part of the context's next work.
     - Medium
     - Ingest tells the context unit which context's ray takes a slot in the current
       cycle, and a save does not complete in that cycle. The writer's final short burst
       waits for it too.
     - ``test-ath_ctx`` (a ray admitted as the last slot is freed and as the last held hit
       leaves, assertion ``a_no_done_on_ray_admit``), ``test-ath_ingest`` (each admission
       against the slot it takes), ``bypass_state_change``
   * - H8
     - 120 hits of a disabled context are dropped by the drain, one per cycle, and a
       COUNTER_CLEAR is decoded in the middle of the drops. The drain reported each drop
       a cycle after its read returned, so the drop of the clear's decode cycle was still
       counted and CNT_HITS_DROPPED read 100 instead of 99.
     - Low
     - The drop event and its context come straight from the read-return cycle. Only the
       context field of the read data selects one of four drop bits decoded from the
       context states.
     - ``hit_drop_clear``, ``test-ath_hit_drain`` (each drop event in the cycle of its
       fate)
   * - H9
     - The same drops with HIT_HELD watched every cycle. The held count fell two cycles
       after each drop instead of one, so an abort or save also completed a cycle late.
     - Low
     - As H8, since the gather's held count takes the drain's drop event.
     - ``hit_held_drop``, ``hit_held_out`` (the same rule for hits that leave)
   * - H10
     - HIT_THRESHOLD is 16 with 15 hits of one key open, and the 16th hit joins in the
       decode cycle of a write of 224. FILL was compared a cycle ahead and registered, so
       the decision after the write still used 16 and handed the batch over. TIMEOUT had
       the same structure.
     - Medium
     - FILL and TIMEOUT compare the open count and the batch age with the threshold and
       timeout of the decision cycle. The compares now sit in front of the join fan-out.
     - ``hit_threshold_raise``, ``test-ath_hit_gather`` (threshold raised as the 16th hit
       joins, timeout lowered and cleared under an open batch, random writes near the
       count and age)

Direction-bin keys
------------------

The plan of the direction-bin keys was reviewed the same way before its design began,
by a reviewer who had no part in it and who also checked the bin rules against exact
fraction arithmetic on random float pairs. No case was found that loses, duplicates or
misorders a ray. Rows D1 to D4 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Direction (+inf, 2^126, 0) at b = 3. The division treats the infinity as 2^128,
       gives delta 2 and bin floor(8 × 2^23 / 2^25) = 2, where the key format says 0.
       Every finite minor of 2^(128-b) or more comes out wrong, FLT_MAX included.
     - Low
     - An infinite major is decided before the delta test: 2^b - 1 for an infinite
       minor and 0 for every finite one.
     - ``test-ath_keygen``, ``cells_dir_corners``, ``cells_dir_spec_examples``,
       ``dirkey_corners``
   * - D2
     - Context 0 in origin mode holds 600 rays in the open batch when MODE is set to 1
       and 424 more rays join. An origin key at cell (512, 0, 0) and a direction key on
       face z with bins (0, 0) have the same low bits 0x2000_0000, so unrelated rays
       sort together and share a packet.
     - Low
     - A CTX_KEY write is refused with PSLVERR unless the context is disabled and holds
       no slot.
     - ``test-ath_regs``, ``registers``, ``dirkey_write_rules``
   * - D3
     - The first glossy workload (64 unrelated points) has more bins than rays, and
       with PREFIX 2 + 2b the figure of distinct bins per packet is 1 by construction
       while packets shrink to two rays.
     - Medium
     - The workload is one glossy patch with correlated reflection directions, and rays
       per packet and distinct surface points per packet are printed beside distinct
       bins, for origin mode and for direction mode with PREFIX 0 and 2 + 2b.
     - ``glossy``
   * - D4
     - Two 30-bit compare-and-subtract steps in one stage were estimated at about
       2.4 ns of the 2.604 ns period at the slow corner.
     - Low
     - One stage of two steps was timed on its own before the split was fixed (1,097 ps
       after synthesis at WC, see ``doc/design/keygen.rst``), so the unit keeps two
       steps per stage in five stages. The steps compare 25 bits, because the dividend
       is shifted instead of the divisor.
     - ``make synth`` timing of ``ath_keygen`` and ``make pnr`` of the unit (outside CI)

Treelet keys
------------

Rows T1 to T3 are the failing cases found for the treelet keys, each with its fix and the
tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - After reset every entry is owned by context 0. Context 0 runs in origin mode and
       context 1 is set to treelet mode while disabled. If any owner that is not disabled
       and empty blocked a write, every write that gives context 1 an entry would be
       refused, so context 1 would run with no boxes.
     - High
     - Each entry has its own ENABLE bit. A write is refused only when the entry is
       enabled before or after it and its owner before or after it is a locked
       treelet-mode context.
     - ``treelet_write_rules``, ``treelet_registers``, ``test-ath_regs``
   * - T2
     - With e = 0 and base 0, a top-level box with x from -5000 to -2000 clamps to low
       x = high x = 0. The slab claims the on-grid ray at (0.5, 100, 100) inside another
       box, while the box's own rays are off the grid and get t = 31.
     - Medium
     - The driver leaves disabled a box that lies wholly off the grid on some axis, and
       the specification says so.
     - ``treelet_workload`` (two boxes off the grid left disabled, one reaching past its
       edge), ``cells_tree_driver``
   * - T3
     - Context 1 runs in treelet mode with its boxes in its grid at e = 2. CTX_EXP written
       to 3 while it runs moves later rays to a new grid where they miss their boxes, and
       separate writes of e and the bases reach rays half applied.
     - Medium
     - In treelet mode a CTX_EXP or CTX_BASE write is refused unless the context is
       disabled and holds no slot.
     - ``treelet_grid_rules``, ``test-ath_regs``

FP16 payload option
-------------------

The FP16 payload option was reviewed the same way before its design began, by a reviewer
who had no part in it and who looked for faults in ordinary operation, at limits and mode
changes, and against the budgets. Rows F1 to F5 are its findings. Tests of the FP16 build
are the top-level tests run on that build (``make top16-test-NAME``) and the unit tests
``make test-<unit>_fp16``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A restore of 16 records from a 4 KB-aligned address, with a restore buffer of
       12 beats, the smallest the specification allows. A reader that always asks for
       16 beats never has room for its burst, so it never issues it and the restore
       hangs.
     - High
     - No change. The restore reader holds 24 beats and shortens each burst to its free
       room, to no fewer than 8 beats unless the 4 KB boundary or the end of the restore
       cuts it first. The specification asks only for room for every beat of the burst
       that is issued, which this meets.
     - ``restore_rate`` and ``restore_burst_limit`` in both builds
       (``top16-test-restore_rate``, ``top16-test-restore_burst_limit``)
   * - F2
     - SAVE closes a batch that holds 1,000 rays of the saving context, with the write
       channel always ready. Pass 2 takes about 3,000 cycles at three W beats per record,
       so the next batch of 1,024 rays leaves about 4,000 cycles after its close with
       no port backpressured.
     - Medium
     - No design change, because a 48-byte record takes three beats on the 128-bit
       write channel. The specification states the delay while a save runs (about 2D
       cycles behind a batch holding D rays of a saving context) and applies the
       3,500-cycle bound only to batches that no save delays. The README lists the case
       as a known miss with its measured figure.
     - ``save_delay_bound`` (FP32 build), which measures close to dispatch for both
       batches
   * - F3
     - A ray is accepted in cycle t and a CTX_BASE write reaches the key pipeline from
       t+2. A rounding register in the input unit would make the ray enter the key
       pipeline a cycle later than in the FP32 build, so it would take the new base,
       a model that predicts as in the FP32 build would be wrong, and a close marker
       could overtake the ray.
     - Medium
     - The rounding sits between the input buffer's head and the input unit's output
       stage, and the widening between the store's read register and dispatch's beat
       buffer. Neither adds a cycle, so the FP16 build keeps every cycle rule of the
       FP32 build.
     - ``config_timing`` and ``marker_cycle`` in the FP16 build, and the scoreboard's
       check of the key pipeline's input observation point (``kg_in_valid``,
       ``kg_in_data``) in every FP16 test
   * - F4
     - The widening exists only in the FP16 build. If it loads while TVALID is high and
       TREADY low, a held beat changes. FP16 tests that never lower TREADY, inject no
       AXI error and have no abort in pass 2 would not see this, and the FP16 build's
       store, input unit and dispatch have paths that only their own layout times.
     - Medium
     - The FP16 tests run with random output backpressure and include AXI error
       responses, an abort and a save in pass 2 with the output stalled and the store
       full, bypass reads from a store skid entry and reset in mid-traffic. The FP16
       build's store, input unit and dispatch are laid out, and its block is timed.
     - The FP16 subset under random output backpressure, with ``save_slverr``,
       ``restore_decerr``, ``abort_pass2_stalled``, ``save_pass2_stalled``,
       ``fp16_bypass_skid``, ``reset_mid``, ``fp16_abort_pass2_held`` and
       ``fp16_save_pass2_held``. ``make pnr PAYLOAD_FP16=1`` laid out the FP16 store,
       input unit, dispatch and register file, each passing at WC and BC, and
       ``make pnr-sta PAYLOAD_FP16=1`` finds no setup or hold violation between units,
       both on the RTL before the units gated their outputs with their reset, when it
       failed hold at the outputs that the top's reset flip-flop gated. Of the four, only
       the input unit was laid out again on the final RTL (outside CI)
   * - F5
     - e = -6, base x 6144, and a box from x = 100.03, whose low x cell is 257. A ray at
       x = 100.031 rounds to 100.0 in binary16 and gets cell 256, so it misses the box
       it lies in.
     - Low
     - In the FP16 build the driver rounds each box bound to binary16 by the block's
       rule before converting it to cells. Rounding is monotonic, so every ray inside
       the unrounded box matches. The specification gives the rule beside the driver's
       other conversion rules.
     - ``fp16_treelet_faces`` (FP16 build)
   * - P1
     - Context 0 on input 0 with MAX 64, contexts 1 to 3 on input 1, both inputs at full
       rate, THRESHOLD 1024. Context 0 gets its freed slots back at once, so it has a ray
       in every open batch and waits again within tens of cycles. If PRESSURE counted its
       wait whenever the batch holds one of its rays, every batch would close on PRESSURE
       at 100 to 200 rays, and input 1 would fall to about 0.25 rays per cycle.
     - High
     - A wait of context c counts as PRESSURE only while the open batch holds a ray of c
       and no ray has joined it for 16 cycles. A growing batch closes on FILL or TIMEOUT,
       and a batch that has stopped growing closes 16 cycles after its last ray.
     - ``dual_pressure_other_input`` (no PRESSURE close and at least 0.45 rays per cycle
       with input 1 at full rate, then the close 16 cycles after the last ray with input 1
       stopped),
       ``dual_pressure_single`` and ``test-ath_batch``
   * - P2
     - A marker taken straight from the context unit's register. FLUSH 1's marker waits
       for a quota-held ray a, ray b is accepted behind it, FLUSH 2 is merged into the
       waiting marker, the marker moves after a and before b, and b sits in a batch that
       nothing closes (TIMEOUT 0).
     - High
     - The input loads a one-marker head by handshake and sets the follow bits in that
       cycle. The context unit's FLUSH merge window ends at the handshake, so FLUSH 2
       sends a marker of its own.
     - ``dual_flush_twice``
   * - P3
     - A restored record taken straight from the context unit and judged in the same
       cycle. An ABORT of the restore's target decided in that cycle does not discard it,
       so it takes a slot and counts in CNT_RAYS_IN and CNT_RAYS_RESTORED, and
       RESTORE_DONE comes later.
     - Medium
     - The input loads a one-record restore head by handshake and judges it from the next
       cycle, so the cycle rules for restored records hold as before.
     - ``abort_restore`` (unchanged) and ``dual_abort_restore``
   * - P4
     - Context 0 on input 0 waits about 1,200 cycles for its quota. A SAVE of context 2
       on input 1, holding no slot, sets its marker bit on input 0's head, so SAVE_DONE
       comes after 1,200 cycles instead of about 10, and every later marker of the other
       cluster queues behind it.
     - Medium
     - ABORT and SAVE markers follow only entries of their own context. A FLUSH still
       follows every entry, and the specification states that it waits for a quota-held
       ray on either input.
     - ``dual_abort_save_other_waits``
   * - P5
     - Context 2's last rays leave with TDEST 0. CTX_OCC and HIT_HELD read 0 while the
       traversal unit still works on them, software moves the context to input 1, and
       the late hits leave with TDEST 1 to the other cluster.
     - Medium
     - The block cannot see hits that the traversal unit still owes. The specification
       requires software to change PORT only after every hit of the context's rays has
       returned, and a hit takes its TDEST from PORT at the drain's fate decision.
     - ``dual_hit_port_change``
   * - P6
     - The planned proof property "a head that can move moves within four cycles" is
       false with one free slot: input 0 takes it, and input 1 then cannot move until a
       slot is freed.
     - Low
     - The property reads "a head that can move in every cycle moves within four
       cycles".
     - The SymbiYosys proof of the input arbiter and marker rule (``make formal``)
