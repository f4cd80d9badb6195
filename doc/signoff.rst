Sign-off
========

The block is signed off by make targets that run the stock OpenROAD flow
on ASAP7, Verilator, Icarus and SymbiYosys from a clone of the tree. No
flow output (netlist, layout or log) is committed, so every run starts
from the tree. Every figure below names the make target that measured
it, or says that it was measured outside them, and a run that has not
been made with the present tree says so.

Layout
------

The two-hart build (two harts and a 16 KB buffer) is far past 40,000
cells, so ``make pnr`` lays it out unit by unit from one config and one
SDC. It lays out four units side by side, with one detailed router at a
time (Encoder microarchitecture, section Layout):

* ``make pnr-enc_front``, the encoder front end (``sbt_frontend``,
  ingress to admission) at 600 MHz;
* ``make pnr-enc_data``, the encoder data unit (``sbt_enc_data``, the data
  queue with its macros and the data compressor) at 600 MHz;
* ``make pnr-enc_back``, the encoder back end (``sbt_enc_back``, both
  queues with their macros and the back end to the packer) at 600 MHz;
* ``make pnr-fabric``, the fabric side of the two-hart build (FIFOs,
  funnel, 16 KB buffer, AXI writer, registers, timebase and both reset
  synchronizers) in both clock domains.

Each unit's run is its own sign-off. After routing, every net must be
routed with no router DRC violation, and setup and hold slack must be
non-negative at the slow (WC) and fast (BC) corners. Each clock must
have its specified period, and every port but the clocks and the
supplies must carry a minimum and a maximum delay in the SDC that the
flow wrote, which the check reads back. The configuration ports keep their false paths but get
the boundary delays too. ``make pnr`` fails when any unit fails its
layout or its check, and the other units still run. ``make pnr-top2``
then lays out ``sbt_top`` at two harts with each hart's three encoder
units as hardened blocks through the stock flow's BLOCKS mechanism and
the fabric side at the top level. It is the joined check of the boundary
delays, because the parent's clock tree balances the blocks by their
clock-tree models. ``make pnr-link`` is a quicker check that the joined
build links, through the parent's floorplan. ``make pnr-check UNIT=name
STAGE=stage`` runs the sign-off check of one unit at one stage, also of a
stopped run.

``make pnr-report`` reads the build folder and prints one row for each
unit of ``make pnr``, and one for the two-hart parent when
``PNR_REPORT_UNITS`` names ``top2``. A row gives the stage reached, the
worst setup and hold slack of each clock at each corner, the worst
recovery and removal slack, the router DRC count, cells, macros, area,
utilization, the clock insertion at the flops at each corner, the hold
buffers, run time, peak memory and the source hash of the run. The report
fails on a missing unit, report or section, and on a unit whose sign-off
is not met: a negative slack (the gray bus checks included), a DRC
violation, a run that is not routed or not finished, or a hash that is
not the tree's. The layout table of Sabang-TE (section Layout) holds its
figures. The port delays, the floorplan and the block reuse rules are in
Encoder microarchitecture, section Layout.

Reference pin check
~~~~~~~~~~~~~~~~~~~

Every port delay of a layout unit names as its reference pin the clock pin
of the unit's first flop of that clock by name, with the macros left out.
The behaviour was checked in OpenSTA on a small netlist of three clock
buffers driving two flops, outside the make targets. With an ideal clock
the input's arrival was 0, and once the clock was propagated it moved to
the leaf's insertion, 66.6 ps late and 63.9 ps early. ``write_sdc`` keeps
the reference pin, so every step of the flow reads it.

Runs on the present tree
~~~~~~~~~~~~~~~~~~~~~~~~

The present tree passed ``make synth`` and ``make pnr`` in one build
folder of a clean clone, with every unit laid out from the start. Both
ran pinned to six of the eight cores (``taskset -c 2-7``) with
``FLOW_JOBS=6``, the count that they take by default under that pinning,
so every flow step took six threads. ``make synth`` ran beside the first
steps of ``make pnr`` and held the memory lock shared, and CI runs took
the other two cores. ``make pnr`` laid the four units out side
by side with one detailed router at a time and routed every net of every
unit in 5 h 10 min. Its sign-off check then failed in every unit on the
two supply ports that the power grid adds, which carry no delay. Once the
check left supply ports out of the port delay rule, ``make pnr`` ran
again in the same folder, found each unit's finished run of the tree's
hash and passed every unit's check in 5 min. No layout step ran again,
and the check with a port delay removed from a copy of the data unit's
SDC still fails. The back end's sources are those of its earlier
signed-off layout, and it gave exactly the same slacks, cells, insertion
and hold buffers.

``make pnr-enc_front`` routed the front end with every net routed and no
router DRC violation. It keeps setup +151.3 ps (WC) and +383.4 ps (BC)
and hold +5.1 ps (WC) and +9.4 ps (BC) in clk_core, recovery +218.5 ps
and removal +25.0 ps, and its overflow count port keeps 237.3 ps (WC)
and 328.0 ps (BC) of its gray-bus bound. It has 227 hold buffers and
49,986 cells at 37.8% utilization (8,683 um2). Its flops see 264 to 306
ps (WC) and 157 to 185 ps (BC) of clock insertion. Detailed routing took
58 min from 16,092 violations after the first pass, with a peak of
18,481 MiB.

