tn_cmd
~~~~~~

tn_cmd takes every SQE that tn_sqf fetches and decides what happens to it.
I/O commands are checked and then split into 4 KiB chunks, each of which
gets a buffer slot, its host segments from tn_prp, a data move in tn_dma
and a descriptor for the back end. A chunk of an SGL command may reach us
as several records, and each record goes to tn_dma as one piece of the
chunk. Create I/O SQ and Create I/O CQ run
through tn_qtab. Every other admin command waits in the mailbox for
firmware. Per-tag progress counts the chunks that are done and sends the
completion request to tn_cq once the last one is.

The unit is split into these modules:

=================  ==========================================================
Module             Contents
=================  ==========================================================
``tn_cmd``         Command context RAM, output arbiters, Abort hits,
                   outstanding counters, ``busy_o`` and ``idle_o``
``tn_cmd_dec``     Decode and checks, routing of each command
``tn_cmd_mbox``    Firmware registers: namespace table and admin mailbox
``tn_cmd_prep``    Dispatch queue, context read and job building
``tn_cmd_disp``    Chunk sequencer
``tn_cmd_direct``  Direct path for Flush and Write Zeroes
``tn_cmd_slots``   Slot free list
``tn_cmd_resp``    Back-end responses, data-mover events, slot records
``tn_cmd_prog``    Per-tag progress RAM and completion requests
``tn_cmd_qram``    RAM-backed FIFO used for the dispatch queue
=================  ==========================================================

Command flow
^^^^^^^^^^^^

An SQE is written into the command context RAM at its tag in the cycle
tn_cmd takes it from the sqe channel. Decode works from the channel payload
itself, so the RAM read port is left to dispatch and to the firmware SQE
window. We take the SQE layout little-endian, so dword ``i`` is
``sqe[32*i +: 32]``.

Decode is a pipeline that takes one SQE a cycle:

1. The fields are registered.
2. The opcode, the FUSE and PSDT fields, the namespace (a 32-entry flop
   table), MDTS and PRP1 alignment are checked, and the low half of
   SLBA + NLB is added. The queue-creation checks and the Abort match are
   also done here.
3. The carry goes into the high half, and the low half is compared with the
   namespace size.
4. The high half is compared.
5. The command is routed.

A command that fails a check, or matches an armed Abort slot, completes at
once. A good Flush or Write Zeroes goes to the direct queue of
``tn_cmd_direct`` while that queue has room. Every other good I/O command,
and a Flush or Write Zeroes that finds the direct queue full, enters the
dispatch queue, which has one place per tag, so decode never waits for
dispatch. Create I/O SQ and Create I/O CQ
send a qop request and complete with the status tn_qtab returns. Other
admin commands go to the mailbox queue and raise ``evt_admin_cmd_o``.

Dispatch has two parts. ``tn_cmd_prep`` takes the next job, reads its SQE
from the context RAM and sends the PRP request (PRP1, PRP2, offset 0,
length (NLB + 1) times the block size) in the cycle the job enters a
four-deep job queue. For a Read, Write or DSM with PSDT 01b or 10b the
request has ``sgl`` set, and PRP1 and PRP2 then carry SGL1 as it stands in
the SQE, so tn_prp gets the descriptor's address in ``prp1`` and its length
and identifier in ``prp2``. tn_prp can then walk a list while the chunks of the
previous command are still being sent. ``tn_cmd_disp`` takes jobs in order
and sends their chunks. Firmware transfers are jobs of the same queue, so
the PRP requests and the PRP records stay in one order.

The context RAM has one read port, and a read returns two cycles after it
starts. Firmware SQE window reads have priority and start in the cycle after
the mailbox asks, so they never wait for dispatch. ``tn_cmd_prep`` has at
most one read of its own in flight, but while the job queue and its output
register are full, the word it read waits at the RAM output. A window read
then overwrites that word. The prep stage sees the window grant in the cycle
before the overwrite, drops the word and reads the same tag again before it
takes anything new. For example, while six 1 MiB reads wait for slots behind
a back end that holds its responses, the last SQE that dispatch read waits at
the RAM output until the back end answers, and every window read in that time
costs dispatch one extra read.
Without window reads, dispatch reads the RAM as before.

