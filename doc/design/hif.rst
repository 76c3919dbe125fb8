tn_hif
~~~~~~

tn_hif owns the host AXI4 master. Three units read host memory through it
(tn_sqf for submission entries, tn_prp for PRP lists, tn_dma for data) and
three write through it (tn_dma for data, tn_cq for completion entries, tn_irq
for MSI-X messages). The read side hands out read IDs and routes R beats into
one buffer per client, and it grants a read only when that buffer has room for
all of its beats, so R never waits for a client. The write side keeps every
write on AWID 0 and makes the order in which it accepts requests the order the
host sees them. The three read buffers are RAMs of 1,408 beats in all (about
387 Kbit). The rest of the state is in flops, the largest parts being the
contexts of the reads in flight (2,048 bits), the output FIFOs of the read
buffers (1,650 bits) and the write ring.

The RTL is split into ``tn_hif`` (the shell and the run flag),
``tn_hif_rd``, ``tn_hif_rbuf`` (one client's buffer and credits),
``tn_hif_wr`` and ``tn_hif_rr``, a three-way round-robin picker that both
sides use.

Reads
^^^^^

Read IDs
""""""""

We have 64 read IDs. IDs 0 to 3 are kept for tn_sqf and tn_prp, so a
submission fetch or a PRP list read never waits for a data read to finish.
IDs 4 to 63 are shared. Every ID has a two-deep owner FIFO whose entries hold
the owning client and the client's 16-bit context, and a count of 0, 1 or 2
reads outstanding.

An ID is chosen in the cycle the request is granted, with a find-first-set
over the 64 count-is-zero bits. The rules are:

=========================  ================================================
Client                     ID it gets
=========================  ================================================
tn_sqf, tn_prp             The lowest free ID. The reserved IDs come first
                           because they are the lowest, then free shared
                           IDs. A control read is never placed behind
                           another read.
tn_dma                     The lowest free shared ID. If none is free, the
                           lowest shared ID that has exactly one read
                           outstanding and whose owner is tn_dma. The new
                           read is queued behind the old one.
=========================  ================================================

The second rule is how tn_dma keeps 64 reads of 512 bytes in flight on 60
IDs. AXI returns reads of one ID in order, so the owner FIFO of that ID
always knows whose beats come next. A client is eligible for arbitration only
while an ID is available to it and its buffer has credits for the read (see
below), so a request is never accepted without both. tn_dma limits its own
number of outstanding reads, and tn_hif counts only their beats.

AR path
"""""""

The three clients are arbitrated round robin, one grant a cycle. The granted
request and its ID go into a two-entry AR buffer (``tn_fifo``), whose ready
is a registered full flag, so nothing on the host side reaches a client's
ready combinationally. A request accepted in cycle ``t`` is on ``m_host_ar*``
in cycle ``t + 1`` when the buffer was empty. Every read is INCR with 32-byte
beats, ``ARLEN`` is the client's beat count minus one, and the address is
passed through unchanged (it may be unaligned).

Client buffers and credits
""""""""""""""""""""""""""

Each client has its own buffer of read beats (``tn_hif_rbuf``) and a credit
counter that starts at the buffer's size. A read takes ``len + 1`` credits in
the cycle it is granted, and a credit comes back in the cycle the client takes
a beat. A client is eligible for arbitration only while its credits exceed
the ``len`` of the request it shows, so every beat that arrives finds room in
its own buffer. In every cycle the credits, the beats granted and not yet
arrived, and the beats in the buffer add up to the buffer's size.

=======  =============  ==================================================
Client   Buffer, beats  Why this size
=======  =============  ==================================================
tn_sqf   256            16 fetches of 16 beats, the fetch table's limit
tn_prp   128            One full list read for each of the 8 contexts
tn_dma   1,024          64 reads of 16 beats, the data mover's limit
=======  =============  ==================================================

The tn_sqf and tn_dma buffers hold everything those units can have in flight,
so their credits never stop them before their own limits do. The tn_dma
buffer is 32 KiB because that is what covers 1,000 cycles of host latency at
one beat a cycle. If tn_dma stops taking beats (its buffer write channel
stalls), every data read still in flight lands in its buffer, and SQE and
list beats go on reaching tn_sqf and tn_prp.

A buffer is a RAM FIFO (``tn_ram_fifo``, see Memories) with its bypass on.
A beat goes straight into the two-entry output FIFO when the RAM is empty, no
RAM read is on its way and the FIFO has room, and into the RAM otherwise.
The RAM is read ahead into the output FIFO whenever the FIFO can take the
word in the next cycle, which keeps one beat a cycle flowing to a client that
takes one a cycle, from the RAM as well as past it. The credits keep the
buffer from ever holding more than its size, so its ready is not used.

R path
""""""

``m_host_rready_o`` is high in every cycle after the first clock edge out of
reset, so R is back-pressured only in reset. A beat taken from R is
registered, and in the next cycle it looks up the owner FIFO of its ID and
goes into the owning client's buffer with the context of the read at the head
of that FIFO. The beat that carries RLAST pops the owner FIFO in that same
cycle, so the next beat of the ID, which is at least one cycle behind, already
sees the next read. A beat reaches its client two cycles after it was taken
from the host port when the client's buffer is empty, and one beat a cycle
can flow.

Because the owner FIFO is popped when the last beat is routed rather than when
the client takes it, an ID can be handed out again while beats of its
previous read still wait in a buffer. This is safe, because those beats have
already been tied to their client and context.

The response code is mapped per beat:

=============  ==============  ==============
RRESP          RUSER (poison)  hresp
=============  ==============  ==============
OKAY, EXOKAY   0               HRESP_OK
OKAY, EXOKAY   1               HRESP_POISON
SLVERR         any             HRESP_CA
DECERR         any             HRESP_UR
=============  ==============  ==============

Writes
^^^^^^

Every client raises a write request only when it holds all of its beats, and
then supplies exactly ``len + 1`` beats on ``hwrb``. Requests are arbitrated
round robin, one burst per grant. An accepted request goes into a four-entry
ring with three pointers:

- the accept pointer, where new requests are written,
- the AW pointer, the next burst to issue on ``m_host_aw*``,
- the W pointer, the burst whose beats are being moved.

AW is issued straight from the ring, so AW order is acceptance order. The W
pointer takes beats only from the client that owns its burst, and only once
that burst's AW is presented or has been taken. We do not wait for the AW
handshake, because AXI lets the host hold AWREADY until it sees WVALID, and
a master that waits for AWREADY before WVALID would then never finish a
write. The beats pass a two-entry W buffer on their way to ``m_host_w*``. We
generate ``WLAST`` from our own beat count and check the client's ``last``
against it.

With a host that holds AWREADY low, W can take every beat of the burst
whose AW is waiting (a one-beat CQE, for example). The W pointer then sits
one burst past the AW pointer, and it stops there, because the next burst's
AW is not presented yet. The ring slot of that burst is still needed for
AW, so a slot is freed only once both pointers have passed it, and the
ring counts as full from the older of the two. The W-open and ring-full
decisions are worked out from registers for every mix of the accept, AW and
W events and registered, so AWREADY and the client valids only drive a
short mux in front of those flops.

The ring takes a message request from tn_irq only while fewer than two
messages in it wait for their AW handshake. This count gives the MSI-X
late-message limit of two. tn_irq's two-entry beat buffer does not bound it,
because we take a message's beat before its AW handshake.

Because no later burst can overtake an earlier one, the ordering chain of the
design holds without any help from tn_hif beyond keeping its queue in order.
tn_cq asks for a CQE write only after tn_hif has accepted the command's data
bursts, and tn_irq asks for a message only after its CQE was accepted. For
example, tn_dma's last 256-byte burst of a read command is accepted in cycle
10 and the CQE request in cycle 11. The CQE then sits one entry behind the
data burst in the ring, its AW goes out after the data AW and its W beat after
the data's eight W beats.

A request accepted in cycle ``t`` is on ``m_host_aw*`` in cycle ``t + 1``
when the ring holds nothing older.

B responses
"""""""""""

We count writes whose AW has been issued and whose B has not come back, with
a 10-bit counter. AW is held back at 1,023 outstanding writes so the counter
never wraps. ``m_host_bready_o`` is high whenever the unit is out of reset.
Any B other than OKAY pulses ``evt_host_wr_err_o``, which sets CSTS.CFS. A
posted write cannot be tied to a command, so nothing else is done with it.

Stray responses
^^^^^^^^^^^^^^^

An R beat whose ID has no read outstanding, or a B response with a nonzero
BID or with no write outstanding, is taken and dropped, and
``evt_stray_o`` pulses once for it. This guards against a host side that was
not reset together with us. A stray beat on an ID that has a read out on the
port cannot be told apart from a real one.

The owner FIFO counts a read from its grant, but the read is outstanding on
the port only from its AR handshake. A read can wait in the AR buffer for
as long as the host holds ARREADY low, so every ID also has a 2-bit count of
reads whose AR was taken, and the stray check uses that count. An R beat
taken at the same edge as the AR of its ID is also a stray, because AXI lets
the host answer only after the handshake. We register that match with the
beat and require one more taken read in that case. For example, a data read
granted on ID 9 waits in the AR buffer while ARREADY is low, and the host
sends a beat on ID 9. The beat is dropped and reported, and the read keeps
all of its credits for its own beats.

In Q_STOPPED (``ret_i`` high) our clock is stopped, but ``m_host_rready_o``
and ``m_host_bready_o`` stay high, so the host can still complete a
response at a ``clk_i`` edge. The instance stops only when it is idle, so
every such response is a stray. The B check already works from the port
without a register. An R beat would never reach the input register, so
``evt_stray_o`` also follows ``m_host_rvalid_i`` directly while ``ret_i`` is
high. EVT_STATUS runs on the root clock and records the event, and the beat
does not wake the instance. For example, a host that replays a B response
and an R beat after its own reset, while the instance is stopped, raises
event 5 once for each.

Reset, clear and power
^^^^^^^^^^^^^^^^^^^^^^

``rst_ni`` resets all control state. ``m_host_rready_o`` and
``m_host_bready_o`` stay low until the first clock edge after reset, and the
flag that raises them keeps ``busy_o`` high until then, so the gated clock
runs for that edge.

``clr_i`` returns the ID pool, the ring, the buffers, the credits and the
counters to their reset state in one cycle. It must come only while ``idle_o``
is high, because a clear with a burst open would abandon an AXI transaction,
and an assertion checks this. The R input register is left alone. The host
may send a stray beat at any time, also in the cycle before the clear or in
the clear cycle itself, and with nothing outstanding such a beat is dropped
and reported in the next cycle like any other stray.

=========  ======================================================
Output     Meaning
=========  ======================================================
busy_o     An AR, AW or W beat is waiting to go out, or an R beat
           is in the input register or a client buffer.
           Waiting for the host is not busy, because R and B valids
           wake the unit.
idle_o     No read or write is outstanding on the host port and
           nothing is queued or buffered for a client. A stray
           beat in the input register leaves it high.
=========  ======================================================

Checks
^^^^^^

Each of these is a concurrent assertion in the RTL.

============================  ============================================
Assertion                     Property
============================  ============================================
ArStable, AwStable, WStable   An AXI valid stays up with its payload
                              unchanged until it is accepted
Sqf/Prp/DmaBeatStable         The same for the beats offered to clients
ArWithinPage                  Never across 4 KiB (the 4-bit length
                              already limits a read to 16 beats)
AwWithinLimit, AwWithinPage   At most 8 beats (256 bytes), never across
                              4 KiB
BeatCountMatchesLen           The client's ``last`` comes on beat ``len``
AllocFreeOrJoin, DmaShared    IDs are handed out by the rules above
NoOwnerFifoOverflow           No ID gets a third read
IssuedWithinGranted           An AR is taken only for a read that is
                              granted and not yet taken
GrantFits                     A read is granted only with credits for all
                              of its beats
CreditsMatchRoom              Credits plus beats in flight plus beats
                              held equal the buffer size
BeatWasGranted                A beat arrives only for a read that holds
                              credits
NoRamOverflow, HeldInRange    A buffer never holds more than its size
RamWordHasRoom                A word read ahead always finds room in the
                              output FIFO
NoBeatBeforeAw                A W beat is taken only for a burst whose
                              AW is presented or was taken
WAheadOnlyWhilePresented      W is a burst ahead only while that burst's
                              AW is presented
WAheadMatches, WOpenMatches,  The registered W and ring decisions agree
RingFullMatches               with the pointers
MsgWaitMatchesRing,           The message count equals the messages in
MsgWaitInRange                the ring behind AW, and is at most two
ClearOnlyWhenIdle             ``clr_i`` only while ``idle_o`` is high
============================  ============================================
