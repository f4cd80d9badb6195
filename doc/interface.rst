Interface specification
=======================

``sbt_top`` traces the retired instruction flow of NUM_HARTS harts. Every
hart's encoder runs on ``clk_core`` and writes its packets (Packet
format) into its own 1 KB FIFO. The FIFOs cross into
``clk_fabric``, where a funnel merges them into 16-byte frames grouped in
512-byte segments and writes the segments into the selected sink. An APB4
register file on ``clk_fabric`` controls the block.

Parameters
----------

=========  ========  =====================================================
name       default   meaning
=========  ========  =====================================================
NUM_HARTS  8         harts, 1 to 8 (2 in the layout build)
BUF_BYTES  65536     on-chip buffer, 16384 or 65536 bytes
=========  ========  =====================================================

Ports
-----

Per-hart vectors are packed with hart 0 in the low bits. Per-lane vectors
are packed by hart and then lane, so lane l of hart h holds index
4h + l. For example ``rt_start[(4*h+l)*64 +: 64]``.

============  =====  ==============  =========================================
port          dir    width           description
============  =====  ==============  =========================================
clk_core      in     1               core clock, 600 MHz
rst_core_n    in     1               core-domain trace reset, active low
clk_fabric    in     1               fabric clock, 400 MHz
rst_fabric_n  in     1               fabric-domain reset, active low
rt_valid      in     4H              record present
rt_start      in     64x4H           block start address, epc for a trap
rt_count      in     4x4H            instructions, 1 to 8, 0 in a trap
rt_size       in     6x4H            bytes covered by the block
rt_kind       in     4x4H            end type, see below
rt_taken      in     4H              conditional branch taken
rt_target     in     64x4H           next address after a transfer
rt_priv       in     2x4H            privilege of the block
rt_context    in     32x4H           context ID of the block
rt_cause      in     7x4H            trap cause, bit 6 the interrupt flag
mr_valid      in     4H              memory record present
mr_block      in     2x4H            block record (lane) of the instruction
mr_offset     in     5x4H            byte offset of the instruction in it
mr_store      in     4H              1 for a store, 0 for a load
mr_addr       in     64x4H           effective address of the access
stall         out    H               asks hart h to stop retiring
trigger       out    H               pulse for each group with a trigger match
time_gray     in     64              SoC timebase count, gray coded
paddr         in     17              APB address
psel          in     1               APB select
penable       in     1               APB enable
pwrite        in     1               APB write
pwdata        in     32              APB write data
pstrb         in     4               APB write strobes
pprot         in     3               APB protection, ignored
prdata        out    32              APB read data
pready        out    1               APB ready
pslverr       out    1               APB error
awvalid       out    1               AXI write address valid
awready       in     1               AXI write address ready
awaddr        out    64              burst address
awlen         out    8               always 15
awsize        out    3               always 4 (16 bytes)
awburst       out    2               always INCR
awid          out    4               always 0
awcache       out    4               always 0011
awprot        out    3               always 000
wvalid        out    1               AXI write data valid
wready        in     1               AXI write data ready
wdata         out    128             write data
wstrb         out    16              always all ones
wlast         out    1               last beat of a burst
bvalid        in     1               AXI write response valid
bready        out    1               AXI write response ready
bresp         in     2               write response
bid           in     4               response ID, ignored
============  =====  ==============  =========================================

H is NUM_HARTS. The retire ports (``rt_*``), the memory record ports (``mr_*``), ``stall``
and ``trigger`` belong to
``clk_core``. ``time_gray`` and both resets are asynchronous to both
clocks. Everything else belongs to ``clk_fabric``. There is no read
address or read data channel, because the writer never reads system
memory.

Port timing
~~~~~~~~~~~

Port delays are taken from the clock as it reaches the block's own flops,
not from the ideal edge at the port. The block is timed with the delays
outside it that the table gives.

========================  =================  =================
ports                     maximum delay      minimum delay
========================  =================  =================
inputs                    30% of the period  5% of the period
outputs                   30% of the period  0
``time_gray``             asynchronous       not checked
``rst_core_n``            asynchronous       not checked
``rst_fabric_n``          asynchronous       not checked
========================  =================  =================

Inside the block each bit of ``time_gray`` reaches its first synchronizer
flop within 400 ps of the port. Both resets are released through
synchronizers (see Resets).

Retire interface
----------------

A hart presents up to four records a cycle, filled from lane 0 upward, so
``rt_valid`` of a hart is 0000, 0001, 0011, 0111 or 1111. The records of
one cycle are a group and are in program order.

====  ==========  =========================================================
kind  name        meaning of the last instruction of the block
====  ==========  =========================================================
0     none        no transfer, the block falls through
1     branch      conditional branch, ``rt_taken`` gives the outcome
2     jump        JAL whose rd is not a link register
3     call        JAL whose rd is a link register
4     ijump       JALR that is neither a call nor a return
5     icall       JALR that pushes and does not pop
6     return      JALR that pops and does not push
7     swap        JALR that pops and then pushes
8     xret        MRET or SRET
9     trap        trap record (no instructions retired)
====  ==========  =========================================================

Link registers are x1 and x5, and the push and pop rules are the
link-register hints of the RISC-V unprivileged specification. Kinds 4 to 9
are uninferable. The core guarantees at most eight instructions and at
most two uninferable records in a group, and a block never spans a change
of privilege or context ID. A violation is flagged by an assertion, and
the encoding is then undefined.

The fall-through address of a block is ``rt_start + rt_size``. The next
address of a block is its fall-through address for kind none and for a
branch not taken, and ``rt_target`` otherwise.

A trap record has ``rt_start`` set to the epc, ``rt_count`` and
``rt_size`` of 0, ``rt_target`` set to the handler address and
``rt_cause`` set to the cause. Its ``rt_priv`` and ``rt_context`` are
those of the handler. The instruction at the epc is not retired, so the
record before the trap ends at the epc.

