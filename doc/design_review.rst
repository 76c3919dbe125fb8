Design review
=============

The architecture was reviewed before design work from the requirements and
the plan alone. Concrete cases were worked through it, and only faults that
could be shown were reported. A second review of the plan added the cases
numbered SR-1 to SR-6. Each row gives the failing case, its severity,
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
     - ``cpl_latency`` and the data-before-CQE scoreboard in every test. Proved at unit level: ``hif_wr_order`` (k-induction, every depth).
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

Code review of the first complete RTL
-------------------------------------

A read of the first complete RTL found the cases below. Each fix came with
a test that fails on the RTL before it and passes after it, unless the row
says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The buffer write channel stalls during a stream of writes, so tn_dma
       cannot take its R beats. One routing register in tn_hif served all
       three read clients, so SQE and PRP list beats waited behind the data
       beats and a doorbell on another queue got no SQE until the stall
       ended. A stalled SQE hand-off held data beats the same way.
     - cross-queue stall
     - One beat buffer per read client (256, 128 and 1,024 beats) with
       credits taken at AR grant. RREADY stays high after reset.
     - ``review_read_isolation``, ``sqe_under_write_hold``, unit
       ``hif/dma_stall``, ``hif/sqf_stall``, ``hif/prp_stall``,
       ``hif/random``
   * - CR-2
     - 100 SQs are blocked on a full CQ while a second CQ fills and drains
       again and again. Every drain released all 100, each spent a
       zero-count reserve, and a doorbell on the second CQ's SQ waited 125
       to 144 cycles for its SQE read.
     - latency
     - A flop copy of each SQ's CQ binding. The unblocking CQ number is
       registered and compared in the next cycle, and only that CQ's SQs
       are released. Two CQs unblocking in one cycle release every blocked
       SQ.
     - ``review_cq_release_own`` (at most 15 cycles), unit
       ``qtab/release_own_cq``
   * - CR-3
     - Parked CQs were thought to drain lowest number first, so a CQ that
       keeps parking could starve a higher one.
     - none found
     - No change. The drain picker is a two-level round robin and each CQ
       has at most one drain in flight, so drain-ready CQs take turns.
     - ``review_drain_round_robin``, unit ``cq/drain_two_cqs``. Both pass
       on the RTL before and after, because no fault was found.
   * - CR-4
     - A controller reset, FLR or abrupt shutdown lands during 2 MiB PRP
       list walks. tn_prp went on issuing list reads and tn_dma data reads
       long after the reset began (up to 1,718 cycles).
     - protocol
     - A host read enable from tn_ctl stops the walker and the data mover
       as it already stopped fetch. Requests left without entries or data
       end with Internal Error. At most five reads already under way reach
       AR after the stop.
     - ``reset_list_walk_cc``, ``reset_list_walk_flr``,
       ``reset_list_walk_abrupt``, unit ``prp/read_stop``,
       ``prp/read_stop_gated``
   * - CR-5
     - A CQE's SQHD covering its own entry rested on pipeline depth, with
       no interlock and no check.
     - hang of a host waiting for SQ space
     - The margin and its exception (an older fetch of the SQ still out)
       are stated in the ordering section of the interface specification,
       and a checker bound into every top-level test asserts the rule.
     - ``sqhd_own_entry``, the checker in every top-level test (it fires
       on a copy with the fetch-done held back 15 cycles)
   * - CR-6
     - From a random initial state, a RAM wrapper address check fired at
       the first clock edge, before reset reached the caller's address
       flops (``reset_assertions`` seeds 3 and 7).
     - false failure
     - The wrappers take ``rst_ni``, which only their checks use.
     - ``reset_assertions`` seeds 3, 7, 36 and 52, and more seeds of the
       short tests in the suite
   * - CR-7
     - ``qreqn_i`` low at reset release. The device left reset in Q_RUN
       with ``qacceptn_o`` high, took the low ``qreqn_i`` as a request and
       denied it. The AMBA Low Power Interface Specification (Q-Channel,
       device reset) has a device in reset in Q_STOPPED.
     - protocol
     - Reset into Q_STOPPED with ``qacceptn_o`` and ``qdeny_o`` low, the
       synchronizer reset to 0, exit through Q_EXIT, READY from the first
       Q_RUN cycle, and a waiting APB transfer started in Q_EXIT.
     - ``reset_ports_quiet``, ``qchan_reset_exit``,
       ``qchan_exit_first_cycle``
   * - CR-8
     - Abort of a 2 MiB read with its chunks at a slow back end. No
       cancel-one was sent, and the command completed about 70,000 cycles
       later.
     - latency, unused port field
     - The Abort status is recorded first, then cancel-one is sent after
       the last read descriptor. The completion waits until the cancel is
       taken, so a cancel never reaches a reused tag. Cancel-one and
       cancel-all share the port in tn_ctl.
     - ``abort_cancel_one``, ``abort_hit``
   * - CR-9
     - tn_regs (709 lines) and tn_dma_h2c (691) were past the split point
       of about 600 lines of logic.
     - style
     - The register file moved to tn_regs_file and the slot-write stage
       to tn_dma_h2c_wr.
     - The whole suite, unchanged

