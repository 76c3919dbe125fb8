[options]
mode bmc
depth 16
timeout 900

[engines]
abc bmc3

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/qtab/qtab.f -F rtl/cq/cq.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/env/tn_fv_hwr_sink.sv formal/checkers/tn_tag_life_chk.sv formal/checkers/tn_cq_slot_chk.sv formal/env/tn_cqc_fv.sv --top tn_cqc_fv
prep -top tn_cqc_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
