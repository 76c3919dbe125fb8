Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the plan added the
cases numbered SR-1 to SR-6. Each row gives the failing case, its severity,
the fix that went into the design and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The arbiter grants one SQ again before its reserve lands. Two fetches
       take entries 0 to 7 and 8 to 15, and the later one returns first, so
       the consumed head passed entries still in flight. A zero-count
       reserve left a flag set.
     - corruption, hang
     - Granted bit set in the grant cycle and cleared by the reserve reply.
       A zero-count reserve issues nothing. The consumed head passes a fetch
       only when every older fetch of the SQ has arrived.
     - TBD
   * - DR-02
     - One fetch in flight per SQ, so a second doorbell on a busy SQ waited
       a whole host round trip.
     - latency
     - Several fetches per SQ in flight, in age order in the fetch table.
     - TBD
   * - DR-03
     - SQ of 256 entries, issue head 60, 8 entries granted. The 512-byte SQE
       read crosses 4 KiB.
     - hang (fatal status)
     - The reserve count is also limited by the entries left in the page.
     - TBD
   * - DR-04
     - CQ 1 shared by SQs 1 to 8 fills while the host pauses, and its
       commands park until they hold every I/O tag.
     - hang of other queues
     - An SQ whose CQ is waiting or has parked entries leaves the pending
       vector until the CQ drains.
     - TBD
   * - DR-05
     - A 128 KiB write holds all 64 read IDs, so a doorbell on another SQ
       waits for an ID.
     - latency
     - Four IDs kept for SQE and PRP list reads. tn_dma places a second
       read behind one of its own busy IDs.
     - TBD
   * - DR-06
     - CQEs waited for their data writes' responses, which breaks the
       16-cycle completion budget.
     - latency
     - Data, CQE and MSI-X writes share one AWID and are issued in order.
     - TBD
   * - DR-07
     - A flat 129-bit weighted round-robin pick needs about 2.85 ns.
     - timing
     - Two-level pick with the class choice registered.
     - TBD
   * - DR-08
     - Parking needs two writes on one write port, and a one-entry list
       drain can read a link being written in the same cycle.
     - throughput, lost completion
     - Next pointers in their own RAM with a write-to-read bypass.
     - TBD
   * - DR-09
     - MSI-X mask bits in the table RAM survive FLR unmasked.
     - corruption
     - Mask bits in flops, set by rst_ni and FLR.
     - TBD
   * - DR-10
     - A walker context passes to the next command while a list read is
       still out, and the late data overwrites its entries.
     - corruption
     - Nothing is released while a transaction issued for it is
       outstanding.
     - TBD
   * - DR-11
     - Abort armed just after its target completed aborts the next command
       that reuses the CID.
     - wrong status, Abort hang
     - Fetch sequence numbers. Only commands fetched before arming match.
     - TBD
   * - DR-12
     - Shutdown with a full, unreaped CQ never completes.
     - hang
     - Shutdown completes once everything in flight is parked.
     - TBD
   * - DR-13
     - A firmware completion reaches the host before its data.
     - corruption
     - Firmware transfers counted per tag, completion held until zero.
     - TBD
   * - DR-14
     - The back-end response had no slot, so the data move needed a search.
     - hang
     - The back end echoes the slot.
     - TBD
