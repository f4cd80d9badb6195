Encoder microarchitecture
=========================

Each hart has one ``sbt_encoder`` on ``clk_core``. It is split at its
queues into three units: the front end (``sbt_frontend``), the data unit
(``sbt_enc_data``), which holds the data queue and the data compressor,
and the back-end unit (``sbt_enc_back``), which holds the main and barrier
queues (``sbt_evq``, ``sbt_bq``), the data packet output queue and the
back end (``sbt_backend``). Every port between them is registered, and
each of the three is a layout unit whose ports to the others the SDC
constrains as unit boundaries (Layout below). The data unit is used only
while data trace is on (see Front-end data items, Data unit and Back-end
data path).

The front end (``sbt_frontend``) takes one group a cycle and never
stalls. It holds the ingress, the filter, sync control, the branch map
merger, the return stack, the jump counter and the packet counter, which
together decide every packet count and sync point. A group is admitted or
dropped in stage 4, after the filter has judged its blocks. The lane walk
there starts from the trace state the last admitted group left, and its
barriers are both the group's demand and what stages 5 to 7 write, so
admission charges exactly what the queues receive. The periodic SYNC is
placed in stage 5, one group after admission, so admission holds one
barrier credit back and stage 5 takes it when the SYNC adds a payload.
Lane 0's context is compared in stage 3 against the last context and
against every lane of the group in stage 4, which keeps the 32-bit compare
out of the admission loop. The address-range filter and the comparators
belong in ``sbt_filter``, with their magnitude compares split over stages
1 and 2 and their start, stop and trigger state in stage 3, which every
presented group passes whether it is admitted or not. The state a group
leaves is carried to stage 4 and handed back to stage 3 only when stage 4
admits or drops the group, so groups of a disabled hart change nothing.
The overflow marker reads the state as the groups before it left it, and
``trigger`` is the stage 4 match of a group that is admitted or dropped,
which puts it 4 cycles after the retire port. The front end writes one
main entry for each group or marker that sends anything, and one barrier
payload for each SYNC, TRAP, STOP and OVF packet.

=====  ==========================  =========================================
stage  unit                        work
=====  ==========================  =========================================
1      ``sbt_ingress``,            records registered, low half of the
       ``sbt_filter``              fall-through add, low half of the
                                   comparator subtracts, context and
                                   privilege compares
2      ``sbt_ingress``,            high half of the fall-through add, high
       ``sbt_filter``              half of the comparator compares
3      ``sbt_filter``,             matches, range filter, start/stop walk,
       ``sbt_sync``                traced lanes, context compares
4      ``sbt_ingress``,            lane walk, demand, admission, markers,
       ``sbt_sync``                credits and stall, context change per
                                   lane, call and return decode
5      ``sbt_sync``,               periodic placement, barriers, sync
       ``sbt_ras``                 points, return-stack operations, pointer
                                   walk and pop read
6      ``sbt_sync_count``,         jump counter, map fill, payload packing,
       ``sbt_bmap``, ``sbt_ras``   target slots, return-stack full flag and
                                   hit compare against the target
7      ``sbt_sync_count``,         packet counter, main entry and payloads
       ``sbt_ras``                 formed, unused main credit returned,
                                   return-stack hit and full flags out
8      ``sbt_frontend``            main entry and payloads registered and
                                   written to the queues
=====  ==========================  =========================================

The table counts front-end stages. ``sbt_ras`` and ``sbt_bmap`` count
their own stages, so their port suffixes are two lower than the front
end's (``sbt_syn_push_s3`` of ``sbt_ras`` is front-end stage 5).

The back end (``sbt_backend``) can stall. It holds the jump-target cache,
the address compressor, the packet former and the byte packer, and it
writes one 64-bit word a cycle into the hart's FIFO.

Encoder ports
-------------

================  ====  =====  =================================================
port              dir   width  description
================  ====  =====  =================================================
clk_core          in    1      core clock
rst_core_n        in    1      synchronized core reset (``enc_reset_n``)
rt_*              in           the hart's four retire lanes, as at ``sbt_top``
mr_*              in           the hart's four memory record lanes, as at ``sbt_top``
stall             out   1      stall request to the core
trigger           out   1      comparator trigger, one pulse per matching group
time_count        in    64     binary timebase of the fabric side
cfg_hart          in    29     HART_CFG of the hart, quasi-static
cfg_data          in    7      HART_DCFG bits 6:0 of the hart, quasi-static
cfg_sync_per      in    17     SYNC_PER, quasi-static
cfg_stall_limit   in    16     STALL_LIMIT, quasi-static
cfg_ovf_space     in    8      OVF_SPACE, quasi-static
cfg_cmp_addr      in    256    CMP_ADDR0 to 3, comparator i in bits 64i+63:64i
cfg_ctx_value     in    64     CMP_CTX0/1_VALUE, comparator j in bits 32j+31:32j
cfg_ctx_mask      in    64     CMP_CTX0/1_MASK, laid out as cfg_ctx_value
cfg_cmp_ctrl      in    16     CMP_CTRL of the hart
hart_enable       in    1      CTRL.EN and HART_EN bit, synchronized
fabric_reset      in    1      fabric domain in reset, synchronized
fifo_free         in    8      free FIFO words seen by the write side, 0 to 128
fifo_wr_valid     out   1      write one word
fifo_wr_data      out   64     word, byte 0 first in stream order
fifo_wr_entry     out   1      the word starts an entry-point frame
enc_idle          out   1      nothing held, no open map and no jump count
enc_idle_front    out   1      as enc_idle, with queued entries not counted
back_idle         out   1      both queues and the back end empty, registered
ovf_count_gray    out   32     OVF packets sent, gray coded, registered
================  ====  =====  =================================================

When a STOP is owed, ``enc_idle`` and ``enc_idle_front`` fall within 4
core cycles of ``hart_enable`` falling. ``enc_idle`` stays low until the
STOP and its padding are in the FIFO, and ``enc_idle_front`` until the
stop marker has left stage 8 for the main queue. Once high with the
enable low, either stays high until the enable rises again, which the
FIFO's enable handshake relies on.

The configuration inputs are held stable by the register file while the
hart is enabled, but a fabric reset clears them some cycles before
``fabric_reset`` and the enable fall here, so no unit reads them live.
The filter keeps its own copy of the VA, the privilege mask and the
comparator registers, with the addresses in canonical form. The copy
follows the ports while the enable is low in stages 1 to 3 and holds
otherwise, so every group judged under an enable sees that session's
values. The privilege mask is read in stage 1 only, so its copy follows
the ports as soon as the enable is low there. The ingress samples the rest
when the enable reaches stage 4, and the data unit and the back end sample
theirs in the cycle ``hart_enable`` rises. An enable can find them still
working through entries of the earlier session, and they then sample the
values those entries were written under, because the register file
refuses a configuration write until the hart has drained. While
``fabric_reset`` is high the encoder clears its queues, maps and carries,
holds ``stall`` low and ignores the retire lanes.

