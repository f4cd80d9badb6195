Packet format
=============

Each hart's encoder writes one byte stream. The stream is a sequence of
packets, each a one-byte header followed by a payload whose length follows
from the header and the hart's configuration. The low nibble of the header
is the packet type and the high nibble is a field of that type. Multi-byte
fields are little-endian, and bit fields are numbered from bit 0 of the
first byte.

We designed the format for a decoder that holds the program image. The
decoder walks the image from a known address and consumes packets only
where the program made a decision the image cannot tell it.

Header codes
------------

======  ========  =====================================  =================
type    name      high nibble                            total length
======  ========  =====================================  =================
0x0     PAD       must be 0 (the byte is 0x00)           1
0x1     MAP       map bits 0 to 3                        1 + ceil((BMAP-4)/8)
0x2     PMAP      map bits 0 to 3                        2 + ceil((n-7)/8)
0x3     ADDR      bit 4 form, bits 7:5 length minus 1    1 + L
0x4     JTC       cache index                            1
0x5     SYNC      reason                                 16 + A
0x6     TRAP      bit 4 epc form, bits 7:5 length - 1    17 + L + A
0x7     OVF       bit 4 form, bits 7:5 length minus 1    1 + L
0x8     STOP      bit 4 form, bits 7:5 length minus 1    1 + L
0x9     JCOUNT    count 1 to 15, or 0 for a long count   1, or 3
0xA     DMAP      data map bits 0 to 3                   4
0xB     DPMAP     data map bits 0 to 3                   2 + ceil((m-7)/8)
0xC     DADDR     bit 4 is 0, bits 7:5 length minus 1    1 + L
======  ========  =====================================  =================

Types 0xD to 0xF and a type 0 byte other than 0x00 are reserved, and a
decoder that meets one reports a format error. In the table, L is the
length of a compressed address (1 to 8 bytes), A is the length of a full
address, ceil(VA/8) (5, 6, 8 and 8 bytes for VA of 39, 48, 57 and 64),
n is the bit count of a partial map and m that of a partial data map. A
SYNC or TRAP is one byte longer while data trace is on (see Sync
contents). Types 0xA to 0xC appear only while data trace is on. A negative byte count in the
table means zero bytes.

Field sizes
-----------

==================  ======  ===============================================
field               bits    encoding
==================  ======  ===============================================
map bits            1-32    bit i is the i-th oldest outcome, 1 is taken
partial count       5       1 to 31, always below BMAP
compressed address  8-64    trimmed two's complement value, see below
form                1       0 delta, 1 XOR
cache index         4       0 to 15
reason              4       see the reason table
config              16      see the config table
privilege           2       in bits 1:0 of its byte, bits 7:2 are 0
full address        8A      the low VA bits, sign-extended to 8A bits
context             32      context ID of the block
timestamp           64      binary timebase count
cause               7       in bits 6:0 of its byte, bit 7 is 0. Bit 6 is
                            the interrupt flag and bits 5:0 the code
jump count          4-16    1 to 65535
==================  ======  ===============================================

Map packets
-----------

A MAP carries exactly BMAP bits. Bits 0 to 3 sit in the header's high
nibble and bit 4 onward fill the following bytes from bit 0 up. A PMAP
carries n bits (1 to BMAP-1). Its second byte holds n in bits 4:0 and map
bits 4 to 6 in bits 7:5, and map bit 7 onward fill the bytes after it.
Unused bits at the end of either packet are 0.

A MAP is written as soon as the map fills. A PMAP is written only ahead of
a barrier (SYNC, TRAP, STOP or OVF) when the map holds at least one bit.

Address compression
-------------------

A target is always taken as its low VA bits, sign-extended from bit VA-1.
The reference R is kept in the same canonical form. For a target T the
encoder forms two values:

* delta, D = (T - R) mod 2^VA
* XOR, X = (T xor R) mod 2^VA

Each value is sign-extended from bit VA-1 to 64 bits, and trimmed to the
fewest whole bytes L (1 to 8) whose sign extension from bit 8L-1 gives the
same 64-bit value. The encoder finds L by inverting the value when bit 63
is set and counting the leading zeros c, so L = ceil((65 - c) / 8). This is
the regime run count of Posit Decoder analysis, sections 2(2) and 2(3),
applied to whole bytes. The shorter of the two forms is sent, and delta is
sent when they tie. The payload holds the low L bytes of the chosen value.

The decoder sign-extends the payload from bit 8L-1, adds it to R or XORs it
with R, keeps the low VA bits and sign-extends them from bit VA-1. The
result is always canonical, so a non-canonical target is reported by its
low VA bits.

