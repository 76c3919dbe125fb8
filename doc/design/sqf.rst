tn_sqf
~~~~~~

tn_sqf turns grants into submission entries. For each grant it takes an
entry of a 16-entry fetch table, reserves SQ entries through tn_qtab and
reads them from the host in one burst of up to 8 entries (512 bytes). The
beats are kept in an SQE buffer until the whole read has arrived. A read
that arrived without error then gives each SQE a tag and passes it to
tn_cmd, and a read with an error passes none. It also keeps the tag free
lists and reports each fetch to tn_qtab once it, and every older fetch of
the same SQ, has fully arrived.

The RTL is ``tn_sqf`` and ``tn_sqf_tags``, one free list of one tag pool.

Fetch flow
^^^^^^^^^^

1. A grant is taken while fetch is enabled, a fetch table entry is free and
   no reserve is waiting to go out. The entry records the SQ and
   ``max_count``, the grant count clipped to the tags left in the SQ's pool.
   Those tags are reserved at once, so every SQE of the burst is sure to
   get a tag when it arrives.
2. The reserve goes to tn_qtab with the entry's index. Reserves go out at
   most every other cycle, which is also the rate tn_qtab takes them.
3. The reply gives the count. The tags reserved beyond it go back to the
   pool, and in the next cycle the entries granted beyond it go back to
   tn_arb on ``refund``, so that the class credits count entries fetched.
   A count of 0, or a reply that finds fetch disabled, frees the entry.
   Otherwise the entry joins its SQ's age order and a read of
   ``2 * count`` beats at the reply's address goes into a 16-deep request
   FIFO. The context of the read is the entry index.
4. Beats come back in order within a read, but reads may interleave. Each
   SQE is two 32-byte beats. Every fetch entry owns eight rows of the SQE
   buffer, which is two 128 x 256-bit RAMs, one for the first halves and one
   for the second. A beat is written at row ``8 * entry + beat / 2`` of one
   of them.
5. When the last beat arrives and neither it nor an earlier beat of the read
   had an error, the entry goes into the ready FIFO, which keeps arrived
   fetches in arrival order. The fetch at its head is read out one SQE at a
   time, both halves at once, starting with its first entry.
6. The SQE read out takes a tag from its pool and goes into a two-deep FIFO
   towards tn_cmd with its SQID and the fetch sequence number, which counts
   SQEs sent since the last clear. In the same cycle the completion info
   (tag, SQID, CQID, CID from dword 0 bits 31:16, sequence number) goes out
   on ``cinfo``, so it is never later than the SQE.
7. After the last beat the fetch waits for every older fetch of its SQ, then
   sends ``fdone`` with its count. The entry is freed once ``fdone`` is
   loaded and its last SQE has been read out, whichever comes later, so a
   new read never overwrites rows that are still waiting.

An SQE read of ``count`` entries at an SQ byte address is a single burst,
because tn_qtab never lets a reserve cross a 4 KiB page.

With no back-pressure, a grant taken in cycle 0 sends its reserve in cycle
1, gets the reply in cycle 4 and shows the read to tn_hif in cycle 5.

At the other end, when the last beat of a read is taken in cycle 0 and the
read-out is not busy with an earlier fetch, the fetch enters the ready FIFO
in cycle 0, its first row is read in cycle 1, takes its tag in cycle 2 and
is shown to tn_cmd in cycle 3. Before the buffer was added, SQEs went out as
they arrived and the last one was shown in cycle 2, so holding a read until
it is whole costs one cycle at its end. The earlier SQEs of the read now
wait for the last beat as well. With tn_cmd taking every SQE, the SQEs of
an 8-entry read are shown in cycles 3, 4, 6, 7, 9, 10, 12 and 13.

Fetch table
^^^^^^^^^^^

=============  ==============================================================
Field          Use
=============  ==============================================================
used           The entry is taken by a grant
listed         The reserve returned a nonzero count
arrived        The last beat of the read has been taken
error          A beat of the read came back with an error
held           The read arrived without error and not all of its SQEs have
               been read out of the buffer
SQID, CQID     From the grant and the reply
count          Tags reserved by the grant until the reply, then the reply
               count
asked          Grant count, for the credit sent back to tn_arb
beat           Beats taken so far, bit 0 tells the half
older          One bit per other entry: an older listed fetch of the same SQ
=============  ==============================================================

When a reply lists entry ``i``, ``older[i]`` is set to every listed entry of
the same SQ. When an entry is freed, its column is cleared in every row. An
entry can send ``fdone`` when it is listed, has arrived and its ``older``
row is empty. The lowest such entry goes first. For example, SQ 3 has fetch
A (entries 0 to 7) and then fetch B (entries 8 to 15). B's data returns
first, but B's ``older`` bit for A keeps it waiting, so tn_qtab moves the
consumed head to 8 and only then to 16.

