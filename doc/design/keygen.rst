Key generator (ath_keygen)
==========================

``ath_keygen`` turns the three origin floats of a ray into three 10-bit cells, interleaves
them into a 30-bit Morton code and puts the context and octant in front. It takes one item
per cycle from ingest and hands one per cycle to the batch unit, both with valid/ready.
There is no multiplier. Scaling by 2^-e is a shift of the float's mantissa, so the whole
job is exponent arithmetic, one shifter, one adder per axis and a clamp.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Stage
     - Work
     - Registered per axis
   * - 1
     - Unpack and classify the float, select the context's e and bases, negate the base
     - sign, exponent, 24-bit mantissa, special flag, negated base (25 bits)
   * - 2
     - Exponent difference, saturation test, right shift and sticky bit
     - sign, 25-bit floor magnitude, sticky, negated base
   * - 3
     - Floor correction for negative values and base subtraction in one adder
     - 27-bit signed offset
   * - 4
     - Clamp to 0..1023, Morton interleave, NaN key, key assembly
     - ``kg_out_t``

The context, slot, octant, NaN flag and marker fields travel beside the axis data. The
exponent and bases are sampled when a ray is accepted into stage 1, so a configuration
write applies to rays that enter after it and never to a ray already inside.

Every stage loads when the stage after it is empty or moving. The ready seen by ingest is
that chain of four gates from ``i_ready``. ``o_valid`` comes straight from a register, so
there is no path from ``i_ready`` to ``o_valid``. While ``i_rst_n`` is low both outputs are
low, and the first cycle after reset accepts an item.

Markers go through the same stages in order. Their marker, cause and context come out
unchanged and the rest of the output is zero. A ray with ``nan`` set gets the key
``{ctx, 3'b111, 30'h3FFF_FFFF}`` and ``nan`` on the output, whatever its origin holds.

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

Timing and size
---------------

No stage holds more than one adder or one shifter. Stage 2 has the 10-bit exponent
difference in front of a five-level, 25-bit shifter, and stage 3 has the 28-bit add.
A Yosys and ABC mapping of the unit onto the ASAP7 RVT slow-corner libraries, timed with
OpenSTA at 2.604 ns without placement or buffering, gave a worst register-to-register path
of 1.47 ns. Most of that delay is the unbuffered fanout of a stage enable, which the
layout flow buffers. The same mapping has 538 flip-flops.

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
