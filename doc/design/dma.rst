tn_dma
~~~~~~

tn_dma moves chunk data between host memory and the 4 KiB buffer slots. A
chunk arrives on ``dmac`` as one or more pieces, each with its slot, the
buffer address of its first byte and up to two host segments from tn_prp.
A PRP chunk is always one piece, and an SGL chunk of many data blocks takes
several. Host-to-slot (h2c) pieces start at once. Slot-to-host (c2h) pieces
are kept in a per-slot descriptor RAM and a piece pool, and start when
tn_cmd sends ``dgo`` for the slot, after the back end has filled it. Each
chunk ends with one ``devt`` event carrying its slot, direction and status,
sent after every piece of it.

Chunk data is packed in the buffer from the chunk's buffer address, while a
host segment can start at any dword. For an I/O chunk the first piece starts
at its slot, and each later piece at the slot address plus the bytes of the
pieces before it. A firmware transfer uses its own buffer address,
which may have any offset in its 4 KiB page, but the transfer must not cross
the end of that page. Both directions rotate bytes between host lanes and
buffer lanes by ``(buffer address - host address) mod 32``, with a single
32-byte rotator per direction.

A host segment may start at any dword of a host page and, with an SGL, run
on into the next page. Both planners still cut host accesses at every
4 KiB boundary, because they cut at every 512-byte (read) or 256-byte
(write) block, and carry the address into the page number when a step ends
on a block boundary.

The RTL is ``tn_dma`` (intake and event merge), ``tn_dma_h2c`` with its slot
writer ``tn_dma_h2c_wr``, ``tn_dma_pool`` (c2h descriptors, piece pool,
``dgo`` queue and walker), and ``tn_dma_c2h``, whose beat FIFO is a
``tn_ram_fifo`` without the bypass.

Host to slot
^^^^^^^^^^^^

The planner takes one piece at a time into a 16-entry chunk table and cuts
each segment into host reads, one per 512-byte host block, at one read a
cycle. A 4 KiB chunk whose first segment starts at offset 4 therefore needs
nine reads: 508 bytes, seven of 512 bytes, and one of 4 bytes for the
second segment.

Every read takes one of 64 read trackers, and the tracker index is the read's
``ctx``. A tracker holds the chunk, the buffer offset of the read's first byte
and the first and last host lanes, in a 64-entry RAM read when a beat
arrives. A per-tracker beat counter in flops gives the beat's position, so
beats of different reads may interleave freely. With 64 trackers we keep 64
reads of 512 bytes in flight, which tn_hif fits on its 60 shared IDs.

Each host beat goes through a three-stage pipeline: tracker lookup, lane
masks and slot beat number, then rotation and the buffer write. The last
stage is ``tn_dma_h2c_wr``, which reports each write and each finished read
back to the chunk table. When the
host address and the buffer address of a read have the same offset mod 32,
every host beat is exactly one buffer beat and is written at once. When
they differ, a host beat fills the top of one buffer beat and the bottom of
the next. We then write the first part at once and keep the second as the
read's carry, which is merged with the next beat of the same read into one
full buffer beat. So such a read still costs one buffer beat per host beat,
plus one at its end.

===============================  ============================================
Event                            Buffer write
===============================  ============================================
First beat of a read             Its lower part, if any, as one beat. The
                                 upper part becomes the read's carry.
Next beat of the read            One beat with the carry merged in, however
                                 many beats of other reads came in between
Last beat of a read              Its lower part with the carry and, if any,
                                 its upper part, as a burst of two beats
Poisoned, UR or CA beat          Nothing, and the read's carry is dropped
===============================  ============================================

Every read tracker has a carry of its own, so the host may interleave the
beats of its reads in any order at no cost. The carries sit in a
64 x 256-bit ``tn_ram_1r1w`` (four 64 x 64 register files on ASAP7) with a
valid bit per tracker in flops. Which lanes of a carry are meant is not
stored, because tn_dma_h2c works them out again from the tracker's rotation
and first lane when the next beat is placed. The RAM is read as a beat
enters the slot writer and written as a beat leaves it. When two beats of
one read come back to back, the second is read in the cycle the first
writes, and the RAM still returns the old word. The slot writer therefore
keeps the last carry it wrote in a register and takes that one instead.

Every buffer write is its own burst of one or two beats, so beats of
different reads can follow each other in any order. ``AWID`` is the chunk
table index, so B responses find their chunk directly. R is back-pressured
only when the buffer AW or W channel stalls or the last beat of a read
writes two beats.

