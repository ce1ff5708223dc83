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
     - CTX_CFG to CTX_KEY of the four contexts, with the quota sum and the grid lock
   * - ``ath_regs_tree``
     - 0x300 to 0x37C
     - The treelet table, 16 entries of 63 flip-flops, sent out whole as ``o_treelets``
   * - ``ath_regs_counters``
     - 0x200 to 0x268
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

The table and context banks carry these checks in simulation:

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

Timing was checked only on ``ath_regs`` on its own, not with ``make synth``. It was
mapped to ASAP7 at the slow corner, placed and repaired with OpenROAD under the block's
SDC, and met the 2,604 ps period with 6 ps of slack. The longest path is the
context bank's quota check, which runs from PADDR through the quota adder to the register
enables. The table's refusal check is shorter.
