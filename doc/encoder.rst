Encoder microarchitecture
=========================

Each hart has one ``sbt_encoder`` on ``clk_core``. It is split at the
event queue. The front end (``sbt_frontend``) takes one group a cycle and
never stalls. It holds the ingress with its credits, sync control, the
branch map merger, the return stack, the jump counter and the packet
counter, which together decide every packet count and sync point. The back
end (``sbt_backend``) can stall. It holds the jump-target cache, the
address compressor, the packet former and the byte packer, and it writes
one 64-bit word a cycle into the hart's FIFO.

Encoder ports
-------------

==============  ====  =====  ================================================
port            dir   width  description
==============  ====  =====  ================================================
clk_core        in    1      core clock
rst_core_n      in    1      synchronized core-domain reset
rt_*            in           the hart's four retire lanes, as at ``sbt_top``
stall           out   1      stall request to the core
trigger         out   1      comparator trigger, 0 in this build
time_count      in    64     binary timebase from ``sbt_timebase``
cfg_hart        in    29     HART_CFG of the hart, quasi-static
cfg_sync_per    in    17     SYNC_PER, quasi-static
cfg_stall_limit in    16     STALL_LIMIT, quasi-static
cfg_ovf_space   in    8      OVF_SPACE, quasi-static
hart_enable     in    1      CTRL.EN and HART_EN bit, synchronized
fabric_reset    in    1      fabric domain in reset, synchronized
fifo_free       in    8      free FIFO words seen by the write side, 0 to 128
fifo_wr_valid   out   1      write one word
fifo_wr_data    out   64     word, byte 0 first in stream order
fifo_wr_entry   out   1      the word starts an entry-point frame
enc_idle        out   1      nothing held, no open map and no jump count
ovf_count_gray  out   32     OVF packets sent, gray coded, registered
==============  ====  =====  ================================================

When a STOP is owed, ``enc_idle`` falls within 4 core cycles of
``hart_enable`` falling and stays low until the STOP and its padding are
in the FIFO.

The configuration inputs are held stable by the register file while the
hart is enabled. The encoder samples them in the cycle its
``hart_enable`` rises. While ``fabric_reset`` is high the encoder clears
its queues, maps and carries, holds ``stall`` low and ignores the retire
lanes.

Event queue entry
-----------------

The event queue holds 32 entries, which covers the front-end depth, the
credit return, the stall latency and the 17-cycle backlog of the largest
group (133 bytes written at 8 bytes a cycle). Each field is a separate array of 4,096 bits or less. An entry
holds one group or one marker as four lane slots (``SBT_LN_*`` in
``sbt_defs.vh``), the group's timestamp and a flush flag.

===========  =====  ========================================================
field        bits   meaning
===========  =====  ========================================================
VALID        1      the slot produces packets
PMAP_VALID   1      write a PMAP before the barrier
PMAP_COUNT   5      its bit count
PMAP_BITS    32     its bits, bit 0 oldest
JCNT_VALID   1      write a JCOUNT before the barrier
JCNT         16     its count
BARRIER      3      none, SYNC, TRAP, STOP or OVF
REASON       4      SYNC reason
MAP_VALID    1      write a MAP after the slot's barrier
MAP_BITS     32     its bits
TGT          2      none, ADDR, indirect (cache lookup), reference only
TARGET       64     target, or the handler of a TRAP
POINT        64     SYNC address, TRAP epc, STOP or OVF address
PRIV         2      SYNC or TRAP privilege
CONTEXT      32     SYNC or TRAP context
CAUSE        7      TRAP cause
===========  =====  ========================================================

A slot writes, in order, the PMAP, the JCOUNT, PAD bytes to the next frame
boundary when the barrier is an aligned SYNC, the barrier packet, the MAP
and the target packet. The back end keeps the reference. A SYNC sets it to
POINT, a TRAP sets it to TARGET after compressing POINT, and every slot
with TGT other than none sets it to TARGET after compressing. A SYNC or a
TRAP clears the jump-target cache. After the last slot of an entry with
the flush flag set, the packer pads to the next frame boundary.

Addresses in an entry are already canonical for the hart's VA. A marker
entry uses slot 0 only. Fields that a slot's packets do not use are don't
care. A slot with TGT reference only has VALID set and only updates the
reference. An entry with the flush flag and no valid slot only pads. The
head entry is read combinationally, and the back end registers it when it
pops.
