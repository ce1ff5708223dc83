Formal verification
===================

We prove three things with SymbiYosys: that a merge cell and the merge tree turn sorted
runs into one sorted run that holds exactly the elements they were given, that both
keep producing output, and that the ingest free list never hands out a slot twice or
miscounts its slots. Yosys reads the RTL and the harnesses with ``read_slang``, so the
RTL is elaborated with ``SYNTHESIS`` defined and its own concurrent assertions are not
part of the proofs. The harnesses and ``.sby`` files are in ``dv/formal``.
``make formal`` runs every task and fails unless sby reports PASS for each one, so a
failure, an error, a time-out or an unknown result all fail it.

Each proved rule is also written as a concurrent assertion in a Verilator testbench
with random stimulus (``sim_merge.sv`` for the cell and the tree, ``sim_freelist.sv``),
run by ``make formal-sim`` on three seeds. The input rules that the proofs assume are
assertions there, on the stimulus.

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
     - A token tag appears on a data element only on the token's own leaf and only
       while that token is idle.
   * - ``m_leaf_valid``, ``m_root_ready``
     - Progress tasks only: every leaf is valid, and the root is ready at least every
       second cycle.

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
     - With every leaf valid and the root ready at least every second cycle, the root
       never goes more cycles without a transfer than the bound below, counted from
       reset.

Free list
---------

``fv_freelist.sv`` drives ``ath_freelist`` at its full size of 2,048 slots with the
behavioural RAM models of ``syn/fakeram_models.v``. The harness counts the slots handed
out and not yet freed, and follows one slot chosen at reset. Dispatch may free only
when it holds a slot, and may free the followed slot only while it holds it.

The free list hands out slots 0 to 2,047 from its seed counter first, so from the true
reset a bounded proof never gets past the seed phase. We therefore start the proof from
the state after 2,046 allocations with no free: the proof script changes the reset
values of ``seed_r`` (to 2,046) and ``count_r`` (to 2) in the netlist, and the harness
starts holding 2,046 slots. That state is reachable, so every trace checked is a real
one. Within the depth, freed slots pass through the bypass, the gather registers, the
RAM FIFO and the pop cache, and the cover ``c_macro_read`` shows the followed slot read
back from a RAM at step 15.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``p_conserved``
     - The free count plus the slots held outside always equals 2,048.
   * - ``p_no_empty_alloc``
     - No allocation is offered while the free count is zero.
   * - ``p_no_duplicate``
     - The followed slot is never handed out while it is held outside.
   * - ``p_alloc_held``
     - An offered slot stays offered and unchanged until it is taken.

The simulation follows every slot, not one, and at the end frees every slot and then
allocates all 2,048 again, which shows that none was lost.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 28 16 14 22

   * - Task
     - Properties
     - Engine
     - Depth
     - Result
   * - ``merge_cell runs``
     - held, sorted, marker alone
     - abc pdr
     - unbounded
     - PASS
   * - ``merge_cell perm``
     - counts, tokens, ties
     - abc bmc3
     - 10
     - PASS
   * - ``merge_cell progress``
     - at most 3 cycles without output
     - abc pdr
     - unbounded
     - PASS (2 fails)
   * - ``merge_tree safety``
     - every safety property
     - abc bmc3
     - 10
     - PASS
   * - ``merge_tree progress``
     - at most 7 cycles without output
     - abc bmc3
     - 16
     - PASS (6 fails)
   * - ``freelist bmc``
     - every free-list property
     - abc bmc3
     - 16
     - PASS

Cover tasks (smtbmc with Bitwuzla) show that the assumptions allow traffic: for the
cell and the tree, a group of three or more elements, a group that ends in a marker, two
tokens with equal keys leaving left first, the second token leaving before the first,
and a stall at the root and a leaf together. The progress harnesses are covered in the
same way. The tree reaches its first group of three at step 9, so its safety depth of
10 checks little more than the first group. ``make formal`` runs the tasks one after
another and took about six minutes here, the longest task (the tree covers) about 85 s.

What is not proved
------------------

- The counted permutation and the ties are bounded for the cell (depth 10), and every
  tree property is bounded. abc pdr did not converge on them within ten minutes, and
  deeper bmc takes longer than the few minutes each task is allowed. Deeper checking of
  these rules comes from the simulation runs only.
- Counts are compared modulo 16 or 32. A loss of exactly that many elements in a group
  would not show in the count, although the tokens would catch it.
- Reset is applied only at the start of a proof, never in mid-traffic.
- Only 4-bit keys and 3-bit tags are proved. The full 35-bit compare is left to
  simulation.
- The free list is proved only from the state after 2,046 allocations and only to
  depth 16. Interleavings of frees with the first 2,046 allocations are not covered,
  and neither is the property that every free slot is eventually handed out again.
- The free list's use inside ``ath_ingest`` (quotas and the slot write) is not part of
  the proof.

The free list has no size parameter. A parameter for its slot count (with the slot,
count and RAM widths derived from it) would let the proof start from the true reset at
16 slots, and we would then try it unbounded.