Chunk ``k`` starts at transfer offset ``4096 k``. With 512-byte blocks it
covers LBAs ``SLBA + 8k`` onward, eight blocks except for the last chunk,
which has ``NLB mod 8 + 1``. With 4 KiB blocks every chunk is one block.
For example, a read of SLBA 10 with NLB 20 on a 512-byte namespace is three
chunks at LBA 10, 18 and 26 with NLB 7, 7 and 4. The sequencer keeps SLBA
as its low 16 bits and two copies of the upper 48 bits (as is and plus
one), so a chunk LBA is a 17-bit add and a select.

A data chunk needs its PRP record and a free slot. It then goes to tn_dma on
dmac with the slot address (SLOT_BASE + slot times 4 KiB), and its record
(tag, chunk, kind, LBA, NLB, FUA, and the request number of a firmware
transfer) is written into the slot record RAM. The rest depends on the kind
of chunk:

===================  ==========================================================
Chunk                After dmac is taken
===================  ==========================================================
Read                 Descriptor to the back end once tn_dma has the last
                     piece. A good response sends ``dgo``, and the chunk is
                     done when tn_dma reports the slot sent.
Write                Descriptor when tn_dma reports the slot filled. The
                     chunk is done on the back-end response.
Dataset Management   Like a write of (NR + 1) x 16 bytes, with one DSM
                     descriptor (NLB = NR, FUA = AD).
Flush, Write Zeroes  No slot and no PRP request. One descriptor with slot 0.
Firmware transfer    One chunk with the firmware's buffer address. A
                     controller-to-host transfer sends ``dgo`` at once. The
                     PRP request carries XFER_TOTAL as the command's total,
                     while an I/O command sends its length.
===================  ==========================================================

A descriptor or ``dgo`` from the sequencer is only presented once tn_dma
has taken the chunk's dmac, so tn_dma never sees a move for a slot it does
not know yet. The sequencer therefore sends a read chunk every two cycles
when nothing stalls, which is far above what the data path needs.

SGL pieces
^^^^^^^^^^

A record with ``more`` set is a piece of its chunk, and the chunk goes on
with the next record. The sequencer takes the chunk's slot with the first
piece and keeps it, with the bytes of the pieces sent so far, in
``piece_slot_q`` and ``piece_bytes_q``. Every piece goes out on dmac with
``buf_addr`` equal to the slot address plus ``piece_bytes_q``. The pieces
of one chunk leave back to back, because the sequencer takes no other
record until the chunk's last piece (``more`` clear) has been sent. The
slot record, and for a read the descriptor, are loaded with that last
piece. The descriptor waits in its register until tn_dma has taken the
last piece, so it never reaches the back end while the chunk is still
being entered.

For example, a 4 KiB read whose chunk is made of data blocks of 1 KiB,
2 KiB and 1 KiB arrives as two records, the first with two segments and
``more`` set. The first piece goes to buffer offset 0 of the slot, the
second to offset 0xC00, and the read descriptor follows the second piece.

A PRP chunk, and every chunk of a firmware transfer, is one record with
``more`` clear. Its slot, record and descriptor are then all loaded with
that one piece, and a read chunk still leaves every two cycles. The failure
and Abort checks of the sequencer are made only at a chunk start, so a
chunk is never cut between pieces by them. A failure that arrives while a
chunk is part way in is seen at the next chunk start.

Closing pieces
^^^^^^^^^^^^^^

Two events end a chunk before its last piece, and the sequencer then sends
a closing piece (``more`` clear, both segment lengths zero, the error
status) to the chunk's slot. The first is a record with an error status,
which ends the request. The second is a dispatch stop. We abandon the open
chunk at once instead of finishing it, because its remaining records may
need a segment read that tn_prp will not start after the stop. The closing
piece then carries 0/06h Internal Error, and the sequencer goes on to skip
and drain the request's records as for a failure.

