Hit gather (ath_hit_gather)
===========================

``ath_hit_gather`` is the hit input of the block. It accepts every hit the traversal
unit offers, drops those of DISABLED and ABORTING contexts, and gathers the rest in the
open hit batch, a table of up to 32 bins kept in hit key order. Each admitted hit costs
exactly one write into the hit store. When the drain is idle and a hand-over cause holds,
the bin table itself goes to the drain, and a new batch starts in the next cycle.

Pipeline
--------

A hit passes three stages. Every register named here is reset except the hit data.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Stage
     - Registers
     - Work in the cycle
   * - Handshake
     - ``ready_r``
     - Context check on ``i_ctx_state`` and push of an admitted hit into the input buffer
   * - Match
     - ``buf_valid_r``, ``buf_data_r``, ``buf_age_r`` (two entries)
     - The head's key is compared with all 32 row keys, and the results are corrected
       for the update stage (see Forwarding) into ``up_match_r`` and ``up_above_r``
   * - Update
     - ``up_valid_r``, ``up_data_r``, ``up_age_r``, ``up_match_r``, ``up_above_r``
     - Store write, row update and entry allocation

``o_hit_ready`` is ``ready_r`` and nothing else. It is high when the input buffer will
have a free entry in the next cycle, so the buffer needs a second entry for the hit that
arrives while the head cannot move. At full rate the buffer holds one hit and the unit
takes one hit per cycle, for back-to-back hits of one key and for back-to-back new keys
alike. The only bubbles come from the hand-over, which holds the update stage for two
cycles (see Hand-over). Hits of DISABLED and ABORTING contexts are accepted and pulse
``o_ev_drop`` but never enter the buffer.

Bin table
---------

Each of the 32 rows holds a key, a count, a head entry and a reserved entry. Used rows
are rows 0 to n - 1 in strictly increasing key order, and every row, used or not, holds
one reserved entry. The match stage produces two vectors per hit:

- ``match[i]``, row i is used and its key equals the hit's key.
- ``above[i]``, row i is unused or its key is greater than the hit's key.

Because the rows are sorted, ``above`` is a thermometer that starts at the insertion
row p, so p is simply the row where ``above[i] && !above[i-1]``. No count of set bits is
needed anywhere.

A hit of an existing bin is written into that row's reserved entry, with the link set
to a newly allocated entry, which becomes the row's reserved entry. A hit with a new key
takes the reserved entry of the first unused row n as its head, rows p to n - 1 move up
one place, and row p gets the new key with count 1 and the new entry as its reserved
entry. A bin's list is therefore in arrival order, and its last link points at the bin's
reserved entry, which the drain never reads because the count tells it where to stop.

For example, rows 0 and 1 hold keys (0, 9) and (1, 7) with reserved entries 40 and 41,
and row 2 is unused with reserved entry 2. A hit with key (1, 3) gives ``above`` =
...1110, so p = 1 and n = 2. The hit is written into entry 2 with link 57, the
allocated entry. Row 1 becomes (1, 3) with count 1, head 2 and reserved entry 57, and
row 2 becomes the old row 1 with its reserved entry 41.

Forwarding
----------

The match stage compares against the table at the start of the cycle, but the update
stage may change it in the same cycle. Only two changes affect the vectors:

- An insert at row p. Vector bits below p stay, bits above p take the bit of the row
  below, and bit p comes from one extra compare of the head key with the update hit's
  key.
- A transfer, which empties the table. The vectors become those of an empty table
  (``match`` all 0, ``above`` all 1).

A hit that joins an existing bin changes no key, so nothing else needs forwarding. A hit
that waits in the update stage keeps its vectors, and a transfer rebases them in the
same way.

Entries
-------

Free entries are kept in a 256-bit map, plus one candidate register that holds the next
entry to allocate. The candidate is taken out of the map when it is loaded, so the update
stage only reads a register. A balanced tree of two-way picks finds the lowest set bit of
the map (8 levels) and refills the candidate in the cycle after it is used. A free that
finds the map empty goes straight into the candidate. The free count is a counter, not a
count of map bits.