The core may present records in the cycle in which ``stall`` rises and in
the next cycle, and none later while ``stall`` stays high.

Memory records
--------------

Beside its block records, a hart presents up to four memory records a
cycle, filled from lane 0 upward and in program order, so ``mr_valid`` of a
hart is 0000, 0001, 0011, 0111 or 1111. There is one record for every
retired memory instruction of the group's blocks. ``mr_block`` names the
block record (0 to 3) that holds the instruction and ``mr_offset`` its
byte offset from that block's ``rt_start``, so the instruction lies at
``rt_start + mr_offset`` and inside the block. A trap record has no memory
records. A memory record is sampled with the group, and ``mr_*`` of a
cycle without block records are ignored.

``mr_addr`` is the effective virtual address of the access. For a vector
instruction it is the address of the first active element, or the base
register's value when no element is active. The instructions below are
memory instructions, and every other instruction has no memory record.

=====================================  ======  ===========================
instructions                           store   notes
=====================================  ======  ===========================
LB LH LW LD LBU LHU LWU                0       opcode 0x03
FLH FLW FLD FLQ                        0       opcode 0x07, width 1 to 4
vector loads (unit-stride, strided,    0       opcode 0x07, width 0, 5,
indexed, segment, whole register)              6 or 7
C.LW C.LD C.FLD C.LWSP C.LDSP C.FLDSP  0
LR.W LR.D                              0       opcode 0x2F
SB SH SW SD                            1       opcode 0x23
FSH FSW FSD FSQ                        1       opcode 0x27, width 1 to 4
vector stores (all addressing modes)   1       opcode 0x27, width 0, 5,
                                               6 or 7
C.SW C.SD C.FSD C.SWSP C.SDSP C.FSDSP  1
SC.W SC.D and every AMO                1       opcode 0x2F
=====================================  ======  ===========================

The core guarantees the count, the order and the block and offset of the
records. A violation is flagged by an assertion, and the encoding is then
undefined. HART_DCFG selects which records are traced (see Data trace in
the packet format).

Timebase
--------

``time_gray`` is the SoC timebase, a 64-bit gray-coded count that moves by
at most one code per timebase tick. The timebase is shared by the cluster
and runs whether ``clk_core`` runs or not. While ``clk_core`` runs, a tick
is at least two ``clk_core`` cycles long, counted in rising edges of
``clk_core``, so a code that begins and ends while the clock runs is held
for at least two of them. While ``clk_core`` is stopped the count runs on,
and any number of codes can pass between the last edge before the stop and
the first edge after it.

One synchronizer samples ``time_gray`` on ``clk_core`` with two flops,
converts each sample to binary over two pipelined stages and registers the
result near each encoder. Every sample is converted on its own, so a jump
in the count across a stop gives a correct count.

The timestamp of a SYNC or TRAP is the converted count when its group passed
the ingress. It is a count that ``time_gray`` held at one of the rising
edges of ``clk_core`` from the 8th edge before the one at which the group
was presented up to the third rising edge of ``clk_core`` after the one
that sampled the group, and the timestamps of one hart never decrease. The
window is counted in edges, so across a stop it can hold edges from both
sides:

* A group decided before the stop keeps the count it took then, however
  long the stop lasts and whenever its packet is written.
* The first groups after the restart, whose window still reaches back
  before the stop, can carry a count from before the stop.
* Once the window lies wholly after the restart, every timestamp is again a
  count of the live timebase.

Registers
---------

APB addresses 0x00000 to 0x00FFF hold the registers and 0x10000 to
0x1FFFF hold the buffer window. The C header ``include/sbt_regs.h`` and
the Verilog include ``rtl/include/sbt_regs.vh`` are generated from the
register table ``include/sbt_regs.csv``.

================  ======  ======  =========================================
register          offset  access  fields (bits) and reset value
================  ======  ======  =========================================
ID                0x000   RO      0x5B7E0100
CTRL              0x004   RW, W1  EN (0), SINK_AXI (1), WRAP (2),
                                  FLUSH (3, W1), reset 0
STATUS            0x008   RO      IDLE (0), FULL (1), WRAPPED (2), ERR (3),
                                  reset 0x1
HART_EN           0x00C   RW      MASK (7:0), reset with one bit set for
                                  each present hart
SYNC_PER          0x010   RW      PACKETS (16:0), reset 4096
STALL_LIMIT       0x014   RW      CYCLES (15:0), reset 1024
OVF_SPACE         0x018   RW      WORDS (7:0), reset 32
FUNNEL_WEIGHT     0x01C   RW      4 bits per hart, reset 0
SINK_BASE_LO/HI   0x020   RW      sink base address, reset 0
SINK_SIZE_LO/HI   0x028   RW      sink size in bytes, reset 0x1000
SINK_WPTR_LO/HI   0x030   RO      write offset, as each sink defines it,
                                  reset 0
SINK_IPTR_LO/HI   0x038   RO      offset after the last issued burst,
                                  reset 0
ERR_ADDR_LO/HI    0x040   RO      address of the first failing burst,
                                  reset 0
TRIG_STATUS       0x048   W1C     HART (7:0), reset 0
HART_CFG[h]       0x100   RW      VA (6:0), BMAP (12:7), JTC (17:13),
                  + 4h            RAS (23:18), PRIV (27:24), STALL_EN (28)
HART_DCFG[h]      0x120   RW      MODE (1:0), TABLE (6:2), reset 0
                  + 4h
OVF_COUNT[h]      0x140   RO      GAPS (31:0), OVF packets of hart h,
                  + 4h            reset 0
CMP_ADDR0_LO/HI   0x200   RW      address comparator 0, reset 0
                  + 64h
CMP_ADDR1_LO/HI   0x208   RW      address comparator 1, reset 0
                  + 64h
CMP_ADDR2_LO/HI   0x210   RW      address comparator 2, reset 0
                  + 64h
