../checkers/tn_arb_turn_chk.sv
../checkers/tn_arb_hold_chk.sv
tn_arb_bind.sv
