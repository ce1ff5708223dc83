Context unit (ath_ctx)
======================

``ath_ctx`` holds the state of the four contexts, the queue of close markers and the two
AXI4 engines: the save writer (``ath_ctx_save``) and the restore reader
(``ath_ctx_restore``). It decides every software command, sends the close markers into
ingest, tells the engines when to start and stop, and decides when an abort or a save
is complete. The engines do the memory traffic. ``ath_ctx`` adds no logic on their AXI4
outputs, which come straight from the engines' flip-flops.

State and commands
------------------

Each context has a two-bit state register (``state_r``). Next to it we keep a few bits
of engine bookkeeping.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Meaning
   * - ``mark_waiting_r[c]``
     - The abort or save marker of context c is still in the queue
   * - ``mark_inside_r[c]``
     - That marker has been taken by ingest but has not yet passed into keygen
   * - ``flush_waiting_r``
     - A flush marker is still in the queue
   * - ``save_busy_r``
     - The save engine is busy, from the accepted SAVE until SAVE_DONE or SAVE_ERROR
   * - ``save_ctx_r``
     - The context of the last accepted SAVE
   * - ``save_failed_r``
     - The save hit a write error, so its context is ABORTING on behalf of the save
   * - ``restore_ctx_r``
     - The target of the last accepted RESTORE

A command is decided in the cycle it arrives, on the registers as they were at the
start of that cycle. Completions and write errors in the same cycle are computed on the
same values, so a command never sees a change that happens together with it. For
example, an ENABLE in the cycle an abort completes is refused, because the context was
still ABORTING, and a SAVE in the cycle the running save completes is refused, because
the save engine was still busy. The SAVE is accepted two cycles later, once SAVE_DONE
is in IRQ_STATUS.

None of the commands changes an ABORTING or SAVING context, and SAVE is only accepted
with the save engine idle, so a command and a completion never write the same
register in one cycle.

A restore runs while the reader's ``o_busy`` is high. The reader raises it in the cycle
after its start, which is the earliest cycle the next command can arrive in, so a
RESTORE right behind an accepted one already finds the engine busy. On top of the
command table of the specification, these rules apply.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - Refused when
   * - SAVE
     - The save engine is busy, or the context is the target of a running restore
   * - RESTORE
     - A restore runs
   * - DISABLE
     - The context is the target of a running restore

An ABORT of the restore's target is accepted as usual and also pulses the reader's
``i_stop``. The reader then drops what it holds, the record on offer included, and
drains the read data still due. The input can take that record only in the ABORT's own
cycle, so it lands in ingest's input buffer ahead of the abort marker and is discarded
at the head. An ABORT in the cycle the last record is taken finds ``o_busy`` still high
and stops the restore like any other, so RESTORE_DONE is not set.

Close markers
-------------

FLUSH, ABORT and SAVE push a marker into a six-entry FIFO. At most five markers can
wait at a clock edge, one flush and one abort or save marker per context. A context can
never have two markers waiting, because it has to return to DISABLED, which needs its
marker gone, before it can be aborted or saved again. A FLUSH that finds a flush still
waiting is merged with it, unless the waiting one leaves in the same cycle, and then the
new flush takes the place of the old one, so the count does not grow either.

The sixth entry is needed because ``ath_fifo`` accepts a push only while its count is
below its depth, whether or not it pops in the same cycle. Take all four contexts
aborting with the input holding the markers off, so the queue holds a flush and four
abort markers. If the input takes the flush in the cycle a new FLUSH arrives, the new
flush is pushed into a full five-entry FIFO and lost, and from then on every FLUSH is
merged into a marker that no longer exists. With six entries the push always finds
room, which ``a_mark_no_overflow`` and ``a_mark_bound`` check. ``o_mark_valid`` is gated
with the reset.

Completion
----------

Context c's rays have drained when its marker has passed ingest, ``i_occupancy[c]`` is 0,
no ray of c takes a slot in the cycle (``i_ray_admit[c]`` is low) and ``i_dispatch_busy[c]``
is low. The context has drained when, on top of that, it holds no hit (``i_hits_held[c]``
is 0) and admits none in the cycle (``i_hit_admit[c]`` is low), because a completed abort
or save must not leave rays or hits behind that could come out as results of the
context's next work. Both admit inputs are needed because a count rises only at the edge
after the admission, so in that cycle it still reads 0. Taking the marker
into ingest's input buffer is not
enough, because a ray accepted just before it can still sit at the buffer head waiting
for a slot while the context's occupancy is 0. A save that completed then would leave
that ray to be discarded at the head. So the top level pulses ``i_mark_passed`` with the
context when an abort or save marker is handed to keygen, and ``mark_inside_r`` holds
the completion until then. The marker must have passed in an earlier cycle, because
``mark_inside_r`` clears at the clock edge after the hand-over.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - From
     - Condition in the cycle
     - Result
   * - SAVING
     - The writer's ``o_error`` is high
     - ABORTING, ``save_failed_r`` set
   * - SAVING
     - Drained and the writer's ``o_idle`` is high
     - DISABLED, SAVE_DONE
   * - ABORTING
     - Drained, no restore into c running
     - DISABLED, ABORT_DONE
   * - ABORTING after a write error
     - Drained, no restore into c running, and the writer's ``o_idle`` is high
     - DISABLED, SAVE_ERROR

Every condition is looked at in the same cycle, so the context completes in the first
cycle in which all of them hold. For example, with occupancy reaching 0 in cycle a and
the last held hit leaving in cycle b > a, the context completes in cycle b and STATUS
shows DISABLED from b+1.