The closed chunk counts as dispatched, so the trimming STOP carries the
chunk count plus one, and the chunk is done like any other:

========  ================================================================
Chunk     End of a closed chunk
========  ================================================================
Write,    tn_dma sends devt with the closing status once the reads of the
DSM       earlier pieces are back, and it is handled as a failed filled
          slot. The slot is freed and DONE carries that status.
Read      No descriptor is sent. The sequencer sends a drop on dgo after
          the closing piece, and the slot record holds the closing status
          for the DONE at the drop report.
========  ================================================================

Direct path
^^^^^^^^^^^

The sequencer works through its jobs in order, and a write chunk waits at
dmac while the tn_dma chunk table is full. That happens whenever the buffer
write channel stalls, because the table then holds 16 chunks that cannot
finish. A Flush or Write Zeroes needs no PRP record, slot or data move, so
we send it from its own queue instead. For example, with 128 KiB writes in
flight and buffer writes held for 5,000 cycles, a Flush rung on another SQ
reaches the back end 12 cycles after its SQE read has returned (``make
test``, dispatch_under_write_hold, seeds 1 and 2).

The direct queue is an 8-entry flop FIFO. Decode writes the whole command
into it (tag, SQID, CID, sequence number, namespace, SLBA, NLB and FUA), so
the path never reads the context RAM. The head's Abort match is registered
as in the sequencer, and a new head waits one cycle for it. The head then
sends SET with a total of one and, in the cycle SET is taken, loads its
descriptor register. A head that matches an Abort slot sends SET with a
total of zero and Command Abort Requested, and pulses its hit in the same
cycle, so it completes from the progress pipeline like an abort found by the
sequencer. The path sends at most one command every two cycles.

The decode stage offers a Flush or Write Zeroes to the direct queue only
while the queue has room. When it is full the command enters the dispatch
queue and runs through the sequencer like a data command, which is slower
but never makes decode wait. Once decode has offered a command to the dispatch queue
it keeps it there until taken. Flushes and Write Zeroes can therefore reach
the back end ahead of data commands fetched earlier, and ahead of each other
when some take the dispatch queue. The interface specification orders no
back-end work between commands.

The direct path shares three ports with the other senders:

=====================  ======================================================
Port                   Order
=====================  ======================================================
Progress (dispatch)    The sequencer first, the direct path in its gaps
Back-end descriptor    Filled write slots first, then the sequencer and the
                       direct path in turns, the choice held while the
                       winner waits
Abort hit              The sequencer, then the direct path, then decode
=====================  ======================================================

Read, Write and Dataset Management commands still go through the one
sequencer, because the PRP records of all commands arrive in one order from
tn_prp. A read fetched
behind a stalled write therefore still waits for the buffer write channel.

Responses and progress
^^^^^^^^^^^^^^^^^^^^^^

The back end echoes the slot, so a response is matched without a search. A
response belongs to a slot chunk when the slot is marked as waiting for the
back end and its recorded tag equals the response's tag. Otherwise it is
the response of a Flush or Write Zeroes, which carry slot 0 whatever that
slot holds. The marks and tags are flops, so a response is handled in the
cycle it arrives. A data-mover event reads the slot record RAM and acts a
cycle later.

Every read slot that tn_dma has taken a piece for ends with one ``dgo``. A
good response while dispatch is enabled sends a move as before. A response
with an error status (a cancelled chunk included), or a good one after
dispatch stopped, sends a drop (``dgo.drop``) and in the same cycle a FAIL
with its status, or with 0/06h Internal Error for the good one. The slot
stays taken until tn_dma answers the drop with its devt (``drop`` set).
That devt frees the slot and sends DONE with the status in the slot
record, which is success unless the chunk was closed.

