Register file (ath_regs)
========================

``ath_regs`` is the APB4 slave of the block. It decodes an access in the first access
cycle, where a write is merged under PSTRB, checked and stored, and it answers from
flip-flops in the second. The global registers, the commands and the interrupt logic live
in ``ath_regs`` itself. The rest of the map is split into banks, each of which decodes its
own addresses and returns a read word and a verdict on a write.

Banks
-----

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Module
     - Addresses
     - Contents
   * - ``ath_regs``
     - 0x000 to 0x054
     - Global configuration, CMD, save and restore, status and interrupts
   * - ``ath_regs_ctx``
     - 0x100 to 0x17C
     - CTX_CFG to CTX_KEY of the four contexts, with the quota sum, the grid lock and the
       PORT lock
   * - ``ath_regs_tree``
     - 0x300 to 0x37C
     - The treelet table, 16 entries of 63 flip-flops, sent out whole as ``o_treelets``
   * - ``ath_regs_counters``
     - 0x200 to 0x270
     - The event counters and their read mux

``ath_regs`` ORs the mapped flags and refusals of the banks into its own decode, so a
refused write in any bank sets PSLVERR and changes nothing. The context bank stores a
write only when ``ath_regs`` commits it. The treelet bank commits its own writes
from the access strobe and its own verdict. For a table address no other check can
refuse, so both verdicts are the same (``a_tree_verdict`` checks this). We do it this way
to keep the quota adder of the context bank out of the enables of the 1,008 table
flip-flops.

The counter bank has no flip-flops behind 0x260, which was CNT_HIT_CLOSE_ENTRIES before
release 1.3. The word is still mapped, so a read returns 0 with no error and a write is
refused like any other counter write. Hand-over cause 4 counts nowhere, and an assertion
flags it if it ever arrives.

The second ray input adds three event inputs. Its two counters count in the cycle the
event arrives, like CNT_RAYS_IN and CNT_IN_STALL, so a clear and a read treat them the
same way. They are stored after the other ray path counters, so the hit path's counters
keep their own array, which the area report finds by name.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Effect
   * - ``i_ev_ray_in1``
     - CNT_RAYS_IN1 (0x26C) counts it. The ingest raises ``i_ev_ray_in`` for the same
       admission, so CNT_RAYS_IN still counts every ray
   * - ``i_ev_in1_stall``
     - CNT_IN1_STALL (0x270) counts it
   * - ``i_ev_wrong_port``
     - Sets WRONG_PORT, bit 16 of IRQ_STATUS. IRQ_ENABLE has bits [16:0]. The ingest
       raises ``i_ev_drop_in`` for the same discard, so CNT_RAYS_DROPPED and RAY_DROPPED
       need nothing new

Input ownership
---------------

CTX_CFG bit 1, PORT, names the ray input that owns the context, and ``o_ctx_port``
carries the four PORT bits to the ingest, dispatch and the hit drain. A write whose
merged PORT differs from the stored one is refused with PSLVERR, and changes nothing,
BYPASS included, unless the context is DISABLED, CTX_OCC is 0 and HIT_HELD is 0 in the
write's decode cycle. A context therefore never changes owner while one of its rays or
hits is inside, and every ray and hit leaves with the TDEST of the input it came from. A
write that keeps PORT can change BYPASS at any time, as before.

For example, take context 2 ACTIVE with PORT 0. A write of 0x3 is refused and BYPASS stays
0, a write of 0x1 sets BYPASS, and a write of 0x2 with PSTRB 0xE changes nothing and is
accepted, because PORT keeps its stored value. Once context 2 is DISABLED and both
counts read 0, the write of 0x3 is taken, and the units see the new PORT from the cycle
after the decode cycle.

The lock of each context is reduced from flip-flops (the state, the occupancy counter and
the held-hit count) before the address select, as the key lock is. PORT sits in byte
lane 0, so the merged value is the bus bit or the stored bit, and the check costs a 4-to-1
select and a compare after the decode.

Treelet writes
--------------

A context is locked when its CTX_KEY.MODE flip-flops hold treelet mode and it is either
not DISABLED or holds slots. The four locks come from flip-flops only (the mode, STATE
from ``ath_ctx`` and the occupancy counters), and each entry reduces to one bit, enabled
and owned by a locked context, before the address select. A write to TREE_LO[i] or
TREE_HI[i] is refused when that bit is set for entry i, or when the entry would be
enabled and owned by a locked context after the write. Only byte lane 3 carries ENABLE
and OWNER, so the new values are the bus bits when PSTRB[3] is set and the stored ones
otherwise. The verdict therefore costs a 16-to-1 select and a 4-to-1 select after the
decode, and it is taken in the decode cycle like every other check.

For example, take entry 5 disabled with OWNER 0, and context 1 in treelet mode and
ACTIVE. A TREE_LO write of 0x4000_0000 gives the entry OWNER 1 and low cells 0, and it is
accepted because the entry stays disabled. A TREE_HI write of 0x8000_0000 is then refused,
because the entry would be enabled for a locked context. The same TREE_HI write with
PSTRB 0x7 is accepted, because ENABLE keeps its stored value of 0.

The context bank applies the same lock to CTX_EXP and CTX_BASE_X, _Y and _Z, because the
boxes are written in cells of the context's grid. In origin and direction mode these
registers can be written at any time, as before. CTX_KEY also refuses a MODE of 3, so the
mode flip-flops only ever hold the three key modes.

Assertions
----------

The register file and its banks carry these checks in simulation, among others:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_locked_entry_stable``
     - An enabled entry owned by a locked context does not change in the next cycle
   * - ``a_busy_entry_stable``
     - The same for an owner in treelet mode that holds slots, whatever its state
   * - ``a_no_new_locked_entry``
     - A changed entry that is enabled was not owned by a context locked in the cycle
       before
   * - ``a_grid_change_unlocked``
     - CTX_EXP and CTX_BASE of a context change only if the context was not locked
   * - ``a_treelet_busy_stable``
     - The mode and grid of a treelet-mode context that holds slots stay unchanged
   * - ``a_key_mode_legal``
     - No context's mode flip-flops ever hold 3
   * - ``a_port_refused``
     - A write that would change PORT of a context that is not DISABLED, holds slots or
       holds hits ends with PSLVERR, and neither ``o_ctx_port`` nor ``o_bypass`` changes
   * - ``a_port_taken``, ``a_port_from_write``
     - PORT changes exactly when such a write finds its context idle, except in the
       first cycle after reset, which they skip because the reset clears PORT without a
       write
   * - ``a_port_change_idle``
     - The same, from the context bank's own lock, with the same exception

Timing was checked only on ``ath_regs`` on its own, not with ``make synth``. It was
mapped to ASAP7 at the slow corner, placed and repaired with OpenROAD under the block's
SDC, and met the 2,604 ps period with 6 ps of slack. The longest path is the
context bank's quota check, which runs from PADDR through the quota adder to the register
enables. The table's refusal check is shorter. The PORT lock and the second input's
counters came later and have not been timed.
