Ray input and slot allocation (ath_ingest)
==========================================

``ath_ingest`` takes rays from the AXI4-Stream input and from the restore engine, gives
each admitted ray a slot, writes its payload to the store and hands its key fields to
keygen. It is the only unit that writes slots. Close markers from the context unit join
the same stream, so they stay in order with the rays. The unit is split into three files:
``ath_ingest`` (arbiter, input buffer, output stage), ``ath_ingest_quota`` (occupancy
and grant flags) and ``ath_freelist``.

Ray path
--------

The stream, restore and marker inputs share a round-robin arbiter that takes at most one
item per cycle into a two-entry input buffer (``ath_reg_slice``). The source after the
last winner has priority. The input readies depend only on the buffer's skid entry, the
reset and the other two sources' valids, so no ready from the store or keygen reaches
``o_ray_ready``. During reset every ready is low, and in the first cycle after reset the
buffer is empty and the stream can be accepted.

The head of the buffer is where a ray is judged. In the same cycle we

* look up the ray's context state, and discard the ray if the context is DISABLED or
  ABORTING,
* otherwise check the context's grant flag and that the free list has a slot,
* and if both hold and the output stage has room, pop a slot and move the ray on.

A ray that is admitted but refused by its quota, or that finds the free list empty,
stays at the head and holds everything behind it. ``o_alloc_wait`` is high in every such
cycle. The state is looked up again in every cycle that the ray waits, so an abort or
a disable of its context discards it, while SAVE leaves it waiting (a saving context
still admits). A ray reaches the head one cycle after it is accepted at the earliest, so
a state change in that cycle already applies to it.

The output stage is one register that holds the payload, the slot and a ``written`` bit.
It offers the store write first. Keygen sees the item as valid only when the write has
been taken in an earlier cycle or is being taken in this cycle, which gives the ordering
that dispatch relies on. For example, with both sides ready a ray accepted in cycle t is
at the head in t+1, gets its slot in t+1, and its store write and keygen item both go in
t+2. ``o_kg_valid`` therefore depends on ``i_store_wr_ready`` in the same cycle, but never
on ``i_kg_ready``, and it never drops before keygen takes the item.

Close markers
-------------

A marker is an entry of the input buffer like a ray, with the marker's cause and
context. It needs no slot and no store write, and it goes to keygen with ``marker`` set.
Because the arbiter takes one item per cycle and the buffer and output stage keep their
order, a marker accepted in cycle t follows every ray accepted in t or earlier and comes
ahead of every later ray. When a marker and a ray are offered together, the arbiter
takes one of them and the other waits at most two cycles.

FP16 build
----------

With ``PAYLOAD_FP16 = 1`` the unit keeps every ray as eight binary16 values. Eight
``ath_fp16_round`` instances sit between the head of the input buffer and the output stage,
and the stage holds a ``half_payload_t`` of 154 bits instead of a ``payload_t`` of 282. The
rounding adds no cycle, so every timing rule above holds as written. Stream rays and restored
rays pass the same head, so both are rounded.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - FP32 build
     - FP16 build
   * - ``o_store_wr_data``
     - ``payload_t``, 282 bits
     - ``half_payload_t``, 154 bits
   * - Output stage payload
     - The ray as accepted
     - The ray rounded to binary16
   * - ``o_kg_data`` floats
     - The stage's singles
     - The stage's halves, widened by six ``ath_fp16_widen``
   * - NaN flag and ``o_ev_nan``
     - From the head
     - From the head

Keygen's inputs stay singles. We keep the halves in the stage and widen the six key floats
(origin and direction) behind it, so no stage has a rounding and a widening in series. The
widening then shares a cycle with keygen's first stage. Taken to floorplan on its own with
the flow's settings (WC corner, ideal clocks), the FP16 unit gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Arrival (ps)
     - Slack (ps)
   * - Input buffer head through the rounding into the stage
     - 715
     - 1,880
   * - Stage through the widening to ``o_kg_data`` (port budget 1,745 ps)
     - 556
     - 1,189
   * - Worst path of the unit (slot grant to ``o_ev_restored``, as in the FP32 build)
     - 1,379
     - 366

