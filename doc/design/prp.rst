tn_prp
~~~~~~

tn_prp turns a command's data pointer into host addresses, one record per
4 KiB chunk of transfer offset for PRPs and one or more records per chunk
for SGLs. A record holds up to two host segments, because a chunk can start
in the middle of one host page and end in the next. tn_cmd sends one
request per command with data (or per firmware transfer) in dispatch order
and takes the records in the same order, whatever the request's kind. We
read PRP lists and SGL segments ahead of the records, so the data mover is
not held up by host reads when a 128 KiB or 2 MiB command starts.

The RTL is ``tn_prp`` (requests, contexts, entry buffer, PRP record emitter
and the sharing of the host read client), ``tn_prp_list`` (the list walker
and the list read table), ``tn_prp_sgl`` (the segment walker, the segment
read table and the descriptor buffer), ``tn_prp_sgl_emit`` (the SGL record
emitter), ``tn_prp_rtab`` (the outstanding reads and beat stage that both
walkers use) and ``tn_prp_pkg`` (sizes, index types and statuses).

Requests and contexts
^^^^^^^^^^^^^^^^^^^^^

A request is registered in an input stage and then takes the next of 8
walker contexts, which form a ring in request order. A context keeps the
tag, PRP1, PRP2, the start and end of the transfer, the index of the last
page and its kind (PRP or SGL, from the request's ``sgl`` bit). For an SGL
request PRP1 and PRP2 hold SGL1. A context is released with the request's
final record, which waits until no list or segment read issued for the
context is outstanding. So a late beat can never land in a context that
already belongs to the next command. The head context goes to the PRP
emitter or the SGL emitter by its kind, and the emitters share the
``prpc`` output, so records of both kinds leave in request order.

Take ``o`` to be PRP1[11:0] and ``total`` the command's whole data length
from the request. Page 0 is PRP1's page and holds ``4096 - o`` bytes, and
the command covers pages 0 to ``(o + total - 1) >> 12``. When that last page
index is 1, PRP2 is the address of page 1. When it is 2 or more, PRP2
points to a PRP list and list entry ``k`` (counting from 1) gives page
``k``.

==================  ========================================================
Case                PRP2
==================  ========================================================
o + total <= 4096   Not used
o + total <= 8192   Page pointer. Its offset must be zero.
o + total > 8192    List pointer. It must be qword aligned and may have any
                    offset in its page.
==================  ========================================================

The request itself only touches pages ``(o + offset) >> 12`` to ``(o +
offset + length - 1) >> 12``, and the context keeps that last index for the
walker. An I/O command has offset 0 and total equal to its length. A
firmware transfer names a slice of an admin command, so its total is what
decides page or list. For example, the request for transfer offsets 4096
to 8191 of a 16 KiB Get Log Page with PRP1 page aligned ends in page 1 but
still reads list entry 1. A total of 0, or one below the request's offset
plus length, is replaced by the request's offset plus length.

List walker
^^^^^^^^^^^

Each context owns a window of 64 entries in the entry buffer. The walker
visits contexts in ring order and stays on one context until every entry it
needs has been requested, then moves to the next one, so it reads ahead into
later commands as soon as the head command's list is fully requested. A list
read obeys these rules:

* It is qword aligned, at most 512 bytes, and never crosses a 512-byte
  boundary, so it is at most 16 beats and never crosses 4 KiB.
* It never asks for an entry more than 63 entries past the oldest entry the
  emitter still needs, because the buffer is written as entries arrive and
  R is never back-pressured (``hrdb_ready_o`` is always high).
* When it is held back by the window, it waits until it can fetch 16
  entries or reach the end of the list page, to avoid a stream of one-entry
  reads.

A list page that does not hold every remaining entry ends with a chain
pointer in its last slot. The walker reads that slot with the entries before
it, waits for the read to finish, and continues at the chain pointer with a
fresh page of 512 slots. For example, a 2 MiB write with PRP1 at offset 0x200
has 513 pages and so 512 list entries. If PRP2 is at offset 0xF00 of its
page, that page has 32 slots, so it holds entries 1 to 31 and a chain
pointer. The next page holds the remaining 481 entries and no chain pointer.
A firmware transfer can end exactly at the last slot of a list page while
the command goes on, so the context also records whether the command's
last page lies beyond the request's. In that case the last slot is read as
a chain pointer, as it would be for the whole command.

Up to 16 list reads can be outstanding. The read table keeps each one's
context, first entry, starting qword lane, entry count and chain flag, and a
beat counter, and its index is the read's ``ctx``. The entry buffer is four
``tn_ram_1r1w`` banks of 128 x 64 bits. Entry ``k`` of context ``c`` is in
bank ``(k - 1) mod 4`` at row ``c * 16 + ((k - 1) / 4) mod 16``. A beat
carries four consecutive qwords, so it writes at most one entry to each bank
in one cycle. A valid bit per entry (64 per context, in flops) is set by the
write and cleared when the emitter is done with the entry.

Record emitter
^^^^^^^^^^^^^^

The emitter works on the head context, one chunk at a time, in a few cycles
per chunk. It computes the chunk's end (the next 4 KiB transfer boundary or
the end of the request), the page ``ka`` and offset of its first byte, and
the two segment lengths. It waits for the valid bits of entries ``ka`` and
``ka + 1`` when they are needed, reads both banks in one cycle and checks
their offsets. A request that starts past its first list entries (a firmware
transfer at a high offset) first steps over the entries it does not need,
one per cycle.

