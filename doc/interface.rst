Atherstone-RSU interface specification
======================================

Atherstone-RSU sits between the shaders and the traversal unit. It takes up to one ray
per cycle from one or two shader clusters, keeps the ray's 282-bit payload in one of 2,048 slots and sorts only a 46-bit
pair of key and slot number. A build with the FP16 payload option keeps the ray's floats
as binary16 instead, in 154 bits per slot (see `FP16 payload option`_). Sorted rays
leave in packets of up to 16 that share a context, a direction octant and, optionally, a
Morton-code prefix. Two clusters can share one block, each with its own ray input (see
`Ray inputs`_). This document specifies everything that can be seen at the ports and
in the registers. The units inside are described in ``doc/design``.

Clock and reset
---------------

The block has one clock (``i_clk``, 384 MHz) and one synchronous, active-low reset
(``i_rst_n``). There is no second clock domain, so a reset always resets the whole
block.

``i_rst_n`` is registered once, and the whole block takes its reset from that
flip-flop, one cycle after the port. Reset clears every control register, counter and
FIFO pointer, and every register field goes to its reset value. Slot and key memories are
not cleared, because they are never read before they are written. Every ray in flight at
reset is lost, and the testbench models reset with the block.

From the first rising edge with ``i_rst_n`` low, ``o_ray_tready``, ``o_ray1_tready``,
``o_pkt_tvalid``,
``o_hit_tready``, ``o_hitpkt_tvalid``, ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq`` and
every AXI4 valid and ready output
(``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_arvalid``, ``o_axi_bready``,
``o_axi_rready``) are low, and so are ``o_pkt_tlast`` and ``o_hitpkt_tlast``, which are
low whenever their TVALID is low. They stay low through the first cycle after reset, the first
cycle with ``i_rst_n`` high, and the ports work from the second cycle after reset. For
example, with ``i_rst_n`` sampled low at edges 1 to 4 and high from edge 5, the ports are
low from edge 1 to edge 5 and the first transfer can happen at edge 6. The hit input,
BREADY and RREADY are one cycle later, because ``o_hit_tready``, ``o_axi_bready`` and
``o_axi_rready`` come from flip-flops of the hit path, the save writer and the restore
reader that leave reset with the rest of the block. They are first high in the third cycle
after reset, and the first hit can be taken at edge 7. No burst can be due before then.

A transfer at the first edge with ``i_rst_n`` low still takes place at the port, because
the block itself is reset only at the next edge, and whatever it carried in is lost to
the reset. An APB access whose decode cycle ends at that edge gets no PREADY, and its
write is lost, so the master must give it up and issue it again after reset. The block is still in reset in the first cycle after reset, so nothing is
counted in that cycle. A ray offered then on either input counts no input stall. Both ray
inputs follow the same rules, so neither accepts a transfer while the logic behind it is
in reset, and a ray offered on each input in the first cycle after reset is taken at the
next edge at the earliest. An APB access whose
access phase starts in that cycle is decoded in the second cycle and completes in the
third.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_ray_tvalid``
     - in
     - 1
     - Ray input, AXI4-Stream slave
   * - ``o_ray_tready``
     - out
     - 1
     -
   * - ``i_ray_tdata``
     - in
     - 256
     - Ray floats, see `Ray format`_
   * - ``i_ray_tuser``
     - in
     - 26
     - Ray ID, context and flags
   * - ``i_ray1_tvalid``
     - in
     - 1
     - Ray input 1, AXI4-Stream slave. Tied low where one cluster drives the block
   * - ``o_ray1_tready``
     - out
     - 1
     -
   * - ``i_ray1_tdata``
     - in
     - 256
     - As ``i_ray_tdata``
   * - ``i_ray1_tuser``
     - in
     - 26
     - As ``i_ray_tuser``
   * - ``o_pkt_tvalid``
     - out
     - 1
     - Packet output, AXI4-Stream master
   * - ``i_pkt_tready``
     - in
     - 1
     -
   * - ``o_pkt_tdata``
     - out
     - 256
     - Ray floats as received
   * - ``o_pkt_tuser``
     - out
     - 26
     - Ray ID, context and flags, see `Ray format`_
   * - ``o_pkt_tlast``
     - out
     - 1
     - Last ray of a packet
   * - ``o_pkt_tdest``
     - out
     - 1
     - Ray input that owns the packet's context (CTX_CFG.PORT), see `Packets`_
   * - ``i_hit_tvalid``
     - in
     - 1
     - Hit input, AXI4-Stream slave
   * - ``o_hit_tready``
     - out
     - 1
     -
   * - ``i_hit_tdata``
     - in
     - 128
     - Hit attributes, see `Hit format`_
   * - ``i_hit_tuser``
     - in
     - 42
     - Ray ID, context, shader ID and flags
   * - ``o_hitpkt_tvalid``
     - out
     - 1
     - Hit packet output, AXI4-Stream master
   * - ``i_hitpkt_tready``
     - in
     - 1
     -
   * - ``o_hitpkt_tdata``
     - out
     - 128
     - Hit attributes as received
   * - ``o_hitpkt_tuser``
     - out
     - 42
     - Hit TUSER as received
   * - ``o_hitpkt_tlast``
     - out
     - 1
     - Last hit of a hit packet
   * - ``o_hitpkt_tdest``
     - out
     - 1
     - Ray input that owns the hit packet's context, see `Hit packets`_
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB4 slave
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte address. An address that is not a multiple of 4 is unmapped
   * - ``i_apb_pwdata``, ``o_apb_prdata``
     - in, out
     - 32
     -
   * - ``i_apb_pstrb``
     - in
     - 4
     - Byte strobes, honoured on writes
   * - ``i_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 1 each
     -
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high, level
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - 
     - 
     - AXI4 master write channels: ID 4 bits, address 32 bits, data 128 bits,
       ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``wstrb``,
       ``wlast``, ``bid``, ``bresp``
   * - ``o_axi_ar*``, ``i_axi_r*``
     - 
     - 
     - AXI4 master read channels: ``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arcache``, ``arprot``, ``rid``, ``rdata``, ``rresp``,
       ``rlast``

All six streams follow AXI4-Stream rules. A transfer happens in a cycle with valid and
ready both high, the data is held while valid is high and ready is low, and the block
never waits for ready before raising valid. The ray and hit inputs have no TLAST, and
TDEST is held with its beat like TDATA.

Port timing
~~~~~~~~~~~

No combinational path runs from an input port to an output port, ``i_rst_n`` included.
Every input ends at flip-flops or memory write ports, so each port has its whole budget
of the clock period. ``make elab`` checks this on the synthesis view.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outputs
     - Source
   * - ``o_apb_prdata``, ``o_axi_awaddr``, ``o_axi_awlen``, ``o_axi_wdata``,
       ``o_axi_wlast``, ``o_axi_araddr``, ``o_axi_arlen``
     - Straight from flip-flops
   * - ``o_axi_awid``, ``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_awcache``,
       ``o_axi_awprot``, ``o_axi_wstrb`` and the matching ``o_axi_ar*`` fields
     - Constants
   * - ``o_pkt_tvalid``, ``o_pkt_tdata``, ``o_pkt_tuser``, ``o_pkt_tlast``,
       ``o_pkt_tdest``
     - Logic from flip-flops only: the read mux of the dispatch output buffer, with
       ``o_pkt_tvalid`` gated by the reset flip-flop and ``o_pkt_tlast`` by
       ``o_pkt_tvalid``
   * - ``o_ray_tready``, ``o_ray1_tready``
     - Logic from flip-flops only: room in the input's own buffer, gated by the reset
       flip-flop
   * - ``o_hitpkt_tvalid``, ``o_hitpkt_tdata``, ``o_hitpkt_tuser``, ``o_hitpkt_tlast``,
       ``o_hitpkt_tdest``
     - Logic from flip-flops only: the hit drain's output register, with
       ``o_hitpkt_tvalid`` gated by the reset flip-flop and ``o_hitpkt_tlast`` by
       ``o_hitpkt_tvalid``
   * - ``o_hit_tready``
     - Logic from flip-flops only, gated by the reset flip-flop
   * - ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``, every AXI4 valid and ready
     - Logic from flip-flops only: one flip-flop gated by the reset flip-flop

The block is timed at both corners against the budgets below, which ``syn/constraint.sdc``
sets on every port but ``i_clk``. A maximum delay counts from the rising edge of ``i_clk``
at the block's clock port and is spent outside the block. For an input it is the time until
the input settles, and for an output the time from the output to the capturing flip-flop,
setup included.

The minimum delays describe the surrounding flip-flops. They take the clock when the
block's own flip-flops do, as a clock tree balanced with the block's will give them, their
outputs change no earlier than 25 ps after that, and they need their inputs held for at most
20 ps after it. Each port's minimum counts from the clock pin of a flip-flop in the block
that the port reaches, so it follows the block's clock tree at each corner. Timed this way,
an input path from the surroundings has the margin of a path inside the block.

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 46

   * - Ports
     - Maximum (ps)
     - Minimum (ps)
     - Needed from the surrounding logic
   * - Every input
     - 859
     - 25 after the clock at the block's flip-flop
     - Inputs settle within 859 ps of the clock edge and stay unchanged until 25 ps after
       the clock reaches the surrounding flip-flops
   * - Every output
     - 859
     - -20 after the clock at the block's flip-flop
     - At most 859 ps from an output to the next flip-flop, its setup time included, and a
       capturing flip-flop whose clock arrives with the block's and whose hold time is
       at most 20 ps

The maximum is a third of the 2,604 ps period. The clock at the block's flip-flops, and with
it what the surroundings must meet counted from the edge at ``i_clk``, depends on the
corner and the layout. ``make pnr-sta`` reports both figures at WC and BC: the time after the
edge until which every input must stay unchanged, and the earliest time at which an output
changes. An integration that does not balance its clock tree with the block's must meet
those figures with its own delays. For release 1.5's final FP32 layouts they are:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Counted from the edge at ``i_clk``
     - WC (ps)
     - BC (ps)
     - Port
   * - Inputs stay unchanged until at least
     - 178.9
     - 111.8
     - ``i_axi_rvalid``
   * - Outputs change from
     - 290.2
     - 155.3
     - ``o_apb_prdata``

Each unit that drives a ready or valid output or ``o_irq`` gates it with its own reset
input, which the top's reset flip-flop drives, so that the unit's layout delays the path
from that input to the output against the unit's clock tree. The FP16 build was not timed on its final
layouts.

Ray format
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bits
     - Field
   * - TDATA [31:0], [63:32], [95:64]
     - Origin x, y, z, IEEE 754 single
   * - TDATA [127:96], [159:128], [191:160]
     - Direction x, y, z
   * - TDATA [223:192], [255:224]
     - tmin, tmax
   * - TUSER [15:0]
     - Ray ID
   * - TUSER [17:16]
     - Context
   * - TUSER [25:18]
     - Flags [7:0]

