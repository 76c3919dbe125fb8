tn_qtab
~~~~~~~

tn_qtab holds the state of every queue. The SQ table and the CQ table each
sit in a 129-word ``tn_ram_1r1w``, and the bits that other units or a
one-cycle clear need sit in flops beside them. Every change to a queue is one
operation of the SQ pipeline or the CQ pipeline. Each pipeline starts one
operation a cycle, and the two run side by side.

The RTL is split into ``tn_qtab`` (sources, results, drain events and the
pending and waiting vectors), ``tn_qtab_sq`` and ``tn_qtab_cq`` (one
pipeline each) and ``tn_qtab_pkg`` (table words, operations and results).

State
^^^^^

Queue bases are 4 KiB aligned, so the tables keep base bits [63:12] only.
Sizes are stored as entries minus one, as the host writes them.

============  ===========================================================
Table word    Fields
============  ===========================================================
SQ (137 b)    base, size, CQID, class, tail, issue head, consumed head,
              outstanding count (11 bits)
CQ (110 b)    base, size, vector, IEN, tail, phase, head
============  ===========================================================

=====================  ======================================================
Flops per queue        Use
=====================  ======================================================
SQ exists, CQ exists   Cleared by a controller clear and by a delete
SQ nonempty            Tail differs from the issue head
SQ granted             Set on the grant handshake, cleared by the reserve reply
SQ blocked             The last reserve found its CQ full, parked or out of room
SQ class, SQ CQID      Copies of the table fields for tn_arb, the reserve and
                       the release of blocked SQs. The CQID copy is set when
                       the SQ is created or loaded and cleared with exists
CQ waiting             A post failed, and no head doorbell has come since
CQ free                Entries the host has released and we have not posted
CQ in flight           Commands reserved for the CQ and not yet posted
=====================  ======================================================

tn_arb gets two vectors, the SQs it can grant and the SQs that wait for the
reserve reply of a grant they already have:

``pending = exists & nonempty & ~granted & ~blocked & fetch_en & tags``

``waiting = exists & nonempty & granted & ~blocked & fetch_en & wait_tags``

where ``tags`` is ``admin_tag_avail_i`` for SQ 0 and ``io_tag_avail_i`` for
the others, and ``wait_tags`` is 1 for SQ 0 and ``io_tag_avail_i`` for the
others. Both come straight from the flops through one AND per bit, and no SQ
is in both. tn_arb keeps a class's turn for its waiting SQs in weighted
round robin, and fetch stop ends that wait. An empty I/O pool ends it for
the I/O SQs too, because none of them could take a grant anyway.

The admin SQ is different. Its pool serves no other SQ, so when the pool is
empty while the admin grant waits, that grant holds the last free admin
tags, and its reply can give some of them back. We therefore keep the admin
SQ waiting until the reply. If we let it go, tn_arb would move the class on
and grant an I/O SQ ahead of the admin entries that the reply leaves behind.
For example, a grant of 8 with 8 admin tags free reserves all of them, the
reply gives 3 because the SQ wraps after 3 entries, and the 5 tags it
returns let the admin SQ go again at once.

A delete leaves the granted bit set, because the reserve already sent for
the grant still reaches stage 3 and clears it, and an SQ created again
before that waits for the old reply.

Pipeline
^^^^^^^^

Both pipelines have the same four stages.

=======  ==================================================================
Stage    Work
=======  ==================================================================
0        Pick one source, read the table word
1        Take the newest copy of the entry, prepare the reserve limits
2        Take the newest copy again, run the operation
3        Write the table, update the flops, present the result
=======  ==================================================================

The RAM returns the old word when it is read and written in the same cycle,
so an operation can miss the writes of the three operations ahead of it. In
stage 1 we take the entry from the stage 3 register if it holds the same
queue, else from a register that keeps the last word written, else from the
RAM. In stage 2 we check the stage 3 register once more, which covers the
operation that was one stage ahead. Every path into the merge starts at a
flop, so the operation itself has most of stage 2.

