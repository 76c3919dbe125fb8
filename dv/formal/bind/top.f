-F qtab.f
-F hif.f
-F sqf.f
-F cq.f
../checkers/tn_sqhd_chk.sv
tn_top_bind.sv
