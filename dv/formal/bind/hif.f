../checkers/tn_hwr_order_chk.sv
tn_hif_bind.sv
