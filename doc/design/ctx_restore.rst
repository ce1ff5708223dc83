Restore reader (ath_ctx_restore)
================================

``ath_ctx_restore`` reads the records of a RESTORE from memory through the AXI4 read
channels and offers them, one ray per record, to the restore port of ``ath_ingest``.
It lives inside ``ath_ctx``, which decides when a restore starts and when it is
stopped. The reader never applies backpressure to memory: RREADY is high in every
cycle outside reset, because a burst is only requested when there is room for all of
its beats.

Control interface
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Behaviour
   * - ``i_start``
     - One-cycle pulse for an accepted RESTORE. ``i_addr`` (bits [3:0] zero),
       ``i_count`` and ``i_ctx`` are latched and ``o_records`` is cleared
   * - ``i_stop``
     - One-cycle pulse when the target is aborted. Ignored while idle and in the cycle
       in which the restore ends
   * - ``o_busy``
     - High from the cycle after ``i_start`` up to and including the cycle in which the
       restore ends
   * - ``o_ev_done``, ``o_ev_error``
     - One-cycle pulses in the last busy cycle of a completed or errored restore. A
       stopped restore ends with neither
   * - ``o_records``
     - Rays taken by the input since the start (RESTORE_RECORDS)

A restore ends in the cycle after the last of the events listed below, so ``o_busy``
falls at the same clock edge as the end pulse.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Last event before the end cycle
   * - Done
     - The input takes the last record (or the start itself, for a count of 0)
   * - Error
     - The error beat, the last beat still due, or the take of the last whole record
   * - Stopped
     - The stop, or the last beat still due

For example, a RESTORE with RESTORE_COUNT 0 accepted in cycle t has ``o_busy`` and
``o_ev_done`` high in t+1, and the reader accepts a new start in t+2.

Record buffer
-------------

The buffer has eight entries of 282 bits, one per record. Beats 0 and 1 are stored
whole as TDATA. From beat 2 we keep only bits [25:0], and the context field is replaced
by the target context on the way in. Each R beat is written straight into its field of
the entry under the write pointer, so there is no staging register on the R channel.
A record becomes visible to the input in the cycle after its third beat arrives, and
``o_ray_data`` is the entry under the read pointer.

The free room is counted in beats. It starts at 24, drops by the burst length when a
burst is requested, and rises by 3 when the input takes a record. Entries are thus
reserved before their beats are requested, and the entry being written can never be
one that still waits for the input.

Bursts
------

A burst plan register holds the longest legal next burst: 16 beats, cut at the next
4 KB boundary and at the beats still to be read. It is recomputed in the cycle after
every request, so at most one AR is issued every two cycles. A burst is requested when
the AR register is empty, fewer than four bursts are outstanding and the free room is
at least the plan or 8 beats, whichever is smaller. Its length is the plan, shortened
to the free room. Bursts are therefore 8 to 16 beats long except where a 4 KB boundary
or the end of the restore cuts them.

A burst is counted as outstanding from its request, one cycle before ARVALID, until
its last beat. Beats are counted against a four-entry queue of burst lengths, and RID
and RLAST are not looked at. Because beats arrive in order, every outstanding burst
but the oldest is still wholly due and holds its room. With bursts of at least 8 beats
the room rule alone therefore keeps the count at four or below, and the queue limit
can only bind when a 4 KB cut and the final burst are both short and close together.
No test reaches that case.

A separate count (``ar_open_r``) holds the bursts whose AR has been taken in an earlier
cycle and whose last beat has not arrived, and an R beat counts only while it is
non-zero. Any other beat is stray. We take it, since RREADY stays high, keep it out of
the buffer and the burst counts, and pulse ``o_ev_stray`` in the next cycle. A beat in
the cycle of its burst's AR handshake is stray too, because AXI4 does not allow it.

Throughput
----------

