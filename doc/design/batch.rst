Batch unit and run generator (ath_batch, ath_rungen)
=====================================================

``ath_batch`` sits at the keygen output. It sends rays of bypass contexts to the
32-entry bypass FIFO and every other ray into the open batch, decides when the batch
closes, and sequences the two merge passes over the key banks. ``ath_rungen`` follows
it on the sorted path and turns the stream of a batch into sorted runs of 16 that go
straight into bank 0.

Everything from keygen is handled strictly in stream order, one element per cycle. A
bypass ray that finds the bypass FIFO full holds the whole stream, markers included.
A marker is always taken at once.

Batch forming
-------------

We hold back the latest pair of the open batch in one register. A pair leaves that
register when the next pair of the batch arrives (``batch_last`` = 0), or as soon as
the batch closes (``batch_last`` = 1). A close therefore only sets a flag on the held
pair, and no end beat is needed on the sorted path. Pairs leave through a two-entry
register slice, so ``i_sort_ready`` never reaches ``o_kg_ready``. At full rate with no
backpressure the unit takes one ray per cycle, including across closes.

A close is decided on the batch as it stands after the current cycle's arrival. A ray
that arrives in the cycle of a close belongs to the batch being closed, so the ray
that reaches the threshold closes its own batch with FILL, and a ray that arrives
while pressure is high ends up as the last ray of the batch that pressure closes.

Close rules
-----------

When several causes hold in one cycle, the close is reported once, with the first
cause in this table. ``o_ev_close`` and ``o_ev_close_cause`` are registered and pulse
in the cycle after the close decision.

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Cause
     - Condition in the cycle
     - Needs the batch filling bank 0
   * - FILL
     - A sorted ray arrives and the batch count reaches ``i_threshold`` (the count
       is compared with >=, so a lowered threshold closes the batch with its next ray)
     - no
   * - MARKER
     - A close marker (flush, abort or save) arrives and the batch is not empty. A
       marker that finds the batch empty is consumed with no close
     - no
   * - STANDING
     - The batch holds a ray of a context whose state is ABORTING or SAVING
     - yes
   * - PRESSURE
     - ``i_free_count <= i_watermark``, or a slot wait of a context with a ray in the
       batch after 16 cycles without a join (see `Slot waits`_)
     - yes
   * - TIMEOUT
     - ``i_timeout`` is not 0 and the batch timer reaches ``i_timeout``
     - yes

The open batch is filling bank 0 when bank 0 is in FILL and no earlier closed batch
is still on its way through rungen into bank 0. We count closed batches that have not
yet been written (up by one at a close, down by one at ``i_bank0_written``) and
require that count to be zero. STANDING, PRESSURE and TIMEOUT also need a non-empty
batch. After a pressure close the next batch can only close on pressure once the
first one has been written, read by pass 1 and bank 0 has reopened, so a long
pressure episode closes one batch per bank-0 turn and never a string of one-ray
batches. An empty batch is never closed.

The timer is cleared at every close. It advances by one in every cycle that begins
with a non-empty open batch filling bank 0, and TIMEOUT fires in the cycle that makes
it equal to ``i_timeout``. For example, with ``i_timeout`` = 1 a lone ray accepted in
cycle t closes its batch in cycle t + 1 if bank 0 is filling, and the event pulses in
cycle t + 2. While bank 0 is full or being read the timer stops, so a batch that
starts during pass 1 of the previous batch does not time out with a few rays.

Slot waits
~~~~~~~~~~

``i_ctx_wait`` has one bit per context, high while an admitted ray of that context waits
at an ingest head for its quota or a free slot. Such a wait counts as pressure only when
the open batch holds a ray of the waiting context and no ray has joined the batch in the
current cycle or the 15 before it. We need the delay because two clusters can share the
block. A context held at its quota maximum on one input gets every freed slot back at
once, so it has a ray in nearly every open batch and waits again within tens of cycles.
If its wait closed the batch at once, every batch of the other input would close at 100
to 200 rays and that input would lose about a third of its throughput. A batch that keeps
growing closes on FILL or TIMEOUT instead, and a batch that has stopped growing closes 16
cycles later. Only in that case does the waiting context need the close to get its slots
back. An empty free list needs no wait term, because FREE_COUNT 0 is at or below every
legal WATERMARK.

The rule costs one 4-bit idle counter, cleared by every ray that joins the open batch and
saturating at 15, and the presence bits that the standing cause already keeps. The
counter is not cleared by bypass rays or markers, and not at a close, because the next
batch starts empty and its first ray clears it. For example, with the last ray joining in
cycle L and the wait standing, the close is decided in cycle L + 16 and ``o_ev_close``
pulses in L + 17. A wait that starts on a batch that has been idle that long closes it in
the cycle the wait starts, and a wait that ends before the 16 cycles are up closes
nothing. The gate above still applies, so a wait on a batch that is not filling bank 0
closes it in the first cycle that bank 0 takes it. With one input, a wait stalls that
input, so the batch now closes 16 cycles after its last ray instead of at once.

Bank 0 and the passes
---------------------

