../checkers/tn_arb_turn_chk.sv
tn_arb_bind.sv
