Key generator (ath_keygen)
==========================

``ath_keygen`` turns a ray into its 35-bit sort key. The origin path turns the three origin
floats into 10-bit cells and interleaves them into a 30-bit Morton code, and it looks the
cells up in the treelet table. Beside it the direction path finds the dominant axis of the
direction and bins the two other axes. Every ray goes through both paths, and the
context's key mode picks the origin, direction or treelet key at the end, so all three
modes take the same five cycles. The unit takes one item per cycle from ingest and
hands one per cycle to the batch unit, both with valid/ready. There is no multiplier and
no divider. Scaling by 2^-e is a shift of the float's mantissa, and the direction bins
come from five steps of restoring division.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 8 36 36 20

   * - Stage
     - Origin path
     - Direction path
     - Registered
   * - 1
     - Unpack and classify the float, select the context's e and bases, negate the base
     - Compare the three 31-bit magnitudes and pick the face
     - Per axis sign, exponent, mantissa, special flag and negated base. Face and the
       three magnitudes
   * - 2
     - Exponent difference, saturation test, right shift and sticky bit
     - Select the major and minor axes, exponent difference, bin rule, first remainder
     - Per axis floor magnitude, sign, sticky and negated base. Face, the 24-bit divisor
       and per minor axis the rule and the 29-bit remainder
   * - 3
     - Floor correction for negative values and base subtraction in one adder
     - Division steps 1 and 2
     - 27-bit offset per axis. Division state with two quotient bits
   * - 4
     - Clamp to 0..1023, Morton interleave and treelet match
     - Division steps 3 and 4
     - Morton code and treelet index t. Division state with four quotient bits
   * - 5
     - Key assembly, mode select and NaN key
     - Division step 5, bins and the dir field
     - ``kg_out_t``

The context, slot, octant, NaN flag, marker fields, key mode and DIR_BITS travel beside
the data. The exponent, bases, key mode and DIR_BITS are sampled when a ray is accepted
into stage 1, so a configuration write applies to rays that enter after it and never to
a ray already inside. The treelet table is the exception, because stage 4 reads it
straight from the register file (see `Treelet match`_). A ray handed over in cycle t is
offered to the batch unit in cycle t+5 when nothing stalls.

Every stage loads when the stage after it is empty or moving. The ready seen by ingest is
that chain of five gates from ``i_ready``. ``o_valid`` comes straight from a register, so
there is no path from ``i_ready`` to ``o_valid``. While ``i_rst_n`` is low both outputs are
low, and the first cycle after reset accepts an item.

Markers go through the same stages in order. Their marker, cause and context come out
unchanged and the rest of the output is zero. A ray with ``nan`` set gets the key
``{ctx, 3'b111, 30'h3FFF_FFFF}`` and ``nan`` on the output in every mode, whatever its
origin and direction hold.

Float to cell
-------------

A float32 with biased exponent E and fraction F is M × 2^(E-150), where M = 2^23 + F for a
normal number. A denormal (E = 0) is F × 2^-149, which is the same formula with E taken
as 1 and no hidden bit. So for every finite origin

    |o| × 2^-e = 2M × 2^-r,   with r = 151 + e - E.

We keep the extra factor of two so that the only left shift that can stay in range (by
one place) becomes a right shift by zero. Stage 2 then has just three cases:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Shift r
     - Floor magnitude
   * - r < 0
     - At least 2^25. Saturated to 2^25 - 1
   * - 0 to 30
     - 2M >> r, with sticky set when any discarded bit is one
   * - 31 or more
     - Shifted by 31, which gives 0 with sticky = (M != 0)

An exponent field of all ones (infinity or NaN) is saturated too. r ranges from -231 to
277, so it needs 10 bits. A denormal always has r of at least 22 and never saturates.

Saturating at 2^25 is safe because the base is at most 2^23 in magnitude. Any floor value
of 2^25 or more minus any base is still above 1023, and the negative side mirrors it. So
a saturated value clamps exactly where the true value would, and +infinity lands on 1023
and -infinity on 0.

Stage 3 applies the sign and the base. For a positive origin the floor is the magnitude.
For a negative one it is -(magnitude + sticky), because a nonzero discarded fraction moves
the result one step further down. In two's complement that is ~magnitude + !sticky, so
the offset is

    offset = (sign ? ~magnitude : magnitude) + (-base) + (sign & !sticky)

which is one 27-bit add with a carry-in. We feed the carry-in through an extra low bit
of a 28-bit add to keep it a single adder. -0.0 has magnitude 0 and sticky 0, so it gives
~0 + 1 = 0 like +0.0. The negated base was formed in stage 1, next to the exponent select.

Stage 4 clamps the offset: a negative offset gives 0, an offset with any of bits 25 to 10
set gives 1023, and anything else is the cell.

Direction bins
--------------

