Hit drain and hit store
=======================

``ath_hit_drain`` takes a closed hit batch from the gather and sends its hits out on the
hit packet output. It walks the bins in key order and each bin's list from its head,
reads one store entry per cycle, decides each hit's fate and TDEST when its record comes
back, frees the entry and forms packets of up to 16 hits. Without backpressure the drain
keeps one read per cycle across bin ends and packet ends, so only a batch switch costs
cycles.

Batch walk
----------

At the hand-over we copy the count and head of every bin into a bin table of 32 rows.
The keys are not kept, because a bin's end is known from its count and the fate of a
hit comes from the context in its own record. Row 0 is always the bin being read.
Each read decrements its count, and the read of a bin's last hit shifts the whole
table down by one row, so the next bin's head is already waiting in a register. The
table has no search and no indexed read. ``bins_left_r`` counts the bins still to
start and the walk stops when it reaches 0.

The first read of a bin takes its address from ``head_r[0]``. Every later read takes
``i_rd_link``, the link the store returned with the entry read just before. This link
mux is the only logic between the store's read data and its read address, and its
select is a flip-flop. A synthesis check of this loop is given under `Timing and size`_.

The gather writes each list in arrival order and the last link of a list points at the
bin slot's reserved entry. The drain never follows that link, since the count ends the
list first.

Fates and TLAST
---------------

A read's record is on ``i_rd_data`` in the next cycle, and that is the cycle in which
the drain takes the hit. ACTIVE and SAVING hits are output, DISABLED and ABORTING hits
are dropped. We decode a drop bit per context from ``i_ctx_state`` first, so the record's
context field only selects one of four bits. A drop is reported on ``o_ev_drop`` and
``o_drop_ctx`` in the same cycle. Either way the entry goes back to the gather on
``o_free_valid`` in that cycle too, because the record is either in the hold register
or discarded by the end of it.

In the same cycle an output hit takes its TDEST, bit ``ctx`` of ``i_ctx_port``
(CTX_CFG.PORT), into the hold register beside the record. From there it goes into the
beat and out on ``o_pkt_dest``, so a PORT change after the fate decision does not move
a hit that is already decided. The hits of a packet belong to one context, and the
registers refuse a PORT change while the context has hits held, so a packet has one
TDEST. An assertion checks this and that TDEST holds while the beat waits.

An output hit then waits in a one-entry hold register until its TLAST is known. A hit
ends its packet when it is the last hit of its bin, when it is the 16th hit of the
packet, or when the next hit of its bin is dropped. The first two are known as the
hit enters the hold register, and such a hit leaves in the next cycle. Otherwise the
hit leaves when the next read returns, with TLAST set if that next hit is dropped.
``pkt_count_r`` holds the held hit's place in its packet while the decision is open,
and 0 otherwise.

For example, take a bin of 18 hits in which hit 5 belongs to a context that is
aborted while the batch drains. Hits 1 to 4 leave as a packet of four, hit 5 is
dropped, hits 6 to 18 leave as a packet of 13. With no drop the bin gives packets of
16 and 2.

While the walk waits for an output credit with a hit held open, the hold register
simply keeps it. No packet is cut by backpressure.

Credits and the beat buffer
---------------------------

Read data comes back with no ready, so reads are limited by credits. A read takes one
of four credits, and the credit returns when the hit is dropped or when its beat is
taken on the output. The beat buffer is an ``ath_fifo`` of four entries (record, TLAST
and TDEST) whose head drives ``o_pkt_valid``, ``o_pkt_data``, ``o_pkt_last`` and
``o_pkt_dest``, so the output comes from flip-flops. TDEST is not gated with
``o_pkt_valid``. Since every hit in the hold register or the buffer holds
a credit, the buffer always has room for the hit leaving the hold register.

The read decision uses only the registered credit count, with no path from
``i_pkt_ready`` to the store's read port. Four credits cover the loop at full rate: the
read, the hold register, one cycle in the buffer and the cycle the returned credit
needs to reach ``credit_r``. While the walk waits for a credit the store keeps the
last link on ``o_rd_link``, so the walk resumes with no re-read.

Timing of a batch
-----------------

With no backpressure the drain follows a fixed schedule. These are the figures the unit
testbench measures.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Hand-over (``i_hand_valid`` and ``o_hand_ready``)
     - h
   * - First read
     - h + 1
   * - Last read of a batch of n hits
     - h + n
   * - Last hit out
     - h + n + 3
   * - ``o_busy`` low, next hand-over possible
     - h + n + 4
   * - First read of the next batch, if it is waiting
     - h + n + 5

A batch therefore leaves within (n + 3) cycles of its hand-over, well inside the
specification's n + 32, and a batch switch takes five cycles from the last read of one
batch to the first read of the next.

Status and events
-----------------

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``o_hand_ready``, ``o_busy``
     - Inverses of each other, from ``busy_r``. Busy from the hand-over until the last
       hit of the batch has left or been dropped
   * - ``o_entries``
     - Entries handed over and not yet freed. Loaded with the sum of the handed bins'
       counts (rows below ``i_hand_nbins`` only) on the hand-over edge, and decremented
       on the edge after each free
   * - ``o_free_valid``, ``o_free_entry``
     - One entry per cycle, in the cycle after its read
   * - ``o_ev_hit_out``
     - ``o_pkt_valid && i_pkt_ready``, in the same cycle
   * - ``o_ev_packet``
     - Such a beat with TLAST
   * - ``o_ev_out_stall``
     - ``o_pkt_valid && !i_pkt_ready``
   * - ``o_ev_drop``, ``o_drop_ctx``
     - A dropped hit and its context, in the cycle its read data returns