``make pnr-enc_data`` routed the data unit with every net routed and no
router DRC violation. It keeps setup +105.1 ps (WC) and +355.6 ps (BC)
and hold +18.0 ps (WC) and +12.5 ps (BC) in clk_core, recovery +137.3 ps
and removal +53.8 ps. It has 955 hold buffers and 31,297 cells and 12
macros at 31.8% utilization (6,738 um2). Its flops see 260 to 310 ps
(WC) and 154 to 188 ps (BC) of clock insertion. Detailed routing took
1 h 10 min from 19,620 violations after the first pass, with a peak of
12,857 MiB.

``make pnr-enc_back`` routed the back end with every net routed and no
router DRC violation. It keeps setup +37.5 ps (WC) and +275.4 ps (BC)
and hold +20.4 ps (WC) and +14.4 ps (BC) in clk_core, recovery +141.7 ps
and removal +34.4 ps. It has 2,842 hold buffers and 62,082 cells and 16
macros at 32.0% utilization (11,344 um2). Its flops see 310 to 375 ps
(WC) and 187 to 232 ps (BC) of clock insertion. Detailed routing took
1 h 18 min from 20,808 violations after the first pass, with a peak of
22,528 MiB, the highest of the run.

``make pnr-fabric`` routed the fabric side with every net routed and no
router DRC violation. It keeps setup +171.9 ps (WC) and +392.5 ps (BC)
and hold +58.0 ps (WC) and +15.9 ps (BC) in clk_core, and setup +682.2
ps (WC) and +1,206.7 ps (BC) and hold +57.0 ps (WC) and +0.4 ps (BC) in
clk_fabric. Recovery keeps at least +1,025.0 ps and removal +37.7 ps,
and every gray bus keeps at least 136.5 ps of its bound (the overflow
count at WC). It has 1,000 hold buffers and 50,741 cells and 8 macros at
31.5% utilization (13,070 um2). Its clk_core flops see 161 to 197 ps
(WC) and 94 to 123 ps (BC) of insertion, and its clk_fabric flops 266 to
332 ps and 158 to 210 ps. Detailed routing took 45 min from 9,933
violations after the first pass, with a peak of 19,152 MiB.

Each unit's config repairs hold to 20 ps before routing. With repair to
0, earlier layouts lost a few picoseconds of hold in routing: the fabric side 7.3 ps in clk_core at a
FIFO register file's write data and 4.8 ps in clk_fabric at a register
file's read enable, both at BC, the back end 7.5 ps (WC) at push data
flops of the branch queue and the front end 2.4 ps (WC) at timebase
flops. Each of those pins is fed from a boundary input through a buffer
or gate alone, or sits on a register file whose clock pin sees about 100
ps more insertion than the flops.

Only the detailed route runs with jemalloc preloaded where the system
has it. Under glibc's allocator the back end's detailed router had been
ended by the out-of-memory killer at 24.4 GB in its second pass. With
jemalloc it returns to about 4 GB between batches of workers. The
machine's memory, sampled every second outside the make targets, came
down to 2.4 GB free in the back end's router while a CI run shared the
machine, and that CI run was ended to keep the router running.

Release 1.0 runs
~~~~~~~~~~~~~~~~

Release 1.0's tree, which has no data trace, passed ``make pnr JOBS=7``
in one build folder of a clean clone, with every unit laid out from the
start: the front end in 50 min, the back end in 59 min and the fabric
side in 41 min, 2 h 34 min in all, with a peak of 20.2 GiB in the back
end's detailed router. For its first hour it shared the machine with the
2-core CI run (Continuous integration), and the gate-level encoder runs
took two cores beside the fabric side's layout. Every unit's sign-off
check passed, and ``make pnr-report`` printed all three rows from the
folder. Each unit gave exactly the slacks, cell counts and insertion of
an earlier run of the same sources, and each detailed router took the
same number of passes from the same first count of violations, so the
figures below hold for both.

``make pnr-enc_front`` routed the front end with every net routed and no
router DRC violation. After routing it keeps setup +152.8 ps (WC) and
+381.1 ps (BC) and hold +52.4 ps (WC) and +20.4 ps (BC) in clk_core, and
its overflow count port keeps 236.2 ps (WC) and 327.9 ps (BC) of its
gray-bus bound. No hold buffer was inserted. It has 43,611 cells at 37.6%
utilization (7,402 um2), and its flops see 255 to 298 ps (WC) and 152 to
182 ps (BC) of clock insertion, with the reference pin at 267.0 to 282.8
ps and 160.4 to 170.0 ps. Global routing had no overflow, and detailed
routing needed six passes to reach no violation (13,945 violations after
the first).

