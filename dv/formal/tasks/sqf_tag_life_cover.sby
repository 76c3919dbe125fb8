[options]
mode cover
depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/sqf/sqf.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/checkers/tn_tag_life_chk.sv formal/env/tn_sqf_fv.sv --top tn_sqf_fv
prep -top tn_sqf_fv
async2sync
memory_map
opt -fast
# Cut away the SQE payload bits that no property reads, which the buffer
# RAMs would otherwise hand to the solver
splitcells
opt -fast

[files]
rtl ../../../rtl
formal ..
