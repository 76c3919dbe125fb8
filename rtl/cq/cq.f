tn_cq_pick.sv
tn_cq_park.sv
tn_cq.sv
