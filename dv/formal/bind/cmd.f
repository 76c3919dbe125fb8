../checkers/tn_data_cpl_chk.sv
tn_cmd_bind.sv