CMP_ADDR3_LO/HI   0x218   RW      address comparator 3, reset 0
                  + 64h
CMP_CTX0_VALUE    0x220   RW      VALUE (31:0), reset 0
                  + 64h
CMP_CTX0_MASK     0x224   RW      MASK (31:0), reset 0
                  + 64h
CMP_CTX1_VALUE    0x228   RW      VALUE (31:0), reset 0
                  + 64h
CMP_CTX1_MASK     0x22C   RW      MASK (31:0), reset 0
                  + 64h
CMP_CTRL          0x230   RW      ADDR0 (1:0), ADDR1 (3:2), ADDR2 (5:4),
                  + 64h           ADDR3 (7:6), CTX0 (9:8), CTX1 (11:10),
                                  RANGE01 (13:12), RANGE23 (15:14), reset 0
================  ======  ======  =========================================

Write-data bits above a register's fields are ignored and read 0, and
the range checks below apply to the field value (a SYNC_PER write of
0x20010 sets 16). CTRL.FLUSH is W1, written with 1 only. A write of 0
leaves it unchanged, and it reads 1 from a FLUSH write, or a write that
clears EN while EN is set, until the block has drained (see Control).

The reset value of HART_CFG is VA 64, BMAP 32, JTC 0, RAS 0, PRIV 0xF and
STALL_EN 0. PRIV bit p traces blocks of privilege p. HART_DCFG sets the
data trace of hart h. MODE selects the memory records that are traced
(0 none, 1 loads, 2 stores, 3 both), and TABLE is the number of stride
table entries (0, 4, 8 or 16). With MODE 0 the stream of the hart is the
same as without data trace, whatever TABLE holds. FUNNEL_WEIGHT bits
4h+3:4h give hart h a weight of that value plus one frames per round.
The comparator registers of hart h are the thirteen words from 0x200 + 64h
to 0x230 + 64h, described under "Filters and comparators". TRIG_STATUS bit
h records a trigger pulse of hart h, and a write of 1 clears it while
enabled or not. Its bits of absent harts read 0.

Every transfer completes with PSLVERR low, except those below, which
complete with PSLVERR high and change nothing:

* an address that holds no register (including HART_CFG, HART_DCFG,
  OVF_COUNT and the comparator registers of absent harts, 0x234 + 64h to
  0x23C + 64h, 0x01000 to 0x0FFFF, and window addresses at or above
  BUF_BYTES)
* an address whose bits 1:0 are not 0
* a write to a read-only register or to the buffer window
* a write whose PSTRB is not 1111
* a write of HART_CFG[h], HART_DCFG[h] or a comparator register of hart h
  while
  CTRL.EN and HART_EN bit h are both set, while a flush is in progress, or
  while hart h has not drained after its enable fell
* a write of SYNC_PER, STALL_LIMIT, OVF_SPACE, FUNNEL_WEIGHT or any
  SINK_BASE or SINK_SIZE half while CTRL.EN is set or a flush is in
  progress
* a value out of range: VA other than 39, 48, 57 or 64, BMAP of 0 or
  above 32, JTC other than 0, 4, 8 or 16, RAS above 32, a HART_DCFG TABLE
  other than 0, 4, 8 or 16 (every MODE is legal), SYNC_PER below 16
  or above 65536, STALL_LIMIT of 0, OVF_SPACE of 0 or above 128, a
  SINK_BASE_LO or SINK_SIZE_LO with any of bits 11:0 set, a CMP_CTRL with
  RANGE01 and ADDR1 both not 0, or with RANGE23 and ADDR3 both not 0
* a CTRL write with FLUSH clear that sets EN from 0 while STATUS.IDLE
  is 0 or a flush is in progress, or that sets EN from 0 with SINK_AXI set
  and a sink size of 0
* a CTRL write with FLUSH clear and EN set while EN is already set that
  changes SINK_AXI or WRAP

A refused read returns 0. HART_EN bits of absent harts read 0 and are
ignored. The register file adds no wait states, so a register transfer
completes in its first access cycle.

Control
-------

A CTRL write that sets EN from 0 starts a trace session. It latches
SINK_AXI, WRAP, SINK_BASE and SINK_SIZE for the session, clears FULL,
WRAPPED and ERR, sets SINK_WPTR and SINK_IPTR to 0 and restarts the
segment sequence number. A hart traces while CTRL.EN and its HART_EN bit
are both set. HART_EN resets with a bit set for each present hart, so a
bring-up that writes the sink registers, HART_CFG and SYNC_PER and then
sets EN traces them all. HART_EN is written only to leave harts out. When
its enable rises, the encoder samples HART_CFG[h], HART_DCFG[h], its
comparator registers, SYNC_PER, STALL_LIMIT and OVF_SPACE, and its first
traced record starts with a SYNC of reason enable. It keeps these values
until every group presented while it was enabled has been judged, so a
fabric reset that clears the registers before the encoder sees its enable
fall does not change how those groups are filtered or encoded.

A CTRL write with FLUSH set, or one that clears EN while EN is set, ends
the session. A write with FLUSH set never starts a session, whatever EN
holds. EN clears at once, and the SINK_AXI and WRAP bits of that write are
ignored, so CTRL keeps the ones it held. Each enabled hart receives a stop
marker, writes its partial map, its jump count and a STOP (when it had an
open trace) and pads its stream to a frame boundary. When every hart has
drained, the funnel closes the open segment with filler frames and its
index frame, and the sink completes every write. FLUSH then reads 0 and
IDLE reads 1. A segment is open once its first frame is written, so a
session that wrote no frame writes nothing.
Clearing one HART_EN bit while EN stays set stops that hart in the same
way, without closing the segment.