Bank 0 has three states. ``o_bank0_open`` is high in FILL only.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - State
     - Meaning
     - Leaves on
   * - FILL
     - Rungen writes the next batch into bank 0 (reset state)
     - ``i_bank0_written`` to FULL
   * - FULL
     - Bank 0 holds a closed batch that waits for pass 1
     - pass 1 start to READ
   * - READ
     - Pass 1 reads bank 0
     - ``i_pass1_read_done`` to FILL

Pass 1 may start when bank 0 is FULL, no pass 1 is still writing bank 1, and no pass 2
still has bank-1 reads outstanding. ``o_pass1_start`` is a one-cycle pulse in the
cycle after that condition holds, and bank 0 is in READ from the same cycle.
``o_pass2_start`` pulses in the cycle after ``i_pass1_write_done``. Bank 1 is free for
it, because pass 1 only started after the previous pass 2 had read all of bank 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Status output
     - High while
   * - ``o_batch_busy``
     - The open batch is not empty
   * - ``o_pass1_busy``
     - From ``o_pass1_start`` until ``i_pass1_write_done``
   * - ``o_pass2_busy``
     - From ``o_pass2_start`` until ``i_pass2_read_done``. The tail of pass 2 may
       still be in the merge tree when it falls

Run generator
-------------

Rungen is four cascaded 2:1 merge stages (``ath_rungen_stage``) for input runs of 1,
2, 4 and 8 pairs, with an output register toward bank 0. Runs are aligned from the
batch start, so run j of a batch holds arrivals 16j to 16j + 15 sorted by key, with
equal keys in arrival order. A batch of 20 rays, for example, gives a run of 16 and a
run of 4, and a batch of one ray gives one run of one.

Each stage counts its input modulo twice its run length. The earlier run of each pair
of runs goes into the first FIFO and the later run into the second FIFO. The merge
side offers the smaller of the two heads downstream, and the first run wins ties,
which keeps the sort stable without a sequence number. The offer does not depend on
the downstream ready, so it is a normal valid/ready source, and the next stage's
FIFO acts as the register between stages. A run ends after its run length or at a
``batch_last`` element. When ``batch_last`` falls in the first run, the stage pushes
an empty marker into the second FIFO in the same cycle, which tells the merge that
the later run of the pair is empty. The output's final element of a batch carries
``batch_last``, and the next batch starts a fresh alignment in every stage.

Ready comes from registered FIFO counts, so a FIFO needs one entry more than its
peak occupancy at one pair per cycle. That peak is the run length plus one for the
first FIFO and the run length for the second.

.. list-table::
   :header-rows: 1

   * - Stage
     - Runs in
     - Runs out
     - First FIFO
     - Second FIFO
   * - 1
     - 1
     - 2
     - 3 x 47 bits
     - 2 x 48 bits
   * - 2
     - 2
     - 4
     - 4 x 47 bits
     - 3 x 48 bits
   * - 3
     - 4
     - 8
     - 6 x 47 bits
     - 5 x 48 bits
   * - 4
     - 8
     - 16
     - 10 x 47 bits
     - 9 x 48 bits

The longest path in a stage runs from the FIFO read pointer through the read mux,
the 35-bit compare and the select into the next stage's FIFO write. No ready chain
crosses a stage. Backpressure from bank 0 simply fills the FIFOs and then stops the
input, so nothing is lost or reordered however long bank 0 stays busy.

Verification and figures
------------------------

Both units have unit testbenches that run with ``make test-ath_batch`` and
``make test-ath_rungen``. The rungen testbench compares every output element against
a reference that chops each batch into aligned chunks of 16 and stable-sorts each
chunk. Slots are arrival numbers, so stability is checked exactly. It runs lengths
1, 15, 16, 17 and others around the run size, random lengths up to 1024, random,
few-valued, equal, rising and falling keys, input gaps, output backpressure, stalls of
500 to 3,000 cycles and a reset in mid-traffic. The batch testbench runs a
cycle-level model of the close rules and the pass sequencing next to the unit and
checks every close event and cause, the length of every batch on the sorted path, the
bypass order and FIFO bound, and every sequencing output, against a model of
runmem's done pulses. It drives each cause alone and aims extra causes at the cycle
of a fill, a marker or a timeout, so every pair of causes that can meet is seen. The
slot-wait cases hold a wait over a batch whose rays join exactly 16 cycles apart (no
close) and 17 cycles apart (a close after every gap that bank 0 allows), and check the
close cycle after the last join, after a wait that starts late, beside bypass rays and
behind a busy bank 0. A wait of a context with no ray in the batch, or one withdrawn
within 16 cycles, must close nothing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - How it was obtained
   * - Rungen throughput
     - 4,096 pairs in 4,117 cycles
     - Unit test, four batches of 1,024 back to back, no stalls
   * - Batch unit input rate
     - One ray per cycle, no input stall over 1,280 rays
     - Unit test, threshold 64, no backpressure
   * - Rungen flip-flops
     - 2,163
     - Yosys generic synthesis of the unit, no timing
   * - Batch unit flip-flops
     - 730
     - Yosys generic synthesis of the unit, no timing

Rungen is about 8% above its flip-flop guide of 2,000, because every FIFO carries one
entry for the registered ready. Neither unit has been through ASAP7 synthesis or
timing yet, so the single-cycle compare path is by design only.
