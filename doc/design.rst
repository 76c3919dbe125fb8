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
the ASAP7 fake macros offer. ``tn_ram_1rw`` keeps the last word read on
``rdata_o`` through a write. Units that need a partial write keep the fields
in separate RAMs or read, merge and write back, with their own bypass for
back-to-back operations.

Storage and reset
~~~~~~~~~~~~~~~~~

Data storage in flops and RAMs has no reset, but a field that the reader
takes into control state (a length that feeds a counter, a last flag that
ends a burst) must read as a known value even from an entry that was never
written. A select in the RTL is not enough, because synthesis may merge it
into the adder behind it, and the netlist then passes an unknown through.
``tn_fifo`` keeps the bits set in its ``RESET_MASK`` parameter in flops
with a reset and the rest in plain flops, so we give it the control fields
of each entry. ``gl_reset_check`` checks the result on the netlist.

RAM FIFO
~~~~~~~~

A FIFO too deep for flops is a ``tn_ram_fifo``. It keeps its words in a
``tn_ram_1r1w`` and reads the RAM ahead into a two-entry output FIFO
(``tn_fifo``), so the output always comes from flops and one word can leave
in every cycle. A read is started whenever the output FIFO, counting the word
already on its way, will have room for it in the next cycle. tn_hif keeps
each client's read beats in one, and the slot-to-host side of tn_dma its
host beats.

A word written to an empty FIFO is written to the RAM, read in the next cycle
and lands in the output FIFO in the cycle after that, so it is presented three
cycles after its write. With ``BYPASS`` set, a word goes straight into the
output FIFO when the RAM is empty, no read is on its way and the output FIFO
has room. tn_hif sets it, because a beat must reach an idle client two cycles
after it was taken from R.

==========================  ===============================================
Word                        Presented
==========================  ===============================================
Written to an empty FIFO    3 cycles after its write (1 with ``BYPASS``)
Behind another word         In the cycle after that word is taken, or 3
                            cycles after its own write if that is later
==========================  ===============================================

The second row is exact without the bypass and the latest time with it. With
the bypass, a word written while the output FIFO is full goes through the RAM,
and so does every word behind it until the RAM is empty again. For example, a
client that stalls for one cycle while beats keep arriving sees one idle cycle
a little later, and the beats then come through the RAM at one a cycle.

=================  =======================================================
Port               Meaning
=================  =======================================================
``in_ready_o``     Low when the RAM holds ``DEPTH`` words, so with the
                   output stalled the FIFO takes ``DEPTH + 2`` words.
                   ``in_valid_i`` may be high only while it is high.
``count_o``        Words held in the RAM, on their way out of it and in
                   the output FIFO
``empty_o``        ``count_o`` is zero
``busy_o``         A RAM read is issued or returning. A clock gate that
                   follows ``busy_o``, ``in_valid_i`` and ``out_valid_o``
                   never stops a word on its way out.
``clr_i``          Empties the FIFO in one cycle
``ret_i``          Drops the RAM enables, and the RAM keeps its words
=================  =======================================================

Both users reserve room before they write, tn_hif with its read credits and
tn_dma when it issues the buffer read of a burst. The FIFO therefore does not
gate the write with ``in_ready_o`` again, and an assertion checks the rule.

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