STATUS.IDLE is 1 when no hart is enabled and the block holds no trace
data and no outstanding AXI transaction. Trace data includes open maps,
jump counts, queue entries, packer carries, FIFO words, the open segment
and sink writes. With data trace on, it also includes the entries of the
data queue, the items and open data map in the data compressor, and the
data packets in its output queue. A hart whose core domain is in reset
counts as drained.
A flush of an enabled hart whose ``clk_core`` is stopped waits until the
clock runs again, unless its core domain is in reset.

Filters and comparators
-----------------------

Each hart has a privilege filter, four address comparators and two context
comparators. Address comparators 0 and 1 form pair 0, and comparators 2
and 3 form pair 1. A pair can be programmed as a range, from the low
comparator's address up to but not including the high comparator's, and a
range can act as a filter. A record is traced when it passes the privilege
filter and the range filter and the hart's start/stop state is on.

Every address is put in canonical form before it is compared: its low VA
bits, sign-extended from bit VA-1 to 64 bits. This holds for the
comparator addresses and for ``rt_start`` and ``rt_target``, and ranges
compare the results as unsigned 64-bit numbers. At VA 39 a comparator
written as 0xFFFFFFC000001000 or as 0x0000004000001000 therefore matches
the same upper-half block.

Filters
~~~~~~~

A block is judged by its privilege ``rt_priv`` and its address
``rt_start``. A trap record is judged as the first block of its handler,
by ``rt_priv`` and ``rt_target``.

* The privilege filter passes a record when PRIV bit ``rt_priv`` is set in
  HART_CFG[h].
* The range filter fails a record whose address lies in a range of mode
  exclude. Otherwise it passes the record when no pair has mode include, or
  when the address lies in at least one range of mode include. A range whose
  low address is not below its high address is empty.

When tracing turns off at a record, the encoder sends a STOP with the next
address of the last traced record. When it turns on again, the first traced
record carries a SYNC of reason start, or of restart, overflow or enable
when one of those is pending (Packet format, section Sync contents, gives
the order).

Comparators
~~~~~~~~~~~

CMP_CTRL[h] holds a 2-bit action for each comparator and a 2-bit mode for
each pair.

====  ========  ==========================================================
code  action    effect of a match
====  ========  ==========================================================
0     off       none, the comparator never matches
1     start     the start/stop state turns on before the block is judged
2     stop      the start/stop state turns off after the block
3     trigger   ``trigger[h]`` pulses for the group
====  ========  ==========================================================

====  ========  ==========================================================
code  mode      the pair
====  ========  ==========================================================
0     single    two comparators, each with its own action
1     range     one range that matches on entry, with the low comparator's
                action
2     include   as range, and the range is an include filter
3     exclude   as range, and the range is an exclude filter
====  ========  ==========================================================

In modes 1 to 3 the high comparator's action must be 0. Comparators match
blocks only. A trap record never matches, and it is skipped when a range
looks at the previous block.

* An address comparator of a pair in mode 0 matches a block when its
  address lies in the bytes the block covers, that is when CMP_ADDR minus
  ``rt_start``, modulo 2^64, is less than ``rt_size``. An address in the
  middle of a block matches that block.
* A context comparator matches a block when ``rt_context`` equals
  CMP_CTX_VALUE in every bit that is set in CMP_CTX_MASK. A mask of 0
  matches every block.
* A pair in mode 1, 2 or 3 matches a block that enters its range. The
  block's ``rt_start`` lies in the range and the ``rt_start`` of the hart's
  previous block does not, or the block is the first one judged since the
  hart's enable rose. A block that starts below the range and runs into it
  does not enter it, and the block after it does.

Start and stop
~~~~~~~~~~~~~~

The start/stop state is set when the hart's enable rises, and again when
the core domain leaves reset. It is off when any comparator or pair has the
start action, and on otherwise. Blocks are then judged in program order,
lane 0 first.

* A start turns the state on before its block meets the filters, so that
  block can be traced. The SYNC goes with the first traced block from there
  on.
* A stop turns the state off after its block, so that block is traced when
  it passes the filters. The next record then carries the STOP, unless a
  start matches it, and the STOP's address is the next address of the stop
  block.
* A start and a stop on one block trace the block and leave the state off,
  because code bracketed by a start and a stop address in one block is
  that block.
* Matches on several blocks of one group take effect in lane order, exactly
  as if each block came in a group of its own. A stop on one block and a
  start on the next block leave no record untraced, so trace goes on
  without a STOP or SYNC. A stop at lane 0 and a start at lane 2 send a STOP
  with lane 1 and a SYNC of reason start at lane 2.

Comparators judge every group that is admitted or dropped, and no group
presented while the hart is disabled. Credit gates only the encoding state,
so a start, stop or trigger is never lost with a dropped group.

* An overflow marker sees the state left by the groups before it. The group
  dropped in the marker's own cycle is judged after the marker.
* When the trace is open at an overflow marker and the state is off, the
  OVF is followed by a STOP with the same address. This happens when a stop
  matched in the dropped groups, or on the last admitted block with the
  record that would have carried its STOP dropped. The next SYNC then has
  reason start.
* A start that matched in the dropped groups, with the state still on at
  the marker, is taken by the SYNC of reason overflow at the first traced
  block after the marker.

Trigger
~~~~~~~

``trigger[h]`` is high for one ``clk_core`` cycle for each group in which
a block matched a comparator or pair whose action is trigger. This holds
whether or not the state is on, the block passed the filters or the group
was admitted. A group presented at the ``rt_*`` ports in cycle n raises
``trigger[h]`` in cycle n+4, so it is sampled high at the fourth rising
edge of ``clk_core`` after the edge that sampled the group. Matches in
consecutive groups hold it high for consecutive cycles. It is low while
the hart is disabled and while the core domain is in reset.

TRIG_STATUS bit h is set within 8 ``clk_fabric`` cycles after
``trigger[h]`` is high, and it stays set until software writes 1 to it.
Writing 0 leaves a bit unchanged. A set and a clear in one cycle leave the
bit set, and a pulse up to 8 ``clk_fabric`` cycles ahead of the clearing
write can set the bit again after it. TRIG_STATUS is cleared by a fabric
reset and kept through a core reset.

