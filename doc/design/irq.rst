tn_irq
~~~~~~

tn_irq turns issued CQEs into MSI-X messages. It holds the MSI-X table of 129
vectors, their mask bits and the pending bit array (PBA), and it coalesces
interrupts per vector by aggregation threshold and time, as the Interrupt
Coalescing feature (Feature Identifier 08h) of the NVM Express Base
Specification 2.0 describes. A message is an ordinary one-beat host write
through tn_hif.

The RTL is ``tn_irq`` (table, masks, PBA, register access and message path),
``tn_irq_coal`` (counts, tick counter and timer scanner) and
``tn_irq_pkg``, which only sizes the vector index for the build.

Storage
^^^^^^^

=====================  =============================  ======================
State                  Where                          Cleared by
=====================  =============================  ======================
Message Address low    ``tn_ram_1r1w``, 129 x 32      never (undefined until
                                                      written)
Message Address high   ``tn_ram_1r1w``, 129 x 32      never
Message Data           ``tn_ram_1r1w``, 129 x 32      never
Mask bits              flops, 129                     set by rst_ni and FLR
PBA                    flops, 129                     rst_ni and FLR
VEC_CD bits            flops, 129                     rst_ni
Aggregation counts     flops, 129 x 8                 rst_ni and clr_i
Timer stamps           flops, 129 x 9                 not needed, see below
Tick counter           flops, 16 + 9                  rst_ni and clr_i
=====================  =============================  ======================

The three table words live in three RAMs, so a host write of one word is one
RAM write and needs no read-modify-write. Keeping the mask bits in flops is
what lets FLR leave every vector masked in one cycle.

Message path
^^^^^^^^^^^^

Each cycle at most one event picks a vector. There are three sources, in this
order of priority:

#. a held message whose vector can now be delivered (release),
#. a coalescing timer that has run out (expiry),
#. a CQE from tn_cq on the ``irq`` channel.

A release or an expiry always fires. A CQE fires or is counted, as described
under coalescing. A vector that fires is deliverable when its mask bit is
clear, MSI-X is enabled and the function is not masked. A deliverable vector
reads its table entry in the same cycle, and the entry goes into a
four-message queue the next cycle, tagged with its vector. A vector that is
not deliverable sets its PBA bit instead and nothing is read.