The write error wins over a completion in the same cycle, so a context always passes
through ABORTING after a failed save. The writer raises ``o_error`` in the cycle of the
failing B handshake, so the context shows ABORTING in the cycle after the response.
Rays of the context that dispatch takes from then on are dropped. Note that a failed
save never completes with ABORT_DONE, and an ABORT of that context has no effect. The
save engine stays busy until SAVE_ERROR.

ABORT_DONE, SAVE_DONE and SAVE_ERROR are registered, so each pulse leaves ``ath_ctx`` in
the same cycle as STATUS first shows the context DISABLED. ``ath_regs`` registers the
pulse into IRQ_STATUS, so the bit is set one cycle after STATUS shows DISABLED. The
save engine reads as busy (STATUS bit 8, and for a new SAVE) for that one extra cycle
as well, so software never finds the engine free before it can read why it stopped.
RESTORE_DONE and RESTORE_ERROR come straight from the reader, whose ``o_busy`` falls at
the same edge as the bit is set.

Engines
-------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Use
   * - Writer ``i_start``, ``i_addr``
     - Pulsed in the cycle a SAVE is accepted, with SAVE_ADDR of that cycle
   * - Writer ``i_drained``
     - The save engine is busy and its context's rays have drained. The writer writes its
       last, short burst only then. Held hits do not hold this back, because they never
       reach the writer
   * - Writer ``o_idle``
     - No data held, no W beat owed and no response due
   * - Writer ``o_error``, ``o_failed``
     - The first write error of a save (one cycle), and a level from then until the
       next start. ``o_failed`` feeds only an assertion
   * - Writer ``i_ray_*``, ``o_ray_ready``
     - The save port of dispatch, ``o_save_ready`` gated with the reset
   * - Reader ``i_start``, ``i_addr``, ``i_count``, ``i_ctx``
     - Pulsed in the cycle a RESTORE is accepted, with RESTORE_ADDR, RESTORE_COUNT and
       the command's context
   * - Reader ``i_stop``
     - Pulsed with an accepted ABORT of the restore's target
   * - Reader ``o_busy``, ``o_ev_done``, ``o_ev_error``
     - Busy from the cycle after the start. The end pulses come in the last busy cycle,
       and a stopped restore ends with neither
   * - Reader ``o_ray_*``, ``i_ray_ready``
     - The restore port of ingest, ``o_restore_valid`` gated with the reset. A stop
       withdraws the record on offer at the next clock edge, without a handshake

STATUS bit 8 is ``save_busy_r`` or a SAVE_DONE or SAVE_ERROR pulse on its way, and bit
9 is the reader's ``o_busy``. SAVE_RECORDS,
RESTORE_RECORDS and the CNT_RAYS_SAVED event come from the engines, and so do the stray
response events (``o_ev_stray_b`` and ``o_ev_stray_r``), which we pass to ``ath_regs``
untouched.

A reset clears every register here and in both engines, so a save or restore in
progress is forgotten and both record counts read 0. The top level holds every AXI4
valid and ready low while the reset is asserted.

Example
-------

Context 1 holds 16 rays and SAVE arrives in cycle t. The marker is taken in t+1 and
passes into keygen a few cycles later, and dispatch diverts one ray every three cycles,
the rate of the writer.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - What happens
   * - t
     - SAVE accepted, writer ``i_start``, marker pushed, ``save_busy_r`` set at the edge
   * - t+1
     - STATUS shows SAVING and save busy. Ingest takes the marker
   * - t+2 onwards
     - Dispatch diverts the rays. The 48 beats fill three whole bursts
   * - d
     - The last ray leaves dispatch, so occupancy is 0 and dispatch idle from d+1
   * - b
     - The last B response arrives. The writer is idle from b+1
   * - max(d, b) + 1
     - Drained and idle, so the save completes
   * - max(d, b) + 2
     - STATUS shows DISABLED, ``o_ev_save_done[1]`` pulses, SAVE_RECORDS is 16

Had the 16th ray been followed by a 17th, the last burst would have held three beats,
and the writer would have issued it only once ``i_drained`` rose.

Verification
------------

The unit testbench runs the real engines against its own AXI4 memory, which answers
with random ready, valid and latency or at full rate and injects SLVERR and DECERR on
chosen or random responses. A stand-in for dispatch moves the saving context's
occupancy onto the save port. A cycle-accurate model of the command table and the
completion rules checks the state, markers, events, busy flags and engine control
pulses in every cycle. It takes the engines' ``o_idle``, ``o_error`` and ``o_busy`` as
inputs, and the scoreboards check those against the bus traffic. The writer may report
idle only when every ray it took has been written and acknowledged, and it must do so
once that holds and the context has drained. RESTORE_DONE must come within three cycles
of the last record taken. The scoreboards also check every
record in memory, every restored ray, SAVE_RECORDS, RESTORE_RECORDS, the burst rules and
the context turning ABORTING in the cycle after a write error.

Directed tests cover the command table in all four states, each completion condition
holding a save back on its own, the write error path with commands on the failed
context, RESTORE and its refusals, read errors, ABORT of the restore's target (with a
record held on offer, and in the cycle its last record is taken), commands in the cycle
of a write error or of a restore's end, a FLUSH in the cycle the waiting flush leaves a
full marker queue, a round trip through memory into another context, 60,000 random
cycles and a reset in the middle of a save and a restore. The scoreboard fails on any
record taken after a stop and on a record still offered in the cycle after it. Held hits
and ray admissions are driven at random in the random cycles, and a directed test holds
an abort and a save with hits alone, with each other condition alone, and releases them
all in one cycle. Another holds a save with a ray admitted in the cycle its last slot is
freed, and in the cycle its last held hit leaves, and checks that the ray is saved. The
responders answer only bursts that are due, so the stray events must stay low throughout.
