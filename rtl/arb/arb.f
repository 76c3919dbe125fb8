tn_arb_pick.sv
tn_arb.sv
