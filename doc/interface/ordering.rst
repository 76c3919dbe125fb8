Ordering
--------

The host sees the controller through two kinds of traffic: its own register
writes on BAR0, and the controller's reads and writes of host memory on the
AXI4 master. The host can rely on the order given here, and on the stated
outcome wherever two requests meet on one queue, one vector or one table
entry. Where the outcome depends on which request is taken first, both
outcomes are allowed and the order is said to be free.

Host writes
~~~~~~~~~~~

Every write to host memory uses AXI ID 0, and the PCIe controller must post
them in AW order. For each command the host can rely on this order:

1. every data write burst of the command,
2. its CQE,
3. the MSI-X message that the CQE triggered, if any.

The CQE is issued only after the last data burst of its command has been
issued, and the message only after the CQE has been issued. A message may
cover several CQEs when coalescing is enabled, and it then follows the last
of them. Writes of different commands are not ordered against each other,
except that the CQEs of one CQ are written in slot order.

Host reads
~~~~~~~~~~

SQE fetches, PRP list reads, SGL segment reads and data reads share the read channel of the
host AXI4 master. R is back-pressured only by reset. ``m_host_rready_o``
rises at the third ``clk_i`` edge after ``rst_ni`` rises, which is the first
edge after the internal reset ends, and is high in every cycle from then on.
It is low after the first two edges. A read is issued on AR only when its
client's buffer in tn_hif has room for all of its beats, so a beat always
finds room, and a client that stops taking beats
delays no other client's beats. For example, while the buffer write channel
stalls and tn_dma stops taking data beats, the beats of an SQE read issued in
that time reach tn_sqf two cycles after R delivers them, as on an idle port.

=======  ==============================
Client   Buffer room, beats of 32 bytes
=======  ==============================
tn_sqf   256
tn_prp   128
tn_dma   1,024
=======  ==============================

Beats of one read reach the client in the order R delivered them. Beats of
different reads of one client reach it in the order they were taken from R.
A host that sends more beats than ``ARLEN + 1`` for a read is outside the
AXI rules and is not handled.

Command arbitration
~~~~~~~~~~~~~~~~~~~

With CC.AMS = 000b the SQs take turns in round robin, the admin SQ among
them. With CC.AMS = 001b the SQE reads follow Command Arbitration in the NVM
Express Base Specification, with the weights and the burst from the
Arbitration feature (ARB). The admin SQ goes first, then the urgent class,
and the high, medium and low classes share the rest by HPW + 1, MPW + 1 and
LPW + 1 entries a round. A class keeps its turn while a fetch of its SQs is
under way. No SQE read of a lower class is issued while a higher SQ holds
entries rung, apart from fetches chosen before its doorbell took effect and
these cases, where the higher SQ cannot be fetched:

- every tag of its pool is in use (tags 0 to 15 serve the admin SQ, the
  others the I/O SQs). A fetch of the admin SQ can set aside every free
  admin tag until the queue table has told it how many entries it reads,
  and the tags it will give back do not count as in use,
- its CQ has no room for more commands or has parked completions, until
  that CQ takes a head doorbell or loses its last parked completion.

For example, with one full SQ in each of the high, medium and low classes,
AB = 0 and HPW, MPW and LPW of 3, 1 and 1, the SQE reads go to the three SQs
in the shares 0.50, 0.25 and 0.25.

Completion queue entries
~~~~~~~~~~~~~~~~~~~~~~~~

A CQE is 16 bytes, written as one beat at the CQE's own address with
strobes on its 16-byte half of the 32-byte lane.

=====  ========  ===========================================================
DW     Bits      Field
=====  ========  ===========================================================
0      31:0      Command specific (DW0 of the completion request)
1      31:0      Reserved, zero
2      15:0      SQ Head Pointer (SQHD)
2      31:16     SQ Identifier
3      15:0      Command Identifier
3      16        Phase Tag
3      31:17     Status
=====  ========  ===========================================================

The controller never writes a CQ slot that the host has not released with a
head doorbell, and the first write to each slot in a pass carries the phase
of that pass (1 on the first pass after creation). SQHD is the SQ's consumed
head at the time the CQE was posted. It never passes an SQ entry whose fetch
has not returned, together with every older entry of that SQ. For one SQ,
SQHD never moves backwards from one CQE to the next in slot order. A CQE's
SQHD is also past the command's own entry, except when the read that fetched
the command, or an older read of the same SQ, had not fully returned when
the command completed. A later CQE of that SQ then covers both entries.

Requests that meet
~~~~~~~~~~~~~~~~~~

=============================  ===============================================
Requests                       Outcome
=============================  ===============================================
SQ tail doorbell and a fetch   The fetch reads only entries below the tail
on that SQ                     the queue table held when it reserved them.
                               A doorbell that lands during a fetch is served
                               by a later fetch. The order is free.
CQ head doorbell and a post    The queue table takes them one at a time, and
on that CQ                     each sees the other in the order taken. A post
                               taken first into a full CQ fails, sets the
                               CQ's waiting bit and parks, and the doorbell
                               then clears the bit and starts a drain. A
                               doorbell taken first frees the slot and the
                               post succeeds. Either way the completion is
                               written once. The order is free.
Two completions for one full   Both are parked in the order tn_cq took
CQ                             their completion requests, and when the host
                               frees slots they are written in that order.
                               A command that ends with the back-end answer
                               of its last chunk (Flush, Write Zeroes, Write,
                               Dataset Management) is taken in the order
                               ``be_rsp`` took those answers, even in
                               consecutive cycles. A Read ends when its data
                               has moved to the host, so against any other
                               command its order is free. A completion
                               parks when its post finds the CQ full at the
                               queue table, so a head doorbell taken between
                               two posts lets the later one be written
                               first, and the order is then free.
