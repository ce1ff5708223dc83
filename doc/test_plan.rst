Atherstone-RSU test plan
========================

We verify the reorderer at two levels. Each unit has its own self-checking testbench
(``dv/unit/<unit>``, run by ``make test-<unit>``) with a reference model of that unit.
The top-level testbench (``dv/top``) is built once and runs one test per ``+test=NAME``
(``make top-test-NAME``). ``make test`` runs all of them with seed 1.

Every top-level test runs the same checkers, whatever it was written for:

* The scoreboard models the whole block and checks the ports and the observation points
  of the interface specification in every cycle: ordering, payloads, packets, batch sizes and
  close causes, the slot invariant and every register read. It applies each APB access in
  its decode cycle, as the block does, and fails an access without exactly one wait state.
  A ray's fate at dispatch comes from its context's state in the cycle dispatch took it from
  the sorted stream, and its admission from the state in the cycle after its handshake, at
  the cycles the specification gives for commands and write errors. It also models both engines.
  It checks the address of every write and read burst against the save or restore area,
  every save record against the admitted rays of the saving context, the record order
  against the order in which dispatch took the rays (sorted rays by their take cycle, bypass
  rays in FIFO order), the records in the memory model at the end of each save, every restored ray
  against memory as it was at the RESTORE, and the record counts, engine ends and
  IRQ_STATUS bits that software reads.
* The AXI4 memory model (``tb_axi_memory.sv``) checks the master side of the protocol:
  valid held and payload stable until the handshake, no X, INCR bursts of 16-byte beats
  with ID 0, the cache and protection values of the specification, at most 16 beats, no
  burst across 4 KB, WSTRB all ones, no W beat before its AW, WLAST, at most four bursts
  outstanding per direction, and BREADY or RREADY never low while a response is offered
  from the second cycle after reset. Tests that do not use the engines leave it in its
  idle mode, where any AWVALID, WVALID or ARVALID fails the test.
* ``tb_top`` checks that every ready and valid output, both packet TLAST outputs and
  ``o_irq`` are low in each cycle that follows an edge with ``i_rst_n`` low, which includes
  the first cycle after reset.
  Reset is held from time 0 and nothing is forced. The block's assertions are switched off
  only until its registered reset is low, since the first edge still sees that flip-flop
  at its random start value.
