tn_ctl_abort.sv
tn_ctl.sv