Keygen's dominant-axis compares need about 940 ps of its first stage, so the widening and
the compares together come to about 1.5 ns of the 2,604 ps cycle before wires.

Rounding keeps every NaN a NaN and never makes one, so the NaN flag is taken from the
unrounded head in both builds. An assertion compares it with the rounded lanes, and others
check that the rounding and the widening keep every sign bit.

The FP32 build's stage register (``s1_payload_r``) is declared outside the generate blocks,
and the FP32 code is unchanged apart from its place in a generate block. This keeps the FP32
build's elaboration, and therefore its netlist, identical to the release without the option.
The FP16 build leaves that register unread and synthesis removes it.

Quota flags
-----------

A ray of context c may take a slot when ``below_max[c]`` and either ``below_min[c]`` or
``headroom[c]``. All three are registered, so the grant is a mux and a few gates after
the flops. Its one other input is the check for a state change described below, which
starts at the context state registers.

``below_max`` and ``below_min`` are computed every cycle from the next occupancy, which is
the current one moved by at most one allocation and one free. We compare all three
possible outcomes (up, down, unchanged) with the quota and pick one at the end, so the
allocation decision does not sit in front of a comparator. ``below_min`` is also gated by
the context admitting, because only ACTIVE and SAVING contexts reserve.

``headroom[c]`` means that the free count is larger than the slots the other admitting
contexts still reserve, where context d reserves max(0, min[d] - occ[d]). The sum of three
clamped differences does not fit one cycle together with the compare, so it is computed in
a two-stage pipeline.

1. Each context's reservation is registered, together with the free count.
2. For each context the other three reservations are added and subtracted from the free
   count. The result is registered as three thresholds (above 0, above 1, above 2).

The pipeline output is two cycles old, and each allocation made in those two cycles can
lower a context's spare by at most one. The grant therefore picks the threshold that
matches the number of allocations in the last two cycles (a two-bit history). Frees that
the pipeline has not seen only make the flags more cautious. For a context running alone
the correction is exact, so it stops at exactly the headroom limit.

A change of any minimum, or of the set of admitting contexts, reaches ``below_min`` one
cycle later and the headroom flags two cycles later. We keep last cycle's minimums and
admitting set, and for one cycle after a change no headroom grant is made.

The two kinds of change differ in the cycle they first show. A new minimum governs grants
only from the cycle after it shows, because the grant in its first cycle is judged by the
old quota, so the stale flags are right in that cycle. A new state counts in the cycle it
shows. For example, context 1 with minimum 1,024 turns ACTIVE while context 0 holds 1,100
slots and 948 are free. In that cycle the flags still see context 1 as disabled and would
let context 0 take a slot from context 1's reservation. So the grant also compares the
admitting set with last cycle's, and when they differ no headroom grant is made in that
cycle either. The compare is a few gates behind the state registers and needs no flop of
its own.

The flags are held off for two cycles after reset for the same reason. During all these
cycles a context can still take slots below its minimum or wait, and it is never granted
too much.

Example: with minimums {0, 340, 340, 344}, all four contexts ACTIVE and only context 0
sending, the others reserve 1,024 slots. Context 0 takes slots while the free count is
above 1,024 and stops holding 1,024. If contexts 1 to 3 are then disabled, it goes on to
2,048. With the same minimums and only context 3 busy, it gets 2,048 - 680 = 1,368.

Free list
---------

After reset a 12-bit seed counter hands out slots 0 to 2,047 in order. Slots that are
freed while it runs, and every slot after it, go through a FIFO of freed slots. The FIFO
is kept in three ``ath_spram`` macros of 256 words of 34 bits, and each word holds three
11-bit slots (bit 33 is unused). Word n of the FIFO is at address n / 3 of macro n mod 3,
which the write and read pointers track as a macro index and an address without any
division. The capacity is 2,304 slots.