On input, flags [7:4] are reserved and ignored. On output, TDATA, the ray ID, the
context and flags [3:0] are exactly as received. Flag [4] is the NaN flag, set when
any of the eight floats is a NaN. Flags [7:5] are the octant of the ray's key, so every
beat of a packet carries the same octant and the first beat carries the packet's octant.
In the FP16 build the output TDATA is the rounded ray (see `FP16 payload option`_).

Keys
----

Each ray gets a 35-bit key ``{context[1:0], octant[2:0], low[29:0]}``. Each context
sorts by one of three key modes, chosen in CTX_KEY.MODE. In origin mode, the reset mode,
the low 30 bits are the Morton code of the origin's cell, so rays that start close
together sort together. In direction mode they begin with a direction bin, so rays that
point the same way sort together and, within a bin, by origin (see `Direction keys`_).
In treelet mode they begin with the index of the treelet whose box holds the origin (see
`Treelet keys`_). The context and octant fields are the same in every mode.

The octant is ``{sign of direction x, sign of direction y, sign of direction z}``, read
from the sign bits. So -0.0 counts as negative and an infinity by its sign.

Each axis of the origin gives a 10-bit cell. Every context has a signed 8-bit exponent
``e`` (CTX_EXP) and a signed 24-bit base per axis (CTX_BASE_X, _Y, _Z), and the cell is

    cell = clamp(floor(o × 2^-e) - base, 0, 1023)

computed exactly for every float. Denormals are exact, ±0 gives floor 0, +infinity
gives 1023 and -infinity gives 0, whatever the base. Values far beyond the grid clamp to
the matching end.

The Morton code interleaves the cells with x in the upper bit of each triple:
``m[3i+2] = x[i]``, ``m[3i+1] = y[i]``, ``m[3i] = z[i]`` for i = 0 to 9.

A NaN in any of the eight floats gives the key ``{context, 3'b111, 30'h3FFF_FFFF}``, the
largest key of its context, and sets flag [4] on output.

Examples, all with context 2:

.. list-table::
   :header-rows: 1

   * - Origin
     - e
     - Base
     - Cell
   * - 5.75
     - 1
     - 0
     - floor(2.875) = 2
   * - -5.75
     - 1
     - -10
     - floor(-2.875) + 10 = 7
   * - 0.3
     - -2
     - 0
     - floor(1.2) = 1
   * - -0.0
     - 0
     - -4
     - 0 + 4 = 4
   * - 1.0e30
     - 0
     - 0
     - 1023 (clamped)
   * - 2^-149 (smallest denormal)
     - -127
     - 0
     - floor(2^-22) = 0

