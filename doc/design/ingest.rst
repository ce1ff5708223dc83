Ray input and slot allocation (ath_ingest)
==========================================

``ath_ingest`` takes rays from the two AXI4-Stream ray inputs and from the restore
engine, gives each admitted ray a slot, writes its payload to the store and hands its
key fields to keygen. It is the only unit that writes slots. Close markers from the
context unit pass the same output stage, so keygen sees them in place among the rays.
The unit is split into these files.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``ath_ingest``
     - Output stage, key fields, events and the instances below
   * - ``ath_ingest_restore``
     - One-record restore head with its follow bit
   * - ``ath_ingest_entry``
     - NaN flag and, in the FP16 build, binary16 rounding of a ray on its way in (three
       instances, one per input and one for the restore port)
   * - ``ath_ingest_buffer``
     - Two-entry buffer of one ray input with a follow bit per entry (two instances)
   * - ``ath_ingest_arbiter``
     - Marker head, the heads' decisions, follow bits to set, round robin and wait bits
   * - ``ath_ingest_quota``
     - Occupancy and grant flags
   * - ``ath_freelist``
     - Free slot list

Heads
-----

There are four heads. Each ray input has its own two-entry buffer, whose first entry is
that input's head. Restored rays wait in a one-record restore head and close markers in
a one-marker head.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Head
     - Loaded from
     - Ready
   * - Input 0
     - ``i_ray_valid``, ``i_ray_data``
     - ``o_ray_ready``, high while the buffer's second entry is empty
   * - Input 1
     - ``i_ray1_valid``, ``i_ray1_data``
     - ``o_ray1_ready``, high while the buffer's second entry is empty
   * - Restore
     - ``i_restore_valid``, ``i_restore_data``
     - ``o_restore_ready``, high while the head is empty
   * - Marker
     - ``i_mark_valid``, ``i_mark_cause``, ``i_mark_ctx``
     - ``o_mark_ready``, high while the head is empty

Every ready is low while ``i_rst_n`` is low and depends on nothing but its own
registers, so no decision further down reaches an input. In the first cycle after reset
both buffers are empty and both inputs can take a ray. A ray taken in cycle t sits in
its buffer from cycle t+1, and a record or marker loaded in cycle t is judged from
cycle t+1. The restore and marker heads only reload the cycle after they empty, so each
takes at most one item every second cycle. The restore engine offers a record every
three cycles at most, and the context unit sends markers one command at a time, so
neither notices.

Judging a restored record only from the cycle after its handshake keeps the
specification's rule for an abort during a restore. The context unit decides the ABORT in some cycle and the
new state shows from the next. A record loaded in the decision cycle is judged against
the new state and discarded at the restore head.

Arbiter
-------

In every cycle each head decides on its own whether it can move, from registered flags.

* A ray to discard can always move. That is a ray whose context is DISABLED or ABORTING,
  or, at an input head, a ray whose context belongs to the other input (``i_ctx_port``).
  A discard never waits for a slot, a quota, a marker or output room. Restored rays come
  from no input, so they are never wrong-input discards.
* An admitted ray (context ACTIVE or SAVING, right input) can move when its context's
  grant flag is set, the free list has a slot and the output stage has room.
* The marker can move when no follow bit is left on any entry and the output stage has
  room.

A round robin then picks one of the heads that can move. The order is input 0, input 1,
restore, marker, and the head after the last winner has first priority. After reset the
last winner is the marker, so input 0 goes first. One head moves per cycle, so there is
still at most one slot allocation, one quota update, one discard and one store write per
cycle. A head that can move in every cycle is passed over at most three times, because
each other head can win at most once before it. With input 1 idle and no restore, the
order after an input-0 win is marker, then input 0, which is the order of the unit before
the second input.

A head that waits for its grant or a slot holds only its own input. The other input,
restored rays and markers that do not follow it go past. For example, with context 1 on
input 0 at its maximum and input 1 sending at full rate, input 1 moves in every cycle and
never sees its ready drop.

``o_ctx_wait[c]`` is high in a cycle in which an input head or the restore head holds an
admitted ray of context c that lacks its grant or a free slot. Output room does not
count, and a discard never waits. The batch unit uses the bits for its PRESSURE rule.

Close markers
-------------

A marker loaded in cycle t sets a follow bit, in cycle t, on the entries that it must
follow. These are the entries held in either input buffer or the restore head in cycle
t that do not move in cycle t. A FLUSH sets the bit on all of them, and an ABORT or SAVE
only on those of its own context. Rays taken in cycle t or later never get the bit. The
bits travel with their entries from the second place of a buffer to the head and clear
as the entries move, and the marker moves only once none is left.

Later rays may go ahead of a waiting marker, since a marker holds back only what it
follows. An ABORT or SAVE of an input-1 context therefore goes within a few cycles even
while input 0's head waits for its quota. A FLUSH, however, waits for that ray, and the
markers of later commands wait behind it in the context unit, because the marker head
holds one marker. The context unit's FLUSH merge window ends at the marker handshake, so
a FLUSH decoded while a flush marker waits in the head sends a marker of its own.