``make pnr-enc_back`` routed the back end, in the edge-row floorplan of
Encoder microarchitecture, section Floorplan, with every net routed and
no router DRC violation. After routing it keeps setup +41.5 ps (WC) and
+290.4 ps (BC) and hold +41.3 ps (WC) and +32.0 ps (BC) in clk_core, and
its asynchronous checks keep at least +33.8 ps. No hold buffer was
inserted. It has 47,463 cells and 16 macros at 31.5% utilization (9,642
um2), and its flops see 300 to 358 ps (WC) and 178 to 223 ps (BC) of
clock insertion, with the reference pin at 308.6 to 324.7 ps and 184.4 to
194.5 ps. Global routing had no overflow, and detailed routing reached no
violation after six passes (17,239 violations after the first, 118 after
the fourth).

``make pnr-fabric`` routed the fabric side with every net routed and no
router DRC violation. It keeps setup +171.8 ps (WC) and +395.9 ps (BC)
and hold +61.7 ps (WC) and +24.0 ps (BC) in clk_core, and setup +464.5
ps (WC) and +451.4 ps (BC) and hold +56.7 ps (WC) and +5.2 ps (BC) in
clk_fabric. Every gray bus keeps at least 451.4 ps of its bound. The
clock tree inserted 141 hold buffers. It has 48,052 cells and six
macros at 31.2% utilization (12,475 um2). Its clk_core flops see 144 to
167 ps (WC) and 80 to 98 ps (BC) of insertion, and its clk_fabric flops
266 to 318 ps (WC) and 160 to 198 ps (BC). Detailed routing reached no
violation in its seventh pass (10,544 violations after the first, 9
after the fourth).

Runs with the earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the constraints before release 1.0, every port delay was taken from the
ideal clock edge at the port. The table gives the last run of each unit
under those constraints, as ``make pnr-report`` printed it then. Slacks
are in ps as worst and total negative slack, and the gray bus slacks are
the worst over both corners. The back end's row was stale, because its RTL
and the block settings had changed since the run.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - measurement
     - enc_front
     - enc_back
     - fabric
   * - make target
     - ``make pnr-enc_front``
     - ``make pnr-enc_back``
     - ``make pnr-fabric``
   * - stage reached
     - cts
     - place
     - final
   * - setup WC
     - -27.6/-27.6
     - 121.2/0.0
     - 53.0/0.0
   * - setup BC
     - 217.6/0.0
     - 343.1/0.0
     - 319.8/0.0
   * - hold WC
     - 43.4/0.0
     - 84.1/0.0
     - 43.5/0.0
   * - hold BC
     - -0.1/-0.2
     - 35.5/0.0
     - 3.2/0.0
   * - gray bus maximum delay
     - ovf_port 234.3
     - none
     - ovf 549.0, ovf_port 549.0, rd_ptr 808.2, trig 840.2, wr_ptr 823.4
   * - cells
     - 56,332
     - 41,908
     - 49,966
   * - macros
     - 0
     - 16
     - 6
   * - area
     - 8,311.7 um2
     - 9,165.1 um2
     - 12,595.0 um2
   * - utilization
     - 36.2%
     - 30.2%
     - 31.5%
   * - router DRC
     - not routed
     - not routed
     - 0
   * - run time
     - 0:37:41
     - 0:12:30
     - 0:35:12
   * - peak memory
     - 1,425 MiB
     - 1,010 MiB
     - 18,854 MiB

The fabric side was signed off under those constraints, and neither
encoder unit was routed (Design review, C10 and R23 to R25).

Synthesis before placement
--------------------------

Slacks are at the slow corner (WC) and the fast corner (BC), with
clk_core at 1.667 ns and clk_fabric at 2.5 ns. Every path before
placement must keep 15% of its period (250 ps in clk_core, 375 ps in
clk_fabric) as a margin for layout. Every row below was run on the
present tree, in the build folder of its ``make pnr`` run, beside the
layouts' first steps. Cells are ASAP7 cells without the macros, and the
clk_fabric rows of ``make synth-fabric`` leave out the gray ports, which
are given below.

.. list-table::
   :header-rows: 1
   :widths: 30 18 13 13 13 13

   * - run
     - cells
     - setup WC
     - setup BC
     - hold WC
     - hold BC
   * - ``make synth``, clk_core
     - 1,028,894 and 256 macros
     - +249.3 ps
     - +989.7 ps
     - +66.9 ps
     - +11.3 ps
   * - ``make synth``, clk_fabric
     -
     - +973.8 ps
     - +1,376.6 ps
     - +66.9 ps
     - +28.3 ps
   * - ``make synth-encoder``, flattened
     - 118,643 and 28 macros
     - +249.3 ps
     - +489.1 ps
     - +67.2 ps
     - +13.5 ps
   * - ``make synth-enc_front``
     - 44,470
     - +260.6 ps
     - +432.7 ps
     - +67.2 ps
     - +30.8 ps
   * - ``make synth-enc_data``
     - 24,836 and 12 macros
     - +152.1 ps
     - +375.1 ps
     - +71.5 ps
     - +14.3 ps
   * - ``make synth-enc_back``
     - 52,375 and 16 macros
     - +99.6 ps
     - +355.9 ps
     - +80.3 ps
     - +37.6 ps
   * - ``make synth-fabric``, clk_core
     - 42,287 and 8 macros
     - +256.2 ps
     - +429.7 ps
     - +66.9 ps
     - +28.3 ps
   * - ``make synth-fabric``, clk_fabric
     -
     - +1,060.3 ps
     - +1,425.1 ps
     - +66.9 ps
     - +8.8 ps