Code review before release
--------------------------

A read of the release candidate found four more cases. The first three
were fixed with the tests named here, which fail on the RTL before the fix
unless the row says otherwise. The fourth is a gap in the proofs, not a
fault.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-10
     - The host holds AWREADY low while completions on four vectors queue
       their messages, then masks the vectors (or raises
       ``msix_fmask_i``, or clears MSI-X enable). Messages already read
       out of the table were sent anyway, with no bound on how many, and a
       message could go to an address the host rewrote while the vector
       was masked.
     - interrupt to a stale address
     - tn_irq checks the vector mask, the function mask and the enable
       again at the head of its message queue, in the cycle it hands the
       message to tn_hif. A message that fails sets the PBA bit and is
       dropped, and the release after unmask reads the table as it then
       stands. At most two messages past recall reach AW, within the
       first four AW handshakes after the mask, as the interface
       specification gives under Masking under traffic.
     - ``msix_mask_queued`` and ``msix_rewrite_masked`` (fail before),
       ``collide_msix_mask`` (now checks the bound as a number),
       ``msix_mask_pulse``, ``collide_msix_head``
   * - CR-11
     - After a pin reset, controller reset or FLR, firmware writes
       XFER_CTRL for a tag it popped before the reset or never popped. The
       mailbox took it and moved data between host memory and the buffer
       from that tag's stale SQE, which can belong to another tenant.
       CPL_CTRL and MB_HOLD were taken the same way.
     - data leak between tenants
     - One flop per admin tag marks the tags firmware owns, from the
       MB_POP read that hands the tag out to its accepted CPL_CTRL. The
       controller clear and ``rst_ni`` clear them. A request for a tag not
       owned gets PSLVERR, is recorded in MB_REFUSE and sets EVT_STATUS
       bit 10.
     - ``mbox_unowned_tags``, ``mbox_stale_pin``, ``mbox_stale_cc``,
       ``mbox_stale_flr``, ``mbox_done_tag``, ``mbox_misuse_mix`` (random
       misuse with data checked), ``mbox_clear_sweep``, ``cmd_mbox_answer``
   * - CR-12
     - The netlist is started from unknown state. The owed-byte counter of
       tn_dma_c2h adds a length read from an unwritten, unreset FIFO entry
       behind a select, and synthesis merged the select into the adder, so
       ``qactive_o`` was unknown from the third cycle after reset and
       ``aspm_idle_o`` from the eleventh.
     - sign-off (unknown power handshake)
     - The control fields of the tn_dma_c2h burst and ready FIFOs, the
       burst length and last flag, and the host read length of
       tn_dma_h2c, tn_prp_list and tn_sqf sit in flops with a reset
       (``RESET_MASK`` of ``tn_fifo``), and the stage-one vector of tn_irq
       is loaded only with a message. The other cases of the pattern are
       listed in Synthesis and layout (Control state from unwritten
       storage). ``gl_reset_check`` now also fails on any flop with reset
       or clock gate enable still unknown.
     - ``make synth`` (``gl_reset_check``), ``make gl_test``
   * - CR-13
     - The tag-life chain (every fetched command completes exactly once,
       with its own SQID and CID) holds to 10 cycles, because
       ``cmd_tag_life``, ``cq_cpl_once`` and ``qtab_cq_slot`` are bounded.
     - proof gap
     - One more attempt at complete proofs: k-induction over tn_cq stage
       invariants on its steady path, and PDR on the other two. None
       closed. The harnesses now let CIDs differ from tags, and the tn_cq
       invariants run as assertions in simulation.
     - ``make formal`` (``cq_cpl_once``, ``cq_cpl_once_steady``,
       ``cmd_tag_life``, ``qtab_cq_slot``), Formal proofs (Depths)

