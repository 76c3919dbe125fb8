tn_regs
~~~~~~~

tn_regs sits on the root clock and terminates both register buses. It holds
the NVMe controller registers (CC, AQA, ASQ, ACQ, with CAP and VS as
constants and CSTS taken from tn_ctl) and the firmware globals at APB 0x000
to 0x0FF. Everything else is forwarded: doorbells go to tn_qtab as events,
and the MSI-X table and the firmware windows go out on the register bus to
their owners. The registers themselves and their read multiplexers are in
``tn_regs_file``, and tn_regs keeps the two bus front ends, the doorbell
FIFO and the register-bus engine.

AXI4-Lite side
^^^^^^^^^^^^^^

We keep one holding register each for AW, W and AR. AW and W are taken
independently, so a host that sends the data before the address is fine.
Once both are in hand and no B is pending, the write is done in one of
three ways, chosen by address bits [13:12]:

=================  ==========================================  ====================
Offset             Action                                      B response
=================  ==========================================  ====================
0x0000 to 0x0FFF   Local register write                        Next cycle
0x1000 to 0x1FFF   Doorbell event pushed into a 4-deep FIFO    When the FIFO takes it
0x2000 to 0x3FFF   Register-bus write to tn_irq                When tn_irq answers
=================  ==========================================  ====================

Reads work the same way, with doorbells reading zero. The doorbell FIFO is
what keeps the B response from waiting on the queue table. When it is full
the write simply stays in the holding registers and AWREADY and WREADY stay
low. Doorbell writes leave the FIFO in BAR0 order, which is the only order
tn_qtab sees.

The doorbell index is address bits [11:3], which is nine bits, while a QID
is eight. We send offsets from 0x1800 up as QID 255. That queue never
exists, so tn_qtab reports the write as an invalid doorbell with reason 0,
exactly as it does for QID 129 to 255. It costs one mux and keeps every
invalid doorbell on the same path.

CC writes follow one rule: all fields are written only while CC.EN and
CSTS.RDY are both 0, and at any other time only an EN clear and SHN get
through. That stops the host from setting EN again in the middle of a reset
(EN = 0 but RDY still 1), and keeps MPS and AMS stable while the controller
runs.

APB side
^^^^^^^^

An APB transfer starts in its setup phase. Local registers and unmapped
offsets finish at once, so PREADY is high in the first access cycle and a
transfer takes the APB minimum of two cycles. Forwarded windows hold PREADY
low until the owner answers. PREADY comes straight from a flop. ID and
SGL_SUPPORT are constants, the second one taken from tn_pkg, and like the
other read-only globals they ignore a write without PSLVERR.

EVT_STATUS collects the one-cycle event pulses from the units. A pulse wins
over a W1C of the same bit in the same cycle, so no event is lost.
DBERR_INFO is loaded by an invalid doorbell whenever bit 0 is clear (or
being cleared in that cycle), so it always holds the first one since
firmware last cleared the bit. ``fw_irq_o`` is registered.

Register bus
^^^^^^^^^^^^

Three sources can need the register bus: an AXI write to the MSI-X table,
an AXI read of it, and an APB access to a forwarded window. A small engine
serves one of them at a time, picked round robin starting after the last
one served. It presents the request to exactly one target, waits for the
handshake and then for the response, and hands the result back to its
source. A response is only looked at while the engine waits for one.

=========  ====================  ===================
Source     Windows               Target
=========  ====================  ===================
AXI        0x2000 to 0x3FFF      tn_irq
APB        0x0100 to 0x01FF      tn_ctl
APB        0x0200 to 0x03FF      tn_irq
APB        0x0400 to 0x0FFF      tn_cmd
APB        0x4000 to 0x7FFF      tn_qtab
=========  ====================  ===================

A register-bus error becomes PSLVERR on APB. BAR0 always answers OKAY.

Resets and power
^^^^^^^^^^^^^^^^

``flr_clr_i`` zeroes CC, AQA, ASQ and ACQ. ``clr_i`` keeps them and only
empties the doorbell FIFO. The firmware registers change only on
``rst_ni``. All READY outputs are low while ``pwr_run_i`` is low, and a new
APB transfer does not start then either, except in Q_EXIT
(``pwr_exit_i``). Starting a waiting APB transfer there lets it end in the
first Q_RUN cycle. ``pwr_run_i`` is low from reset until the first Q_RUN
cycle, which also keeps the ports closed after a reset.
An APB access ends only in a cycle in which PREADY is high. An access
whose answer is ready in the one cycle of a Q-channel request, when
``pwr_run_i`` is low, keeps its answer and ends a cycle later, so it is
never run twice.
``busy_o`` is high while any access is in hand, which keeps tn_pwr from
accepting a quiescence request with a write half done.

Checks
^^^^^^

The module asserts stable B, R and register-bus requests while not taken,
at most one register-bus valid and one target, no response from a target
that has no access outstanding, the doorbell FIFO count, SLOT_COUNT in
range and page-aligned admin queue bases.
