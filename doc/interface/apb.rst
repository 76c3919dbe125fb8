Firmware registers (APB)
------------------------

Firmware reaches the block through a 32-bit APB slave with a 16-bit byte
address. Every register is a 32-bit word. ``PSTRB`` other than 1111b is
treated as 1111b. An access to an unmapped offset completes with
``PSLVERR`` and reads zero. ``PREADY`` may be held low for several cycles
while the register's owner answers, and is low while the instance is not in
its run state (see Power).

==============  ====================================================
Window          Contents
==============  ====================================================
0x0000-0x00FF   Global: events, slot pool, arbitration, coalescing,
                power settings
0x0100-0x01FF   Controller sequencer and Abort slots
0x0200-0x03FF   Per-vector interrupt settings
0x0400-0x05FF   Namespace table
0x0800-0x0FFF   Admin mailbox
0x4000-0x7FFF   Queue tables
==============  ====================================================

Global registers
~~~~~~~~~~~~~~~~

=======  ============  ======  ===========  ===============================================
Offset   Name          Access  Reset        Fields
=======  ============  ======  ===========  ===============================================
0x000    ID            RO      0x544E0100
0x004    EVT_STATUS    W1C     0            One bit per event, see below
0x008    EVT_ENABLE    RW      0            ``fw_irq_o`` = OR of EVT_STATUS & EVT_ENABLE
0x00C    DBERR_INFO    RO      0            Value [15:0], QID [23:16], CQ [24],
                                            reason [26:25] of the first invalid doorbell
                                            since EVT_STATUS bit 0 was last cleared
0x010    SLOT_BASE_LO  RW      0            Buffer address of slot 0, bits [31:12]
                                            (bits [11:0] read as zero)
0x014    SLOT_BASE_HI  RW      0            Buffer address bits [39:32] in [7:0]
0x018    SLOT_COUNT    RW      128          Slots in the pool, 1 to 128. Written only
                                            while CSTS.RDY is 0, and other values are
                                            ignored.
0x01C    ARB           RW      0            AB [2:0], LPW [15:8], MPW [23:16],
                                            HPW [31:24], as the Arbitration feature
0x020    COAL          RW      0            THR [7:0], TIME [15:8], as the Interrupt
                                            Coalescing feature
0x024    COAL_TICK     RW      48000        Clock cycles in one 100 us coalescing tick
                                            [15:0]
0x028    PWR           RW      see          HYST [3:0] (reset 2), IDLE_THR [31:16]
                                            (reset 256)
0x02C    CSTS_VIEW     RO      0            Copy of CSTS
0x030    CC_VIEW       RO      0            Copy of CC
0x034    SGL_SUPPORT   RO      0x00040002   SGLS value for Identify Controller (SGL
                                            data pointers)
=======  ============  ======  ===========  ===============================================

EVT_STATUS bits: 0 invalid doorbell, 1 admin command queued in the mailbox,
2 firmware transfer done, 3 SQE read error, 4 host write error, 5 stray AXI
response, 6 controller enabled, 7 reset or FLR quiet (waiting for the
acknowledge), 8 shutdown quiet (waiting for the acknowledge), 9 Abort slot
closed, 10 mailbox request refused for a tag that firmware does not own
(see Tag ownership). Bits 3 and 4 also set CSTS.CFS. An event arriving in
the same cycle as a write that clears its bit leaves the bit set. For bit 0 that event
counts as the first after the clear, so DBERR_INFO names its doorbell even
when the bit was already set by an older one.

CSTS_VIEW and CC_VIEW read the same registers as BAR0 CSTS and CC, with no
lag. An APB read samples them in its setup cycle, and a BAR0 read in the
cycle before its RVALID rises. A CC write is seen from the cycle its B
response becomes valid, so an APB read of CC_VIEW whose setup phase is in
that cycle or later returns the new value, and an earlier one the old value.

Sequencer and Abort slots
~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ============  ======  ==============================================
Offset     Name          Access  Fields
=========  ============  ======  ==============================================
0x100      CTL_STATUS    RO      State [3:0], reset waits for acknowledge [4],
                                 shutdown waits for acknowledge [5]
0x104      CTL_ACK       WO      Write 1 to [0] to acknowledge a reset or FLR,
                                 to [1] to acknowledge a shutdown
0x108      CTL_FATAL     WO      Write 1 to [0] to set CSTS.CFS
0x110+16n  ABORT_CTRL n  RW      Write: arm [0], release [1]. Read: armed [0],
                                 closed [1], aborted [2]
0x114+16n  ABORT_ID n    RW      CID [15:0], SQID [23:16]
=========  ============  ======  ==============================================

CTL_ACK and CTL_FATAL read as zero without PSLVERR. CTL_STATUS state codes:

=====  ============  ===================================================
Code   State         Meaning
=====  ============  ===================================================
0      OFF           CC.EN and CSTS.RDY are 0
1      LOAD          Admin queues being loaded after CC.EN was set
2      FAILED        CC.EN is 1 with a bad CC, CSTS.CFS is set
3      READY         Running
4      SHUT_DRAIN    Shutdown, waiting for the block to go quiet
5      SHUT_ACK      Shutdown quiet, waiting for CTL_ACK bit 1
6      SHUT_DONE     Shutdown complete
7      RESET_CANCEL  Reset or FLR, sending cancel-all
8      RESET_DRAIN   Reset or FLR, waiting for the block to drain
9      RESET_ACK     Drained, waiting for CTL_ACK bit 0
10     CLEAR         The one cycle of controller clear
11     FLR_DONE      ``flr_done_o`` is high until ``flr_req_i`` falls
=====  ============  ===================================================

An Abort slot is armed with the SQID and CID in ABORT_ID. Arming records the
current fetch sequence number and the number of I/O commands that have been
fetched (their SQE has been handed to decode, at least 7 cycles after the
last beat of its read) but have not yet sent their completion request. Only
those commands can match. A matching command
completes with Command Abort Requested when it is decoded, or when it is
checked before its next chunk is dispatched. In the second case no further
chunk is dispatched. If some were, a cancel-one with the command's tag goes
to the back end (see Back-end interface), and the command completes once
that cancel has been taken and every dispatched chunk has been answered and
has finished its data transfer. The slot closes as aborted on a match, and
as not aborted once every one of the counted commands has sent its
completion request, which includes the matching command completing normally.
A slot armed while no I/O command is in flight closes at once as not
aborted. One whose target has already completed closes as not aborted once
every command counted at arming has sent its completion request. Closing
raises event 9. Aborts of admin commands are resolved by firmware, which
holds them.

A slot is idle, armed or closed. Arm is taken only by an idle slot, or by a
closed slot in the same write as release. Release is ignored while the slot
is armed. ABORT_ID can be written only while the slot is not armed. A
controller reset or FLR makes every slot idle. Sequence numbers are 16 bits
and compared modulo 2^16, so a slot must close before 32,768 more commands
have been fetched. A slot that stays armed past that can close early.

Per-vector interrupt settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ==========  ======  ===========================================
Offset      Name        Access  Fields
==========  ==========  ======  ===========================================
0x200+4k    VEC_CD k    RW      Coalescing disable for vectors 32k to 32k+31,
                                k = 0 to 4. Reset 0.
==========  ==========  ======  ===========================================

The admin vector (0) never coalesces. A vector fires at once when its
VEC_CD bit is set, when COAL.TIME is 0, or when counting the new CQE it has
aggregated more than COAL.THR CQEs (THR is 0-based). Otherwise its timer is
open. With the reset values every CQE sends one message.

The coalesced message is sent no earlier than ``(TIME - 1) * COAL_TICK + 1``
cycles after the host write queue took the first CQE it covers, and no later
than ``TIME * COAL_TICK + 139`` cycles after that CQE's AW handshake. The
latest cycle moves on by one for each of these between the CQE's AW
handshake and the message's:

- a cycle in which the host write port has AWVALID or WVALID high,
- a host read of Message Address or Message Data of any vector, counted in
  the cycle its RVALID rises,
- a timer of another vector that runs out, and a held message that is
  released,
- an operation that tn_qtab takes on the SQ table while the CQE's vector
  waits to reach tn_irq (an SQ tail doorbell, or the reservation or
  fetch-done of an SQE read).

The last item comes from the completion path. The vector of a CQE reaches
tn_irq behind up to three earlier completions, and each of them first
decrements its SQ's outstanding count, which tn_qtab does only when no
doorbell, reservation or fetch-done is waiting. The timers of other vectors
count because a scan offers one expiry a cycle, so with all 128 I/O vectors
running out in one scan the last message comes 127 cycles later than it
would alone. Timer stamps are 9 bits, so a timer whose expiry these
additions hold off for more than 256 ticks past its end can come 512 ticks
late. That takes a very small COAL_TICK or a long stall of the host write
port.

Namespace table
~~~~~~~~~~~~~~~

Entry ``n`` describes NSID ``n + 1`` and sits at ``0x400 + 16n``.

======  ===========  ======  ================================================
Offset  Name         Access  Fields
======  ===========  ======  ================================================
+0x0    NS_SIZE_LO   RW      Size in logical blocks, bits [31:0]
+0x4    NS_SIZE_HI   RW      Size in logical blocks, bits [63:32]
+0x8    NS_CFG       RW      Active [0], 4 KiB blocks [1] (0 means 512-byte
                             blocks)
======  ===========  ======  ================================================

Every entry reads 0 (inactive, size 0, 512-byte blocks) after rst_ni and
FLR. A controller reset keeps the table.

