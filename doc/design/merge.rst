Merge tree (ath_merge)
======================

``ath_merge`` merges eight sorted runs into one, one element per cycle. It is a
binary tree of seven two-input cells (``ath_merge_cell``) in three levels: four cells
read the leaves, two cells read those, and one cell drives the root. The tree knows
nothing about passes or banks. Both sort passes use it the same way, and the key and
tag are just a key to order by and a value to carry along.

Every link in the tree, leaves and root included, carries the same element with a
valid/ready handshake:

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Field
     - Width
     - Meaning
   * - key
     - ``KEY_W``
     - Sort key, unsigned. 35 bits in the block, 4 bits for the formal proofs
   * - tag
     - ``TAG_W``
     - Carried unchanged. The block puts the 11-bit slot number here
   * - last
     - 1
     - Final element of this run in the current group (run-last)
   * - empty
     - 1
     - Empty-run marker. Always sent with last = 1

Groups and ordering
-------------------

The work is cut into groups. For every group each leaf presents either one run (one or
more elements with non-decreasing keys, the final one with last = 1) or one empty-run
marker. Groups follow each other on a leaf with no gap. For every group the root
delivers the stable merge of the eight runs: the runs concatenated in leaf order and
sorted by key, with equal keys kept in concatenation order. The final element of the
merged run carries last = 1. If all eight leaves sent a marker, the root sends exactly
one marker. Markers never appear in a group that contains data.

Stability comes from the tie rule. A cell takes its left input on equal keys, and the
left subtree always holds the lower leaves, so an element from leaf 2 leaves the tree
ahead of an equal key from leaf 5.

The links are numbered as a heap with the root at 0. Cell ``n`` reads links ``2n+1``
(left) and ``2n+2`` (right) and drives link ``n``, and leaf ``i`` is link ``7+i``. For
example, cell 3 merges leaves 0 and 1 and cell 1 merges leaves 0 to 3.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_leaf_valid``, ``o_leaf_ready``
     - in, out
     - 8
     - Leaf handshakes, one bit per leaf
   * - ``i_leaf_key``
     - in
     - ``KEY_W`` x 8
     - Leaf keys
   * - ``i_leaf_tag``
     - in
     - ``TAG_W`` x 8
     - Leaf tags
   * - ``i_leaf_last``, ``i_leaf_empty``
     - in
     - 8
     - Leaf run-last and marker flags
   * - ``o_root_valid``, ``i_root_ready``
     - out, in
     - 1
     - Root handshake
   * - ``o_root_key``, ``o_root_tag``, ``o_root_last``, ``o_root_empty``
     - out
     - see above
     - Root element

Every ready and valid output is low while ``i_rst_n`` is low. The leaf ready bits depend
only on the first-level cells' own flip-flops and on reset, never on a leaf's valid.
``o_root_valid`` and the root element come straight from the root cell's output
register.

The cell
--------

A cell has three parts: a two-entry buffer on each input, four registered compare bits,
and an output register.

The input buffers hold the heads of the two runs. An entry stays where it was written,
and a read pointer per side marks the head, so data never moves between entries. A
side is ready whenever it has a free entry, which keeps ready a function of the cell's
own flip-flops. With one entry in use, a side can take a new element and give its head
in the same cycle, so one side can feed the output every cycle.

The compare bits hold ``left[i].key <= right[j].key`` for all four pairs of a left entry
``i`` and a right entry ``j``. Each bit is computed from the value its two entries will
hold after the clock edge (the incoming element where an entry is written, the stored
key otherwise), so the bits always describe what is in the buffers. The compare of the
two current heads is then the bit that the two read pointers select. In the words of a
shift-register view of the buffers, we keep head0 against head0, head1 against head0
and head0 against head1, plus head1 against head1, which is needed when both sides pop
in the same cycle (a final element leaving together with a marker on the other side).

Each side also has a done flag, set when its run for the current group has been fully
taken while the other side still has data. The select logic looks only at the two heads,
the done flags and the selected compare bit:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Left
     - Right
     - Action
   * - data
     - data
     - Take left if its key is lower or equal, else right. A taken run-last sets that
       side's done flag. Output last = 0
   * - data
     - marker or done
     - Take left, output last = left last. On left last, pop the right marker too
   * - marker or done
     - data
     - Take right, output last = right last. On right last, pop the left marker too
   * - marker
     - marker
     - Pop both and output one marker
   * - no element
     - any
     - Wait (and the same with the sides swapped)

