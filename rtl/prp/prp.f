tn_prp_pkg.sv
tn_prp_rtab.sv
tn_prp_list.sv
tn_prp_sgl.sv
tn_prp_sgl_emit.sv
tn_prp.sv
