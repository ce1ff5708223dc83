Formal verification
===================

We prove six things with SymbiYosys: that a merge cell and the merge tree turn sorted
runs into one sorted run that holds exactly the elements they were given, that both
keep producing output, that the ingest free list never hands out a slot twice, never
loses one and never miscounts its slots, that the hit gather never loses, duplicates
or miscounts a hit store entry, that the binary16 converters of the FP16 build round
and widen every value by the rules of the specification, and that the ingest heads
arbitrate, order close markers and pass every ray exactly once by the rules of the
specification. Yosys reads the RTL and the harnesses with
``read_slang``, so the RTL is elaborated with ``SYNTHESIS`` defined and its own
concurrent assertions are not part of the proofs. The harnesses and ``.sby`` files are
in ``dv/formal``. ``make formal`` runs every task and fails unless sby reports PASS for
each one, so a failure, an error, a time-out or an unknown result all fail it.

Every cell proof, the tree's sortedness and the free-list proofs at 16 slots are
unbounded. abc pdr proves the small ones on its own. The others are proved by
k-induction (smtbmc with Yices), which needs the properties to be inductive,
so the harnesses add helper invariants on the internal state. A helper is an assertion
like any other and is proved together with the properties, so it can never make a proof
pass that would otherwise fail. The helpers are named ``h_*`` and are enabled by the
harness parameter ``HELPERS``.

Each proved property is also written as a concurrent assertion in a Verilator testbench
with random stimulus (``sim_merge.sv`` for the cell and the tree, ``sim_freelist.sv``,
``sim_ingest.sv``),
run by ``make formal-sim`` on three seeds. The input rules that the proofs assume are
assertions there, on the stimulus. The helpers are not in the simulations.

Merge cell and tree
-------------------

Every link carries a key, a tag, a run-last flag and an empty flag. In each group a
leaf presents either one run (keys never decrease and the final element has last set)
or a single empty-run marker (empty and last both set). The proofs use 4-bit keys and
3-bit tags, so ties are frequent. The harness ``fv_merge.sv`` wraps either one
``ath_merge_cell`` (two leaves) or ``ath_merge`` (eight leaves), and the bookkeeping
in ``merge_monitor.sv`` is shared with the simulation.

The inputs are constrained by these assumptions:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assumption
     - Rule
   * - ``m_held``
     - A leaf that is valid and not ready keeps valid and its element for the next
       cycle.
   * - ``m_sorted``
     - Inside a run every element is data and its key is at least the previous key.
   * - ``m_marker_last``
     - An empty-run marker has last set.
   * - ``m_token_unique``
     - A token tag appears on a data element only on the token's leaf and only while
       that token is idle.
   * - ``m_leaf_valid``, ``m_root_ready``
     - Progress tasks only: every leaf is valid, and the root is never low on ready for
       ``READY_GAP`` cycles in a row (2 for the cell, 1 for the tree, so the tree root
       is always ready).

Element counts cannot be kept for every group in a small model, so the harness counts
one group, chosen freely at reset. Group numbers wrap at 8 (cell) or 16 (tree), and
``p_group_lead`` checks that no leaf gets far enough ahead of the root to wrap onto the
counted group. Counts are modulo 16 (cell) or 32 (tree).

Identity is followed with two tokens. The harness picks two tags and two leaves (the
first leaf lower than the second) at reset, and the data element carrying a token tag
on its leaf is that token. The tag is only carried by the tree and never compared, so
this choice loses no generality. For example, if leaf 2 sends a token with key 5 and
leaf 6 a token with key 5 in the same group, the root must give leaf 2's token first.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``p_root_held``
     - The root holds valid and its element while it is not ready.
   * - ``p_root_sorted``
     - Inside a group every root output is data and its key is at least the previous
       key.
   * - ``p_marker_alone``
     - A marker at the root has last set and is the whole group.
   * - ``p_group_count``
     - At the end of the counted group the root has given as many data elements as all
       leaves together sent in that group.
   * - ``p_group_marker``
     - The counted group ends in a marker exactly when every leaf sent a marker.
   * - ``p_group_lead``
     - No leaf runs 2^GROUP_W − 1 groups ahead of the root.
   * - ``p_once``
     - A token leaves the root only after it entered, at most once, with its key
       unchanged and in its own group.
   * - ``p_kept``
     - A token that entered leaves before its group ends at the root.
   * - ``p_tie_left_first``, ``p_tie_right_later``
     - The second token leaves before the first only when its key is strictly lower.
   * - ``p_progress``
     - With every leaf valid and the root ready as above, the root never goes more
       cycles without a transfer than the bound, counted from reset. The bound is 3
       cycles for the cell and 6 for the tree.

