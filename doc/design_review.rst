Design review
=============

We review the design by working concrete cases through it, such as two
requests on one state, a full queue, or an error or reset in
mid-operation, and by recomputing its budgets. Each row is a fault shown
by a failing case. The first two reviews worked through the plan before
the RTL of that part was written, and the review of the encoder storage
revision worked through the revised design before the RTL was changed.
The later reviews also read the RTL, the flow files and the runs as
built. The last two columns give the test or run that covers the case
and its result with the present tree. Where a result comes from a run of
an earlier tree (release 1.0's, which has no data trace, or the tree
before the held filter configuration), the cell or its section says so. A
run that has not been made says so, and the case is then also among the
known issues (Sabang-TE, section Known issues).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R1
     - A group at BMAP=1 and VA=64 with an overflow marker, a context change, a trap and an indirect jump needs far more than the two former cycles first allowed, and a 21 to 24 byte sync never fits a 16-byte carry.
     - high
     - The former hands bytes to the packer, 16 a cycle with packets sliced, into a carry of at least 24 bytes. Packet format (section Largest group) states the largest group.
     - largest_group, enc_largest_group
     - passing in CI
   * - R2
     - With the FIFO held full, stall mode still dropped groups, because the queue was shallower than the front end and the stall threshold was always true.
     - high
     - Credit-based admission, a queue deeper than the groups in flight, and stall raised on free credits.
     - stall_limit, enc_stall_limit, enc_stall_two_traps
     - passing in CI, no drop before STALL_LIMIT
   * - R3
     - Groups dropped after the merger lost bits that had already been folded into the map, and a disable during a drop produced no overflow packet.
     - high
     - Groups are dropped whole at the ingress before any state, and the overflow marker is injected ahead of any disable or flush marker.
     - overflow_open_map, disable_during_drop, overflow_in_sync, enc_overflow_open_map
     - passing in CI
   * - R4
     - FLUSH drained the queues but left the open map in the merger, so the last branches before a hang were missing.
     - high
     - FLUSH reaches each encoder as a stop marker, which writes the partial map. IDLE counts open maps.
     - flush_open_map
     - passing in CI, decoded to the last retired PC
   * - R5
     - In a wrapped buffer nothing located a packet boundary, so nothing could be decoded.
     - high
     - Aligned syncs start frames and are flagged in the index frame of each segment.
     - wrap_decode, axi_wrap_decode
     - passing in CI, decoded from the write pointer
   * - R6
     - A core reset in mid-segment cut a sync, and the restart could only be marked at the hart's first frame of the segment.
     - high
     - A restart is an entry-point frame whose sync has reason restart, and the decoder drops a partial packet at an entry point.
     - reset_core, reset_fabric, reset_fabric_trace, reset_core_first_access, reset_fabric_restart (reset_fabric also makes an APB access while the fabric domain leaves reset)
     - passing in CI. The cores are held from a few cycles before each reset, except in reset_fabric_restart, whose hart traces nothing before it (known issues)
   * - R7
     - FLUSH with the core domain in reset waited forever for an acknowledge.
     - high
     - A hart whose core domain is in reset counts as drained.
     - reset_core, flush_core_stopped_reset
     - passing in CI
   * - R8
     - A reset asserted asynchronously into the other domain's FIFO half made a metastable empty flag.
     - high
     - Reset state crosses as a synchronized level, the neighbour masks the port and then clears its half synchronously.
     - reset_core and reset_fabric with their ratio_low and ratio_high runs (clock ratios 0.4 and 2.5), make formal-fifo
     - passing in CI. Proved unbounded over the ratios 0.4 to 2.5
   * - R9
     - The model could not know where an enable, flush or drop took effect, so a byte compare diverged after the first such event.
     - medium
     - A monitor bound at the ingress logs the decisions, which the model takes as stimulus.
     - enable_midloop and every top-level compare
     - passing in CI
   * - R10
     - The jump-target cache loop was about 18 gate levels, too slow for 600 MHz.
     - medium
     - Compare one stage ahead of the insert loop and correct with the previous group's inserts and evictions.
     - make synth-encoder
     - met. In this tree's make synth-encoder the three worst clk_core endpoints of the flattened encoder, +249.3 to +264.0 ps at the slow corner before placement, are all in the front end, so the cache keeps more (+5.6 ps in the first build)
   * - R11
     - A syscall costs about 30 bytes, so the 0.8 bits per instruction target was at risk.
     - medium
     - The trap and its sync share one packet, and a cache hit is one byte. The format was measured against the eight programs.
     - make stats
     - met, 0.382 bits per retired instruction
   * - R12
     - A 64x64 FIFO is exactly 4,096 bits and would become flops, and the two-hart build was past the whole-block layout limit.
     - medium
     - Register-file macros for every FIFO (two 64x64 a hart, banked by word parity), and layout unit by unit from one config.
     - make synth-fabric, make synth, make pnr
     - met for the FIFO, which is two 64x64 register-file macros a hart (section Review of the banked FIFO). make synth times 1,029,150 instances at full size on this tree. This tree's make pnr routed and signed off all four units in one build folder, as release 1.0's did its three

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - S1
     - A syscall loop trapping every 50 packets reset the periodic counter at every trap, so no aligned sync was ever sent and a wrapped buffer held no entry point for that hart.
     - high
     - Only aligned syncs clear the packet counter. Trap and context syncs still clear the stack, the cache and the reference.
     - trap_storm_entry
     - passing in CI. The check allows (SYNC_PER + 60) x 33 / 16 + 2 frames between entry points, nearly two sync periods (known issues)
   * - S2
     - The FLUSH, poll IDLE, read WPTR sequence of a debugger either redirected the drain to the other sink, was refused, or never reached IDLE because the harts kept running.
     - high
     - A FLUSH write clears EN and drains. Sink selection, WRAP, base and size are latched at enable, and an enable is refused until IDLE.
     - flush_sequence, cfg_while_enabled, debugger_bringup
     - passing in CI
   * - S3
     - After an error in a wrapped system-memory buffer, reading from WPTR gave the newest trace first and joined it to older trace without a gap.
     - high
     - SINK_IPTR holds the offset after the last issued burst, and a decoder starts at the first segment at or after it and ends with the last whole segment at or before SINK_WPTR.
     - axi_wrap_error (byte compare and decode), axi_wrap_reset_core
     - passing in CI
   * - S4
     - A stop or start matched by a comparator in a dropped group was lost.
     - medium
     - Comparators judge every presented group, a stop in a dropped group is sent after the overflow packet, and a start in a drop is taken by the overflow SYNC.
     - cmp_drop, make model-test (comparators)
     - passing
   * - S5
     - A wait loop closed by a direct jump and ended by an interrupt was decoded as one pass, with no gap marked.
     - high
     - A JCOUNT packet before each barrier gives the number of direct jumps since the last bit or target.
     - make model-test (jump count), and the recur and syscall programs of every top-level test
     - passing
   * - S6
     - The event queue left three free credits at full rate, so stall mode stalled with an empty FIFO and a long group dropped groups.
     - medium
     - The queue holds 32 groups, which adds the 17-cycle packer backlog of the largest group (133 bytes at 8 bytes a cycle), and stall rises on the thresholds of the interface specification.
     - largest_group, stall_limit, bandwidth_axi
     - passing in CI, no overflow at 4.84 GB/s

