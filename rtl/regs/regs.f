tn_regs_file.sv
tn_regs.sv
