[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/hif/hif.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_hwr_order_chk.sv formal/env/tn_hif_fv.sv --top tn_hif_fv
prep -top tn_hif_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
