Trefoil-NVMe design
===================

The block is a chain of units that each own one part of the command's life.
tn_regs turns BAR0 doorbells into events for tn_qtab, which holds every
queue's state. tn_arb picks an SQ each cycle and tn_sqf fetches its entries
into command tags. tn_cmd checks each command and splits its data into 4 KiB
chunks, which tn_prp translates into host addresses and tn_dma moves between
host memory and buffer slots. tn_hif owns the host AXI master. tn_cq posts
completions, parking them when a CQ is full, and tn_irq sends MSI-X
messages. tn_ctl sequences enable, reset, shutdown and FLR, and tn_pwr runs
the clock gates and the Q-channel.

Clock gating
------------

Every datapath unit (tn_qtab, tn_arb, tn_sqf, tn_cmd, tn_prp, tn_dma, tn_hif,
tn_cq, tn_irq) runs on its own clock from a latch-based gate (tn_cg) in
tn_pwr. A unit's enable is its ``busy_o`` ORed with the valid of every
channel into it, so a transfer never completes on a gated edge, and then
stretched by a programmable hysteresis. A unit that waits for a response
from the host, the back end or another unit is not busy, because the
response's valid opens its gate. tn_regs, tn_ctl and tn_pwr stay on the root
clock. They are small, and the chip's power controller stops the root clock
once the Q-channel has reached its stopped state.

Memories
--------

Every RAM sits behind ``tn_ram_1r1w`` or ``tn_ram_1rw``. Both have one cycle
of read latency, no write mask and old-data read-during-write, which is what
the ASAP7 fake macros offer. Units that need a partial write keep the fields
in separate RAMs or read, merge and write back, with their own bypass for
back-to-back operations.

Units
-----

.. include:: design/regs.rst
.. include:: design/qtab.rst
.. include:: design/arb.rst
.. include:: design/sqf.rst
.. include:: design/cmd.rst
.. include:: design/prp.rst
.. include:: design/dma.rst
.. include:: design/hif.rst
.. include:: design/cq.rst
.. include:: design/irq.rst
.. include:: design/ctl.rst
.. include:: design/pwr.rst
