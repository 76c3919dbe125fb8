-F qtab.f
-F arb.f
-F hif.f
-F cq.f
-F cmd.f
-F irq.f
-F dma.f
../checkers/tn_tag_life_chk.sv
../checkers/tn_cq_slot_chk.sv
../checkers/tn_sqhd_chk.sv
../checkers/tn_abort_chk.sv
tn_top_bind.sv
