tn_qtab_pkg.sv
tn_qtab_sq.sv
tn_qtab_cq.sv
tn_qtab.sv