=========  ===============================================================
Field      Value
=========  ===============================================================
seg0.addr  Page ``ka`` with the chunk's first offset in it
seg0.len   Bytes of the chunk in page ``ka``
seg1.addr  Page ``ka + 1`` at offset 0, when ``seg1.len`` is not zero
seg1.len   The rest of the chunk (0 when it fits in page ``ka``)
last       Set on the record that reaches the end of the request
=========  ===============================================================

For example, a 12 KiB read with PRP1 = 0x1_0000_0804 gives three records.
The first has seg0 = (0x1_0000_0804, 2044) and seg1 = (page 1, 2052), and the
next two have the same split over pages 1 and 2, then 2 and 3.

SGL walker
^^^^^^^^^^

The segment walker works like the list walker. It visits contexts in ring
order, passes over PRP contexts and SGL contexts whose SGL1 is a data block
or fails checks 1 to 3, and otherwise starts at the segment SGL1 names. Its
state is the current segment (address, bytes left and whether a Last
Segment descriptor named it) and the window position of the next
descriptor to request. Each context has a window of 32 descriptors. A
segment read obeys these rules:

* It is at most 512 bytes, starts on a descriptor, and never crosses a
  512-byte boundary or the end of its segment.
* A read that stops short of the end of its segment ends on a 32-byte beat
  boundary, so every descriptor its beats carry is one it asked for, and the
  next read starts where it ended.
* It never asks for a descriptor more than 31 past the oldest one the
  emitter still needs, so every beat has room and ``hrdb_ready_o`` stays
  high.
* When it is held back by the window, it waits until it can fetch 8
  descriptors or reach the end of the segment or of its 512-byte block.

When a read holds the last descriptor of a segment that a Segment
descriptor named, the walker waits for that read. If the descriptor is a
Segment or Last Segment descriptor that passes checks 1 to 3 and the read
came back good, the walk goes on at the segment it names, so a chain costs
one host round trip per segment. Otherwise, and after the last read of a
last segment, the walker moves to the next context. It also moves on when
the request is skipped, when host reads stop and when the emitter has
built the request's final record, so a long or circular chain is never
read far past the data the transfer needs.

Up to 8 segment reads can be outstanding, next to the 16 list reads. Both
walkers drive tn_prp's one host read client, and only one of them is in
its issue state at a time. The SGL walker enters it only while the list
walker is not there and holds the list walker back in that cycle. It also
waits one cycle after each of its reads is taken, so the list walker gets
its turn. A read's ``ctx`` is its read table index, with bit 4 set for a
segment read, and beats are steered to their walker by that bit.