We count the chunk's DONE at the drop report, not at the response. The
command's completion then waits for every drop of its slots, so nothing of
the command is left in tn_dma when the CQE is requested, and a slot is
never handed to a new command while tn_dma still holds its pieces. The
FAIL sent at the response keeps the failing status in the progress entry
first, so the success status of the later DONE cannot hide it. A drop costs
the command one trip through tn_dma, a few cycles, and only on the error
path. ``idle_o`` stays low while a drop waits in the response stage or in
the sequencer, and the counter of events owed by tn_dma counts every
``dgo``, so it also stays low until each drop is reported.

A read chunk whose descriptor was dropped at the port by a dispatch stop
never gets a response, and so no ``dgo``. Its pieces stay in tn_dma until
the controller clear, as its slot stays taken in our free list.

The progress RAM holds, per tag, the chunk total, the chunks done, the
first failing status and the fetch sequence number. It has one
read-modify-write pipeline of two stages with a bypass of the last write,
so back-to-back operations on one tag see each other. There are four
operations:

=========  ===================================================================
Operation  Effect
=========  ===================================================================
SET        Sent before the first chunk. Total = number of chunks (1 for
           Flush and Write Zeroes), done = 0, status success.
DONE       A chunk has finished. done + 1, and its status is kept if it is
           the first failure.
STOP       The command stopped early. Total = chunks dispatched, and the
           given status is kept if there was no failure yet.
FAIL       A read chunk's slot is being dropped. The status is kept if it
           is the first failure, and done is unchanged.
=========  ===================================================================

When done reaches the total, the completion request (tag, status, DW0 = 0)
is queued, with ``cpl_note_valid_o`` pulsing when tn_cq takes it. A
back-end response first passes a two-entry FIFO at the port, so that
``be_rsp_ready_o`` depends on no input. That ready is also held low until
the first clock after ``rst_ni`` rises, and ``busy_o`` stays high until
then so the gated clock gets that edge. For a command whose last step is a
write response, the completion request is valid three cycles after the
response handshake. Completion requests from progress,
decode and the mailbox share ``cpl`` in round robin.

Errors and Abort
^^^^^^^^^^^^^^^^

Decode checks I/O commands in this order, and the first failure is the
status. Every one of them has DNR set.

======================================================  ========================
Check                                                   Status (SCT/SC)
======================================================  ========================
Opcode not 00h, 01h, 02h, 08h or 09h                    0/01h Invalid Command
                                                        Opcode
FUSE not 00b, or PSDT 11b                               0/02h Invalid Field
NSID not 1 to 32 or inactive (Flush may use FFFFFFFFh)  0/0Bh Invalid Namespace
                                                        or Format
Read or Write above 2 MiB                               0/02h Invalid Field
PRP1 not dword aligned (Read, Write, DSM with PSDT      0/13h PRP Offset Invalid
00b)
SLBA + NLB + 1 above the size (Read, Write, Write       0/80h LBA Out of Range
Zeroes), with a 65-bit sum
======================================================  ========================

Queue creation (NVM Express Base Specification 2.0, sections 5.4 and 5.5)
is checked in this order:

============================================================  =================
Check                                                         Status (SCT/SC)
============================================================  =================
FUSE or PSDT not 00b                                          0/02h Invalid
                                                              Field
QID 0 or above 128                                            1/01h Invalid
                                                              Queue Identifier
SQ only: CQID 0 or above 128                                  1/00h Completion
                                                              Queue Invalid
QSIZE 0, or CC.IOSQES not 6 (SQ), or CC.IOCQES not 4 (CQ)     1/02h Invalid
                                                              Queue Size
PC = 0 or PRP1 not 4 KiB aligned                              0/02h Invalid
                                                              Field
CQ only: interrupt vector 129 or above                        1/08h Invalid
                                                              Interrupt Vector
============================================================  =================