``make synth`` passed its check, which judges every row as Encoder
microarchitecture, section Synthesis, describes. It synthesized the
flattened encoder once (118,643 cells in each of the eight) and the rest
of the block (79,750 cells and 32 macros), and linked and timed 1,029,150
instances. The whole target took 18 min 28 s of wall time beside ``make
synth-encoder`` and the layouts' first steps, with a peak of 5.4 GiB.
Its check took 519 s of it. Its worst clk_core path is the front end's sync count
path of the flattened encoder, from ``sbt_syn_tcl_s7`` to
``sbt_syn_pend_set_q``, 0.7 ps under the margin (known issues). Outside
the encoders clk_core keeps +292.0 ps (WC) and +1,023.4 ps (BC). The
paths under a maximum delay to data pins and outputs keep +11.3 ps at WC, on the 1,000 ps
crossing bound from the fabric's copy of HART_CFG into the filter's
compare decision (known issues), and every gray bus keeps at least
370.0 ps of its bound (the timestamp at WC).

A boundary input's minimum delay is 0, so its hold buffers come with the
clock tree, and the unit rows print the worst hold with the input ports
for reference only (-18.9 ps in the front end and the data unit and
-50.0 ps in the back end at WC). The data unit's worst setup path runs
from ``dp_take`` into the data compressor's credit count, and the back
end's from ``dp_push`` into its data packet count, both under the 250 ps
margin (known issues). The front end's overflow count port keeps 255.2
ps (WC) of its gray-bus bound. The fabric side holds the timebase and
both reset synchronizers, and its eight macros are the four
``fakeregfile_64x64`` of its two FIFOs and the four buffer RAMs. Its
tightest clk_fabric paths are the overflow count and timestamp gray buses
from their ports to their synchronizer flops. Each keeps 370.0 ps of the
400 ps port bound, which is the unit's share of the 1,000 ps gray bound
(known issues). The fabric's
worst hold path runs from the funnel's segment data into the buffer RAM,
+8.8 ps at BC.

The encoder's units below are ASAP7 cells from ``make synth-encoder`` on
the present tree. The target maps the encoder once with every unit kept
as a module of its own and counts each unit's own logic. No optimization
crosses a kept boundary, so this netlist is larger than the flattened one,
and its clk_core setup (+194.3 ps at WC) is printed for reference only.
The budgets are the project's per-unit cell budgets, and the data path's
budget of 30,000 covers the data unit. The release 1.0 column is the same
run on the tree before the data trace.

==================================  ===========  ===========  ========
unit                                ASAP7 cells  release 1.0  budget
==================================  ===========  ===========  ========
front-end unit wrapper              1,309        997          30,000
ingress                             3,026        2,794        30,000
memory records (sbt_items)          3,258        none         30,000
filter and comparators              10,396       9,251        30,000
sync control (sbt_sync)             7,311        7,576        30,000
sync counters (sbt_sync_count)      4,105        3,961        30,000
return stack                        15,330       15,343       15,000
bitmap merger                       1,064        1,060        30,000
main and barrier queues             7,930        7,921        15,000
back-end control                    5,968        5,622        30,000
address compressor                  5,932        5,919        30,000
jump-target cache                   9,688        9,410        30,000
packet former                       11,006       8,487        25,000
byte packer                         2,990        3,188        30,000
back-end unit and encoder wrapper   9,724        1,007        30,000
data queue (sbt_dq)                 4,119        none         30,000
data compressor (sbt_dcmp)          20,791       none         30,000
data unit whole (sbt_enc_data)      24,955       none         30,000
whole encoder, units kept           123,992      81,536       120,000
==================================  ===========  ===========  ========

The figures leave out the macros (16 ``fakeregfile_64x64`` for the main
and barrier queues, 8 for the data queue and 4 for the data compressor's
payloads). The back-end unit's own logic is mostly the data
packet output queue, 16 entries of 77 bits in flops, and its release 1.0
figure is the whole encoder less the units listed. ``make synth-encoder``
exits non-zero because the return stack and the whole encoder are over
their budgets (known issues).

Gate-level simulation
---------------------

``make gls`` runs the encoder alone on three replays. The first is sv48
with the FIFO always read and data trace off. The second is the sv39_upper
program at VA 39, BMAP 1, no cache or return stack, in stall mode, where
the FIFO reader holds until stall rises and the core model honours stall.
The third is data_walk at sv48 with loads and stores traced through a
16-entry table and the FIFO always read. It then runs the two-hart build
with the fabric netlist and, for both harts, the encoder as its three unit
netlists inside the RTL wrapper ``sbt_encoder``, twice. The buffer run
replays 1,000 groups a hart, with hart 0 tracing loads and stores through
a 16-entry table and hart 1 loads with no table. The AXI run has W ready
gaps, random response latency and one SLVERR, checks STATUS.ERR,
ERR_ADDR, SINK_WPTR and SINK_IPTR, and traces stores on both harts through
tables of 4 and 8 entries. Between them the fabric runs take every data
mode and table size. No encoder unit runs from its RTL, and a unit
without a netlist fails the build.

