Interface specification
=======================

``sbt_top`` traces the retired instruction flow of NUM_HARTS harts. Every
hart's encoder runs on ``clk_core`` and writes its packets (see the packet
format specification) into its own 1 KB FIFO. The FIFOs cross into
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
stall         out    H               asks hart h to stop retiring
trigger       out    H               comparator trigger, low in this build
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

H is NUM_HARTS. The retire ports, ``stall``, ``trigger`` and
``time_gray`` belong to ``clk_core``. Everything else belongs to
``clk_fabric``. There is no read address or read data channel, because
the writer never reads system memory.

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

When ``stall`` of a hart is high the core must stop presenting records
within two ``clk_core`` cycles, and it may present records in those two
cycles.

Timebase
--------

``time_gray`` is a 64-bit gray-coded count that changes by at most one
code per timebase tick, and a tick is at least two ``clk_core`` cycles
long. One synchronizer brings it into ``clk_core`` and converts it to
binary. The timestamp of a SYNC or TRAP is the converted count when its
group passed the ingress. It lies within 8 ``clk_core`` cycles of the
gray count at the ``rt_*`` ports when the group was presented, and the
timestamps of one hart never decrease.

Registers
---------

APB addresses 0x00000 to 0x00FFF hold the registers and 0x10000 to
0x1FFFF hold the buffer window. The C header ``include/sbt_regs.h`` and
the Verilog include ``sbt_regs.vh`` are generated from the register table
``include/sbt_regs.csv``.

================  ======  ======  =========================================
register          offset  access  fields (bits) and reset value
================  ======  ======  =========================================
ID                0x000   RO      0x5B7E0100
CTRL              0x004   RW      EN (0), SINK_AXI (1), WRAP (2), FLUSH (3)
STATUS            0x008   RO      IDLE (0), FULL (1), WRAPPED (2), ERR (3)
HART_EN           0x00C   RW      MASK (7:0), reset 0
SYNC_PER          0x010   RW      PACKETS (16:0), reset 4096
STALL_LIMIT       0x014   RW      CYCLES (15:0), reset 1024
OVF_SPACE         0x018   RW      WORDS (7:0), reset 32
FUNNEL_WEIGHT     0x01C   RW      4 bits per hart, reset 0
SINK_BASE_LO/HI   0x020   RW      sink base address, reset 0
SINK_SIZE_LO/HI   0x028   RW      sink size in bytes, reset 0x1000
SINK_WPTR_LO/HI   0x030   RO      write offset, as each sink defines it
SINK_IPTR_LO/HI   0x038   RO      offset after the last issued burst
ERR_ADDR_LO/HI    0x040   RO      address of the first failing burst
HART_CFG[h]       0x100   RW      VA (6:0), BMAP (12:7), JTC (17:13),
                  + 4h            RAS (23:18), PRIV (27:24), STALL_EN (28)
OVF_COUNT[h]      0x140   RO      overflow gaps of hart h
                  + 4h
================  ======  ======  =========================================

The reset value of HART_CFG is VA 64, BMAP 32, JTC 0, RAS 0, PRIV 0xF and
STALL_EN 0. PRIV bit p traces blocks of privilege p. FUNNEL_WEIGHT bits
4h+3:4h give hart h a weight of that value plus one frames per round.

Every transfer completes with PSLVERR low, except those below, which
complete with PSLVERR high and change nothing:

* an address that holds no register (including HART_CFG and OVF_COUNT of
  absent harts, 0x01000 to 0x0FFFF, and window addresses at or above
  BUF_BYTES)
* an address whose bits 1:0 are not 0
* a write to a read-only register or to the buffer window
* a write whose PSTRB is not 1111
* a write of HART_CFG[h] while CTRL.EN and HART_EN bit h are both set,
  while a flush is in progress, or while hart h has not drained after its
  enable fell
* a write of SYNC_PER, STALL_LIMIT, OVF_SPACE, FUNNEL_WEIGHT or any
  SINK_BASE or SINK_SIZE half while CTRL.EN is set or a flush is in
  progress