CAP.MQES is FFFFh, so no QSIZE is above it. Whether the queue exists (and
whether an SQ's CQ exists) is decided by tn_qtab, whose status we return.

PSDT 01b and 10b make a Read, Write or DSM an SGL command, and Flush and
Write Zeroes ignore them. Firmware transfers use PRPs only, so an admin
command with PSDT not 00b completes from decode with 0/02h Invalid Field in
Command (DNR set). One that would go to the mailbox never enters it. The SGL
descriptors themselves are checked by tn_prp, and their errors reach us as
record statuses.

A PRP record with a bad status fails its command and, for us, is the last
record of its request. A data-mover event or a back-end response with an
error fails the chunk's command with that status. In both cases the
sequencer sends no further chunk of the command. If PRP records of it are
still to come, it sends ``prp_skip`` and drops records up to the one marked
``last``, which tn_prp sends once its list or segment reads are back. Then a STOP trims
the total, and the command completes once its dispatched chunks are done.
A failure that arrives after the last chunk was sent only sets the status.

An I/O command matches Abort slot ``s`` when the slot is open, SQID and CID
are equal and the command's sequence number is before the slot's (16-bit
modular compare). Decode checks every I/O command. The sequencer checks the
command at the head before each chunk, so a command armed while it is
being sent stops like a failed one, with status 0/07h Command Abort
Requested. A hit pulses ``abort_hit_valid_o`` once per slot. The slot opens
again after tn_ctl has dropped its valid. If decode and the sequencer hit
in one cycle, decode waits. Decode sends its hit before the command's
completion request, so tn_ctl closes the slot as aborted before the
completion note could bring the slot's count to zero.

When the sequencer's check hits after at least one chunk of the command has
gone out, those chunks may be at the back end, and we ask it to cancel them.
The sequencer first sends a STOP that leaves the total at the full chunk
count and carries Command Abort Requested. The progress entry keeps the
first status it is given, so the answers of the cancelled chunks, which may
carry any status, cannot replace it, and the command cannot finish yet
because its total is still above what was dispatched. In the same cycle the
hit pulses and ``cancel_q`` is set. The cancel-one (the job's tag) is
presented to tn_ctl once the sequencer's descriptor register is empty, so
every read descriptor of the command has been taken in an earlier cycle.
The sequencer then skips and drains the PRP records as for a failure, and
its trimming STOP waits until the cancel-one has been taken. Only that STOP
can make done equal to total, so the completion request, and with it the
tag's return, always comes after the cancel. A write chunk whose data was
still being read when the hit came sends its descriptor later from
``tn_cmd_resp``, after the cancel, and the back end carries it out.

For example, an Abort armed for a 2 MiB read while 128 of its chunks hold
every slot stops it at chunk 128. The back end takes the cancel-one,
answers the 128 chunks early, and the command completes with Command Abort
Requested once the last answer is counted.

Dispatch stop
^^^^^^^^^^^^^

With ``dispatch_en_i`` low no chunk, descriptor or ``dgo`` is started, and
no job is taken from the dispatch queue. A PRP request already in the
output register of tn_cmd_prep is still shown to tn_prp, which starts no
host read after the stop. Responses are still taken. The descriptor port mux shows only a
descriptor that it was already showing (``desc_locked_q``). Descriptors
still held in the sequencer, the direct path or the response stage are taken
from them and dropped, because the back end must see nothing after the stop
and the clear drops their commands anyway. A good read response then drops
its slot instead of starting the host move, and a filled write slot is freed
instead of sent, both with 0/06h Internal Error. Drops are still sent after
the stop, because tn_dma answers them whatever ``move_en_i`` is. A chunk that is part way in
gets its closing piece, as described above. Commands still waiting to
dispatch stay queued until the controller clear. ``idle_o`` is high when no
descriptor is at the back end, no move is with tn_dma, nothing is waiting in
an output register (the direct path's included) or the response and progress
stages, the sequencer has no chunk part way in, and it is not part way
through closing a chunk or dropping PRP records. It
does not wait for the queued commands, which the next clear drops.

Transfer done events
^^^^^^^^^^^^^^^^^^^^

Firmware transfers can finish out of order, because the host reads of one
request may come back long after those of a later one. The mailbox
therefore numbers each request when XFER_CTRL is written, from a two-bit
counter. The number travels with the request through the job queue and the
slot record, and comes back with the done event, either from the response
path (data moved, or a failed host read or buffer write) or from the
sequencer (a failed PRP translation). The mailbox keeps one entry per
number. A done event is written into its own entry, and XFER_DONE shows the
entry of the oldest request, so firmware reads the events in request order.
An entry is freed when its event is read, and at most four transfers are
outstanding, so a number is never reused while its entry is taken.

EVT_STATUS bit 2 (firmware transfer done) is set when a done event arrives
that can be read at once, which means every older request's event is
already in. For example, with
requests A and B where B's reads come back first, B's event waits in its
entry without raising the event. When A's event arrives the event goes up,
and firmware then reads A and B.

Firmware registers
^^^^^^^^^^^^^^^^^^

The namespace table and mailbox registers, and the writes that are refused
with PSLVERR, are given in the APB register map. These rules are ours:

* Completion requests wait in one four-entry queue, in order, each until
  its tag has no transfer in flight.
* An SQE window read is answered four cycles after the register bus takes
  it, whatever dispatch is doing, and also while a controller reset or FLR
  drains. An assertion in the mailbox checks that no access is held longer.
* The namespace table is cleared by ``rst_ni`` and by FLR, not by a
  controller reset. MB_REFUSE is cleared by ``rst_ni`` only. Everything
  else here is cleared by the controller clear.
* The clear does not drop a register access. An access taken before the
  clear or in its cycle is ordered before it, so what it changed in the
  mailbox is then cleared like the rest, and it is answered in the cycle
  after the clear if it has not been answered yet. A window read whose word
  has not come from the RAM by the clear reads zero. An access taken in the
  clear cycle sees no owned tag, so XFER_CTRL, CPL_CTRL and MB_HOLD are
  refused then, and MB_POP reads valid 0 and pops nothing.
  ``cmd_mbox_answer`` proves at every depth that each access is answered
  once, by its fourth cycle, with the clear free in any cycle.

Tag ownership
^^^^^^^^^^^^^

We keep one flop per admin tag (16, or 4 under ``TN_SMALL``) for the tags
firmware owns. A valid MB_POP read sets the tag's flop, an accepted
CPL_CTRL write clears it, and ``rst_ni`` and the controller clear clear
them all. XFER_CTRL, CPL_CTRL and MB_HOLD look up the flop of the tag in
the written word, which is a 16-to-1 mux beside the existing length and
queue checks, so the answer is still registered one cycle after the access.
The command context RAM is not cleared by a reset. Without the lookup, a
transfer request for a tag that firmware popped before a pin reset would
move data from that tag's stale SQE, which can belong to another tenant.

A refused request sets MB_REFUSE if it is empty (or its more bit if not)
and pulses ``evt_refused_o`` one cycle later, which tn_regs turns into
EVT_STATUS bit 10. Both are registered, so the refusal adds no logic after
the register bus answer. Assertions check that the MB_HOLD marks are a
subset of the owned tags, and, against a separate record of the tags from
their pop until their completion leaves the mailbox, that no transfer or
completion leaves for any other tag.

Memories
^^^^^^^^

=====================  =====================  ================================
Memory                 Size                   Use
=====================  =====================  ================================
Command context        1,024 x 512, 1R1W      SQE by tag
Dispatch queue         1,024 x 44, 1R1W       Good I/O commands in order
Direct queue           8 x 140, flops         Flush and Write Zeroes
Progress               1,024 x 51, 1R1W       Chunk counts, status, sequence
Slot records           128 x 125, 1R1W        Chunk fields for write and DSM
                                              descriptors and for events, and
                                              the status of a closed chunk
Slot free list         128 x 7, flops         Returned slots
=====================  =====================  ================================

The slot free list hands out slots 0 to SLOT_COUNT - 1 from a counter after
a clear and reuses returned slots from its FIFO after that, so a clear is
one cycle.
