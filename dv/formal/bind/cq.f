../checkers/tn_cpl_once_chk.sv
../checkers/tn_cq_state_chk.sv
tn_cq_bind.sv