After reset, rows 0 to 31 hold entries 0 to 31 as their reserved entries and entries 32
to 255 are free, so ``o_free_entries`` reads 224. A hand-over frees nothing, because the
rows keep their reserved entries for the next batch. Entries come back only through
``i_free_valid``.

Hand-over
---------

The unit decides a hand-over in a cycle where ``i_hand_ready`` is high, no hand-over is
waiting, the table holds at least one hit and a cause holds. The first cause in this
table that holds is reported. FILL and TIMEOUT compare ``table_count_r`` and
``batch_age_r`` with the ``i_threshold`` and ``i_timeout`` of the decision cycle itself.
A HIT_THRESHOLD or HIT_TIMEOUT write decoded in cycle d is in the register file from
d + 1, so the decision of d + 1 already uses it. STANDING is compared a cycle ahead on
the next table state and registered, so a new context state counts from the cycle after
it arrives.

For example, with a threshold of 16 and 15 hits of one key in the table, let the 16th hit
join in the cycle where a write of 224 is decoded. The table holds 16 hits from the next
cycle, when the threshold already reads 224, so no decision ever sees 16 hits under a
threshold of 16 and the batch stays open.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cause
     - Condition in the decision cycle
   * - FILL
     - The table count is at least ``i_threshold``
   * - FLUSH
     - A hit-flush is pending and every hit it covers has joined the table
   * - STANDING
     - The table holds a hit of a context that is ABORTING or SAVING
   * - BINS
     - The update-stage hit matches no bin and all 32 rows are used
   * - TIMEOUT
     - ``i_timeout`` is not 0 and the oldest hit not yet handed over was accepted at
       least ``i_timeout`` cycles ago

``o_hand_valid`` rises in the cycle after the decision, and ``o_hand_bins`` are the table
rows themselves, so there is no copy of the table. The update stage joins nothing in the
decision cycle or while ``o_hand_valid`` is high. The table is then stable for as long
as valid waits for ready, and the batch's last store write was at least two cycles
before the transfer, so it has reached the store macros when the drain starts reading.
With an idle drain a batch decided in cycle t transfers in cycle t + 1, where
``o_ev_close`` pulses, and the table is empty from cycle t + 2. A hit that waited in the
update stage joins the new table in cycle t + 2 as row 0.

``o_open_count`` is the table count. It drops to 0 on the transfer edge, on the same edge
where the drain's entry count rises by the batch's hits, so the free, open, drain and
32 reserved entries add up to 256 in every cycle.

A hit that finds no free entry simply waits in the update stage, and TREADY falls once
the input buffer is full too. It joins in the cycle after the next free, which goes
straight into the candidate.
The wait needs no hand-over cause of its own. The drain is ready only once it has freed
every entry it was given, so a decision with no free entry sees a table of 224 hits, and
FILL holds because HIT_THRESHOLD is at most 224. The assertions ``a_ready_drain_empty``
and ``a_threshold_max`` check these two input rules, and ``a_no_free_fill`` checks that
such a decision has FILL.

Flush and timeout
-----------------

We keep two counts. ``pending_r`` counts admitted hits not yet handed over, and
``flush_hits_r`` counts the oldest of them that a pending flush covers. A flush sets
``flush_hits_r`` to the pending count including a hit admitted in the same cycle, and
every transfer takes its hits off both counts. ``o_flush_pending`` is high while
``flush_hits_r`` is not 0. A flush that finds nothing pending is consumed at once. FLUSH
waits for every covered hit to join the table, so a flush that arrives while the last hit
is still in the buffer or the update stage hands that hit over with its batch.

Each buffer entry and the update stage carry the age of their hit, counted from its
handshake and saturating at 65,535. ``batch_age_r`` is the age of the oldest hit not yet
handed over. At a transfer it takes the age of the oldest hit left in the pipeline, or
starts at the next admitted hit. The timeout therefore runs from the handshake of the
batch's first hit, whether or not the drain is busy.

Held hits
---------

``o_held[c]`` goes up by one in the cycle after an admitted hit of context c and down by
one for each of ``i_out_valid`` and ``i_drop_valid`` of that context, all three in one
cycle if they meet. The drain raises both in the cycle the hit leaves or is dropped, so
HIT_HELD falls in the cycle after. A count can pass 224 by the hits waiting in the gather
pipeline (up to three) and those the drain has read but not yet sent, so the assertion
checks that a count never wraps rather than a limit of 224.

