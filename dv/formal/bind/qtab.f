../checkers/tn_cq_room_chk.sv
../checkers/tn_rsv_bound_chk.sv
tn_qtab_bind.sv