Tests at the limits, against resets and against free peers
----------------------------------------------------------

New top-level tests held the block at its specified limits, swept MSI-X
masks against every reset, combined faults, and let the peers use every
freedom the interface specification leaves them. A read of tn_dma and
tn_cmd added unit and top-level tests of its own. These cases came out of
them. Each was fixed with the tests named here, which fail on the RTL
before the fix unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - Weighted round robin with a burst of 8 (AB 3), weights 8, 4 and 2
       and every SQ full. Each grant took 8 entries whatever credit its
       class had left, so each class got one grant of 8 a round and the
       shares came out near a third each instead of 0.571, 0.286 and
       0.143. Entries cut by tn_sqf for want of tags were charged too.
     - wrong shares (Arbitration feature)
     - A weighted grant's count is the smallest of the burst, the class
       credit and the class weight, all from registers. tn_sqf returns the
       entries granted but not reserved on the new ``refund`` channel, and
       tn_arb adds them back to the SQ's class.
     - ``limits_wrr_low_weight``, unit ``arb/low_weight``,
       ``arb/short_sqs``, ``arb/burst_weights``, formal ``arb_turn``
       (``ArbCountInWeight``)
   * - TR-2
     - Weighted round robin with a burst of 2, a back end that answers
       after 30,000 cycles and every tag in use. The pick made ahead
       reached tn_sqf after the last tag had gone and became a zero
       reserve, but the class pointer and credits had already moved, so
       low-class SQs 6, 12 and so on to 126 always got the empty grant and
       read no SQE for 390,000 cycles.
     - starvation
     - A grant is shown only while its SQ is pending, and a grant that is
       withdrawn puts the pointer and credits back. An admin grant under
       weighted round robin no longer moves the urgent class pointer, which
       it had reset to SQ 0.
     - ``limits_wrr_slow_backend``, unit ``arb/tag_starved``,
       ``arb/random_rr``, ``arb/random_wrr``, formal ``arb_turn``
       (``ArbTakenPending``, ``ArbTurn``)
   * - TR-3
     - An SQE read of eight entries on SQ 2 whose last beat (15) has
       DECERR and whose other beats are OKAY. Entries 0 to 6 ran and
       completed with status 0, although the entries of a read that ends
       in error must never complete.
     - wrong completion
     - tn_sqf holds every read's beats in an SQE buffer (two 128 x 256-bit
       RAMs) and hands its SQEs to tn_cmd only after a clean last beat,
       3 cycles after it. A failed read returns every tag it reserved, and
       its fetch-done keeps the full count, so the SQ head moves as before.
     - ``errmix_sqe_beats``, unit ``sqf/err_last_beat``,
       ``sqf/err_mid_beat``, ``sqf/err_first_beat``,
       ``sqf/err_older_read``, ``sqf/err_younger_read``, formal
       ``sqf_tag_life``
   * - TR-4
     - Vectors 1 and 2 are pending under the function mask, which falls,
       and an FLR begins four cycles later. A third MSI-X write has its AW
       handshake after the FLR began, so tn_irq handed a message over
       during the reset.
     - protocol (request after an FLR began)
     - ``stop_i`` of tn_irq joins the head check of its message queue from
       the reset's first cycle. A release dropped there sets its PBA bit
       again, and a CQE message dropped there is lost, as the reset drops
       its completion anyway.
     - ``msix_flr_third_message``, unit ``irq/stop_release``,
       ``irq/stop_cqe``, ``irq/stop_flr``, formal ``irq_msg_order``
       (``NoHandOffWhileStopped``)
   * - TR-5
     - An FLR of a disabled controller (CSTS.RDY 0). The tn_irq stop
       (ready and completions off) stayed low, so a vector unmasked during
       the FLR sent its release before the clear.
     - protocol
     - tn_ctl decodes ``reset_active_o`` from its sequencer state, and it
       drives ``stop_i`` of tn_irq.
     - ``msix_flr_disabled``
   * - TR-6
     - A vector is unmasked during a controller reset, and its release is
       sent after the clear and before the next enable. The specification
       did not say whether that is allowed.
     - specification gap
     - The interface specification (Controller reset and FLR) now allows
       releases of pending bits from the clear on, as at any other time,
       and no message built from a CQE until the next enable. The
       testbench rule follows it exactly.
     - ``msix_unmask_sweep_cc`` (passes on the RTL before as well)
   * - TR-7
     - A back end that takes no new descriptor while one of its responses
       waits. A read response waits in tn_cmd for its dgo, the dgo for the
       c2h planner, the planner for a host write behind an h2c event, and
       that event for the descriptor port. Every command stopped.
     - hang
     - tn_dma takes every dgo in the cycle it is valid, into a queue of
       one entry per slot (128 x 7 bits), so a back-end response never
       waits for the data mover.
     - ``review_desc_waits_rsp``, unit ``dma/dgo_under_event_hold``
   * - TR-8
     - A 2 MiB Read holds all 128 slots at the back end, and 1,000 Flushes
       follow with every answer held. 1,128 descriptors are out, and the
       tn_cmd assertion that bounded them by the 1,024 tags stopped the
       simulation.
     - false check (no effect on the netlist)
     - The bound is one descriptor per slot plus one per I/O tag.
     - ``be_desc_over_tags``
   * - TR-9
     - A host AXI4 slave holds AWREADY low until WVALID is high, as AMBA
       AXI allows. tn_hif raised WVALID only after the AW handshake, so no
       write and no command ever completed.
     - hang (protocol)
     - tn_hif takes the W beats of a burst as soon as its AW is presented,
       and W may run one burst ahead of AW. Ring slots are freed from the
       older of the AW and W pointers. tn_hif takes a message request only
       while fewer than two messages wait for their AW handshake, which
       keeps the bound on late MSI-X messages under a mask.
     - ``peers_host_aw_waits_w``, unit ``hif/aw_waits_w``, formal
       ``hif_wr_order`` (``WWithItsAw``), ``msix_mask_queued``

