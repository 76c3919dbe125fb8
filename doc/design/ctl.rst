tn_ctl
~~~~~~

tn_ctl is the controller sequencer. It runs on the root clock, reads CC from
tn_regs, drives CSTS, and owns every transition between off, ready,
shutdown, controller reset and FLR. It also holds the four Abort slots
(tn_ctl_abort). The state codes are the ones firmware reads in CTL_STATUS.

Sequencer
^^^^^^^^^

From OFF, CC.EN = 1 either fails the CC check (FAILED, CSTS.CFS set) or
pulses ``adm_load_o`` and waits in LOAD for ``adm_load_done_i``. Then RDY
rises and event 6 fires. In READY the three enables are high.

The enables are the one place where we look at CC directly instead of at
the state. ``fetch_en_o`` is READY and CC.EN and SHN = 0, and
``dispatch_en_o`` and ``cpl_en_o`` are "READY or shutting down" and CC.EN.
So in the very cycle CC.EN reads 0, which is the cycle the host's B
response can first appear, nothing new is fetched, dispatched or completed.
Waiting one cycle for the state register would let a CQE slip out after the
host saw its write complete.

``hrd_en_o`` stops host reads in tn_prp and tn_dma (tn_sqf already stops
with ``fetch_en_o``). It is ``dispatch_en_o`` with SHN[1] clear and the
``abrupt_q`` flop clear. ``abrupt_q`` is set by SHN[1] while dispatch is
enabled and cleared in CLEAR, so an abrupt shutdown keeps reads stopped
even if the host writes SHN back to 00b. Like the other enables it falls in
the cycle CC.EN reads 0.

``reset_active_o`` tells tn_irq that a reset is running. It is high in
RESET_CANCEL to CLEAR, and also in READY, the shutdown states and FAILED
once CC.EN reads 0, so it covers the first cycle of a controller reset like
the enables do. It does not depend on CSTS.RDY, which is 0 when an FLR
hits a disabled controller.

A reset request (CC.EN low or ``flr_req_i`` high) from any running state
goes to RESET_CANCEL, which holds ``be_cancel_valid_o`` until the back end
takes the cancel-all. RESET_DRAIN then waits until sqf, cmd, prp, dma, hif
and cq all report idle. The idle flags are registered and must hold for two
cycles in a row (``settle_q``), which covers a command being handed
between two units in the cycle we look. RESET_ACK pulses event 7 and waits
for CTL_ACK bit 0. CLEAR is the single cycle in which ``clr_o`` (and
``flr_clr_o`` if an FLR was seen on the way) is high. Both come from their
own flops because they fan out to every unit. RDY and CFS and SHST drop at
the end of CLEAR, and an FLR then waits in FLR_DONE for ``flr_req_i`` to
fall.

For example, an FLR on an idle controller with a back end that is always
ready: cycle 0 ``flr_req_i`` rises, cycle 1 the cancel is offered and
taken, cycles 2 and 3 count the idle units, cycle 5 shows event 7 to
firmware. After firmware's write lands, CLEAR follows in the next cycle and
``flr_done_o`` rises in the cycle after that.

Shutdown
^^^^^^^^

SHN nonzero in READY moves to SHUT_DRAIN and sets SHST to 01b. Fetch stops,
dispatch and completions go on. An abrupt shutdown (SHN[1] set) raises the
same cancel-all once, also when it is made abrupt halfway. The drain
condition adds ``tags_inflight_i == parked_count_i + held_count_i`` to the
idle flags, with the sum and compare registered. That is why a CQ the host
has stopped reaping, or an Asynchronous Event Request that firmware holds,
does not hang the shutdown. SHUT_ACK pulses event 8 and waits for CTL_ACK
bit 1, and then SHUT_DONE shows SHST = 10b until the host resets.

A reset always sends its own cancel-all, even if an abrupt shutdown's
cancel is taken in the same cycle, because a descriptor issued in that
cycle could have reached the back end after the first one. A shutdown
cancel-all that is still on the port when the reset begins must stay, and
it counts for the reset only if no descriptor is waiting beside it. If one
is, ``all_taken`` stays low for that handshake, so RESET_CANCEL shows a
second cancel-all once the descriptor has gone.

Cancel port
^^^^^^^^^^^

The back-end cancel port carries our cancel-all and the cancel-one requests
of tn_cmd's chunk sequencer. ``one_shown_q`` remembers that the port showed
a cancel-one that was not taken. Cancel-all is shown when it is pending and
``one_shown_q`` is clear, and a cancel-one otherwise, so whatever the port
presents stays until the back end takes it. RESET_CANCEL moves on only when
the cancel-all itself is taken.

In RESET_CANCEL the cancel-all also waits while a descriptor is on the port.
tn_cmd shows no new descriptor once dispatch has stopped, but one that was
already on the port must stay until taken, and a cancel-all taken ahead of
it would not cover it. Since only a held descriptor can be there,
``desc_held_q`` (valid and not ready in the cycle before) stands for the
port and keeps ``be_desc_valid_i`` off the cancel mux select.
``all_shown_q`` keeps the cancel-all up once it has been shown, because the
wait must never pull it back. The assertion ``CtlOnlyHeldDescInReset``
checks that the port shows exactly the held descriptor in RESET_CANCEL, and
``CtlNoDescAfterCancelAll`` that it shows none from RESET_DRAIN to CLEAR.
The mux select comes from two flops, which keeps the port's payload path
short.

=========================  ===============  ==================================
Pending                    ``one_shown_q``  Port shows
=========================  ===============  ==================================
Cancel-all only            0                Cancel-all
Cancel-one only            0 or 1           Cancel-one
Both                       0                Cancel-all, the cancel-one waits
Both                       1                Cancel-one, the cancel-all waits
=========================  ===============  ==================================

Abort slots
^^^^^^^^^^^

tn_ctl_abort keeps a running count of I/O commands between fetch (the
sqe handshake into tn_cmd with SQID not 0) and completion request
(``cpl_note_valid_i``), and the sequence number after the last I/O fetch.
Arming copies both into the slot, counting a fetch or completion note of
the arming cycle as well. A later completion note whose sequence number is
before the slot's (16-bit modular compare) counts the slot down. An armed
slot closes as aborted on ``abort_hit_valid_i`` for it, which wins if both
happen in one cycle, and as not aborted when its count is zero. That
covers an Abort whose target completed before the arming, because the
count is then zero or soon reaches it. Admin commands are never counted, so
an Abort never waits on itself or on a held AER.

tn_cmd must raise a hit no later than the completion note of the command
it aborts. Otherwise the count could reach zero first and the slot would
close as not aborted. The note is the handshake on the cpl channel and the
hit a pulse that tn_cmd counts as busy, so each event is seen in exactly
one root clock cycle even though tn_cmd is gated. The counters depend on
that.

Busy and checks
^^^^^^^^^^^^^^^

``busy_o`` goes to tn_pwr's activity input. It is high in the states that
move without an outside event (LOAD, SHUT_DRAIN, RESET_CANCEL, RESET_DRAIN,
CLEAR), while a pulse or register-bus response is presented, and while an
Abort slot is about to close. The waits for firmware are not busy, since
firmware's APB access wakes the instance.

Assertions cover the cancel handshake, a cancel-one held while shown, a
one-cycle clear, enables only while ready, no enable while a reset cancel is
pending, FLR clear only with clear, SHST complete only in SHUT_DONE or a
later reset, the Abort count never underflowing and never passing the I/O
tag count, and slot states.