A core reset does not touch the trigger crossing, so a pulse just before
a core reset still sets its bit within the 8 cycles.

After a fabric reset the crossing carries nothing for a number of
``clk_core`` cycles. We number the rising edges of ``clk_core`` that
sample ``trigger[h]`` from the ``clk_fabric`` edge at which the fabric
domain leaves reset, and edge 1 is the first one after it.

* A pulse sampled while the fabric domain is in reset, or at edges 1 to
  11, never sets its bit.
* A pulse sampled at edge 19 or later sets its bit within the 8 cycles.
* A pulse sampled at edges 12 to 18 may or may not set its bit. The
  outcome depends on the clock ratio and phase and on the cycle in which
  the synchronizers resolve, so a test must accept either.

Core resets before or during this window change none of it. No hart is
enabled that early after a fabric reset, because the reset disables every
hart.

These bounds hold for a ``clk_fabric`` to ``clk_core`` frequency ratio
from 0.4 to 2.5, the range of the proofs (see Clock crossings). The
crossing steps a ring of six codes for each pulse, so below that range a
run of pulses that steps the ring a multiple of six times between two
``clk_fabric`` edges can set no bit.

Overflow and stall
------------------

Every group is admitted or dropped in stage 4 of its encoder, after the
ingress and the filter. There the encoder knows the group's demand
exactly: one main entry when the group has a traced record or a barrier,
and one barrier payload for each SYNC, TRAP and STOP it will write. A
group is admitted when the main queue has a free credit and the barrier
queue has a credit for each of its payloads plus one, which is held back
for the periodic SYNC that the group may still take. A main credit that a
group does not use comes back when the group reaches stage 7. A marker
that closes an open trace takes one main credit and one payload. On a
closed trace a stop marker takes one main credit for its padding, and an
overflow marker takes nothing.

A group with no traced record and no barrier has no demand. It is
admitted without credit and is never dropped, so an overflow never starts
while the trace is off. Any other group that is not admitted is dropped
whole, and every later group with a demand is dropped too, until a cycle
in which the main queue has at least 2 free credits, the barrier queue at
least 6, the FIFO at least OVF_SPACE free words as ``fifo_free`` read two
cycles earlier, and no group is admitted. With STALL_EN set, every queue
must also be above its stall threshold (below). In that cycle the
encoder injects an overflow marker and drops the group decided in it.
The FIFO is read in whole frames, so the first word of a frame can stay
in it through a whole drop, and an OVF_SPACE of 128 therefore counts as
127 free words.
The encoder then sends its partial map, its jump count and an OVF, and
the next traced record starts with a SYNC of reason overflow. Both
payloads are charged, the OVF to the marker and the SYNC to its group. A
drop while the hart has no open trace sends no OVF, and the next traced
record still starts with a SYNC of reason overflow. A disable or flush
that arrives during a drop is taken after the overflow marker.

While HART_DCFG.MODE of the hart is not off, admission also counts the
data queue (64 entries). A group is charged one entry for each traced
item, or one entry when it has barriers and no item, and one credit is
held back for the periodic SYNC, which needs an entry of its own in a
group with neither an item nor a barrier. A group refused by the data
queue is dropped whole like any other. The overflow marker then also waits
for at least 6 free data entries, and a stop marker that closes an open
trace for 2. With the mode off the data queue is never charged or checked.

OVF_COUNT[h] counts the OVF packets of hart h, so a drop that sends no
OVF is not counted. A reset of either domain clears it (see Resets).

With STALL_EN set, ``stall`` rises when the credits left after a cycle's
charges fall below a threshold for either queue. The decision counts the
credits returned up to the cycle before, and a take reaches the credit
counts a cycle after the head was taken, so the counts can read up to two
entries low and ``stall`` can rise early but never late.

=============  ==================================================
queue          threshold in free entries
=============  ==================================================
main           4, plus 1 for each group in stages 1 to 3
barrier        18, plus 1 for each record in stages 1 to 3
data           18, plus 4 for each group in stages 1 to 3, only
               while HART_DCFG.MODE is not off
=============  ==================================================

It falls when every queue is at or above its threshold, or after
STALL_LIMIT consecutive cycles high, and after a fall at the limit it
stays low until every queue is at or above it. ``stall`` is low during a
drop, and from a fabric-domain reset until the hart's crossing has come
up again (see Resets). As long as the core honours ``stall``, no group is
dropped in stall mode before STALL_LIMIT expires, even with the FIFO held
full and two trap records in every group. Groups that still find no
credit are dropped as above.

Encoder FIFO writes
-------------------

Each encoder writes up to one 64-bit word a core cycle into its hart's
FIFO with ``fifo_wr_valid``, ``fifo_wr_data`` and ``fifo_wr_entry``. It
also drives ``back_idle``, which lets the FIFO leave its macros unwritten
while the hart has nothing to send.

==========  ================  =============================================
signal      direction         meaning when high
==========  ================  =============================================
back_idle   encoder to FIFO   every queue is empty and the back end, the
                              data unit and the packer hold nothing,
                              registered
==========  ================  =============================================

The FIFO registers ``back_idle`` and stores into its macros only while that
copy is low, so ``fifo_wr_valid`` must be low in every cycle that follows a
cycle with ``back_idle`` high. The encoder keeps a margin on both sides.
``back_idle`` falls at least 8 cycles before the first word of an admitted
group and rises 2 cycles after the last word, pad words included. While
data trace is on, it also falls 2 cycles after a data-queue write, and the
first word that holds a data packet of that write follows at least 14
cycles after the write, so the margin to that word is at least 11 cycles
after the FIFO's copy has fallen. A hart
that is disabled, filtered or waiting for its start comparator therefore
leaves the macros unwritten.

Frames and segments
-------------------