Unit reviews before layout
--------------------------

Before the last units were laid out, tn_sqf, tn_hif and tn_dma were read
again against the interface specification, and the proof harnesses and the
reference model were widened where the known issues said they fell short.
Each row below names the test that fails on the RTL before the fix, unless
the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UR-1
     - A read is granted and waits in the AR buffer with ARREADY low, and
       the host sends an R beat on its ID. tn_hif counted reads from their
       grant, so the beat went to the client as data of that read, and a
       write completed with Data Transfer Error (status 004h).
     - corruption (host fault)
     - A read counts as outstanding from the edge after its AR handshake.
       tn_hif keeps a 2-bit count per ID of reads whose AR was taken, and a
       flag marks a beat taken at the same edge as its AR.
     - ``stray_before_ar``, unit ``hif/ar_stray``, ``errmix_stray_beats``
       seed 1023 (a stray R on a free ID the cycle before an SQE read took
       that ID, found by a seed sweep, which fails on the RTL before the
       fix), ``errmix_stray_ar_held`` (strays on free IDs with ARREADY held
       for up to 600 cycles)
   * - UR-2
     - The instance is quiesced (Q_STOPPED) and the host sends a stray R
       beat. RREADY stays high, but the R input register of tn_hif runs on
       the stopped clock, so the beat was taken and never reported. A stray
       B was already reported.
     - lesser (host fault unseen)
     - The stray event also follows an R handshake while the unit RAMs are
       in retention, which is when the unit clocks are closed. Nothing wakes
       the instance for it.
     - ``qchan_stray_stopped``, unit ``hif/stop_stray``
   * - UR-3
     - Unwritten entries of the tn_sqf fetch table and read FIFO (SQ ID,
       counts, entry index) fed the adders of the tag-available counts and
       other reset control flops behind a select. The same shape once made
       the gate-level reset check fail in tn_dma_c2h.
     - lesser (netlist reset check)
     - Every field of tn_sqf storage that reaches control state has a reset
       (404 more reset flops, 20,429 cells against 20,633), and the entry
       count also holds the reserved tags, so the second count went.
     - ``synth-sqf`` and a structural query of the elaborated unit (no flop
       without reset feeds a reset flop), sqf unit suite and formal tasks.
       No RTL test can fail before the fix, because the simulator is
       two-state.
   * - UR-4
     - Host-to-buffer moves at a PRP1 offset of 4 with the host
       interleaving the R beats of different reads ran at 0.508 host beats
       a cycle, because the slot writer kept one carry and flushed it at a
       beat of another read.
     - performance
     - One carry per read tracker in a 64 x 256-bit register file, with a
       bypass for back-to-back beats of one read. The rate is now 0.94 at
       offsets 4, 12, 20 and 28, which is the buffer W channel's limit.
     - unit ``dma/h2c_rate_offset``, ``dma/h2c_pair``,
       ``dma/h2c_pair_error``, ``dma/h2c_last_carry``
   * - UR-5
     - The retention checks of tn_hif (``IdleInRetention``) and tn_irq
       (``NoMessageWhileRamRetained``) were sampled on the unit's gated
       clock, which is closed in every cycle where the unit RAMs are in
       retention, so neither could ever fire.
     - false check (no effect on the netlist)
     - The checks moved to tn_top on the root clock and read unit ports
       only: every unit idle and not busy in retention (tn_irq may stay
       busy after an MSI-X pin moved, which is its wake path), no clear, no
       register access, doorbell or CQE event into a stopped unit. The
       tn_irq netlist from ``synth-irq`` is byte-identical before and after.
     - ``qchan_wake_latency`` with forced faults in a scratch copy,
       ``review_flr_wake`` (the MSI-X case)

