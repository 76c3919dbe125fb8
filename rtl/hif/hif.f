tn_hif_rr.sv
tn_hif_rbuf.sv
tn_hif_rd.sv
tn_hif_wr.sv
tn_hif.sv