Admin mailbox
~~~~~~~~~~~~~

Admin commands other than Create I/O SQ and Create I/O CQ are queued for
firmware by tag. Firmware reads the SQE through a window, moves data with
transfer requests and finishes with a completion request.

=========  ============  ======  ===============================================
Offset     Name          Access  Fields
=========  ============  ======  ===============================================
0x800      MB_POP        RO      Valid [31], tag [9:0] of the oldest queued
                                 admin command. A read with valid set removes it.
                                 Admin commands are queued in the order their
                                 SQE reads return, which need not be SQ order.
0x804      MB_SEL        RW      Tag [9:0] whose SQE the window shows
0x808      MB_HOLD       WO      Tag [9:0], hold [31]. Hold 1 marks a tag that
                                 waits for an asynchronous event, 0 unmarks it.
0x80C      MB_STATUS     RO      Queued commands [10:0], held tags [26:16],
                                 transfer queue full [31]
0x810      XFER_ADDR_LO  RW      Buffer address [31:0]
0x814      XFER_ADDR_HI  RW      Buffer address [39:32] in [7:0]
0x818      XFER_OFFSET   RW      Transfer offset in bytes [21:0], a multiple of 4
0x81C      XFER_CTRL     WO      Tag [9:0], length in bytes [25:13] (4 to 4096,
                                 a multiple of 4), host to controller [31].
                                 Writing queues the request.
0x820      XFER_DONE     RO      Valid [31], error [30], tag [9:0]. A read with
                                 valid set removes the oldest done event.
0x824      CPL_DW0       RW      DW0 of the next completion request
0x828      CPL_CTRL      WO      Tag [9:0], status [31:17] in the CQE DW3
                                 layout. Writing queues the completion request.
0x82C      XFER_TOTAL    RW      Whole data length of the command in bytes
                                 [21:0]. Reset 0.
0x830      MB_REFUSE     W1C     Tag [9:0], request [13:12] (1 XFER_CTRL,
                                 2 CPL_CTRL, 3 MB_HOLD), more [30], valid
                                 [31] of the first refusal for a tag not
                                 owned. Writing 1 to [31] clears it. Reset 0.
0x840+4i   SQE i         RO      Dword i (0 to 15) of the SQE of tag MB_SEL
=========  ============  ======  ===============================================

A transfer request moves ``length`` bytes between the buffer address and the
host pages described by the command's PRP1 and PRP2, starting at the given
offset into the command's data. It must not cross a 4 KiB boundary of
transfer offset, and the buffer range must not cross a 4 KiB boundary of
buffer address. Firmware writes the command's whole data length to
XFER_TOTAL before the command's first request, and each request takes the
value XFER_TOTAL holds when XFER_CTRL is written. PRP2 is taken as a list
pointer when PRP1's offset in its page plus that total is above 8 KiB, and
as a page pointer otherwise, as the NVMe rule has it. A total of 0, or one
below the request's offset plus length, is treated as the request's offset
plus length. That is only right for commands whose data spans at most two
host pages, so firmware that leaves XFER_TOTAL at 0 must keep to those.
Each request gets one done event, in request order. EVT_STATUS bit 2 is
set when a done event becomes readable, so a request that finishes before
an older one sets it only once the older one is done. A
completion request is held until every transfer of its tag is done, then
completes the command like any other (same CQE path, same ordering). A
held tag (MB_HOLD) does not count as in flight for idle and shutdown.

MB_HOLD, XFER_CTRL and CPL_CTRL take only a tag that firmware owns, as
given below. A write that names another tag is answered with PSLVERR and
has no effect on the command, the transfers or the marks. A write to
XFER_CTRL is also refused that way when the length is 0, above 4096 or not a
multiple of 4, when XFER_OFFSET modulo 4096 plus the length is above 4096,
or when four transfers are outstanding. A transfer is outstanding from its
request until firmware reads its done event, and MB_STATUS bit 31 is set
while four are. A write to CPL_CTRL is refused the same way when four
completion requests are already queued. The tag stays owned then, so
firmware can write CPL_CTRL again later. An accepted CPL_CTRL write also
clears the tag's MB_HOLD mark. Writes to a read-only mailbox register, the
SQE window included, are ignored, and reads of a write-only one return zero,
both without PSLVERR.

Tag ownership
~~~~~~~~~~~~~

Firmware owns an admin tag from the MB_POP read that hands it out (a read
with valid set) until the accepted CPL_CTRL write for it. Firmware does not
own a tag that was never popped, one whose CPL_CTRL write was accepted, or
one that it popped before a controller clear or ``rst_ni``. The controller
clear, which ends every controller reset and FLR, and ``rst_ni`` release
every owned tag. A tag above the admin range (0 to 15, or 0 to 3 in a
``TN_SMALL`` build) is never owned. MB_STATUS does not show ownership.

