tn_regs.sv