Review of the encoder storage revision
--------------------------------------

The first encoder build mapped to about 307,000 cells, so the event queue
and the back end were redesigned around a narrow main entry and a barrier
queue, as Encoder microarchitecture (sections Main entry and Barrier
payload) describes. Cases were worked through the revised design in the
same way before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R13
     - The event queue held four whole lane slots of about 1,130 bits in 32 entries of flops, split into field arrays, and the back end copied whole entries down four stages, so the encoder mapped to about 307,000 cells and the full-size synthesis did not finish.
     - high
     - A 206-bit main entry of lane control, two target slots and the first map, a barrier queue of 189-bit payloads, both in register-file macros, stages that register only what later stages read, a former that builds one pass at a time and a return stack that reads only the top two entries.
     - make synth-encoder, make synth
     - met flattened, not met with the units kept. This tree's make synth-encoder gives 118,643 cells flattened and 123,992 with the units kept against 120,000, and the return stack (15,330 against 15,000) is over its budget (known issues). The data unit (24,955 against 30,000) is within its own. make synth times the full size with 118,643 cells in each encoder. Release 1.0 had 77,198 instances flattened and 81,536 cells with the units kept, with only the return stack over its budget
   * - R14
     - In the largest group a TRAP's epc must be compressed against the address of a context SYNC earlier in the same group, and an indirect target against the TRAP's handler, but those addresses lived only in barrier entries that the former read two stages after the compressor.
     - high
     - The back end's first stage pops the barrier payload of each pass, so barrier addresses reach the compressor in program order, and a TRAP's handler is its record's target in the main entry.
     - enc_largest_group, enc_periodic_target, enc_return_trap, unit-backend
     - passing
   * - R15
     - An overflow recovery writes two payloads (OVF and the overflow SYNC) but was charged one credit, so from the second recovery a trap overwrote an unread payload.
     - high
     - Demand is computed by the same lane walk that writes the entries, including markers and overflow, restart and enable syncs, and each queue asserts that entries written never exceed credits charged.
     - enc_overflow_recovery, enc_barrier_full, unit-frontend
     - passing with the credit assertions on
   * - R16
     - In stall mode with the FIFO held full and two trap records in every group, the groups still arriving after stall rose needed more barrier entries than the threshold counted, so groups were dropped while stall held.
     - high
     - A stall threshold per queue in that queue's entries, from the known demand in flight and a worst case for the groups the core can still retire, and a barrier queue of 64 payloads.
     - enc_stall_two_traps, stall_limit
     - passing in CI, no drop before STALL_LIMIT
   * - R17
     - A fully filtered group admitted after a drop took the overflow SYNC at an untraced block, and filtered groups could start an overflow while trace was off.
     - medium
     - A group with no traced record and no barrier takes no credit and is never dropped, and every sync point lands on the first traced block at or after it.
     - enc_filter_syscall (user-only filter, SYNC_PER 16), cmp_drop (stop and start in dropped groups)
     - passing in CI