The tree bound of 6 is set by the fill latency after reset. The bmc of the tree fails
with a bound of 5 (at step 7) and passes with 6.

Induction helpers
~~~~~~~~~~~~~~~~~

The merge helpers are stated for every cell of the tree, on the numbering of
``ath_merge`` (link 0 is the root, cell n reads links 2n+1 and 2n+2 and drives link n).
The harness remembers the last transfer and the group number of every link, and the
monitor already does this for the root and the leaves. For each cell, the latest element
it chose is either in its output register or the last transfer on its output link, and
the group is open while that element did not carry last.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Helpers
     - Invariant of every cell
   * - ``h_order``, ``h_marker_last``, ``h_no_dead``, ``h_dead_marker``,
       ``h_one_marker``, ``h_done_open``
     - The input buffers fill from the head, markers have last set, the cell is never
       waiting on two ended runs or on a marker behind an ended run, and a side is only
       marked done while the group is open.
   * - ``h_tail``, ``h_group``, ``h_drained``
     - The newest buffer entry is the last transfer on the input link, the head belongs
       to the group being chosen (the next one if that side is done), and an empty side
       that is not done has an open input run.
   * - ``h_compare``, ``h_run_order``, ``h_head_above``, ``h_drained_key``,
       ``h_out_sorted``, ``h_out_marker``
     - The registered compares match the buffered keys, buffered runs are in order, no
       element waiting in the group is below the latest choice, and the output register
       is sorted against its link.
   * - ``h_count``, ``h_data``, ``h_passed``, ``h_out_data``
     - The inputs that reached the counted group have sent exactly the elements of that
       group still in the cell plus those the output has sent. Once the output has passed
       the group, its count is the sum of the input counts until an input comes round to
       the group again. Each link keeps its own count, so the invariant stays local to
       the cell.
   * - ``h_token_place``, ``h_token_copies_0/1``, ``h_token_done_0/1``
     - A token that entered sits in exactly one place on its own path, with its key and
       group, and a token that left waits for its group to close at the root.
   * - ``h_right_chosen``, ``h_right_ahead``, ``h_tie_order``
     - Once the cell where the two token paths meet has chosen the second token, its
       latest choice is not below that token, everything still to come from its left side
       in that group is strictly above it, and above that cell the tokens keep their
       order.

The count and token helpers prove the cell. On the tree they gave no proof (see below).

Free list
---------

``ath_freelist`` has a slot-count parameter ``SLOTS`` (default ``N_SLOTS``, 2,048). It
must be a power of two and at least 16. Words of three slots are kept, and the bank
depth of the FIFO macros follows from the slot count (256 at the default size, 2 at 16
slots), so the default build is unchanged. We checked this with a Yosys equivalence
proof (``equiv_simple`` and ``equiv_induct``) of the new RTL against the previous one
at the default size, and ``make test-ath_ingest`` and ``make lint`` pass.

The unbounded proof runs at 16 slots from the true reset, so it covers the seed phase
and every interleaving of allocations and frees after it. At 16 slots the FIFO is two
words deep per bank and is reached once the pop cache is full. ``rtl/ath_spram.sv``
has no macro tiling for that size under ``SYNTHESIS``, so the proof reads
``fv_spram.sv`` instead, a copy of its simulation model.

``fv_freelist.sv`` counts the slots handed out and not yet freed, and follows one slot
chosen at reset. Dispatch may free only when it holds a slot, and may free the followed
slot only while it holds it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``p_conserved``
     - The free count plus the slots held outside always equals the slot count.
   * - ``p_no_empty_alloc``
     - No allocation is offered while the free count is zero.
   * - ``p_no_duplicate``
     - The followed slot is never handed out while it is held outside.
   * - ``p_alloc_held``
     - An offered slot stays offered and unchanged until it is taken.
   * - ``p_offered``
     - While the free count is not zero, the list is never without an offer for more
       than 3 cycles in a row.
   * - ``p_word_room``, ``p_cache_room``, ``p_fifo_room``
     - A free is never refused: the gathered word never overwrites one still waiting
       for its macro, the pop cache never overflows and the FIFO never holds more words
       than the macros.