Tags
^^^^

Tags 0 to 15 belong to the admin SQ and tags 16 to 1,023 to the I/O SQs
(0 to 3 and 4 to 15 with ``TN_SMALL``). Each pool keeps a count of tags that
are neither handed out nor reserved. It falls by ``max_count`` when a grant
is taken and rises when a reply returns fewer, when an SQE is dropped and
when a tag comes back on ``tag_free``. A tag handed to an SQE does not
change it. ``admin_tag_avail_o`` and ``io_tag_avail_o`` are these counts
being nonzero, and ``tags_inflight_o`` counts tags handed out and not
returned.

A free list starts with a counter that hands out every tag of the pool once
after a clear, so a clear takes one cycle. Returned tags go into a RAM FIFO
as deep as the pool, and the two oldest wait in flops. Two SQEs of
interleaved reads can take tags in consecutive cycles, and the second flop
covers the one-cycle RAM read that refills the first. ``tag_free_ready_o``
is always high.

Back-pressure
^^^^^^^^^^^^^

Every beat finds its row waiting, so ``hrdb_ready_o`` is high except during
retention. A row is read out only while the SQE FIFO plus the row being read
leave room, that is while their sum is below 2. This looks at our own
registers only, which keeps the ready of tn_cmd out of the RAM read enable.
With tn_cmd taking an SQE every cycle it reads two rows in three cycles,
which is faster than the beats can fill them (one SQE every two cycles).
The request FIFO and the ready FIFO each have an entry for every fetch table
entry, so a reply and an arrived read always find room.

Errors and stopping
^^^^^^^^^^^^^^^^^^^

A beat whose response is not OK marks its fetch as failed and pulses
``evt_sqe_rd_err_o`` once for the fetch. The remaining beats are still
taken. When the last one arrives the fetch does not enter the ready FIFO,
and all of its reserved tags go back to the pool at once, so none of its
SQEs reaches tn_cmd, wherever the bad beat was. The fetch still sends
``fdone`` with its full count, so its SQ entries are consumed and later
fetches of its SQ are not held up. Other fetches, of the same SQ or not, go
on as usual, because each waits only for its own last beat. For example, SQ
2 has fetch A (entries 0 to 7) and then fetch B (entries 8 to 15), and only
beat 15 of A fails. B's SQEs go to tn_cmd as soon as B has arrived, A's
never do, and tn_qtab still moves the consumed head to 8 and then to 16. The
controller is in fatal status by then.

While ``fetch_en_i`` is low we take no grant. A read already shown to
tn_hif stays up until it is taken, and reads in flight finish as usual.
Reads still in the request FIFO are dropped one a cycle with their fetch
entries and reserved tags, and so are replies that arrive while fetch is
off. Those SQ entries are never fetched and get no ``fdone``, and since they
are the youngest of their SQ, no older fetch waits on them. Fetch is only
turned off for shutdown and reset, and the reset clear resets the queues.

Clear, power and checks
^^^^^^^^^^^^^^^^^^^^^^^

``clr_i`` frees every fetch table entry, restarts both free lists from their
counters and empties the FIFOs, the ready FIFO included. ``idle_o`` is high when no entry is used
and no reserve, SQE, completion info or ``fdone`` is waiting to go out.
``busy_o`` adds anything we must still do on our own: a read to offer or
drop, a fetch in the ready FIFO, a row being read out, an error pulse, a
free list refill and an ``fdone`` ready to go. Waiting for a reply or for
beats is not busy.

Storage that control state reads has a reset, even where a valid or a
select hides it. Synthesis may merge such a select into the logic behind
it, and a netlist started from unknown state would then carry the unknown
value of an unwritten entry into the pool counts. The fields with a reset
are the SQID, count and grant count of each fetch table entry, the entry
index and length in the request FIFO, the whole ready FIFO, the SQID of the
row being read out and the refund to tn_arb, whose class credits add it.
The CQIDs, the SQE buffer, the tag RAMs and the payload registers towards
tn_cmd, tn_cq and tn_qtab have none.

The assertions check the handshakes of ``rsv``, ``hrd``, ``fdone`` and
``sqe``, replies and beats for the right entries, the beat count at the
last beat, a tag for every SQE, room in every FIFO, the pool counts and the
tags in flight within their pools. They also check that only fetches that
arrived without error are held or read out, and that the ready FIFO holds
one entry per held fetch.