Review of timing closure and layout
-----------------------------------

After the encoder met its cell budgets, cases were worked through the
approach to timing closure and layout against the sign-off rules, the
flow files and the stock flow.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R18
     - The joined two-hart build (now make pnr-top2) passed the unit name on the flow's command line, which the stock flow hands to every block's sub-make, so a block built through BLOCKS would have built the parent. The parent also looked for block results under the wrong nickname, and with two corners it expected a typical block library that the flow never writes, or would have checked fast-corner hold with slow-corner arcs.
     - high
     - Each hardened block has its own small config that sets the unit, the nickname and the variant the parent looks for, and the parent reads each block's slow-corner model at the slow corner and its fast-corner model at the fast corner.
     - make pnr-link, make pnr-top2
     - make pnr-link reached the parent's floorplan with each block's model read at its own corner, last with the M6 back end (R30). make pnr-top2 not run (known issues)
   * - R19
     - With 30% input and output delay on every port, each unit could spend 70% of the period on its half of a boundary path, 140% joined. fifo_free also reached fifo_wr_valid through the packer with no flop, so a path crossed the block boundary twice.
     - high
     - Every port between layout units leaves a flop or reaches one through a short cone, and the SDC gives both sides 65% of the period, which leaves 30% for top-level wire and clock insertion. The packer registers fifo_free, counts the two words it has not seen, and writes the FIFO from flops. The FIFO forms both outcomes of a write from registered state.
     - make synth-units, make synth-fabric, unit-backend, unit-queues, unit-frontend, make pnr-top2
     - met in synthesis in the front end (+260.6 ps, make synth-enc_front). The back end keeps +99.6 ps (make synth-enc_back), from dp_push into its data packet count, and the data unit +152.1 ps (make synth-enc_data), from dp_take into the compressor's credit count, both under the 250 ps margin (known issues). The FIFO's write valid keeps +311.1 ps in this tree's make synth-fabric. The unit benches pass. The joined check, make pnr-top2, not run (known issues)
   * - R20
     - A skew bound of one core period does not hold at the far end of the clock-ratio range, where either clock can run at 1 GHz, and cutting the clocks as asynchronous groups would have silently dropped every maximum delay.
     - high
     - The clocks are not grouped. Every path between them gets a 1,000 ps maximum delay without clock latency, and the level synchronizer inputs and the quasi-static configuration get false paths with their reasons. The sign-off report lists the maximum delay check of each gray bus.
     - make pnr-fabric, make pnr-enc_front, make synth
     - met. In this tree's make pnr every gray bus of the fabric side keeps at least 136.5 ps of its bound (the overflow count at WC) and the front end's overflow count port 237.3 ps. The configuration false path misses some registers, which keep the 1,000 ps bound instead (known issues)
   * - R21
     - The platform's flop models take their state from delayed copies of the pins that only the timing checks drive, so a simulator that does not drive them leaves every flop at X, and a bench that forced values would hide real X problems.
     - medium
     - Icarus 13 drives those nets as copies of the pins, so the platform's own models are used, with only the flop delay of R32 added. The bench initializes nothing, and a check fails if a flop with a reset pin is X in the reset or after it, or if a control output is X after reset.
     - make gls (gls-encoder-sv48, gls-encoder-sv39, gls-encoder-data, gls-fabric-buffer, gls-fabric-axi)
     - met on the four routed netlists of this tree's make pnr build folder, where every run of make gls passes with every reset flop known and every stream equal to the model (Sign-off, section Gate-level simulation). All four runs of release 1.0 passed on its three routed netlists
   * - R22
     - The FIFO proof's clock model let each clock tick at least every second step, which covers ratios 0.5 to 2 only, and widening it admits ratios outside the specified range. The timestamp crossing needs its own relation.
     - medium
     - Each proof encodes its range exactly with a tick-ratio monitor. The FIFO proof is unbounded both at 0.5 to 2 and over 0.4 to 2.5, and the timestamp, trigger and overflow count crossings have proofs of their own.
     - make formal (formal-fifo-prove, formal-fifo-wide, formal-timebase-prove, formal-pulse-prove, formal-count-resets)
     - proved with the bounds of the interface specification

Closure review
--------------