No netlist is committed, so a gate-level run takes each netlist from the
build folder. A netlist counts as routed only when it is the final
netlist of a layout whose stamp names the tree's hash and a finished run,
and the unit's sign-off report, written after that stamp, says that the
checks passed. A routed netlist that fails this rule is still simulated
and counted as stale, and the synthesized netlist is taken only where the
build folder holds no routed one. The result line names the kind of each
netlist, and a fabric run's line says when it is not the routed
sign-off. The sign-off needs the two fabric runs on the routed
netlists of all four units.

The runs use Icarus from X with the platform's own cell models, because
Icarus drives the delayed nets of their timing checks as copies of the
pins. Physical-only cells without a model get empty modules written at
build time. The bench initializes nothing inside the design. It fails if
a flop with a reset pin is X in the reset or after it, or a control output
is X after reset, and it compares each hart's stream with the model byte
for byte. Each run also finds a byte changed on purpose.

The cells have no SDF, so every buffer and gate switches at zero delay.
The build compiles a copy of the sequential models
(``dv/gls/gls_flop_delay.py``) in which every flop and latch output
changes 10 ps after its clock edge, while the clock gates and the
combinational cells keep zero delay. Each edge therefore reaches every
level of a routed clock tree before the first flop output changes (Design
review, R32). Two faults planted on copies of release 1.0's routed
back-end netlist, outside the make targets, fail the sv48 replay with
these models: a flop's D pin tied to another bit's net (a stream byte
differs from the model) and a flop's clock pin tied low (FIFO write data
unknown from 150.8 ns).

On the routed netlists of this tree's ``make pnr`` build folder, ``make
-j4 gls`` passed in 35 min 48 s, beside a CI run on the other two cores,
with every result line naming the four units routed. Every stream
equalled the model, every changed byte was found, and no flop with a
reset pin was X before the first clock edge or at the release.

==============  ==========  ==============================================
run             simulation  result
==============  ==========  ==============================================
sv48 replay     337 s       3,000 groups, 1,104 bytes, 1,706 reset flops
                            known
sv39 stall      205 s       1,220 groups, 1,680 bytes, stall raised 5
                            times, 396 groups deferred, FIFO full for 788
                            cycles
data replay     353 s       3,000 groups of data_walk, 3,696 memory
                            records, 2,800 bytes
fabric buffer   2,116 s     1,000 groups a hart, 3,024 and 128 bytes,
                            6,314 reset flops known
fabric AXI      749 s       2,000 groups a hart, SLVERR on burst 16,
                            STATUS 0x9, ERR_ADDR 0x8_0000_1000, 2,368 and
                            1,600 bytes up to the error, 6,314 reset
                            flops known
==============  ==========  ==============================================

The flattened encoder netlist of this tree's ``make synth`` also passed
the data replay (``make gls-encoder-data GLS_ENCODER_MODE=flat``, 334 s,
2,800 bytes), where an earlier flattened netlist had failed on an X in
the former's data count (known issues).

On the routed netlists of release 1.0's ``make pnr`` build folder, the
four runs of ``make gls`` passed, run as ``make -j2 gls-encoder-sv48
gls-encoder-sv39`` beside the fabric side's layout (4 min) and ``make -j2
gls-fabric-buffer gls-fabric-axi`` after it (26 min, peak 2.0 GiB). Every
result line named each netlist routed, every stream equalled the model,
every changed byte was found, and no flop with a reset pin was X before
the first edge or at the release.

==============  ==========  ==============================================
run             simulation  result
==============  ==========  ==============================================
sv48 replay     226 s       3,000 groups, 1,100 reset flops known
sv39 stall      141 s       1,218 groups, stall raised 5 times, 394 groups
                            deferred, FIFO full for 785 cycles
fabric buffer   1,538 s     3,000 groups a hart, 4,834 reset flops known
fabric AXI      721 s       2,000 groups a hart, SLVERR on burst 8, STATUS
                            0x9, ERR_ADDR 0x8_0000_0800, 4,834 reset flops
                            known
==============  ==========  ==============================================

On the synthesized netlists of release 1.0's RTL, with the delayed models,
the four runs passed as well: the sv48 replay (3,000 groups, 1,099 reset
flops known), the sv39 stall run (1,218 groups), the fabric buffer run
(3,000 groups a hart, 4,834 reset flops known) and the AXI run with SLVERR
(STATUS 0x9, ERR_ADDR 0x8_0000_0800), every stream equal to the model and
every changed byte found. These were run as the single targets, not as one
``make gls``. ``make gls`` needs the flattened encoder netlist of ``make
synth-encoder_flat`` and the unit syntheses where a unit has no routed
netlist, and says so when they are missing.

