tn_sqf
~~~~~~

tn_sqf turns grants into submission entries. For each grant it takes an
entry of a 16-entry fetch table, reserves SQ entries through tn_qtab, reads
them from the host in one burst of up to 8 entries (512 bytes), gives each
arriving SQE a tag and passes it to tn_cmd. It also keeps the tag free lists
and reports each fetch to tn_qtab once it, and every older fetch of the same
SQ, has fully arrived.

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
   SQE is two 32-byte beats. The first half is written into a 16 x 256-bit
   RAM at the entry's index, and the second half reads it back, so the SQE
   is whole one cycle after its second beat.
5. The SQE takes a tag from its pool and goes into a two-deep FIFO towards
   tn_cmd with its SQID and the fetch sequence number, which counts SQEs
   sent since the last clear. In the same cycle the completion info (tag,
   SQID, CQID, CID from dword 0 bits 31:16, sequence number) goes out on
   ``cinfo``, so it is never later than the SQE.
6. After the last beat the fetch waits for every older fetch of its SQ, then
   sends ``fdone`` with its count and frees its entry.

An SQE read of ``count`` entries at an SQ byte address is a single burst,
because tn_qtab never lets a reserve cross a 4 KiB page.

With no back-pressure, a grant taken in cycle 0 sends its reserve in cycle
1, gets the reply in cycle 4 and shows the read to tn_hif in cycle 5.

Fetch table
^^^^^^^^^^^

=============  ==============================================================
Field          Use
=============  ==============================================================
used           The entry is taken by a grant
listed         The reserve returned a nonzero count
arrived        The last beat of the read has been taken
error          A beat of the read came back with an error
SQID, CQID     From the grant and the reply
count, max     Reply count and reserved tags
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

A beat is taken only while the SQE FIFO plus the SQE being assembled leave
room, that is while their sum is below 2. With tn_cmd taking an SQE every
cycle this accepts a beat every cycle. The request FIFO has an entry for
every fetch table entry, so a reply always finds room.

Errors and stopping
^^^^^^^^^^^^^^^^^^^

A beat whose response is not OK marks its fetch as failed and pulses
``evt_sqe_rd_err_o`` once for the fetch. From then on every SQE of the fetch
whose second beat has not yet arrived, including the one with the bad beat,
is dropped, and its reserved tag goes back to the pool. SQEs completed
before the error go on normally. The fetch still sends ``fdone`` with its
full count so that later fetches of its SQ are not held up. The controller
is in fatal status by then.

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
counters and empties the FIFOs. ``idle_o`` is high when no entry is used
and no reserve, SQE, completion info or ``fdone`` is waiting to go out.
``busy_o`` adds anything we must still do on our own: a read to offer or
drop, an SQE being assembled, an error pulse, a free list refill and an
``fdone`` ready to go. Waiting for a reply or for beats is not busy.

The assertions check the handshakes of ``rsv``, ``hrd``, ``fdone`` and
``sqe``, replies and beats for the right entries, the beat count at the
last beat, a tag for every SQE, room in both FIFOs, the pool counts and the
tags in flight within their pools.