Output stage
------------

The output stage is one register that holds the payload, the slot and a ``written``
bit. It offers the store write first. Keygen sees the item as valid only when the write
has been taken in an earlier cycle or is being taken in this cycle, which gives the
ordering that dispatch relies on. For example, with both sides ready a ray taken at input
0 in cycle t is at the head in t+1, gets its slot in t+1 if it wins, and its store write
and keygen item both go in t+2. ``o_kg_valid`` therefore depends on
``i_store_wr_ready`` in the same cycle, but never on ``i_kg_ready``, and it never drops
before keygen takes the item. A marker needs no slot and no store write and goes to
keygen with ``marker`` set.

The winner's entry reaches the stage through an AND-OR mux of the three ray heads, which
the round robin's one-hot select drives. The marker's cause and context are loaded
beside it.

FP16 build
----------

With ``PAYLOAD_FP16 = 1`` the unit keeps every ray as eight binary16 values. Each of the
three ``ath_ingest_entry`` instances rounds the eight floats with ``ath_fp16_round`` on
the way into its buffer or the restore head, so the buffers, the restore head and the
output stage hold ``half_payload_t`` rays of 154 bits instead of ``payload_t`` rays of 282.
The rounding adds no cycle, so every timing rule above holds in both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - FP32 build
     - FP16 build
   * - Entry of a buffer or the restore head
     - NaN flag and ``payload_t``, 283 bits
     - NaN flag and ``half_payload_t``, 155 bits
   * - ``o_store_wr_data``
     - ``payload_t``, 282 bits
     - ``half_payload_t``, 154 bits
   * - ``o_kg_data`` floats
     - The stage's singles
     - The stage's halves, widened by six ``ath_fp16_widen``

Rounding keeps every NaN a NaN and never makes one, so the NaN flag is taken from the
singles beside the rounding and kept as one bit per entry, in both builds. Assertions
in ``ath_ingest_entry`` check that the rounding keeps the flag and every sign bit, and one
in ``ath_ingest`` that the widening keeps the signs.

Timing
------

The late signal of the unit is the round robin's select. It starts at the registered
flags (the heads' context fields, the context states and owners, the grant flags, the
free list's valid and the stage's valid) and at ``i_kg_ready``, and it ends at the enable
of the 283 stage flip-flops and in the quota, the free list and the events. Along it we
count about 18 levels of logic.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Levels (approx.)
   * - Grant flag, from the quota's registers and the admitting-set compare
     - 6
   * - Context lookup of state, owner and grant at each head
     - 2
   * - Can-move of each head
     - 2
   * - Round robin from the last winner
     - 3
   * - Buffering of the select to 283 bits
     - 3
   * - AND-OR mux into the stage
     - 2

These are estimates from the netlist structure. The unit has not yet been synthesized
in this form. In the FP16 build the rounding is not on this path (the earlier unit, which
rounded between its buffer head and the stage, gave that path an arrival of 715 ps at
the slow corner). It sits between the input ports and the buffer
registers, which leaves it the period less the third that the port budget gives outside
the block, and between the context unit's restore register and the restore head.
Rounding each head behind the mux would have put it after the select instead.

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
     - a ray gets its slot, from any head
   * - ``o_ev_ray_in1``
     - a ray from input 1 gets its slot
   * - ``o_ev_restored``
     - a restored ray gets its slot
   * - ``o_ev_nan``
     - a ray with a NaN in any of its eight floats gets its slot
   * - ``o_ev_drop``
     - a ray is discarded at a head
   * - ``o_ev_wrong_port``
     - a ray is discarded because its context belongs to the other input
   * - ``o_ev_in_stall``
     - ``i_ray_valid`` is high and ``o_ray_ready`` is low
   * - ``o_ev_in1_stall``
     - ``i_ray1_valid`` is high and ``o_ray1_ready`` is low

One head moves per cycle, so at most one of ``o_ev_ray_in`` and ``o_ev_drop`` is high and
each pulse counts one ray. ``o_admit`` is ``o_ev_ray_in`` split by context. The context
unit holds a save back with it, because the occupancy counts the ray only from the next
cycle.

Flip-flops
----------

The unit has not been synthesized in this form. The entries dominate the count.

.. list-table::
   :header-rows: 1

   * - Part
     - FP32 build
     - FP16 build
   * - Two input buffers, two entries each with follow bits
     - 1,140
     - 628
   * - Restore head
     - 285
     - 157
   * - Marker head and round robin
     - 7
     - 7
   * - Output stage
     - 301
     - 173
   * - Occupancy, grant flags and headroom pipeline
     - 180
     - 180
   * - Free list (seed, counters, caches, macro inputs)
     - 250
     - 250

Verification
------------

The unit testbench (``dv/unit/ath_ingest``) takes ``PAYLOAD_FP16`` and runs in both builds
(``make test-ath_ingest`` and ``make test-ath_ingest_fp16``). It drives both ray inputs,
the restore port and the marker port, and random ready on the store and keygen sides. It
models dispatch as a list of slots that it frees after random delays, at most one per
cycle.