Tests of the mends
------------------

Each test added for a fault of the filter's configuration or of the FIFO
was run on a copy of the present tree in which only the mend's RTL was
taken back, outside the make targets, and on the present tree with
``make test TEST=name SEED=n`` or ``make unit-frontend``. The filter copy
takes back ``sbt_filter.v`` and ``sbt_frontend.v``, so the filter loads
its VA at the ingress's enable edge and reads the comparator registers
live. The FIFO copy takes back the single 128x64 register file a hart,
with the FIFO checker that goes with it. Every test fails on its copy and
passes on the present tree.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - test
     - first failure without the mend
     - present tree
   * - cmp_first_groups, seed 301
     - hart 0, no trigger pulse in cycle 1149 for the group of cycle 1145
       (six of the eight harts fail)
     - pass
   * - reset_fabric_restart, seed 302
     - hart 0, first SYNC header 0x15 (reason enable) where the model
       expects 0x55 (restart)
     - pass
   * - enc_cfg_hold_empty, seed 302
     - 6 words written while the include range was empty, and the second
       session opens with 0x15
     - pass
   * - enc_cfg_hold, seeds 301 and 308
     - a trigger pulse missing (301), a PMAP of 0x012c where the model
       has 0x0202 (308)
     - pass
   * - unit-frontend
     - 4 of 31 cases fail: the comparator at the new VA from the first
       judged group, the comparators held while the registers clear (lead
       0 and 12), and the comparator sampled again after a core reset
     - 31 pass
   * - funnel_weights, seed 303
     - every hart off its share by more than 2 points: 20, 20 and 10% a
       hart for 61.5, 15.4 and 3.85%
     - pass
   * - funnel_weights_two, seed 304
     - 50% and 50% for 80% and 20%
     - pass
   * - reenable_backlog, seed 331
     - hart 7's SYNC of reason enable at the group of cycle 5498, after
       windows that closed at cycle 2036 (HART_EN written at 1998)
     - pass, SYNC at the group of cycle 2004
   * - dt_disable_during_drop, seed 218
     - hart 1, the group of cycle 3981 not traced although the hart was
       enabled at cycle 3928, and 488 more
     - pass
   * - make formal-fifo, prove task
     - a_enable_progress fails at step 67, and the cover of a request
       rising while the FIFO holds words is unreachable
     - pass

The last three rows take back only ``sbt_enc_fifo.v``, whose enable
handshake then waits for the FIFO to be read out. The handshake now waits
only for the front end to stop (``enc_idle_front``), so the queued entries
of the earlier session no longer hold back the enable either.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - test
     - with the handshake waiting for ``enc_idle``
     - with ``enc_idle_front``
   * - reenable_full_queues, seed 321
     - hart 7's SYNC of reason enable 7,090 core cycles after the enable
       windows, 7,089 groups not traced
     - pass (seeds 321 to 326)
   * - reenable_stall_backlog, seeds 1 to 6 and 341
     - SYNC 1,147 to 1,368 core cycles after the windows, against the
       test's bound of 400
     - pass (seeds 1, 2 and 341)

Tests of a planted register fault
---------------------------------

The fault below passed every test of the CI list, so ``ctrl_writes`` and
the CTRL case of ``unit-regs`` were added for it. It is a deliberate test
bug in ``sbt_regs.v``, applied only to a copy of the present tree outside
the make targets. The condition that picks the checks of a CTRL write
that sets EN from 0 reads ``||`` for ``&&``, so a write with EN set while
EN is set, or any write while EN is clear, is judged as an enable. Before
the new tests, ``unit-regs`` and ``cfg_while_enabled`` (seed 21),
``flush_sequence`` (28), ``debugger_bringup`` (45) and
``flush_core_stopped`` (38) all passed on the faulty copy. The fault is
not a row of the mutant table, which holds drawn rows only, so CI runs
the two tests but not the fault.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - first failure on the faulty copy
     - present tree
   * - ctrl_writes, seed 321
     - disabled and idle with a sink size of 0, a write of SINK_AXI
       refused. Each other case fails as well: with EN set and no hart
       enabled, changes of SINK_AXI or WRAP accepted; in traffic, EN|WRAP
       refused in every round; during a flush, a write of 0 refused
     - pass
   * - unit-regs
     - eight harts, seed 1, 148 errors, the first a write of SINK_AXI
       refused while disabled with a sink size of 0
     - 9 runs pass

Coverage, proofs and mutants
----------------------------

``make coverage`` measures lines and branches of ``rtl/`` over the CI
list, with the cover points of the checkers. In the CI run of the present
tree (Continuous integration) it reached lines 781 of 782 (99.9%) and
branches 689 of 692 (99.6%). Every one of the 59 cover points is reached,
the 22 range points of the configuration sweep among them, which include
each data mode and each table size. The packer's pad request against a
carry above 24 bytes is reached by the packer bench, whose data is
merged, so only the macro simulation models are waived. Verilator counts
statements and branch arms of procedural blocks, so continuous
assignments have no points of their own.

``make formal`` proves the following:

