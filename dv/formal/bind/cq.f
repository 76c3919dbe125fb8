../checkers/tn_cpl_once_chk.sv
tn_cq_bind.sv
