../checkers/tn_tag_own_chk.sv
tn_sqf_bind.sv
