[options]
mode cover
depth 20
timeout 900

[engines]
smtbmc yices

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -D TN_FV_HOLD -F rtl/lib/lib.f -F rtl/arb/arb.f formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_arb_turn_chk.sv formal/checkers/tn_arb_hold_chk.sv formal/env/tn_arb_fv.sv --top tn_arb_fv
prep -top tn_arb_fv
async2sync
opt -fast

[files]
rtl ../../../rtl
formal ..