A hart's stream is cut into 16-byte frames. Byte 0 of a frame is its
first byte in stream order and sits in frame bits 7:0. The funnel writes
frames in 512-byte segments of 31 data frames followed by one index frame.

=========  ==============================================================
bits       index frame field
=========  ==============================================================
4k+3:4k    code of data frame k (k = 0 to 30)
127:124    segment sequence number, 0 after enable, then plus 1 modulo 16
=========  ==============================================================

A code holds the hart ID in bits 2:0 and the entry-point flag in bit 3.
The flag is set on a frame that begins with an aligned SYNC. A filler
frame is 16 PAD bytes with code 1000. Because a real entry point begins
with a SYNC header, a decoder skips a flagged frame whose first byte is
PAD. Within one hart, frames reach the sink in stream order, and none is
lost or repeated. The interleaving of harts is free, within the weighted
round robin that FUNNEL_WEIGHT sets. The hart whose turn it is keeps the
grant while it offers a frame and has sent fewer than its weight plus one
frames in the turn. Otherwise the next hart after it, in cyclic order,
that offers a frame is granted in the same cycle and starts a turn of
its own. If no other hart offers one, the turn's hart starts a new turn
when it offers a frame, and otherwise nothing is granted and the turn
stays open. Cycles in which the sink holds the funnel or the index frame is
sent neither count toward a turn nor end it. The first turn after an
enable is hart 0's.

A FIFO that holds whole frames offers one every cycle, so a hart with a
backlog uses its whole turn. Each hart therefore gets the lower of its own
supply and its share by weight plus one, and the harts with a backlog
share what is left in proportion to their weights plus one. An encoder
writes at most one word a core cycle, so at the nominal clocks one hart
supplies at most 0.75 frames a fabric cycle. With eight busy harts at
weights 15, 3 and 0 for the rest, hart 0 needs 16 of 26 frames (0.60 a
cycle) and the shares are 61.5%, 15.4% and 3.8%. With two busy harts at
weights 15 and 3, hart 0 reaches only 0.75 a cycle, so the shares are
about 77% and 23% instead of 80% and 20%.

On-chip buffer sink
-------------------

With SINK_AXI clear, segments go to the on-chip buffer of BUF_BYTES, and
SINK_BASE and SINK_SIZE are not used. Segment s of a session occupies
offsets 512s modulo BUF_BYTES. SINK_WPTR holds the offset after the last
segment whose index frame is written, so it advances in steps of 512.
With WRAP set the buffer is circular and WRAPPED is set when SINK_WPTR
returns to 0. With WRAP clear the sink stops when the buffer is full,
sets FULL, and the funnel then discards the frame that every hart offers
in each cycle, so no hart stalls on a full sink. SINK_WPTR then reads BUF_BYTES. SINK_IPTR and ERR_ADDR
belong to the system memory sink, and every session start clears them,
so they read 0 from the start of a session with SINK_AXI clear until the
next session starts.

An APB read of window address 0x10000 + x returns the 32-bit word at byte
offset x of the buffer, little-endian. The window is read-only. A read
takes the buffer port within 4 fabric cycles of its access phase, holding
off one funnel write, and PREADY stays low until then. A window read
completes by its fourth access cycle. A read that meets a
funnel write to the same word returns either the old or the new word, so
software reads the buffer after a flush.

System memory sink
------------------

With SINK_AXI set, segments go to system memory at SINK_BASE plus an
offset modulo SINK_SIZE. SINK_BASE is 4 KB aligned and SINK_SIZE is a
multiple of 4 KB, so a 256-byte burst never crosses a 4 KB boundary. The
writer issues INCR bursts of 16 beats with a single ID, at most 16
outstanding, and issues a burst only when all 16 beats are buffered.
SINK_IPTR is the offset after the last issued burst. SINK_WPTR advances
when a response arrives and is the offset after the last burst for which
that and every earlier response were OKAY. On SLVERR or DECERR the writer
issues no further bursts, completes the W beats of bursts already issued,
collects every response, records the address of the first failing burst
in ERR_ADDR, sets ERR and stops. A decoder of a wrapped buffer after an
error starts at the first segment at or after SINK_IPTR and ends with the
last whole segment at or before SINK_WPTR. A segment is two bursts, so
SINK_WPTR can stop inside one. When SINK_IPTR equals SINK_WPTR after an
error, every burst of the buffer was in flight and nothing is readable.
A disable with bursts outstanding completes them before FLUSH
reads 0. WRAPPED is set when SINK_IPTR returns to 0. With WRAP clear,
SINK_WPTR and SINK_IPTR read SINK_SIZE once FULL is set. ERR_ADDR is
cleared at a session start. WVALID of a burst may rise before AWREADY, and
BREADY is low for one cycle after each response. After ERR or FULL,
segments are accepted and dropped.

Resets
------

Both resets are asserted asynchronously and released through a
synchronizer, so each domain leaves reset two of its cycles after its
reset input rises. A reset of one domain never reaches the logic of the
other asynchronously, with one exception. The fabric reset clears the
source half of the trigger crossing asynchronously and is released on
``clk_core`` (see Trigger), so that a core reset cannot lose a pulse in
flight.

A core-domain reset alone clears every encoder and both halves of every
FIFO, discarding the data in them. In each encoder this includes the data
queue, the data compressor with its stride table, and the compressor's
output queue. The registers keep their values. While it lasts, and until
the core domain has left reset, ``stall`` is low, the retire and memory
record ports are ignored, and every hart counts as stopped and drained,
so FLUSH and IDLE do not wait on it. OVF_COUNT keeps its value while the core
side of the hart's crossing is down, and then follows the encoder's count
again, which the reset has cleared. After the reset, the first SYNC of
each hart has reason restart and begins an entry-point frame. This
includes the first session after power-on. A partial packet that the reset
cut is dropped by the decoder at that entry point, and the gap is marked.

