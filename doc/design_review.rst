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
     - ``sq_multi_doorbell`` (SQHD scoreboard with fetches returning out of order), ``review_rr_fairness``, unit ``qtab/granted_bit``
   * - DR-02
     - One fetch in flight per SQ, so a second doorbell on a busy SQ waited
       a whole host round trip.
     - latency
     - Several fetches per SQ in flight, in age order in the fetch table.
     - ``db_latency_busy``
   * - DR-03
     - SQ of 256 entries, issue head 60, 8 entries granted. The 512-byte SQE
       read crosses 4 KiB.
     - hang (fatal status)
     - The reserve count is also limited by the entries left in the page.
     - ``sq_fetch_4k`` (host model checks every AR against 4 KiB), unit ``qtab/reserve_limits``
   * - DR-04
     - CQ 1 shared by SQs 1 to 8 fills while the host pauses, and its
       commands park until they hold every I/O tag.
     - hang of other queues
     - An SQ whose CQ is waiting or has parked entries leaves the pending
       vector until the CQ drains.
     - ``cq_shared_full``, ``review_cq_block_other``, unit ``qtab/cq_blocked``
   * - DR-05
     - A 128 KiB write holds all 64 read IDs, so a doorbell on another SQ
       waits for an ID.
     - latency
     - Four IDs kept for SQE and PRP list reads. tn_dma places a second
       read behind one of its own busy IDs.
     - ``db_latency_under_write`` (13 cycles behind 60 data reads)
   * - DR-06
     - CQEs waited for their data writes' responses, which breaks the
       16-cycle completion budget.
     - latency
     - Data, CQE and MSI-X writes share one AWID and are issued in order.
     - ``cpl_latency`` and the data-before-CQE scoreboard in every test. Proved at unit level: ``hif_wr_order`` (bounded, depth 10).
   * - DR-07
     - A flat 129-bit weighted round-robin pick needs about 2.85 ns.
     - timing
     - Two-level pick with the class choice registered.
     - ``review_rr_fairness`` checks the pick. ``make synth`` times the arbiter, which is not on the failing path list.
   * - DR-08
     - Parking needs two writes on one write port, and a one-entry list
       drain can read a link being written in the same cycle.
     - throughput, lost completion
     - Next pointers in their own RAM with a write-to-read bypass.
     - ``cq_full_park``, unit ``cq/park_drain`` and ``cq/drain_race``, Murphi model ``cq_pipeline``. tn_cq appends and unlinks in one stage, so no read meets a write of the same link word and the bypass is not needed. An assertion checks this.
   * - DR-09
     - MSI-X mask bits in the table RAM survive FLR unmasked.
     - corruption
     - Mask bits in flops, set by rst_ni and FLR.
     - ``flr_mid_traffic`` (vector control reads masked after FLR)
   * - DR-10
     - A walker context passes to the next command while a list read is
       still out, and the late data overwrites its entries.
     - corruption
     - Nothing is released while a transaction issued for it is
       outstanding.
     - ``host_err_poison``, ``host_err_ur``, ``host_err_ca`` (2 MiB writes), unit ``prp/read_errors`` and ``prp/skip``
   * - DR-11
     - Abort armed just after its target completed aborts the next command
       that reuses the CID.
     - wrong status, Abort hang
     - Fetch sequence numbers. Only commands fetched before arming match.
     - ``review_abort_completed``, ``abort_hit``, ``abort_miss``
   * - DR-12
     - Shutdown with a full, unreaped CQ never completes.
     - hang
     - Shutdown completes once everything in flight is parked.
     - ``shutdown_parked``
   * - DR-13
     - A firmware completion reaches the host before its data.
     - corruption
     - Firmware transfers counted per tag, completion held until zero.
     - ``admin_bringup``, ``fw_xfer_multi``
   * - DR-14
     - The back-end response had no slot, so the data move needed a search.
     - hang
     - The back end echoes the slot.
     - Every data test (the back-end model echoes the slot and checks it)
   * - SR-1
     - A host keeps an Asynchronous Event Request outstanding. Its tag is
       held in the mailbox, so the instance never counts as idle, every
       Q-channel request is denied and shutdown never completes.
     - hang, power
     - Firmware marks the tag held (MB_HOLD). Held tags are left out of the
       idle and shutdown conditions.
     - ``review_aer_idle``
   * - SR-2
     - Eight deep SQs share a 64-entry CQ that the host stops reaping.
       cq_blocked is set only after a post fails, so about 1,008 commands
       for that CQ are already in flight and park with every I/O tag. An SQ
       on another CQ is never granted.
     - hang of other queues
     - At reserve a CQ's commands in flight may exceed its free entries by
       at most 7.
     - ``review_cq_block_other``, unit ``qtab/reserve_limits``
   * - SR-3
     - A parked completion decremented its SQ's outstanding count once when
       it failed to post and again when it drained, so firmware could delete
       an SQ with a command still at the back end.
     - corruption
     - The SQHD read beside a post is read only. The decrement is a
       separate operation sent after the post succeeds.
     - ``review_parked_outstanding``, unit ``cq/parked_tags``,
       Murphi model ``queue_protocol``
   * - SR-4
     - An instance in Q_STOPPED with its clock off never sees an FLR request
       or an MSI-X function unmask, which change only side-band inputs.
     - hang, lost interrupt
     - ``qactive_o`` also follows ``flr_req_i`` and any change of the MSI-X
       side-band inputs, and quiescence is refused while they are active.
     - ``review_flr_wake``, ``msix_sideband_pending``
   * - SR-5
     - Abort armed just as its target completes counts itself and other held
       admin commands among the earlier commands, so the count never reaches
       zero and the Abort hangs.
     - hang
     - Only I/O commands that have not yet sent their completion request
       are counted.
     - ``review_abort_completed``
   * - SR-6
     - With two-level round robin, a queue alone in a sparse group of 16
       gets a far larger share than queues in a full group.
     - unfairness
     - One last-granted pointer per class across all queues. The groups
       only find the next pending queue after it.
     - ``review_rr_fairness`` (64 queues get 29 to 31 fetches each),
       ``wrr_weights``

Findings of the protocol models
-------------------------------

The Murphi models (``make model``) found two rules that went into the
specification. A drain attempt that finds its CQ full stops the drain only
if no drain event arrived since the attempt was picked, or a wake-up is
lost. The fetch-done of a fetch must reach the queue table ahead of the SQ
head reads of its commands, or a CQE's SQHD can miss its own entry. The
second rule rests on pipeline depth, as described in the interface
specification's ordering section.