The buffer W channel sets the rate at an unaligned offset. Take a 4 KiB
chunk at PRP1 offset 4. Its 129 host beats (nine reads) become 136 buffer
beats, because each of the eight read ends inside the chunk splits one
buffer beat between two reads, which write it separately. The slot writer
needs one cycle more, for the first beat of the first read, which only
leaves a carry. That gives 129 / 137 = 0.94 host beats a cycle at any
unaligned offset, against 1.0 when the offsets match.

=================  =====================  =================================
PRP1 offset        Host beats a cycle     Test
=================  =====================  =================================
0                  1.000                  dma/h2c_rate
4, 12, 20, 28      0.942, 0.941, 0.942,   dma/h2c_rate_offset, seed 1
                   0.942
=================  =====================  =================================

The chunk table counts reads and buffer writes outstanding per chunk. A read
counts until its last beat has left the pipeline and a write until its B
response. The chunk's ``devt`` goes out when every read of the chunk has
been planned and both counts are zero.

Pieces of one chunk share its table entry. The first piece takes a free
entry, and while ``more`` is set the entry stays open, so the next piece
goes to the same entry without needing a free one. The planner takes one
piece at a time, as it took chunks, and the entry is marked planned only
when the piece with ``more`` clear has been planned. The read count is 7
bits, since one chunk can hold all 64 trackers, and the write count 12
bits, since a chunk of 1,024 four-byte blocks makes over a thousand buffer
bursts.

A piece with an error status is a closing piece (no segments, ``more``
clear). It records its status in the entry if no error is there yet and
marks the entry planned, so the ``devt`` carries that status once the reads
of the earlier pieces are back and their writes answered. The first error
of a chunk decides its status, whichever piece it came from.

``hrd_en_i`` from tn_ctl falls at a controller reset, an FLR and an abrupt
shutdown. From then on the planner issues no read. A read already presented
on ``hrd`` stays up until tn_hif takes it. The chunk being planned, and any
chunk taken later, is marked planned at once with Internal Error, so its
``devt`` goes out with that status as soon as the reads it had issued are
back and their buffer writes answered.