Its model keeps a queue per input buffer, the restore head and the marker head, and
follow bits of its own. It reads each cycle's ports one cycle later, when the marker
ready shows whether the marker moved. From the admission and discard events and its own
round robin it works out which head moved, and it checks that the head was allowed to
move, that no head it knows could move was passed over, and that no head it knows could
move waits four cycles. It knows that a discard and a marker with no follow bit and room
can move. In the cases marked below it also takes an admitted ray at default quotas with
more than 16 free slots as able to move. It checks every ready against its own fill,
the store and keygen order against the order of the moves, the fields of every ray, the
wait bits, the slots handed out after reset, conservation and the quota bounds.

Assertions cover one move per cycle, a marker never moving while a follow bit is set,
every ready low in reset, no entry lost or duplicated in a buffer or between the
handshakes and the moves, held offers, and the earlier checks of the grant rule and the
slots. The arbiter's properties are plain expressions at each clock edge, with registers
for the previous cycle, so that a proof can take the module and its properties as they
stand. ``a_mark_in_held`` and ``a_follow_only_with_marker`` speak about the arbiter's
inputs and become assumptions of such a proof.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - What it checks
   * - first_cycle_after_reset
     - A ray on each input in the first cycle after reset, slot 0 first, then wrong-input
       rays on both inputs after a reset, with input 0 first
   * - random_traffic
     - 25,000 cycles of both inputs, restored rays and markers with fixed quotas, quota
       invariants every cycle, every slot handed out
   * - full_rate_alloc_free
     - No input-0 stall over 7,000 cycles at one allocation and one free per cycle
   * - keygen_fields
     - A NaN alone in each of the eight floats, infinities, signed zeros in every octant,
       on both inputs
   * - discard_disabled_aborting
     - Discards in DISABLED and ABORTING and on the wrong input, admits in SAVING
   * - quota_maximum, quota_lowered_below_occupancy, maximal_reservations, headroom,
       reservation_change_settling, reservation_by_state
     - The quota rules, as before the second input, with context 3 on input 1 in
       maximal_reservations
   * - waiting_ray_save_and_abort
     - A ray waiting for a slot stays through SAVE and is discarded by an abort
   * - round_robin_arbitration
     - The restore head takes a record every second cycle, and shares the moves evenly
       with input 0 (rays at default quotas taken as able to move)
   * - round_robin_four_heads
     - All four heads busy, every head moves within four cycles (default quotas)
   * - two_inputs_full_rate
     - Both inputs at full rate with random contexts of their own, 7,990 or more
       admissions in 8,000 cycles and each input at least 45% of them (default quotas)
   * - wrong_input_discards
     - Wrong-input rays on both inputs, with owners changing under traffic
   * - marker_follow
     - Context 0 on input 0 held at its maximum and input 1 at full rate. A SAVE and an
       ABORT of input 1's contexts reach keygen within eight cycles, a FLUSH waits for
       the held rays while 400 or more later rays pass it, and input 1 stalls only for
       the markers' own moves
   * - marker_ordering
     - Markers offered in 40% of cycles among rays of both inputs and restored rays
   * - restore_abort_in_take_cycle
     - The record loaded in the cycle an abort is decided is discarded at the restore head
   * - context_wait_bits
     - No wait for output room alone, quota waits on both inputs, a restored ray going
       past them, and a free-list wait of every sending context
   * - quota_held_other_input
     - Context 1 on input 0 held at its maximum, input 1 takes a ray in every one of 3,000
       cycles and only context 1 waits
   * - quota_and_state_changes
     - Random legal quotas, states and owners while traffic runs
   * - reset_in_traffic
     - Eight resets of one to three cycles in mid-traffic, each followed by a ray on each
       input in the first cycle
   * - no_added_cycle
     - Input 0, input 1, restored rays and markers each alone reach keygen two cycles
       after their handshake, and all together one cycle after they move
   * - reference_rounding (FP16 build)
     - The testbench's own rounding and widening against values from the specification
   * - rounding_at_ports (FP16 build)
     - Rounding corners on both inputs and the restore port with held store writes and
       keygen items

In the FP16 build the testbench rounds every accepted ray with its own rounding function,
written on the integer significand rather than after the RTL. Rays of every source take
rounding corners in a fifth of their floats (three fifths in rounding_at_ports).

All 24 cases pass in the FP32 build (``ath_ingest: 24 passed, 0 failed``) and all 26 in the
FP16 build, on seeds 1 to 5. To check the testbench we built copies of the RTL with one
planted fault each and the assertions off (``--no-assert``). The faults were an ABORT
marker following every context, a FLUSH following only one context, no follow bit on a
buffer's second entry, a follow bit on a ray taken in the load cycle, a marker that
ignores its follow bits, a fixed priority, the wrong last winner after reset, no
wrong-input discard, a restored ray taken as a wrong-input ray, a wait that counts
output room, a restore ready while the head empties, the input-1 event on a restored
ray, the wrong-input event on every discard and a marker with the ray's context. The
testbench's own checks caught every one. These copies are not part of the repository.