The output that ends a group clears both done flags, so the next cycle already works on
the next group and there is no bubble between groups. A side that is done holds the
next group's elements in its buffer until the other side has drained. Done on both
sides, or done on one side with a marker on the other, cannot be reached with legal
inputs, and an assertion checks that.

The output register loads whenever it is free or being emptied, whether or not an
element is selected. Its valid bit carries the decision. This keeps the select signal
off the 48 load enables.

Select loop and look-ahead
--------------------------

The recursive part of a merge is the loop from the current heads to the choice and back
to the next heads. A plain design would compare the two head keys inside that loop, so a
35-bit comparator plus the head multiplexers and the pointer update would have to fit
in one cycle. We apply the look-ahead transformation instead (Kamboh, "Optimization
Techniques for Throughput Enhancement in FPGA Specific Designs", 2014, section 4.2.6):
the compare results for every state the loop can reach next are computed one cycle
ahead and registered, so the loop only selects among registered bits.

The loop now runs from the read pointers, entry valid bits, done flags and output valid
through the head flag multiplexers, the 4:1 multiplexer of compare bits and a few gates
of select logic back to the same flip-flops. The comparators sit outside the loop,
between the input side (an upstream output register or a leaf) and the compare bits.

Comparator structure
--------------------

A less-or-equal compare is the borrow out of ``b - a``, so the adder structures of
chapter 3 of the same thesis apply directly. Its sections 3.2 and 3.3 compare ripple
carry, carry look-ahead, carry skip, carry select and conditional sum adders and find
the ripple carry adder fastest on a Virtex-6. That is because an FPGA has a dedicated
carry chain, and the thesis notes that carry look-ahead has the least delay in an ASIC.
ASAP7 standard cells have no carry chain, so a 35-bit ripple would be 35 AND-OR levels
in series, and we follow the ASIC practice.

The compare is built in two steps. Within each 4-bit group the group's less-than and
equal are a flat sum of products (``lt = g3 | p3 g2 | p3 p2 g1 | p3 p2 p1 g0`` with
``g = ~a & b`` and ``p = ~(a ^ b)``), which is the carry look-ahead equation of section
3.2.3 for one 4-bit block. Four bits keep the gate fan-in at four, in line with
the thesis's remark that the fan-in grows with every look-ahead bit. The nine groups
then combine pairwise in a tree of depth four, where the higher group's equal bit
selects between its own less-than and the lower group's result. That is the selection
step of the carry select and conditional sum adders (section 3.2.5), with the equal bit
in the role of the carry. The whole compare is about seven gate levels deep, and at
4-bit keys it reduces to a single group.

A plain ``<=`` would also work. Yosys maps it through its adder cells to a Brent-Kung
prefix structure, which is logarithmic as well, and ABC restructures both versions during
mapping, so the written structure fixes the intended depth rather than the exact
netlist. We keep the explicit version so that the depth does not depend on the tool's
adder mapping. An assertion checks every compare bit against ``<=`` on every cycle.

To check the claims we ran one cell at 35 bits through Yosys (generic synthesis, ABC
mapping to the ASAP7 RVT slow-corner Liberty with a 2,604 ps target) and OpenSTA with an
ideal clock and no buffering or wire load. This was not the project flow:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Result
     - Look-ahead compare
     - Plain ``<=``
   * - Worst path into a compare bit
     - 1,684 ps
     - 1,807 ps
   * - Worst path into a select-loop flip-flop
     - 1,674 ps
     - 1,363 ps
   * - Cell area
     - 183.6 um²
     - 188.8 um²
   * - Flip-flops per cell
     - 253
     - 253

Both versions meet 2,604 ps. Note that in every one of these paths a single unbuffered
net with about 90 loads (the write-enable or select fan-out) takes 0.75 to 0.83 ns, so
the absolute numbers are pessimistic and the difference between the two loop figures is
an ABC choice, not the comparator. The loop itself is about ten gate levels. The real
figures come from the synthesis run of the whole block.

Timing at the boundary
----------------------

The leaf data goes through the entry write multiplexer and the comparator before it is
registered, so a leaf should drive its element from a flip-flop or a shallow
multiplexer. ``i_root_ready`` enters the root cell's select logic through the output
register's free term, which is one gate. The root output needs no extra register slice.

Throughput and latency
----------------------

Every cell gives one element per cycle as long as its inputs keep up and its output is
taken, also across group boundaries. With every leaf always valid and the root always
ready, the testbench measured no idle cycle at the root from the first element to the
last, over random runs, long runs, one-element runs mixed with markers, and hundreds of
groups back to back. The first root transfer came 7 cycles after the first leaf element
was offered (two cycles per level plus the handshake).

Flip-flops
----------

A cell holds four entries of 48 bits, a 48-bit output register, four compare bits and
nine control bits, 253 in all at the block widths. The tree has 1,771.

Assertions
----------

Each module ends with concurrent assertions, in the cell on its own links and in the
tree on the leaves and the root:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Handshake stability
     - A valid that is not taken stays valid with the same element (output, and inputs
       as an assumption on the neighbours)
   * - Ready in reset
     - Input ready bits are low while ``i_rst_n`` is low
   * - Sorted inputs
     - Input keys do not decrease within a run, and a marker has last = 1
   * - Sorted output
     - Output keys do not decrease between consecutive outputs unless the earlier one
       had last = 1
   * - Group count
     - At each output last, the data elements of the group equal the sum of the data
       elements that the inputs sent in the same group
   * - Marker alone
     - An output marker has last = 1 and no data element came before it in its group
   * - Compare bits (cell)
     - Every compare bit equals ``<=`` of the two entries it stands for
   * - Reachable state (cell)
     - No done-done or done-marker state, and a side's second entry is never valid
       without its head

The group count uses per-group counters that exist only in simulation. They assume that
an input is fewer than eight groups ahead of the cell output (sixteen for the tree),
which the buffer depths guarantee.

Verification
------------

The unit testbench (``dv/unit/ath_merge``) runs two trees side by side, one at 35-bit
keys and one at 4-bit keys, the width of the formal proofs. Each case builds its
groups, and a reference written from the ordering rule computes the expected root stream:
the runs of a group concatenated in leaf order and sorted on ``{key, position}``, which
is a stable sort by key, with one marker when every leaf is empty. Tags are distinct
within a group, so a wrong order among equal keys is seen. Leaves add random valid gaps
and the root adds random backpressure.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Stimulus
   * - Random runs
     - 60 groups, runs of 1 to 32, 10% markers
   * - Equal keys
     - Every key of a group equal, tags must come out in leaf then run order
   * - Narrow keys
     - Keys within 3 of a base, many ties across leaves
   * - One-group differences
     - Keys differ from a base in one 4-bit group, so each comparator group decides
   * - Empty leaf subsets
     - All 256 subsets of leaves empty, one group each
   * - Markers
     - Half the leaves empty, and groups with every leaf empty
   * - One-element runs
     - 150 groups
   * - Long runs
     - Runs of 128 on every leaf, with narrow, equal and random keys
   * - Sparse leaves, heavy backpressure
     - Leaves valid 20% of cycles, root ready 15% of cycles
   * - Back to back
     - 400 short groups, no gaps, no backpressure
   * - Root stall and release
     - Root held off for 300 cycles with the leaves always valid, then released
   * - Reset in traffic
     - Reset with 20 groups in flight, then a clean case must pass
   * - Throughput
     - No gaps and no backpressure, the root must transfer every cycle after the first
       element, across group boundaries

All 21 cases pass at both widths (``ath_merge: 42 passed, 0 failed``), and also with 77
other seeds chosen with ``+seed=N`` (``make test-ath_merge SEED=N``). We planted seven faults in copies of the cell
(ties to the right, a broken group tree in the comparator, compares taken from the
stored keys only, the final flag set without looking at the other side, a marker not
popped with the other side's final element, done flags never cleared, and a wrong write
pointer). The testbench failed on each, by an assertion or by the reference. The
comparator fault was also run with the assertions compiled out, and the reference alone
failed 17 of the 21 cases at 35 bits.

The formal proofs are described in "Formal verification" (``doc/formal.rst``) and run
by ``make formal``. At 4-bit keys and 3-bit tags, the cell is proved unbounded for
sortedness, a counted permutation with ties kept in leaf order, and at most 3 cycles
without output. The tree is proved unbounded for sortedness. Its counts and token order
are checked only to depth 10, and its progress bound of 6 cycles to depth 20. The same properties run as assertions
on the cell alone and on the tree under random stimulus in ``dv/formal/sim_merge.sv``
(``make formal-sim``). The 35-bit compare is covered by simulation only.
