[gold]
read_slang -D SYNTHESIS -F gold/lib/lib.f gold/hif/tn_hif_rr.sv gold/hif/tn_hif_rbuf.sv gold/hif/tn_hif_rd.sv --top tn_hif_rd
prep -top tn_hif_rd

[gate]
read_slang -D SYNTHESIS -F gate/lib/lib.f gate/hif/tn_hif_rr.sv gate/hif/tn_hif_rbuf.sv gate/hif/tn_hif_rd.sv --top tn_hif_rd
prep -top tn_hif_rd

[strategy sat]
use sat
depth 5
