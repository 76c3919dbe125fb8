[options]
mode bmc
depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -D TN_FV_CQ_STEADY -F rtl/lib/lib.f -F rtl/cq/cq.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/env/tn_fv_hwr_sink.sv formal/checkers/tn_tag_life_chk.sv formal/checkers/tn_cpl_once_chk.sv formal/env/tn_cq_fv.sv --top tn_cq_fv
prep -top tn_cq_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
