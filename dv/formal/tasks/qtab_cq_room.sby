[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/qtab/qtab.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_cq_room_chk.sv formal/env/tn_qtab_fv.sv --top tn_qtab_fv
prep -top tn_qtab_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