For example, tn_cq posts to CQ 5 in cycles 10 and 11. The first post reads
tail 3 and writes tail 4 in cycle 13. The second reads the RAM in cycle 11
and gets tail 3, but in cycle 13 its stage 2 finds the first post in stage 3
and uses tail 4. Both posts get their own entry.

Sources are taken in a fixed order, highest first:

- SQ pipeline: admin load, doorbell, reserve, fetch-done, SQ head access,
  queue creation, firmware access.
- CQ pipeline: admin load, doorbell, post, queue creation, firmware access.

Doorbells go ahead of posts so that a stream of posts can never hold back the
head update that frees a full CQ. A reserve is held at stage 0 while stage 1
holds another reserve or any operation on the same SQ. The reserve limits
are prepared in stage 1, and this keeps them exact, so reserves start at
most every other cycle. Queue creation and firmware accesses are kept in a
register from their handshake to their result, and one of each is taken at a
time.

Results leave stage 3 three cycles after the handshake. A doorbell accepted
in cycle 0 changes the pending vector in cycle 4, and a CQ head doorbell
returns the SQs it releases in cycle 5.

Operations
^^^^^^^^^^

========================  ==================================================
Operation                 Effect
========================  ==================================================
SQ tail doorbell          Checks and sets the tail.
CQ head doorbell          Checks and sets the head, adds the released
                          entries to CQ free, and clears the waiting bit with
                          a drain event if it was set.
Reserve                   Returns count, issue head, entry address and CQID,
                          advances the issue head, adds count to the
                          outstanding count and to CQ in flight, and clears
                          the granted bit.
Fetch-done                Advances the consumed head by count, with wrap.
SQ head read (dec = 0)    Returns the consumed head on ``sqh_rsp``.
SQ head dec (dec = 1)     Takes one from the outstanding count. No response.
Post                      See below.
Create SQ, create CQ      See below.
Admin load                Writes SQ 0 and CQ 0 from ASQ, ACQ and AQA.
Firmware read, write      See below.
========================  ==================================================

A doorbell while ``rdy_i`` is 0 is accepted and ignored. Otherwise a
doorbell that fails a check is dropped and ``dberr_valid_o`` pulses once
with the reason.

======  ================  ===================================================
Reason  Name              Condition
======  ================  ===================================================
0       DBERR_NO_QUEUE    The queue does not exist or its QID is past the
                          last queue
1       DBERR_RANGE       The value is above the stored size
2       DBERR_CQ_HEAD     The new CQ head is not between the old head and the
                          tail, going forward with wrap
======  ================  ===================================================

**Reserve.** The count is the smallest of:

- ``max_count`` from tn_sqf,
- the entries from the issue head to the tail,
- the entries from the issue head to the end of the queue,
- the entries left in the 4 KiB page, 64 minus issue head [5:0],
- the CQ room (below).

A queue that does not exist gives 0, and a count of 0 changes nothing but
the granted bit. For example, an SQ of 256 entries with the issue head at 60
and the tail at 100 gives 4 for a grant of 8, because entry 64 starts a new
page. The next reserve then starts at entry 64 at base + 0x1000.

**CQ room.** One full CQ must not hold every I/O tag, so a CQ may have at
most its free entries plus 7 commands in flight. The room is
``free + 7 - in_flight`` clipped to 0 to 8, and it is 0 while the CQ's
waiting bit or its ``cq_parked_i`` bit is set. A post takes one from both
free and in flight, so only a reserve (in flight grows) and a head doorbell
(free grows) move the room. For example, a new CQ of 8 entries has 7 free,
so its SQs can reserve 8 and then 6, and a third reserve gets 0 until the
host releases entries. The reserve adds to in flight at the end of stage 2,
and the next reserve reads it in its stage 1 one cycle later at the earliest.

**Blocked SQs.** A reserve that gets 0 because of the CQ room sets the SQ's
blocked bit, which takes the SQ out of the pending vector. A CQ releases its
SQs when a head doorbell on it is accepted, when it is created and when its
``cq_parked_i`` bit falls. Only the SQs bound to that CQ clear their blocked
bit and try again, so SQs waiting on another full CQ spend no reserves.

