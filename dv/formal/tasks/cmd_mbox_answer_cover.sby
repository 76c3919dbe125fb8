[options]
mode cover
depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/cmd/cmd.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_mbox_answer_chk.sv formal/env/tn_mbox_fv.sv --top tn_mbox_fv
prep -top tn_mbox_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
