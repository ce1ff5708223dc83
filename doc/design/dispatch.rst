Dispatch
========

``ath_dispatch`` turns the pass-2 stream and the bypass FIFO into packets of up to 16
rays. It decides each ray's fate from its context state and its TDEST from the context's
owning input, reads the payload from the store, frees the slot and sends the ray to the
packet output or the save writer. The unit sustains one ray per cycle from either input
when neither output pushes back.

Pipeline
--------

A ray passes through five places on its way out.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens there
   * - Input slices
     - One register slice per input. The fate is sampled from ``i_ctx_state`` and
       TDEST from ``i_ctx_port`` in the cycle the ray is accepted on ``i_sort_*`` or
       ``i_byp_*``.
   * - Hold stage
     - One ray waits here until its TLAST and the next source are decided (see below).
       A ray that needs a read leaves only when a beat-buffer credit is free.
   * - Read request
     - Registered ``o_store_rd_valid`` and ``o_store_rd_slot``. Dropped rays issue no
       read but still travel down the pipe.
   * - Read pipe
     - ``STORE_RD_LAT`` stages that never stall. In the last one the data arrives, the
       slot is freed on ``o_free_*`` and the NaN flag is computed from the eight floats.
   * - Beat buffer
     - A five-entry FIFO of payloads with their TLAST, TDEST, octant and output choice.
       Its head drives both ``o_pkt_*`` and ``o_save_*``, so output and save rays leave
       in take order.

Because read data comes back with no ready, credits bound the rays between the hold
stage and the beat buffer to the buffer's depth. A ray takes a credit when it leaves
the hold stage and returns it when its beat is taken. A credit taken in the same cycle
as one is returned counts as free, so five entries cover the credit loop (request
register, three cycles of latency, one cycle in the buffer) at full rate. Drops need
no credit, so a run of dropped rays keeps moving while both outputs are stalled.

Frees go out in take order, one per cycle, from the end of the read pipe. A dropped
ray is therefore freed three cycles after it leaves the hold stage rather than in the
same cycle. This keeps a drop from colliding with a read that returns in that cycle.

``o_ctx_busy[c]`` is high while the beat buffer holds a ray of context ``c``. Those
are exactly the rays whose slot has been freed but which have not yet left on either
output.

Fates and output beats
----------------------

.. list-table::
   :header-rows: 1

   * - Context state at acceptance
     - Fate
     - Payload read
   * - ``CTX_ACTIVE``
     - Packet output
     - yes
   * - ``CTX_SAVING``
     - Save port, payload as stored
     - yes
   * - ``CTX_DISABLED``, ``CTX_ABORTING``
     - Dropped, ``o_ev_drop``
     - no

A packet beat carries TDATA, ray ID, context and flags [3:0] as stored. Flag 4 is set
when any of the eight floats is a NaN (exponent all ones, mantissa not zero). Flags
[7:5] hold the octant of the ray's key. For a sorted ray this is ``pair.key.octant``
and for a bypass ray the ``octant`` field of the FIFO entry.

TDEST
-----

``o_pkt_dest`` tells the traversal side which ray input owns the packet's context. It is
bit ``ctx`` of ``i_ctx_port`` (CTX_CFG.PORT), taken together with the fate when the ray
is accepted, and it rides with the ray through the hold stage and the read pipe into its
beat. A PORT change after that moves nothing that is already inside, so a beat keeps its
TDEST while it waits for ``i_pkt_ready``. For example, a ray of context 2 accepted while
PORT is 0 leaves with TDEST 0 even if software moves the context to input 1 while the
beat is stalled.

The rays of a packet share a context, and the registers refuse a PORT change while the
context holds a slot, so a packet never sees two values. An assertion checks that TDEST
is constant over a packet and holds while the beat waits. TDEST is not gated with
``o_pkt_valid`` and has no meaning on save beats.

FP16 build
----------

With ``PAYLOAD_FP16 = 1`` the store holds binary16 payloads, and ``i_store_rd_data`` carries a
``half_payload_t`` of 154 bits. Eight ``ath_fp16_widen`` instances widen it on its way from the
store's read register into the beat buffer, so the buffer, ``o_pkt_data`` and ``o_save_data``
hold singles as in the FP32 build. The widening is exact and adds no cycle. The NaN flag is
computed from the widened payload, which flags exactly the lanes that were NaN as binary16.
A beat held by a low ready keeps its data, because the buffer entry is written once and the
widening sits in front of it.

Taken to floorplan on its own with the flow's settings (WC corner, ideal clocks), the worst
path from ``i_store_rd_data`` runs through a widening and the NaN flag's OR tree into the
buffer. It arrives at 1,526 ps, of which 859 ps is the port budget, and has 1,070 ps of
slack. At the top the store's read register drives the port directly. The unit keeps its
1,771 flip-flops, since the buffer holds singles in both builds. These figures predate
TDEST, which adds 14 flip-flops.

Assertions check that rounding each widened lane gives back the stored one for every lane
that is not a NaN, and that the ray ID, context and flags pass through unchanged. As in the
FP32 build, the FP32 code keeps its place and form, so that build's netlist is unchanged.

Hold-one-beat rule
------------------

A packet ends on the ray before the first ray that does not belong to it. To set TLAST
on a ray we must therefore see the next ray of the same source. The hold stage keeps
the ray until that is known. Only then does it go on to the read pipe with its TLAST
already attached.