The reference is updated as follows:

* every SYNC sets R to its address
* every TRAP sets R to the handler address in its sync contents, after its
  epc has been compressed against the old R
* every uninferable transfer sets R to its target, whether the target was
  sent as an ADDR, found in the jump-target cache or predicted by the
  return stack
* STOP and OVF addresses are compressed against R and leave it unchanged

Sync contents
-------------

A SYNC and the tail of a TRAP carry the same fields in this order: config
(2 bytes), privilege (1 byte), full address (A bytes), context (4 bytes)
and timestamp (8 bytes).

=====  ===============  ==================================================
bits   field            encoding
=====  ===============  ==================================================
1:0    VA               0 for 39, 1 for 48, 2 for 57, 3 for 64
6:2    BMAP             BMAP minus 1
8:7    JTC              0, 1, 2, 3 for 0, 4, 8 and 16 entries
14:9   RAS              return-stack depth, 0 to 32
15     DATA             1 when data trace is on and a data config byte
                        follows the config
=====  ===============  ==================================================

While data trace is on, one data config byte follows the two config bytes,
so the privilege and everything after it move up by one byte. With data
trace off, bit 15 is 0 and no byte is added, so the stream is exactly that
of a hart without data trace.

=====  ===============  ==================================================
bits   field            encoding
=====  ===============  ==================================================
1:0    mode             1 loads, 2 stores, 3 both (0 is never sent)
3:2    table            0, 1, 2, 3 for 0, 4, 8 and 16 entries
7:4    reserved         0
=====  ===============  ==================================================

The sync reason is the high nibble of the SYNC header.

======  ==========  =======  =============================================
reason  name        aligned  sent at
======  ==========  =======  =============================================
1       enable      yes      the first traced block after the hart's enable
2       start       yes      the first traced block after tracing was off
3       periodic    yes      the periodic point, see below
4       overflow    yes      the first traced block after an overflow
5       restart     yes      the first traced block after a core reset
6       context     no       the first block with a new context ID
======  ==========  =======  =============================================

An aligned sync starts a frame, as described under entry points. When
several reasons meet on one block, one SYNC is sent with the first reason
in the order restart, overflow, enable, start, periodic, context.

A traced record whose context ID differs from that of the previous traced
record, or from the context of the last SYNC or TRAP, is a context sync
point. A trap record carries the context of its handler, so a context
change at a trap is covered by the TRAP itself.

Every SYNC and every TRAP clears the return stack and the jump-target
cache and sets the reference. Only the aligned syncs clear the packet
counter that schedules periodic syncs.

Trap packet
-----------

A trap record produces one TRAP. Its second byte holds the cause in bits
6:0, and bit 7 is 0. The epc follows, compressed against R as an address
with the form and length in the header. The sync contents come last, with
the handler address, and the privilege and context of the handler. The
trapping instruction is not retired, and the decoder resumes at the
handler.

Stop and overflow
-----------------

STOP is sent when tracing ends. That is at a disable or a flush, and at the
first record that is not traced because it fails a filter or because a
stop comparator matched an earlier block. OVF is sent when the hart has
dropped groups. Both carry the address of the next instruction after the
last traced block, compressed against R: the fall-through address for a
block that ended without a transfer (or in a branch not taken), and the
target otherwise.

After a STOP the decoder has no position until the next SYNC. After an OVF
it marks a gap that ends at the next SYNC, which will have reason overflow
or a higher one, or at a STOP right behind the OVF. The encoder sends that
STOP when a stop comparator has turned tracing off and the records that
would have carried the STOP were dropped. It carries the same address as
the OVF and clears the pending overflow reason, so the next SYNC has
reason start. A stop marker also clears a pending overflow reason, so the
next session starts with reason enable.

An OVF closes the trace, so until the next SYNC a trap record sends
nothing, an untraced record sends no STOP and a further drop sends no OVF.

Jump count
----------

The encoder counts the direct jumps and direct calls (JAL) of the traced
blocks since the last map bit, the last uninferable transfer or the last
barrier. Before every barrier whose count is not zero a JCOUNT is sent and
the count returns to 0. A count of 1 to 15 is sent in the header's high
nibble, and a count of 16 to 65535 as a header with a zero nibble and a
16-bit count. When the count reaches 0xFF00 after a group, a periodic sync
is scheduled exactly as if the packet counter had reached SYNC_PER, so the
count never exceeds 65535.

With the count, the decoder follows exactly that many JAL instructions
before it looks for the barrier address. This keeps a loop closed by a
direct jump, such as a wait loop ended by an interrupt, exact. Without a
JCOUNT the count is 0.

