[options]
mode cover
depth 22
timeout 900

[engines]
smtbmc yices

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -D TN_FV_ABORT_IDLE -D TN_FV_PIECE_COVER -F rtl/lib/lib.f -F rtl/cmd/cmd.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_tag_life_chk.sv formal/checkers/tn_data_cpl_chk.sv formal/checkers/tn_abort_chk.sv formal/env/tn_cmd_fv.sv --top tn_cmd_fv
prep -top tn_cmd_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