A fabric-domain reset alone clears the registers (so every hart is
disabled), the funnel, the sinks and both halves of every FIFO. The
encoders discard their queues (the data queue and the compressor's output
queue among them), maps, stride tables and carries, and hold ``stall``
low. It clears a pending overflow reason and keeps a pending restart.
While it lasts, and until the fabric domain has left reset, PREADY is low,
so no APB transfer completes, and the AXI outputs are idle. The AXI port
is assumed to be reset with its interconnect.

A record group presented in the first core cycle after the core domain
has left reset is decided normally. While the hart's enable and the FIFO
reset handshake resynchronize, groups are decided as not traced, and
tracing resumes, with the restart SYNC, within 32 core cycles of the core
domain leaving reset.

Until both sides of a hart's crossing are up, which takes about 20 core
cycles at the nominal clocks, its FIFO reports no free space and its
encoder sees its enable low. STATUS.IDLE leaves a fabric reset at 1, its
reset value. A hart whose encoder was enabled or still draining when the
reset came can then bring it back to 0 until that encoder has drained, for
at most 32 core cycles and 4 fabric cycles after the fabric domain has
left reset. The reset handshake of the FIFOs holds for a ``clk_fabric`` to
``clk_core`` frequency ratio from 0.4 to 2.5 (0.67 at the nominal clocks).
That range rests on an argument over the synchronizer and hold count
delays, and the FIFO proof covers it (see Clock crossings). The reset
tests run at both ends of the range as well as at the nominal clocks, and
each holds the restart to the 32 core cycles above. An APB transfer whose
setup phase falls while the fabric domain is in reset or leaving it waits
with PREADY low and then completes normally.

Clock crossings
---------------

Every signal that crosses between ``clk_core`` and ``clk_fabric``, and the
timebase that enters ``clk_core``, is listed below. Nothing else crosses.
The proofs (``make formal``) model each clock as ticking on the steps that
a tick-ratio monitor allows, which admits exactly the clock ratios of the
range and no others, at any phase, and let any synchronizer bit that
changed just before a sampling edge take its new value one cycle late.
The FIFO signals are per hart, and the trigger crossing has one bit per
hart with identical logic.

.. list-table::
   :header-rows: 1
   :widths: 26 14 22 38

   * - signal
     - direction
     - pattern
     - covered by
   * - FIFO write pointer (``sbt_fifo_wr_gray``)
     - core to fabric
     - gray bus
     - ``make formal-fifo``
   * - FIFO read pointer in frames (``sbt_fifo_rd_gray``)
     - fabric to core
     - gray bus
     - ``make formal-fifo``
   * - FIFO words and entry flags
     - core to fabric
     - two two-clock RAMs banked by word parity, and flops, read a frame at a time behind the write pointer
     - ``make formal-fifo``
   * - reset handshake, core side up and seen (``sbt_fifo_wr_up``,
       ``sbt_fifo_wr_seen``)
     - core to fabric
     - level synchronizer
     - ``make formal-fifo``
   * - reset handshake, fabric side up and seen (``sbt_fifo_rd_up``,
       ``sbt_fifo_rd_seen``)
     - fabric to core
     - level synchronizer
     - ``make formal-fifo``
   * - hart enable request (``sbt_fifo_rd_en_req``)
     - fabric to core
     - level synchronizer with handshake
     - ``make formal-fifo``, top-level enable and reset tests
   * - enable acknowledge, encoder enabled or its front end not yet
       stopped (``sbt_fifo_wr_ack``)
     - core to fabric
     - level synchronizer with handshake
     - ``make formal-fifo`` (the request rises within 23 fabric cycles
       once the front end has stopped), top-level enable tests
   * - encoder busy, not yet idle or FIFO not empty
       (``sbt_fifo_wr_busy``)
     - core to fabric
     - level synchronizer
     - ``make formal-fifo`` (done never ahead of data)
   * - overflow count (``ovf_count_gray``)
     - core to fabric
     - gray bus, taken only while both halves of the FIFO are up
     - ``make formal-count`` (bounded at 30 steps)
   * - trigger (``trigger``)
     - core to fabric
     - pulse synchronizer (twisted ring with an up level)
     - ``make formal-pulse``, ``make unit-regs``
   * - fabric reset into the trigger crossing's source half
     - fabric to core
     - reset synchronizer (asynchronous clear, release on ``clk_core``)
     - ``make formal-pulse``
   * - hart configuration, data trace configuration, comparators,
       SYNC_PER, STALL_LIMIT, OVF_SPACE (``cfg_*``)
     - fabric to core
     - quasi-static configuration, refused while the hart is enabled
     - ``make unit-regs`` (refusal), top-level configuration tests
   * - timebase (``time_gray``)
     - SoC timebase to core
     - gray bus
     - ``make formal-timebase``

The proofs give these results. The testbench binds the same properties
as assertions, except the one-for-one count of spaced trigger pulses and
the lag bound of OVF_COUNT.

* The FIFO delivers every hart's words in order, none lost or repeated,
  and a reset of either side loses only data that the specification lets
  it lose (see Resets). Either reset may be asserted at any time. The
  proof is unbounded over the whole ratio range from 0.4 to 2.5. Its
  cover of a reset between two deliveries needs 57 steps (each an edge of
  either clock), so at the ends of the range that case is left to the
  reset tests.
* Once a hart is enabled, both halves of its FIFO are up and its encoder
  is idle, the enable request rises within 23 ``clk_fabric`` cycles,
  whatever the FIFO still holds (unbounded over 0.4 to 2.5, and within 19
  cycles from 0.5 to 2).
* While ``time_gray`` keeps the tick rule, the converted timebase moves up
  by at most one count a core cycle and is always a value that
  ``time_gray`` held at one of the last 5 ``clk_core`` edges. Across a
  stop of ``clk_core`` the count can jump, which the timestamp rule of the
  Timebase section allows. The timebase proof runs at a width of 8 bits.
  Its logic is the same at every width (each bit of the synchronizer is
  sampled alone, and the conversion is a chain of exclusive ORs split in
  two halves), and the small width makes the count wrap, across both
  halves, within the proof.