* the crossings (``make formal-fifo``, ``formal-timebase``,
  ``formal-pulse`` and ``formal-count``), each over its clock-ratio range
  by a tick-ratio monitor, with the properties and bounds that Interface
  specification, section Clock crossings, gives;
* funnel order, layout, progress, flush, discard, session start and the
  weighted turns against a reference arbiter by k-induction (depth 3);
* the AXI writer rules by k-induction (depth 6) with its cover;
* the former's interval rule (``make formal-former``) with data trace
  on: token k is taken before barrier k is written and nothing past it is
  taken before then, unbounded by PDR; every data byte is sent inside its
  own interval, empty intervals included, bounded to depth 10; no data
  packet is lost, duplicated or reordered, bounded to depth 12; and a
  token that may be taken is taken within 12 packer-ready cycles,
  bounded to depth 18. A cover reaches every barrier kind, an empty
  interval and an aligned SYNC after data, and the same rules run as SVA
  in the former's unit test and at the top level;
* the 15 mutant rows marked equivalent, by eqy or by SymbiYosys miters of
  the original and the mutated unit from one reset, with the targets that
  Mutants, section Equivalence proofs, lists;
* the lag proof and the difference cover of the waived M094 (``make
  formal-miter-m094-lag``, ``make formal-miter-m094``) and the FIFO's
  reset lemma (``make formal-lemma-fifo-reset``).

``make mutants`` runs every row of the mutant table
(``dv/mutants/mutants.csv``). These rows are deliberate test bugs, each
applied only to a copy of the RTL. The table has 115 rows. 99 are killed,
15 are proved equivalent (M004, M017, M040, M048, M053, M060, M066, M074,
M075, M079, M085, M100, M104, M116, M118), 1 is waived (M094) and none
survives, each with its reason in the table's note column. Mutants,
section Rows that left the table, lists the rows that it does not hold.
The rows from M103 on were drawn on the data unit and on the lines
that the data trace added or changed. M074, M075 and M104 change an idle
or clear flop only in the first cycle after a core reset, M116 and M118 a
front-end flop that nothing reads until the same reset has passed, and
M085 a timestamp of a cycle in which no hart can trace. Their miters
prove every output equal from one reset. The waived M094 differs only in
a reset bridge that comes up one cycle later, within the restart bound,
which no legal test can tell apart.

The table's status column holds the outcome that the mutant script wrote
the last time it was run with its record option, which no make target
passes, except that a row marked equivalent or waived keeps that status
when its test passes. ``make mutants`` writes the outcomes of each run to
a results file in the build folder and leaves the table as it is. CI runs
every row and prints the counts by outcome, with the bench builds on a
compiler cache so that a copy compiles only the files its fault changed,
and its run of the present tree gave the counts above. The proof targets
run in ``make formal``.

Top-level test limits
---------------------

``enable_midloop`` traces harts 0 to 4 only. With seed 15 (``make test
TEST=enable_midloop SEED=15``) the programs of harts 5 to 7 end before
their enables, so their sim.log lines read "no group presented while
enabled, so not decoded" (hart 7's last group is at core cycle 4,110 in
its record file).

Each ``cmp_*`` run of the CI list (``make test``) spends 85 to 93% of its
simulated time reading a 36 to 64 KB sink image back through the APB
window, at about 6 fabric cycles a word with every encoder and checker
evaluated, so each takes 11 to 46 s of processor time.

Measured programs
-----------------

``make stats`` encodes the eight replay programs with the model at
SYNC_PER 4096, VA 48, BMAP 32, JTC 16 and RAS 32. The geometric mean is
0.382 bits per retired instruction.

================  ============  =====  ==========
program           instructions  bytes  bits/instr
================  ============  =====  ==========
interp_switch     54,052        3,104  0.459
interp_table      71,101        3,520  0.396
sort_quick        56,697        1,760  0.248
sort_merge        65,772        1,936  0.235
recur_fib         47,231        784    0.133
recur_tree        54,754        1,712  0.250
sys_write         53,928        6,464  0.959
sys_counter       38,119        6,400  1.343
================  ============  =====  ==========

Command lines
-------------

The replay programs are built with ``gcc-riscv64-unknown-elf`` and run on
Spike, taken from the PyPI package ``spike``. That package ships a
complete Spike executable beside its Python bindings, so the commit logs
are Spike's own ``--log-commits`` output and no QEMU conversion is needed.
``make progs commits`` builds the programs into ``build/prog/`` and
installs Spike into ``build/tools/`` on first use. Spike calls ``dtc``
(Debian package ``device-tree-compiler``) at every start.

The flow from a program to a decoded sink runs from the repository root
in this form::

   make progs commits
   python3 dv/scripts/commits.py --spike build/tools/spike/riscv/data/bin/spike -o interp.commits build/prog/interp_switch.elf
   python3 model/sbt_model.py encode --commits interp.commits --cfg dv/tests/cases/cfg/sv48.json > interp.pkt
   make test TEST=bmap_straddle SEED=11
   make test TEST=debugger_bringup SEED=45
   python3 model/sbt_model.py decode --elf build/prog/interp_switch.elf --trace build/tb/debugger_bringup_45/sink.bin --check interp.commits