Once the block was built, its RTL, benches, proofs and mutant table were
read once more against the specification and the sign-off rules. Each row
below is a case that the design or its verification did not yet handle,
with the change and the run that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - C1
     - The FIFO's write valid, which leaves a flop in the other layout unit, reached the free count through the subtraction, because synthesis folded the select back into it. The path kept 53.3 ps of setup slack at the slow corner, short of the 250 ps margin.
     - medium
     - Both outcomes of a write (pointer, gray code and the free count for zero, one and two more words) are registered a cycle ahead and the valid only selects. The slot at the write pointer is stored whenever the free count shows room, so the valid stays off the macro's write gating.
     - make synth-fabric, make formal-fifo, reset_core, reset_fabric and the ratio tests
     - met (+311.1 ps from the valid in this tree's make synth-fabric), proved and passing in CI
   * - C2
     - Nine RTL files had no mutant row and three had one, so a fault in sync control, the timebase, the sinks, the pulse synchronizer or the reset bridge could go unnoticed.
     - medium
     - Rows M064 to M102 were drawn with seed 4 from those twelve files. The 35 that the table holds give each file at least three rows, except ``sbt_fabric.v`` with two and ``sbt_enc_fifo.v`` with one, whose other rows left the table with their lines (Mutants, section Rows that left the table). ``sbt_fabric.v`` only connects the fabric units, and the draw script finds no third line in it that its operators can change. The survivors led to new checks: the register reset values in unit-regs, no FIFO word after idle in tb-enc, and reset_fabric_trace.
     - make mutants, rows M064 to M102
     - 28 killed, 6 proved equivalent (M066, M074, M075, M079, M085, M100) and M094 waived with its reason
   * - C3
     - Mutants M021, M040, M053 and M060 survived with no test or proof.
     - medium
     - M021 is killed by a new unit-former case (a reset with the clear held low). M060 is proved equivalent by eqy through a view of its readers. M040 and M053 are proved equivalent by miters of the original and the mutated back end from one reset.
     - unit-former, make formal-eqy-m060, make formal-miter-m040, make formal-miter-m053
     - M021 killed, M040, M053 and M060 proved equivalent
   * - C4
     - The pad request against a carry above 24 bytes with no beat offered was waived, because no run of the CI list reached it.
     - low
     - A directed packer case reaches it behind a full FIFO, and the coverage report merges the packer bench's cover points.
     - unit-packer, make coverage
     - cover point reached in every seed, with no waiver
   * - C5
     - The gate-level runs covered one configuration, the on-chip buffer and no backpressure.
     - medium
     - The encoder netlist also runs sv39_upper at VA 39, BMAP 1, no cache and no return stack in stall mode with the FIFO held, and the fabric netlist runs through the AXI writer with W ready gaps, random response latency and one SLVERR.
     - make gls (gls-encoder-sv39, gls-fabric-axi)
     - met on the four routed netlists of this tree's make pnr (make gls), streams equal to the model and reset flops known, with the SLVERR giving STATUS.ERR and ERR_ADDR as the run expects (Sign-off, section Gate-level simulation). The same runs passed on release 1.0's three routed netlists
   * - C6
     - The top-level bench ticked its timebase every 4 ns, faster than the interface specification allows when clk_core runs at 400 MHz.
     - low
     - The tick is derived from the core clock of each test, and a bench checker fails any run that breaks the limit while clk_core runs. The timebase runs on while clk_core is stopped, as an SoC timebase does, and a code held across a stop is not judged.
     - reset_core_ratio_low, reset_core_ratio_high, flush_core_stopped, core_clock_stop and every other top-level and encoder test
     - passing in CI with the timebase checker on
   * - C7
     - CI took 33 minutes on 8 cores with fixed job counts, so on a 2-core machine it would have run close to its limit.
     - medium
     - One job server with a slot per core for every step, the longest jobs first, unit benches and mutant copies built without optimization, the unit tests' results reused as the mutants' unchanged runs, and every mutant row in CI, the copies compiled through a cache so that each builds only the files its fault changed.
     - .ci/run from a clean clone with an empty HOME
     - 94.8 minutes under taskset -c 0,1 beside layout and gate-level runs, over the 90 minutes (known issues), where release 1.0 took 49.7 minutes. Not timed on 8 cores on this tree
   * - C8
     - The two widest register enables of the back end (the former's pass registers and the first stage's entry) came from logic, against the rule that a wide enable comes from a flop or a short cone.
     - low
     - Each enable's condition is worked out a cycle ahead and held in flops, and the checker compares the flops with the old combinational result in every cycle.
     - unit-backend, make tb-enc, make synth-units
     - passing with the checker on. make synth-enc_back keeps +99.6 ps at the slow corner, from dp_push into the data packet count, under the 250 ps margin (known issues)
   * - C9
     - A top-level test passed when no hart was ever traced, because the ingress log then said that no group was traced and the model expected empty streams. Two reset bridge mutants survived every earlier test this way.
     - high
     - The bench works out each hart's enable from its own APB transfers and logs it beside the ingress decisions. The model fails a group that is not traced while the hart is enabled, a group admitted or dropped while it is disabled, and a drop of a group that traces nothing, outside a stated window after each enable edge. The decode check no longer depends on the design having admitted a group.
     - every top-level test of the CI list, reset_fabric_trace, make model-test
     - passing
   * - C10
     - Layout of the encoder blocks with the boundary delays of the SDC. The delays are taken from an ideal clock edge, while each block's own clock tree reaches its flops about 360 to 415 ps late. Every boundary input then needs about 300 ps of hold buffers (over 1,100 inputs in the front end, 1,663 in the back end), and every output flop loses the insertion from the 35% of the period left to the block.
     - high
     - Partly at first. The blocks' timing repair was allowed hold buffers up to 80% of the instance count, and the pins were spread over the block edges. Cases were then worked through the boundary budget (R23 to R25). Every port delay is now taken from the clock at the unit's own flops, and the hold repair hook has been removed.
     - make pnr-enc_front and make pnr-enc_back with the earlier SDC
     - failed in three front-end and two back-end runs (Sign-off, section Layout). Superseded by R23 to R25
   * - C11
     - The back end's pass flags and the former's pass flags, both added to drive the wide enables from flops, load from the queue head or the stage 4 values while no pass is there. The queue head is then a RAM word never written, so in the gate-level replay these flops left reset known and became unknown four cycles later, and with one netlist the unknown reached the outputs and the replay failed.
     - medium
     - The flags load a value only with an entry or a pass behind it and clear otherwise, and the back-end checker asserts that the s1 flags are low while s1 is empty.
     - make gls (gls-encoder-sv48, gls-encoder-sv39), unit-backend, unit-former, and two deliberate test bugs on copies (the gating removed)
     - passing, both test bugs killed by unit-backend
   * - C12
     - The flattened encoder kept +241.5 ps of clk_core setup slack, short of the 250 ps margin, on the path from the back end's skid valid through the pass selects into the former's byte count of a new pass.
     - medium
     - The byte count of a pass is summed as a short tree of terms that each depend on few pass bits, with the map bytes from a table by map count, instead of adding the candidate lengths.
     - make synth-encoder, unit-former, unit-backend and every encoder test of the CI list
     - met and passing. In this tree's make synth-encoder the three worst clk_core endpoints of the flattened encoder (+249.3 to +264.0 ps) are all in the front end, so this path keeps more. With the units kept it is that netlist's worst path, at +194.3 ps

Review of the layout constraints and FIFO write power
-----------------------------------------------------

Both encoder units failed layout with the earlier constraints, and the
fabric unit wrote its FIFO macro on every core cycle. Cases were worked
through the revised port delays, layout results and FIFO write gating
against the SDC, the FIFO and the layout reports of the failed runs. No
netlist, layout or log of these runs is committed.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R23
     - Boundary delays were taken from the ideal clock edge at the port, while each encoder unit's own clock tree reaches its flops about 360 to 415 ps later. The front end inserted 12,162 to 12,723 hold buffers, global routing then overflowed by 2,707 to 3,751 at the input pins, and the outputs ``trigger`` and ``fe_idle`` ended 27.6 ps short of setup. The back end stopped at 8,527 hold buffers with -186 ps.
     - high
     - Port delays name a reference pin, the clock pin of the unit's first flop, so they are taken from the clock as it reaches the unit's flops. The hook that let hold repair insert buffers up to 80% of the instance count is removed. The blocks are placed at 35% utilization and a density of 0.55, the back end at 30% with its macros in two rows along the top and bottom edges.
     - make pnr-enc_front, make pnr-enc_data, make pnr-enc_back, make pnr-fabric
     - met. This tree's make pnr routed every unit in one build folder with no DRC violation, front end setup +151.3 ps (WC) and hold +5.1 ps (WC), data unit +105.1 ps (WC) and +12.5 ps (BC), back end +37.5 ps (WC) and +14.4 ps (BC), with hold repaired to 20 ps before routing (Sign-off, section Runs on the present tree). Release 1.0's make pnr met it with no hold buffer in either encoder unit
   * - R24
     - Referencing only the boundary ports left the retire ports (``rt_*``), the stall output and the core reset on the ideal edge. The front end's 1,384 hold endpoints were on ``rt_*``. Before the clock tree the ideal latency hides them, and after it about 300 ps of hold is missing again on every one.
     - high
     - Every port delay of a layout unit uses the same flop-level reference, the retire, stall, timebase and reset ports and the fabric's ports included.
     - make pnr-enc_front
     - met in release 1.0's make pnr-enc_front, no hold violation after the clock tree and no hold buffer on ``rt_*``. Sign-off, section Runs on the present tree, gives this tree's layouts
   * - R25
     - One latency figure for every unit and corner fails. Front-end insertion with the earlier SDC is 361 to 405 ps at WC and 261 to 264 ps at BC, so 390 ps leaves about 450 outputs some 110 ps short of hold at BC, and 260 ps leaves 1,663 back-end inputs about 70 ps short at WC. The fabric's clk_core tree is about 200 ps shallower, so its FIFO write valid would lose about 200 ps of setup only after its clock tree is built.
     - high
     - The reference pin's arrival is the ideal edge before the clock tree and the leaf's propagated insertion at each corner after it, early for hold and late for setup. Each unit's report prints its insertion at each corner. Sign-off (section Reference pin check) shows the arrival following the leaf and ``write_sdc`` keeping the pin.
     - the sign-off checks of make pnr-enc_front, make pnr-enc_data, make pnr-enc_back and make pnr-fabric
     - met. On this tree the routed insertion is 264 to 306 ps (WC) and 157 to 185 ps (BC) in the front end, 260 to 310 ps and 154 to 188 ps in the data unit and 310 to 375 ps and 187 to 232 ps in the back end, and the fabric's clk_core flops see 161 to 197 ps and 94 to 123 ps with every setup path met. Release 1.0's layouts met it too
   * - R26
     - The stock flow's block rule has no prerequisites, and its synthesis does not depend on include files or hook scripts, so after a change to an include file make pnr-top2 linked and signed off the old blocks.
     - medium
     - Block abstracts are reused only from the same build folder while a stamp of the hash of their sources matches. No flow output is committed, and make pnr-save is removed.
     - make pnr-top2 after a change to an include file
     - not run (known issues). The stamp rules were exercised with a stub flow only
   * - R27
     - The FIFO stores the offered word at the write pointer in every core cycle with room, valid or not, even while its hart is disabled. Gating on the hart's enable alone still writes 600 million words a second for a hart that is enabled but filtered, or waiting for its start comparator.
     - medium
     - The store is gated by a FIFO-side flop of the back end's registered idle, which falls several cycles before the packer's first word of an admitted group and rises a cycle after the last.
     - the FIFO checker's assertions ``a_idle_no_store`` and ``a_wr_valid_stored``, bound in every top-level test, the cmp_* and enc_filter_syscall streams, and make formal-fifo
     - passing in CI with the streams unchanged, and proved. The assertions fire on the ungated store

Review of the back end's routing room
-------------------------------------

The back end's second layout attempt ended global routing 9 gcells over
capacity, because its sixteen register files block M1 to M4 and the
block routed only up to M5. Two floorplans were then laid out side by
side: one keeps M5 as the top layer and stands the macros in rows along
the top and bottom edges with the pins clear of them, and the other
keeps the macro columns and lets the back end route up to M6. Cases were
worked through both against the flow scripts, the platform's LEF and
track definitions and copies of the runs' databases. Both signed off,
and the edge-row floorplan is kept. These runs were made on the tree
before the data trace.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R28
     - The macros' M4 pins sit 0.012 um into each 0.048 um pitch, as the M4 tracks do, so a macro origin that is not a multiple of 0.048 um leaves every pin off the track grid. The top row of the first floorplan stood at y 146.61 um, 0.018 um off, and no M4 track crossed any of its 1,664 pins. Its detailed routing stopped in the first pass with 12 DRT-0255 errors, all in the top-row pin columns. The macro columns of the second attempt (rows at 12.15, 52.11, 92.07 and 132.03 um) were off the grid in the same way, which global routing does not see.
     - high
     - Macro origins are snapped to 0.432 um in x and 2.16 um in y, common multiples of the site, the row and the M3 to M5 track pitches.
     - pin access on copies of both floorplans, outside the make targets, and make pnr-enc_back in both floorplans
     - met. No DRT-0418 after the fix, on-track access to all 208 pins of the macro, and every net routed with no router DRC violation
   * - R29
     - Both floorplans first added -allow_congestion to the global routing arguments, so that a few gcells over capacity would be left to the detailed router. Every global_route call resets the flag from its own arguments, and the flow's global-route step then runs incremental routes and antenna repair without it. On a copy with the layer capacity cut to 15%, the first call ended with overflow and routes, and the first incremental call left no routes and the parasitics estimate failed (EST-0005).
     - medium
     - The flag is removed. A layout must finish global routing within capacity, as the flow's default requires, before detailed routing.
     - the same case on a database copy, outside the make targets, and make pnr-enc_back
     - failure reproduced on the copy. Both floorplans routed globally with no overflow without the flag
   * - R30
     - With the back end's supply pins moved to M6, the parent's grid still had M6 stripes and an M5-to-M6 connection for every block. In a test parent holding the M6 back end's abstract, pdngen stopped with PDN-0232 and PDN-0233.
     - high
     - The M6 floorplan needed M7 stripes in the parent and a grid that connects the back end's M6 to M7. That floorplan is not kept. The kept edge-row floorplan has its supply pins on M5, so the parent's grid keeps its M6 stripes and the M7 stripes were removed.
     - make pnr-link and check_power_grid -floorplanning on the parent's floorplan
     - passed with the M6 back end, every block and RAM connected. Not rerun with the kept back end
   * - R31
     - The first pin file of the edge-row floorplan placed the outputs between fixed offsets from the core, not between the placed macro rows. Once the rows were snapped to the track grid, the output band ended 1.79 um from the top row instead of the 6 um its comment gave.
     - low
     - The pin file reads the placed macro boxes and keeps every pin stretch 6 um clear of them.
     - make pnr-enc_back in the edge-row floorplan, whose pin placement log gives the stretches
     - met. Inputs 0 to 39.79 um on the top and bottom edges, outputs 38.32 to 138.72 um on the right edge

Review of the gate-level sign-off
---------------------------------

The gate-level runs had passed only on synthesized netlists, which have no
clock tree. With the routed back end the AXI run failed, so the failure
was traced in Icarus to its first wrong write, and the rule that decides
which netlists count as routed was read against the layout targets.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R32
     - At zero delay a flop on a shallow clock tree changes its output before a flop or macro deeper in another tree sees the same edge. The front end's ``me_push`` and ``me_entry`` reached the routed back end's event-queue macro, four tree levels down, already changed, so rows were written a cycle early and reads of unwritten rows gave X from 751 ns.
     - high
     - The build compiles a copy of the sequential models with a 10 ps clock-to-output delay on every flop and latch, and the clock gates and combinational cells keep zero delay, so each edge settles through every tree before a flop output moves.
     - make gls on the routed netlists, and two faults planted on copies of the routed back end outside the make targets (a D pin on another bit's net, a clock pin tied low)
     - met on the four routed netlists of this tree's make pnr, where every run of make gls passes, as all four did on release 1.0's three. Both planted faults, on copies of release 1.0's routed back end, fail the sv48 replay
   * - R33
     - A layout's stamp reads finished when the flow ends, before its sign-off check runs, so a netlist whose check failed counted as routed in the gate-level runs.
     - medium
     - A netlist counts as routed only when its stamp names the tree's hash and a finished run and the unit's sign-off report, newer than the stamp, says the checks passed.
     - make gls, whose build names each netlist's kind and the reason a routed netlist is stale
     - met. Without the report, the routed back end was taken as stale with the reason given

Review of the load/store address trace
--------------------------------------

The section "Load/store address trace" of the architecture was read
against the requirements, the rest of the architecture and the packet
format before its RTL was written. Three of the five faults came from one
cause: the data path learned of a barrier only when the barrier ended an
interval that held items.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R34
     - In drop mode the OVF closes the interval of the last admitted loads, and the next group opens with the overflow SYNC and loads c and d. The interval between OVF and SYNC is empty and sent no close marker, so the former could write the DADDRs of c and d after the OVF and before the SYNC, where a decoder drops them with the gap and one that starts at that entry point never sees them. A filter STOP then start SYNC, or a disable and enable under back-pressure, fail the same way.
     - high
     - While the data mode is on, every barrier is counted in the data queue (in the item entries, or one count entry for a group with barriers and no item). The compressor writes one token a barrier, and the former writes barrier k only after token k and takes nothing past token k before writing it.
     - dt_overflow, dt_overflow_recovery, dt_disable_during_drop and dt_cmp_range at the top level, the barrier-only and late-token cases of unit-former, and formal-former, which includes empty intervals
     - met. dt_overflow and dt_cmp_range match the model byte for byte and decode every hart, unit-former passes, and formal-former proves the take rule unbounded and the stream intervals to depth 10. dt_overflow_recovery requires recovery groups that hold traced loads or stores and passes. dt_disable_during_drop requires a session reopened after its stop marker whose first admitted group holds a traced load or store, and passes
   * - R35
     - Close markers as entries of their own let one group need more entries than its four banks take in a cycle. Three loads, an ecall's trap record and a handler store make five, and up to eight with four barriers. The depth and the stall threshold counted four a group, and the periodic sync, placed after admission, wrote its close with no credit.
     - high
     - Barriers are counts inside the entries, so a group writes at most four entries, one a bank. One credit is held back for the periodic sync, and the data queue's stall threshold counts four entries a group plus that credit.
     - dt_stall_trap_strict (the groups of dt_stall_trap, a trap record and four memory records in each, at STALL_LIMIT 65535) and the stall case of unit-frontend
     - met for the five entries and the stall threshold. dt_stall_trap_strict drops nothing on any hart, no stall reaches its limit, and every stream matches the model. No test places a periodic sync in a group with no item and no barrier while only the held-back credit is free (known issues)
   * - R36
     - The table and the previous-item reference were cleared only at syncs. With a range filter around f, load a is sent at f's first call, the STOP at its exit cleared nothing, and the start SYNC of the next call ended an empty interval, so load b was sent as a delta against a while the decoder, cleared at the SYNC, added it to 0.
     - high
     - Every barrier clears the table and the reference, in the encoder and in the decoder.
     - dt_cmp_range_twice (an include range around a function called twice with loads inside, table 0 and 16, at least two openings with a traced load on every data hart) and the barrier clear tests of the model
     - met. dt_cmp_range_twice counts two openings on every data hart and decodes every data address at table sizes 0 and 16
   * - R37
     - The former took data packets only beside the instruction packets of a main entry, and a group that sends nothing on the instruction side writes none. A list walk closed by a direct jump sends only data packets, so the output queue and then the data queue filled, and the overflow marker waited for a data credit that never returned, which also blocked FLUSH and IDLE. A data word could also reach the FIFO while the registered back-end idle still gated the store.
     - high
     - The former takes data packets whenever it has room, with or without a main entry, and the back end's idle falls on a data-queue write and stays low while the data unit holds anything.
     - dt_data_only_flush (blocks that jump to themselves with one to four loads, FLUSH mid-run), dt_flush_loop, the data-only stream of unit-former and the FIFO store assertion
     - met. In dt_data_only_flush each stream is one SYNC, at least 500 data packets and one JCOUNT, then a STOP, IDLE rises after FLUSH and nothing is dropped. The stream is compared with the model but not decoded, because no program image holds the blocks. Every data-queue write shares its cycle with a main-queue write, so no stimulus tells the idle term for a data-queue write apart (known issues)
   * - R38
     - Data packets did not count toward SYNC_PER. A pointer chase closed by a conditional branch, with BMAP 32 and SYNC_PER 4,096, sends a 4-byte DADDR an iteration and one MAP every 32 iterations, so an entry point came only every 512 KB and a 64 KB buffer usually held none for that hart.
     - medium
     - Each traced item counts as one packet in the periodic sync count, exact at admission.
     - dt_periodic_chase (the pointer chase on two harts with no drop, into an AXI window that keeps every sync) and dt_wrap_chase (the same chase in the wrapped on-chip buffer)
     - met. dt_periodic_chase finds at least two entry points of reason periodic on each hart, none of reason overflow, and matches and decodes every hart. dt_wrap_chase drops groups, so its entry points may be overflow syncs

Review of the banked FIFO
-------------------------

The architecture gives each hart's FIFO one 128x64 register file that
reads a word a fabric cycle, which cannot send a hart's frames back to
back as the funnel's weights need. Each FIFO is therefore built as two
64x64 register files banked by word parity and read a frame at a time
(Encoder microarchitecture, section Back-end flow control). Two reviews
worked cases through the requirements, the architecture and that plan,
without the RTL, after the change was built. They also found that the
architecture still describes one macro a hart and a drain of 8 bytes a
fabric cycle. The project's documents give the banked design, and 16
``fakeregfile_64x64`` macros at full size, 4 in the two-hart fabric unit.

.. list-table::
   :header-rows: 1
   :widths: 4 32 7 27 16 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R39
     - A drop starts with the stream at an odd word count, so the first word of a frame waits in the FIFO for a second word that the dropped groups never bring. The frame is never read, ``fifo_free`` stays at 127, and with OVF_SPACE 128 the drop never ends, so the overflow marker, and the FLUSH or disable behind it, never come.
     - high
     - The encoder counts an OVF_SPACE of 128 as 127 (interface specification, Overflow and stall).
     - ovf_space_half_frame (two harts overflowing at OVF_SPACE 128, at least one drop from an odd word count) and unit-regs
     - met. Both pass. Without the mend, ovf_space_half_frame ends with FLUSH still pending and a hart dropping to its last group
   * - R40
     - The plan left open whether a turn waits for its hart. A turn that waits would hold the funnel for 16 frame times for a filtered hart of weight 15 while the other harts overflow.
     - medium
     - A hart keeps the grant only while it offers a frame and has turn left, and otherwise the next hart that offers one is granted in the same cycle (interface specification, Frames and segments).
     - formal-funnel (the turn and progress tasks, progress bounded by the other harts' weights), funnel_weights
     - met. Both proved and passing in CI
   * - R41
     - At the nominal clocks one hart supplies at most 0.75 frames a fabric cycle, so two busy harts at weights 15 and 3 share about 77% and 23%, not 80% and 20%.
     - medium
     - The interface specification gives each hart the lower of its supply and its weighted share, with this case as the example.
     - funnel_weights_two, which runs the fabric at 250 MHz so that the 80% share is reachable
     - met at 250 MHz, listed among the known issues at the nominal clocks
   * - R42
     - The register file's outputs hold a read frame while the writer can fill the same row again. A flag read from the flag flops when that frame moves into the stager would be the next lap's flag.
     - medium
     - The read registers the flag together with the macro outputs, and only even-word stores write a flag.
     - formal-fifo (every frame carries the flag of its first word, with the FIFO full and wrapping)
     - met. Proved in CI
   * - R43
     - With a dead sink the funnel discarding one frame a cycle, round robin, would drain each of eight busy harts at an eighth of a frame a cycle, so their FIFOs fill and ``stall`` rises.
     - low
     - A discarding funnel takes the frame that every hart offers in each cycle (interface specification, On-chip buffer sink).
     - formal-funnel (the discard task proves that a discarding funnel takes every offered frame), stop_on_full and axi_stop_on_full
     - met. Proved and passing in CI

Nothing in the requirements was eased by this review.