* The hit scoreboard (``tb_hit_scoreboard.sv``) models the hit return path from the
  hits admitted at the hit input, the context states of the ray scoreboard and the
  HIT_FLUSH commands. It is described under `Hit return path`_ below. The hit sink
  checks the AXI4-Stream rules of the hit packet output, including TLAST low while
  TVALID is low. With the hit ports idle both stay quiet, apart from the entry invariant
  and the reset values of the hit ports, which they check in every test.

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
   * - Both ray inputs and the packet output follow AXI4-Stream rules: valid is held, the
       beat and its TDEST do not change while stalled, no X on a handshake
     - Packet sink and scoreboard in every top-level test. ``random_traffic``,
       ``reset_mid`` and ``round_trip`` add random backpressure and input gaps, and
       ``dual_counters`` input gaps on both inputs
   * - Every admitted ray leaves once, on the output or as a save record, with TDATA,
       ray ID, context and flags [3:0] as received, flag [4] set for a NaN and flags
       [7:5] holding the octant
     - Scoreboard in every top-level test
   * - Keys: octant from the sign bits, exact cells for every float (denormals, ±0,
       infinities, values far off the grid), Morton interleave, NaN key
     - ``test-ath_keygen`` (boundary sweep, specials, random floats), ``corner_octant``,
       ``corner_far`` and the ``cells_*`` runs, which compare the reference model and
       the block with keys from ``dv/scripts/cells.py``. ``cells_spec_examples`` holds
       the examples of the specification
   * - Direction keys: the face by magnitude with the lower axis on ties, exact bins for
       every float, the interleave of u and v, the top 28 - 2b bits of the Morton code
       and the NaN key, at every DIR_BITS
     - The reference model is checked at start-up against every example of the
       specification, the full key 0x2_4720_0000 included. ``dirkey_corners`` sends edge
       directions at DIR_BITS 1 to 5 through the block in two batches of all four
       contexts: each face with both signs, ties of every pair of axes, bin edges at b
       and at b + 1 (each exact and one ulp below), denormal majors and minors, ±0,
       infinities, infinite majors with minors of 2^(128-b), FLT_MAX majors, the
       all-zero direction, and NaN in a direction, an origin and tmax. Every key on the
       sorted stream is compared with the model's, and the output with a stable sort of
       the rays sent. ``test-ath_keygen`` (direction corners, NaN lanes, random keys,
       random directions) covers the same classes in the unit with its own model, with
       both modes side by side in different contexts. ``cells_dir_spec_examples`` holds
       the examples of the specification, and ``cells_dir_corners``,
       ``cells_dir_corners_fine`` and ``cells_dir_random`` compare the reference model
       and the block with the keys of ``dv/scripts/cells.py``
   * - Contexts of both key modes share a batch, and equal keys keep their arrival order
       in both modes
     - ``dirkey_mixed_batch`` (900 rays, two contexts in each mode, copies of earlier
       rays for equal keys, PREFIX 8 with DIR_BITS 3, so every packet of a direction
       context stays in one face and bin), ``dirkey_random`` (four rounds of 3,000 rays
       with random modes and DIR_BITS, random backpressure and input gaps in one round,
       PREFIX 2 + 2b or a random PREFIX in two others). A copy takes a ray of its own
       context from the last 64 sent, so that both keys will most likely fall in one
       batch, and ``dirkey_random`` fails unless each round sent such a pair of equal
       keys in each mode
   * - Treelet keys: a ray matches an entry that is enabled, owned by its context and
       holds its cells on every axis with both bounds inclusive, and only when no origin
       cell was clamped. t is the lowest matching index or 31, above the top 25 bits of
       the Morton code, and a NaN ray keeps the NaN key
     - ``treelet_examples`` sends the examples of the specification in octants 0 and 5,
       then again with entry 0 owned by context 2 and with entry 0 disabled. The
       testbench computes every expected key from the key definition with floor and
       match arithmetic of its own, apart from the reference model, and that arithmetic
       must first give the keys the specification lists. ``treelet_corners`` sends
       origins on every face of a box (the lowest and highest float of the face's cell)
       and one cell outside, overlapping boxes, an entry empty on one axis, entries of
       other contexts, a disabled entry under an enabled one, boxes on both edges of the
       grid beside origins clamped onto them, a one-cell box in the grid's corner, ±0,
       denormals, infinities, FLT_MAX and NaN. The expected treelet of each directed
       origin is written into the test by hand. The second round nests all 16 entries,
       so one point lies in every entry, each index wins once and one point lies in
       entry 15 alone. Every key on the sorted stream is compared with the expected key,
       and each round's output with a stable sort of the rays sent
   * - Contexts of all three key modes share a batch, and PREFIX 5 keeps every packet of
       a treelet-mode context inside one treelet
     - ``treelet_mixed_batch`` (960 rays from one origin, one direction and two treelet
       contexts with grids of their own, a random table with entries of all four
       contexts, copies of earlier rays, rays on exact box faces and special origins,
       PREFIX 5), ``treelet_random`` (four rounds of 2,500 rays with random modes, grids
       and tables, random backpressure and input gaps in one round, PREFIX 5 in one and
       a random PREFIX in another). Every key is checked, and at PREFIX 5 each packet of
       a treelet-mode context must hold one treelet by the expected keys.
       ``treelet_random`` builds each round's table around seven cells for two of its
       treelet-mode contexts (see below) and fails unless every round sent rays of each
       case
   * - A configuration write, CTX_KEY included, applies to rays that enter keygen after it
     - ``test-ath_keygen`` (configuration changes between items, key mode churn)
   * - The key pipeline takes one item per cycle and offers it to the batch unit five
       cycles after the handover, in both modes
     - ``test-ath_keygen``. No item may leave earlier, and it must leave exactly then
       when the sink was ready throughout and nothing waited ahead of it. The full rate
       case runs both modes at one item per cycle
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
       so one pressure episode closes one batch per turn of the sort memory
     - ``test-ath_batch`` (timeout_bank_busy, pressure_episode), ``throughput_timeout``,
       ``pressure_stall``
   * - A ray waiting for a slot or quota counts for PRESSURE only while the open batch
       holds a ray of its context and no ray has joined the batch for 16 cycles, so
       ``ev_close`` pulses 17 cycles after the last join. The watermark closes the batch
       at once, also while rays join
     - ``dual_pressure_single`` uses one input. 300 rays of context 0 at a maximum of 64
       must close four batches of 64 by PRESSURE, each pulse 17 cycles after the batch's
       last join, and the last 44 rays by MARKER. With 100 rays of context 1 in the open
       batch, WATERMARK written one below FREE_COUNT must close nothing within 200
       cycles, and WATERMARK written equal to FREE_COUNT in decode cycle d must give one
       PRESSURE pulse, in d + 2. With WATERMARK 1,898 and 300 rays at full rate, the pulse
       must come in the cycle after FREE_COUNT first reaches it while rays still join.
       ``dual_pressure_other_input`` (see `Two ray inputs`_) and ``test-ath_batch``
       (slot_wait). The batch testbench fails unless at least one PRESSURE close came
       from a wait alone
   * - Sorted packets end on a context, octant or Morton prefix change, at 16 rays, at
       the batch end and before a ray that is not output
     - Scoreboard TLAST model, ``test-ath_dispatch``, ``identical_1024`` (64 full
       packets), ``random_traffic`` (PREFIX 1 to 9). The TLAST model counts each packet
       end by its rule, and ``random_traffic`` fails unless a packet of its PREFIX phase
       ended on a prefix change
   * - Bypass rays keep their order, bypass packets follow their own end rules, and a
       streaming batch gives bypass at most one packet per 48 sorted rays that dispatch
       passes on (output, diverted or dropped)
     - Scoreboard, ``test-ath_dispatch`` (bypass_share_full_batches), ``test-ath_batch``
       (bypass), ``random_traffic``, ``throughput_bypass``. ``random_traffic`` fails
       unless a bypass packet of its bypass phase began inside a sorted batch
   * - A bypass ray that dispatch drops or diverts is a bypass packet of its own. Inside a
       batch it waits for 48 sorted rays like any bypass packet, and the count starts again
       from it
     - Scoreboard, which places such a ray among the sorted rays by the order of the slot
       frees. A batch counts as streaming once dispatch has taken its first ray.
       ``bypass_share_drop``: context 0 sorts in batches of 256, with the packet
       output ready in 30% of cycles, while context 1 sends bypass rays in octant 0. Twelve
       rounds disable, abort or save context 1 with bypass rays in the FIFO and a batch on
       the sorted stream, then enable it again and send more bypass rays. The test fails
       unless each kind of round drops or diverts at least one bypass ray inside a batch,
       and unless at least one output bypass packet starts inside a batch right after such
       a ray. It prints these packets per kind of round. ``test-ath_dispatch`` fails a
       dropped or diverted bypass ray that shares its turn inside a batch with another
       bypass ray, and fails unless its phases drop or divert some inside a batch
   * - A NaN ray takes octant 3'b111 from its key in a bypass context too, so it ends a
       bypass packet of another octant, joins one of octant 7, and leaves with flags
       [7:5] at 3'b111 and the NaN flag set
     - ``bypass_nan_packets``: 15 rounds of up to 22 bypass rays held behind the stalled
       output, so that every ray waits in the bypass FIFO before the first packet
       decision. Eleven filler rays of another context fill dispatch first, because it
       holds at most ten. The test predicts every TLAST from the end rules and the
       octants (NaN rays with the sign bits of other octants, in every lane, a NaN ray
       behind a full packet, seventeen NaN rays in a row, -0.0 directions, a context in
       direction mode and random runs of two contexts)
   * - A store read returns the newest payload, also when its write still waits or is
       accepted in the same cycle
     - ``test-ath_store`` (read after write via skid, follow every write)
   * - At least 0.45 rays per cycle, and every ray out within 3,500 cycles of its
       batch closing
     - ``throughput``, ``throughput_bypass``, ``throughput_timeout``. The bound is also
       checked in ``random_traffic`` without backpressure
   * - The ray targets hold with direction keys
     - ``throughput_direction`` runs the ``throughput`` traffic with every context in
       direction mode at b = 5 and directions drawn uniformly over the sphere, so that
       the rays reach every face and spread over the whole bin range. It fails below 0.45 rays per cycle or above 3,500 cycles
       from close to dispatch, and prints ``MEASURE throughput_direction`` in the same form
   * - The ray targets hold with treelet keys
     - ``throughput_treelet`` runs 16,384 rays from random contexts at full rate with
       every context in treelet mode on a random grid, four boxes per context around the
       cells that the random origins reach most often, and 60% of the rays near a box.
       It fails below 0.45 rays per cycle or above 3,500 cycles from close to dispatch,
       and prints ``MEASURE throughput_treelet`` in the same form
   * - Packets of a coherent workload in origin and direction mode
     - ``glossy`` (see `Glossy workload`_) checks every packet through the scoreboard and
       prints the packet figures of each run. In direction mode it also checks that the
       output follows octant, face and dir, and with PREFIX 2 + 2b that no packet spans
       two direction bins
   * - Packets of a treelet workload in origin and treelet mode
     - ``treelet_workload`` (see `Treelet workload`_) checks every packet through the
       scoreboard and every key, and prints the packet figures of each run. In treelet
       mode the output must follow the treelet index, and with PREFIX 5 no packet may
       span two treelets. The test fails unless its rays include origins in two or more
       boxes, origins off the grid and origins clamped onto the mountain's entry
   * - The 3,500-cycle bound holds with a save running
     - ``save_dispatch_bound`` runs the throughput traffic twice, the second time with
       a save of context 3 halfway through, and checks the bound in both runs
   * - At most 360 bits of SRAM and flip-flops per slot
     - Not covered by simulation. It needs ``make synth``, which ``make test`` and
       ``make coverage`` do not run

``treelet_random`` draws its random entries as ``treelet_mixed_batch`` does and then
builds four entries for each of two treelet-mode contexts, in random slots of the table:
two enabled entries that share a cell, a disabled entry of the context and an enabled
entry of another context, each around a cell of its own. One more cell is kept free. The
seven cells differ on every axis, and every entry is cut back on one axis until it holds
none of them but its own, so the free cell lies outside every entry. The lower entry of
the pair reaches x cell 0. A fifth of the rays go to these cells, or to any cell that
both entries of the pair hold, or start below the grid in x beside the shared cell. The
rest are drawn as in ``treelet_mixed_batch``. From the table as written and the matching
rule, the test counts the treelet-mode rays, NaN rays apart, that fall in each of these
cases and prints the counts of every round:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - The ray
   * - overlap
     - Its origin is on the grid and two or more enabled entries of its context hold it,
       so the lowest index wins
   * - other_owner
     - An enabled entry of another context holds its cells, below its treelet
   * - disabled
     - A disabled entry of its own context holds its cells, below its treelet
   * - outside
     - Its origin is on the grid and no entry holds its cells
   * - clamped
     - Its origin was clamped, and an enabled entry of its context holds the clamped
       cells (the pair's lower entry, for an x below the grid)

A round that sent no ray of some case fails the test.

The keygen unit test computes its expected keys with integer arithmetic on the decoded
floats, holding every magnitude as a multiple of 2^-149, so no expected value depends on
rounding. It counts each class of case it checked (faces and ties, exponent gaps of b and
b+1, exact bin boundaries, denormals, zeros, infinities, a NaN in each float, every
DIR_BITS in every context, markers, input gaps, output stalls and exact latencies) and
fails when a class was never met. The direction vector files are written by
``dv/scripts/dir_cases.py``. Their ``.expected`` files come from ``dv/scripts/cells.py``,
which ``make`` runs again before each ``cells_*`` run.

Glossy workload
~~~~~~~~~~~~~~~

``glossy`` sends the rays that one small glossy patch reflects, to show how well each key
mode gathers rays of similar direction into packets. The patch is 2 by 2 units, centred on
(40, 3, -25) and gently curved (y = 0.075 (s^2 + t^2) in patch coordinates s and t from -1
to 1), so its normal tilts smoothly by up to 8.5 degrees at the corners. It holds 16 by 16
surface points 0.125 apart. Each point sends four rays, drawn uniformly in a 20-degree cone
(10 degrees around the axis) about the mirror direction of the one incoming direction
(0.45, -0.75, 0.5), and the points send their rays one after the other in row order.
Every ray lies in octant 0, about three quarters of them on face y and the rest on faces z
and x.

The context uses CTX_EXP -6 and CTX_BASE (2432, 128, -1728). A cell is then 1/64 unit, so
neighbouring points lie eight cells apart and the points take cells 68 to 188 in x and z
and 64 to 73 in y, well inside the grid. Origin mode therefore sorts the rays by surface
point, and the Morton code that direction mode keeps at b = 3 (cells to 4 or 8) still
tells every point apart.

The test sends the same 1,024 rays three times, each run one batch closed by FILL: origin
mode, direction mode at b = 3 with PREFIX 0, and direction mode at b = 3 with PREFIX 8
(2 + 2b). For every run it prints the mean rays per packet, distinct direction bins per
packet and distinct surface points per packet, and the distinct bins of the whole run.
The direction bin is the face and both bins at b = 3, computed by the testbench from each
ray's direction floats apart from the reference model, so it means the same in all three
runs. The testbench's bin function is checked against the direction examples of the
specification first.

The three runs gave these figures with seed 1. Each run holds the same 98 distinct bins.

.. list-table::
   :header-rows: 1

   * - Run
     - Rays per packet
     - Bins per packet
     - Points per packet
   * - Origin mode
     - 16.00
     - 10.92
     - 4.00
   * - Direction mode, PREFIX 0
     - 16.00
     - 2.44
     - 14.20
   * - Direction mode, PREFIX 8
     - 8.33
     - 1.00
     - 7.57

In origin mode a packet holds the four rays of each of four neighbouring points, and their
cones spread over about 11 bins. Direction mode brings that down to between two and three
bins, and PREFIX 8 to exactly one at about half the packet length. The four rays of a
point mostly fall in different bins, so a direction-mode packet gathers rays of many
points.

With the same seed ``throughput_direction`` gave 0.466 rays per cycle and at most 2,268
cycles from close to last dispatch, against 0.467 and 2,264 for ``throughput``.

Treelet workload
~~~~~~~~~~~~~~~~

``treelet_workload`` sends the secondary rays of a small scene, to show how well each key
mode keeps a packet inside one treelet. The scene holds 16 top-level boxes in world units,
of mixed sizes and at positions that follow no power-of-two grid: a statue, a car, a tree
trunk and its canopy, a lamp cluster, an awning, a tower, a roof garden, two buildings, a
wall, a bridge, a floor slab, a hill, a distant mountain and a box below the floor.
Several overlap, such as the trunk and the canopy, the awning and a building, the roof
garden and the other building, and the floor slab and every object standing on it. The
entries are listed with small objects first, so they claim shared cells ahead of the large
ones.

The context uses CTX_EXP -3 and CTX_BASE (-480, -160, -480), so a cell is 1/8 unit and the
grid spans x and z from -60 to 68 and y from -20 to 108. The test converts each box with
the driver's rule. The hill lies wholly past the grid in x and the box below the floor
wholly below it in y, so both stay disabled, and the mountain reaches past the grid in x
and z and is clamped there. The test checks these three outcomes before it sends a ray.

Each box holds three surfaces, planes across it at a quarter, half and three quarters of
its extent along one axis. Each of the 1,024 rays starts at a random point of a random
surface of a random box, so the rays arrive in no spatial order, and leaves in a random
direction of octant 0. Rays of the two disabled boxes and of the mountain's part past the
grid are off the grid and get t = 31. The testbench computes the treelet of each ray from
the table and the grid with the rule of the specification, so it means the same in all
three runs.

The test sends the same rays three times, each run one batch closed by FILL: origin mode,
treelet mode with PREFIX 0, and treelet mode with PREFIX 5. For every run it prints the
mean rays per packet, the mean distinct treelets per packet, the share of packets that
span more than one treelet and the distinct treelets of the run. These are figures with
no target. The three runs gave these figures with seed 1. Each run holds the same 15
distinct treelets, the 14 enabled entries and t = 31.

.. list-table::
   :header-rows: 1

   * - Run
     - Rays per packet
     - Treelets per packet
     - Packets spanning treelets
   * - Origin mode
     - 16.00
     - 2.02
     - 65.6%
   * - Treelet mode, PREFIX 0
     - 16.00
     - 1.22
     - 20.3%
   * - Treelet mode, PREFIX 5
     - 14.42
     - 1.00
     - 0%

In origin mode about two packets in three mix rays of two or more treelets, because rays
in neighbouring cells of different boxes sort together. Treelet mode brings this down to
one packet in five, the packets that straddle the boundary between two treelets in the
sorted stream. PREFIX 5 ends those packets at the boundary, at the cost of about one
packet in ten more. Seeds 2 and 3 gave the same picture, with 1.97 and 1.92 treelets per
packet in origin mode and 1.19 and 1.17 in treelet mode at PREFIX 0.

With seed 1 ``throughput_treelet`` gave 0.467 rays per cycle and at most 2,283 cycles
from close to last dispatch, against the 0.467 recorded above for ``throughput``.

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
   * - Close markers keep command order behind earlier rays, and a flush marker that
       still waits in the context unit absorbs the next FLUSH
     - ``test-ath_ctx`` (marker_order), ``test-ath_ingest`` (marker_ordering),
       ``flush_after_last``, ``abort_after_last``, ``save_after_last``
   * - Markers that the input holds off wait in command order and none is lost. A FLUSH
       issued while a flush marker waits merges with it
     - ``markers_held``: with the output stalled the sort memory backs up and the input
       buffer stays full of rays of context 0, which lead every batch. ABORT 1, FLUSH,
       SAVE 2, FLUSH, ABORT 3 and FLUSH are issued. For 300 cycles no marker passes, no ray
       is taken, STATUS shows both aborts and the save and no end bit is set. After the
       output is released the key pipeline must receive exactly the markers ABORT 1,
       FLUSH, SAVE 2 and ABORT 3 in that order, and both aborts and the save must end
   * - A command that reaches the context unit in the cycle an abort or a save completes
       is decided on the state before the completion
     - ``command_meets_end``: an abort and a save of an empty context are first run alone
       to find the cycle e from which STATUS shows DISABLED. The same command is then
       repeated with ENABLE, DISABLE or ABORT decoded in e - 3, e - 2 (the meeting
       cycle) and e, and the test checks CMD_ERROR, the state and the end bit against
       the command table. The block must show its end in the same cycle as when alone.
       A command decoded in e - 1 is not tried, because the scoreboard decides commands
       from the state it has observed and cannot model that cycle. ENABLE in e after a
       save is left out too, because the scoreboard ends a save only on a SAVE_DONE read
       while the context is still DISABLED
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
   * - A context that turns ACTIVE reserves its minimum from the first cycle STATUS shows
       it ACTIVE, so a busy context past the free slots above that reservation gets no
       slot in that cycle
     - ``test-ath_ingest`` (reservation_by_state, with MIN 1024 on context 1 while
       context 0 holds 1,100 slots), and the quota assertion in every ingest case, which
       judges each grant against the admitting set of its own cycle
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
       ``counter_clear_traffic`` (COUNTER_CLEAR under port events, each output counter
       against the port events after the clear's decode cycle, and clears while rays wait
       at the input on a full store and on a context's maximum, with discards at the input
       head, each followed by a read of every ray counter). The scoreboard checks every
       read of a ray counter exactly, against its count of the events of the cycles before
       the read's decode cycle, each event counted in its cycle of the counter table.
       ``registers`` sends
       addresses at offsets 1 to 3 next to ID, THRESHOLD, PREFIX, CMD, CTRL, IRQ_STATUS
       and CTX_QUOTA and finds the registers and counters unchanged, and the scoreboard
       treats every unaligned access as unmapped. ``registers`` also finds CNT_RAYS_IN1
       and CNT_IN1_STALL read-only and the words 0x274 and 0x27C unmapped
   * - CTX_KEY reads 0x30 after reset in every context, MODE and DIR_BITS read back and
       reserved bits read 0. A write is refused, and changes nothing, for DIR_BITS outside
       1 to 5 (also when a strobe merge into byte lane 0 makes it so), and for a context
       that is ACTIVE, ABORTING or SAVING or holds a slot in the write's decode cycle. The
       key outputs change only with an accepted write, in the cycle after its decode cycle
     - ``test-ath_regs`` (ctx_key: each context, DIR_BITS 0 to 7 in both modes, writes with
       and without lane 0, each busy state with no slot held, occupancies of 1, 2,048 and
       one drawn at random, state and occupancy changed in the setup, decode and PREADY
       cycles. The model compares ``o_ctx_key_mode`` and ``o_ctx_dir_bits`` in every cycle,
       and the random accesses include CTX_KEY with half the contexts empty), ``registers``
       (reset values, read-back, DIR_BITS refusals, refused in the access right after an
       ENABLE and taken in the access right after a DISABLE), ``reset_edge`` (0x30 again
       after reset). The scoreboard decides every CTX_KEY write from the context's state
       and occupancy in the decode cycle. It learns that an abort or a save has ended only
       when software reads the interrupt bit, so until then it expects the write refused
   * - A DISABLE decoded in cycle d: rays that dispatch takes up to d + 1 are output,
       every later one is dropped, counted and flags RAY_DROPPED, and at most ten leave
       after d + 1
     - ``disable_boundary`` (four DISABLEs while a batch streams at full rate, with takes of
       the context on both sides of the boundary), ``disable_inside`` (output held: the
       output count equals the takes up to d + 1, at most ten, and the model counts the
       bypass drops at dispatch apart from the input discards)
   * - RAY_DROPPED is set by a drop at dispatch, and a discarded NaN ray sets RAY_DROPPED
       but neither NAN_RAY nor CNT_NAN_RAYS
     - ``drop_flags``, ``disable_inside``
   * - A hardware event that sets an IRQ_STATUS bit in the cycle software clears it
       leaves the bit set
     - ``irq_set_meets_clear``: a discard at the input head placed from 8 cycles before
       to 2 cycles after the decode cycle of a RAY_DROPPED clear, with the bit set and
       enabled before. The specification does not give the cycles from the discard to
       the bit, so the test requires the offsets that leave the bit set to be every
       offset from some lowest one up, 0 included, and at that lowest offset ``o_irq``
       must stay high through the clear. On seeds 1 to 5 the lowest offset was 0
   * - The marker of a FLUSH, ABORT or SAVE decoded in d is taken into the marker head
       in d + 2, every ray accepted up to d + 1 that the marker must follow is ahead of
       it, and neither TREADY drops for the marker
     - ``marker_cycle``: with ten rays each of contexts 0 and 1 in the open batch and
       input 0 idle, each command is decoded for context 0 with a probe ray of context 1
       offered in d - 1 to d + 3. The probe must be accepted in the cycle it is offered.
       A FLUSH probe accepted up to d + 1 must close with the batch and a later one must
       not, which the batch sizes show. An ABORT or SAVE marker does not follow the
       probe, so the probe's place comes from the round robin, and the test checks
       whether it leaves without another FLUSH. Input 0 made the last move, so the round
       robin takes the marker in d + 3, ahead of a probe accepted in d + 2. An ABORT probe
       accepted in d + 1 is behind the marker as well, because the ABORT takes context 0
       out of the contexts that reserve slots, and the probe's context, above its
       minimum, then gets no slot in d + 2 and d + 3
   * - Configuration writes with rays inside take effect at the cycles of the
       specification's table
     - ``config_timing``: CTX_EXP and CTX_BASE while rays stream in (the scoreboard keys
       every ray with the value of the cycle it enters the key pipeline), BYPASS with the first ray
       accepted in d + 1, CTX_QUOTA raised with a ray waiting (exactly one grant by the
       read decoded in d + 3) and lowered under full-rate grants (exactly five grants
       between reads decoded in d - 3 and d + 3), TIMEOUT and WATERMARK closing a batch in
       d + 1, TIMEOUT 0 stopping a running timeout, PREFIX rewritten while a batch streams
       (the scoreboard judges each TLAST by the PREFIX of the ray behind it).
       ``config_window``: two rays wait at the input head on a quota while CTX_EXP or a
       CTX_BASE is written 3 to 12 cycles after the quota write that lets them in, so they
       enter the key pipeline on both sides of the write, and BYPASS is flipped under
       full-rate traffic with rays accepted before the write leaving the key pipeline
       after it
   * - Rays accepted shortly before a DISABLE, an ABORT or a save write error are admitted
       or discarded at the input head and dropped, diverted or output at dispatch by the
       state of each decision's cycle
     - ``bypass_state_change``: bypass rays accepted in each of the 32 cycles before the
       change over the rounds of each kind, with and without output backpressure. With
       rays at 30% of the input rate, a save round can find every ray of the context
       already taken by dispatch and drain before the next one arrives. Such a save
       writes no burst, so the error injected on its first burst never happens, and the
       round must end with SAVE_DONE. At most four of the 24 save rounds may end so
   * - CTX_KEY: reset value, DIR_BITS 1 to 5, unused bits and byte strobes. A write is
       refused with PSLVERR and no effect while the context is ACTIVE, ABORTING or
       SAVING, or DISABLED with slots still held. An empty, disabled context takes the
       write while others hold slots, and its next rays get the new mode
     - ``dirkey_write_rules``. The state is read before and after each refused write.
       ABORTING and the DISABLED case are held by a stalled output in front of the
       context's rays, SAVING by a memory that gives no AWREADY, and CTX_OCC must still
       read non-zero after the refused write. The register reads back unchanged, and
       the rays sent after a refusal must keep the old mode. The scoreboard predicts
       PSLVERR for every CTX_KEY write in every test
   * - Treelet registers: ID 0x4154_0105, the reset values of every TREE_LO (0x3FFF_FFFF)
       and TREE_HI (0), of CTX_KEY and of the grid, MODE 3 refused, the field layout,
       TREE_HI bit 30 reading 0, byte strobes and the unmapped words around the table
     - ``treelet_registers``: every word is read after reset, written with a pattern of
       its own and read back with all the others, so no two words alias, and read again
       after a second reset. MODE 3 is refused alone and with a bad DIR_BITS, and a
       write whose strobes leave the MODE byte alone keeps the old MODE and is taken
   * - Treelet writes: a write is refused only when the entry is enabled before or after
       it and its owner before or after it is a locked treelet-mode context
     - ``treelet_write_rules``, under traffic, with context 0 running in origin mode,
       context 1 in treelet mode, context 2 in treelet mode and idle, and context 3 in
       direction mode. It covers every case of the specification's table, an owner
       change between the locked and the idle treelet-mode context in both directions
       (refused), hand-overs from the running origin- and direction-mode contexts to each
       other and to the idle context (taken), disabled entries of the locked context
       changed (taken), and writes on an enabled entry of the locked context whose
       strobes leave ENABLE or OWNER alone, or that strobe no byte (refused). The
       refusals are repeated with context 1 DISABLED while its rays wait behind the
       stalled output and with context 1 SAVING, and the same writes are taken once it
       is idle or back in origin mode. A refused write must give PSLVERR and read back
       unchanged, and rays at the centre of every box and one cell past it must keep
       their keys. An accepted hand-over must reach the new owner's rays. The scoreboard
       predicts PSLVERR for every TREE_LO and TREE_HI write in every test
   * - In treelet mode CTX_EXP and CTX_BASE are refused unless the context is DISABLED
       and holds no slot
     - ``treelet_grid_rules``: refused while context 1 runs, while it is DISABLED with
       rays behind the stalled output and while it is ABORTING, also with the value it
       already holds and with no strobe, while the idle treelet-mode context 2 takes the
       same writes. The later rays of context 1 must still find their boxes. Origin and
       direction mode take the writes under full-rate traffic with their usual timing,
       which the scoreboard checks ray by ray. Once context 1 is idle its grid moves to
       e = 3 together with its boxes, MODE 3 is refused, and the next rays find the new
       boxes
   * - THRESHOLD written below the open count, a marker behind the threshold ray, a
       context field written with rays inside
     - ``batch_close_rules``
   * - Every APB access has exactly one wait state. The access is decoded in its first
       access cycle, and PRDATA and PSLVERR come with PREADY in the second
     - ``test-ath_regs`` compares PREADY, PRDATA and PSLVERR with its model in every
       cycle, and its wait_state case changes FREE_COUNT in the decode cycle.
       ``registers`` checks one wait state and reads a command's effect in the next
       access. The scoreboard checks the one wait state of every access in every
       top-level test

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
     - ``test-ath_ctx_restore`` (counts 0, 1 and 2), ``irq_causes`` (RESTORE_DONE read
       in the access right after the command)
   * - RESTORE_DONE means the input has taken every record. Records that still wait at
       the input for a slot are then discarded by a DISABLE or saved by a SAVE
     - ``restore_done_waiting``: ten records into a context limited to nine slots,
       behind rays of context 0 that hold the stalled output. After RESTORE_DONE the
       tenth record must still wait in the restore head, CNT_RAYS_RESTORED must have
       grown by 9, RESTORE_RECORDS read 10 and the restore engine read free. A DISABLE is
       then accepted and discards the waiting record, and in a second round a SAVE is
       accepted and writes all ten
   * - Both inputs, the restore head and the marker head share one round robin, which
       moves one head per cycle
     - ``test-ath_ingest`` (round_robin_arbitration, round_robin_four_heads) with the
       restore port driven by the testbench, and the SymbiYosys proof of the input
       arbiter and marker rule (``make formal``). At the top level the scoreboard checks
       the order in part (see `Two ray inputs`_), ``round_trip`` restores under stream
       traffic and ``dual_restore_running`` under traffic on both inputs
   * - Bursts: INCR of 16-byte beats, at most 16 beats, contiguous from the area base,
       at most four outstanding per engine
     - Memory model and scoreboard in every save and restore test.
       ``save_error_middle`` must reach four write bursts outstanding.
       ``test-ath_ctx_save`` and ``test-ath_ctx_restore`` check the same rules on their
       own memories
   * - A write burst shorter than 16 beats ends on a 4 KB boundary or goes only once the
       context has drained, and rays that arrive after that drain go into later bursts
     - Scoreboard (a short burst that did not end on 4 KB fails unless the model saw the
       context drained between the ray that ends it and its AWVALID, and a later record
       must hold a ray admitted after that cycle). ``save_4k``, ``engine_busy`` and the
       error and reset tests check every burst run, and ``bypass_state_change`` sends rays
       of the saving context with gaps, so that on some seeds (seed 7) a short burst is
       followed by more. ``test-ath_ctx_save`` (short_last, and shorter bursts only after
       ``i_drained``)
   * - Bursts never cross a 4 KB boundary
     - Memory model in every test. ``save_4k`` and ``restore_4k`` use areas three
       records and 16 bytes below a boundary, ``save_basic`` and ``restore_basic``
       areas that cross one. ``test-ath_ctx_save`` (page_boundary) and
       ``test-ath_ctx_restore`` (4 KB boundary cases)
   * - A B response with no write response due, or an R beat with no read burst due, is
       taken and ignored whatever its response and sets STRAY_B or STRAY_R, which a read
       decoded two cycles after it finds set
     - ``test-ath_ctx_save`` (stray_b: strays while idle, between AW and WLAST, with
       WLAST ahead of AW and with SLVERR, around clean and failing saves),
       ``test-ath_ctx_restore`` (stray beats while idle, in the cycle of an AR
       handshake, around clean, failing and stopped restores), ``test-ath_regs``
       (the two bits). At the top level ``stray_b`` (with both engines idle, with a
       restore running, with the save's first AW waiting for AWREADY, and after that AW
       but before its WLAST, the last two with DECERR and SLVERR) and ``stray_r`` (idle,
       during a save, and with the restore's first AR waiting). Each reads IRQ_STATUS in
       the decode cycle two after the stray handshake, checks ``o_irq`` in the cycle
       after and STATUS unchanged, and the save or restore around it must end clean with
       every record. The memory model sends the stray responses, and the scoreboard
       follows the specification's rule for a response being due
   * - RREADY is high in every cycle from the third cycle after reset and never waits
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
   * - An ABORT around the end of a restore stops it when the context unit decides it in
       or before the cycle in which the input takes the last record, one cycle after its
       decode. Decoded in that cycle or later it meets a completed restore, which sets
       RESTORE_DONE, and acts as an ordinary abort
     - ``abort_restore_end``: 3 to 8 records at a fixed read latency are first restored
       alone. Each record's take is the cycle before its decision at the input head
       (``ev_ray_in`` or ``ev_drop_in``), since the input is otherwise idle. Then one restore runs per ABORT decode cycle, from four
       cycles before the last take to four cycles after ``o_irq`` rose for RESTORE_DONE,
       each ended by ABORT_DONE and a new ENABLE. A stopped restore must set neither end
       bit, take no record later than the cycle after the ABORT's decode, and read
       RESTORE_RECORDS equal to the records taken. A completed one must take every record
       and set RESTORE_DONE. Every round checks the context DISABLED and the restore engine
       free after ABORT_DONE, the last read beat ahead of the completion, no ray on the
       output, and CNT_RAYS_RESTORED and CNT_RAYS_DROPPED
   * - A FLUSH marker follows every record that the restore head holds when the FLUSH is
       decoded, as it follows stream rays
     - ``flush_waiting_records``: six rounds with the output stalled. A target context is
       held at its quota maximum, so the first of 4 to 12 restored records waits in the
       restore head, and one or two FLUSH commands are decoded while it waits. In two
       rounds a ray of a second held context also waits at input 0's head. No marker may
       move while the record waits, and after the release the first marker must follow
       the record (and the ray), with one marker per FLUSH. The batches rebuilt from the
       key pipeline's output, the close causes, CNT_CLOSE_MARKER, CNT_CLOSE_PRESSURE,
       CNT_RAYS_RESTORED, RESTORE_RECORDS and RESTORE_DONE are checked, and each batch
       must leave as its expected set of ray IDs. A model that lets the marker pass the
       record stops it on seeds 1 to 5
   * - The records of a save follow the saved context's key mode, and restored rays
       take the key mode of the context they are restored into
     - ``dirkey_save_restore``: a direction-mode context saved and restored into an
       origin-mode context, then the reverse. The records must be in the saved context's
       key order and the restored batch in the target's, with every key on the sorted
       stream checked against the model
   * - The records of a treelet-mode context follow its treelet keys, and restored rays
       take the mode, grid and table of the context they are restored into
     - ``treelet_save_restore``: a treelet-mode context saved and restored into an
       origin-mode context, a direction-mode context saved and restored into a
       treelet-mode context, and a treelet-mode context restored into another
       treelet-mode context with a grid and entries of its own. Every save holds NaN
       rays. The records must be in the saved context's key order and the restored batch
       in the target's, with every key checked
   * - A bypass context is saved from the bypass FIFO and the sort, and a restore into
       the same context takes the CTX_KEY, grid and BYPASS written after the save
     - ``save_restore_rekey``: context 1 in origin mode holds 24 bypass rays behind the
       stalled output and 50 sorted rays, a sixth of them NaN rays. At least 14 bypass
       rays and all 50 sorted ones must be saved, and the rest leave on the output. The
       context is then set to direction mode at b = 4 with another grid, and the records
       are restored into it under stream traffic of contexts 0 and 1, then restored
       once more with BYPASS set. The scoreboard keys every restored ray with the
       configuration of its cycle in the key pipeline
   * - A FLUSH in the cycle in which a waiting flush leaves a full marker queue
     - ``test-ath_ctx`` (flush_meets_full_queue)
   * - The restore reader never has more than four read bursts outstanding
     - ``restore_burst_limit`` (bursts of 16, 8, 1, 8 and 3 beats near a 4 KB
       boundary at long latency, so the limit binds)

Hit return path
~~~~~~~~~~~~~~~

The hit scoreboard sees every hit handshake at the input and decides its admission from
the state of its context in that cycle. Each pulse of ``ev_hit_close`` hands over the
oldest ``hit_open_count`` admitted hits that were not handed over yet. The model sorts
them by hit key and arrival and expects them on the hit packet output in that order,
compared bit for bit on TDATA and TUSER. The store reads of the drain
(``hit_rd_valid`` and ``hit_rd_data``) must return the hits of the handed-over batches
in that same order, and each return is the cycle in which the drain takes the hit. A hit
taken while its context is DISABLED or ABORTING is dropped in that cycle and must be
missing from the output, and every other hit must leave. The drain may hold at most four
taken hits that are still to be output. TLAST is predicted from the packet length, the end
of the bin and the fate of the next hit of the bin. For example, a batch with keys
(1, 7) × 18, (0, 9) × 2 and (1, 3) × 1 must give packets of 2, 1, 16 and 2 hits in that
order.

Admission and drain fate are exact, because the context states come from ``ctx_state``
in the cycle they apply to. The model runs eight cycles behind the ports, so it has seen
every state change of a cycle before it decides on that cycle. When a beat's TLAST hangs
on the next hit of its bin, that hit must have been taken no later than the cycle in
which the beat was first offered, because the drain holds a beat until the next hit's
fate is known. A beat offered earlier fails, so every TLAST is checked against a known
fate in the beat's own cycle. With the RTL of this release the beat leaves one cycle
after the next hit's take at the earliest, but the model would also take a beat in the
take cycle itself.

On every hand-over the scoreboard checks the cause against the conditions of the
specification. The cause must be possible in that cycle, and no cause of higher
priority may be certain. FILL is certain when the count is at or above HIT_THRESHOLD,
FLUSH when a hit admitted before a flush was still open four cycles after the flush,
STANDING when the batch holds a hit of a context that is ABORTING or SAVING, and BINS
when the batch holds 32 keys and an admitted hit with a new key waits. TIMEOUT needs
HIT_TIMEOUT cycles since the first hit, less four cycles of slack. A batch with more
than 32 keys fails, and so does a cause code outside the five. A hand-over with no free
entry must take 224 hits and count as FILL, because the drain is idle only once it has
freed every entry.

In every cycle it also checks that the free, open and draining entries plus the 32
reserved entries add up to 256 and that ``hit_open_count`` never exceeds the admitted
hits not yet handed over. ``hits_held[c]`` must equal the model's count for context c in
every cycle. That count holds the admitted hits not yet handed over and the handed-over
hits that have neither left nor been dropped by the drain, each counted from the cycle
after its handshake and until the cycle after it leaves or is dropped. A held-count
mismatch is printed in the cycle it is seen and fails the test at its end, so the test's
other checks still run. In the cycle in which an abort or a save decides to complete,
which is the cycle before STATUS shows DISABLED, the model must hold no hit of the
context, and a saving context must admit none. Every output beat of a batch must come
within (hits in the batch + 32) cycles of the hand-over while the output has not stalled
since. A HIT_HELD read must equal ``hits_held`` in its decode cycle. HIT_STATUS reads
must match the observation points in the decode cycle or the cycle before. Both read
their quiet values once nothing is left. At the end of every test that used the hit
path, the held counts, HIT_STATUS and every hit counter are read and compared with the
model. A drain drop counts in CNT_HITS_DROPPED in its take cycle, so a counter clear
decoded in that cycle loses it.

The drain reports a drop in its take cycle, so ``hits_held`` goes down in the cycle
after the take whether the hit leaves or is dropped. ``hit_abort_save``, ``hit_disable``,
``hit_state_edge`` and ``hit_drain_edge`` check this on every drop, and none of them is a
listed known failure.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Every admitted hit leaves once with TDATA and TUSER as received, in hit key
       order and arrival order within a batch, in packets that end at 16 hits, at the
       end of a bin and before a dropped hit
     - Hit scoreboard in every top-level test. ``hit_stream`` (four contexts, uniform
       and skewed shader IDs, input gaps and bursts, random ready and long stalls),
       ``hit_one_key`` (224 hits of one key: one FILL batch, 14 full packets, TLAST on
       every 16th hit)
   * - A batch holds at most 32 keys, and a hit with a 33rd key waits and hands the
       batch over by BINS
     - ``hit_keys_32`` (three hits of each of 32 keys give one batch of 32 packets),
       ``hit_keys_33`` (the 33rd key arrives with every bin taken)
   * - At most 224 hits are held, the input stalls with the store full, and the path
       drains once the output moves
     - ``hit_store_full`` (output stalled, 300 hits offered: HIT_STATUS shows no free
       entry, HIT_HELD adds up to the hits accepted, then all 300 leave)
   * - Hand-over causes FILL, FLUSH, STANDING, BINS and TIMEOUT, counted under the first
       cause that holds. A hit that waits for a free entry is no cause of its own, and
       the reserved counter word 0x260 reads 0 with no error and refuses writes
     - Hit scoreboard on every hand-over and on every read of 0x260. ``hit_causes``
       reaches each cause on its own: FILL at the threshold and after HIT_THRESHOLD is
       written below the open count, FLUSH, TIMEOUT of a single hit (out no earlier than
       60 and no later than 101 cycles after its handshake with HIT_TIMEOUT 60), STANDING
       through a SAVE, BINS through a 33rd key. With a batch of 1, 2, 3, 4 or 60 hits held
       at the output while the open batch fills the store, the input must stall with no
       free entry, and once the output moves the waiting hits must join and a hand-over
       of 224 hits with no free entry must count as FILL. Every test that used the hit
       path ends by reading 0x260 twice around a refused write
   * - With HIT_TIMEOUT 0, a HIT_FLUSH in any cycle after the last hit's handshake
       sends every hit out
     - ``hit_flush_offsets`` decodes the flush 1 to 13 cycles after the last handshake,
       after one to four hits, and waits for every hit
   * - ABORT and SAVE complete only with no held hit of the context, hits of a saving
       context are output and those of an aborting context dropped, and no hit admitted
       before the completion leaves after it
     - ``hit_abort_save`` (hits of the context in the draining and the open batch with
       the output stalled: STATUS keeps ABORTING or SAVING over 20 reads in about 500
       cycles and the done bits stay clear, HIT_HELD reads 0 once the state reads
       DISABLED, then the context is enabled again and only its new hits leave),
       ``hit_causes`` (STANDING save), ``hit_drain_edge`` (ten aborts), and the hit
       scoreboard in the decision cycle of every completion
   * - A save that fails on a write error ends with SAVE_ERROR only once the context
       holds no hit
     - ``save_error_held_hits``: SLVERR on the first write burst while hits of the
       context sit in the drain in front of the stalled hit output and in the open hit
       batch. Once the rays have drained and every response is in, 15 reads over about
       450 cycles must show the context ABORTING with hits held and no SAVE_ERROR,
       SAVE_DONE or ABORT_DONE. After the hit output is released the context must read
       DISABLED with no hit held, SAVE_ERROR alone is set, SAVE_RECORDS reads 0 and no
       hit from before the error leaves once the context is enabled again
   * - DISABLE does not wait for hits. Hits inside are dropped at the drain, or output
       if the context is enabled again before the drain takes them
     - ``hit_disable``, which lets at most the drain's reach of four hits of the
       disabled context leave after the DISABLE
   * - A hit is admitted by its context's state in its handshake cycle, and the drain
       decides its fate by the state of the cycle in which it takes the hit. A command
       decoded in cycle d decides the hits accepted or taken from cycle d+2
     - ``hit_state_edge``: eight rounds, each a DISABLE or an ABORT of one context with
       a hit of that context accepted in every cycle from six before to six after the
       decode cycle, and an earlier batch in the drain with the output ready 30% of the
       time. After a DISABLE, HIT_HELD must count exactly the hits accepted up to cycle
       d+1. The hit scoreboard decides every admission and drain fate exactly. The input
       side meets every offset on every seed, but the drain takes a hit of the context
       in the last cycle before its state changes only on some seeds (4 and 7 of seeds
       1 to 8)
   * - The drain decides each hit by the state of its take cycle inside a bin, a drop
       ends the packet before it with TLAST, and HIT_HELD follows every drain drop in the
       next cycle
     - ``hit_drain_edge``: 30 rounds of a batch with two bins of 24 hits of one context
       at a stalled output. The output then opens, always ready or ready half the time,
       and 0 to 40 cycles later a DISABLE, an ABORT or a DISABLE followed within a few
       cycles by an ENABLE is written. The test fails unless each kind took effect at
       least once between two hits of one bin, an ENABLE did so at least once, at least
       one packet was cut by a drop, and the scoreboard saw each of the ten aborts
       complete. On seeds 1 to 5 each kind met a bin in 4 to 6 of its 10 rounds
   * - A counter clear loses a drain drop taken in its decode cycle
     - ``hit_drain_edge`` writes COUNTER_CLEAR 0 to 4 cycles after each DISABLE that is
       not followed by an ENABLE and compares CNT_HITS_IN, CNT_HITS_OUT,
       CNT_HIT_PACKETS and CNT_HITS_DROPPED with the model once the round has drained.
       It fails unless one clear was decoded in a cycle with a drain drop. On seeds 1 to
       5, 7 to 9 of the 10 clears met a drop, and after each of them CNT_HITS_DROPPED read
       one more than the model while every other clear and counter matched
   * - Reset clears the hit path, its registers and counters, and the hit ports follow
       the reset rules
     - Hit scoreboard at every reset, ``hit_reset_mid`` (reset with hits in the open
       batch, in the drain and at the input, then 300 hits)
   * - HIT_THRESHOLD legal range with PSLVERR, byte strobes, HIT_TIMEOUT, HIT_STATUS
       fields, HIT_HELD, read-only hit registers, HIT_FLUSH with any context field,
       counter clear
     - ``hit_registers`` (drain busy and a pending flush are read with the output
       stalled), ``registers``
   * - Rays and hits do not wait on each other
     - ``hit_ray_mixed`` (3,000 rays and 3,000 hits with both outputs backpressured at
       random), ``throughput_hits``
   * - At least 0.9 hits per cycle with eight shader IDs per context and HIT_THRESHOLD
       96, and every hit out within (hits in the batch + 32) cycles of its hand-over
     - ``hit_throughput`` fails below 0.9 and prints ``MEASURE hit_throughput``. It also
       runs 16 shader IDs per context, where BINS hand-overs set in, and prints
       ``MEASURE hit_throughput_16_ids`` beside it with no target. The latency bound is
       checked on every beat of every test without output stalls
   * - The ray targets hold with hit traffic on the hit ports
     - ``throughput_hits`` runs the ray throughput traffic with 16,384 hits at full
       rate, fails below 0.45 rays per cycle or above 3,500 cycles from close to
       dispatch, and prints ``MEASURE throughput_hits``
   * - A drop at the drain counts in CNT_HITS_DROPPED in the cycle the drain takes the
       hit, so a COUNTER_CLEAR decoded in that cycle loses it and counts every later drop,
       and HIT_HELD goes down in the next cycle. Hits that leave on the output follow the
       same rules
     - ``hit_drop_clear`` and ``hit_held_drop``: 120 hits of one key wait in the open
       batch, their context is disabled and a HIT_FLUSH sends them to the drain, which
       drops one in every cycle. The first decodes a COUNTER_CLEAR among the drops and
       compares CNT_HITS_DROPPED with the drops after it, the second compares
       ``hits_held[2]`` with the drops of the cycles before, in every cycle.
       ``test-ath_hit_drain`` checks every drop event in the cycle of its fate.
       ``hit_out_clear`` and ``hit_held_out`` run the same batch with the context active,
       against CNT_HITS_OUT and the output handshakes, and pass
   * - A HIT_THRESHOLD or HIT_TIMEOUT write decoded in cycle d governs the hand-over
       decisions from cycle d+1
     - ``hit_threshold_raise``: with HIT_THRESHOLD 16 and 15 hits of one key in the
       open batch, the 16th hit joins in the decode cycle of a write of 224. The batch
       never holds 16 hits in a cycle whose threshold is 16, so no hand-over may follow
       within 300 cycles. ``test-ath_hit_gather`` raises the threshold the same way,
       lowers the timeout under an open batch and checks the decision of the next
       cycle, clears it in the last cycle before the batch reaches it, and writes both
       in random cycles near the open count and age
   * - Hit path storage at most 56,000 bits
     - Not covered by simulation. It needs ``make synth``

The hit throughput runs gave these figures with seed 1.

.. list-table::
   :header-rows: 1

   * - Run
     - Hits per cycle
     - Other figures
   * - ``hit_throughput``, 8 shader IDs per context
     - 0.969
     - 86 batches, all by FILL, up to 224 hits each, latency bound met with 29 cycles
       to spare
   * - ``hit_throughput``, 16 shader IDs per context
     - 0.876
     - 369 batches, 368 of them by BINS
   * - ``throughput_hits``
     - 0.969
     - 0.468 rays per cycle, 2,266 cycles from close to last dispatch

Two ray inputs
~~~~~~~~~~~~~~

The scoreboard follows both ray inputs in every top-level test. A ray accepted at an
input joins that input's queue in the model, and every move at the heads is placed on the
head that ``in_move`` names, in the cycle of the move. ``in_move`` is checked against
``ev_ray_in``, ``ev_restored`` and ``ev_drop_in`` in every cycle, and the head that moves
must hold a ray of the fate it gets, or for the marker head an outstanding FLUSH, ABORT or
SAVE decoded at least three cycles before. Rays and markers must enter the key pipeline in
the order they moved. A ray on the input that does not own its context must be discarded whatever the
context's state. The model keeps each context's PORT from the cycle after the write's
decode cycle, and predicts PSLVERR for every CTX_CFG write that changes PORT unless the
context is DISABLED with no slot and no hit in the decode cycle. Every packet beat must
carry in TDEST the PORT of its context in the cycle dispatch took the ray, and every hit
packet beat the PORT in the cycle the drain took the hit.

When a close marker moves, no ray that it must follow may still wait at either input. For a
FLUSH decoded in d these are the rays accepted up to d + 1 (and no earlier than the
previous marker's move), and for an ABORT or SAVE the rays of its own context among them.
Restored records are checked the same way. An ABORT or SAVE marker must not pass a waiting
record of its own context, and a FLUSH must not pass the oldest waiting record that the
restore head had surely taken before the marker was picked up. The round-robin pointer is
known at every move, and a ray to discard can always move, so no input head ahead of the
winner, and none in a cycle without a move, may hold one. CNT_RAYS_IN1, CNT_IN1_STALL and
CNT_NAN_RAYS are counted with the other ray counters, and every ray counter read must be
exact. The limits of these checks are listed under `Open items`_.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Both inputs at full rate meet the ray targets, and each input gets about half the
       moves
     - ``dual_throughput`` sends 8,192 rays on each input, from the contexts that input
       owns, with random owners (each input owns at least one context) and random
       configurations. It fails below 0.45 rays per cycle, above 3,500 cycles from close
       to dispatch, or when either input made less than 45% of the moves made while both
       inputs still had rays to send. It prints ``MEASURE dual_throughput`` with both
       shares and the number of moves placed by ``in_move`` and checked against the
       round robin. ``dual_input1_idle`` sends the same 16,384 rays on input 0 alone with
       every context on input 0, under the same targets, and fails on any move of input 1
       or any admission that the model counts for CNT_RAYS_IN1
   * - Both packet outputs carry the PORT of the ray's or hit's context in TDEST, and an
       active context keeps its PORT
     - ``dual_tdest``: random owners and one bypass context, 800 rays on each input and
       1,500 hits of all four contexts with eight shader IDs, and TREADY high in 80% of
       the cycles on both outputs. CTX_CFG is read back after every PORT write, and a
       PORT change with BYPASS flipped is refused on every active context and must leave
       CTX_CFG unchanged. Every ray and hit beat must carry its context's owner, every
       context must have hits out, the bypass context rays out, and all 1,600 rays must
       leave. The contexts are then disabled and every owner is swapped for a second round
   * - A hit takes TDEST from PORT when the drain takes it, and PORT cannot change while
       the context holds a hit
     - ``dual_hit_port_change`` (review row P5): contexts 0 and 2 on input 0 send 20 hits
       that leave with TDEST 0. With 12 hits of context 2 held after its DISABLE, a move
       to input 1 is refused. Once a HIT_FLUSH has drained them, context 2 moves to input
       1 and is enabled again. Its next hits must leave with TDEST 1 and those of context
       0 with TDEST 0, and 20 rays on each input must leave with the TDEST of their
       context. Hits that the traversal unit still owes after CTX_OCC and HIT_HELD read 0
       cannot be seen by the block, so the rule that software waits for them is not tested
   * - A write that changes CTX_CFG.PORT is refused with PSLVERR and no effect unless the
       context is DISABLED with no slot and no hit. A write that keeps PORT may change
       BYPASS in any state
     - ``dual_port_writes``: CTX_CFG reads 0 after reset in every context. An idle
       context takes the change both ways, also with BYPASS in the same write. The change
       is refused while the context is ACTIVE, DISABLED with 20 slots in the open batch,
       DISABLED with hits held and no slot, and ABORTING with its rays behind the stalled
       output. Each refused write flips BYPASS too and must leave CTX_CFG unchanged.
       Writes that keep PORT change BYPASS while the context is ACTIVE and while it is
       DISABLED with slots held. Once each context is idle again the change is taken, and
       the moved contexts send 40 rays on input 1 that must leave with TDEST 1. Context 2
       is then moved to input 1 and saved. The change is refused while it is SAVING, first
       with 20 slots held behind the stalled output and again with no slot while its last
       write responses are due, and CTX_CFG and IRQ_STATUS must be unchanged, while writes
       that keep PORT still change BYPASS. A ray of context 2 on input 0 must then be a
       WRONG_PORT discard and one on input 1 must be saved, so SAVE_RECORDS, CNT_RAYS_SAVED
       and the save area hold all 21 rays before the move back to input 0 is taken
   * - A ray on the input that does not own its context is discarded at that input's head
       whatever its context's state, counts in CNT_RAYS_DROPPED and sets RAY_DROPPED and
       WRONG_PORT
     - ``dual_wrong_port``, with only WRONG_PORT enabled in IRQ_ENABLE. A ray of active
       context 1 among rays of context 0 on input 0 must be the only discard of 16
       decisions, and a ray of active context 0 among rays of context 3 on input 1 is
       discarded the same way. After each, CNT_RAYS_DROPPED must have grown by one, both
       bits must be set and ``o_irq`` high until the W1C clear. A ray of disabled context 2
       sets both bits on input 1 and only RAY_DROPPED on input 0, where ``o_irq`` stays
       low. With context 3 SAVING behind the stalled output, its ray on input 0 is
       discarded and its ray on input 1 admitted and saved (SAVE_RECORDS 11). With context 3
       ABORTING behind the stalled output, its ray on input 0 is discarded with RAY_DROPPED
       and WRONG_PORT and its ray on input 1 with RAY_DROPPED alone. Each adds one to
       CNT_RAYS_DROPPED and leaves CTX_OCC, CNT_RAYS_IN and CNT_RAYS_IN1 unchanged, and the
       12 held rays are then dropped at dispatch without WRONG_PORT before ABORT_DONE
   * - A wait for quota on one input does not close the batches that the other input
       keeps filling (review row P1)
     - ``dual_pressure_other_input``: context 0 on input 0 at a maximum of 64, contexts 1
       to 3 on input 1, THRESHOLD 1024. While input 1 sends 8,000 rays at full rate beside
       1,000 rays of context 0, context 0 must reach 64 slots and stall input 0, at least
       four batches must close, every one by FILL, and CNT_CLOSE_PRESSURE must read 0.
       Input 1 must take at least 0.45 rays per cycle, printed in
       ``MEASURE dual_pressure_other_input``. With input 1 stopped, context 0 alone must close at least three batches by
       PRESSURE within 2,000 cycles, each pulse 17 cycles after the batch's last join, and
       only the first batch after input 1 stopped may close by FILL
   * - An ABORT or SAVE marker follows only the rays of its own context, and a FLUSH
       follows every earlier ray, so it waits for a ray that its quota holds at either
       input
     - ``dual_abort_save_other_waits`` (review row P4): context 0 on input 0 at a maximum
       of 64 holds its slots at the stalled output, with two more rays in input 0's
       buffer and a third offered, and contexts 1 to 3 are on input 1. Five rays of
       context 1 on input 1 must be admitted. An ABORT of context 2 must reach DISABLED,
       and a SAVE of context 3 must end with SAVE_DONE and SAVE_RECORDS 0, each within 100
       cycles and with input 0 still stalled. A FLUSH and a later ABORT of context 2 must
       then wait: for 400 cycles no marker enters the key pipeline and context 2 stays
       ABORTING. Once the output is released the abort must complete and the flush marker
       enter the key pipeline behind the two buffered rays of context 0
   * - A FLUSH decoded after the marker head has taken an earlier flush marker sends a
       marker of its own
     - ``dual_flush_twice`` (review row P2): context 0 on input 0 at a maximum of 64 holds
       its slots at the stalled output, so ray a of context 0 waits at input 0's head. The
       first FLUSH is taken into the marker head and waits for a. A ray of context 1 on
       input 1 passes it, ray b of context 2 is accepted on input 0 behind a, and a second
       FLUSH is decoded while the first marker still waits. Until the output is released
       only the passing ray may enter the key pipeline. Then a, a marker, b and a marker
       must follow in that order, exactly two batches must close, both by MARKER with
       TIMEOUT 0, and a, b and the passing ray must leave
   * - An ABORT of the restore's target, decided in the cycle after its decode, admits the
       records judged at the restore head up to the decision cycle and discards those
       judged later. RESTORE_RECORDS counts both
     - ``dual_abort_restore`` (review row P3): 24 records into context 1 with a fixed
       read latency of 12 cycles and the memory always ready. A first restore alone gives
       the cycle in which each record is loaded into the restore head. Five restores
       follow, with the ABORT decoded from three cycles before to one cycle after the load
       of record 12. Each must load the records at their calibrated cycles up to the
       decision cycle, admit those loaded up to the decode cycle and discard the one loaded
       in the decision cycle, set neither RESTORE_DONE nor RESTORE_ERROR, and read
       RESTORE_RECORDS, CNT_RAYS_IN, CNT_RAYS_RESTORED and CNT_RAYS_DROPPED exactly. The
       sweep must hold a round with a discard and one without.
       ``dual_abort_restore_traffic`` restores 200 records into context 1 on input 1
       while 3,000 rays of context 0 arrive on input 0 and 3,000 of contexts 2 and 3 on
       input 1, and decodes the ABORT once 40 records are admitted. Context 1 has a
       maximum of 40 slots, so the next record still waits at the restore head when the
       ABORT is decided. Every record admitted at the restore head must have moved by the
       decision cycle and every discard after it, at least one record must be discarded,
       RESTORE_RECORDS must equal the two together and stay below 200,
       CNT_RAYS_RESTORED must equal the records admitted, and both inputs must accept rays
       after the ABORT
   * - FLUSH, ABORT and SAVE with both inputs at full rate
     - ``dual_commands_full_rate``: contexts 0 and 2 on input 0, 1 and 3 on input 1, and
       four rounds of 2,500 rays on each input. Each round decodes a FLUSH, an ABORT of a
       context of one input, a SAVE of a context of the other and a second FLUSH, 0 to 60
       cycles apart and with both inputs still sending, and the inputs change places
       between rounds. The abort must complete and the save end with SAVE_DONE, and the
       scoreboard checks every marker against the rays it must follow and every record
   * - A restore runs beside traffic on both inputs
     - ``dual_restore_running``: for each input, 300 records with random contexts and
       random bits above the TUSER are restored into a context of that input while both
       inputs send 2,000 rays. RESTORE_RECORDS must read 300, and both inputs must still
       be sending when the restore ends
   * - An abort and a save with the store full, both inputs stalled and pass 2 held by the
       stalled output
     - ``dual_pass2_stalled``: WATERMARK 0, context 0 on input 0 and context 1 on input 1,
       and 1,300 rays on each input with the output never ready, until both inputs have
       stalled with FREE_COUNT 0 for 64 cycles and STATUS shows pass 2 busy. An ABORT of
       context 0 follows, the output is released 400 cycles later and the abort must
       complete. The same corner is then set up again for a SAVE of context 1, which must
       end with SAVE_DONE and write at least one record
   * - Reset in traffic on both inputs, and a ray on each input in the first cycle after
       reset
     - ``dual_reset_mid``: random owners and 1,500 rays on each input with the output
       ready in 70% of the cycles, and reset while both inputs still send. In the first
       cycle after reset both TVALID must be high and both TREADY low, and both rays must
       be accepted in the second cycle after reset. ID, FREE_COUNT and every CTX_CFG must
       then read their reset values, CNT_RAYS_IN, CNT_RAYS_IN1 and both stall counters 0,
       and CNT_RAYS_DROPPED 2 with RAY_DROPPED and WRONG_PORT set, since the ray on input 1
       belongs to context 1, whose PORT is 0 again. Traffic then resumes with new owners
   * - CNT_RAYS_IN1 counts the rays admitted from input 1 and CNT_IN1_STALL the stalled
       cycles of input 1, in the cycles of the counter table, and restored records count
       only in CNT_RAYS_IN
     - ``dual_counters``: a ray on each input in the first cycle after reset must be
       discarded (CNT_RAYS_DROPPED 2, RAY_DROPPED and WRONG_PORT), and each stall counter
       must equal the stalled cycles that the testbench saw at its port after the first
       cycle after reset. Then contexts 0
       and 1 go on input 0 and 2 and 3 on input 1, with context 1 at a maximum of 200,
       input gaps of 10% and the output ready in 70% of the cycles. Each input gets 1,500
       rays with six wrong-input rays among them, and 30 records are restored into
       context 2. A COUNTER_CLEAR is decoded in mid-traffic, and the four counters are read
       about 50 and 550 cycles later and after the drain. Each read must equal the
       testbench's own count of the events from the cycle after the clear's decode cycle
       to the cycle before the read's decode cycle, taken from the ports and observation
       points, with the input of each admission given by its context at the key pipeline's
       input. The test fails unless every counter met events after the clear and
       CNT_RAYS_IN exceeds CNT_RAYS_IN1 by more than the 30 records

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
       PREADY in the third. Nothing counts as an input stall in that cycle.
       ``dual_reset_mid`` and ``dual_counters`` offer a ray on each input in that cycle
   * - Each of the 15 ready, valid, TLAST and ``o_irq`` outputs falls at the first edge
       with ``i_rst_n`` low when it was high in the cycle before, stays low through the
       first cycle after reset, and the block works again after it. ``o_hit_tready``,
       BREADY and RREADY are still low in the second cycle after reset and high in the
       third
     - ``reset_ports_fall``, in both builds. Each reset falls right after a cycle in which
       one group of outputs is high together: both ray TREADY, ``o_hit_tready`` and
       ``o_irq`` (CMD_ERROR enabled) with each packet output stopped on a last beat, PREADY
       with PSLVERR of a refused access in traffic, AWVALID and WVALID of a save with
       AWREADY and WREADY mostly low, and ARVALID of a restore with ARREADY mostly low.
       Every group is run once with a one-edge reset and once with a reset of 2 to 8
       edges. Traffic on both inputs and the hit input follows each reset, with a save
       and a restore after the engine groups. The test fails unless every one of the 15
       outputs was high before some reset edge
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
   * - A reset sampled low at one rising edge only returns the registers to their reset
       values, also right after a register write and in traffic, and the block works as
       after a longer reset
     - ``reset_one_edge``, in both builds. It first writes CTX_KEY 0x52 and CTX_CFG 0x2 of
       context 3 and a value other than the reset value to every other register that it
       reads back, sends traffic that leaves rays and hits inside, and resets. Six resets
       in traffic follow, with rays on both inputs, hits, a restore running and a save
       started, and writes of every writable register. Each reset falls at the end of a
       write's decode cycle, at its PREADY edge, or one or two edges later, and every run
       uses all four. A ray on input 0, a hit and an APB read are offered in the first
       cycle after each reset. The ray must be taken in the second cycle, the hit in the
       third, and the read must complete in the third with the reset value. Every
       register with a reset value (108) is then read against the register tables, and
       the test fails unless each register that the models can follow was away from its
       reset value at some reset. The test ends with traffic, a save and a restore checked
       end to end
   * - A command write that completes at a one-edge reset leaves nothing after it, also
       for a context that holds hits
     - ``reset_edge_command``: ENABLE, DISABLE, ABORT, SAVE and HIT_FLUSH, each with the
       reset edge at the end of the write's decode cycle, at its PREADY edge and one edge
       later. In each round at least 12 hits of the target context wait in the open batch
       behind a batch at the drain, and the drain outputs across the reset. After the
       reset, CTX_CFG of the context must read 0 in the first access and HIT_STATUS must
       show 224 free entries with no flush pending. Two hits per context sent before any
       ENABLE must all be dropped (CNT_HITS_IN 0, CNT_HITS_DROPPED 9, HIT_HELD 0), and
       rays on both inputs and 80 hits then run to their end with TDEST checked
   * - The netlist leaves reset with every control output known, and runs ray and hit
       traffic
     - ``make gate-reset`` (Icarus from X) and ``make gate-sim`` on the netlist, both
       outside CI. ``GATE_TEST`` names the top-level tests to run on one build, the
       smoke test by default. ``random_traffic`` sends no hits, so the hit path takes
       ``hit_one_key``, ``hit_stream``, ``hit_disable``, ``hit_abort_save``,
       ``hit_state_edge`` and ``hit_ray_mixed``
   * - No combinational path from an input port to an output port, ``i_rst_n``
       included
     - ``make elab`` checks the combinational cone of every input on the Yosys
       synthesis view, and ``make synth`` checks the netlist with
       ``syn/port_paths.tcl``. Neither is part of ``make test``, and ``make synth``
       runs outside CI

FP16 build
~~~~~~~~~~

The FP16 build (``PAYLOAD_FP16 = 1``) runs its own tests beside the FP32 build, which
keeps the whole suite. The top-level testbench is built a second time with the parameter
set and runs one test per ``make top16-test-NAME``, and ``make test`` runs the FP16
subset (``TOP_FP16_TESTS``) after the FP32 suite. Every FP16 top-level run but those
that measure a target (``throughput`` and ``save_delay_bound``) has random backpressure on the packet output, with
TREADY high in 60% of the cycles by default (``TOP_FP16_READY``). The unit testbenches of
the units that change take the same parameter and run as ``make test-<unit>_fp16``.

The reference model rounds every input ray by the rules of the specification with a
rounding function of its own, then predicts as in the FP32 build. So in the FP16 build
the scoreboard checks every packet beat, save record, key and counter against the rounded
ray, bit-exact and in the same cycle as in the FP32 build, and the key pipeline's input
observation point (``kg_in_valid``, ``kg_in_data``) in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Covered by
   * - Rounding and widening of one float follow the rules of the specification
     - ``test-ath_fp16`` checks ``ath_fp16_round`` and ``ath_fp16_widen`` against a
       model written from the rules with integer arithmetic on the bit fields: every
       binary16 value widened and rounded back, every single exponent with mantissas at,
       just below and just above each tie, with and without sticky bits, the overflow
       threshold (65,504, 0x477F_EFFF, 65,520 and their neighbours), the subnormal and
       zero boundary (2^-24, 2^-25, their neighbours and subnormal ties), single
       subnormals, ±0, ±infinity, signalling and quiet NaNs of both signs with payloads in
       the low 13 bits and in the top 9 bits, and several million random singles on a
       fixed seed. It counts each rounding class (tie to even up, tie to even down,
       overflow to infinity, underflow to zero, subnormal result, NaN quieted), fails
       when one was never met, and stops at the first mismatch with the input, expected
       and seen values
   * - Rounding a widened value gives back every binary16 value, and every NaN its
       quieted form
     - ``make formal`` (fp16 round trip, a SymbiYosys proof over ``ath_fp16_widen``
       followed by ``ath_fp16_round``)
   * - The input unit rounds every ray, from the stream and from the restore port, with
       no added cycle, so the store, the key pipeline and the NaN counter see only the
       rounded ray
     - ``test-ath_ingest_fp16``: the cases of ``test-ath_ingest`` in the FP16 build, with
       every store write and key pipeline input checked against a rounding function of
       the testbench, restore-port rays included, and every hand-over in the cycle of the
       FP32 build
   * - The store holds 154-bit payloads, and its skid entries and skid read follow the
       width
     - ``test-ath_store_fp16`` (the cases of ``test-ath_store``, read after write via
       skid and follow every write among them)
   * - Dispatch widens the payload between the store's read register and the output beat
       register, and before the save writer, with no added cycle. A held beat keeps its
       data while TVALID is high and TREADY low
     - ``test-ath_dispatch_fp16`` (widening checked against the testbench's own function,
       output beats held under TREADY low, save data)
   * - CONFIG reads 1 in the FP16 build and 0 in the FP32 build, refuses writes with
       PSLVERR whatever the strobes, and ID reads 0x4154_0105 in both builds
     - ``test-ath_regs_fp16``, ``test-ath_regs``, ``fp16_registers`` in both builds
   * - The main path on the rounded ray: order, packets, batches and the ray targets
     - ``smoke``, ``random_traffic`` (random output backpressure and input gaps),
       ``throughput`` (0.45 rays per cycle and the 3,500-cycle bound), ``identical_1024``
   * - Keys of the rounded ray: the octant from the sign bits, cells of far and special
       origins
     - ``corner_octant``, ``corner_far``, and the ``cells_fp16_*`` runs, which compare the
       reference model and the block with keys from ``dv/scripts/cells.py``. In FP16 mode
       the script rounds with NumPy's own float16 conversion and applies the NaN rule of
       the specification itself. The vector files hold ties and the values just below and
       above them, sticky bits, 65,504, 0x477F_EFFF and 65,520, 2^-24, 2^-25 and their
       neighbours, subnormal results, single subnormals, ±0, ±infinity, NaNs with
       payloads in the low and the top bits, and origins within one binary16 spacing of
       a cell edge on both sides
   * - Rays leave bit-exact as the rounded ray, with its keys and order
     - ``fp16_rounding_ports``: rays whose eight floats are rounding corners (ties to even
       up and down, just below and above ties, sticky bits, 65,504, 0x477F_EFFF, 65,520,
       2^-24, 2^-25 and their neighbours, subnormal results, single subnormals, ±0,
       ±infinity)
   * - NaN rays keep flag [4], the NaN key and CNT_NAN_RAYS, and leave with the quieted
       payload
     - ``fp16_nan_rays``: signalling and quiet NaNs of both signs with payloads only in
       the low 13 bits and in the top bits, in every lane
   * - The sign survives rounding, so -0.0 and infinite direction components select the
       octant of the unrounded ray
     - ``fp16_directions`` (also directions that round to 0 or overflow to infinity)
   * - Cells come from the rounded origin
     - ``fp16_far_origins``: origins far off the grid and beyond the cell range, and
       origins within one binary16 spacing of a cell edge on both sides
   * - With box bounds rounded by the driver, every ray inside the unrounded box matches
     - ``fp16_treelet_faces``: treelet mode with rays within one binary16 spacing of each
       face, inside and outside, the specification's example (e = -6, base x 6144, a box
       from x = 100.03 and a ray at 100.031) among them
   * - Records of the FP32 build are rounded on restore, and records of the FP16 build
       come back bit-exact
     - ``fp16_restore_fp32_records`` (singles that binary16 cannot hold and NaN payloads
       in the low bits), ``fp16_round_trip`` (the records hold the widened rounded ray),
       ``save_basic``, ``restore_basic``, ``round_trip``
   * - AXI error responses on save and restore, an abort and a save in pass 2 with the
       output stalled and the store full
     - ``save_slverr``, ``restore_decerr``, ``abort_pass2_stalled``,
       ``save_pass2_stalled``, and ``fp16_abort_pass2_held`` and ``fp16_save_pass2_held``,
       which check that the held output beat is the rounded ray before the command and
       400 cycles after it, and drain under random backpressure
   * - The restore reader's rate and burst rules
     - ``restore_rate``, ``restore_burst_limit``, ``fp16_restore_aligned_full`` (16
       records from a 4 KB-aligned address while the store is full, so the reader must
       wait with its smallest buffer, review row F1)
   * - A bypass ray read back from the store while its write still waits in a skid entry
       leaves with its payload exact
     - ``fp16_bypass_skid`` (bypass traffic at full rate beside a dispatching sorted batch,
       so reads meet writes on one bank). The skid entry cannot be seen at the ports, so the
       test fails unless some bypass rays are taken at the shortest delay after their
       write while a sorted batch dispatches
   * - Every cycle rule of the FP32 build holds, because rounding and widening add no
       cycle
     - ``config_timing``, ``marker_cycle``, and the scoreboard at the key pipeline's input
       in every test
   * - Reset in mid-traffic and at the first edge, and the first accesses after reset
     - ``reset_mid``, ``reset_edge``, ``fp16_reset_first_access`` (a ray, an APB access
       and a hit offered in the first cycle after reset ends)
   * - Both inputs at full rate on the rounded ray
     - ``dual_fp16_full_rate``: contexts 0 and 2 on input 0, 1 and 3 on input 1, context
       2 in direction mode, and 3,000 rays on each input at full rate under the subset's
       output backpressure. The first rays of input 1 hold a rounding corner in every
       lane and the later ones in about a third of the lanes, and input 1's ray IDs start
       at 0x8000 so that the rays of the two inputs are told apart. Every ray must leave
       once as the rounded ray with its ID, context, flags [3:0], NaN flag and octant, and
       with its context's owner in TDEST. The test prints ``MEASURE dual_fp16_full_rate``
   * - The dispatch delay while a save runs (both builds)
     - ``save_delay_bound``: a SAVE of a context holding 1,000 rays of one batch, a full
       batch of another context behind it, the write channel always ready and no output
       backpressure. It checks the delay of the second batch against the specification's
       statement (about 2D cycles), prints both batches' close-to-dispatch figures as
       ``MEASURE`` lines and prints the comparison with the 3,500-cycle target, which this
       case misses

The cover points of the rounding classes are in ``dv/coverage/tb_cover_fp16.sv``, bound
into ``ath_rsu`` of the FP16 build. The testbench classes each float of every ray
accepted at the ray input, so they count only in FP16 runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - What it shows
   * - ``cp_round_tie_even_up``
     - A float is a tie and rounds up to the even mantissa
   * - ``cp_round_tie_even_down``
     - A float is a tie and rounds down to the even mantissa
   * - ``cp_round_overflow``
     - A finite float rounds to infinity
   * - ``cp_round_underflow``
     - A non-zero float rounds to zero
   * - ``cp_round_subnormal``
     - A float rounds to a binary16 subnormal
   * - ``cp_round_nan_quieted``
     - A signalling NaN is quieted
   * - ``cp_round_nan_low_payload``
     - A signalling NaN with payload bits only in the low 13 bits is quieted, so it would
       become infinity without the quiet bit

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

The hit path has cover points of its own in ``dv/coverage/tb_cover_hit.sv``, bound into
``ath_rsu`` in the same way, and ``make coverage`` counts them with the others.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - What it shows
   * - ``cp_hit_close_fill``, ``_flush``, ``_standing``, ``_bins``, ``_timeout``
     - A hit batch is handed over by that cause
   * - ``cp_hit_close_one``
     - A hit batch of one hit is handed over
   * - ``cp_hit_close_224``
     - A hit batch of 224 hits is handed over
   * - ``cp_hit_store_full``
     - No hit store entry is free (cycles)
   * - ``cp_hit_input_stall``
     - Hit TVALID high and TREADY low (cycles)
   * - ``cp_hit_entry_wait``
     - Hit TVALID high and TREADY low with no free hit store entry (cycles)
   * - ``cp_hit_output_stall``
     - Hit packet TVALID high and TREADY low (cycles)
   * - ``cp_hit_packet``
     - A hit packet ends

``dv/coverage/tb_cover_keys.sv`` follows each context's mode and grid and the treelet
table from the writes that the block accepted at the APB port. This is exact, because a
context takes CTX_KEY, and in treelet mode its grid and every entry it can match, only
while it holds no ray. The treelet points look at each treelet-mode ray that enters the
key pipeline, apart from NaN rays.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - What it shows
   * - ``cp_batch_both_modes``
     - A batch on the sorted stream holds rays of origin and direction mode
   * - ``cp_batch_three_modes``
     - A batch holds rays of all three key modes
   * - ``cp_treelet_none``
     - No entry matches a ray whose origin was not clamped
   * - ``cp_treelet_one``
     - Exactly one entry matches
   * - ``cp_treelet_overlap``
     - Two or more entries match
   * - ``cp_treelet_entry_15``
     - Entry 15 is the lowest match
   * - ``cp_treelet_clamped``
     - An enabled entry of the ray's context holds the cells of a clamped origin
   * - ``cp_treelet_disabled``
     - A disabled entry of the ray's context holds the cells
   * - ``cp_treelet_other_owner``
     - An enabled entry of another context holds the cells

``dirkey_corners``, ``dirkey_mixed_batch``, ``dirkey_random`` and ``dirkey_write_rules``
are written to reach ``cp_batch_both_modes``, and ``treelet_corners`` and
``treelet_mixed_batch`` to reach ``cp_batch_three_modes``. The directed origins of
``treelet_corners`` are placed to reach every treelet point: the overlap of two boxes,
entry 15, an origin clamped onto the box of entry 7, a disabled entry and entries of
contexts 0 and 2 around the rays of context 1.

The second ray input has cover points in ``dv/coverage/tb_cover_ingest.sv``, bound into
``ath_ingest_arbiter``, so they count in ``test-ath_ingest`` as well as in the top-level
tests. The wait term of PRESSURE is covered in ``dv/coverage/tb_cover_batch.sv``. A head
can move in a cycle by the rules of the interface specification (section "Heads and
arbitration"), and a marker waits on a source while a follow bit stands on one of its
entries.

.. list-table::
   :header-rows: 1
   :widths: 34 54 12

   * - Name
     - What it shows
     - File
   * - ``cp_win_input0``, ``_input1``, ``_restore``, ``_marker``
     - That head moves
     - ingest
   * - ``cp_contend_input0_input1``, ``_input0_restore``, ``_input0_marker``,
       ``_input1_restore``, ``_input1_marker``, ``_restore_marker``
     - Both heads of the pair can move in one cycle
     - ingest
   * - ``cp_marker_waits_input0``, ``_input1``, ``_restore``
     - The marker is held and a follow bit is set on an entry of input 0, input 1 or the
       restore head
     - ingest
   * - ``cp_wrong_input0``, ``_input1``
     - A ray is discarded at that input's head because the other input owns its context
     - ingest
   * - ``cp_close_pressure_wait``
     - A batch closes by PRESSURE with FREE_COUNT above WATERMARK, so by a context's
       wait after 16 cycles without a ray joining
     - batch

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
* The top level checks the round robin of the four heads only in part. Admissions are not
  checked against it, because the model does not decide whether a waiting ray could have
  taken a slot in a given cycle or whether there was room behind the heads. Only input
  heads holding a ray to discard are checked ahead of the winner, because the model does
  not see when the restore and marker heads load. The scoreboard takes the batch order
  from the key pipeline's observation point and checks each batch against it, ties
  included, but it does not check the record order of stream and restored ties in a save.
* A FLUSH is checked against restored records only for the oldest waiting record that the
  restore head had surely taken, counted from the cycle after the record's third read
  beat. A FLUSH marker is matched to the oldest outstanding FLUSH, so when flushes merge
  the check of the later ones is looser.
* The scoreboard follows every ray through the observation points of the heads, the key
  pipeline, the bypass FIFO and the slot frees, and the context states through
  ``ctx_state``. So it decides each ray's admission, key, BYPASS value and fate in the
  cycle the specification gives, and counts CNT_RAYS_IN, CNT_RAYS_IN1, CNT_NAN_RAYS,
  CNT_RAYS_RESTORED and CNT_RAYS_DROPPED in the cycles of the counter table.
* The scoreboard does not compare flags [7:4] of a restored ray with the record,
  because the specification does not say whether they are kept.
* The scoreboard does not see the input take a restored record, so it treats an ABORT of
  the target as stopping the restore until software reads RESTORE_DONE. A test that decodes
  an ABORT after the last take says so with ``restore_not_stopped``.
* The slot cost and the absence of port-to-port paths on the netlist need
  ``make synth``, which runs outside CI.
* The hit scoreboard decides a hit's admission and its drain fate exactly. The only
  window left is for a hit that the model has not yet seen taken, as described under
  `Hit return path`_. The held-hit count is checked as an upper bound only while a drop
  state is near a resident hit of the context, because the model does not read the
  drain's drops from the count.
* ``tb_gate_rsu.sv`` reads every observation point at a port of the unit that drives or
  takes it, so each one arrives as a whole vector in the bit order of its port
  declaration. The per-context arrays ``occupancy``, ``hits_held`` and ``ctx_state`` are
  unpacked array ports, which the front end flattens with context 0 at the top
  (``o_held[31:24]``, ``i_ctx_state[7:6]``), the reverse of the HIT_HELD and STATUS
  layouts. With the contexts of all three reversed in a copy of the wrapper, smoke stops
  at the scoreboard's first context state check. On the netlist of release 1.4, with the
  contexts of ``hits_held`` or ``ctx_state`` reversed, or the two context bits of
  ``hit_rd_data`` swapped, hit_one_key, hit_stream and hit_state_edge each stopped in the
  scoreboard.
* On seed 1 the FP32 netlist passes smoke, random_traffic, treelet_corners,
  dirkey_corners, hit_one_key, hit_stream, hit_disable, hit_abort_save, hit_state_edge
  and hit_ray_mixed in ``make gate-sim``, and the FP16 netlist smoke,
  fp16_rounding_ports, fp16_round_trip and fp16_nan_rays. No other top-level test has run
  on these netlists, and no other seed.
