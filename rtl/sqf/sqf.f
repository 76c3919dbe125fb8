tn_sqf_tags.sv
tn_sqf.sv