* An output pulse of the trigger crossing always has its own earlier
  trigger pulse since the last fabric reset, so neither reset raises one
  and none is repeated. A trigger pulse sampled at core edges 1 to 11
  after the fabric domain leaves reset gives no output pulse, and one
  sampled at edge 19 or later gives an output pulse within 5
  ``clk_fabric`` cycles, across any number of core resets (edges counted
  as in Trigger). In the proof's model the loss bound is tight and the
  carry bound has one edge to spare. A loss bound at edge 12 is refuted
  (edge 12 can be carried), a proof run of the carry bound at edge 18,
  outside the make targets, also passes, and one at edge 17 is refuted
  (edge 17 can be lost). The proof never releases
  the core side's copy of the fabric reset a cycle late, as silicon can,
  because that synchronizer samples a constant. Such a release moves
  every outcome one edge later. It only delays a loss, so the loss bound
  holds either way, and the carry bound is stated and proved at edge 19
  to cover it. The testbench assertions do not check the loss on edges 1
  to 11, and the crossing's unit bench tests it at every edge instead.
  Pulses closer than 5 core cycles can share one output pulse, which sets
  the same TRIG_STATUS bit, and pulses at least 5 core cycles apart give
  one output pulse each (4 is refuted).
* Every value that OVF_COUNT takes is one that the encoder's count held
  within the last 5 ``clk_fabric`` cycles, never a mix of two, and between
  two loads with both halves up it never goes down. Once both halves have
  been up for 5 fabric cycles it lags the count by at most 5 fabric cycles.
  This proof is bounded at 30 steps, with either reset at any time but
  resets of the encoder's count at least 5 fabric cycles apart, and runs at
  a width of 6 bits for the same reason as the timebase proof.

Requests that meet
------------------

======================================  =======================================
requests                                outcome
======================================  =======================================
window read and funnel write, one word  the read takes the port within 4
                                        cycles, and returns the old or the new
                                        word (order free)
two targets of a group on one entry     handled exactly as if one after the
                                        other, so the second can hit the entry
                                        the first inserted or miss on the entry
                                        it evicted
flush during a drop                     the overflow marker and OVF come
                                        first; the OVF has closed the trace,
                                        so the stop marker only pads
disable with bursts outstanding         every issued burst completes and its
                                        response is collected before FLUSH
                                        reads 0
configuration write while enabled       refused with PSLVERR, nothing changes
out-of-range value                      refused with PSLVERR, nothing changes
enable while not idle                   refused with PSLVERR, nothing changes
HART_EN change while enabled            a set bit starts the hart with an
                                        enable SYNC, a cleared bit stops it;
                                        every change reaches the encoder in
                                        order, however short, because the
                                        crossing waits for the encoder's
                                        answer to the previous one
HART_EN bit set while the hart drains   the hart starts within the enable
                                        windows, and its new frames follow the
                                        earlier ones
start and stop on one block             the block is traced and the trace
                                        stops after it
stop and start on consecutive blocks    trace goes on, with no STOP or SYNC
stop in a dropped group                 the OVF is followed by a STOP, and the
                                        next SYNC has reason start
start in a dropped group                taken by the SYNC of reason overflow
pulse and TRIG_STATUS clear, one cycle  the bit stays set
======================================  =======================================

Ingress decision signals
------------------------

Where a group takes effect depends on synchronizer timing, so the
testbench binds a monitor to each ``sbt_ingress`` and logs these signals
every ``clk_core`` cycle. A group is decided in stage 4, three cycles
after the ingress registers it, and the log gives each decision the cycle
in which its group was presented. The reference model takes the log as
stimulus.

==========================  ================================================
signal                      meaning when high
==========================  ================================================
sbt_ing_present_s4          a group with at least one record is decided
sbt_ing_admit_s4            that group is admitted and traced as the
                            filter allows
sbt_ing_drop_s4             that group is dropped for overflow
sbt_ing_mark_ovf_s4         an overflow marker is injected
sbt_ing_mark_stop_s4        a stop marker is injected
sbt_ing_restart_s1          first cycle after the core domain left reset
sbt_ing_untraced_s4         the group has no traced record and no barrier
==========================  ================================================

A present group that is neither admitted nor dropped arrived while the
hart was disabled and is not traced. The group presented in the cycle in
which the enable rises is not admitted. Groups presented between a
disable and its stop marker, which waits for a credit or for the overflow
marker of a drop, are neither admitted nor dropped, and the trace stays
open until that marker. A group with ``sbt_ing_untraced_s4`` high is never
dropped, and it is admitted during a drop as well. A marker is never
injected in the cycle of an admitted group, so during a drop the overflow
marker waits while such groups are admitted back to back. Within one
cycle the log lists a restart first, then a marker, then the group's
decision.

The testbench also logs each hart's enable as its own APB transfers set
it, so the traced decision is judged without reference to the design. A
group presented while CTRL.EN and the hart's HART_EN bit are set must be
admitted or dropped, and a group presented while either is clear must be
neither. Either outcome is legal in these windows:

* from the APB transfer that changes the enable until 4 ``clk_fabric``
  cycles and then 32 ``clk_core`` cycles after it.
* for an enable that follows a disable, also until 32 core cycles after
  that disable's stop marker. The marker waits while the hart drops, so
  this window has no fixed bound at the ports, and the hart's SYNC of
  reason enable marks where the enable took effect.
* the 32 core cycles after the core domain leaves reset, as under Resets.

Every disable of an enabled hart must be followed by its stop marker,
unless a core-domain reset comes first. The model also works out the
demand of every dropped group from its own filters and start/stop state,
so only the group in an overflow marker's cycle may be dropped without
demand.