Packet order in a group
-----------------------

The encoder handles the records of a group in lane order. For each traced
record it writes:

1. when the record carries a barrier (a sync point or a trap record), a
   PMAP if the map holds bits, a JCOUNT if the jump count is not zero, and
   then the SYNC or TRAP
2. the record's map bit, followed by a MAP if that bit filled the map
3. the record's target packet, ADDR or JTC, if it has one

Sync points are blocks. A trap record never carries a SYNC, and a SYNC
that falls due at a trap record is sent at the next traced block. A trap
record sends nothing while the trace is closed, that is before the SYNC
that opens it and after a STOP or an OVF.

When tracing ends at a record, the PMAP, JCOUNT and STOP come in place of
step 1, and the record produces nothing else. An overflow marker and a
disable or flush marker are groups without records that produce a PMAP, a
JCOUNT and then an OVF or a STOP. An overflow marker adds a STOP after its
OVF when a stop comparator has turned tracing off and no record carried
the STOP.

Decoder rules
-------------

The stream is two sub-streams read in order: map bits and targets. Map
bits come from MAP and PMAP packets. Targets come from ADDR and JTC
packets. Because a map is written only when it fills or at a barrier,
targets can appear before the map holding the bits that precede them, so
the decoder reads ahead in the target sub-stream.

The decoder walks instructions from the sync address:

* a conditional branch takes the next map bit, 1 meaning taken
* a JAL is followed, and a link register in rd pushes the return address
* an indirect jump or call takes the next target
* a return with a non-empty return stack takes the next map bit. A 1 means
  the popped address is the target. A 0 means the popped address is wrong
  and the next target follows.
* a return with an empty return stack takes the next target
* a co-routine swap pops as a return does and then pushes
* an xRET takes the next target

Calls, returns and swaps follow the link-register hints of the RISC-V
unprivileged specification (x1 and x5 are link registers). The return
stack holds RAS entries, is circular, and a push onto a full stack
overwrites the oldest entry. It counts its entries up to RAS, so after as
many pops as it holds it is empty. A depth of 0 disables it, and every
return is then an uninferable transfer.

The jump-target cache holds JTC entries and serves indirect jumps and
indirect calls, never returns or swaps. A JTC packet names the entry that
holds the target. After an ADDR for an indirect jump or call, the target
is written at the insert pointer, which then advances by one modulo JTC.
The pointer and all entries are cleared at every SYNC and TRAP, and a
cleared entry never hits. With JTC of 0 every target is an ADDR.

A barrier (SYNC, TRAP, STOP, OVF) has a point in the instruction flow: the
sync address, the epc, or the STOP or OVF address. Before the barrier the
decoder must have used every map bit and target ahead of it. It then walks
on, following exactly the number of JAL instructions in the preceding
JCOUNT, until it reaches the point. Running out of bits or targets, or
meeting a branch or an uninferable transfer on the way, is a decode error.
PAD bytes are skipped.

Periodic sync
-------------

The encoder keeps a packet counter C of every packet it sends, of every
type except PAD, DMAP, DPMAP and DADDR, marker groups included. While
data trace is on, every traced item also adds one to C, counted as a
packet of its block's record that follows the record's barrier. An aligned
sync sets C to the number of packets that follow it in its own group,
its block's items and those of later blocks of the group included. Groups are numbered
for this rule only when they are admitted and trace a record or carry a
barrier. When C is at or above SYNC_PER after such a group g and no
periodic sync is pending, one becomes pending. It is sent at the first
traced block of group g+3. If group g+3 traces no block, it is sent at
the first traced block after it. Any aligned sync sent meanwhile cancels
it.

An admitted group that traces no record and carries no barrier occurs
only while the trace is closed. Counting such groups as well gives the
same stream, because the trace reopens with an aligned SYNC at its first
traced block, and that SYNC cancels a pending periodic sync whichever
group it was due at.

The lag of three groups keeps the counter out of the front end's
single-cycle loops, and it makes the sync points depend on how the core
grouped its records. A model that predicts the stream must therefore be
given the groups as they were driven.

Entry points
------------

Before every aligned sync the packer pads the stream with PAD bytes to the
next 16-byte frame boundary, so the sync starts a frame, and that frame is
flagged as an entry point. At a disable or flush the stream is padded
after the STOP to the next frame boundary. A frame of 16 PAD bytes is
never written by an encoder. The funnel carries the flag to the index
frame of the segment.

Largest group
-------------