A completion for a CQ with     It is parked behind them without a post, even
parked completions             if the CQ has room, so that a CQ is drained in
                               park order.
A parked completion and a      The fresh completion may be written first
fresh one on a CQ whose list   when its post reached the queue table before
is being drained               the list was seen nonempty. The order is free.
MSI-X table write and a        A message carries the address and data its
message on that vector         table entry held when tn_irq read it out for
                               that message. A table write answered on
                               AXI4-Lite before the triggering CQE was issued
                               is always seen. For a write that lands later
                               the order is free.
Vector or function mask and    The mask is checked when the message is read
a message on that vector       out and again when it is handed to the host
                               write queue. A message that fails either
                               check sets the PBA bit, and one message read
                               from the table as it then stands is sent once
                               the vector can signal again. A message that
                               the write queue has already taken still goes
                               out, within the bound given under Masking
                               under traffic.
Firmware queue table write     They take effect in the order the queue table
and traffic on that queue      receives them, as given under Queue tables.
                               Firmware deletes a queue only once the host
                               has stopped using it and OUTSTANDING reads 0.
SQ delete and entries rung     Entries that a fetch reserved before the
but not fetched                delete are fetched and complete, and are
                               counted in OUTSTANDING. The other entries
                               below the tail are never fetched and never
                               complete.
Queue delete and a doorbell    A doorbell taken by the queue table before
to that queue                  the delete moves the tail or head, and is
                               then lost with the queue. One taken after it
                               is invalid with reason 0. A doorbell whose
                               B response is valid by the setup cycle of the
                               delete's APB write is always taken first. One
                               whose AW and W have both been taken only in
                               or after the cycle of the delete's PREADY is
                               always taken after. Otherwise the order is
                               free.
Doorbell and an APB read of    The shadow is read in the queue table
the SQ tail or CQ head         pipeline in order with the doorbell. A read
shadow                         whose setup phase is in or after the cycle
                               in which the B response of a valid doorbell
                               becomes valid returns that doorbell's value,
                               or a later one. An earlier read may return
                               the value before it, so the order is free.
Namespace table write and a    Decode reads the command's whole entry in one
command on that namespace      cycle and checks and splits the command with
                               it. A write answered with PREADY before the
                               command's SQ tail doorbell was written is
                               always seen. For a later write the order is
                               free, and each word is seen whole, old or
                               new. Firmware should deactivate a namespace
                               while it rewrites the size or block size.
COAL, COAL_TICK or VEC_CD      A write applies to timers already open. An
write and an open coalescing   open timer ends when it has run for the
timer                          current COAL.TIME ticks, counted from its
                               first CQE with past ticks at the length they
                               had, or at the next CQE on the vector that
                               fires. That CQE fires when its VEC_CD bit is
                               set, COAL.TIME is 0 or the count exceeds the
                               current THR, and the message covers every
                               CQE the timer held. When COAL.TIME is written
                               0, every open timer sends its message within
                               132 cycles of the write's PREADY, plus the
                               additions listed for a coalesced message
                               (Firmware registers, Per-vector interrupt
                               settings) from the PREADY on, so 259 cycles
                               with all 128 I/O timers open and nothing else
                               in the way. No message is lost.
PBA read and a pending bit     The read returns each bit as it stood in one
being set or cleared           cycle between its AR handshake and its
                               RVALID, so the order is free. A bit is
                               cleared before the AW of the message that
                               releases it.
=============================  ===============================================

Internal rules behind these outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units keep the outcomes above by the following rules, and a test of any
one unit may rely on them at its ports.

- tn_qtab runs one read-modify-write pipeline per table. An operation sees
  the result of every earlier operation on the same queue, including the
  two just ahead of it in the pipeline.
- A CQ post's full check, tail advance and waiting bit are one operation.
  A head doorbell that finds the waiting bit set clears it and sends one
  drain event.
- tn_sqf presents the fetch-done of a fetch two cycles after its last
  beat, once every older fetch of that SQ has returned, and keeps its
  fetch-done valid without a gap while more fetches are ready. tn_qtab
  takes a waiting fetch-done ahead of a waiting SQ head read. tn_cq reads
  the SQ head at least two cycles after it takes the completion request,
  so a command that completes after its fetch and every older fetch of its
  SQ have arrived reads the head after that fetch-done. This rests on
  pipeline depth, not on an interlock. The top-level testbench checks it at
  every SQ head read: the fetch-done of the command's fetch has been taken
  by tn_qtab, unless that fetch or an older fetch of the SQ had not fully
  arrived when tn_cq took the completion request.
- The drain event and the post answers may reach tn_cq in any order. A
  drain attempt that finds the CQ full stops the drain of its CQ only if no
  drain event has arrived since that attempt was picked.
- tn_cq issues the SQ head read of a post together with the post and keeps
  both in one order, so SQHD values follow slot order.
- The SQ's outstanding count is decremented once per completion, after its
  CQE write request has been accepted, and never for a post that failed.
- The tag goes back to tn_sqf and the vector to tn_irq only after the CQE
  write request has been accepted.

Controller reset
~~~~~~~~~~~~~~~~

From the cycle ``cpl_en`` falls no CQE or MSI-X request is raised. A CQE
request already presented to the host interface completes. tn_irq withdraws
an MSI-X request that the host interface has not yet taken, and hands none
over until the clear, also in a reset that begins while CSTS.RDY is 0.
Completion requests are still accepted and dropped, so the units in front
drain, and parked completions stay parked. The controller clear that ends the reset drops them
and returns every tag to its free list.
