Run memory (ath_runmem)
=======================

``ath_runmem`` holds the two key banks of the sort and feeds the merge tree. Rungen
writes a batch into bank 0 as sorted runs of 16. Pass 1 reads those runs eight at a
time through the tree and writes runs of 128 into bank 1. Pass 2 reads up to eight runs
of 128 through the tree once more and streams the sorted batch to dispatch. The unit
owns the read scheduler that keeps the eight leaf buffers of the tree full from one
single-port bank, and it routes the root output either back into bank 1 or to the
output.

The unit is split in two files. ``ath_runmem`` contains the banks, the fill path, the
read pipeline, the leaf buffers and the root routing. ``ath_runmem_sched`` contains the
per-leaf read state and the pick.

Banks and run bounds
--------------------

Both banks are ``ath_spram`` instances of 1024 x 46 bits, one ``pair_t`` per word. Every
macro input comes straight from a flip-flop, and the read data is registered before it
is used.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Bank
     - Holds
     - Written by
     - Read by
     - Access per cycle
   * - 0
     - The open or closed batch, runs of 16
     - Fill, address 0, 1, 2, ...
     - Pass 1
     - Fill write or pass-1 read
   * - 1
     - The pass-1 result, runs of 128
     - Root output in pass 1, address 0, 1, 2, ...
     - Pass 2
     - Pass-1 write or pass-2 read

