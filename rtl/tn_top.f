-F lib/lib.f
-F regs/regs.f
-F ctl/ctl.f
-F pwr/pwr.f
-F qtab/qtab.f
-F arb/arb.f
-F sqf/sqf.f
-F cmd/cmd.f
-F prp/prp.f
-F dma/dma.f
-F hif/hif.f
-F cq/cq.f
-F irq/irq.f
tn_top.sv