* a value out of range: VA other than 39, 48, 57 or 64, BMAP of 0 or
  above 32, JTC other than 0, 4, 8 or 16, RAS above 32, SYNC_PER below 16
  or above 65536, STALL_LIMIT of 0, OVF_SPACE of 0 or above 128, a
  SINK_BASE_LO or SINK_SIZE_LO with any of bits 11:0 set
* a CTRL write that sets EN while STATUS.IDLE is 0 or a flush is in
  progress, or that sets EN with SINK_AXI set and a sink size of 0
* a CTRL write with EN set while EN is already set that changes SINK_AXI
  or WRAP

A refused read returns 0. HART_EN bits of absent harts read 0 and are
ignored. The register file adds no wait states, so a register transfer
completes in its first access cycle.

Control
-------

A CTRL write that sets EN from 0 starts a trace session. It latches
SINK_AXI, WRAP, SINK_BASE and SINK_SIZE for the session, clears FULL,
WRAPPED and ERR, sets SINK_WPTR and SINK_IPTR to 0 and restarts the
segment sequence number. A hart traces while CTRL.EN and its HART_EN bit
are both set. When its enable rises, the encoder samples HART_CFG[h],
SYNC_PER, STALL_LIMIT and OVF_SPACE, and its first traced record starts
with a SYNC of reason enable.

A CTRL write with FLUSH set, or one that clears EN while EN is set, ends
the session. EN clears at once, and the SINK_AXI and WRAP bits of that
write are ignored. Each enabled hart receives a stop marker, writes its
partial map, its jump count and a STOP (when it had an open trace) and
pads its stream to a frame boundary. When every hart has drained, the
funnel closes the open segment with filler frames and its index frame,
and the sink completes every write. FLUSH then reads 0 and IDLE reads 1.
Clearing one HART_EN bit while EN stays set stops that hart in the same
way, without closing the segment.

STATUS.IDLE is 1 when no trace data is held anywhere in the block, which
counts open maps, jump counts, queues, packer carries, FIFOs, the open
segment and sink writes, and no AXI transaction is outstanding. A hart
whose core domain is in reset counts as drained. A flush of an enabled
hart whose ``clk_core`` is stopped waits until the clock runs again.

Filter
------

A record is traced when PRIV bit ``rt_priv`` is set in its hart's
HART_CFG. When tracing turns off at a record, the encoder sends a STOP
with the next address of the last traced record. When it turns on again,
the first traced record carries a SYNC of reason start.

The address comparators, context comparators and the ``trigger`` outputs
are not part of this build. Their rule is fixed here so that the queue
design does not change when they arrive. Comparators judge every presented
group, whether it is admitted or dropped, because a start, stop or trigger
must not be lost with a dropped group. Credit gates only the encoding
state. A stop that a dropped group requested takes effect after the
overflow marker, so the STOP follows the OVF, and a start requested in a
drop is taken by the SYNC of reason overflow.

Overflow and stall
------------------

Every group passes the ingress of its encoder, which admits it only when
the event queue has a free credit. A group that is not admitted is
dropped whole, and every later group is dropped too, until a cycle in
which the queue has at least two free credits and the FIFO has at least
OVF_SPACE free words. In that cycle the ingress injects an overflow
marker and drops the group presented in it. The encoder then sends its
partial map, its jump count and an OVF, and the next traced record
starts with a SYNC of reason overflow. A drop while the hart has no open
trace sends no OVF, and the next traced record still starts with a SYNC of
reason overflow. OVF_COUNT counts the OVF packets. A disable or flush
that arrives during a drop is taken after the overflow marker.

With STALL_EN set, ``stall`` rises when the free credits fall to 3 or
fewer. It falls when they rise above 3, or after STALL_LIMIT consecutive
cycles high, and after a fall at the limit it stays low until the free
credits rise above 3. Groups that still find no credit are dropped as
above.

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
round robin: each hart in turn, from hart 0 upward, sends up to its weight
plus one frames that are ready, one frame a cycle.

On-chip buffer sink
-------------------