The head of the queue becomes a ``hwr`` request with ``len`` 0 and the
address ``{addr_hi, addr_lo[31:2], 2'b00}``. Its beat carries Message Data in
the dword lane ``addr[4:2]`` of the 32-byte beat with the four byte strobes of
that lane set. For example, a vector with Message Address 0xFEE0_0014 writes
lane 5 with strobes 0x00F0_0000. A request is raised only when a two-entry
beat buffer has room for its beat, so every accepted request has its beat in
hand.

An event is accepted only while the queue and the table read in flight leave
room for one more message, so the intake is one event a cycle as long as
tn_hif takes the messages. A CQE taken in cycle ``t`` gives a message request
in cycle ``t + 2`` at the earliest. tn_cq sends the ``irq`` event only after
tn_hif has accepted the CQE write, and tn_hif issues writes in acceptance
order, so the message always reaches the host after its CQE.

Coalescing
^^^^^^^^^^

For a CQE on vector ``v`` we fire at once when any of these holds:

- ``v`` is 0 (the admin vector never coalesces),
- the VEC_CD bit of ``v`` is set,
- COAL.TIME is 0, which asks for no delay,
- counting this CQE, ``v`` has aggregated more than COAL.THR CQEs
  (THR is 0-based, so THR = 3 fires on every fourth CQE).

Otherwise the count of ``v`` goes up by one. A vector whose count is nonzero
has an open timer. With the reset values (THR = 0, TIME = 0) every CQE sends
one message.

The timer needs no walk. A global tick counter advances once every COAL_TICK
cycles while any timer is open. When a vector's count goes from 0 to 1 we
store the tick counter in the vector's stamp. A scanner visits one vector a
cycle, and an open vector whose tick counter has advanced by at least
COAL.TIME since its stamp is latched as the pending expiry. The scanner waits
while an expiry is pending, which lasts until a cycle with room for a message
and no release waiting. An expiry fires the vector and clears its count. A
firing CQE clears the count too, which closes the timer. The stamp is only
read while the count is nonzero, so it has no reset.

With nothing in the way we take a CQE's event in the cycle of its AW
handshake, and the timer opens then. The tick counter keeps its prescaler
while no timer is open, so the TIME-th tick comes between ``(TIME - 1) *
COAL_TICK + 1`` and ``TIME * COAL_TICK + 1`` cycles later. The scanner may
have just passed the vector, so it takes up to 128 more cycles to come
round. The expiry is offered and the table read in the cycle after the
visit, the message enters the queue in the next, tn_hif accepts it in the
one after, and AW comes a cycle later. That is ``TIME * COAL_TICK + 133`` cycles from the CQE's AW
handshake with one timer open. With COAL_TICK = 48,000 and TIME = 2, that
is roughly 100 to 200 us at 480 MHz.

The interface specification adds six cycles for the way in. tn_cq can hold
up to three earlier completions ahead of our CQE, and their vectors go to
tn_irq first, one a cycle. Each of them also decrements its SQ's
outstanding count before it leaves, and tn_cq lets at most one SQ head read
go ahead of each decrement. Everything else that costs a cycle is counted
one by one:

- Each other vector whose expiry is offered while the scanner works round to
  ours holds the scanner for that cycle. With every I/O vector running out
  in one scan, the last message comes 127 cycles later than it would alone.
- A release, and a table read for the register bus, take the event slot
  from a waiting CQE or expiry.
- A decrement waits while tn_qtab has an SQ tail doorbell, a reservation or
  a fetch-done to take, because those come first on the SQ table.
- Messages already queued, and the data and CQE writes that tn_hif takes
  ahead of a message, show as busy cycles on the host write port, and so
  does a full message queue.

The 9-bit stamps wrap after 512 ticks, so an expiry that is not taken within
256 ticks of becoming due is lost until the count wraps again. That can
only happen with a very small COAL_TICK, or with a host that stalls writes
for that long.

THR, TIME and VEC_CD are read at every event, so a change applies from the
next CQE or scanner visit. Setting VEC_CD or lowering THR does not close open
timers. They fire by expiry or with the next CQE on their vector.

Masking and pending messages
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``msix_en_i`` and ``msix_fmask_i`` are levels from the PCIe controller. We
keep registered copies, decide with the copies, and count a difference
between input and copy as busy so the gated clock runs for the edge that
samples the change. The copies lag the pins by one cycle.

A message held back sets the vector's PBA bit. Any number of held messages on
one vector fold into that bit. When a vector has its PBA bit set and becomes
deliverable (a host write clears its mask bit, or the function mask clears,
or MSI-X is enabled) the release source sends the message once and clears
the bit. Releases go out lowest vector first and ahead of new CQEs.

The mask is sampled when the event is taken. A CQE taken in the same cycle
as a host write that masks its vector uses the old mask value, and one taken
in the cycle of a write that unmasks it is held and then released at once.

Masks that arrive while a message is queued
"""""""""""""""""""""""""""""""""""""""""""

A message spends at least two cycles between its table read and tn_hif, and
many more when tn_hif is busy, so we check the mask a second time at the head
of the queue, in the cycle the request is offered. Each queue entry and the
message stage carry a held flag. It is set when a Vector Control write sets
the mask of the entry's vector, when ``flr_clr_i`` masks every vector, or in
any cycle in which MSI-X is off or the function is masked. Once set it stays
set, even if the vector is unmasked again before the entry reaches the head,
because the host may have rewritten the entry in between and the message we
hold would carry stale address or data.

The head is offered on ``hwr`` only while its flag is clear and the
registered enable and function mask allow it. A head with its flag set is
dropped in that cycle without a handshake, its beat is never pushed, and it
sets its vector's PBA bit. The release path then sends one message built from
the table as it stands once the vector is deliverable again. A request that
tn_hif has not yet taken is withdrawn this way, which is the one case in
which ``hwr_valid_o`` falls without a handshake. tn_hif keeps no state for a
request it has not accepted, so it does not mind. A message tn_hif has taken
is past recall.

The flag follows mask writes by comparing the written vector with the vector
of each of the five messages in flight, so the head check needs no 129-to-1
select of the mask flops and ``hwr_valid_o`` comes from a few flops. A mask
that tn_irq takes in cycle ``t`` stops the handshake from cycle ``t + 1``,
the first cycle in which ``mask_q`` shows it, and the host sees the B
response of that write in cycle ``t + 3``. A side-band change sampled at an
edge stops the handshake in the cycle after that edge, as ``en_q`` and
``fmask_q`` do.

Some cases we thought through:

- A drop and a release of the same vector in one cycle. The release reads
  the table afresh and so covers the dropped message, so the clear of the
  PBA bit wins over the set.
- A drop and a CQE or expiry on the same vector in one cycle. Both set the
  PBA bit if the vector is blocked. If it is deliverable again, the CQE's
  message goes out and the PBA bit releases one more message later, which
  the host sees as an extra interrupt, never a lost one.
- Coalescing counts are cleared when a vector fires, before the message is
  queued, so a drop does not touch them. The PBA bit stands in for every CQE
  the message covered.
- During ``stop_i`` every queued message is dropped at the head, one a
  cycle. A release, or a message whose vector was masked while it waited,
  sets its PBA bit. The PBA bit survives a controller reset, so that
  message is sent after the clear. A CQE or expiry message is simply lost,
  because a reset builds no message for a CQE.
- FLR raises ``clr_i`` with ``flr_clr_i``, which empties the queue and the
  PBA in the same cycle, so nothing is dropped into the PBA then.
- A held head drops in one cycle, so the queue never waits on a masked
  vector, and ``busy_o`` and ``idle_o`` need no new term. A drop whose vector
  is deliverable again shows up as a releasable message.

Register access
^^^^^^^^^^^^^^^

The ``rb`` port carries host accesses at BAR0 offsets 0x2000 to 0x3FFF and
firmware accesses at APB offsets 0x0200 to 0x03FF. A request is held for
one cycle and answered in the next, so the response comes two cycles after
the handshake, and ``rb_ready_o`` is low in between.

=================  ======================  ==================================
Offset             Register                Access
=================  ======================  ==================================
0x2000 + 16v       Message Address low     RW, bits [1:0] read as zero
0x2004 + 16v       Message Address high    RW
0x2008 + 16v       Message Data            RW
0x200C + 16v       Vector Control          RW, Mask [0], other bits zero
0x3000 + 4k        PBA word k              RO, vectors 32k to 32k + 31
0x0200 + 4k        VEC_CD word k           RW, vectors 32k to 32k + 31
=================  ======================  ==================================

Entries past vector 128 and PBA words past 4 read as zero and ignore writes,
with no error, as every BAR0 access gets OKAY. A firmware access to 0x0214
or above gets ``err`` (PSLVERR). Byte strobes are ignored, because both
buses write whole registers.

A table read uses the RAM read port in the hold cycle, and no event is taken
in that cycle. Because the hold is a flop, the CQE ready does not depend on
the register bus decode. A write takes effect in the cycle of the handshake.
Vector Control, PBA and VEC_CD reads return the value at the handshake.

Table writes and messages
"""""""""""""""""""""""""

A message uses the table entry as it was when the message was read out of
the table. A host write to the entry in the same cycle does not reach that
message, because the RAM returns the old word on a read of the address being
written. It reaches every message read later. The Message Address takes two
writes, so a message read between them has a mixed address. A host should
mask the vector while it rewrites the entry, as the PCI Local Bus
specification advises.

Resets
^^^^^^

=============  ===============================================================
Reset          Effect
=============  ===============================================================
rst_ni         Every vector masked, PBA and VEC_CD cleared, counts, tick
               counter, scanner and message queue reset. The table contents
               are undefined.
flr_clr_i      Every vector masked and the PBA cleared. The table keeps its
               contents, which the host must rewrite before unmasking.
clr_i          Counts, tick counter, scanner and the message queue are reset,
               so open timers and queued messages are dropped. Table, masks
               and PBA are kept, so a message held before a controller reset
               is still sent when its vector is unmasked.
stop_i         High from the first cycle of a controller reset or FLR to its
               clear (``reset_active_o`` of tn_ctl). No release, expiry or
               CQE fires, so no message is read out, and the head of the
               queue is dropped instead of offered. Timers stay open until
               the clear drops them, and a CQE event that tn_cq has already
               raised is taken and dropped.
=============  ===============================================================

A message that tn_hif took before ``stop_i`` rose still goes out, and tn_hif
answers it before the reset goes quiet. A message still in our queue is
dropped from the first cycle of the stop, because ``stop_i`` joins the head
check that gates ``hwr_valid_o``. The queue holds up to four messages, and
handing them over during the reset would add up to four MSI-X writes to the
two that tn_hif may already hold. Each queue entry carries a release flag,
so a dropped release can give its PBA bit back. A CQE message is not put
back, because we build no message for a CQE after the reset begins. The
stop also matters when firmware is slow to acknowledge the reset, because a
timer opened just before the reset would otherwise end while the reset
waits and send its message.

``stop_i`` comes from a state decode in tn_ctl, not from CSTS.RDY, so a
reset that begins while the controller is not ready (an FLR of a disabled
controller, or a reset out of FAILED) stops releases as well. A disabled
controller outside a reset still releases held messages when the host
unmasks them. An FLR must raise ``clr_i`` in the same
cycle as ``flr_clr_i``, or the coalescing state survives it. The message
queue is only reset by ``clr_i``, because tn_hif is cleared in that same
cycle and must not be left waiting for the beat of a request it has already
accepted. Register accesses in flight are answered through both clears.

Power
^^^^^

=========  ==================================================================
Output     Meaning
=========  ==================================================================
busy_o     A table read for a message, a queued message or beat, an open
           timer, a held message that can now be released, a register
           response, or a side-band input that differs from its copy.
idle_o     No open timer, no queued or releasable message. Held messages of
           masked vectors do not keep the unit out of idle, because only a
           register write or a side-band change can release them.
=========  ==================================================================

An open timer keeps the unit busy, so the clock runs every cycle for the
tick counter and the scanner until the timer fires.

Checks
^^^^^^

========================  ==================================================
Assertion                 Property
========================  ==================================================
HwrStable                 Request held with its payload until accepted,
                          unless it is withdrawn by a drop
HwrbStable                Beat held until accepted
HandOffUnmasked           A message taken by tn_hif has its vector
                          unmasked, MSI-X enabled and the function
                          unmasked, as ``mask_q``, ``en_q`` and
                          ``fmask_q`` show in that cycle
HeadUnheldUnmasked        A head whose held flag is clear has its vector
                          unmasked
DropOnlyWithheld          A dropped head is never offered to tn_hif
SendOnlyDeliverable       A table read for a message only for an unmasked
                          vector with MSI-X enabled and the function unmasked
ReleaseOnlyPending        A release only for a vector with its PBA bit set
FireNeverPending          A CQE or expiry that fires finds the PBA bit of its
                          vector clear, unless the vector is blocked
OneSource                 At most one event a cycle
NoMessageWhileStopped     Nothing fires and no CQE is counted while
                          ``stop_i`` is high
NoHandOffWhileStopped     No message is offered to tn_hif while ``stop_i``
                          is high
MsgNoOverflow             The message queue never overflows
AdminNeverOpen            Vector 0 never has an open timer
OfferOnlyOpen             A pending expiry always names an open timer
IrqVecInRange             ``irq`` vectors are below 129
========================  ==================================================