Runs are packed and aligned from address 0, so no run descriptors are stored. The batch
length N is counted while bank 0 fills, and we keep only the last address N - 1. The
address of an element then says which run it belongs to:

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Pass
     - Address of leaf l
     - Run bounds
   * - 1
     - {group[2:0], l[2:0], offset[3:0]}
     - A run ends at offset 15 or at address N - 1. Leaf l has a run in group g when
       {g, l, 4'b0} <= N - 1
   * - 2
     - {l[2:0], offset[6:0]}
     - A run ends at offset 127 or at address N - 1. Leaf l has a run when
       {l, 7'b0} <= N - 1

As an example, take N = 300. Bank 0 holds 19 runs (18 of 16 and one of 12 at
addresses 288 to 299). Pass 1 has three groups. Groups 0 and 1 use all eight leaves.
In group 2 leaves 0 to 2 read runs 16 to 18 and leaves 3 to 7 present an empty-run
marker. Pass 1 writes runs of 128, 128 and 44 into bank 1, and pass 2 reads them on
leaves 0 to 2 while leaves 3 to 7 present markers.

Fill
----

``o_fill_ready`` is ``i_bank0_open`` (gated with reset), so the fill runs at one pair per
cycle whenever the batch unit has bank 0 open. Each accepted pair is written to the
next address. ``o_bank0_written`` is combinational from the handshake of the
``batch_last`` pair, the last address is captured in the same cycle, and the fill
address returns to 0 for the next batch.

Pass sequencing
---------------

A pass is started by a one-cycle pulse. The scheduler takes the last address with it
(the one in bank 0 for pass 1, the one captured at the pass-1 start for pass 2), and
every leaf starts at group 0. The interface to the batch unit is:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Meaning
   * - ``i_pass1_start``
     - Pulse. Only while bank 0 holds a closed batch and no pass-2 read is pending
   * - ``i_pass2_start``
     - Pulse. Only after ``o_pass1_write_done`` of the same batch
   * - ``o_bank0_written``
     - Pulse in the cycle the ``batch_last`` pair is accepted
   * - ``o_pass1_read_done``
     - Pulse in the cycle after the last bank-0 read was picked, while that read is at
       the macro inputs. Bank 0 may be reopened from the next cycle
   * - ``o_pass1_write_done``
     - Pulse in the cycle the last pass-1 write is at the bank-1 inputs
   * - ``o_pass2_read_done``
     - Pulse in the cycle after the last bank-1 read was picked. Pass 1 of the next batch
       may start in the following cycle

Because a start comes at least one cycle after the matching done pulse, a fill write
never meets a pass-1 read and a pass-1 write never meets a pass-2 read on the same
bank. Assertions check both.

Read pipeline and leaf buffer depth
-----------------------------------

Each leaf has a buffer (``ath_fifo``) and a credit counter that counts buffered
entries plus reads in flight for that leaf. A read is picked only for a leaf whose
credit is below the buffer depth, so a push never finds the buffer full. The loop from
a pop to the refilled entry is:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - t
     - The tree pops leaf l. The credit drops at the end of the cycle
   * - t + 1
     - The scheduler picks leaf l and registers the bank address
   * - t + 2
     - The bank reads. Data appears about 0.22 ns after the next edge
   * - t + 3
     - The read data is registered
   * - t + 4
     - The data is pushed into the leaf buffer
   * - t + 5
     - The entry is visible at the leaf output

For one leaf to give a pair every cycle, five pops must be covered while their refills
are in the loop, so the buffer holds five entries (``LEAF_DEPTH``). With D entries and
a loop of L cycles, a leaf that is drained alone gets at most D pairs every L cycles.
With four entries this is 0.8 pairs per cycle, which is the fault raised as finding 9
of the design review. 1,024 identical keys hit it, because ties go to the left, so
leaf 0 gives its whole run before leaf 1 starts, and so does input that is already in
Morton order. We ran the unit test once with ``LEAF_DEPTH`` set to 4. Pass 2 of 1,024
identical keys then took 1,309 cycles instead of 1,068, and the test failed on its
cycle limit.

The pick could use the pop of the same cycle and save one stage, but ``i_leaf_ready``
comes from the tree and would then sit in front of the 8-way pick. We keep the credit
registered.

The read scheduler
------------------

Every cycle the scheduler picks at most one leaf that still has reads left in its
current run and a credit below five. Among those it takes the lowest leaf of the first
non-empty tier:

1. Leaves of the oldest group with reads left that have not read their first element
   yet.
2. Any leaf that has not read the first element of its current run.
3. Leaves of the oldest group whose buffer is empty.
4. Leaves of the oldest group.
5. Any leaf.

A leaf moves on to its run of the next group as soon as its current run has been read
in full, so the groups follow each other through the tree with no drain. The first two
tiers matter because the tree can give nothing until every leaf has a head. Without
them a pass would fill leaf 0 to five entries before leaf 7 got its first pair, and at
a group switch the last leaf to finish would get its next head only after leaves 0 to
6 were full. The oldest group comes first because the tree drains it first. The oldest
group is a register that moves on once no leaf of that group has reads left.

Each tier is an 8-bit mask. The pick is a five-way priority mux of the masks, an 8-bit
find-first-set and an AND-OR mux of the eight leaf addresses, all from registered state.
This is about fifteen gate levels and fits one 2.604 ns stage.

A leaf with no run in a group (only the last group of a pass can have one) goes to a
marker state. It pushes an empty-run marker (``empty = 1``, ``run_last = 1``) straight
into its buffer in the first cycle in which it has nothing in flight and room, so the
marker lands behind the previous run of that leaf. At a pass start nothing is in
flight, so the markers are there in the first cycle.

Root routing
------------

The root output of a pass-1 group goes to bank 1 and that of a pass-2 group goes to
the output. Because pass 1 of the next batch may start while the tail of pass 2 is
still inside the tree, the destination is kept in a two-entry FIFO. An entry holds the
pass and its last group, and it is pushed when the pass starts. The root side counts
groups by ``run_last`` and pops the entry after the last group of the pass. Two entries
are enough, because a pass-2 start waits for the pass-1 writes of its batch and a pass-1
start waits for the pass-2 reads of the batch before.

In pass 1 ``o_root_ready`` is high, and every root element is written to the next
bank-1 address. In pass 2 the root feeds an ``ath_reg_slice`` whose registered ready
becomes ``o_root_ready``, and ``run_last`` of the only group becomes ``batch_last`` on
``o_out``.

Note that pass 2 of a batch can start before the previous batch has left the output.
Pass-1 writes do not wait for the output slice, so while dispatch holds the output, a
small batch can run pass 1 behind a batch tail that sits in the slice. For example,
with batches of 1, 1 and 2 pairs and the output held, the first pair waits in the
slice, the second in its skid entry, and pass 2 of the third batch still starts.

Measured cycles
---------------

The unit test measures each pass from the start pulse to ``o_pass1_write_done`` (pass
1) or to the output of the ``batch_last`` pair (pass 2), with the real tree, one batch
at a time, a full-rate fill and no backpressure. The numbers below come from
``make test-ath_runmem`` at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 12 28 30 30

   * - N
     - Keys
     - Pass 1 cycles
     - Pass 2 cycles
   * - 1
     - random
     - 12
     - 12
   * - 16
     - random
     - 27
     - 27
   * - 17
     - random
     - 29
     - 28
   * - 128
     - random
     - 166
     - 139
   * - 129
     - random
     - 174
     - 141
   * - 1024
     - random
     - 1079
     - 1088
   * - 1024
     - identical
     - 1080
     - 1068
   * - 1024
     - Morton order
     - 1080
     - 1068

A pass costs N cycles plus a fixed part. Twelve cycles of it are the latency of the
read pipeline and the three tree levels. The rest is the time the leaf buffers and the
tree take to fill, because a pair that is buffered at the last read still has to go
through the tree. With random keys the pops spread over all leaves and the buffers fill
only on cycles in which the tree stalls, which costs up to 64 cycles per pass.

With full batches of 1,024 random keys back to back, pass 1 of the next batch starts in
the cycle after the last pass-2 read, so its priming overlaps the pass-2 drain. The
test measures 2,130 cycles per batch in that steady state, 82 more than the 2,048 tree
cycles and within the 150-cycle allowance of the throughput budget.

Flip-flops
----------

The count below is taken from the RTL, not from a synthesis run.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part
     - Flip-flops
   * - Leaf buffers, 8 x (5 x 48 data + 9 pointer and count)
     - 1,992
   * - Leaf read state and credits, 8 x 15
     - 120
   * - Job, oldest group, last addresses and fill address
     - 45
   * - Read pipeline tags and registered read data
     - 63
   * - Bank input registers, 2 x 58
     - 116
   * - Destination FIFO, root group and bank-1 write address
     - 26
   * - Output register slice
     - 96
   * - Total
     - 2,458

Verification
------------

The unit test (``dv/unit/ath_runmem``) runs the unit with the real ``ath_merge``. It
fills bank 0 as rungen would, with runs of 16 that the testbench sorts itself, plays
the batch unit (bank 0 ownership, pass starts on the done pulses, pass 1 of the next
batch in the cycle after the pass-2 read done), and takes the output with no
backpressure, random backpressure or long stalls. One test holds the output while two
or three small batches run pass 1 and start pass 2 behind it. Every root element is
compared with the stable sort of each block of 128 pairs (pass 1) or of the whole batch
(pass 2), and every output pair with the stable sort of the batch by key with arrival
order kept for equal keys. It also checks the done pulses against the sequencing, the
pass cycles against N + 99 and the steady-state batch period against 2,048 + 150
cycles, and it resets the unit with batches in flight and then runs more batches.

Concurrent assertions in the RTL check handshake stability on the fill, leaf, root and
output ports, one access per bank per cycle, a push only into a buffer with room, the
credit bounds, reads equal to N and writes equal to N in each pass, run-last only at
run bounds on the leaves, in bank 1 and on the output, ``batch_last`` on exactly the
Nth output pair of each batch (the checker queues N for up to four batches), and
non-decreasing keys within each run of 128 written to bank 1 and within each batch on
the output.
