tn_cmd_pkg.sv
tn_cmd_qram.sv
tn_cmd_slots.sv
tn_cmd_dec.sv
tn_cmd_mbox.sv
tn_cmd_prep.sv
tn_cmd_disp.sv
tn_cmd_direct.sv
tn_cmd_prog.sv
tn_cmd_resp.sv
tn_cmd.sv