With ARREADY high, RVALID high in every cycle and the input taking every ray at once,
the reader offers one record every three cycles as long as the first beat of a burst
arrives at most 12 cycles after its AR handshake. A restore of N records then takes
3N + L + 4 cycles from the start pulse to the done pulse, where L is that latency.
Above 12 cycles the buffer runs dry between bursts.

.. list-table::
   :header-rows: 1

   * - Latency (cycles)
     - Cycles per record
   * - 1 to 12
     - 3.000
   * - 13
     - 3.003
   * - 14
     - 3.164
   * - 16
     - 3.482

These are the figures printed by ``make test-ath_ctx_restore`` for 300 records. Under
full stream load ``ath_ingest`` takes a restored ray at most every other cycle, which
is still fast enough. With the input ready every other cycle and latency 4, the rate
stays at 3.0 cycles per record.

Errors and stops
----------------

An SLVERR or DECERR on any beat sets the error flag. From that cycle no AR is issued
(the error beat itself already blocks a request in its cycle), the record it belongs
to is dropped, and every later beat is accepted and thrown away without being written.
Records that arrived whole before the error stay in the buffer and are offered as
usual. The error pulse comes once no burst is outstanding and the buffer is empty.

A stop blocks any new AR in its own cycle and empties the buffer, the ray on offer
included. That ray can still be taken in the stop cycle and is then counted in
``o_records``. Otherwise ``o_ray_valid`` falls at the next clock edge with no handshake,
which breaks the usual hold rule on purpose. The port only goes to ``ath_ingest``, whose
arbiter keeps no state about a waiting offer. Had we kept the ray on offer instead, the
input could take it after the abort marker, where it would sit in the input buffer
after the abort completed and be admitted once software enabled the context again.
Beats still due are drained as after an error. A stop that arrives while an errored
restore drains turns it into a stopped restore, so RESTORE_ERROR is not set, and so
does a stop in the cycle the last record is taken, because the done pulse would only
come in the next cycle.

Note that an AR already on the bus when the error or stop arrives stays valid until
ARREADY, as AXI4 requires, and its beats are drained like the others.

Reset and timing
----------------

Reset clears every control register, including ``o_records``, and drives ARVALID and
RREADY low. RREADY is a flip-flop that is set in every cycle outside reset, so it is
also low in the first cycle after reset, when nothing can be outstanding. The buffer
entries are not reset, and neither are the registers that are loaded at the start or
with each request (addresses, burst length, record count and target context).

Every AXI4 output is a flip-flop or a constant. ``o_ray_valid`` and ``o_ray_data``
depend only on flip-flops, through the 8-to-1 entry mux. On the R side, RVALID passes
one AND gate per field enable (with the registered write pointer and beat select)
before the buffer entries, and RRESP reaches only the error flag, the record count and
the request decision.

Size
----

Yosys counts 2,428 flip-flops after ``synth``: 2,256 in the buffer entries and 172 in
control, of which 32 are the AR address and length, 28 the next address, 18 the beats
still to request and 32 the record count and its limit.

Verification
------------

The unit testbench (``make test-ath_ctx_restore``) has its own AXI4 read slave and ray
sink and computes the expected rays and RESTORE_RECORDS from the records it writes into
memory. It checks the end cycle and pulse of every restore against the table above, AR
attributes, addresses, the 4 KB rule, burst lengths, four outstanding bursts, the room
rule seen from the ports, RREADY, and the stability of AR and the offered ray. Cases
cover counts 0, 1 and 2, several hundred records under random ARREADY, latency, R gaps
and input backpressure, records and bursts across 4 KB boundaries, the full-rate sweep
above, SLVERR and DECERR on first, middle and last beats (on every beat position from
24 to 71 at full rate), stops with and without a ray on offer and during an error
drain, stops with every beat arrived (the ray withdrawn, or taken in the stop cycle), a
reset in mid-restore, and a clean restore after each of these. After a stop the
testbench fails on any ray offered or taken.