SGL data pointers
-----------------

The SGL addition was reviewed before its design work from the requirements,
the whole plan and the released design pages, and the plan was fixed for
each case below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - Two 128 KiB reads of nine data blocks per chunk fill a small piece
       pool. The next read chunk's descriptor goes out after its first
       piece, the back end answers that slot first, and its move waits at
       the head of the in-order move queue for a piece that can never enter.
       A chunk of 1,024 four-byte blocks could never fit at all.
     - hang
     - A read chunk's descriptor goes to the back end only after tn_dma has
       taken its last piece. The pool holds 512 pieces, one worst chunk.
     - ``sgl_review_tiny_blocks`` (a chunk of 1,024 four-byte blocks among
       128 KiB reads, back end out of order), unit ``dma/tiny_pieces``,
       ``dma/pool_full``
   * - DR-16
     - An 8 KiB read has a first segment of a 2 KiB and a 1 KiB data block
       and a Segment descriptor. The first piece is dispatched, then the
       next segment's read returns poisoned. The error record ends the
       request and tn_dma waits for ever for the chunk's last piece, which
       stops every move. A late malformed descriptor or the Internal Error
       record of an abrupt shutdown do the same.
     - hang, lost completion
     - tn_cmd sends a closing piece (no segments, the error status) and
       tn_dma ends the chunk with one event of that status.
     - ``sgl_review_late_poison_read`` and ``_write``,
       ``sgl_review_late_bad_desc_read`` and ``_write``,
       ``sgl_review_late_abrupt_read`` and ``_write``, unit
       ``dma/closing``, formal ``cmd_piece_cover``
   * - DR-17
     - A 4 KiB read of four 1 KiB blocks has pieces in the pool, and the
       back end answers with a media error, so no move walks the slot and
       its pieces are never freed. After a few hundred such errors, or
       cancelled chunks after an Abort, the pool is empty for good.
     - hang, corruption
     - Every read slot released without a move gets a drop, which frees its
       pieces, and tn_cmd frees the slot only after tn_dma reports the drop.
     - ``sgl_review_pool_media`` (failed chunks holding 2,400 pool pieces in
       all), ``sgl_review_pool_abort``, unit ``dma/drops``, formal
       ``dma_pool_once`` (every pool entry freed exactly once, bounded)
   * - DR-18
     - A controller reset under load with the pool full and a piece shown
       on dmac. Dispatch stops, no pool entry frees and the piece is never
       taken, so tn_cmd never goes idle, CSTS.RDY never falls and FLR is
       never answered.
     - hang at reset
     - While moves are stopped tn_dma takes every c2h piece and drops it,
       and the controller clear empties the pool.
     - ``sgl_review_reset_pool_full``, ``sgl_review_flr_pool_full``, unit
       ``dma/stop_pieces``, ``dma/clear_full_pool``
   * - DR-19
     - A 512-byte segment read returns 16 beats back to back, each with two
       descriptors, into one 128-bit RAM with one write port. Half the
       descriptors are lost and the mover gets wrong host addresses.
     - corruption
     - The descriptor buffer is two banks split by descriptor parity, so a
       beat writes both of its descriptors in one cycle.
     - ``sgl_review_segment_beats`` (every descriptor's data checked), unit
       ``prp/sgl_burst``

Faults found after release 1.0
------------------------------

Four faults were found in units that release 1.0 laid out. PR-1, PR-2 and
PR-4 were fixed with the tests named here, which fail on the RTL before the
fix unless the row says otherwise. PR-3, on the SGL path of tn_cmd, is open.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - Weighted round robin, SQ 1 urgent and SQ 2 high, 200 Flush entries
       rung on each while ARREADY is held. The SQE reads alternate between
       the two SQs, 8 and 7 at a time. An SQ leaves the pending vector from
       its grant until the reserve reply, and the arbiter chooses the class
       from that vector, so a class whose SQs all have a grant out is
       passed over. With weights 4, 2 and 2 and one SQ per class the
       shares come out near 0.40, 0.33 and 0.27. The admin class loses its
       turn in the same way.
     - arbitration rule
     - tn_qtab gives a second vector of the SQs that hold entries and wait
       for their reserve reply, gated like the pending vector (apart from
       the admin pool, PR-4), and tn_arb
       counts an SQ that is pending or waiting as present when it chooses
       the next class. A class whose SQs all wait keeps its turn and
       nothing is granted meanwhile. Weighted round robin is no longer
       work conserving, and the hold ends within the reply wait plus two
       cycles.
     - ``wrr_urgent_first``, ``wrr_admin_first``, ``wrr_class_shares``,
       ``wrr_random_classes``, ``hold_cq_full_urgent``,
       ``hold_cq_full_admin``, ``hold_tags_full``, ``hold_many_sqs``,
       ``hold_reset_sweep``, ``hold_delete_create`` (``hold_tiny_queues``
       passes before the fix too), unit ``arb/urgent_waits``,
       ``arb/admin_waits``, ``arb/weighted_waits``, formal ``arb_turn``
       (ArbStrictFirst) and ``arb_hold``, assertions ``ArbAdminHeld`` and
       ``ArbUrgentHeld``
   * - PR-2
     - The instance is idle and stopped (Q_STOPPED) with its clock running,
       and the host sends one stray R beat or B response. The stray was
       reported, but qactive_o rose for one cycle and aspm_idle_o fell for
       IDLE_THR cycles, so a power controller would wake the instance for
       nothing. The response valids are wake terms of tn_hif, and tn_pwr
       counted unit requests in its activity flag and idle timer in every
       state.
     - power (spurious wake)
     - tn_pwr leaves unit requests out of the activity flag and the idle
       timer in Q_STOPPED, where they open no gate. It holds its copy of the
       MSI-X pins in retention, so a pin that moves while stopped still
       keeps qactive_o high until the wake.
     - ``qchan_stray_quiet``, ``qchan_stray_edges`` (strays at the fall
       of ``qreqn_i`` and in Q_EXIT, which passes before the fix too),
       assertions
       ``PwrNoActivityWhenStopped``, ``ActiveOnlyOnWakeInRetention`` and
       ``IdleKeptInRetention``
   * - PR-3
     - A controller reset or FLR stops dispatch while the last chunk of an
       SGL read is part way in, for example a 1,024-byte read of 8-byte
       blocks with 120 records in. tn_cmd_disp closes the chunk, which
       counts as dispatched, so the DONE of its drop brings the command to
       its chunk total and tn_cmd asks tn_cq for the completion. The
       trimming STOP that follows the drain's last record carries the same
       total and asks a second time. A bad record that cuts the last chunk
       looks open to the same race without a reset, which was found by
       reasoning and not seen in a run.
     - duplicate completion
     - None yet. Sending a STOP that lifts the total one above the chunks
       sent before the chunk is closed, as Abort does, made the three runs
       below pass in a copy that was not kept.
     - ``sgl_reset_last_chunk``, ``mix_random`` seeds 3009 and 3021, all
       listed as known issues
   * - PR-4
     - Weighted round robin with AB 3, an admin SQ of 64 entries whose tail
       is at 52 with all 16 admin tags free, 13 admin commands rung while
       ARREADY is held, then 100 Flush entries on SQ 1. The SQE reads come
       as admin 52 to 59, admin 60 to 63, four entries of SQ 1 and only then
       admin entry 0. tn_sqf takes a grant's whole count from its pool until
       the reserve reply, so the second admin grant emptied the admin pool,
       tn_qtab gated the waiting vector with the pool like the pending
       vector, and the admin SQ dropped out of the class choice while its
       own grant waited.
     - arbitration rule
     - The admin SQ's bit of the waiting vector takes no admin pool gate,
       because only its own grant can empty that pool while it waits. The
       I/O SQs keep the I/O pool gate, since an empty I/O pool takes every
       I/O SQ out at once and letting them wait through it upsets the
       weighted shares (Design description, tn_arb).
     - ``hold_admin_queue_end``, ``hold_admin_queue_end_b4``,
       ``hold_admin_straddle_rand``, ``hold_admin_last_tags``, unit
       ``qtab/admin_wait``, ``qtab/admin_wait_tags``, mutant m41. Unit
       ``arb/admin_own_tags`` and ``arb/urgent_own_tags`` run tn_arb, which
       did not change, against a bench that acts as tn_qtab with the new
       gate. ``hold_urgent_last_io_tags``, ``hold_high_last_io_tags`` and
       ``hold_high_cut_shares`` cover the I/O classes and pass before the
       fix too