Around the macros sit small flip-flop caches.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cache
     - Role
   * - Gather, 2 slots
     - Freed slots collect here. The third free of a word goes with them into the word
       register
   * - Word register, 3 slots
     - A full word waiting for its macro write. It also drives the write data
   * - Pop cache, 8 slots
     - Slots ready to hand out. It is refilled three at a time from a macro read, and the
       allocation takes its head

A free is never refused. A read is issued when the pop cache, counting the words already
in flight, has room for three more slots. The macro inputs are registered, so a read
issued in cycle t reaches the macro in t+1 and its data lands in the pop cache at the end
of t+2. At one allocation per cycle the cache refills well ahead of running empty.

Reads and writes meet on a macro only when the read pointer and the write pointer name
the same macro. In that cycle the read goes first and the word write waits for one cycle.
It cannot meet a read again, because the next read goes to the next macro. The next word
needs three more frees, so the word register is always free again in time. A single-port
macro therefore never sees a read and a write in the same cycle.

While the FIFO holds no word, no read is in flight and the word register is empty, freed
slots and any gathered ones go straight into the pop cache if it has room. This bypass is
what lets the last one or two free slots be handed out, since a part-filled word would
otherwise never reach a macro. Every free slot is in the seed range, the macros, one of
the caches or a read in flight, and each of these reaches the pop cache on its own.

The free count is a separate counter, up on a free and down on an allocation. An
assertion checks every cycle that it equals the slots held in the counter range, the
macros, the caches and the reads in flight, and another that the occupancies and the
free count add up to 2,048.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Pulsed in the cycle that
   * - ``o_ev_ray_in``
     - a ray gets its slot
   * - ``o_ev_restored``
     - a restored ray gets its slot
   * - ``o_ev_nan``
     - a ray with a NaN in any of its eight floats gets its slot
   * - ``o_ev_drop``
     - a ray is discarded at the head
   * - ``o_ev_in_stall``
     - ``i_ray_valid`` is high and ``o_ray_ready`` is low

At most one ray leaves the head per cycle, so each pulse counts one ray. ``o_admit`` is
``o_ev_ray_in`` split by context, one-hot with the context of the ray that gets its slot.
The context unit holds a save back with it, because the occupancy counts the ray only
from the next cycle.

Flip-flops
----------

A generic Yosys synthesis of the unit (macros as black boxes) gives 1,308 flip-flops,
against a guide of about 1,200. Most of them are in the payload registers. The FP16 build
has 1,180, because its output stage holds 154 payload bits instead of 282.

.. list-table::
   :header-rows: 1

   * - Part
     - Flip-flops (approx.)
   * - Input buffer, two entries of 286 bits
     - 574
   * - Output stage (FP32 build, 172 in the FP16 build)
     - 300
   * - Occupancy, grant flags and headroom pipeline
     - 180
   * - Free list (seed, counters, caches, macro inputs)
     - 250

Verification
------------

The unit testbench (``dv/unit/ath_ingest``) takes ``PAYLOAD_FP16`` and runs in both builds
(``make test-ath_ingest`` and ``make test-ath_ingest_fp16``). It drives all three inputs and
random ready on
the store and keygen sides. It models dispatch as a list of slots that it frees after
random delays, at most one per cycle. It predicts from the specification the order of
rays and markers, the keygen fields of each ray, the slots handed out after reset, the
context check at each admission and discard, and the occupancy bounds. In every cycle it
checks conservation, that no slot is handed out twice, and ``o_admit`` against the oldest
waiting ray and the slot that its context takes by the next cycle.