The magnitude of an IEEE float orders exactly like its 31-bit encoding without the sign,
so the dominant axis needs no unpacking. Stage 1 makes three unsigned compares,
``|x| >= |y|``, ``|x| >= |z|`` and ``|y| >= |z|``, and the ``>=`` lets the lower axis win a
tie. Face x has minors u = y and v = z, face y has u = x and v = z, and face z has u = x and
v = y.

Stage 2 unpacks the major and the two minors the same way as the origin floats, into a
24-bit significand s (hidden bit included, none for a denormal) and an exponent E (1 for
a denormal). Because the minor is never larger than the major, delta = E_major - E_minor is
never negative. Each minor then gets one of three rules, tested in this order:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Condition
     - Bin
     - Why
   * - Major infinite (E = 255)
     - 2^b - 1 for an infinite minor, else 0
     - The division would treat the infinity as 2^128 and give 1 for a minor of
       2^(128-b)
   * - Major zero
     - 0
     - Every component is ±0
   * - Minor equal to the major
     - 2^b - 1
     - The clamp of the specification
   * - delta > b
     - 0
     - The ratio is below 2^(1-delta) <= 2^-b
   * - Otherwise
     - Division
     - delta is at most b, so at most 5

The bin is floor(2^b × s_minor / (s_major × 2^delta)). We divide s_minor × 2^(5-delta)
by s_major × 2^5 instead, which has the same quotient. The divisor then has five zero
low bits, so a step compares and subtracts only the upper 25 bits of the doubled
remainder, and the divisor is shared by both minors. The first remainder is
``{s_minor, 5'b0} >> delta``, at most 29 bits. Each restoring step doubles the
remainder, subtracts the divisor if it fits and shifts the result bit into the quotient.

We always run five steps, whatever b is. The b-bit bin is then the top b bits of the
five-bit quotient, because floor(2^5 × r) >> (5 - b) = floor(2^b × r). A rule that fixes
the bin forces the quotient to all zeros or all ones in stage 5, which gives 0 or 2^b - 1
for any b. Stage 5 interleaves the two quotients with u in the upper bit of each pair,
keeps the top 2b bits and fills the 28 bits below the face with the Morton code shifted
right by 2b. The last step needs only its compare, not the new remainder.

Treelet match
-------------

Stage 4 finds the treelet index t beside division steps 3 and 4. Entry i hits when it is
enabled, its owner is the ray's context and low ≤ cell ≤ high holds on all three axes.
That is 96 ten-bit compares and 16 two-bit owner compares. A lowest-index encoder turns
the 16 hit bits into t, and t is forced to 31 when nothing hits or when any axis was
clamped. Stage 5 puts t above the top 25 bits of the Morton code, so the treelet key is
``{ctx, octant, t, morton[29:5]}``.

The compares read the low ten bits of the stage 3 offsets, not the clamped cells. The two
are equal on every axis that was not clamped, and a ray with a clamped axis gets t = 31
whatever the compares say. This keeps the clamp muxes out of the compare path. The clamp
flag of an axis is the same test that drives its clamp mux (a negative offset, or any of
bits 25 to 10 set), so an infinite origin counts as clamped.

The encoder is a four-level tree. Level 0 pairs neighbouring hit bits, and every later
level joins two groups. A group keeps the lower half's index when the lower half holds a
hit. Otherwise it takes the upper half's index with the level's bit set. The tree is as
deep as an OR of 16 bits, where a chain of 16 priority muxes would be four times deeper.

We put the match in stage 4 rather than beside division step 5. Both stages had room,
but in stage 4 the match ends at five flip-flops for t and the clamp flags are used in
the stage that makes them. In stage 5 the encoder would feed the key-mode mux, and the
three clamp flags would need flip-flops of their own.

The table is not sampled at acceptance like CTX_EXP. ``i_treelets`` comes straight from
the register-file flip-flops, and stage 4 reads it three cycles after the ray entered.
That is safe because the register file refuses every write that could change the match
of a treelet-mode ray inside the block (interface specification, "Treelet writes"). Rays
of the other modes run through the match as well, and key assembly drops their t.

Worked examples
---------------

The origin -5.75 with e = 1 and base -10 is 0xC0B8_0000, so E = 129 and M = 0xB8_0000.
Then r = 151 + 1 - 129 = 23. 2M = 0x170_0000 shifted right by 23 is 2, and the discarded
bits hold 0.875 × 2^23, so sticky is 1. The floor is -(2 + 1) = -3, and -3 - (-10) = 7.
That matches floor(-2.875) + 10 = 7.

The origin -2.0 with e = 1 lies exactly on a cell boundary. E = 128, M = 0x80_0000,
r = 24, and 2M = 2^24 shifted by 24 is 1 with nothing discarded. The floor is -1 with no
correction, so with base 0 the offset is -1 and the cell clamps to 0. One ulp more
negative (0xC000_0001) leaves a discarded bit, and the floor becomes -2.

The denormal 0x0040_0000 is 2^-127. With e = -128 we take E as 1 and M = 0x40_0000, so
r = 151 - 128 - 1 = 22 and 2M = 2^23 shifted by 22 is 2 with sticky 0. Indeed
2^-127 × 2^128 = 2, so with base 0 the cell is 2.

The origin 1.0e30 with e = 0 has E = 226, so r = -75. The magnitude saturates at
2^25 - 1, and even the largest base leaves an offset far above 1023, so the cell is 1023.

The direction (2.0, 0.5, -1.5) at b = 3 has face x, with u = 0.5 and v = 1.5. The major
2.0 and u both have s = 0x80_0000, with E = 128 and 126, and v has E = 127 and
s = 0xC0_0000. The divisor is 2^23 × 2^5 = 2^28. For u, delta = 2 and the first remainder is 2^23 × 2^3 = 2^26. The
steps give 0, 1, 0, 0, 0, so the quotient is 8 and the top three bits are 010, a bin of
2. For v, delta = 1 and the remainder starts at 0xC0_0000 × 2^4 = 3 × 2^26, which gives
1, 1, 0, 0, 0, a quotient of 24 and a bin of 6. Interleaved, dir is ``0b011_100`` = 28.
At b = 5 the bins are the quotients themselves, 8 and 24.

Timing and size
---------------

No stage of the origin path holds more than one adder or one shifter. Stage 2 has the
10-bit exponent difference in front of a five-level, 25-bit shifter, and stage 3 has the
28-bit add. On the direction path, stage 1 has three 31-bit compares, stage 2 a 3:1 select,
an 8-bit subtraction and a three-level shifter, and stages 3 and 4 two division steps
each.

Before fixing the split we timed one stage of two division steps on its own. A wrapper
with flip-flops around two steps for both minors went through the OpenROAD flow to
floorplan with the settings of ``syn/config.mk`` (ASAP7, the slang front end,
``SYNTH_ARGS = -noabc``, the WC corner) and the 2,604 ps clock of ``syn/constraint.sdc``,
by ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<wrapper config.mk> floorplan``. The two
steps arrive at 1,097 ps, which leaves 1,484 ps of setup slack after synthesis, so we put
two steps in each stage.

With the treelet match in place we took the whole unit to floorplan on its own with
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=<work folder>
DESIGN_NAME=ath_keygen FLOW_VARIANT=kg floorplan``. The worst setup slack into each group
of registers was then read at the WC corner from ``2_floorplan.odb`` with OpenSTA, through
the flow's ``run`` target and a script that calls ``report_checks -path_delay max`` to the
data pins of the group. Clocks are ideal and nothing is placed yet, so these are
synthesis figures.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - ``i_ready`` to ``o_ready`` (the ready chain, between the port budgets)
     - 580
   * - Dominant-axis compares (stage 1, from ``i_data``)
     - 809
   * - Treelet match (stage 4, from ``i_treelets``)
     - 1,046
   * - Division steps 3 and 4 (stage 4)
     - 1,333
   * - Origin stage 3, the base adder
     - 1,337
   * - Division steps 1 and 2 (stage 3)
     - 1,342
   * - Key assembly (stage 5, from registers)
     - 1,559
   * - Treelet match (stage 4, from the stage 3 registers)
     - 1,685

The match arrives at 1,550 ps, of which 859 ps is the input budget that
``syn/constraint.sdc`` gives every unit port. ``i_treelets`` is driven by register-file
flip-flops with no logic in between, so at the top the real path is shorter, and
``make pnr-sta`` times it. Synthesis built the compares as ripple comparators (the
reported path runs through a chain of eight MAJ cells), and we left them so because the
stage has over 1 ns to spare.

The unit has 973 flip-flops, against 964 before treelet keys, so the feature adds 9. Five
hold t, and four come from the key-mode field of the tags, which grew from one bit to
two. The figures are the DFF cells in ``synth_stat.txt`` of each version's single-unit
run. The treelet table itself (1,008 flip-flops) lives in the register file.

Verification
------------

The unit testbench compares every output against a model that converts the float to a
double, multiplies by 2^-e in real arithmetic, takes the floor, clamps the real to
±2^40, and then subtracts the base and clamps as integers. The model sees only the
specification. The stimulus covers every e from -128 to 127 with fixed and random bases
(including -2^23 and 2^23 - 1), origins at k × 2^e and one ulp either side of them,
denormals, ±0, ±infinity, the largest finite floats, NaN rays, random full-range bit
patterns and random values near the grid. Markers are mixed in throughout. Ready and
valid are random on both sides, the configuration changes under traffic in one phase,
and a reset is applied mid-stream, followed by a transfer in the first cycle out of
reset.

The treelet match carries its own assertions, checked on every treelet-mode ray as it
enters stage 5. They recover the cells from the Morton code and test all 16 entries
against the table again, so they do not reuse the match logic or the encoder. t must be
31 or the index of an enabled entry of the ray's context that holds its cells with no
axis clamped, and no lower entry may match. Cover points mark a ray with no match, one
match and several overlapping matches, t = 15, a clamped ray whose clamped cells lie in
one of its context's boxes, and a ray inside a disabled box or a box of another
context.