The drop is an event of the read-return cycle. CNT_HITS_DROPPED counts it in that cycle,
so a COUNTER_CLEAR decoded in the same cycle loses it, and HIT_HELD falls in the next
cycle. This puts the store's read data into the gather's held-hit counters and the
register file's counter logic. Only the 2-bit context field goes there, through the
four-way select of the drop bits, and ``o_drop_ctx`` is that field with no logic at all.

``o_entries`` moves in step with the gather's counts: the hand-over edge moves a batch
from the gather's open count to ``o_entries``, and a free moves one entry from
``o_entries`` to the gather's free count on the same edge. The hand-over total comes
from a balanced adder tree over the 32 handed counts, taken modulo 256 because no
batch holds more than 224 hits.

Hit store
---------

``ath_hit_store`` holds 256 words of 178 bits, the link in the upper 8 bits and the
170-bit record below it. The write inputs from the gather are registered and reach the
RAM one cycle later. The read address from the drain goes to the RAM directly, and the
read data appears in the next cycle and holds until the next read, so the drain can
feed the link straight back. The RAM sits behind ``ath_rfram``, a 1R1W wrapper with a
behavioural model in simulation and ``fakeregfile_128x64`` tiles under ``SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - Tiles
     - Arrangement
   * - Rows
     - 2, selected by address bit 7 on the read and write enables. A registered copy of
       the read row selects the read data
   * - Columns
     - 3 of 64 bits, 192 bits in all, of which bits 191 to 178 are written as 0 and
       not read
   * - Write mask
     - All ones. Read and write clocks are both ``i_clk``

A read of the word being written in the same cycle is undefined in the tiles, and the
behavioural model returns X for it. This never happens in the block, because the
gather hands a batch over only after its last write has reached the RAM, the drain
reads only handed-over entries, and it frees an entry only after its read. The store
asserts it, both against the registered write and against the write arriving in the
same cycle. The tile model is in ``syn/fakeram_models.v`` for lint and netlist
simulation, and it keeps its read data until the next read as the Liberty file
describes.

Timing and size
---------------

The drain and the store were synthesized together with Yosys and the ASAP7 RVT
slow-corner cells (ABC with the flow's speed script) and timed in OpenSTA at
2.604 ns, before placement and with ideal clocks. The full flow was not run. These
figures predate the unregistered drop event. The new path from the tile read data to
``o_ev_drop`` and on into the other units has not been timed.

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival
   * - Tile read data to tile read address (the list walk)
     - 0.68 ns, of which 0.218 ns is the tile's read delay
   * - Worst register to register
     - 0.74 ns
   * - Worst from an input, the handed counts through the adder tree (input delay 0)
     - 0.98 ns

The pair had about 1,600 flip-flops in that run: 512 in the bin table, 684 in the beat
buffer, 170 in the hold register, 187 in the store's write register and the rest in
control. The drop event no longer has its three flip-flops, and TDEST adds five (one in
the hold register and one per buffer entry).

Verification
------------

``dv/unit/ath_hit_drain`` lays random batches into a store model. Keys are distinct
and sorted, lists run through random free entries in random order, and each list ends
on a link to one of 32 reserved entries. Batches are offered at random times, often
while the drain is still busy. The testbench changes context states during traffic,
applies random and bursty output backpressure, and resets the unit in the middle of
batches. A reference packetizer takes each hit's fate from the context state in the
cycle its read returns and predicts every beat, TLAST and TDEST. The testbench checks
every read address, every beat bit for bit, the frees (each entry once, after its read),
the drop events in the cycle of each fate with their contexts, ``o_entries``, ``o_busy``
and the event outputs.
The store model overwrites an entry as soon as it is freed. In the phases without
backpressure it also checks one read per cycle inside a batch, the latency bound of
n + 32 cycles and a batch switch of at most 8 cycles.

The testbench also flips a context's PORT at random, but only while none of that
context's handed-over hits still waits for its fate. Decided hits in the hold register
and the beat buffer therefore see PORT change under them and must leave with the TDEST
of their decision. The run must show both TDEST values, at least 50 beats that leave
after such a change and at least 50 stalled cycles on one. A copy of the drain that takes
TDEST when the hit leaves the hold register fails it (RTL assertions compiled out).

``dv/unit/ath_hit_store`` checks the store against a golden array with random reads
and writes on both ports every cycle, read data held over idle cycles and over writes
to the entry just read, list walks with the read address taken from ``o_rd_link``
with and without pauses, and a reset in traffic that must keep the contents.

.. list-table::
   :header-rows: 1

   * - Run (seed 1)
     - Result
   * - ``make test-ath_hit_drain``
     - 1,349 batches, 60,039 beats and 17,781 drops checked, 20 resets inside a
       batch, 406 beats after a PORT change. Worst latency n + 3, worst batch switch
       5 cycles
   * - ``make test-ath_hit_store``
     - 22,063 reads checked, 1,232 walk steps
   * - Store testbench on the ``SYNTHESIS`` view (tiles and their model), built by hand
     - Passes with seeds 1 to 3