The helpers tie the internal state together. ``h_stored`` states that the free count
is the number of slots in the seed range, the pop cache, the gather registers, the word
register, the FIFO and the read pipeline. ``h_copies`` states that the followed slot is
stored exactly once while it is free and nowhere while it is held, so no slot is lost. A FIFO
word is counted when its macro position lies within ``words_r`` of the read pointer,
and a word whose write was issued at the last edge is read from the word register
because the macro takes it one cycle later. Further helpers pin the FIFO pointers, the
cache pointers and the macro accesses issued at the last edge.

The full-size check drives 2,048 slots with the macro models of
``syn/fakeram_models.v``. From the true reset a bounded check never gets past the seed
phase, so it starts from the state after 2,046 allocations with no free: the proof
script changes the reset values of ``seed_r`` (to 2,046) and ``count_r`` (to 2) in
the netlist, and the harness starts holding 2,046 slots. That state is reachable, so
every trace checked is a real one. The cover ``c_macro_read`` shows the followed slot
read back from a macro at step 15.

The simulation follows every slot, not one, at 2,048 and at 16 slots, and at the end
frees every slot and then allocates them all again, which shows that none was lost.

Hit gather
----------

``ath_hit_gather`` has the parameters ``ENTRIES`` and ``BINS`` (defaults 256 and 32).
The proof runs at 8 entries and 2 bins from the true reset and is unbounded, by
k-induction at depth 2 with the helpers of ``fv_hit_gather.sv``. At that size three keys
already need a third bin, and six hits use every entry, so hits that wait for a bin and
hits that wait for an entry are both reached. Keys keep their full 18 bits.

The harness drives every input freely: hits of any key and context, context states,
threshold, timeout, flush, hand-over ready, outputs and drops. The one rule is on the
drain, which may free only an entry that was handed to it and is not yet freed. From
the ports alone the harness sorts every entry into one of four sets: free, reserved for
a bin, written in the open batch and handed to the drain. A write moves its entry from
reserved to written and its link into reserved, and a transfer moves the written set to
handed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``p_conserved``
     - Free entries plus the open count plus the handed entries plus one reserved entry
       per bin equal the entry count.
   * - ``p_open_written``
     - The open count equals the number of entries written in the open batch.
   * - ``p_reserved_count``
     - Exactly ``BINS`` entries are reserved.
   * - ``p_write_reserved``
     - A hit is written only into a reserved entry.
   * - ``p_link_free``
     - The link of a write, the newly allocated entry, is free (not reserved, written or
       handed).
   * - ``p_hand_held``
     - While the hand-over is valid and not ready, it stays valid with every bin and the
       bin count unchanged.

The helpers tie these sets to the unit: the free set is exactly the map plus the
candidate, the reserved set is exactly the rows' reserved entries (all different), the
three sets are disjoint, the row counts add up to the open count, used rows are in
strictly increasing key order, and the update-stage vectors ``up_match_r`` and
``up_above_r`` always describe the table as it stands. The last helper is the
forwarding rule, and the induction fails at once without it.

The same rules are concurrent assertions at the end of ``rtl/ath_hit_gather.sv``
(``a_entries_conserved``, ``a_free_set``, ``a_alloc_free``, ``a_free_held``,
``a_write_not_free``, ``a_hand_stable`` and others), checked at the full size by
``make test-ath_hit_gather``.

Binary16 converters
-------------------

