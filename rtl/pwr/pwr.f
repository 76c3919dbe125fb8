tn_pwr.sv