For a sorted ray in the hold stage, the head of the sorted slice is the next ray. The
ray gets TLAST when that next ray has another context or octant, the packet already
holds 16 rays, the top ``i_prefix_len`` bits of the next ray's Morton code differ from
those of the packet's first ray, or the next ray's fate is not output. A ray with
``batch_last`` ends its packet and leaves at once. Otherwise the ray waits in the hold
stage while the sorted stream has a gap, so a pause inside pass 2 never cuts a packet.

A bypass ray ends its packet when the next bypass ray has another context or octant,
when the packet holds 16 rays, or when the next ray's fate is not output. If the
bypass slice is empty when the ray wants to leave, the packet ends there instead of
waiting.

For example, take sorted rays A, B, C and D of one context and octant, where C belongs
to a context that is being saved. A leaves once B is seen and carries no TLAST. B gets
TLAST because C is diverted, C goes to the save port, and D starts a new packet.

Dropped and diverted rays never carry TLAST, and they always close the packet before
them. No packet is left open.

Bypass interleave
-----------------

A sorted batch is in progress from the cycle its first ray reaches the head of the
sorted slice until its ``batch_last`` ray is taken into the hold stage. Between batches bypass packets start whenever the bypass
FIFO has a ray. A bypass packet that has started always runs to its own end.

While a batch is in progress, a bypass packet may start only at a sorted packet
boundary and only when at least 48 sorted rays have been taken since the previous
bypass packet ended. The count is cleared by reset and by the end of every bypass
packet, and it saturates at 48. A boundary here is a sorted ray that ends its packet
on its own key, at ``batch_last``, or a dropped or diverted sorted ray. We do not start
bypass after a ray that ends only because of the next ray's fate. That way every fate
that decides a TLAST belongs to the ray taken in the same cycle. The bypass packet
then starts one ray later.

At most 16 bypass rays go for every 48 sorted rays, so bypass gets at most a quarter of
the output while pass 2 streams. When both sources are ready, bypass has priority at
an allowed boundary. A dropped or diverted bypass ray counts as a bypass packet of its
own for this rule.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Pulse for
   * - ``o_ev_ray_out``
     - every packet beat transferred
   * - ``o_ev_packet``
     - every transferred beat with TLAST
   * - ``o_ev_full_packet``
     - every transferred TLAST beat of a 16-ray packet
   * - ``o_ev_drop``
     - every dropped ray, in the cycle its slot is freed
   * - ``o_ev_out_stall``
     - every cycle with ``o_pkt_valid`` high and ``i_pkt_ready`` low

The four output events are registered and follow their cause by one cycle.

Size
----

A generic Yosys synthesis of the unit gives 1,815 flip-flops. The beat buffer accounts
for 1,460 of them (five entries of 292 bits), which is above the guide of 1,200
flip-flops for this unit. TDEST costs 14 of them: one bit in each of the four input
slice entries, the hold stage, the four read pipe stages and the five beat-buffer
entries. Issuing the read straight from the hold stage would save one entry. We
did not do this because it puts a combinational path from ``i_pkt_ready`` into the
store's read port.

Verification
------------

The unit testbench (``dv/unit/ath_dispatch``) takes ``PAYLOAD_FP16`` and runs in both builds
(``make test-ath_dispatch`` and ``make test-ath_dispatch_fp16``). It drives sorted batches and
bypass runs against a store model with the fixed read latency. It changes context states during
traffic and applies random backpressure on both outputs. A reference packetizer
predicts the TLAST of every sorted ray from the sorted stream and the fates sampled at
acceptance, and every beat's TDEST is checked against the PORT bit that the testbench
saw at acceptance. Bypass TLASTs are checked against their required ends, and an extra
end is accepted only after a gap in the bypass input. The testbench also checks payloads,
flags, frees, ``o_ctx_busy``, the 48-ray rule and the event counts, and it measures one
ray per cycle in the full-rate phases. In those phases every beat and save transfer must
leave in the cycle after its read data arrived.

In the FP16 build the store model returns random binary16 payloads with NaNs of both
kinds, infinities, signed zeros and a tenth of subnormal lanes. The testbench widens them
with a function of its own and expects the result on both outputs, with the NaN flag found
on the widened payload. The heavy backpressure phases hold beats with subnormal lanes under
a low ready, and the check that a held beat does not change covers them.

Several phases flip a context's PORT while none of its rays is still ahead of its payload
read. That is looser than the register rule, which waits for the slots to be freed, so
rays in the read pipe and the beat buffer see PORT change under them, and no packet spans
a change. The phase ``port_change_backpressure`` sends short single-context batches and
bypass runs against long output stalls, so stalled beats often wait with a PORT that has
moved since their acceptance. The coverage step requires both TDEST values, beats that
leave after a PORT change and stalled cycles on such beats.

All 16 phases pass in both builds. Copies with a wrong subnormal exponent in the
widening, or with the NaN flag computed on the raw halves, fail it (RTL assertions
compiled out), and so do copies that take TDEST at the end of the read pipe or from the
beat's context at the output. A copy that takes TDEST when the ray leaves the hold stage
passes, because the testbench never changes PORT while a ray of the context waits in a
slice or the hold stage.
