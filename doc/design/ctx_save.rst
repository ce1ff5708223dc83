Save writer (ath_ctx_save)
==========================

``ath_ctx_save`` sits inside the context unit and writes the rays that dispatch diverts
from a saving context to memory through the AXI4 write channels. Each ray becomes one
48-byte record of three beats, laid out as described in the specification under "Save
and restore". The writer keeps whole records in a seven-entry flip-flop buffer, groups
their beats into INCR bursts and counts the records that memory has acknowledged. With
AWREADY and WREADY high it sends one W beat in every cycle, so it takes one ray every
three cycles.

Control ports
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Meaning
   * - ``i_start``
     - One-cycle pulse for an accepted SAVE. Latches ``i_addr`` as the address of
       record 0 and clears ``o_records`` and ``o_failed``. It comes only while
       ``o_idle`` is high
   * - ``i_drained``
     - High while the saving context has drained. Only then may a burst shorter than
       its cut length be written
   * - ``o_idle``
     - No record in the buffer, no AW or W beat pending and no B response due
   * - ``o_error``
     - One-cycle pulse in the cycle of the first SLVERR or DECERR response of a save
   * - ``o_failed``
     - High from that response until the next ``i_start``
   * - ``o_records``
     - SAVE_RECORDS, the records whose last beat lies in a burst acknowledged with OKAY
       or EXOKAY before the first error
   * - ``o_ev_saved``
     - One pulse per record whose third beat was transferred, one cycle after the
       transfer (CNT_RAYS_SAVED)

Record buffer
-------------

A ray taken on ``i_ray_*`` is written whole (282 bits) at the write pointer. The read
side keeps a record pointer and a beat phase (0 to 2), and a mux picks TDATA [127:0],
TDATA [255:128] or the zero-padded TUSER from the entry under the read pointer. Beats
move from there into the W output register, and an entry is freed when its third beat
moves. Holding records rather than 128-bit beats saves 102 bits per entry.

``o_ray_ready`` is a flip-flop. It is low in reset and otherwise high while the buffer
has a free entry, or at any time after a write error.

Bursts
------

Beats that are in the buffer but not yet in a burst are counted in ``open_beats``, and
``next_addr`` holds the address of the next such beat. The cut length of the next burst
is 16 beats, or the beats left to the next 4 KB boundary if that is fewer. A burst is
issued when all of these hold:

* no write error has been seen, and none arrives in this cycle,
* fewer than four bursts are outstanding, counted from the issue to the B response,
* the AW register is empty or its AW is taken in this cycle,
* ``open_beats`` reaches the cut length, or ``i_drained`` is high and ``open_beats``
  is not 0. In the second case the burst takes every open beat.

Issuing a burst loads the AW register and appends the burst's length and its count of
record ends to a four-entry queue. The count is found from the beat phase at the start
of the burst plus its length, by comparing that sum with 3, 6, ... 18, so no divider is
needed. The W side reads the queue head to set WLAST, and it loads beats only for bursts
in the queue. A burst enters the queue at the same edge as its AW enters the AW register,
so its first W beat can be offered together with its AW at the earliest. Because the AW
waits for every beat of the burst, WVALID never drops inside a burst.

For example, a save at 0x0000_1F60 has 10 beats left in its page. The first burst is 10
beats long: records 0 to 2 and the first beat of record 3, with three record ends. The
second burst starts at 0x0000_2000 with the remaining two beats of record 3, followed by
records 4 to 7 and two beats of record 8. It holds five record ends, so SAVE_RECORDS
reads 3 after the first response and 8 after the second.

Responses and errors
--------------------

BREADY is a flip-flop that is low in reset and high in every later cycle. Responses come
back in order, so each one pops the oldest queue entry. Two small counts (``aw_open_r``
and ``wlast_open_r``) hold the bursts whose AW, and whose WLAST beat, has been taken in an
earlier cycle without a response yet. A response counts only while both are non-zero.
Any other B is stray. We take it, look at neither the queue nor BRESP, and pulse
``o_ev_stray`` in the next cycle. So a misbehaving slave can neither end the save with an
error nor retire a burst that is still being written. An OKAY or EXOKAY response adds
the entry's record-end count to ``o_records``, which therefore changes one cycle after
the response.

The first SLVERR or DECERR response of a save raises ``o_error`` and ``o_failed`` in the
same cycle, so the context unit can turn the context to ABORTING in the next one. From
that response on

* no new burst is issued, but an AW already in the AW register stays valid until it is
  taken,
* the W beats of every burst in the queue are still sent,
* the open beats are dropped, and once the queue holds no W beat the buffer is emptied,
* every ray offered is taken and dropped,
* the remaining responses are taken but not counted.

``o_error`` and ``o_failed`` are the only outputs with a combinational path from an
input (BVALID and BRESP). Every AXI output is a flip-flop or a constant.

Idle, start and reset
---------------------

``o_idle`` depends only on registers. In the cycle a ray is taken the buffer count has
not risen yet, so ``o_idle`` can still be high. This is harmless because dispatch still
holds the ray in that cycle, and the context therefore has not drained.

A reset clears all control state, including the AW and W valids and the queue pointers.
The record buffer, the W data and the queue entries are not reset.

Buffer depth and rate
---------------------

A record stays in the buffer from the cycle it is written until its third beat moves to
the W register. At full rate this is about 20 cycles, because the first beat of a burst
waits for the last ray of the burst, up to 15 beats later, and the AW and W registers add
their own cycles. At one ray every three cycles this takes seven entries. The full-rate
cases of the unit testbench (3,000 rays, AWREADY and WREADY high, B latency up to 44
cycles) gave the following, with the depth changed by hand for the rows other than 7:

.. list-table::
   :header-rows: 1

   * - Depth (records)
     - Rays per cycle
     - W beats per cycle
     - Flip-flops (Yosys)
   * - 6
     - 0.314
     - 0.941
     -
   * - 7
     - 0.334
     - 1.000
     - 2,255
   * - 12
     - 0.334
     - 1.000
     - 3,670

We use seven entries. The flip-flop count comes from a generic Yosys synthesis of the
unit. With seven entries the buffer holds 1,974 of them, the W data register 128, the
burst queue 28, and the control about 125. The response latency does not change the
depth, because an entry is freed when its beat is sent and not when the burst is
acknowledged. Four outstanding bursts keep full rate with a response latency of 44
cycles, which the testbench runs. With 48 cycles the rate falls to 0.324 rays per cycle.

Verification
------------

The unit testbench (``dv/unit/ath_ctx_save``) contains its own AXI4 write slave with
random or constant AWREADY and WREADY, random B latency and an error response on a
chosen burst. It checks the burst rules on every AW (4 KB, length, contiguous addresses,
shorter bursts only after ``i_drained``), WLAST, WSTRB, W before AW and the outstanding
count. It builds the memory image from the rays it sent and compares every beat with
record n at the save address plus 48 n. SAVE_RECORDS, ``o_error``, ``o_failed`` and
``o_ev_saved`` are compared in every cycle with values the testbench computes from the
responses. The cases cover an aligned save, saves that meet 4 KB boundaries, saves of 1
to 12 rays and a slow one that end in a short burst, full rate at several bases, random
traffic, errors on the first and on a middle burst with four outstanding, error
responses at every offset of the issue cycle, a clean save after a failed one, and a
reset in the middle of a save.