A SYNC empties the return stack, so a record that carries a SYNC never
sends both a map bit and a target. A traced record therefore writes at
most four packets and 41 bytes, and a trap record at most 41 bytes. An
exhaustive search of the model over lane kinds and barriers (VA 64, BMAP
1 to 32, ``sbt_model.py largest``) gives the largest legal group as 10
packets and 126 bytes, or 133 bytes with the PAD of its aligned SYNC. A
stop marker writes at most 3 packets and 17 bytes, and an overflow marker
with the STOP behind its OVF at most 4 packets and 26 bytes.

Data trace adds the DPMAP ahead of each barrier, a DMAP, up to four DADDRs
of 9 bytes and one byte in every SYNC and TRAP. The same search with loads
and stores traced (table of 16 entries, every item a miss, ``sbt_model.py
largest --data``) gives the largest legal group as 18 packets and 177
bytes, or 179 bytes with the PAD of its aligned SYNC. A marker group then
writes at most 4 packets and 22 bytes, and 5 packets and 31 bytes with the
STOP behind its OVF, because only the OVF finds bits in the data map.

Data trace
----------

While a hart's data mode (HART_DCFG.MODE) is not off, the stream also
carries the effective address of every traced load, store or both. An
item is one retired memory instruction of a traced block whose kind the
mode selects. A trap record has no items, and the blocks that are not
traced (including a block at which tracing ends) send none.

Items are compressed in program order by a stride table of T entries (T is
HART_DCFG.TABLE, 0, 4, 8 or 16), which the decoder keeps as well. Every
address A is taken as its low VA bits, sign-extended from bit VA-1, as a
target is. The instruction's own address P (its block's start plus its
offset) selects entry (P >> 1) mod T. An entry holds a valid bit, a last
address and a 16-bit signed stride. For each item, in order:

* The item is a hit when its entry is valid and A equals the entry's last
  address plus its stride, modulo 2^VA. A hit adds a 1 to the data map
  and sends nothing else.
* Otherwise it is a miss. A miss adds a 0 to the data map and sends a
  DADDR. Its reference R is the entry's last address when the entry is
  valid, and otherwise the previous item's address. The DADDR holds
  D = (A - R) mod 2^VA, sign-extended from bit VA-1 and trimmed to the
  fewest whole bytes L (1 to 8) as under Address compression. There is no
  XOR form, and bit 4 of the header is 0.
* The entry is then updated. When it was valid and A minus its last
  address, modulo 2^VA and sign-extended from bit VA-1, lies in -32768 to
  32767, that difference becomes the stride, and otherwise the stride
  becomes 0. The last address becomes A and the entry becomes valid.
* The previous item's address becomes A.

With T of 0 there is no table and no data map. Every item is then a DADDR
against the previous item's address.

A DMAP carries exactly 28 item bits, bit i being the i-th oldest item and
1 a hit. Bits 0 to 3 sit in the header's high nibble and bits 4 to 27 in
the three bytes after it. A DPMAP carries m bits (1 to 27), laid out as a
PMAP: its second byte holds m in bits 4:0 and bits 4 to 6 in bits 7:5,
and bit 7 onward fill the bytes after it. Unused bits are 0. For each item
the encoder adds its bit, writes a DMAP when that bit fills the map, and
then writes the item's DADDR if it missed.

The items form a third in-order sub-stream, beside map bits and targets,
in DMAP, DPMAP and DADDR packets. A data map bit and a data address are
read ahead in the same way as map bits and targets. The barriers (SYNC,
TRAP, STOP and OVF) cut the stream into intervals. Every data packet of
the items of an interval lies inside that interval, after the barrier that
opens it and before the one that closes it, and before the PAD bytes of an
aligned SYNC. Within an interval the order of data packets among the other
packets is free, and the decoder must not depend on it. The order of the
data packets among themselves is fixed, as is that of the other packets.

Before each barrier the encoder writes a DPMAP when the data map holds
bits. Every barrier then clears the stride table and sets the previous
item's address to 0, in the encoder and in the decoder alike.

The decoder classifies every instruction it walks past from the image.
Each traced memory instruction of a kind that the mode selects takes the
next data map bit (unless T is 0) and, on a 0 or with T of 0, the next
DADDR, and its address follows from the table as above. The instructions
that count as loads and stores are listed in the interface specification
(section Memory records). The mode and T are read from the data config
byte of every SYNC and TRAP.

Limits of the decoder
---------------------

The decoder needs the program image of every traced address. Code that is
changed at run time is decoded as it is in the image. A gap is marked at
every OVF and at every restart and ends at the next SYNC.