``move_en_i`` (tn_ctl's ``dispatch_en_o``) falls at a controller reset and
an FLR, but not at a shutdown. From then on the slot writer drops each beat
as it would an errored one, and every carry with it, except the second beat
of a two-beat burst whose AW is already queued, so no new buffer write burst
is started. ``clr_i`` and ``rst_ni`` clear the carry valid bits, and a RAM word is
merged only while its valid bit is set. Its
two-entry AW queue can still hold two bursts at the stop, which is the
allowance the interface specification gives.

Slot to host
^^^^^^^^^^^^

The first piece of a c2h chunk is written to the descriptor RAM entry of its
slot. Every later piece goes to the piece pool, and each stored piece that
has ``more`` set also stores the index of the pool entry its successor will
use. That index is taken from the free list when the piece arrives, so a
chunk is a linked list starting at its slot and no entry is ever written
twice. Later pieces keep only the page offset of their buffer address,
because every piece of a chunk lies in the same slot. A piece with ``more``
set waits on ``dmac`` while the free list is empty. The pool holds one worst
chunk, 1,024 four-byte data blocks in 512 pieces.

The free list works like tn_cmd's slot list. After a clear every entry is
handed out once from a counter, and freed entries come back through a FIFO
in a RAM, so the clear empties the pool in one cycle.

Every ``dgo`` goes to the queue described below. The walker takes the head,
reads the slot's descriptor and hands the piece to the planner, then reads
the next piece from the pool and frees each pool entry once its piece has
been taken. The next index is registered before the pool is read, which
costs one idle cycle a piece but keeps the RAM output off the RAM address.
A ``dgo`` with ``drop`` set walks the list the same way without handing
anything to the planner, and its last piece raises a ``devt`` with ``drop``
set and success status. A drop is answered whatever ``move_en_i`` is.
Drop events share the c2h turn of the event merge, behind the planner's
events.

For example, a 4 KiB read whose SGL has 1 KiB blocks at four host pages
comes as two pieces of two segments. The first goes to the descriptor RAM
with ``more`` set and the index of pool entry 0, the second to entry 0. On
``dgo`` the walker sends both to the planner back to back, frees entry 0,
and the planner raises one ``devt`` after the last burst of the second
piece.

Small blocks cost one host access each, and the walker takes two cycles a
piece, so such chunks move well below the rate of page-sized blocks.

=============================================  ===========  ==================
Chunk of 1,024 four-byte blocks                Cycles       Test
=============================================  ===========  ==================
To the slot, one block a piece (1,024 pieces)  2,286        dma/tiny_pieces,
                                                            seed 1
From the slot, two blocks a piece (512)        3,186        dma/tiny_pieces,
                                                            seed 1
=============================================  ===========  ==================

The cycles run from the first piece offered until the unit has been idle for
8 cycles after the event, with host reads answered after 10 to 200 cycles.

The c2h planner cuts each segment of a piece into host write bursts, one
per 256-byte host block, so a burst is at most 8 beats and never crosses
4 KiB. Only the last burst of a chunk's last piece ends the chunk. For each
burst it reads the slot beats that cover it (at most 9, ``ARID`` 0, so they
return in order) and reserves room for the burst's host beats in a 64-beat
FIFO. The realigner combines the current and the previous slot beat into one
host beat, and when the burst has one host beat more than slot beats it adds
a flush beat from the last slot beat alone. A burst whose rotation is zero
passes slot beats straight through. When every beat of a burst is in the
FIFO, the burst goes to a ready queue and ``hwr`` is raised. After ``hwr``
is accepted exactly ``len + 1`` ``hwrb`` beats follow from the FIFO, with
strobes on the first and last beat limited to the burst's bytes.

When ``move_en_i`` falls, the c2h planner issues no more buffer reads and
drops each planned burst instead. The ready queue drops its bursts too,
apart from one already shown on ``hwr`` (``hwr_shown_q``), and
``dropped_q`` counts their beats, which are popped from the FIFO after the
beats still owed to tn_hif. A chunk whose last burst is dropped sends its
``devt`` with Internal Error. When that burst is dropped by the planner, it
waits until every burst ahead of it has left the realigner and the ready
queue, so events stay in chunk order.

A closing piece of a c2h chunk is stored like any last piece, with no
segments, and tn_cmd drops the slot. The planner needs at least one byte in
every piece it is given, because its event comes from the last burst, so a
move never walks a closing piece (``MovePieceHasData`` checks this).

While ``move_en_i`` is low a c2h piece is taken at once and not kept. Its
list is closed with an empty last piece instead (in the descriptor RAM for
a first piece, in the reserved pool entry for a later one), and later
pieces of the same chunk are ignored, so a drop of that slot still frees
exactly the entries the chunk took. Nothing is owed for such a chunk, and
the clear that follows the stop frees the pool.

Every ``dgo`` is taken in the cycle it is valid, into a queue (``tn_fifo``)
with room for one move or drop per slot, and the walker takes them in
``dgo`` order. A ``dgo`` that waited for the planner would hold a back-end
read response in tn_cmd. The planner can wait for our event path, and there a
write chunk's event waits in tn_cmd for the descriptor port. A back end that
takes no descriptor while one of its responses waits would then stop the
block (``review_desc_waits_rsp``).

Because the planner moves to the next chunk as soon as the last burst of the
previous one is planned, the buffer reads of one chunk overlap the host
writes of the one before, and several chunks can be in the pipeline at once.
The c2h ``devt`` is sent when the chunk's last burst has been accepted by
tn_hif. Every buffer read of the chunk has returned by then, because that
burst's beats were all in the FIFO. tn_cq issues the CQE after this event,
and tn_hif keeps W in AW order, so the host sees the data first.

=====================  ==========  ========================================
Memory                 Size        Contents
=====================  ==========  ========================================
Descriptor RAM         128 x 204   First piece of each slot, ``more`` and
                                   the next pool index
Piece pool             512 x 176   Later pieces (segments, buffer page
                                   offset, ``more``, next index)
Free list FIFO         512 x 9     Pool entries freed since the clear
=====================  ==========  ========================================

All three are ``tn_ram_1r1w`` (the free list inside a ``tn_ram_fifo``).

Errors
^^^^^^

=====================================  ======================================
Case                                   Chunk status
=====================================  ======================================
h2c read answered poisoned, UR or CA   Data Transfer Error (00h/04h). The bad
                                       beat is not written, and the chunk
                                       still waits for its other reads and
                                       writes.
Buffer B or R response not OKAY        Internal Error (00h/06h). A c2h chunk
                                       still sends its bursts to the host.
h2c closing piece                      The closing piece's status
=====================================  ======================================

The first error of a chunk decides its status.

Power
^^^^^

``busy_o`` is high while tn_dma presents a valid, holds a beat in a
pipeline stage, holds a queued move or drop, walks a slot's pieces, plans a
chunk that can make progress or has a chunk ready to report. A chunk waiting for host data or B responses is
not busy. A 4 KiB c2h chunk keeps the unit busy for about 150 cycles.
``idle_o`` is high when no chunk is being moved and no host read or buffer
transfer is outstanding. Descriptors and pool pieces waiting for ``dgo`` do
not count, because tn_cmd tracks them.

The buffer B and R readies are low while ``rst_ni`` holds us in reset and
rise on the first clock after it, from a flag that keeps ``busy_o`` high
until it is set. A beat the buffer presents in reset therefore waits.
