# The fault is in the ID pick, so the client beat buffers are left as black boxes
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -F gold/lib/lib.f gold/hif/tn_hif_rr.sv gold/hif/tn_hif_rbuf.sv gold/hif/tn_hif_rd.sv --top tn_hif_rd
blackbox tn_hif_rbuf*
prep -top tn_hif_rd

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -F gate/lib/lib.f gate/hif/tn_hif_rr.sv gate/hif/tn_hif_rbuf.sv gate/hif/tn_hif_rd.sv --top tn_hif_rd
blackbox tn_hif_rbuf*
prep -top tn_hif_rd

[strategy sat]
use sat
depth 5