The segment read table keeps each read's context, first window slot,
starting lane, descriptor count and window slots, whether it holds the
last descriptor of its segment and whether that segment is a last segment,
plus a beat counter and a bad beat flag. The descriptor buffer is two
``tn_ram_1r1w`` banks of 128 x 128 bits. Descriptor ``d`` of context ``c``
(counted from 0 in walk order) is in bank ``d mod 2`` at row ``c * 16 +
(d / 2) mod 16``. The two descriptors of a beat are consecutive, so a beat
writes one descriptor to each bank in one cycle. The host ignores bytes 12
to 14 of a descriptor, and the buffer keeps the two segment flags there.

A read's descriptors become valid together when its last beat is written,
and they are all marked at fault when any of its beats failed. So the
emitter never uses a descriptor from a read that later turns out bad. A
valid bit and a fault bit per window slot (32 per context) are kept in
flops and cleared as the emitter passes the slot.

SGL emitter
^^^^^^^^^^^

The SGL emitter takes the head context when it is of SGL kind, and starts
with SGL1 as the last descriptor of its own segment. It checks each
descriptor it needs as it reaches it. A data block is cut into pieces at
its end, at each 4 KiB boundary of transfer offset and at each 4 KiB
boundary of host address, and up to two pieces go in a record. A record is
sent when it holds two pieces or when its last piece ends a chunk, and
``more`` is set unless the record ends its chunk. ``last`` is set on the
record that reaches the end of the transfer. When a block is used up the
emitter reads the next descriptor. A buffer read returns two descriptors,
and the second one is decoded in the next cycle without another read when
it was valid at read time. Segment descriptors and data blocks of length 0
are stepped over.

For example, a 12 KiB read whose SGL1 is a Last Segment descriptor of three
data blocks, 2 KiB at 0x1_0000_0800, 8 KiB at 0x2_0000_0000 and 4 KiB at
0x3_0000_0000, gives three records, none with ``more``:

======  =======================  =======================  ====
Record  seg0                     seg1                     last
======  =======================  =======================  ====
1       0x1_0000_0800, 2048      0x2_0000_0000, 2048      0
2       0x2_0000_0800, 2048      0x2_0000_1000, 2048      0
3       0x2_0000_1800, 2048      0x3_0000_0000, 2048      1
======  =======================  =======================  ====

Record 2 is split at the host page boundary 0x2_0000_1000 although it is
one data block. A 4 KiB read of four 1 KiB data blocks gives two records.
The first holds blocks 1 and 2 with ``more`` set, and the second holds
blocks 3 and 4 with ``last`` set.

A 512-byte request whose SGL1 is a data block needs no segment read and
takes a few cycles from its turn at the head to its record. The unit test
``prp/sgl_pacing`` (``make -C dv/unit test``) measured one such record
every 4.12 cycles with every ready high, against the target of one command
every 40 cycles.

Errors and skip
^^^^^^^^^^^^^^^

A bad status ends the request. Its record has ``last`` set and both segment
lengths zero, and it is sent once no list or segment read of the context is
outstanding. The walkers stop reading for a request as soon as its emitter
has decided to end it. The PRP cases are these:

=============================================  ==================================
Case                                           Status in the ending record
=============================================  ==================================
PRP1 not dword aligned                         PRP Offset Invalid (00h/13h), first
                                               record
PRP2 as a page pointer, a list entry or a      PRP Offset Invalid, in the record
chain pointer with a nonzero offset, or PRP2   of the first chunk that needs the
as a list pointer not qword aligned            page behind it
List read answered poisoned, UR or CA          Data Transfer Error (00h/04h), no
                                               later than the record of the
                                               first chunk that needs an entry
                                               of that read
Host reads stopped and an entry the chunk      Internal Error (00h/06h), in
needs never read                               place of that chunk's record
=============================================  ==================================

