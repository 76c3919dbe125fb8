[options]
mode bmc
depth 10
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/cq/cq.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/env/tn_fv_hwr_sink.sv formal/checkers/tn_tag_life_chk.sv formal/checkers/tn_cpl_once_chk.sv formal/env/tn_cq_fv.sv --top tn_cq_fv
prep -top tn_cq_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