Main entry
----------

A main entry describes one group or one marker in 206 bits. Per lane it
holds only control. The addresses travel in two target slots, because the
core retires at most two records with an uninferable target a cycle and a
TRAP's handler is its record's target. The entry carries no timestamp and
no per-lane map. Its one map field holds the first map packet (PMAP or
MAP) of the entry, which is the only one that can hold bits of earlier
groups. Every later map packet of the entry holds bits of this group only,
and the back end rebuilds it from the lanes' ``BIT`` and ``VALUE``.

===========  =====  ========================================================
field        bits   meaning
===========  =====  ========================================================
BIT          1      the lane adds one map bit (a conditional branch, or a
                    return that met a non-empty return stack)
VALUE        1      that bit
PMAP         1      a PMAP goes before the lane's barrier
MAP          1      a full map closes after the lane's bit
BARRIER      3      none, SYNC, TRAP, STOP or OVF
TGT          2      none, ADDR, INDIRECT (cache lookup), REF (reference only)
TSEL         1      target slot of the lane's target, or of a TRAP's handler
===========  =====  ========================================================

After the four lanes (``SBT_ML_*`` in ``sbt_defs.vh``) come MAP (32 bits,
bit 0 oldest), MAP_COUNT (5 bits, the bit count when the first map packet
is a PMAP), TARGET0 and TARGET1 (64 bits each, canonical for the hart's VA)
and FLUSH (``SBT_ME_*``). A lane writes, in order, the PMAP, the JCOUNT,
PAD bytes to the next frame boundary when the barrier is an aligned SYNC,
the barrier packet, the MAP and the target packet. After the last lane of
an entry with FLUSH set, the packer pads to the next frame boundary. A
marker uses lane 0 only, except that an OVF met with the start/stop state
off is followed by a STOP in lane 1 with the same address. An entry with
FLUSH and nothing else only pads.

The front end writes an entry only when it sends a packet or moves the
reference, so a group whose branches close no map takes no entry and its
bits stay in the merger.

Barrier payload
---------------

Each lane with a barrier writes one payload of 189 bits (``SBT_BP_*``), in
program order. Up to four payloads are written in one cycle.

===========  =====  ========================================================
field        bits   meaning
===========  =====  ========================================================
ADDR         64     SYNC address, TRAP epc, STOP or OVF address, canonical
TIME         64     timestamp of the group, for a SYNC or TRAP
CONTEXT      32     context ID of the SYNC, or of the TRAP's handler
JCNT         16     jump count of the JCOUNT ahead of the barrier, 0 for none
CAUSE        7      TRAP cause and interrupt flag
REASON       4      SYNC reason
PRIV         2      privilege of the SYNC, or of the TRAP's handler
===========  =====  ========================================================

Queues
------

Both queues are built from ``fakeregfile_64x64`` register files behind the
``sbt_ram_rf`` wrapper. The main queue (``sbt_evq``) holds 32 entries in
four macros. The barrier queue (``sbt_bq``) holds 64 payloads in four
banks of three macros. Payload number n of the stream goes to bank
n mod 4, so the up to four payloads of one group go to four banks and each
macro takes at most one write a cycle. Both queues present their head
registered from the macros (show-ahead). A main entry can be read two
cycles after its push, and a barrier payload three (table below), and a
pop takes effect at the clock edge.

A pop never reaches a macro pin, because the read address and read enable
come from registered state only. While the head is valid, the macros read
the entry after it in every cycle, whether or not the head is taken, and
otherwise they read the head's own row. In the cycle after a take, and
while the head is not yet valid, the head comes straight from the macro
output. The main queue keeps a flop copy of its head for the cycles in
which it stays, because by then its macros hold the next entry. The
barrier queue needs no copy, since the next payload always sits in
another bank and the bank holding the head is not read again until the
head moves.

=============  ====  =====  =================================================
port           dir   width  description
=============  ====  =====  =================================================
clear          in    1      empty the queue (fabric reset)
push           in    1/3    write one entry (main), or 0 to 4 payloads
push_entry     in    206    entry (main queue)
push_data      in    756    payloads, first in the low bits (barrier queue)
pop            in    1      remove the head, ignored when empty
head_valid     out   1      head present
head_entry     out   206    head entry (main queue)
head_payload   out   189    head payload (barrier queue)
take           out   1      a head was removed in the cycle before, a credit
                            returns (registered)
empty          out   1      no entry held, pushes in flight included
=============  ====  =====  =================================================

The front end counts credits for both queues. A group is admitted only
when both queues have credit for its whole demand, and each queue asserts
that entries written never exceed credits charged.

Back end
--------

The back end pops a main entry into its first stage and works through it
in passes. A pass takes the lanes in program order, up to two compressions
and at most one barrier payload, which it pops from the barrier queue. A
lane has at most one compression: the address of a TRAP, STOP or OVF
barrier, or an ADDR or INDIRECT target. A SYNC in the pass sets the
reference to its address and clears the jump-target cache, a TRAP
compresses its epc and then sets the reference to its handler, and every
lane with a target sets the reference to it. The compressor takes two
stages, and the cache compares one stage ahead of its insert loop and
corrects with the previous pass's inserts.

Each compressor lane trims its delta and its XOR to whole bytes as the
posit regime decode counts its run (Posit Decoder analysis, sections 2(2)
and 2(3)). The value is inverted on its sign bit, the sign position is
shifted out, and a priority select over the zero bytes gives the length.

The former takes one pass at a time with ``pass_load``. Its inputs come
from the back end's fourth stage or from the skid slot in front of the
former (Back-end flow control below).

===============  ====  =====  ===============================================
port             dir   width  description
===============  ====  =====  ===============================================
pass_load        in    1      take the pass below, only when former_ready
pass_first       in    1      first pass of its entry
pass_last        in    1      last pass of its entry
pass_flush       in    1      the entry has FLUSH (with pass_last)
pass_lanes       in    4      lanes of the entry in this pass
pass_ctrl        in    40     the entry's four lane controls
pass_map         in    32     the entry's MAP field
pass_map_count   in    5      the entry's MAP_COUNT field
pass_op_valid    in    2      compression results present
pass_op_lane     in    4      lane of each result
pass_op_value    in    128    trimmed value of each result, low bytes
pass_op_length   in    8      its length in bytes, 1 to 8
pass_op_form     in    2      1 for XOR, 0 for delta
pass_op_hit      in    2      the target hit the jump-target cache
pass_op_index    in    8      its cache index
pass_payload     in    189    the pass's barrier payload, ADDR replaced by
                              the handler for a TRAP
former_ready     out   1      the former takes a pass this cycle
===============  ====  =====  ===============================================

The former keeps its map state across the passes of one entry and writes
at most three packets a cycle, one of them at most a barrier, in beats of
up to 16 bytes to the packer. The packer places each beat at the carry's
fill level through a five-level barrel shifter. The shift comes from an
encoder of the carry's thermometer mask rather than from a loop of
shifts, as Floating-point adder write-up, section 2.1, recommends for
normalization.

Every beat comes from a loaded pass. After a core reset or a clear,
``beat_valid`` stays low until a pass has been loaded. This holds with the
clear input low as well, because the former does not rely on the back
end's clear to empty its output after a core reset.

Back-end flow control
---------------------

Stages s1 to s4 of the back end move on one enable, and we drive it from
flops only. It is low while s4 holds a pass and the skid slot in front of
the former is full, and while the back end is being cleared. The former's
ready depends on its packet window, so it reaches only the skid slot and
the former's own registers. Nothing that the former or the packer works
out in a cycle reaches the stage enables, the queues' read side or the
jump-target cache in that cycle.

- The skid slot holds one whole pass (427 bits, every field the former
  reads). A pass in s4 that the former does not take moves into the slot,
  and the slot always goes to the former ahead of s4, so passes keep their
  order. While the slot is full the former is busy with the pass ahead of
  it, and it takes the slot as soon as it finishes, so the former never
  waits on the stages. Its load enable is the slot's own valid flop.
- The entry register of s1 (206 bits) loads on ``evq_pop``. The pass
  selection is too deep for that enable, so the barrier and last flags of
  the pass in s1 are held in flops. They are selected a cycle ahead, from
  the queue head when a new entry is loaded and from the lanes not yet
  sent when the entry moves to its next pass. ``evq_pop`` is then a few
  gates on flops and on the queues' head valid. The checker compares both
  flags with the pass selection while s1 holds an entry. With the queue
  empty its head is a RAM word never written, so the flags load only with
  an entry behind them and clear otherwise.
- The former's pass registers (557 bits) load on ``former_ready``.
  The former keeps four things about its window in flops: whether a
  packet is left, whether the next beat ends the pass, the bytes not yet
  sent, and whether an aligned barrier waits behind the head. They are
  set from the pass as it loads and updated with every beat, so
  ``former_ready`` does not pass through the packet window. The
  checker holds each flag against the window's own result in every cycle
  in which a pass is held. Without a pass to load they clear, for the
  same reason as the back end's flags. The bytes of a new pass load
  right behind the back end's skid select, so they are summed as a short
  tree of terms that each depend on few pass bits (the map bytes from a
  table by map count, the PMAP and jump count sizes, the barrier's fixed
  bytes, and each op's trimmed bytes with its header byte) rather than
  from the candidate lengths.
- The packer takes a beat while its carry holds at most 16 bytes. An
  aligned beat, or any beat after a flush, also needs the next frame to
  start within the carry's first half, which after an odd number of words
  means at most 8 bytes held. The ready is therefore a function of the
  carry's fill mask, the word parity, the pending pad and the beat
  register's align flag, all of them flops. Full 16-byte beats still
  sustain one word a cycle.
- The back end clears a cycle after ``fabric_reset`` rises and restarts a
  cycle after it falls, from a registered copy, because the reset fans out
  to every stage. The queues take ``fabric_reset`` directly, so they never
  accept a push after the front end has refilled its credits.

Each queue returns its takes through a flop, so a credit reaches the
front end one cycle after the back end took the head. A clear drops a
credit in flight, because the front end refills its credits in the same
cycle. The barrier queue registers each push before it writes the banks,
so the bank enables and the write gating are driven from flops. A
payload is readable one cycle later than a main entry, but the back end
reads it only when a pass reaches the barrier lane, one cycle after it
took the entry, so no pass waits for it.

==================================  ==========  =============
cycle, from the push at cycle 0     main queue  barrier queue
==================================  ==========  =============
head valid                          2           3
head taken                          t           t
credit on ``take``                  t + 1       t + 1
==================================  ==========  =============

The FIFO write (``fifo_wr_valid``, ``fifo_wr_data``, ``fifo_wr_entry``)
leaves flops, and the packer decides each word a cycle ahead. It registers
``fifo_free`` on entry, so the count it reads is a cycle old and has not
seen the word being written now or the one written in the cycle before.
The packer releases a word only when that count covers those words and the
new one, which leaves no path from ``fifo_free`` through the encoder back
to the FIFO. The FIFO still fills to its last word, but near full a word
freed by the reader reaches the packer a cycle later. A word released in
the cycle before a fabric reset meets the FIFO already closed
(``fifo_free`` reads 0) and is refused, which loses nothing because the
reset discards the hart's stream anyway.

On the FIFO side the write valid arrives late, after the boundary input
delay of the SDC, so we keep it off every adder. The write pointer, its
gray code and the free count each hold both outcomes of the next write in
flops, and the valid only selects between them. The free count candidates
are counted from the pointer of the cycle before and picked by the
registered accept. Two counts subtracted in the same cycle are not enough,
because synthesis merges the subtractions and the valid lands in their
carry chain.

The word is stored in the slot at the write pointer, in the bank that its
low bit selects, and with an even word the entry flag of its frame, in
every cycle in which the free count shows room, the write side of the
crossing is up and the back end is busy, whether or not the valid is
asserted. Only the pointer waits for the valid, so the valid does not
reach the macros' write gating. A word stored without the valid lies
beyond the write pointer, where the read side never looks, and the next
store replaces it. Sign-off, section Synthesis before placement, gives
the slack of the paths from the valid (``make synth-fabric``).

The back end counts as busy while the FIFO's registered copy of
``back_idle`` is low. ``back_idle`` is the registered idle of the back-end
unit, brought out of the encoder as a boundary port. It falls in the
second cycle after the first push into the main queue, while the packer's
first word of that entry leaves no earlier than the tenth. It rises in the
second cycle after the one in which the last word, pad words included, is
presented with ``fifo_wr_valid``, because the packer counts as busy while
it has a word in its output flop and the idle is registered once more. The
packer also counts as busy while it holds a byte or owes a pad. The
margins that the FIFO relies on are stated in Interface specification,
section Encoder FIFO writes.

The registered idle also falls a cycle late. That is safe because the
front end holds ``fe_idle`` low from the admission of a group until the
credit of its last entry has returned, so ``enc_idle`` never reads idle
with data in flight.

The FIFO keeps its 128 words in two ``fakeregfile_64x64`` register files
banked by word parity, so words 2k and 2k + 1, which make frame k, sit in
row k mod 64 of the even and the odd bank. The write side stores one word
a core cycle into the bank that the low bit of its pointer selects. The
read side reads the same row of both banks in one fabric cycle, so it
takes a whole frame a cycle.

- The write pointer crosses as a gray count of words. The read side reads
  frame k once the crossed pointer covers both of its words.
- The read pointer moves by whole frames, so it crosses back as a gray
  count of frames, and the write side doubles it for its free count.
- The entry flag of frame k sits in flops and is written only with the
  even word. The read registers it beside the macro outputs, so a later
  write of the same row cannot change the flag of the frame held there.
- The read pointer advances when a frame is read, not when the funnel
  takes it. The macros hold their outputs until the next read, so the
  frame read last counts as a third stager slot beside the two frames in
  flops, and it moves into the flops whenever they have room. A read is
  issued while a written frame waits and that slot is empty or the flops
  have room. The funnel's ready therefore never reaches the
  read enable, and a hart whose FIFO holds frames offers one every fabric
  cycle.
- While the other side is down, each side clears its own pointer, and the
  read side also empties the stager.

The hart's enable crosses to the encoder as a request
(``sbt_fifo_rd_en_req``) that the fabric side changes only after the core
side has answered its last change, so a short enable or disable is never
lost. The core side answers with two flags, each through its own two-flop
synchronizer:

- The acknowledge (``sbt_fifo_wr_ack``) is high while the encoder is
  enabled or has not yet stopped. It has stopped once ``enc_idle_front``
  is high and a settle count of four core cycles has run since the enable
  fell, which covers the cycles that the idle takes to fall when a STOP
  is owed. Only the acknowledge paces the request.
- The busy flag (``sbt_fifo_wr_busy``) is high while the encoder is
  enabled, until ``enc_idle`` is high after the same settle count, and
  while the FIFO holds words. ``fifo_done`` is high while the request
  is low and either this flag is low with the stager empty or the core
  side is down. The flush, STATUS.IDLE and the lock on the hart's
  configuration registers wait for it.

A hart enabled again therefore starts once its front end has written the
stop marker, while its queues, data unit and back end may still hold
entries of the earlier session and the funnel may still be reading its
frames. The new session's entries queue behind them, so its words follow
the earlier ones in the FIFO.

``make synth-enc_back`` synthesizes the back-end unit alone, flattened,
with the boundary delays of the SDC on every boundary port (Port delays
below). Sign-off, section Synthesis before placement, gives its figures.

Front-end credits and unit boundary
-----------------------------------

The front end (``sbt_frontend``) and the back-end unit (``sbt_enc_back``)
are laid out as separate blocks, so every port between them, and every
port that leaves the encoder, starts or ends at a flop. We add one stage
for this. Stage 8 registers the main entry, the payloads and their push
strobes, and the queues are written one cycle after stage 7. The
``trigger`` pulse is registered from the stage 3 match and its judge flag,
so it leaves a flop and still pulses 4 cycles after the retire port, with
the stage 4 decision of its group. The extra stage does not change the
stream, because credits are charged in stage 4 and it only delays the
writes.

======================  ========================================================
port                    path inside the front end
======================  ========================================================
rt_*                    straight into the stage 1 flops
hart_enable             gated with ``fabric_reset`` into the stage 1 enable
time_count              straight into the stage 5 timestamp
fabric_reset            registered once, and the registered copy clears the
                        front end. The port itself only clears the stage 8
                        pushes, ``stall`` and ``trigger``.
fifo_free               registered, then compared with OVF_SPACE into a second
                        flop, so the overflow marker sees the FIFO space two
                        cycles late
evq_take, bq_take       select between two precomputed credit sums, which reach
                        only the credit flops
cfg_*                   quasi-static, held in the filter from the stage 1
                        enable and sampled by the ingress at stage 4
me_push, me_entry       stage 8 flops
bp_push, bp_data        stage 8 flops
stall, trigger          flops
fe_idle, fe_idle_pipe   flops
ovf_count_gray          flops
======================  ========================================================

Because the front end clears a cycle after the queues, a fabric reset
that lasts one cycle would otherwise let stage 8 write an entry into the
emptied queue. The port's own clear of the stage 8 pushes covers that
cycle.

The back-end unit returns each queue's take through a register. A pop
therefore reaches the credit counts two cycles after it happens, and the
credits are one cycle conservative. A late take can only make the counts
low, never high, so admission stays safe and the credit checkers hold. We
keep the stall thresholds of Interface specification, section Overflow and
stall. The threshold bounds what the groups after a stall decision can
still charge, and those charges are already counted in stage 4 whatever
the takes do. The stall decision also leaves out the takes of its own
cycle and counts them a cycle later, so no take reaches the stall flops.
Each of the two cycles can leave a count one entry low, so stall can rise
up to two cycles earlier than with an immediate take. That costs effective
queue depth but never drops a group. The stall run is counted from the
registered ``stall`` and compared with STALL_LIMIT minus one, which keeps
the same limit.

The unit test (``make unit-frontend``) presents the takes a cycle after
the pops in four cases: the full end of the main queue (32 entries, then
the overflow marker only once the second take is back), the full end of
the barrier queue (15 groups of four payloads, then the marker at the
sixth payload credit), the empty end (no idle while an entry or a take is
outstanding) and stall mode with two trap records in every group and
slow draining (no group dropped).

Every single-cycle loop closes in one cycle. Two of them are built as
follows:

* The return-stack walk tracks the entries below the pointer and the room
  up to the depth, each capped at four, and the signed change of the
  pointer and the count. The full pointer and count are added once after
  the fourth lane. The bank writes are registered and land a cycle later,
  and the top two reads forward a write still in flight.
* The map fill compares the count before the increment with BMAP minus
  one, held in a flop, instead of comparing the incremented count with
  BMAP.

Sync control decodes the call and return classes in stage 4, so stage 5
passes decoded classes, not record kinds, into the return stack.

``make synth-enc_front`` times the front end alone, flattened, with the
SDC's boundary delays. Sign-off, section Synthesis before placement,
gives its figures against the margin that every path must keep before
placement.

Synthesis
---------

``make synth-encoder`` maps one encoder with the OpenROAD flow and keeps
the front end, the back end and each of their units as modules of their
own, so the check prints an ASAP7 count for every unit beside its budget.
A unit's row counts only its own logic, the queues share one row, and the
RAM macros are counted apart and left out of the budgets. The flow's
slang front end names every module after its instance path, so a hook
that runs before synthesis gives each kept unit its RTL name back.

We keep the boundaries with ``SYNTH_KEEP_MODULES`` and leave
``SYNTH_HIERARCHICAL`` off, because the hierarchical script would also
keep every other module above the platform's minimum size. ABC cannot
optimize across a kept boundary, so the kept netlist is larger and has
paths that the flattened one does not (sync control into the return stack,
for example). Its slacks are printed for reference only.
``make synth-encoder`` therefore also maps the same encoder flattened (the
``encoder_flat`` variant) and judges the timing there. That netlist is the
one that ``make synth`` uses and the one that ``make gls`` simulates
unless the build folder holds the routed netlists of all three encoder
units. ``make pnr`` does not use it. Each encoder unit is synthesized
from the RTL in its own block run (``sbt_frontend``, ``sbt_enc_data`` and
``sbt_enc_back``, flattened, with the boundary delays of the SDC), and the
two-hart parent is synthesized from the RTL with those three modules as
blackboxes (Layout below).

``make synth`` builds the full-size block from three flow variants:

============  ================================================  ============
variant       design                                            step
============  ================================================  ============
encoder_flat  ``sbt_encoder``, flattened                        synthesis
shell         ``sbt_top`` at 8 harts and 64 KB, with            synthesis,
              ``sbt_encoder`` as a blackbox                     netlist only
top           the two netlists joined                           link and
                                                                timing
============  ================================================  ============

``sbt_encoder`` has no parameters, so one netlist serves all eight harts
and the encoder is mapped once. slang gives the blackbox the localparams
of its include files as parameters, which the OpenROAD netlist reader
rejects, so the hook drops them after checking that every copy carries
the same values. OpenROAD cannot link the shell alone, because it has no
view of the encoder. The top variant links the whole block with all eight
encoders and times it as one netlist. Its check prints the worst slacks
twice, over every endpoint and over the endpoints outside the encoders,
because the encoders' own paths would otherwise hide those of the fabric
side. A missing netlist stops the run, and the check fails on a negative
slack or a unit over budget.

Before placement the clock path groups are judged, and hold is judged
without the input ports, whose hold buffers come at the clock tree step.
The reset synchronizers drive every flop of their domain without buffers
at this stage, so the recovery and removal checks and the setup paths
that leave a synchronizer are printed for reference and judged from
placement on.

Layout
------

The two-hart build is laid out unit by unit from one config and one SDC.
``make pnr`` lays out four units:

* ``make pnr-enc_front``, ``make pnr-enc_data`` and ``make pnr-enc_back``
  lay out one encoder unit each from the block config that the parent's
  block rule reads, with the rule's own goal (``generate_abstract``). That
  single run is the unit's sign-off and also the block that the parent
  uses. Each block config overrides the unit name, includes the common
  block settings below and repairs hold to 20 ps before routing. The data
  unit's and the back end's also set their own floorplans (Floorplan
  below).
* ``make pnr-fabric`` lays out the fabric side at two harts and 16 KB from
  the main config.

The units run side by side. A detailed router takes up to 22.5 GB of the
24 GB machine and the other steps a few GB each, so every flow stage and
sign-off check of a unit holds one lock file of the build folder shared,
and each detailed route holds it alone. A router that waits for the lock
first takes a second lock file that every shared holder passes through,
so steps that start later queue behind it. The routers run on six
threads (``PNR_ROUTE_JOBS``), the count at which their peak memory was
measured, and the other steps on every core (``FLOW_JOBS``). Only the
detailed route runs with jemalloc preloaded, which returns the router's
freed pages between batches of workers. Under jemalloc, OpenROAD's timing
search on more than one thread ended on a segmentation fault in the
full-size check of ``make synth``, where the same check passed on one
thread or under glibc's allocator. Sign-off, section Layout, lists the
layout targets and what each one checks.

Port delays
~~~~~~~~~~~

Every port delay of a layout unit is taken from the clock as it reaches
that unit's own flops, not from the ideal edge at the port. This holds for
the boundary ports, the retire, stall and timebase ports, an encoder
unit's core reset and the fabric's ports alike. The flops on the far side
of a port see a clock tree of matching depth, so a unit's own insertion is
common to both ends of a boundary path and is charged to neither side.

``set_input_delay`` and ``set_output_delay`` therefore name a reference
pin (``-reference_pin``), the clock pin of the unit's first flop by name,
so that every step picks the same pin. The macros are left out, because
their clock pins sit at the end of a tree of their own. Before the clock
tree is built the reference arrival is the ideal edge. Once the clock is
propagated it is that leaf's insertion at each corner, early for hold and
late for setup. ``write_sdc`` keeps the reference pin, so every later step
of the flow reads the same constraint.

=====================  ====================  ====================
port class             maximum delay         minimum delay
=====================  ====================  ====================
boundary input         65% of the period     0
boundary output        65% of the period     0
=====================  ====================  ====================

A port that leaves the block keeps the budget of Interface
specification, section Port timing, in every unit. A gray port of a unit
takes a maximum delay of 400 ps, 40% of the 1,000 ps gray bound, and
configuration ports are false paths. The fabric side holds both reset
synchronizers and the timebase. Its raw reset inputs are cut only on
their paths into the synchronizers' flops, so the release of every flop
that a synchronizer clears is timed as recovery and removal. An encoder
unit's core reset comes from the fabric side's ``enc_reset_n`` and is a
boundary input, and ``time_count`` and ``enc_reset_n`` are boundary
outputs of the fabric side.

Both minimum delays of a boundary are 0. The driver holds its output
until the clock edge at its own flops, and the receiver takes an input
that may change from that edge on, so one figure covers the two sides
and no hold window is left unchecked between them. The difference between
the two units' insertion is not covered by it, and only the joined
layout checks it.

The driver's and the receiver's 65% cover the period and leave 30%
(500 ps) for top-level wire and the difference between the two units'
insertion. The insertion differs by corner and by unit (the fabric's
clk_core tree is shallower than an encoder unit's), so one fixed latency
figure would not do. The maximum delays between the two clocks and to a
gray output port still ignore clock latency. Each unit's report prints
its insertion at each corner, and Sign-off, section Layout, gives the
routed figures.

The two paths below are a boundary input and a boundary output of the
front end at 600 MHz (1,667 ps). ``evq_take`` goes straight into the
credit select, and ``me_push`` leaves a stage 8 flop. Before the clock
tree the reference arrival is 0. An input's maximum arrival is then
0.65 x 1,667 ps = 1,083.6 ps, which leaves 583.4 ps to the capturing flop,
and its hold arrival is 0. An output must be
valid 1,083.6 ps before the next edge, at 583.4 ps, and is held from the
edge at 0. After the clock tree every figure adds the reference leaf's
insertion at that corner, late for setup and early for hold.

==============================  ==================  ==========================
check                           before the tree     after the tree
==============================  ==================  ==========================
``evq_take`` setup arrival      1,083.6 ps          1,083.6 ps + late
``evq_take`` hold arrival       0                   early
``me_push`` setup required      583.4 ps            583.4 ps + late
``me_push`` hold required       0                   early
==============================  ==================  ==========================

Late and early are the reference leaf's insertion at the corner, which
the sign-off check of each unit prints. The capturing flop of
``evq_take`` and the launching flop of ``me_push`` hang on the same tree
as the reference leaf, so after the tree each path keeps its 583.4 ps less
the difference between its own leaf and the reference leaf. An input's
hold margin is what its own path gives less the difference between its
leaf and the reference leaf, and the flow adds hold buffers where that
falls short, at the clock tree step. Timed from the
ideal edge instead, every boundary input would need about 300 ps of hold
buffers (Design review, R23 to R25).

Floorplan
~~~~~~~~~

The blocks share one floorplan setting (``syn/blocks/block_common.mk``):

* The utilization is 35% and the placement density 0.55, because about a
  thousand boundary pins meet their first flops along the block edges.
* Routing goes up to M5. M6 and M7 are left to the parent's power stripes
  and wires over the block.
* Hold is repaired by the flow's own step with its default buffer limit.
* Pin regions (``syn/blocks/pin_regions.tcl``) put the retire and memory
  record inputs on the left and bottom edges, the configuration and
  controls on the top edge and the outputs and ``dq_take`` on the right
  edge, so that the front end's outputs face the data unit's and the back
  end's inputs.

The back end and the data unit have floorplans of their own
(``syn/blocks/sbt_enc_back/``, ``syn/blocks/sbt_enc_data/``) at 30%
utilization. Their register files (sixteen in the back end, twelve in the
data unit) block M1 to M4 and the blocks stop at M5, so no horizontal
wire can cross a macro. The macros therefore stand in two rows of equal
length along the top and bottom edges, pins to the left, from a quarter
of the core width to its right end (``syn/blocks/macro_rows.tcl``). The
band between the rows holds the logic and every wire towards the
outputs. Each macro's 2 um halo is drawn as a hard placement blockage,
because the placer ignores its own halos once every macro is fixed.

Every macro origin lies on a 0.432 um grid in x and a 2.16 um grid in y,
common multiples of the site, the row and the M3 to M5 track pitches, so
the macros' M4 pins lie on M4 tracks. A macro off that grid passes global
routing, but the detailed router finds no path into its pins (DRT-0255),
so the rule applies to any hand placement.

Each of the two pin files reads the placed macro boxes
(``syn/blocks/macro_edges.tcl``) and keeps every pin stretch 6 um clear of
them. No input pin faces a macro. The back end's pins:

==========================================  ====================================
pins                                        edge
==========================================  ====================================
``me_*``, ``bp_push``                       left
``dp_*`` (``dp_take`` too), ``data_idle``   left
low half of ``bp_data``                     left
high half of ``bp_data``                    bottom, left of the macro row
``cfg_*``, ``hart_enable``                  top, left of the macro row
``fabric_reset``, ``fifo_free``             top, left of the macro row
clock and reset                             top, left of the macro row
every output                                right, between the macro rows
==========================================  ====================================

The data unit's pins:

==========================================  ====================================
pins                                        edge
==========================================  ====================================
``dq_push``, ``dq_take``                    left
low half of ``dq_data``                     left
high half of ``dq_data``                    bottom, left of the macro row
``cfg_*``, ``hart_enable``                  top, left of the macro row
``fabric_reset``, clock and reset           top, left of the macro row
``dp_*`` (``dp_take`` too), ``data_idle``   right, between the macro rows
==========================================  ====================================

The rows let the blocks stop at M5, so M6 and M7 over them stay free for
the parent.

Block reuse
~~~~~~~~~~~

No flow output is committed, so every unit is laid out from the tree in
the build folder. The stock flow's block rule has no prerequisites, and
its synthesis does not depend on include files or hook scripts, so after
such a change it would link the old blocks. A layout run therefore leaves
a stamp in the build folder with the hash of its sources, and ``make
pnr-top2`` reuses a block's abstract only from the same build folder and
only while that stamp matches the tree. Otherwise it lays the block out
again. The hash covers exactly what a unit's layout reads:

* The RTL file of every module in the unit's hierarchy, which slang
  elaborates as the flow's synthesis does, with the blocks and RAM macros
  as blackboxes. Each module is in a file named after it.
* Every include file.
* The SDC, and every makefile, script and file list that the unit's
  config reads.
* For the parent, the hash of each of its blocks.

Note that the hash does not cover the flow, the tools or the platform
files.

Front-end data items
--------------------

Data items in the front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory records of a group are registered in stage 1 with its block
records and carried by ``sbt_items`` to stage 7. Stage 1 also forms each
record's table index from the low five bits of its block's start and its
offset, so only a 5-bit add is needed. Carries move upward only, so these
bits equal bits 4:1 of the full instruction address.

An item is traced when its block record is traced as a block by the lane
walk in stage 4 and the data mode selects its kind. This is the same
per-lane decision that sets the record bits handed to stage 5, so trap
records, filtered blocks, the record at which tracing ends and blocks seen
while the trace is closed send no items. Items of a dropped group are
dropped with it.

Data credits
~~~~~~~~~~~~

Admission keeps a third credit count beside the main and barrier counts,
for the data queue (``SBT_DQ_DEPTH`` entries). A group is charged one
entry for each traced item, or one entry when it has barriers and no item.
One credit is held back for a periodic SYNC, as for the barrier queue,
because stage 5 can place that SYNC in a group that has neither an item
nor a barrier, and the group then needs a count entry. A group refused by
any of the three queues is dropped whole and starts an overflow like any
other.

The overflow marker also waits for data credits (Interface
specification, section Overflow and stall), enough for its own count
entry, the held-back credit and four entries for the first group after
it. A stop marker that closes an open trace writes one count entry.

The data unit returns its take (0 to 4 entries) through a register, and
the take selects one of five precomputed sums, so it reaches only the
credit flops. Credits are one cycle conservative, as for the other queues.
``fe_idle`` also needs every data credit back.

With the data mode off no entry is written and no data credit is charged
or checked, so the stream is that of a hart without data trace.

Forming the data-queue entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 6 forms up to four entries from the traced items and the final
barrier codes of the group (the periodic SYNC included), and stage 7
registers them. Stage 8 in ``sbt_frontend`` drives ``dq_push`` and
``dq_data``, and the port's own fabric reset clears ``dq_push`` as it
clears ``bp_push``.

The entries follow the items in program order. Because a lane's barrier is
written ahead of the lane's items, each entry's BEFORE counts the barrier
lanes after the previous item's block up to and including its own block.
The last entry's AFTER counts the barrier lanes behind it. A group with
barriers and no item writes one entry with ITEM clear and the count in
AFTER. The BEFORE and AFTER fields of a group's entries therefore add up to
its ``bp_push``.

Data items also count toward SYNC_PER. Stage 7 adds each lane's traced
items to the packet count of that lane, after the lane's barrier, so an
aligned SYNC leaves the items of its own block and later blocks in the
count.

Stall threshold of the data queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Interface specification, section Overflow and stall, gives the data
queue's threshold. Its fixed part covers four groups of four entries after
the stall decision (three that the core presents after the registered
``stall`` and one because the decision is a cycle old) and two held-back
credits, and each group in stages 1 to 3 adds four entries. The marker in
stall mode also waits until the data credits are above that threshold.
The threshold counts only while the data mode is on.

Data work by stage
~~~~~~~~~~~~~~~~~~

==========  =========================================================
stage       data work
==========  =========================================================
1           memory records registered, table index formed
4           item selection by mode, data demand, data-queue admission
            and credits, data-queue stall threshold
5           traced items registered, periodic SYNC's count entry
            charged when the group has neither an item nor a barrier
6           data entries formed with their barrier counts
7           data entries registered, items added to the packet count
8           ``dq_push`` and ``dq_data`` registered
==========  =========================================================

The unit test (``make unit-frontend``) checks every data entry against a
reference in the testbench that forms them from the rules above: items on
both sides of a trap record, the items of an untraced block, loads only
and stores only, groups with barriers and no item, a data-queue overflow
with loads in the recovery group, and stall mode with a trap record and
four items in every group while the data queue drains one entry a cycle.

Data unit
---------

The data unit (``sbt_enc_data``) sits between the front end and the
back-end unit. It holds the data queue (``sbt_dq``) and the
data compressor (``sbt_dcmp``). The front end writes one entry for each
traced item, or one count entry for a group with barriers and no item. The
compressor turns each entry into data packets and tokens for the back
end's output queue, one token for every barrier that the entry counts.
The VA width and the table size are sampled when ``hart_enable`` rises,
as in the back end, because the register file may take new values while
the unit still drains entries written under the old ones.

Ports
~~~~~

Every output leaves a flop. Every input reaches a flop through at most a
clear gate or a small adder.

================  =====  ====  ================================================
port              width  dir   meaning
================  =====  ====  ================================================
``cfg_hart``      29     in    hart configuration, only VA is read
``cfg_data``      7      in    HART_DCFG bits 6:0, only TABLE is read
``hart_enable``   1      in    configuration is sampled on its rising edge
``fabric_reset``  1      in    discards the queue, the pipeline and the table
``dq_push``       3      in    entries written this cycle, 0 to 4
``dq_data``       300    in    four entries of ``SBT_DE_W`` bits, first low
``dq_take``       3      out   entries read a cycle earlier (credit return)
``dp_push``       3      out   output entries pushed this cycle, 0 to 4
``dp_data``       308    out   four entries of ``SBT_DP_W`` bits, first low
``dp_take``       3      in    output entries taken by the former
``data_idle``     1      out   registered, see Idle rule
================  =====  ====  ================================================

Entry layouts
~~~~~~~~~~~~~

A data-queue entry is 75 bits and is stored as two 64-bit words. BEFORE is
nonzero only ahead of an item, and AFTER only on the group's last entry.

=========  =====  ============================================================
field      bits   meaning
=========  =====  ============================================================
ADDR       64     effective address as presented
INDEX      4      ((block start + offset) >> 1) mod 16
ITEM       1      the entry holds an item (clear in a count entry)
BEFORE     3      barriers of the group ahead of the item
AFTER      3      barriers of the group behind its last item
=========  =====  ============================================================

An output entry is 77 bits. A token has LEN 0 and TOKEN set. Packet bytes
beyond LEN are zero.

=========  =====  ============================================================
field      bits   meaning
=========  =====  ============================================================
DATA       72     packet bytes, byte 0 in bits 7:0
LEN        4      1 to 9 for DMAP, DPMAP or DADDR, 0 for a token
TOKEN      1      the entry closes an interval of the data sub-stream
=========  =====  ============================================================

Data queue
~~~~~~~~~~

The queue has four banks of 16 rows, and each bank is a pair of
``fakeregfile_64x64`` macros behind ``sbt_ram_rf``. Entry k of a push goes
to bank (write pointer + k) mod 4, so a group lands in one row of each
bank. The push is registered before the macro write, as in the barrier
queue.

The read register of each bank's macro pair holds the bank's head, so the
queue keeps no copy of it in flops. A take that pops a bank issues the
read of its next row in the same cycle, and a bank with no head reads as
soon as a row is there. A row is read no earlier than two edges after its
write, so an entry reaches the head three cycles after its write at the
earliest, which the first-entry latency below counts on. The compressor's
take therefore reaches the macros' read enables within the cycle. The
compressor sees a window of the four oldest entries, one
from each bank, and takes 0 to 4 of them in order.

Compressor pipeline
~~~~~~~~~~~~~~~~~~~

A read set holds barriers only at its ends. The compressor stops a read
before an entry whose BEFORE is nonzero, unless that entry is first, and
after an entry whose AFTER is nonzero. It reads only while fewer than 6
read sets are between stage 1 and the packet stage. A set returns its
credit in the cycle the packet stage pops it. At one read a cycle a set
holds its credit for six cycles, which is also the depth of the read-set
buffer. The buffer keeps only the control fields of a set in flops (item,
hit, length and barrier counts). The deltas go into four
``fakeregfile_64x64`` macros, one a lane, written from s3 at a row pointer
of their own. Their read registers hold the head set's deltas, and the
next row is read in the cycle that pops the head, or as soon as it is
written into an empty buffer, so a set's deltas reach the read registers
exactly when the set becomes the head. A row is never read at the edge
that writes it. The bytes past the trimmed length are cleared at the
output lane.

=====  ===========================================================================
stage  work
=====  ===========================================================================
s0     window from the bank read registers, take count, read-set credit
s1     reference address and stride source, valid bits, last addresses and
       the previous item updated in order
s2     low 32 bits of A - R, high 32 bits without the low carry
s3     low carry added to the high half, canonical from bit VA-1, deltas
       written into the payload macros
s4     stride fit, hit compare, strides written, sign-run trim
s5     read-set buffer (6 sets) and payload read registers, packet stage, then
       ``dp_push`` and ``dp_data``
=====  ===========================================================================

Stage 1 registers only the fields that later stages read: the four
addresses, the masked indexes, the item bits of the lanes taken, the
first entry's BEFORE and the set's AFTER. Addresses are kept as presented
up to the subtract. Every later use is modulo 2^VA, so only the delta is
canonicalized.

The valid bits and last addresses are updated at s1 as each read set
passes, because they need no arithmetic. Every item therefore finds its
reference address there, from an earlier item of the same read or from the
table, and the only loop is the table write itself. Each source of a
reference (a table entry, an earlier lane, the previous item) has its own
select, at most one of them set, so each reference bit is one AND-OR
rather than a mux tree. An entry written by a read takes the address of
the last lane that names it, through a one-hot select from a small
priority decode, and the strides are read and written the same way at s4. A barrier that opens a read set hides the table from its
items, and one that closes a set clears the table behind it.

The stride needs the delta, so it is compared and written at s4. An item
whose entry was last written by an earlier item of the same read takes
that item's new stride from the same stage. Otherwise every older read set
has already written its stride by the time the item reaches s4. A hit is
``valid and fits and delta[15:0] == stride``, where fits means bits 63:15
of the canonical delta are one sign run. This equals the hit rule of the
packet format because a stride always fits in 16 bits. The trim is the
shared ``sbt_trim`` of the address compressor.

The packet stage sends a read set in phases: the barriers before its
first item (a DPMAP when the data map holds bits, then one token each), its
items, and the barriers behind its last item. It sends up to four entries a
cycle and only while at least four output credits are free. Items go in
order while their entries fit, so a read set of four items that produces
at most four entries takes one cycle. A running count of the entries ahead
of each item gives the lane of its DMAP and DADDR, and each output lane
selects the one item that lands there. A set with barriers takes one cycle
more for each barrier run, and up to two more when its items need more
than four entries.

The first output entry leaves on ``dp_push`` 10 cycles at the earliest
after its entry is presented on ``dq_push``: 2 cycles to the macro write,
2 to the bank's read register, then s0 to s5 and the output register (Back-end
idle below).

Idle rule
~~~~~~~~~

``data_idle`` is registered. It falls the cycle after a cycle with a
nonzero ``dq_push`` and stays low while the queue, its bank heads, the
pipeline or the read-set buffer holds anything, while the data map holds
bits, and while any output credit is out. Note that the data map empties
only at a barrier, so a hart's data unit is idle only after its last
interval was closed.

Fabric reset
~~~~~~~~~~~~

The unit registers ``fabric_reset`` once and clears its state from the
registered copy, in the cycle after the reset cycle. The input arrives
late, so it reaches only that flop and the clear gates of three port
registers. In the reset cycle the raw input drops the queue write and
zeroes ``dq_take`` and ``dp_push``, and the registered copy zeroes them
again in the cycle after it. Neither port therefore carries anything from before the reset. A queue
write in the second cycle is kept. The output credits return to 16 and a
``dp_take`` in either cycle is ignored. ``data_idle`` is computed as if
the unit were already empty in the second cycle.

Verification
~~~~~~~~~~~~

``make unit-data`` runs seeds 1, 2 and 3. The bench holds its own
item-by-item model written from the packet format and checks every output
entry in order (bytes within LEN, LEN and TOKEN). It covers VA 39, 48, 57
and 64, table sizes 0, 4, 8 and 16, random barrier counts (count entries
and back-to-back barriers included), random ``dp_take`` back-pressure and a
fabric reset in mid-traffic followed by a push in the first cycle after
it. Directed cases cover four accesses of one instruction in one read, a
strided loop with a barrier between two accesses, back-to-back reads on
one entry, strides at +32767, -32768, +32768 and -32769, Sv39 addresses
in the upper half, and a stalled back end that returns no credit while 24
misses go through, after which the compressor must have stopped with
fewer than four credits free. The checker ``sbt_data_sva`` is bound to the
unit and checks push and take counts, queue fill, output credits, tokens
against counted barriers, and quiet outputs after a fabric reset.

Back-end data path
------------------

Data packet output queue
~~~~~~~~~~~~~~~~~~~~~~~~

The data unit writes its data packets and tokens into an output queue that
sits in the back-end unit. It holds 16 entries of 77 bits in flops (nine
packet bytes, a length and a token bit) and takes up to four entries a
cycle on ``dp_push``, lowest lane first. The data unit keeps a credit for
every entry, so a push never finds the queue full. The former reads the
three oldest entries and takes up to three a cycle. The number it took
returns one cycle later on ``dp_take``. A fabric reset empties the queue
in the cycle it arrives, like the main and barrier queues.

The flops are arranged as four banks of four rows, and entry n of the
stream is placed in bank n mod 4, as in the barrier queue. The lanes of a
push are turned by the low two bits of the write pointer, so every bank
takes at most one entry a cycle and only the bank write enables depend on
``dp_push``. The three oldest entries are always in three different
banks. Each bank reads the row of the read pointer, or the next row when
the bank lies below the read pointer's bank, and the four bank outputs are
turned back by that bank to give the heads in order. The former reads
every field of an entry, so all 77 bits stay in flops.

Data packets in the former
~~~~~~~~~~~~~~~~~~~~~~~~~~

The former builds a data beat from the head of the output queue into a
register of its own. A data beat holds up to three whole data packets and
at most 16 bytes, so a data packet is never sliced. The former loads it
whenever the register is empty or its beat leaves in the same cycle, with
or without a pass in hand, so a stream of data packets alone drains at the
packer's rate.

When a pass beat and a data beat are both ready, they take turns, and a
pass never gives up the output in the middle of a sliced packet. The
choice depends on flops only, so ``former_ready`` stays off the queue
head.

While data trace is on, the former keeps the barriers and the data
sub-stream in step with the tokens:

* A token at the head is taken when no token is held. Taking it costs no
  beat.
* A pass that holds a barrier waits until a token is held and the data
  beat register is empty. The data packets of the closing interval
  therefore reach the packer ahead of the barrier, and ahead of the PAD
  in front of an aligned SYNC.
* While a token is held, no entry is taken. The token is released when
  the pass that holds the barrier ends.

The former keeps taking data packets while a pass waits for its token, and
the data unit needs only output space from the former, so the two cannot
deadlock. With data trace off, no entry is ever offered and no pass
waits.

Data config byte
~~~~~~~~~~~~~~~~

The back end samples ``cfg_data`` when the hart is enabled, as it does the
hart configuration. While the mode is not off, it sets bit 15 of the sync
config, and the former places the data config byte (mode in bits 1:0,
table code in bits 3:2) after the two config bytes of every SYNC and of
the sync contents of every TRAP. With the mode off, the byte is left out
and bit 15 is 0. Packet format, section Header codes, gives the packet
lengths. The longest packet, a TRAP at VA 64 with data trace on, is 34
bytes and leaves the former in three beats.

Back-end idle
~~~~~~~~~~~~~

``back_idle`` is registered. It is high only while the main and barrier
queues are empty, the back end and packer hold nothing, ``data_idle`` is
high and the output queue is empty.

We count from a data-queue write at the data unit's input (cycle 0). The
data unit lowers ``data_idle`` in cycle 1, and ``back_idle`` falls in
cycle 2, so the FIFO-side flop gates the store from cycle 3. On the back
end's side, a data packet pushed on ``dp_push`` in cycle d is in the
output queue in cycle d+1, in the former's data beat register in cycle
d+2, at the packer in cycle d+3 and at ``fifo_wr_valid`` in cycle d+4 at
the earliest. The data unit's first entry leaves on ``dp_push`` no earlier
than cycle 10 (see Data unit), so the first data word comes no earlier
than cycle 14. Interface specification, section Encoder FIFO writes,
states the margin that this leaves.