``ath_fp16_round`` rounds a single to binary16 and ``ath_fp16_widen`` widens a binary16
value back to a single, by the rules of the interface specification (section "Rounding
and widening"). Both are combinational. The harness ``fv_fp16.sv`` has no clock and no
state, and its two inputs, a binary16 value and a single, are free. A bounded check at
depth 1 therefore covers every input (all 2^16 binary16 values and all 2^32 singles)
and is a complete proof. A deeper check would only repeat the same step.

Each task of ``fp16.sby`` enables one group of properties through a harness parameter.

.. list-table::
   :header-rows: 1
   :widths: 14 24 62

   * - Task
     - Property
     - Statement
   * - ``round_trip``
     - ``p_round_trip``
     - A binary16 value that is not a NaN comes back unchanged when it is widened and
       rounded again.
   * - ``round_trip``
     - ``p_nan_quieted``
     - A binary16 NaN comes back with its sign and mantissa and the quiet bit (mantissa
       bit 9) set, so 0x7C01 comes back as 0x7E01.
   * - ``sign``
     - ``p_sign``
     - Rounding keeps the sign bit of every single (-0.0 and -1e-30 both round to
       0x8000).
   * - ``sign``
     - ``p_no_new_nan``
     - A single that is not a NaN, infinities included, never rounds to a NaN.
   * - ``sign``
     - ``p_nan_quiet``
     - A single NaN rounds to a NaN with the quiet bit set.
   * - ``reference``
     - ``p_round_reference``
     - Rounding gives the reference model's result for every single.
   * - ``reference``
     - ``p_widen_reference``
     - Widening gives the reference model's result for every binary16 value.

Widening is exact, so the round trip only ever rounds values that binary16 holds
exactly. It never meets a tie, a sticky bit or the overflow and zero thresholds, and a
rounding fault there passes both the round trip and the sign rules. The reference task
closes that gap. Its models are functions in the harness and share no structure with the
RTL. The rounding model uses the fact that binary16 magnitudes are ordered like their
encodings. In a normal binade the encoding is the exponent field times 1,024 plus the
mantissa, and below 2^-14 it is the value counted in steps of 2^-24, so 1,024 is the
smallest normal. The model forms that encoding as a fixed-point number with 128
fraction bits, which holds every single exactly, rounds it to an integer with ties to
even and gives infinity from 0x7C00 up. Overflow, the zero threshold and single
subnormals need no case of their own. The widening model finds the leading one of a
subnormal with a loop.

The same rules are immediate assertions at the end of the two RTL files, so every
simulation that contains a converter checks them on its own traffic. ``ath_fp16_round``
has ``a_sign``, ``a_nan_quiet`` and ``a_no_new_nan``. Outside synthesis
``ath_fp16_widen`` rounds its own output back through a second ``ath_fp16_round`` and
checks ``a_round_trip`` and ``a_nan_round_trip``. They are deferred assertions
(``assert final``), so they see only settled values. The reference models are not in
the RTL, and the converter testbench (``make test-ath_fp16``) checks rounding against a
model of its own.

Ingest heads
------------

``ath_ingest`` moves at most one of four heads per cycle: the heads of the two input
buffers, the restore head and the marker head. The harness ``fv_ingest.sv`` builds them
through ``ingest_heads.sv`` as ``ath_ingest`` does, from two ``ath_ingest_buffer``
instances, ``ath_ingest_restore`` and ``ath_ingest_arbiter``, so every head and the
arbiter are the RTL. The simulation shares ``ingest_heads.sv``.

The quotas, the free list and the output stage are not in the model. Each context's
grant, admit flag (ACTIVE or SAVING) and PORT bit, the free list's slot and the output
room are free inputs in every cycle, as are the three sources and the marker, so the
proof holds whatever those units do. It runs at the block's four contexts, with a ray
entry of its context, a mark bit and two data bits, from the true reset, and is
unbounded (abc pdr).

Rays are followed by a token. The environment may set the mark bit on a ray that
enters an input buffer or the restore head while no marked ray is inside, on one
source at a time. That ray is the token, and because any ray can be the token, what is
proved for it holds for every ray. The harness records the token's entry and keeps a
flag that says whether the marker in the head must follow it: the flag is set when a
marker is loaded while the token is inside and does not move in that cycle, and the
marker is a FLUSH or of the token's context.

Whether a head can move is stated again in the harness from the specification (section
"Heads and arbitration"), and the arbiter's own decision is checked against it.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``p_one_move``
     - At most one head moves in a cycle.
   * - ``p_move_able``, ``p_move_if_able``
     - A head moves only when it can move, and some head moves whenever one can.
   * - ``p_round_robin``
     - The head that moves is the first that can in the order input 0, input 1,
       restore, marker, starting after the head that moved last (after reset, after the
       marker).
   * - ``p_events``
     - The admit, discard and wrong-input outputs and the moving context match the head
       that moves.
   * - ``p_ctx_wait``
     - ``o_ctx_wait[c]`` is high exactly when an input head or the restore head holds an
       admitted ray of context c that lacks its grant or a free slot.
   * - ``p_within_four``
     - A head that can move in four cycles in a row moves in one of them (for each of
       the four heads).
   * - ``p_marker_after_bits``
     - The marker moves only when no entry has its follow bit set.
   * - ``p_marker_behind_token``
     - The marker never moves while the token that it must follow is still inside.
   * - ``p_token_bit``
     - The token carries a follow bit exactly when the marker must follow it, so the
       bits are set on exactly the entries that the rule names and no ray taken in the
       load cycle or later gets one.
   * - ``p_bits_on_entries``, ``p_bits_with_marker``
     - Follow bits are set only on held entries and only while a marker is held.
   * - ``p_entries_held``
     - The entries held in the buffers and the restore head equal those taken less
       those moved.
   * - ``p_token_once``
     - The token is in exactly one entry from the cycle after its handshake until it
       moves, and in none after.
   * - ``p_token_moves_inside``, ``p_token_intact``
     - The token moves only while it is inside, with its context and data unchanged.
   * - ``p_marker_once``, ``p_marker_moves_held``, ``p_marker_intact``
     - The marker head holds at most one marker, ``o_mark_ready`` is high exactly when it
       is empty, and a marker moves only while held, with its cause and context
       unchanged.

``p_within_four`` needs the head to be able to move in every one of the four cycles. The
weaker rule, that a head able to move in some cycle moves within four cycles, is false,
and the task ``cover_slot`` shows it. There every context admits, holds its grant and
owns the input its rays come on, and the output has room, so only the free list's slot
decides. The cover ``c_able_once_not_moved`` is reached at step 6. Input 0 can move in
step 3 while the restore head takes the slot, no slot is free in step 4, the marker has
its turn in step 5 and no slot is free in step 6.

The task ``cover`` reaches a marker waiting on both entries of input 1 while input 0
moves, a marker that moves past a token it does not follow, a followed token leaving
while its marker waits, all four heads able to move at once, and a head that moves in
the fourth cycle of its wait.

``sim_ingest.sv`` checks every property as a concurrent assertion over 200,000 cycles
per seed, with rates that change on average every 400 cycles, from idle sources to full rate.
Most rays come on the input that owns their context. A new token is chosen as soon as
the last one has left, so each run follows about 1,700 tokens that a marker must follow.
``p_within_four`` is also written there as a sequence of four cycles
(``p_within_four_sequence``). Held offers follow the rules of the sources (a ray or
marker left standing is held, a restore record may be withdrawn), so the assertions
inside ``ath_ingest_buffer`` and ``ath_ingest_arbiter`` are checked as well.

Results
-------

Times are wall-clock seconds of one ``make -j4 formal BUILD=build_formal`` run, which
took about three minutes (193 s) while other jobs were running on the machine.

.. list-table::
   :header-rows: 1
   :widths: 20 26 16 12 12 14

   * - Task
     - Properties
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``merge_cell runs``
     - held, sorted, marker alone
     - abc pdr
     - unbounded
     - PASS
     - 9
   * - ``merge_cell perm``
     - counts, tokens, ties
     - smtbmc k-induction
     - unbounded (k = 3)
     - PASS
     - 21
   * - ``merge_cell progress``
     - at most 3 cycles without output
     - abc pdr
     - unbounded
     - PASS
     - 4
   * - ``merge_tree runs``
     - held, sorted, marker alone
     - smtbmc k-induction
     - unbounded (k = 3)
     - PASS
     - 31
   * - ``merge_tree counts``
     - counts, marker groups, group lead
     - abc bmc3
     - 10
     - PASS
     - 17
   * - ``merge_tree tokens``
     - tokens, ties
     - abc bmc3
     - 10
     - PASS
     - 74
   * - ``merge_tree progress``
     - at most 6 cycles without output
     - abc bmc3
     - 20
     - PASS
     - 7
   * - ``freelist prove``
     - conservation, no duplicate, room for every free, at 16 slots
     - smtbmc k-induction
     - unbounded (k = 2)
     - PASS
     - 138
   * - ``freelist offer``
     - at most 3 cycles without an offer, at 16 slots
     - smtbmc k-induction
     - unbounded (k = 5)
     - PASS
     - 6
   * - ``freelist bmc``
     - every free-list property at 2,048 slots
     - abc bmc3
     - 16
     - PASS
     - 116
   * - ``hit_gather prove``
     - entry conservation and ownership, hand-over held, at 8 entries and 2 bins
     - smtbmc k-induction
     - unbounded (k = 2)
     - PASS
     - 3
   * - ``fp16 round_trip``
     - every binary16 value widened and rounded back
     - smtbmc bmc
     - 1, complete
     - PASS
     - 1
   * - ``fp16 sign``
     - sign and NaN rules of rounding over every single
     - smtbmc bmc
     - 1, complete
     - PASS
     - 1
   * - ``fp16 reference``
     - both converters against reference models, every input
     - smtbmc bmc
     - 1, complete
     - PASS
     - 2
   * - ``ingest prove``
     - arbitration, close-marker order, conservation, at 4 contexts
     - abc pdr
     - unbounded
     - PASS
     - 7

The ingest rows come from a later ``make -j3 formal BUILD=build_fv`` run, in which every
task passed. It took 12 minutes with other jobs on the machine, and the ingest tasks
took 7 s (``prove``), 22 s (``cover``) and 13 s (``cover_slot``).

Cover tasks (smtbmc with Bitwuzla) show that the assumptions allow traffic: for the
cell and the tree, a group of three or more elements, a group that ends in a marker, two
tokens with equal keys leaving left first, the second token leaving before the first,
and a stall at the root and a leaf together. The progress harnesses are covered in the
same way (with a leaf stall alone for the tree, whose root is then always ready), and
the free list reads the followed slot back from a macro. The hit gather covers a
hand-over of two bins with entries still at the drain, a write in the cycle after a
transfer and a hit waiting at the input with no free entry (``hit_gather cover``, 4 s).
Both hit gather tasks were timed on their own with ``make formal-task-hit_gather.prove``
and ``make formal-task-hit_gather.cover``, not in the run above. The covers took 6 and 5 s
(cell), 160 and 113 s (tree) and 11 s (free list). Both hit gather tasks were run again
on their own after the change to five hand-over causes, and passed in 3 and 4 s.
The three converter tasks were also timed on their own, with
``make formal-task-fp16.round_trip`` and its two siblings.

Each new or changed proof was run on a scratch copy of the RTL with one planted fault.
An unbounded proof with a short induction depth fails on such a fault with a
counterexample to induction (sby reports UNKNOWN, which fails ``make formal``), so we
also ran the simulation twin on the same fault to show a real failing trace.

.. list-table::
   :header-rows: 1
   :widths: 34 18 26 22

   * - Fault
     - Task
     - Proof
     - Simulation
   * - ``ath_merge_cell`` sends ties to the right (``take_left`` needs a strictly lower
       key)
     - ``merge_cell perm``
     - UNKNOWN, ``h_right_ahead``
     - ``p_tie_right_later`` fails
   * - ``ath_merge_cell`` ends the group with the left run while the right side still
       has data
     - ``merge_cell perm``
     - UNKNOWN, ``h_group`` and ``p_kept``
     - ``p_group_count`` fails
   * - ``ath_merge_cell`` takes the larger key
     - ``merge_tree runs``
     - UNKNOWN, ``h_head_above``
     - the RTL's ``a_out_sorted`` fails in cell 3
   * - ``ath_merge`` swaps the left and right inputs of every cell
     - ``merge_tree tokens``
     - FAIL, ``p_tie_left_first`` at step 7
     -
   * - ``ath_merge_cell`` never passes on a pair of markers
     - ``merge_tree progress``
     - FAIL, ``p_progress`` at step 8
     -
   * - ``ath_merge_cell`` ends the group early, as above
     - ``merge_tree counts``
     - FAIL, ``p_group_count`` at step 7
     -
   * - ``ath_freelist`` bypass writes the first gathered slot twice
     - ``freelist prove``
     - UNKNOWN, ``h_copies``
     - ``p_no_duplicate`` fails at 16 slots
   * - ``ath_freelist`` issues a read only with two words in the FIFO
     - ``freelist offer``
     - UNKNOWN, ``p_offered``
     - ``p_offered`` fails at 16 slots
   * - ``ath_hit_gather`` moves unused rows up on an insert
     - ``hit_gather prove``
     - UNKNOWN, ``h_reserved``. A bmc to depth 20 fails ``p_write_reserved`` at step 6
     - unit testbench, wrong hand-over cycle and bin count
   * - ``ath_hit_gather`` leaves an allocated entry in the map
     - ``hit_gather prove``
     - UNKNOWN, ``h_candidate``. A bmc fails ``p_link_free`` at step 5
     - unit testbench, link to a reserved entry
   * - ``ath_hit_gather`` loads a stale map entry instead of a bypassed free
     - ``hit_gather prove``
     - UNKNOWN, ``h_free_set``. A bmc fails ``p_link_free`` at step 12
     - unit testbench, link to a reserved entry
   * - ``ath_hit_gather`` lets hits join while the hand-over waits
     - ``hit_gather prove``
     - UNKNOWN, ``p_hand_held``. A bmc fails ``p_hand_held`` at step 7
     - unit testbench, wrong bin count in a batch
   * - ``ath_hit_gather`` keeps a waiting hit's vectors across a transfer
     - ``hit_gather prove``
     - UNKNOWN, ``h_match``. The bmc found nothing in 4 minutes
     - unit testbench, wrong bin counts
   * - ``ath_fp16_widen`` gives a subnormal an exponent one too high
     - ``fp16 round_trip``
     - FAIL, ``p_round_trip`` at step 0
     - the RTL's ``a_round_trip`` fails
   * - ``ath_fp16_round`` takes the NaN payload one bit too low
     - ``fp16 round_trip``
     - FAIL, ``p_nan_quieted`` at step 0
     - the RTL's ``a_nan_round_trip`` fails
   * - ``ath_fp16_round`` shifts a subnormal result one place too few
     - ``fp16 round_trip``
     - FAIL, ``p_round_trip`` at step 0
     - the RTL's ``a_round_trip`` fails
   * - ``ath_fp16_round`` gives an overflow the single's lowest mantissa bit
     - ``fp16 sign``
     - FAIL, ``p_no_new_nan`` at step 0
     - the RTL's ``a_no_new_nan`` fails
   * - ``ath_fp16_round`` clears the sign of a zero or a single subnormal
     - ``fp16 sign``
     - FAIL, ``p_sign`` at step 0
     - the RTL's ``a_sign`` fails
   * - ``ath_fp16_round`` leaves the quiet bit of a NaN clear
     - ``fp16 sign``
     - FAIL, ``p_nan_quiet`` at step 0
     - the RTL's ``a_nan_quiet`` fails
   * - ``ath_fp16_round`` treats single exponent 143 as finite
     - ``fp16 sign``, ``fp16 reference``
     - FAIL, ``p_no_new_nan`` and ``p_round_reference`` at step 0
     - the RTL's ``a_no_new_nan`` fails
   * - ``ath_fp16_round`` ignores the kept LSB, so ties always go down
     - ``fp16 reference``
     - FAIL, ``p_round_reference`` at step 0 (0xC071_3000)
     -
   * - ``ath_fp16_round`` leaves the top spilled bit out of the sticky mask
     - ``fp16 reference``
     - FAIL, ``p_round_reference`` at step 0
     -
   * - ``ath_fp16_round`` saturates the shift one place early
     - ``fp16 reference``
     - FAIL, ``p_round_reference`` at step 0
     -
   * - ``ath_fp16_round`` drops the mantissa carry into the exponent
     - ``fp16 reference``
     - FAIL, ``p_round_reference`` at step 0. ``round_trip`` and ``sign`` pass
     -
   * - ``ath_ingest_buffer`` drops a follow-bit request for the second entry in the
       cycle it moves to the head
     - ``ingest prove``
     - FAIL, ``p_token_bit`` and ``p_marker_behind_token`` at step 6
     - ``p_token_bit`` fails
   * - ``ath_ingest_buffer`` takes a ray when full while its head moves
     - ``ingest prove``
     - FAIL, ``p_entries_held`` at step 6
     - ``p_entries_held`` fails
   * - ``ath_ingest_arbiter`` gives the last winner first priority
     - ``ingest prove``
     - FAIL, ``p_round_robin`` at step 2
     - ``p_round_robin`` fails
   * - ``ath_ingest_arbiter`` never moves the last winner on, so input 0 always comes
       first (``p_round_robin`` taken out, and in the simulation also
       ``p_within_four`` and the arbiter's own ``a_moves_within_four``)
     - ``ingest prove``
     - FAIL, ``p_within_four`` of input 1 and the restore head at step 5
     - ``p_within_four_sequence`` fails
   * - ``ath_ingest_arbiter`` sets follow bits for an ABORT on every context
     - ``ingest prove``
     - FAIL, ``p_token_bit`` at step 3
     - ``p_token_bit`` fails
   * - ``ath_ingest_arbiter`` lets the marker ignore the bits of the second entries
     - ``ingest prove``
     - FAIL, ``p_marker_after_bits`` at step 4
     - ``p_round_robin`` fails
   * - ``ath_ingest_arbiter`` keeps the marker head full after the marker moves
     - ``ingest prove``
     - FAIL, ``p_marker_once`` and ``p_marker_moves_held`` at step 5
     - ``p_marker_once`` fails
   * - ``ath_ingest_arbiter`` checks PORT on the restore head too
     - ``ingest prove``
     - FAIL, ``p_ctx_wait`` at step 2
     - ``p_round_robin`` fails

What is not proved
------------------

- The tree counts, tokens and ties are bounded at depth 10, which covers little more
  than the first group. The cell proves them unbounded, and deeper checking of the tree
  comes from the simulation. For the counts, abc pdr did not converge within 14
  minutes. k-induction at depth 3 ran 8 minutes without a result with one count over
  the whole tree, and 29 minutes with a count per link (``h_count`` as it is now). For
  the tokens, k-induction with the token helpers (depth 2, then depth 3 with
  ``h_right_chosen`` added) ended in a counterexample to induction at the cell where
  the token paths meet, after 12 minutes. The token invariants are stated cell by cell, and the tree needs one more
  that bounds the keys still below that cell by the second token's key.
- Tree progress is bounded at depth 20. abc pdr did not converge within 14 minutes,
  and k-induction with the cell helpers at depth 8 (the bound plus two) did not finish
  its base case within 12 minutes. The wait is counted from reset and includes the
  fill latency, so induction needs a depth above the bound.
- Counts are compared modulo 16 or 32. A loss of exactly that many elements in a group
  would not show in the count, although the tokens would catch it.
- Reset is applied only at the start of a proof, never in mid-traffic.
- Only 4-bit keys and 3-bit tags are proved. The full 35-bit compare is left to
  simulation.
- The free list is proved unbounded only at 16 slots. At 2,048 slots it is checked to
  depth 16 from the state after 2,046 allocations. The property that every free slot is
  eventually handed out again is covered only through ``p_offered`` (an offer within 3
  cycles whenever a slot is free) and ``h_copies``, not as a liveness property of each
  slot.
- The free list's use inside ``ath_ingest`` (quotas and the slot write) is not part of
  the proof.
- The hit gather is proved only at 8 entries and 2 bins, and only for entry ownership
  and the hand-over hold. Which hits a batch holds, their key and arrival order, the
  hand-over causes, flush, timeout and the held-hit counts are checked by the unit
  testbench at the full size. No proof shows that a waiting hit eventually joins.
- The binary16 converters are proved as modules. Their eight instances in
  ``ath_ingest`` and ``ath_dispatch``, the lane order and the cycles they sit in are
  checked by the unit and top-level testbenches of the FP16 build.
- The ingest proof composes the two buffers, the restore head and the arbiter, not
  ``ath_ingest`` itself. How ``ath_ingest`` wires its entries to the arbiter, its output
  stage and its events are checked by its own assertions
  (``a_no_ray_lost_or_duplicated`` and others) in the unit and top-level testbenches.
- The quotas, the free list and the output stage are free inputs of the ingest proof,
  so it says nothing about when a ray gets its slot. A ray that its quota holds may wait
  for ever, and no proof shows that a ray or marker eventually leaves. The order of the
  rays within one input buffer is not stated as a property.
- The ingest proof applies reset only at the start. Rounding into the entries of the
  FP16 build is not part of it.