Timing
------

The match stage is the 18-bit equal and less-than compares of 32 rows, followed by the
forwarding mux, whose select comes from the update stage's registered vectors and the
join decision. The update stage decodes p and n from the registered vectors, selects the
reserved entry for the store write and muxes each row between hold, shift, insert and
count update. The join decision comes from registers, ``i_hand_ready``, ``i_threshold``
and ``i_timeout`` only, and it drives the enables of about 1,300 row flip-flops, so its
fan-out tree is the longest part of the update stage. The FILL and TIMEOUT compares (8
and 16 bits) sit in front of that tree, in parallel with the FLUSH compare. In the block
both configuration inputs come straight from register-file flip-flops. ``o_wr_entry`` and
``o_wr_link`` come from registers through the row select only. ``o_wr_valid`` and
``o_ev_close`` depend on ``i_hand_ready`` through a few gates, and ``o_ev_hit_in`` and
``o_ev_drop`` on the input handshake. Those outputs go to registers in the store and the
register file.

Verification and figures
------------------------

The unit testbench runs with ``make test-ath_hit_gather``. It keeps its own model of the
admitted hits, the open batch, the entry states (free, reserved, written, handed) and a
store that records every write. At each transfer it rebuilds every bin's list from the
head through the recorded links and compares keys, counts and hits, in key order and
arrival order, with the model. The model also decides, cycle by cycle, when a hand-over
must be decided and with which cause, from the table count, the threshold, the flush
cover, the context states, the oldest hit's age and whether a hit has been waiting for a
bin. Every hand-over with no free entry must hold 224 hits and count as FILL. A drain
model takes batches after a random delay, frees entries with random stalls through a
buffer of four hits, reports outputs and drops by the context states, becomes idle only
once it has freed every entry, and in some cases drops ready while idle.

The cases are FILL at threshold 16, one key back to back at full rate, falling, rising
and random new keys back to back with repeats between them, keys beyond 32, hits that
wait for an entry behind a slow drain, a flush 1 to 8 cycles after the last hit with
timeout 0, a flush with nothing inside, sparse hits with timeouts, random context state
changes, random mixes, and a reset in mid-batch. The run fails if any cause is never reported. The entry case
fails unless a hit waited for an entry with the input stalled, a waiting hit joined, and
a hand-over took a batch of 224 hits with no free entry (seed 1 gives 976 joins after a
wait and 5 such hand-overs).

Three directed cases write the configuration while a batch is open: the threshold goes
from 16 to 224 in the cycle the 16th hit joins, the timeout drops from 0 to 10 under a
batch more than 40 cycles old and must be decided in the next cycle, and a timeout of 30
is cleared in the last cycle before the batch reaches that age. A random phase then
writes the threshold or the timeout in random cycles, near the count and the age that the
next decision will see. The model counts the decisions that a value one cycle old would
have changed, and the run fails if either count is 0 (seed 1 gives 10 and 35).

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - How it was obtained
   * - Input stalls at full rate
     - 18 stall cycles over 960 hits of one key in 10 hand-overs
     - Unit test, threshold 96, drain ready at once, seed 1
   * - Flip-flops
     - 2,366
     - Yosys synthesis of the unit on the ASAP7 slow-corner cells, before FILL and
       TIMEOUT were moved into the decision cycle
   * - Worst register-to-register path at 2,604 ps
     - 2,157 ps, slack 436 ps, most of it in the unbuffered fan-out of the join decision
     - OpenROAD ``repair_design`` and ``repair_timing`` on that netlist, slow corner,
       wire load only, no placement
   * - Worst path from an input port
     - ``i_hand_ready`` through the join decision into a row register, slack 89 ps
     - As above, with the 859 ps port budgets of ``syn/constraint.sdc``

In the block ``i_hand_ready`` comes straight from a drain register, so that path has most
of its 859 ps budget to spare. The three synthesis figures predate the FILL and TIMEOUT
change, which removes two flip-flops and puts the two compares in front of the join
decision. The unit has not been synthesized or timed since.

Entry conservation and ownership are also proved at 8 entries and 2 bins (see the
formal note in ``doc/formal.rst``).