An SGL request ends with the status of the first check that fails, in the
order of the specification (SGL data pointers, Errors), and the SGL emitter
finds it when it reaches the descriptor, so the error record takes the
place of the first chunk that needs that descriptor. A record already
built for part of that chunk is dropped. Records of the chunk with ``more``
that were sent before stay sent, and tn_cmd closes the chunk. A descriptor
from a failed segment read gives Data Transfer Error (00h/04h), and a block
that is used up at the end of the list before the transfer is done gives
Data SGL Length Invalid (00h/0Fh). The four descriptor statuses have DNR
set.

``prp_skip`` abandons the head request. It is accepted whenever a request is
in a context and must carry the head request's tag. A record that is
already being presented is still delivered, because a valid cannot be
withdrawn. After it comes one final record with success status, zero-length
segments and ``last`` set, once no list or segment read of the context is
outstanding. tn_cmd drops every record of a skipped request.

Host read stop
^^^^^^^^^^^^^^

tn_ctl drops ``hrd_en_i`` at a controller reset, an FLR and an abrupt
shutdown, and raises it again only after the clear. From the cycle it is
low both walkers treat every context like a skipped one. It issues nothing
more, moves on from the context it is on and passes over later contexts
without reading. A list read already presented on ``hrd`` (the walker in
its issue state) stays up until tn_hif takes it, and its beats are written
as usual. The stop feeds only next-state logic, so ``hrd_valid_o`` is
still a decoded flop.

The emitter keeps going with the entries it has. When the head request is a
list request, its context has no list read outstanding and an entry the
next chunk needs is missing, that entry will never arrive. The emitter then
ends the request with a final record of Internal Error status (00h/06h)
instead of waiting. Requests without a list, and chunks whose entries were
read before the stop, come out normally, and a skip still ends with its
success record. So every request in a context ends, tn_cmd can finish or
drop its commands, and both a reset drain and an abrupt shutdown reach
quiescence.

For example, take a 2 MiB read with PRP1 page aligned whose walker has
fetched entries 1 to 80 when an abrupt shutdown begins, with one read for
entries 81 to 96 presented but not yet taken. That read is still issued and
answered. The emitter sends records up to chunk 96 and then, with nothing
outstanding for the context, the Internal Error record in place of chunk
97. A 2 MiB request that arrives after the stop gets its first record from
PRP1 and then the Internal Error record, without any list read. During a
controller reset tn_cmd takes no good records, so there the emitter simply
waits at ``prpc`` until the clear.

The SGL emitter follows the same rule. When the descriptor it needs next is
not in the buffer and no segment read of the context is outstanding after
the stop, it ends the request with Internal Error. An SGL request whose
SGL1 is a data block never needs a segment read, so it comes out whole.

Power
^^^^^

``busy_o`` is high while a request waits for a free context, while either
walker can issue a read or move on, while a list or segment beat is in the
pipeline and while an emitter can make progress or presents a record. A
walker waiting for window room or for host read data is not busy, and
neither is an emitter waiting for entries or descriptors, because the beat
that unblocks them wakes the clock. ``idle_o`` is high when no list or
segment read is outstanding or about to be issued and neither the walker nor
the emitter can take a step on its own. A record waiting at ``prpc`` and
requests still held in contexts do not count, because tn_cmd stops taking
records during a controller reset and the clear drops them. Once
``hrd_en_i`` has fallen, an emitter that can end a starved request is busy,
so the gated clock runs until that request is closed.

Memories
^^^^^^^^

==================  ======================  ================================
Memory              Size                    Use
==================  ======================  ================================
Entry buffer        4 x 128 x 64, 1R1W      PRP list entries, 64 per context
Descriptor buffer   2 x 128 x 128, 1R1W     SGL descriptors, 32 per context,
                                            split by descriptor parity
List read table     16 entries, flops       Outstanding list reads
Segment read table  8 entries, flops        Outstanding segment reads
==================  ======================  ================================