The assertion ``a_grant_within_rule`` in ``ath_ingest_quota`` checks every allocation
against the quota rule. It takes each quota from the cycle after it shows and each state
from the cycle it shows, and in the cycle after a minimum moves it accepts a grant only
below the context's own minimum.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - What it checks
   * - first_cycle_after_reset
     - Outputs quiet in reset, a ray taken in the first cycle after it, slot 0 first
   * - random_traffic
     - 25,000 cycles of mixed traffic with fixed quotas, quota invariants every cycle,
       every slot handed out
   * - full_rate_alloc_free
     - No input stall over 7,000 cycles at one allocation and one free per cycle, every
       slot reused
   * - keygen_fields
     - A NaN alone in each of the eight floats, infinities, signed zeros in every octant
   * - discard_disabled_aborting
     - Discards in DISABLED and ABORTING, admits in SAVING, with state changes
   * - quota_maximum
     - A context stops at its maximum and continues when it is raised
   * - maximal_reservations
     - Minimums {0, 340, 340, 344} with one busy context, the others active and then
       disabled (1,024 then 2,048, and 1,300, 1,368, 1,708 for context 3)
   * - headroom
     - Grants below the minimum with no headroom left, then headroom freed by a disable
   * - reservation_change_settling
     - Context 1's minimum is raised to 1,024 while context 0 holds 1,100 slots and 948
       are free. Context 0 gets at most one slot, in the cycle the new minimum shows,
       and none after
   * - reservation_by_state
     - The same reservation made by context 1 turning ACTIVE with minimum 1,024.
       Context 0 gets no slot from the cycle the new state shows
   * - waiting_ray_save_and_abort
     - A ray waiting for a slot stays through SAVE and is discarded by an abort
   * - round_robin_arbitration
     - Restored rays alone at full rate, an even share with the stream, restored rays
       among markers
   * - single_free_slots
     - With every slot held, each single free reaches the waiting ray
   * - marker_ordering
     - Markers offered in 40% of cycles among rays and restored rays
   * - quota_and_state_changes
     - Random legal quotas and states while traffic runs
   * - reset_in_traffic
     - Eight resets of one to three cycles in mid-traffic, each followed by a ray in
       the first cycle
   * - no_added_cycle
     - Stream, restored rays and markers at full rate with both outputs ready. Every item
       reaches the store and keygen two cycles after it was accepted
   * - reference_rounding (FP16 build)
     - The testbench's own rounding and widening against values from the specification
       (NaN quieting, 65,520, 2^-25, single subnormals, signed zeros)
   * - rounding_at_ports (FP16 build)
     - Rounding corners on the stream and the restore port with held store writes and
       keygen items: ties, just below and above them, overflow, the zero boundary,
       subnormal results and signalling NaNs, and signed zeros in every octant

In the FP16 build the testbench rounds every accepted ray with a rounding function of its
own, written on the integer significand rather than after the RTL. It expects the rounded
halves at the store port and the rounded ray, widened, at keygen. Rays of both sources take
rounding corners in a fifth of their floats (three fifths in rounding_at_ports). In both
builds it checks that an offer to the store or keygen that is not taken stays unchanged.

All 18 cases pass in the FP32 build (``ath_ingest: 18 passed, 0 failed``) and all 20 in the
FP16 build, in about 25 seconds each with the build. To check the testbench, we
built copies of the RTL with one planted fault each, with assertions off. The faults
were no settling hold, no allocation-history correction, a word write that ignores a
read on its macro, a pop-cache overfill, early keygen valid, a marker taken together with
a ray, a skipped seed slot, a discarded ray loaded into the output stage, an admitted
aborting context, no bypass, a restore starved or passed over, and wrong event sources.
The testbench's own checks caught every one. A copy without the grant's state-change
check fails reservation_by_state with the assertion removed and ``a_grant_within_rule``
with it in, and a copy without the settling hold fails ``a_grant_within_rule`` (seed 1).
For the FP16 build we planted faults in copies of the converters and of the unit, with the
RTL assertions compiled out: ties rounded down, no carry into infinity at 65,520, signalling
NaNs not quieted, the sign of a widened zero dropped, two key floats swapped, a user field
changed on restored rays and keygen valid one cycle late. The testbench's checks caught
every one. These copies are not part of the repository.