With SINK_AXI clear, segments go to the on-chip buffer of BUF_BYTES, and
SINK_BASE and SINK_SIZE are not used. Segment s of a session occupies
offsets 512s modulo BUF_BYTES. SINK_WPTR holds the offset after the last
segment whose index frame is written, so it advances in steps of 512.
With WRAP set the buffer is circular and WRAPPED is set when SINK_WPTR
returns to 0. With WRAP clear the sink stops when the buffer is full,
sets FULL, and the funnel then discards every frame, so no hart stalls on
a full sink. SINK_WPTR then reads BUF_BYTES.

An APB read of window address 0x10000 + x returns the 32-bit word at byte
offset x of the buffer, little-endian. The window is read-only. A read
takes the buffer port within 4 fabric cycles of its access phase, holding
off one funnel write, and PREADY stays low until then. A read that meets a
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
error starts at the first segment at or after SINK_IPTR and ends at
SINK_WPTR. A disable with bursts outstanding completes them before FLUSH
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
other asynchronously.

A core-domain reset alone clears every encoder and both halves of every
FIFO, discarding the data in them. The registers keep their values. While
it lasts, and until the core domain has left reset, ``stall`` is low, the
retire ports are ignored, and every hart counts as stopped and drained,
so FLUSH and IDLE do not wait on it. After it, the first SYNC of each hart
has reason restart and begins an entry-point frame. This includes the
first session after power-on. A partial packet that
the reset cut is dropped by the decoder at that entry point, and the gap
is marked.

A fabric-domain reset alone clears the registers (so every hart is
disabled), the funnel, the sinks and both halves of every FIFO. The
encoders discard their queues, maps and carries, and hold ``stall`` low.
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
encoder sees its enable low. STATUS.IDLE can read 0 for a few cycles after
a fabric reset. The reset handshake assumes that neither clock runs more
than 2.5 times faster than the other. An APB transfer whose setup phase
falls while the fabric domain is leaving reset waits with PREADY low and
then completes normally.

Requests that meet
------------------

======================================  =======================================
requests                                outcome
======================================  =======================================
APB read of the window and a funnel     the read takes the port within 4
write to the same word                  cycles, and returns the old or the new
                                        word (order free)
two targets of one group on one cache   handled exactly as if one after the
entry                                   other, so the second can hit the entry
                                        the first inserted or miss on the entry
                                        it evicted
flush during a drop                     the overflow marker and OVF come first,
                                        then the stop marker and STOP
disable with bursts outstanding         every issued burst completes and its
                                        response is collected before FLUSH
                                        reads 0
configuration write while enabled       refused with PSLVERR, nothing changes
out-of-range value                      refused with PSLVERR, nothing changes
enable while not idle                   refused with PSLVERR, nothing changes
HART_EN change while enabled            a set bit starts the hart with an
                                        enable SYNC, a cleared bit stops it
======================================  =======================================

Ingress decision signals
------------------------

Where a group takes effect depends on synchronizer timing, so the
testbench binds a monitor to each ``sbt_ingress`` and logs these signals
every ``clk_core`` cycle. The reference model takes the log as stimulus.

==========================  ================================================
signal                      meaning when high
==========================  ================================================
sbt_ing_present_s1          a group with at least one record is decided
sbt_ing_admit_s1            that group is admitted and traced as the
                            filter allows
sbt_ing_drop_s1             that group is dropped for overflow
sbt_ing_mark_ovf_s1         an overflow marker is injected
sbt_ing_mark_stop_s1        a stop marker is injected
sbt_ing_restart_s1          first cycle after the core domain left reset
==========================  ================================================

A present group that is neither admitted nor dropped arrived while the
hart was disabled and is not traced. The group presented in the cycle in
which the enable rises is not admitted. Groups presented between a
disable and its stop marker, which waits for a credit or for the overflow
marker of a drop, are neither admitted nor dropped, and the trace stays
open until that marker. A marker is never injected in the
cycle of an admitted group. Within one cycle the log lists a restart
first, then a marker, then the group's decision.