Every SQ compares its CQID copy with the CQ number of the event, 129
compares of 8 bits. To keep them off the path that produces the event, we
register the CQ number first and compare in the next cycle. Two events can
come in one cycle, one from the CQ pipeline and one parked bit, and both are
registered. tn_cq empties at most one park list a cycle, so the falling
parked bit is encoded as a CQ number. If more than one bit falls anyway,
every blocked SQ is released, which costs only a retry.

A reserve reads the CQ state in stage 1 and sets the blocked bit in stage 3.
A release of its CQ that is registered while the reserve is in stage 2 or 3
came from an event the stage 1 read did not see, so it stops the reserve from
setting the bit and no SQ can miss its release. For example, a head doorbell
on CQ 2 is in stage 3 in cycle 10, the compare runs in cycle 11 and SQs 3 and
4 on CQ 2 are back in the pending vector in cycle 12. SQs 1 and 2 on CQ 1 stay
blocked until CQ 1 is freed.

**Post.** The full check and the tail advance are one operation. If the
tail plus one (with wrap) equals the head, the post fails and sets the
waiting bit. Otherwise it returns ``base + tail * 16`` with the current phase,
the vector and IEN, and advances the tail, flipping the phase on wrap. A post
to a CQ that does not exist fails and changes nothing. The ``drain`` flag of
the request is not looked at.

**Drain events.** A head doorbell that clears a waiting bit sets a drain
pending bit for that CQ. The lowest-numbered pending CQ is offered on the
``drain`` channel, held until taken. Two drain events for one CQ that meet
before the first is taken are sent once.

**Admin load.** A rising edge on ``adm_load_i`` loads SQ 0 (base ASQ, size
ASQS, CQID 0, urgent class) and CQ 0 (base ACQ, size ACQS, vector 0, IEN 1,
phase 1) in one cycle of both pipelines, and ``adm_load_done_o`` pulses four
cycles after the edge.

Queue creation
^^^^^^^^^^^^^^

tn_cmd has already checked the fields. We check the tables.

=================================  ============================================
Request                            Status (SCT 1, DNR set unless success)
=================================  ============================================
Either, QID 0, past the last       Invalid Queue Identifier
queue, or the queue exists
Create SQ whose CQ is 0, past the  Completion Queue Invalid
last queue, or does not exist
Otherwise                          Success. Pointers and counts start at zero,
                                   the CQ phase at 1 and CQ free at its size.
=================================  ============================================

Firmware access
^^^^^^^^^^^^^^^

The register bus reaches the tables at 0x4000 to 0x7FFF with the layout of
the APB queue table section. An access runs through the pipeline of its
table like any other operation, so it sees every operation before it.
Writes to BASE, SIZE and CFG of a queue that does not exist are taken. A CFG
write with exists set then creates the queue the same way as queue creation,
without the checks. On a queue that exists the only write taken is CFG with
exists clear, which deletes it. Other writes to BASE, SIZE or CFG answer
with ``err``, and writes to the read-only fields are ignored. A queue number
past the last queue answers with ``err`` and reads zero. If a controller
clear flushes an access from the pipeline, it is answered with zero in the
next cycle so the register bus never hangs.

Clear, power and checks
^^^^^^^^^^^^^^^^^^^^^^^

``clr_i`` empties both pipelines and clears every flop listed above, the
drain bits and the held requests. The tables keep their contents, which no
one reads before the queues are created again. ``busy_o`` is high while a
pipeline stage is full, a load, creation or firmware access is open, a drain
event is pending, a CQ release is registered, or ``cq_parked_i`` differs from
our copy of it.

The assertions check one reserve in stage 1, a reserve in stage 3 that still
names its SQ's CQ, reserve counts within the grant and the CQ room, no grant
of an SQ that is already granted, outstanding and in-flight counts that never
wrap, CQ free within the CQ size, drain handshake stability, a pending
vector only for existing SQs and no SQ both pending and waiting.

Limits
^^^^^^

- The fixed source order can delay queue creation and firmware accesses
  while posts or SQ head accesses arrive every cycle. The completion rate
  bounds that in practice.
- When an SQE read fails, its entries are never posted, so their CQ keeps
  them in flight until the next controller clear. The controller is in fatal
  status by then.
