tn_cq
~~~~~

tn_cq turns a completion request from tn_cmd into a CQE in host memory. It
looks up the command's SQID, CQID and CID by tag, posts to the CQ through the
tn_qtab CQ pipeline while reading the SQ head for SQHD, builds the CQE and
hands a one-beat write to tn_hif. Once that write request is accepted we
return the tag to tn_sqf, decrement the SQ's outstanding count and pass the
vector to tn_irq. A completion whose CQ is full is parked in a per-CQ list
and written when the host frees space, so one full CQ never holds up the
others.

Pipeline
^^^^^^^^

Every attempt to post goes through the same stages, whether it is a fresh
completion or the head of a park list.

=========  ================================================================
Stage      Work
=========  ================================================================
S0         Select a fresh completion or the drain pick. When both wait they
           take turns. The completion info RAM is read by tag, and for a
           drain the park record RAM too.
S1         Completion info and park record arrive. A fresh completion whose
           CQ has parked entries becomes a park-only attempt.
S2         Raise the post (``cqp``) and the SQ head read (``sqh``, dec = 0)
           in the same cycle. Retire into the attempt FIFO once both are
           taken. A park-only attempt retires at once.
Resolve    The oldest attempt takes its two answers, from the answer FIFOs
           or straight from the ports when nothing older waits.
Output     One CQE write request and its beat. When the request is
           accepted the release entry (tag, SQID, vector, IEN) is queued.
Release    Tag free, outstanding decrement (``sqh`` dec = 1) and the
           interrupt, each exactly once, then the entry is dropped.
=========  ================================================================

The resolve stage does one of four things with the oldest attempt:

==========================  =================================================
Attempt and answer          Action
==========================  =================================================
fresh, post ok              Load the output stage.
fresh, post full            Append to the CQ's park list.
park-only                   Append to the CQ's park list.
drain, post ok              Load the output stage and unlink the list head.
drain, post full            Leave the entry at the head and stop the drain
                            of that CQ, unless a drain event came in while
                            the attempt was in flight.
==========================  =================================================

The attempt FIFO and the two answer FIFOs are 8 deep. S2 raises a post only
while the attempt FIFO has room, so at most 8 posts wait for answers and the
answer FIFOs can never overflow (the answer channels have no ready).

From a completion handshake to the CQE write request takes 3 cycles plus the
post latency of tn_qtab. With a 3-cycle post that is 6 cycles, measured in
the unit's own scratch testbench.

The CQE is built from the attempt and the answers: DW0 from the request,
DW2 as SQHD and SQID, DW3 as CID, the phase from the post answer and the
status. It is placed on the 16-byte half of the 32-byte beat that its address
selects, with strobes on that half only. For example an entry address ending
in 0x30 puts the CQE in bytes 16 to 31 of the beat.

The SQ head channel carries both head reads and decrements. A source that
has been presented keeps the channel until it is taken, and otherwise the two
sources alternate. The read goes out with its post, so SQHD values follow
post order, which is slot order in the CQ.

Park lists
^^^^^^^^^^

========================  ===================================================
State                     Where
========================  ===================================================
Park record (status,      1,024 x 47 bits, ``tn_ram_1r1w``, at the tag
DW0)
Next pointer              1,024 x 10 bits, ``tn_ram_1r1w``, at the tag
Head, tail                Per CQ, flops, qualified by nonempty
Nonempty                  Per CQ, flops, also ``cq_parked_o``
Drain ready               Per CQ, set by a drain event
Drain busy                Per CQ, a drain attempt of that CQ is in flight
Drain seen                Per CQ, a drain event came in since the pick
Parked count              ``parked_count_o``
========================  ===================================================

An append writes the record at the new tag and, for a nonempty list, the
new tag into the next pointer of the old tail, in one cycle. The tail moves
to the new tag, and the head too when the list was empty.

A drain event marks the CQ drain-ready. The picker looks at every CQ that
is nonempty, ready and not busy, picks one by a two-level round robin
(groups of 16, then among the groups) and registers the CQ's head tag. The
CQ is busy until its drain attempt resolves, so there is one drain in flight
per CQ and a CQ drains in park order. Different CQs drain in an interleaved
way, one pick a cycle. With one CQ alone a drain goes out every few cycles,
which is far faster than a host reaps.

The head stays linked while its drain is in flight. Only a successful post
unlinks it: the next pointer is read then, and the head moves one cycle
later, when the CQ also stops being busy. If the head was the last entry the
list is simply marked empty.

We keep the waiting bit in tn_qtab and drain-ready here in step as follows.
A post that fails sets the waiting bit. A head doorbell that finds it set
clears it and sends one drain event. A drain attempt that finds the CQ full
again clears drain-ready, so nothing is tried until the next drain event.
The drain event can reach us before the answer of a drain attempt that
tn_qtab handled ahead of the doorbell. To avoid losing it, we clear
drain-ready only when no drain event arrived since the attempt was picked
(the drain seen bit). A wasted retry is possible, a lost drain is not.

Decisions from the models
^^^^^^^^^^^^^^^^^^^^^^^^^

The queue protocol and this pipeline were model-checked before the RTL was
written (see Protocol models). They led to these choices.

- Both appends and unlinks happen in the resolve stage, one per cycle. A
  list therefore never sees an append and an unlink in the same cycle, and
  the next-pointer RAM needs no write-to-read bypass. The one-entry race of
  the architecture (a drain of the only entry while a new entry links to it)
  becomes an unlink in one cycle followed by an append to an empty list in
  the next. An assertion checks that a next-pointer read never meets a write
  to the same word.
- The drain seen bit, described above. Without it the message model finds a
  state where a CQ has parked entries, free slots and no drain to come.
- The head of a list is drained in place rather than taken off and put back,
  so a failed drain keeps park order and the tag has one owner.
- A fresh completion parks without posting when its CQ has parked entries.
  This keeps park order and is not needed for correctness.

Completions disabled and clear
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

While ``cpl_en_i`` is low, completion requests are accepted and dropped, no
new drain is picked, attempts not yet posted are dropped, attempts already
posted are dropped when their answers come back, and messages not yet raised
are dropped. A CQE request or message already raised is held until taken.
Tags and outstanding decrements of CQEs already issued are still returned.
``idle_o`` then rises once nothing is in flight, parked entries aside. A
``clr_i`` empties every list and FIFO in one cycle. ``cpl_en_i`` must not
rise again before that clear, because the drain busy bits are all cleared
while it is low.

Power
^^^^^

``busy_o`` is high while any stage, FIFO entry, pick or head update is held,
or a CQ is ready to drain. An attempt waiting for its answers is not busy,
because the answer's valid wakes the clock. ``idle_o`` is high when no
attempt is anywhere in the unit and no post or head read waits for an
answer. Parked completions do not count.