We refuse a write to XFER_CTRL, CPL_CTRL or MB_HOLD whose tag is not owned,
with hold 1 or 0 for MB_HOLD, because after a reset the command context of
such a tag is stale and may belong to another tenant. The write is answered
with PSLVERR. A refused transfer moves no data, takes no place in the order
of done events and gets no done event. A refused completion writes no CQE
and does not change MB_HOLD marks. A refused MB_HOLD write changes no mark.

Every write refused for its tag sets EVT_STATUS bit 10 and is recorded in
MB_REFUSE, whatever else is wrong with it. A write refused only for its
length, its offset or a full queue is neither recorded nor an event. Bit 10
and MB_REFUSE show the refusal to an APB read that starts after the refused
write's PREADY. When MB_REFUSE valid is 0, a refusal writes the tag (bits
[9:0] of the written value), the request code and valid 1. When valid is
already 1, a refusal sets only more. A write with bit 31 set clears the
whole register, and a write with bit 31 clear is ignored. Both are answered
without PSLVERR. MB_REFUSE is cleared by ``rst_ni`` only, and is kept
through a controller reset or FLR like EVT_STATUS. For example, after a pin
reset a write of 0x0000_0003 to CPL_CTRL is refused, EVT_STATUS bit 10 is
set and MB_REFUSE reads 0x8000_2003.

Mailbox requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~

The mailbox takes one register access at a time, in APB order, so two
mailbox registers are never accessed in the same cycle.

===============================  =============================================
Requests                         Outcome
===============================  =============================================
MB_POP read and a request for    The request is accepted if its APB transfer
the tag it hands out             starts after the PREADY of the read, even in
                                 the next cycle, and refused if it ended
                                 before the read started.
Accepted CPL_CTRL write and a    The later request is refused, even in the
later request for its tag        next APB transfer. A transfer accepted
                                 before the CPL_CTRL write still runs, and
                                 the completion waits for it.
Controller clear and a request   A request that the mailbox takes in the cycle
                                 of the clear or later is refused and
                                 recorded, and an MB_POP read taken in that
                                 cycle reads valid 0 and removes nothing.
                                 A request taken before the clear is
                                 checked against the tags owned then. If it
                                 is accepted after the reset began, it is
                                 never started, because dispatch and
                                 completions stay stopped until the clear,
                                 and the clear drops it. It moves nothing,
                                 completes nothing and gets no done event,
                                 but a transfer counts as outstanding until
                                 the clear. The clear comes at least one
                                 cycle before the PREADY of the CTL_ACK
                                 write that acknowledges the reset, so every
                                 APB transfer that starts after that write
                                 is taken after the clear.
``rst_ni`` and a request         Nothing is owned when ``rst_ni`` rises, so
                                 every request is refused until its tag has
                                 been popped again.
Refusal and a write to           They are separate APB transfers and take
MB_REFUSE                        effect in APB order. A write with bit 31 set
                                 clears the refusals before it, and a refusal
                                 after it is recorded as the first.
===============================  =============================================

Queue tables
~~~~~~~~~~~~

The word at ``0x4000 + 0x2000*C + 0x20*Q + 4*F`` is field ``F`` of queue
``Q`` in the SQ table (C = 0) or the CQ table (C = 1).

=====  ===========  ============  ===========================================
F      SQ field     CQ field      Notes
=====  ===========  ============  ===========================================
0      BASE_LO      BASE_LO       Base address [31:0], bits [11:0] zero
1      BASE_HI      BASE_HI       Base address [63:32]
2      SIZE         SIZE          Entries minus one [15:0]
3      CFG          CFG           SQ: CQID [7:0], priority class [9:8],
                                  exists [16]. CQ: vector [7:0], IEN [8],
                                  exists [16].
4      TAIL         HEAD          Doorbell shadow (RO)
5      ISSUE_HEAD   TAIL          RO
6      HEAD         PHASE         SQ: consumed head (RO). CQ: phase of the
                                  next slot to be written [0] (1 after
                                  creation), waiting [1] (RO).
7      OUTSTANDING  INFLIGHT      SQ: commands fetched and not yet posted.
                                  CQ: commands in flight bound to it (RO).
=====  ===========  ============  ===========================================

A CFG write with exists 1 to a free queue creates it, empty, from the BASE
and SIZE already written and the fields of that write. Firmware deletes a
queue by writing CFG with exists 0. For an SQ it then polls OUTSTANDING
until it reads zero before completing Delete I/O SQ. A write to BASE, SIZE
or CFG of a queue that exists, other than clearing exists, is ignored and
answered with PSLVERR. A read-only field ignores writes without PSLVERR, and
reserved bits read as zero. A field write and a doorbell or queue operation
on the same queue take effect in the order the queue table pipeline receives
them, so firmware should delete a queue only after the host has stopped
using it.