With cells x = 1, y = 2, z = 3 the Morton code is ``0b011_101`` = 29. A direction of
(-1.0, 2.0, -0.0) gives octant ``3'b101``, so the key is
``{2'b10, 3'b101, 30'd29}`` = 0x5_4000_001D.

Direction keys
~~~~~~~~~~~~~~

In direction mode with DIR_BITS b (1 to 5) the key is

    ``{context[1:0], octant[2:0], face[1:0], dir[2b-1:0], morton[29:2b+2]}``

so the origin's Morton code keeps its top 28 - 2b bits, at least six per axis. The
context, the octant and the Morton code are computed exactly as in origin mode.

The face is the dominant axis of the direction by magnitude: 0 for x, 1 for y and 2 for
z. On equal magnitudes the lower axis wins, so the all-zero direction has face 0. Face 3
is never made by a ray that is not a NaN ray. The two other axes are the minor axes u
and v, in x, y, z order: face x has u = y and v = z, face y has u = x and v = z, and face
z has u = x and v = y.

Each minor axis gets a b-bit bin

    bin = min(floor(2^b × \|minor\| / \|major\|), 2^b - 1)

computed exactly for every float, denormals included, with no rounding. Since the minor
is never larger than the major, the clamp only acts when the two magnitudes are equal,
which gives 2^b - 1. A zero major (every component ±0) gives bins 0. An infinite major
gives 2^b - 1 for an infinite minor and 0 for every finite one, however large. The bins
are interleaved with u in the upper bit of each pair: ``dir[2i+1] = u[i]`` and
``dir[2i] = v[i]`` for i = 0 to b-1.

A NaN ray gets the key ``{context, 3'b111, 30'h3FFF_FFFF}`` in either mode, above every
direction key of its context, and sets flag [4] as in origin mode.

Examples at b = 3 unless given:

.. list-table::
   :header-rows: 1

   * - Direction (x, y, z)
     - Face
     - Bins (u, v)
     - dir
   * - (2.0, 0.5, -1.5)
     - 0
     - 0.5 / 2 gives 2, 1.5 / 2 gives 6
     - 0b011_100 = 28
   * - (2.0, 0.5, -1.5) at b = 5
     - 0
     - 8, 24
     - 0b01_1100_0000 = 448
   * - (2.0, 0.5, -1.5) at b = 1
     - 0
     - 0, 1
     - 0b01 = 1
   * - (0.25, -4.0, 3.0)
     - 1
     - 0.25 / 4 gives 0, 3 / 4 gives 6
     - 0b010_100 = 20
   * - (1.0, 1.0, 1.5)
     - 2
     - 1 / 1.5 gives 5 for both
     - 0b110_011 = 51
   * - (1.0, -1.0, 0.5), a tie between x and y
     - 0
     - 7 (equal magnitudes), 4
     - 0b111_010 = 58
   * - (+inf, 2^125, 0.0), 2^125 = 2^(128-b)
     - 0
     - 0, 0
     - 0
   * - (+inf, -inf, 1.0)
     - 0
     - 7, 0
     - 0b101_010 = 42
   * - (2^-126, 0x0070_0000 (the denormal 7 × 2^-129), 0.0)
     - 0
     - 7, 0
     - 42
   * - (0.0, -0.0, 0.0)
     - 0
     - 0, 0
     - 0

A ray of context 1 with direction (2.0, 0.5, -1.5) at b = 3 and origin cells x = 512,
y = 0, z = 0 (Morton code 0x2000_0000) has octant ``3'b001``, face 0 and dir 28, so its
key is ``{2'b01, 3'b001, 2'b00, 6'd28, 22'h20_0000}`` = 0x2_4720_0000.

Treelet keys
~~~~~~~~~~~~

The traversal unit's BVH has a small top level, and each of its nodes roots a treelet,
a subtree sized for the traversal unit's node cache. A secondary ray that starts inside a
top-level node's box nearly always begins traversal in that treelet. In treelet mode a
context sorts by the treelet whose box contains the ray's origin, and then by origin, so
a packet goes to one treelet. The driver copies up to 16 top-level boxes, converted to
the context's cell grid, into the treelet table (TREE_LO and TREE_HI, entries 0 to 15).

In treelet mode the key is

    ``{context[1:0], octant[2:0], t[4:0], morton[29:5]}``

so the origin's Morton code keeps its top 25 bits below the treelet index t. The
context, the octant, the cells and the Morton code are computed exactly as in origin
mode.

A ray of context c matches entry i when all of these hold:

- ENABLE of entry i is set and its OWNER is c.
- No origin cell was clamped, so floor(o × 2^-e) - base lies in 0 to 1023 on every
  axis. An infinite origin, or one off the grid on any axis, matches no entry.
- low ≤ cell ≤ high on every axis, both bounds inclusive. An entry with low above high
  on some axis matches nothing.

t is the lowest index of a matching entry, or 31 when no entry matches, so rays outside
every box sort after every treelet of their octant. Overlapping boxes are allowed and the
lower index wins, so the driver lists entries in the order in which they should claim
shared cells. A NaN ray gets the key ``{context, 3'b111, 30'h3FFF_FFFF}`` as in the
other modes, above every treelet key of its context. PREFIX keeps its meaning on the 30
bits below the octant, so a PREFIX of 5 keeps every packet inside one treelet.

The entries are written in cells rather than floats because the grid already exists per
context. The driver converts a float box [min, max] on each axis conservatively:

    low = clamp(floor(min × 2^-e) - base, 0, 1023)
    high = clamp(floor(max × 2^-e) - base, 0, 1023)

A box that lies wholly off the grid on some axis (floor(max × 2^-e) - base below 0, or
floor(min × 2^-e) - base above 1023) is left disabled. Clamping it would make it a slab
along the grid's edge that claims on-grid rays of other boxes. For example, with e = 0
and base 0, a box with x from -5000 to -2000 would clamp to low x = high x = 0 and take
the ray at (0.5, 100, 100) from the box that really holds it, while its own rays, off
the grid, match nothing. A box that reaches past the grid's edge only loses the rays
that origin keys clamp as well.

In the FP16 build a ray near a face of a box can round out of it, so the driver first
rounds each bound to binary16 by the rule of `Rounding and widening`_, widens it back to
single and converts that value as above. Rounding is monotonic, so every ray whose
unrounded origin lies in the box still matches it. A ray just outside the box can match
as well, when its rounded origin falls in a cell of the rounded box. For example, with
e = -6 and base x 6144, a box from x = 100.03 gets low x cell
floor(100.03 × 64) - 6144 = 257 from the unrounded bound. A ray at x = 100.031 lies
inside that box, but it rounds to 100.0 and gets cell 256, so it would miss. The rounded
bound is 100.0 as well, which gives low x cell 256, and the ray matches.

Examples, with context 1 in treelet mode, e = 0, base 0 on every axis and direction
(1.0, 1.0, 1.0) (octant 0). Entry 0 is owned by context 1 with low (10, 20, 30) and high
(19, 29, 39), and entry 3 by context 1 with low (15, 0, 0) and high (100, 100, 100).
Every other entry is disabled.

.. list-table::
   :header-rows: 1

   * - Origin
     - Cells
     - t
     - Key
   * - (12.5, 20.0, 39.9), on entry 0's low y and high z faces
     - (12, 20, 39)
     - 0
     - 0x2_0000_054E
   * - (15.0, 25.0, 35.0), inside entries 0 and 3
     - (15, 25, 35)
     - 0
     - 0x2_0000_0569
   * - (50.0, 50.0, 50.0), inside entry 3 only
     - (50, 50, 50)
     - 3
     - 0x2_0600_1F81
   * - (9.99, 25.0, 35.0), one cell outside entry 0 in x
     - (9, 25, 35)
     - 31
     - 0x2_3E00_0560
   * - (-1.0, 25.0, 35.0), x clamped from -1 to 0
     - (0, 25, 35)
     - 31
     - 0x2_3E00_0520
   * - (+inf, 25.0, 35.0), x clamped to 1023
     - (1023, 25, 35)
     - 31
     - 0x2_3F24_9769

In the first row the cells give the Morton code 0xA9C9, so the key is
``{2'b01, 3'b000, 5'd0, 25'h54E}`` = 0x2_0000_054E. The same ray with OWNER of entry 0
set to 2, or with ENABLE of entry 0 clear, gets t = 31 and no other entry.

Key timing
~~~~~~~~~~

The key pipeline takes one ray or close marker per cycle and holds it for five cycles in
every mode, from the cycle in which ingest hands it over to the cycle in which the batch
unit can take it. So with no backpressure, an item handed over in cycle t is offered to
the batch unit in cycle t+5. A ray takes CTX_EXP, CTX_BASE and CTX_KEY when it enters the
key pipeline and keeps them, so a write while the context is active changes only later
rays (see `Configuration changes`_). A CTX_KEY write is accepted only while its context
holds no ray at all (see the register table), so one context never has rays of two key
modes inside the block. The treelet table entries that a treelet-mode ray can match, and
its context's CTX_EXP and CTX_BASE, cannot be written while the ray is inside the block
(see the register table), so its treelet does not depend on the cycle in which the key
pipeline reads the table.

FP16 payload option
-------------------

A build of ``ath_rsu`` with the parameter ``PAYLOAD_FP16`` set to 1 keeps the eight
floats of every ray (origin x, y, z, direction x, y, z, tmin and tmax) as IEEE 754
binary16 values in its payload store. A slot then holds 154 bits, 128 bits of floats and
the 26 TUSER bits, instead of 282. The default, ``PAYLOAD_FP16 = 0``, is the FP32 build,
which the rest of this document describes. Software tells the two builds apart by
CONFIG.PAYLOAD_FP16.

Every port keeps its format in the FP16 build. TDATA carries eight singles at the ray
input and the packet output, save records are 48 bytes of singles, and the hit path is
unchanged.

The FP16 build behaves exactly as the FP32 build would on the input ray with each of its
eight floats rounded to binary16 and widened back to single, which we call the rounded
ray. The cycle timing is the same at every port and observation point. Keys, the NaN
flag, the octant, quotas, batches, order, packets, drops, saves and restores all follow
from the rounded ray, and the output TDATA is the rounded ray, bit-exact. The ray ID,
the context and flags [3:0] pass unchanged. The observation points of
`Testbench observation points`_ keep their cycles, and ``kg_in_data`` carries the
rounded ray's origin and direction as singles.

Rounding and widening
~~~~~~~~~~~~~~~~~~~~~

Each float is rounded from single to binary16 on its own, by the rules below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Single
     - binary16
   * - Finite, magnitude above 2^-25 and below 65,520
     - The nearest binary16 value, normal or subnormal, with a tie going to the even
       mantissa (roundTiesToEven)
   * - Magnitude of 65,520 or more, infinities included
     - Infinity of the same sign
   * - Magnitude of at most 2^-25 (half the smallest binary16 subnormal), every single
       subnormal and zeros included
     - Zero of the same sign
   * - NaN
     - A quiet NaN with the single's sign, exponent 31, mantissa bit 9 set and mantissa
       bits [8:0] taken from the single's mantissa bits [21:13]

The overflow and zero rows agree with roundTiesToEven. 65,520 lies halfway between
65,504 and 2^16, and 2^-25 halfway between 0 and 2^-24, and both ties go to the even
side. A NaN is never rounded by value, so a signalling NaN whose upper payload bits are 0
becomes a quiet NaN and never an infinity.

Widening from binary16 to single is exact. A subnormal is normalized, zeros and
infinities keep their sign, and a NaN keeps its sign with its 10 mantissa bits as the top
10 bits of the single's mantissa (bits [22:13]) and 0 below them.

Rounding never changes a sign bit, so the octant of every ray, -0.0 included, is that of
the unrounded ray. A NaN stays a NaN and no other value becomes one, so the NaN flag and
the NaN key are those of the unrounded ray as well. A ray's cells, direction bins and
treelet follow from its rounded floats and can differ from those of the FP32 build.

Examples:

.. list-table::
   :header-rows: 1
   :widths: 16 30 12 16 26

   * - Single
     - Value
     - binary16
     - Widened
     - Case
   * - 0x3F80_0000
     - 1.0
     - 0x3C00
     - 0x3F80_0000
     - Exact
   * - 0x3F80_1000
     - 1 + 2^-11
     - 0x3C00
     - 0x3F80_0000
     - Tie, down to even
   * - 0x3F80_3000
     - 1 + 3 × 2^-11
     - 0x3C02
     - 0x3F80_4000
     - Tie, up to even
   * - 0x3F80_1001
     - One single ulp above 1 + 2^-11
     - 0x3C01
     - 0x3F80_2000
     - Just above a tie
   * - 0x477F_E000
     - 65,504
     - 0x7BFF
     - 0x477F_E000
     - Largest binary16 value
   * - 0x477F_EFFF
     - 65,519.996, the largest single below 65,520
     - 0x7BFF
     - 0x477F_E000
     - Rounds down
   * - 0x477F_F000
     - 65,520
     - 0x7C00
     - 0x7F80_0000
     - Overflow to infinity
   * - 0xC77F_F000
     - -65,520
     - 0xFC00
     - 0xFF80_0000
     - Overflow to -infinity
   * - 0x387F_F000
     - 1023.75 × 2^-24
     - 0x0400
     - 0x3880_0000
     - Rounds up to the smallest normal, 2^-14
   * - 0x3380_0000
     - 2^-24
     - 0x0001
     - 0x3380_0000
     - Smallest subnormal
   * - 0x3300_0000
     - 2^-25
     - 0x0000
     - 0x0000_0000
     - Tie, down to zero
   * - 0x3300_0001
     - One single ulp above 2^-25
     - 0x0001
     - 0x3380_0000
     - Just above the tie
   * - 0x33C0_0000
     - 1.5 × 2^-24
     - 0x0002
     - 0x3400_0000
     - Subnormal tie, up to even
   * - 0x3420_0000
     - 2.5 × 2^-24
     - 0x0002
     - 0x3400_0000
     - Subnormal tie, down to even
   * - 0x0040_0000
     - 2^-127, a single subnormal
     - 0x0000
     - 0x0000_0000
     - Zero
   * - 0x8000_0000
     - -0.0
     - 0x8000
     - 0x8000_0000
     - Sign kept
   * - 0xFF80_0000
     - -infinity
     - 0xFC00
     - 0xFF80_0000
     - Sign kept
   * - 0x7F80_0001
     - Signalling NaN, payload in the low bits only
     - 0x7E00
     - 0x7FC0_0000
     - Quieted, never infinity
   * - 0xFFC0_0000
     - Quiet NaN, negative
     - 0xFE00
     - 0xFFC0_0000
     - Sign kept
   * - 0x7FBF_E000
     - Signalling NaN, payload bits [21:13] all set
     - 0x7FFF
     - 0x7FFF_E000
     - Quieted, upper payload kept
   * - 0x42C8_0F5C, 0x42C8_0FDF
     - 100.03 and 100.031
     - 0x5640
     - 0x42C8_0000
     - Both round to 100.0

Save and restore in the FP16 build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Save records are 48 bytes of singles in both builds, in the format of `Records`_. The
FP16 build writes the rounded ray, widened to singles. A restored record enters the input
like a stream ray and is rounded there, so a record that an FP16 build saved comes back
bit-exact, and a record that the FP32 build saved is rounded on its way in. Both builds
read each other's records.

Contexts
--------

Each of the four contexts is in one of four states, readable in STATUS and CTX_CFG.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Rays at the input
     - Rays inside at dispatch
   * - DISABLED
     - 0
     - Accepted, discarded, counted and flagged
     - Dropped, slot freed
   * - ACTIVE
     - 1
     - Admitted
     - Output
   * - ABORTING
     - 2
     - Accepted, discarded, counted and flagged
     - Dropped, slot freed
   * - SAVING
     - 3
     - Admitted (and later saved)
     - Diverted to the save writer

Every context is DISABLED after reset. A ray is admitted or discarded by its context's
state when it reaches the head of its input's buffer, which is one cycle after its
handshake at the earliest, and the state is checked again in every cycle that the ray
waits there for a slot. So a ray of a disabled context accepted in the cycle before an
ENABLE takes effect can be admitted. A discarded ray never takes a slot, increments
CNT_RAYS_DROPPED and sets IRQ_STATUS.RAY_DROPPED. It does not count in CNT_NAN_RAYS or set
NAN_RAY, even when it holds a NaN. Rays are never refused at the input
for their context, so a misbehaving shader cannot block the stream.

Software changes states with the CMD register. A CMD write decoded in cycle d reaches
the context unit in cycle d+1, which decides it from the state before that cycle's
update, and a new state shows in STATUS from cycle d+2. A refused command has no effect
except setting IRQ_STATUS.CMD_ERROR.

.. list-table::
   :header-rows: 1

   * - Command
     - DISABLED
     - ACTIVE
     - ABORTING
     - SAVING
   * - ENABLE
     - to ACTIVE
     - no effect
     - refused
     - refused
   * - DISABLE
     - no effect
     - to DISABLED
     - refused
     - refused
   * - FLUSH
     - close marker
     - close marker
     - close marker
     - close marker
   * - ABORT
     - refused
     - to ABORTING, close marker
     - no effect
     - refused
   * - SAVE
     - refused
     - to SAVING, close marker
     - refused
     - refused
   * - RESTORE
     - refused
     - restore starts
     - refused
     - refused

FLUSH ignores the context field. A SAVE, RESTORE or DISABLE can also be refused by the
rules of `Save and restore`_.

A close marker enters the ray stream at the input behind the rays accepted before it that
it must follow (see `Close markers at the input`_), so it never overtakes one of them.
When it reaches the batch unit it closes the open batch, unless the batch is empty, in
which case the marker is dropped with no close. Markers wait in the context unit until
the input's marker head takes them, in command order. A FLUSH issued while an earlier
flush marker still waits in the context unit is merged with it, and a FLUSH in the cycle
in which the marker head takes the waiting flush marker sends a marker of its own. No
accepted command loses its marker, however long the input holds the markers off.

An aborting context returns to DISABLED and sets IRQ_STATUS.ABORT_DONE for it when all
of these hold in one cycle: its close marker has passed the input into the key
pipeline, it holds no slot (CTX_OCC is 0), dispatch holds none of its rays, no
restore into it is still draining, and it holds no hit (see `Contexts and the hit
path`_). A context that turned to ABORTING through a save error completes with
SAVE_ERROR instead (see `Save and restore`_). A ray of the context that was
accepted at an input but has no slot yet when the abort arrives is discarded. Rays of
the context that are inside the block are dropped at dispatch, and the open batch is
closed by the standing cause (see `Batches`_), so an abort always completes with the
timeout disabled.

Disabling an active context is immediate. Its rays still inside are dropped at
dispatch and their slots are freed. Each of them counts in CNT_RAYS_DROPPED and sets
RAY_DROPPED, and no completion bit is set. Dispatch may already have taken rays of the
context before the DISABLE shows (see `Packets`_). For a DISABLE decoded in cycle d,
a ray that dispatch takes in cycle d+1 or earlier is still output, and every ray it
takes from cycle d+2 on is dropped. At most ten rays of the context can be output after
cycle d+1, because dispatch holds at most ten rays at a time, two in each of its input
registers, one waiting for its TLAST decision and five in its read pipeline and output
buffer.

Quotas
------

Each context has a reserved minimum and a maximum number of slots (CTX_QUOTA). A ray of
context c gets a slot when

* c holds fewer slots than its maximum, and
* c holds fewer slots than its minimum, or the free count is larger than the slots
  still reserved by the other contexts.

The slots still reserved by context d are max(0, MIN[d] - CTX_OCC[d]), counted only for
contexts that are ACTIVE or SAVING. A ray that cannot get a slot waits at the head of its
input's buffer, and that input stalls behind it, in order. Rays of the other input,
restored rays and markers of other contexts go past it (see `Ray inputs`_).

The set of contexts that reserve slots changes when a context starts or stops admitting
rays. In the cycle in which a state change between ACTIVE or SAVING and DISABLED or
ABORTING shows in STATUS and in the next cycle, a ray gets a slot only if its context
holds fewer slots than its own minimum and its maximum. A ray that waits in those two
cycles waits for quota, also for the wait term of PRESSURE (see `Batches`_). Quota writes
with a minimum above the maximum, a maximum of 0, a maximum above 2048, or minimums
summing to more than 1024 over the four contexts are refused with PSLVERR, so a context
running alone can always fill a full batch. A quota written below a context's current
occupancy takes no slot away. Its next rays wait until enough slots have been freed.

Ray inputs
----------

The block has two ray inputs, input 0 (``i_ray_*``) and input 1 (``i_ray1_*``), so that
two shader clusters can share one block and with it one store, one sort path and one hit
path. The block takes up to one ray per cycle from both inputs together, twice what the
sort path sustains. Each input has its own two-entry buffer, and its TREADY depends only
on the room in that buffer and on the reset. An integration with one cluster ties
``i_ray1_tvalid`` low.

Every context belongs to one input, given by CTX_CFG.PORT (reset 0). Two clusters number
their rays independently, so the pair (context, ray ID) names a ray at every later
interface, packets, saves and hits alike, only because no context takes rays from both
inputs. A write that changes PORT is refused unless the context is DISABLED and holds no
slot and no hit (see `Registers`_). The block cannot see hits that the traversal unit
still owes for rays it has already output, so software must change PORT only after the
traversal unit has returned every hit of the context's rays. Both packet outputs carry
the owner of each packet's context in TDEST (see `Packets`_ and `Hit packets`_).

A ray that arrives on the input that does not own its context is accepted and discarded
at the head of that input's buffer, whatever the context's state. It counts in
CNT_RAYS_DROPPED and sets IRQ_STATUS.RAY_DROPPED and IRQ_STATUS.WRONG_PORT, and it never
takes a slot. Restored records belong to no input and are never discarded for their port.

Heads and arbitration
~~~~~~~~~~~~~~~~~~~~~

A ray accepted in cycle t is in its input's buffer from cycle t+1, and the oldest entry of
each buffer is that input's head. Two more heads sit beside them. The restore head holds
one restored record (see `Restore`_) and the marker head holds one close marker. Each
takes a new record or marker from the context unit by handshake when it is empty, and
what it takes in cycle t is judged from cycle t+1.

In every cycle each head decides whether it can move:

* A ray to discard can always move. This is a ray whose context is DISABLED or ABORTING,
  or a ray at an input head whose context the other input owns. It waits for no slot,
  quota, marker or room.
* Any other ray can move when its context may take a slot by the rules of `Quotas`_, the
  free list holds a slot and the stage behind the heads has room. It takes a slot as it
  moves.
* A marker can move when every ray that it must follow has moved (see
  `Close markers at the input`_) and the stage behind the heads has room.

One head moves per cycle. The heads that can move are taken round robin in the cyclic
order input 0, input 1, restore, marker, starting with the head after the one that moved
last. After reset the marker counts as the last, so input 0 comes first. For example,
after a ray of input 0 moves, the order is input 1, restore, marker, input 0. So a head
that can move in every cycle moves within four cycles, and with both inputs sending at
full rate and nothing else to move, each input gets every second move.

A ray that waits for a slot or quota holds up only its own input, whose buffer then fills
and drops that input's TREADY. The other input, restored rays and markers go past it, so
a cluster that has used up its context's quota never stalls the other cluster. The one
exception is a FLUSH, below.

Close markers at the input
~~~~~~~~~~~~~~~~~~~~~~~~~~

A marker taken into the marker head in cycle t must follow some of the rays that are in
the two input buffers and the restore head in cycle t and do not move in that cycle. A
FLUSH marker follows all of them. An ABORT or SAVE marker follows only the rays of its
own context. The marker moves only after every ray that it must follow has moved. Rays
accepted in cycle t or later, and records taken into the restore head in cycle t or
later, may move before or after the marker, as the round robin takes them. This is enough
for every command: a flush covers what came before it, rays of an aborting context are
discarded wherever they are, and rays of a saving context are diverted in whichever batch
they land.

The marker of a FLUSH, ABORT or SAVE decoded in cycle d is offered to the marker head
from cycle d+2, or later if the marker head is busy or markers of earlier commands wait
ahead of it. So every ray accepted in cycle d+1 or earlier, the decode cycle and the cycle
before it included, is ahead of the marker if the marker must follow it. Neither TREADY
drops when a marker is taken. For example, take input 0 sending a ray in every cycle,
each ray moving with a slot in the cycle after its handshake, input 1 and the restore
engine idle, and an empty marker head. A FLUSH decoded in cycle d is taken into the
marker head in cycle d+2, while the ray accepted in d+1 moves, and ``o_ray_tready`` stays
high. The marker moves in d+3, because after an input-0 move the marker comes before
input 0, and the ray accepted in d+2 moves in d+4, behind the marker. That one cycle
without an input-0 move fills the buffer, so ``o_ray_tready`` is low in cycle d+4 and the
rays accepted from d+5 on move again one per cycle.

A marker waits with the rays that it follows. An ABORT or SAVE marker waits only for rays
of its own context, so it may move ahead of earlier rays of other contexts. A FLUSH,
however, follows every earlier ray, so it waits for a ray that its quota holds at either
input, and the markers of later commands wait behind it in command order. Software that
shares a block between two clusters sets quotas with this in mind.

Batches
-------

Admitted rays of a context whose CTX_CFG.BYPASS bit is set go to a 32-entry bypass
FIFO and skip the sort. All other admitted rays join the open batch. A batch is a run
of consecutive sorted rays in arrival order, from every context. It closes when one of
these causes holds, listed in priority order for the close counters:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - FILL
     - The batch holds THRESHOLD rays (64 to 1024). If THRESHOLD is written below the
       count of the open batch, the batch closes with its next ray
   * - MARKER
     - A close marker (flush or abort) reaches a batch that is not empty
   * - STANDING
     - The batch holds a ray of a context that is ABORTING or SAVING
   * - PRESSURE
     - FREE_COUNT is at or below WATERMARK, or a ray of a context c waits at an input
       head or the restore head for a slot or quota while the open batch holds a ray of c
       and no ray has joined the open batch for 16 cycles (see below)
   * - TIMEOUT
     - TIMEOUT is not 0, and TIMEOUT cycles have passed while the batch was filling
       the sort memory, counted from its first ray

STANDING, PRESSURE and TIMEOUT act only while the open batch is the one filling the
sort memory and is not empty. The sort memory holds one filling batch, so while the
previous batch is still being read by the first sort pass, the next batch waits and
its timer does not run. Under pressure the open batch closes as soon as it is filling the
sort memory and holds a ray, so one pressure episode closes one batch per turn of the sort
memory. An empty batch is never closed.

Each close increments one close counter by its highest-priority cause.

The wait term of PRESSURE is judged in each cycle t. It holds when a ray of context c waits
in cycle t for a slot or quota, the open batch holds a ray of c, and no ray has joined the
open batch in cycles t-15 to t. A ray joins the open batch in the cycle in which the batch
unit takes it from the key pipeline (``kg_out_valid`` and ``kg_out_ready`` both high), and
bypass rays and markers never join it. So with the last ray joining the open batch in cycle L and
the wait standing, the batch closes on PRESSURE in cycle L+16, and ``ev_close`` pulses in
cycle L+17. A batch that keeps growing closes on FILL or TIMEOUT instead, so a context
held at its maximum on one input does not close every batch of the other input. Closing a
batch is only needed for c to get a slot when the batch has stopped growing, and then the
rule closes it. A wait for an empty free list is covered by the watermark, because a
FREE_COUNT of 0 is at or below every legal WATERMARK. With one input, a wait stalls the
input, so the open batch closes 16 cycles after its last ray.

While bank 0 of the sort memory still holds a closed batch that pass 1 has not read,
the open batch cannot enter it. Its rays then wait in the short queues in front of the
sort memory, and once those are full the ray input stalls, even with free slots. With
threshold 1024 and the output stalled early in pass 2, the store therefore runs short
only while the next batch fills bank 0, and store pressure closes that batch.

A closed batch is sorted by key, and rays with equal keys keep their arrival order.
The sort takes two passes through one merge tree: pass 1 turns runs of 16 into runs of
128, and pass 2 merges those into the batch and streams it to dispatch. Batches leave
in the order they closed.

Packets
-------

Dispatch takes the sorted stream and the bypass FIFO and forms packets. A packet is a
run of consecutive output rays from one source, ended by TLAST.

A sorted packet ends before the next ray when that ray has another context, another
octant, or a different Morton prefix, when the packet holds 16 rays, when the batch
ends, or when the next ray of the sorted stream is not output (dropped or diverted).
The Morton prefix is the top PREFIX bits of the 30 key bits below the octant (the
Morton code in origin mode), compared with the packet's first ray. PREFIX 0 turns the
prefix rule off. In direction mode a PREFIX of 2 + 2b keeps a packet inside one face and
direction bin.

A bypass packet ends before the next ray on a context or octant change, at 16 rays,
when the bypass FIFO is empty at the moment the next ray is needed, or when the next
ray is not output.

A packet, once started, always finishes before the other source gets the output.
Dispatch passes rays on one at a time, to the packet output, to the save writer or to a
drop. A sorted batch streams from the time dispatch takes its first ray until it passes on
the batch's last ray, whatever the fate of either. Between sorted batches, bypass packets
go whenever the bypass FIFO holds a ray. While a batch streams, a bypass packet may start
only at a sorted packet boundary, and only once dispatch has passed on at least 48 sorted
rays since the previous bypass packet ended. Output, diverted and dropped sorted rays all
count, and the count carries over from one batch to the next. A dropped or diverted bypass
ray counts as a bypass packet of its own. Bypass therefore gets at most a quarter of the
rays that dispatch passes on while a batch streams.

Note that a bypass ray can wait inside dispatch after it leaves the bypass FIFO while
sorted rays pass it, up to the end of the batch. Its take cycle therefore does not place it
among the sorted rays, and the order of the slot frees does.

The fate of a ray is decided by its context's state when dispatch takes it: ACTIVE
rays are output, SAVING rays are diverted to the save writer, and DISABLED or ABORTING
rays are dropped. Dispatch takes a sorted ray in the cycle of its handshake on the
sorted stream (``sorted_valid`` and ``sorted_ready`` both high) and a bypass ray in the
cycle it leaves the bypass FIFO, and the fate comes from the state that STATUS shows in
that cycle. A state that changes at the end of cycle n therefore decides the rays taken
from cycle n+1 on. Dispatch frees a ray's slot once its payload has been read, and a
dropped ray's slot without a read, in the order it passes the rays on, which within each
source is the order they were taken. It never waits on the input side. Every drop counts
in CNT_RAYS_DROPPED.

``o_pkt_tdest`` is CTX_CFG.PORT of the ray's context in the cycle of its fate decision.
Every beat keeps the TDEST of its own decision, so a PORT write after the decision does not
change it, and TDEST is constant over a packet because a packet never spans two contexts.
One traversal unit can ignore TDEST. A pair with two traversal units routes on it.

Example with PREFIX 0: sorted rays with (context, octant) of (0,1) × 20, then (0,2) × 3
give packets of 16, 4 and 3 rays. With PREFIX 3, rays whose Morton codes are 0x0000_0000,
0x0100_0000 and 0x0800_0000 give two packets, because the top three bits of the third
code (001) differ from those of the first (000).

Save and restore
----------------

Save and restore move a context's rays between the block and memory through the
128-bit AXI4 master, so that software can preempt a context and resume it later,
possibly under another context number. One save and one restore can run at the same
time, each in its own engine.

Records
~~~~~~~

A saved ray is a 48-byte record of three 16-byte beats, at SAVE_ADDR + 48 × n for
record n of a save.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Beat
     - Contents
   * - 0
     - TDATA [127:0]
   * - 1
     - TDATA [255:128]
   * - 2
     - Bits [25:0] hold the ray's TUSER as it was received (for a restored ray, with the
       restore's target context), bits [127:26] are 0

On restore, bits [127:26] of beat 2 are ignored and the context field of the TUSER is
replaced by the restore's target context. The records of the FP16 build are described
under `Save and restore in the FP16 build`_.

Bursts
~~~~~~

Both engines use INCR bursts of 16-byte beats (AxSIZE 4, AxBURST INCR) with AxID 0,
AxCACHE ``4'b0011`` and AxPROT 0. A burst has at most 16 beats and never crosses a
4 KB boundary. Each engine keeps at most four bursts outstanding, where a write burst
is outstanding from its AW handshake to its B response and a read burst from its AR
handshake to its last R beat. Responses come back in order because all use one ID.
WSTRB is all ones. OKAY and EXOKAY responses are successes, SLVERR and DECERR are
errors. BID, RID and RLAST are not checked, and the last R beat of a burst is the one
numbered ARLEN + 1. BREADY and RREADY are high in every cycle from the third cycle after
reset.

A write response is due from the cycle after both the AW handshake and the handshake of
the last W beat (WLAST) of a burst without a response have taken place, in either order,
until that burst's B handshake. A read burst is due from the cycle after its AR
handshake until its last beat. A B handshake in a cycle in which no write response is
due is stray, and so is an R beat in a cycle in which no read burst is due. AXI4 lets a
slave answer only after the address and the last data beat, so a B in the cycle of the
later of these two handshakes, or before it, never counts for that burst, and an R beat
in the cycle of its burst's AR handshake never counts for that burst. A stray response
is taken and ignored, whatever its BRESP or RRESP: no burst completes, no record or beat
is counted and the engine's state does not change. It sets IRQ_STATUS.STRAY_B or
STRAY_R, which a register read decoded two cycles after the stray handshake, or later,
finds set.

The save writer issues an AW only when every W beat of the burst is in its buffer, so
WVALID never drops inside a burst. The first W beat of a burst is offered no earlier
than its AW. Bursts are cut at 16 beats and at 4 KB boundaries, and a burst shorter
than that is written only when the context has drained (see below), so the final
burst of a save is as short as it needs to be. A short burst need not be the last one:
rays of the context that arrive before the save completes, while a response is still
due, go into further bursts that continue from the end of the short one. With AWREADY and WREADY high the
writer takes one W beat per cycle, so dispatch can divert one ray every three cycles.

The restore reader issues an AR only when its buffer has room for every beat of the burst,
counting the beats of the bursts still outstanding, so RREADY never waits on the ray
input, a free slot or the write channel. The buffer holds at least 12 beats. When memory
answers at full rate the reader offers one record every three cycles to the input.

Save
~~~~

SAVE of an ACTIVE context moves it to SAVING and sends a close marker. From then on
dispatch diverts the context's rays to the save writer instead of the output, and rays
of the context that still arrive at the input are admitted and saved too. Software
should stop the shaders sending the context's rays before it saves it. SAVE clears
SAVE_RECORDS, which then counts the records whose bursts have been acknowledged with
OKAY.

The context's rays have drained when its close marker has passed the input into the
key pipeline, it holds no slot (CTX_OCC is 0), no ray of it takes a slot at the input
in that cycle, and dispatch holds none of its rays. A ray admitted in the cycle in which
CTX_OCC still reads 0 therefore keeps the save running and is saved. The
marker passes only after every ray accepted before it has been admitted or discarded,
so a ray of the context that waits at the input for a slot when SAVE arrives is saved
too. The writer's final short burst waits only for the rays. The save completes in the
first cycle in which the context's rays have drained, it holds no hit (see `Contexts
and the hit path`_), the save writer holds no data and every burst it issued has had its
response. The context then returns to DISABLED and SAVE_DONE is set for it.
SAVE_RECORDS gives the number of records written and stays stable until the next save
starts.

A write error response ends the save early. The context turns to ABORTING in the
cycle after the response, the writer issues no new burst, still sends the W beats of
every burst already issued and discards the rest of its data and every ray diverted
to it later. Dispatch drops the context's remaining rays and frees their slots, and
counts them in CNT_RAYS_DROPPED. Rays that were already diverted to the writer and are
discarded there are neither counted nor flagged. With the error response's B handshake
in cycle n, the context's rays that dispatch takes in cycle n or earlier are diverted,
and those it takes from cycle n+1 on are dropped (see `Packets`_). Rays of the context
that are at the input head without a slot in cycle n+1 or later are discarded there and
counted too. Once
the context's rays have drained, it holds no hit and every issued burst has had its
response, the context returns to DISABLED and SAVE_ERROR is set. ABORT_DONE is not set
for it. SAVE_RECORDS then holds the number of records acknowledged with OKAY before the
first error.

Dispatch during a save
~~~~~~~~~~~~~~~~~~~~~~

A record takes three W beats on the 128-bit write channel, so even with AWREADY and
WREADY always high the save writer takes one diverted ray every three cycles, where the
packet output takes one ray per cycle. Dispatch takes the sorted stream in order, so a
batch holding D rays of a saving context needs about 3D cycles for them instead of D,
and the next batch's dispatch is delayed by about 2D cycles. This holds in both builds.

The dispatch bound of `Performance`_ (every ray within 3,500 cycles of its batch's close)
therefore applies only to batches whose dispatch no save delays in this way. For
example, a SAVE that closes a batch holding 1,000 rays of the saving context delays the
next batch by about 2,000 cycles. A full batch of another context that closes behind it
then has rays dispatched more than 3,500 cycles after its close, with neither the packet
output nor the write channel backpressured.

Restore
~~~~~~~

RESTORE into an ACTIVE context reads RESTORE_COUNT records from RESTORE_ADDR in order
and feeds them to the input's restore head, which takes its turn with the two ray inputs
and the markers (see `Heads and arbitration`_). A record is offered to the restore head
once its three beats have arrived, with its context field replaced by the target context.
RESTORE clears RESTORE_RECORDS, which then counts the records taken by the restore head. Because the target cannot be
disabled or saved while the restore runs, every record taken is admitted, unless an
ABORT of the target stops the restore, when a record taken shortly before the abort can
still be discarded at the input like any other ray of an aborting context. The restore
completes when every record has been taken, and then sets RESTORE_DONE. A RESTORE with
RESTORE_COUNT 0 completes in the cycle after the command.

RESTORE_DONE means that the restore head has taken every record, not that every record
has a slot. The last record can still wait in the restore head for a slot, and like
stream rays it is admitted or discarded by the target's state in the cycles it waits
there, from the cycle after it was taken.
So a DISABLE or ABORT issued right after RESTORE_DONE discards them with the context's
other rays, and a SAVE saves them.

An error response on any beat of a record discards that record and every later one of
the restore. The reader issues no new burst, keeps RREADY high until the last beat of
every outstanding burst has arrived, and discards those beats. Records that arrived
whole before the error are still offered to the input. Once nothing is outstanding and
those records have been taken, RESTORE_ERROR is set, and RESTORE_RECORDS gives the
number admitted, so software can resume the restore from that record.

ABORT of the restore's target stops the restore. The reader issues no new burst,
discards the records in its buffer and drains and discards the beats still due. Here
the cycle of the ABORT is the cycle in which the context unit decides it, d+1 for a CMD
write decoded in cycle d. A record on offer can still be taken into the restore head in
the cycle of the ABORT. It is judged from the next cycle, when its context is ABORTING,
so it is discarded, and the abort marker follows it. From the next cycle no record of
the stopped restore is offered. An ABORT in the cycle in which the restore head takes the
last record also stops the restore, because the command sees the restore
still running. An ABORT decoded in that cycle is decided one cycle later, after the
restore has completed, so the restore sets RESTORE_DONE and the ABORT acts as an
ordinary one. The
context completes its abort (and sets ABORT_DONE) only once the reader is idle again.
A stopped restore sets neither RESTORE_DONE nor RESTORE_ERROR, and RESTORE_RECORDS
gives the records taken up to and including the cycle of the ABORT.

Commands and the engines
~~~~~~~~~~~~~~~~~~~~~~~~

The save engine is busy from an accepted SAVE until SAVE_DONE or SAVE_ERROR is set in
IRQ_STATUS, and the restore engine from an accepted RESTORE until RESTORE_DONE or
RESTORE_ERROR is set, or a stopped restore has drained. STATUS shows both, and an engine
never reads as free before the bit that ends its operation can be read. These commands are refused with CMD_ERROR:

* SAVE while the save engine is busy, or of a context that is not ACTIVE, or of the
  restore's target while a restore runs,
* RESTORE while the restore engine is busy, or into a context that is not ACTIVE,
* DISABLE of the restore's target while a restore runs.

SAVE_ADDR, RESTORE_ADDR and RESTORE_COUNT are read when the command is accepted, so
software may rewrite them while the engine runs. A save area that does not fit below
4 GB wraps at the top of the address space, which software must avoid.

Reset
~~~~~

A reset in the middle of a save or restore abandons it. The block forgets every
outstanding burst and drives every AXI4 valid and ready low, so the memory system
must be reset together with the block. Records already written stay in memory, and
SAVE_RECORDS and RESTORE_RECORDS read 0.

Hit return path
---------------

The traversal unit returns one hit result per ray, and the shaders run the hit or miss
shader that the result names. The hit path regroups these results so that a packet of
up to 16 hits shares a context and a shader ID, which keeps a shader warp on one
program. It is a second path through the block with its own ports, storage and close
rules. It shares only the clock, the reset, the APB registers and the context states
with the ray path, and neither path ever waits on the other.

Hit format
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bits
     - Field
   * - TDATA [127:0]
     - Hit attributes in the traversal unit's format, never read by the block
   * - TUSER [15:0]
     - Ray ID
   * - TUSER [17:16]
     - Context
   * - TUSER [33:18]
     - Shader ID
   * - TUSER [41:34]
     - Flags, never read by the block

Every hit leaves with its TDATA and TUSER exactly as received.

The hit key is ``{context, shader ID}``, 18 bits, with the context in the upper two
bits. A hit batch is output in hit key order, and hits with equal keys keep their
arrival order.

Batches and bins
~~~~~~~~~~~~~~~~

Hits gather in an open hit batch. The batch holds at most 32 distinct hit keys, one
bin each, and its hits take entries of a 256-entry hit store. Every one of the 32 bins
keeps one store entry reserved for its next hit, so at most 224 hits are in the store at
once.
When the open batch is handed over, the drain outputs it bin by bin in key order while
a new open batch gathers.

A hit is admitted or dropped by its context's state in the cycle of its handshake at the
hit input. Hits of an ACTIVE or SAVING context are admitted and join the open batch.
Hits of a DISABLED or ABORTING context are accepted, counted in CNT_HITS_DROPPED and
discarded, so a late result never blocks the traversal unit. An admitted hit that needs
a bin when all 32 are taken, or an entry when none is free, waits inside the block and
TREADY is low until it can join. A hit that waits for an entry is not a cause of its
own. The drain is idle only once it has freed every entry it was given, so when no entry
is free at a hand-over the batch holds 224 hits and FILL holds, since HIT_THRESHOLD is at
most 224.

The open batch is handed over when the drain is idle, the batch is not empty and one of
these causes holds. A hand-over increments one counter, chosen by the first cause in
this order that holds:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cause
     - Condition
   * - FILL
     - The batch holds at least HIT_THRESHOLD hits (16 to 224)
   * - FLUSH
     - A hit-flush command is pending and every hit that it covers has joined the open
       batch
   * - STANDING
     - The batch holds a hit of a context that is ABORTING or SAVING
   * - BINS
     - An admitted hit waits for a bin because all 32 bins are taken
   * - TIMEOUT
     - HIT_TIMEOUT is not 0 and at least HIT_TIMEOUT cycles have passed since the
       handshake of the batch's first hit

The batch keeps taking hits while it waits for the drain, so a batch can be handed over
with more than HIT_THRESHOLD hits. The timeout runs from the first hit whether or not
the drain is busy.

The hit-flush command (CMD opcode 7, context field ignored) covers every hit admitted
before it. The open batch counts as not empty from the cycle a hit is admitted, so a
flush that arrives while the last hit is still on its way into the batch stays pending
until that hit has joined and the batch has been handed over. A flush stays pending
until every hit admitted before it has been handed over, and a flush that finds no
admitted hit that has not been handed over is consumed at once with no hand-over. So
with HIT_TIMEOUT 0, a flush written in any cycle after the last hit's handshake sends
every hit out.

Hit packets
~~~~~~~~~~~

The drain outputs the bins of a handed-over batch in hit key order, and each bin's hits
in arrival order. A hit packet is a run of consecutive output hits with one hit key,
ended by TLAST. A packet ends at 16 hits, at the last hit of its bin, or before a hit
of its bin that is dropped.

A hit whose context is DISABLED or ABORTING when the drain takes it from the store is
dropped and counted in CNT_HITS_DROPPED. A hit of an ACTIVE or SAVING context is
output. The drain holds each output beat until the fate of the next hit is known, so a
drop still ends the packet before it with TLAST and no packet is left open.

The drain takes a hit in the cycle its store read returns, and decides its fate from the
context state of that cycle. ``o_hitpkt_tdest`` is CTX_CFG.PORT of the hit's context in
that cycle, kept with the beat, and constant over a hit packet, so hit packets can be
returned to the cluster whose rays they answer. For a command decoded in cycle d, a hit taken in cycle d+1
or earlier has the fate of the state before the command, and a hit taken from d+2 has
the fate of the new state. The drain holds at most four hits whose fate is decided and
that have not yet left, so at most four hits of a context leave the hit output after
cycle d+1 of a DISABLE or ABORT of that context.

Example: a batch holds, in arrival order, hits with keys (context 1, shader 7) × 18,
(context 0, shader 9) × 2 and (context 1, shader 3) × 1. The output is the two hits of
(0, 9) as one packet, the hit of (1, 3) as a packet of one, then the hits of (1, 7) as
packets of 16 and 2.

With no backpressure on the hit output, every hit of a batch leaves within
(hits in the batch + 32) cycles of the batch's hand-over.

Contexts and the hit path
~~~~~~~~~~~~~~~~~~~~~~~~~

Each context has a held-hit count (HIT_HELD), which goes up by one in the cycle after
an admitted hit's handshake and down by one in the cycle after the hit leaves on the
hit output or is dropped by the drain. It counts the hits that wait inside the block
for an entry and those the drain has taken from the store but not yet sent, so the four
counts can add up to a few more than the 224 hits the store holds. An ABORT or SAVE of
a context completes, as in
`Contexts`_ and `Save`_, only in a cycle where the context's held-hit count is also 0
and no hit of the context is admitted, so a hit taken in the completion's cycle holds
it off by a cycle.
Hits are not part of a saved context. Hits of a saving context are output as usual, so
SAVE_DONE follows the output of the last of them, and hits of an aborting context are
dropped at the drain. A hit of an ABORTING or SAVING context in the open batch is a
hand-over cause (STANDING), so an abort or save always completes with HIT_TIMEOUT 0.
Once an abort or save has completed, no hit admitted before it can leave the block,
so hits of the next work on that context never meet stale results.

DISABLE does not wait for hits. Hits of a disabled context that are still inside are
dropped when the drain takes them, or output if the context has been enabled again by
then.

The hit path has no interrupt cause of its own, and its drops do not set
IRQ_STATUS.RAY_DROPPED.

Hit path reset
~~~~~~~~~~~~~~

Reset clears the hit path with the rest of the block. Every hit inside is lost, every
bin and entry is free again, the held-hit counts read 0, and a pending hit-flush is
forgotten. ``o_hit_tready``, ``o_hitpkt_tvalid`` and ``o_hitpkt_tlast`` follow the
reset rules of `Clock and reset`_.

Registers
---------

Registers are 32 bits wide at 12-bit byte addresses. Every APB access has exactly one
wait state. PREADY is low in the first access cycle and high in the second, so an access
takes three cycles with its setup phase. The slave decodes an access in its first access
cycle, where a write takes effect and a read samples its register, and PRDATA and PSLVERR
come from flip-flops together with PREADY.

A byte lane whose PSTRB bit is 0 keeps its old value, and the legality checks apply to the
merged value. CMD, CTRL and IRQ_STATUS store no written value, so in their writes such a
lane is taken as 0 (a CMD write with PSTRB[0] low has opcode 0 and is refused). PSLVERR is
set, and nothing changes, for an access to an unmapped address, a write to a read-only
register, and a write of an illegal value. Every address that is not a multiple of 4 is
unmapped, for reads and writes alike, even next to a register. Reads of CMD and CTRL
return 0 with no error. Unused bits read 0 and are ignored on writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Address
     - Name
     - Access
     - Fields and reset values
   * - 0x000
     - ID
     - RO
     - [31:16] block code 0x4154 ("AT"), [15:8] major version, [7:0] minor version.
       Release 1.5 reads 0x4154_0105 in both builds
   * - 0x004
     - CTRL
     - WO
     - [0] COUNTER_CLEAR. Writing 1 clears every counter (see `Counters`_)
   * - 0x008
     - THRESHOLD
     - RW
     - [10:0] batch fill threshold, reset 1024, legal 64 to 1024
   * - 0x00C
     - TIMEOUT
     - RW
     - [15:0] batch timeout in cycles, reset 0 (off)
   * - 0x010
     - WATERMARK
     - RW
     - [11:0] pressure watermark in free slots, reset 64, legal 0 to 2048
   * - 0x014
     - PREFIX
     - RW
     - [4:0] Morton prefix length, reset 0 (off), legal 0 to 30
   * - 0x018
     - HIT_THRESHOLD
     - RW
     - [7:0] hit batch fill threshold, reset 128, legal 16 to 224
   * - 0x01C
     - HIT_TIMEOUT
     - RW
     - [15:0] hit batch timeout in cycles, reset 0 (off)
   * - 0x020
     - CMD
     - WO
     - [3:0] opcode: 1 ENABLE, 2 DISABLE, 3 FLUSH, 4 ABORT, 5 SAVE, 6 RESTORE,
       7 HIT_FLUSH, other values illegal. [9:8] context. A legal write issues one command
   * - 0x024
     - SAVE_ADDR
     - RW
     - [31:4] save area address, bits [3:0] read 0, reset 0
   * - 0x028
     - RESTORE_ADDR
     - RW
     - [31:4] restore area address, bits [3:0] read 0, reset 0
   * - 0x02C
     - RESTORE_COUNT
     - RW
     - [15:0] records to restore, reset 0
   * - 0x030
     - SAVE_RECORDS
     - RO
     - [15:0] records of the last save acknowledged with OKAY, reset 0
   * - 0x034
     - RESTORE_RECORDS
     - RO
     - [15:0] records of the last restore taken by the input, reset 0
   * - 0x038
     - CONFIG
     - RO
     - [0] PAYLOAD_FP16, 1 in the FP16 build and 0 in the FP32 build (see
       `FP16 payload option`_). Bits [31:1] read 0. A write is refused with PSLVERR as
       for every read-only register
   * - 0x040
     - STATUS
     - RO
     - [7:0] state of contexts 0 to 3, two bits each, context 0 in [1:0].
       [8] save busy. [9] restore busy. [10] open batch not empty. [11] pass 1 busy.
       [12] pass 2 busy
   * - 0x044
     - IRQ_STATUS
     - RW1C
     - [3:0] ABORT_DONE per context. [7:4] SAVE_DONE per context. [8] RESTORE_DONE.
       [9] SAVE_ERROR. [10] RESTORE_ERROR. [11] CMD_ERROR. [12] RAY_DROPPED, set by
       every ray counted in CNT_RAYS_DROPPED. [13] NAN_RAY, set by every ray counted in
       CNT_NAN_RAYS. [14] STRAY_B, a write response with no write burst due.
       [15] STRAY_R, a read beat with no read burst due (see `Bursts`_). [16] WRONG_PORT,
       set by every ray discarded because it arrived on the input that does not own its
       context (see `Ray inputs`_). Reset 0
   * - 0x048
     - IRQ_ENABLE
     - RW
     - [16:0], reset 0
   * - 0x04C
     - FREE_COUNT
     - RO
     - [11:0] free slots, 2048 after reset
   * - 0x050
     - HIT_STATUS
     - RO
     - [7:0] hits that have joined the open hit batch. [15:8] free hit
       store entries, 224 after reset. [16] drain busy. [17] hit-flush pending
   * - 0x054
     - HIT_HELD
     - RO
     - Held-hit count of each context, eight bits each, context 0 in [7:0]
   * - 0x100 + 0x20 × c
     - CTX_CFG
     - RW
     - [0] BYPASS, reset 0. [1] PORT, the ray input that owns context c, reset 0. [5:4]
       STATE of context c, read only (writes ignored). A write that changes PORT is
       refused with PSLVERR, and changes nothing, unless in its decode cycle context c is
       DISABLED, CTX_OCC of c is 0 and HIT_HELD of c is 0. A write that keeps PORT may
       change BYPASS in any state
   * - 0x104 + 0x20 × c
     - CTX_EXP
     - RW
     - [7:0] exponent e, signed, reset 0. While context c is in treelet mode, a write is
       refused with PSLVERR unless c is DISABLED and CTX_OCC of c is 0
   * - 0x108, 0x10C, 0x110 + 0x20 × c
     - CTX_BASE_X, _Y, _Z
     - RW
     - [23:0] base cell, signed, reset 0. Refused in treelet mode as CTX_EXP is
   * - 0x114 + 0x20 × c
     - CTX_QUOTA
     - RW
     - [11:0] MIN, reset 0. [27:16] MAX, reset 2048. See `Quotas`_ for refused values
   * - 0x118 + 0x20 × c
     - CTX_OCC
     - RO
     - [11:0] slots held by context c
   * - 0x11C + 0x20 × c
     - CTX_KEY
     - RW
     - [1:0] MODE, 0 origin keys, 1 direction keys, 2 treelet keys, reset 0. [6:4]
       DIR_BITS b, reset 3, legal 1 to 5. A write is refused with PSLVERR, and changes
       nothing, when MODE is 3, when DIR_BITS is outside 1 to 5, when context c is not
       DISABLED, or when CTX_OCC of c is not 0 (see `Direction keys`_ and
       `Treelet keys`_)
   * - 0x200
     - CNT_RAYS_IN
     - RO
     - Rays admitted, from both inputs and from restore
   * - 0x204
     - CNT_RAYS_OUT
     - RO
     - Beats transferred on the packet output
   * - 0x208
     - CNT_PACKETS
     - RO
     - Beats with TLAST transferred
   * - 0x20C
     - CNT_FULL_PACKETS
     - RO
     - TLAST beats that end a 16-ray packet
   * - 0x210
     - CNT_RAYS_DROPPED
     - RO
     - Rays discarded at the input plus rays dropped at dispatch
   * - 0x214
     - CNT_NAN_RAYS
     - RO
     - Admitted rays with a NaN
   * - 0x218
     - CNT_CLOSE_FILL
     - RO
     - Batch closes by FILL
   * - 0x21C
     - CNT_CLOSE_MARKER
     - RO
     - Batch closes by MARKER
   * - 0x220
     - CNT_CLOSE_TIMEOUT
     - RO
     - Batch closes by TIMEOUT
   * - 0x224
     - CNT_CLOSE_PRESSURE
     - RO
     - Batch closes by PRESSURE
   * - 0x228
     - CNT_CLOSE_STANDING
     - RO
     - Batch closes by STANDING
   * - 0x22C
     - CNT_IN_STALL
     - RO
     - Cycles with ``i_ray_tvalid`` high and ``o_ray_tready`` low (input 0)
   * - 0x230
     - CNT_OUT_STALL
     - RO
     - Cycles with packet TVALID high and TREADY low
   * - 0x234
     - CNT_RAYS_SAVED
     - RO
     - Save records whose last beat has been transferred on the write channel
   * - 0x238
     - CNT_RAYS_RESTORED
     - RO
     - Restored rays admitted
   * - 0x240
     - CNT_HITS_IN
     - RO
     - Hits admitted
   * - 0x244
     - CNT_HITS_OUT
     - RO
     - Beats transferred on the hit packet output
   * - 0x248
     - CNT_HIT_PACKETS
     - RO
     - Hit packet beats with TLAST transferred
   * - 0x24C
     - CNT_HITS_DROPPED
     - RO
     - Hits dropped at the hit input plus hits dropped by the drain
   * - 0x250 to 0x264
     - CNT_HIT_CLOSE_FILL, _FLUSH, _STANDING, _BINS, (reserved), _TIMEOUT
     - RO
     - Hit batches handed over, by cause (see `Batches and bins`_), in this address
       order. 0x260 is a reserved counter word: a read returns 0 with no error, and a
       write is refused as for every counter
   * - 0x268
     - CNT_HIT_OUT_STALL
     - RO
     - Cycles with hit packet TVALID high and TREADY low
   * - 0x26C
     - CNT_RAYS_IN1
     - RO
     - Rays admitted from input 1
   * - 0x270
     - CNT_IN1_STALL
     - RO
     - Cycles with ``i_ray1_tvalid`` high and ``o_ray1_tready`` low (input 1)
   * - 0x300 + 8 × i
     - TREE_LO[i]
     - RW
     - Treelet table entry i, 0 to 15. [9:0] low x cell, [19:10] low y cell, [29:20]
       low z cell, each reset 1023. [31:30] OWNER, the context of the entry, reset 0.
       See `Treelet writes`_ for refused writes
   * - 0x304 + 8 × i
     - TREE_HI[i]
     - RW
     - [9:0] high x cell, [19:10] high y cell, [29:20] high z cell, each reset 0.
       [31] ENABLE, reset 0. [30] reads 0. See `Treelet writes`_

IRQ_STATUS bits are set by hardware events and cleared by writing 1. A command's effect
on STATUS and CMD_ERROR can be read in the access right after the CMD write. ABORT_DONE
is set one cycle after STATUS shows the context DISABLED. A flush marker is counted
against no context. ``o_irq`` is registered: it is high in the cycle after
(IRQ_STATUS & IRQ_ENABLE) becomes non-zero and low in the cycle after it becomes 0.

The C header ``sw/ath_rsu_regs.h`` gives the same map.

Treelet writes
~~~~~~~~~~~~~~

A context is locked for the treelet table when CTX_KEY.MODE of the context is 2 and the
context is not DISABLED or CTX_OCC of the context is not 0. Let ENABLE and OWNER be the
entry's fields before a write of TREE_LO[i] or TREE_HI[i], and ENABLE' and OWNER' the
fields after it, with the written register merged under PSTRB and the other register of
the entry unchanged. The write is refused with PSLVERR, and changes nothing, when ENABLE
is set and OWNER is locked, or when ENABLE' is set and OWNER' is locked. The modes,
states and occupancies are those of the write's decode cycle.

A context outside treelet mode never reads the table, and its MODE changes only while it
is disabled and empty, so a ray inside the block never sees an entry it can match
change. Disabled entries and entries owned by contexts in other modes can be handed over
while every context runs. For example, with context 0 running in origin mode and
context 1 running in treelet mode:

.. list-table::
   :header-rows: 1

   * - Entry before the write
     - Write
     - Result
   * - Enabled, owner 0
     - TREE_LO with OWNER 1 (ENABLE stays set)
     - Refused, because OWNER' = 1 is locked
   * - Disabled, owner 0
     - TREE_LO with OWNER 1, then TREE_HI with ENABLE set
     - The first is accepted. The second is refused, because ENABLE' is set and OWNER' = 1
       is locked
   * - Enabled, owner 0
     - TREE_HI with new high cells and ENABLE set
     - Accepted, because context 0 is not in treelet mode
   * - Disabled, owner 1
     - TREE_LO with OWNER 0, then TREE_HI with ENABLE set
     - Both accepted
   * - Enabled, owner 1
     - TREE_HI with ENABLE clear
     - Refused, because ENABLE is set and OWNER = 1 is locked

To give a running treelet-mode context new boxes, software disables it, waits until
CTX_OCC reads 0 and then writes its entries, CTX_EXP and CTX_BASE together.

Counters
~~~~~~~~

Counters are 32 bits and wrap. Every event belongs to the cycle in which it happens at
a port or in a unit, as listed below, and a cycle with two drops adds 2. A
COUNTER_CLEAR decoded in cycle d sets every counter to 0, and from then on the counters
count exactly the events of cycles d+1 and later. Events of cycle d and earlier are
never counted after the clear. A read decoded in cycle r returns the events of the
cycles before r. For example, with one packet beat transferred in every cycle,
CNT_RAYS_OUT read in an access decoded in cycle d+10 holds 9.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counters
     - Cycle of the event
   * - CNT_RAYS_IN, CNT_RAYS_IN1, CNT_NAN_RAYS, CNT_RAYS_RESTORED
     - The ray takes a slot as it moves from its input head or the restore head
   * - CNT_RAYS_OUT, CNT_PACKETS, CNT_FULL_PACKETS
     - The beat's handshake on the packet output
   * - CNT_RAYS_DROPPED
     - The ray is discarded as it moves from its head, or dispatch frees the slot
       of a dropped ray
   * - CNT_CLOSE_*
     - The ``ev_close`` pulse of the close
   * - CNT_IN_STALL, CNT_IN1_STALL, CNT_OUT_STALL, CNT_HIT_OUT_STALL
     - The stalled cycle at the port
   * - CNT_RAYS_SAVED
     - The handshake of the record's last W beat
   * - CNT_HITS_IN
     - The hit's handshake on the hit input
   * - CNT_HITS_OUT, CNT_HIT_PACKETS
     - The beat's handshake on the hit packet output
   * - CNT_HITS_DROPPED
     - The hit's handshake on the hit input, or the drain drops the hit
   * - CNT_HIT_CLOSE_*
     - The ``ev_hit_close`` pulse of the hand-over

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

A write decoded in cycle d stores its value at the end of that cycle. The table gives the
first decisions that use it. A ray that has already used a value keeps it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Takes effect
   * - CTX_EXP, CTX_BASE_X, _Y, _Z
     - For rays that enter the key pipeline in cycle d+1 or later. This includes every
       ray accepted at the input in cycle d-1 or later. A ray accepted earlier that
       waited at the input head for a slot can still get the new value
   * - CTX_KEY
     - For rays that enter the key pipeline in cycle d+1 or later. A write is accepted
       only while the context is disabled and holds no slot, so no ray of the context
       is inside the block when it takes effect
   * - CTX_CFG.BYPASS
     - For rays that leave the key pipeline for the batch unit in cycle d+1 or later,
       which includes every ray accepted at either input after cycle d
   * - CTX_CFG.PORT
     - For the decisions at the input heads and the fate decisions of dispatch and the hit
       drain from cycle d+1. A write is accepted only while the context is disabled and
       holds no slot and no hit
   * - CTX_QUOTA
     - For slot grants from cycle d+2. A ray that gets its slot in cycle d+1 is judged
       by the old quota. If the write changes MIN, a ray gets a slot in cycle d+2 only if
       its context holds fewer slots than its new minimum (and than its maximum), and
       the full rule of `Quotas`_ applies from cycle d+3
   * - THRESHOLD
     - For every ray that joins the open batch in cycle d+1 or later, so a value below
       the open batch's count closes the batch with its next ray
   * - TIMEOUT
     - For the timeout check of cycle d+1 and later. The count from the batch's first
       ray is not restarted, so a value no larger than the cycles counted so far closes
       a batch that is filling the sort memory in cycle d+1, and 0 stops the timeout at
       once
   * - WATERMARK
     - For the pressure check of cycle d+1 and later
   * - PREFIX
     - For every packet decision in front of a ray that dispatch takes from the sorted
       stream after cycle d. A decision between two rays taken earlier can use either
       value, depending on the output backpressure
   * - HIT_THRESHOLD, HIT_TIMEOUT
     - For the hand-over decision of cycle d+1 and later. The timeout's count from the
       batch's first hit is not restarted
   * - CTX_EXP, CTX_BASE_X, _Y, _Z in treelet mode
     - Accepted only while the context is disabled and holds no slot, so they take effect
       before the context's next ray, as CTX_KEY does
   * - TREE_LO, TREE_HI
     - For rays that enter the key pipeline in cycle d+1 or later. The write rules of
       `Treelet writes`_ allow a write only where no ray inside the block can match the
       entry before or after it

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in one cycle or on one resource
     - Outcome
   * - A hardware event sets an IRQ_STATUS bit while software writes 1 to clear it
     - The bit stays set
   * - A counter event in the decode cycle of a CTRL.COUNTER_CLEAR write
     - The counter is cleared and the event is lost. Events of the next cycle count
   * - A ray dropped at the input and one dropped at dispatch
     - CNT_RAYS_DROPPED increases by 2
   * - A command while the context's state changes in the same cycle (for example
       ENABLE while an abort completes)
     - The command is decided on the state before the change, so that ENABLE is
       refused
   * - A slot is freed and a slot is allocated in the same cycle
     - Both take effect. The order in which freed slots are reused is free
   * - Dispatch reads a slot whose payload write is still waiting in the store, or
       whose write is accepted in the same cycle as the read
     - The read returns the new payload
   * - Rays at both input heads, a restored record and a marker can move in one cycle
     - One moves, taken round robin (see `Heads and arbitration`_)
   * - Both inputs offer a ray in one cycle
     - Both are accepted if their buffers have room. Each input's TREADY depends only on
       its own buffer
   * - A ray at one input waits for quota while the other input sends
     - The other input's rays go past it. A FLUSH marker taken after the wait began waits
       for the ray
   * - A CTX_CFG write changes PORT while rays of the context are in an input buffer
     - Only possible while the context is DISABLED, so those rays are discarded either way
   * - A configuration write while rays of the context are inside
     - Later decisions use the new value, as in `Configuration changes`_
   * - THRESHOLD written below the open batch's count
     - The batch closes with its next ray
   * - A close marker and the THRESHOLD-th ray close the same batch
     - The ray closes it by FILL. The marker then finds the batch empty and is dropped
   * - Several close causes in one cycle
     - One close, counted under the highest-priority cause
   * - A hit admitted and a hit leaving or dropped, of one context, in one cycle
     - Both count, so HIT_HELD is unchanged
   * - HIT_FLUSH while an admitted hit is still on its way into the open batch
     - The flush waits for the hit and hands the batch over with it
   * - Several hand-over causes in one cycle
     - One hand-over, counted under the first cause in the order of `Batches and bins`_
   * - HIT_THRESHOLD written below the open hit batch's count
     - The batch is handed over once the drain is idle

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
   * - At least 0.45 rays per cycle
     - 16,384 rays from random contexts at full input rate, threshold 1024, no
       output backpressure. The ceiling is 0.5, because one tree runs both passes. This
       holds with input 1 idle and with both inputs at full rate with the contexts split
       between them
   * - At least 45% of the admissions for each input
     - Both inputs at full rate as above
   * - Every ray dispatched within 3,500 cycles of its batch closing
     - No backpressure on the packet output or the save writer, and no save delaying
       the batch's dispatch (see `Dispatch during a save`_)
   * - At most 360 bits of SRAM and flip-flops per slot
     - Counted from ``make synth`` and the macro configuration
   * - At least 0.9 hits per cycle
     - 16,384 hits from random contexts with eight shader IDs per context, full input
       rate, HIT_THRESHOLD 96, no hit output backpressure
   * - Every hit of a batch out within (hits in the batch + 32) cycles of its hand-over
     - No hit output backpressure
   * - Hit path storage at most 56,000 bits
     - Counted from ``make synth`` and the macro configuration

Testbench observation points
----------------------------

A few internal nets of ``ath_rsu`` are part of this specification, so that the
testbench can check invariants that the ports cannot show. They keep their names.

.. list-table::
   :header-rows: 1

   * - Net
     - Meaning
   * - ``free_count`` (12 bits)
     - Free slots, as in FREE_COUNT
   * - ``occupancy[c]`` (12 bits)
     - Slots held by context c, as in CTX_OCC
   * - ``ev_close``, ``ev_close_cause``
     - One-cycle pulse per batch close with its cause
       (``ath_pkg::close_cause_e``), in the cycle after the close is decided. For a
       close caused by a register write decoded in cycle d (TIMEOUT or WATERMARK), the
       close is decided in d+1 and the pulse is in d+2. A batch's dispatch bound counts
       from here
   * - ``hit_free_entries``, ``hit_open_count``, ``hit_drain_entries`` (8 bits each)
     - Free hit store entries, hits in the open batch (as in HIT_STATUS) and hits handed
       to the drain whose entries are not yet freed. The three and the 32 reserved
       entries add up to 256 in every cycle outside reset
   * - ``hits_held[c]`` (8 bits)
     - Held-hit count of context c, as in HIT_HELD
   * - ``ev_hit_close``, ``ev_hit_close_cause``
     - One-cycle pulse per hit batch hand-over with its cause
       (``ath_pkg::hit_close_e``). The hit latency bound counts from here. In that
       cycle ``hit_open_count`` is the number of hits handed over, which are the oldest
       admitted hits not yet handed over
   * - ``sorted_valid``, ``sorted_ready``, ``sorted_data``
     - The sorted stream into dispatch. ``sorted_data.batch_last`` marks the last
       ray of each batch and ``sorted_data.pair.slot`` its slot
   * - ``ctx_state[c]`` (``ath_pkg::ctx_state_e``)
     - State of context c in this cycle, as STATUS shows it in the same cycle
   * - ``ev_ray_in``, ``ev_restored``, ``ev_drop_in``
     - One-cycle pulses of the move of a ray from an input head or the restore head, in the
       cycle the counter table gives. ``ev_ray_in`` is high when a ray takes a slot, with
       ``ev_restored`` also high for a restored record, and ``ev_drop_in`` when a ray is
       discarded. At most one of ``ev_ray_in`` and ``ev_drop_in`` is high in a cycle
   * - ``in_move`` (4 bits, one-hot or zero)
     - The head that moves in this cycle, by ``ath_pkg::ingest_head_e``: bit 0 input 0,
       bit 1 input 1, bit 2 the restore head and bit 3 the marker head. A ray's bit is high
       in the cycle of its ``ev_ray_in`` or ``ev_drop_in`` pulse, and the marker's bit in
       the cycle the marker leaves its head for the output stage, one cycle before it can
       be handed to the key pipeline
   * - ``kg_in_valid``, ``kg_in_ready``, ``kg_in_data`` (``ath_pkg::kg_in_t``)
     - Hand-over of an admitted ray or a close marker to the key pipeline, in the cycle
       both valid and ready are high. Rays pass in the order of their decisions at the input
       head, with their slot. This is the cycle in which a ray enters the key pipeline
   * - ``kg_out_valid``, ``kg_out_ready``, ``kg_out_data`` (``ath_pkg::kg_out_t``)
     - A ray or close marker leaving the key pipeline for the batch unit, in the cycle both
       valid and ready are high, in the order they entered, with the ray's key and slot
   * - ``byp_valid``, ``byp_ready``, ``byp_data`` (``ath_pkg::byp_elem_t``)
     - The bypass FIFO into dispatch. Dispatch takes a bypass ray in the cycle both valid
       and ready are high
   * - ``free_valid``, ``free_slot``
     - Dispatch frees slot ``free_slot`` in a cycle with ``free_valid`` high. For a dropped
       ray this is the cycle in which it counts in CNT_RAYS_DROPPED
   * - ``hit_rd_valid``, ``hit_rd_data`` (``ath_pkg::hit_rec_t``)
     - The drain reads a hit from the hit store in a cycle with ``hit_rd_valid`` high. The
       read returns in the next cycle with the hit in ``hit_rd_data``, and that is the
       cycle in which the drain takes the hit and decides its fate. The drain reads every
       hit of a handed-over batch once, in output order, dropped hits included

Free plus occupied slots equal 2,048 in every cycle outside reset.