The second line stands in for ``spike --isa=rv64gcv --log-commits
prog/interp.elf 2> interp.commits``. ``dv/scripts/commits.py`` runs
exactly that Spike command (with ``-p1``) and keeps the log from the ELF
entry point to the store to ``tohost``. Spike's own log begins with five
boot ROM instructions that are not in the ELF and ends in the halt loop,
so a stream encoded from it cannot be decoded (the decoder stops with no
code at 0x1000). The programs are rv64gc code, and
their logs are the same under ``--isa=rv64gcv`` and ``--isa=rv64gc``.

``encode`` prints the instruction count, the stream bytes and the bits per
instruction (54,052, 3,104 and 0.459 here). A test leaves its files in
``build/tb/<test>_<seed>/``, the sink image as ``sink.bin``. The first run
builds ``tb_top`` (2.5 to 7 minutes with ``JOBS=2`` on a shared 8-core
machine, depending on its load). ``bmap_straddle`` drives synthetic groups
rather than a program, so its sink is compared with the model byte for
byte but cannot be decoded against an ELF. The decode is therefore run on
the sink of ``debugger_bringup``, whose hart 0 replays ``interp_switch``.
The decoder checks 54,036 of its 54,052 PCs, because the first two groups
retire inside the enable window and are not traced, and ``--hart``
selects another hart.

``debugger_bringup`` brings the block up over the APB BFM into system
memory with this debugger sequence::

   wr SBT_SINK_BASE 0x8_0000_0000; wr SBT_SINK_SIZE 0x0100_0000
   wr SBT_HART_CFG[0..7] VA=48 BMAP=32 JTC=16 RAS=32
   wr SBT_SYNC_PER 4096; wr SBT_CTRL EN|SINK_AXI|WRAP
   ... wr SBT_CTRL FLUSH; poll SBT_STATUS.IDLE; rd SBT_SINK_WPTR

Each HART_CFG write is 0x0F821030, which keeps PRIV at its reset value
0xF. A word of the four named fields alone has PRIV 0, which is accepted
and traces nothing. SINK_BASE, SINK_SIZE and SINK_WPTR are each two
32-bit registers (``_LO`` and ``_HI``), written or read low half first.
HART_EN resets with one bit set for each present hart (Interface
specification, section Registers), so the sequence traces every hart
without a write of HART_EN. Every hart replays one program whole, and
each hart's stream is compared with the model byte for byte and decoded.

Continuous integration
----------------------

``.ci/run`` installs the RISC-V compiler with picolibc, ``dtc``,
``ccache`` and ``pytest`` and calls ``make ci``, which expects the other
tools on the path (Sabang-TE, section Running the tests).
All steps share one job server with a slot for each core, so the proofs,
the bench compiles and the mutant copies never run more jobs than there
are cores, and the FIFO proof and the longest top-level runs start first.
The test step builds the two benches once with coverage counters. The
coverage step then builds the packer bench again with coverage counters,
reruns its seeds and merges their data with that of the test step. The
unit tests are a step of their own, built without optimization, and the
mutant step takes their results as its unchanged runs.
``build/ci_summary.txt`` lists the wall time and processor time of each
step.

Each run below is ``.ci/run`` on a clean clone with an empty HOME,
pinned to two cores (``taskset -c 0,1``) while the layouts or the
gate-level runs held the other six. The first run, of the tree before the
gate-level fabric bench was formatted, ran every step to its end, all 115
mutant rows among them. Its lint step
failed on the format check of that bench and every other step passed.
The second run, of the present tree's RTL and testbench, passed
every step but the mutants, which a memory guard outside the make
targets ended partway through so that the back end's detailed router,
near its peak of 22,528 MiB, kept the machine. The third run, of the
same tree, passed every step, with 110 top-level and encoder runs, 573
model tests, every unit bench, the proofs and all 115 mutant rows, and
it gives the coverage and mutant figures of this tree (section Coverage,
proofs and mutants). It ran beside the end of ``make pnr`` and beside
``make gls``. No run of this tree was timed on 8 cores. Release 1.0's 2-core run took 49.7 minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - run
     - wall time
     - processor time
     - steps, wall and processor time
   * - first, 2 cores
     - 106.2 minutes
     - 12,479 s
     - formal 2,299 s and 2,291 s, test 3,254 s and 3,394 s, units 559 s
       and 556 s, mutants 3,253 s and 6,148 s, elab 41 s, lint 25 s
       (failed, see above), coverage 23 s
   * - second, 2 cores
     - ended in the mutants
     -
     - formal 2,359 s, test 3,425 s, units 570 s, elab 32 s, lint 18 s,
       coverage 28 s, all passed
   * - third, 2 cores
     - 94.8 minutes
     - 11,201 s
     - formal 2,277 s and 2,273 s, test 3,152 s and 3,287 s, units 538 s
       and 536 s, mutants 2,663 s and 5,024 s, elab 34 s, lint 20 s,
       coverage 25 s, all passed
