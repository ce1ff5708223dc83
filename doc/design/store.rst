Payload store (ath_store)
=========================

``ath_store`` holds 2,048 payloads in four single-port banks of 512 words.
Bank ``slot[1:0]`` holds a slot at address ``slot[10:2]``. Dispatch reads and ingest
writes, and a read always gets its bank. A word is a ``payload_t`` of 282 bits in the FP32
build and a ``half_payload_t`` of 154 bits in the FP16 build (``PAYLOAD_FP16 = 1``). The
store does not decode a word, and the two builds differ only in its width.

Read path
---------

A read request is registered first, and the bank is read in the following cycle. In
the cycle after that, the bank select and forwarding muxes pick the macro output or the
skid entry and load the read register. The muxes fit ahead of the register
because the macro data arrives about 0.22 ns after the clock.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Read of slot s requested in cycle t
   * - t
     - ``i_rd_valid`` and ``i_rd_slot`` are registered
   * - t+1
     - Bank ``s[1:0]`` is read. The skid entry of that bank is compared with ``s[10:2]``
   * - t+2
     - The macro data, or the skid data on a hit, is loaded into the read register
   * - t+3
     - ``o_rd_valid`` is high and ``o_rd_data`` holds the payload

The latency is exactly ``STORE_RD_LAT`` (3) for every read, with no stall.

Writes and the skid
-------------------

Each bank has a one-entry skid holding one waiting write (address and data). In a cycle
where a bank is read, a write to it goes into the skid. In a cycle where it is not read,
a waiting skid entry is written to the macro first, and a new write to that bank takes
the skid entry in the same cycle. With an empty skid and a free bank a write goes straight
to the macro. ``o_wr_ready`` is low only when the skid of the write's bank is full and
that bank is being read in this cycle. Because the bank read comes from the registered
request, ready depends on ``i_wr_slot`` and internal state only, never on ``i_wr_valid``
or the read port.

For example, with reads of bank 0 in every cycle, one write to bank 0 goes into its skid
and the next one waits until a cycle without a read of bank 0. Writes to banks 1 to 3 go
through at one per cycle the whole time.

Forwarding
----------

A read returns the latest write of its slot accepted in or before the cycle of the
request. A write accepted later is never seen. If that write is still in the skid when
the bank is read (cycle t+1), the read is served from the skid. The skid of a bank that is
being read cannot drain or refill in that cycle, so the skid still holds the same data in
t+2, when it is loaded into the read register. This covers a skid that drains into the
macro while the read is in flight. A write of another slot that meets a read in its bank
simply waits in the skid and does not disturb the read.

After a reset the skid entries are empty, so writes still waiting at reset are lost,
like any ray in flight. The macro contents are kept.

Banks
-----

Under synthesis each bank is two rows of 256 words, chosen by address bit 8, and each
row is one wide macro beside one 256 x 32 macro that holds the 26 TUSER bits. The
upper 6 bits of the narrow macro are written as zero and never read.

.. list-table::
   :header-rows: 1
   :widths: 15 15 40 30

   * - Build
     - Word
     - Macros of a row
     - Macros in the store
   * - FP32
     - 282 bits
     - ``fakeram7_256x256`` (bits 255:0), ``fakeram7_256x32`` (bits 281:256)
     - 16
   * - FP16
     - 154 bits
     - ``fakeram_256x128`` (bits 127:0), ``fakeram7_256x32`` (bits 153:128)
     - 16

Size
----

Counted from the code, the FP32 store has 1,467 flip-flops: 1,168 in the skid entries, 282
in the read register and 17 in the read pipeline. The FP16 store has 827: 656 in the skid
entries, 154 in the read register and 17 in the read pipeline. A register on each bank
output ahead of the muxes would take 1,131 more in the FP32 build.

The unit testbench runs random reads and writes against a golden array and an occupancy
model of the skid rule, in both builds (``make test-ath_store`` and
``make test-ath_store_fp16``), with every word random over its full width. It checks ready
in every cycle, the data and the fixed latency of every read, heavy conflicts on each bank,
reads that follow their write at once, long stretches of reads at full rate, and a reset
under traffic.
