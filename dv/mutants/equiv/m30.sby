[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -F gold/lib/lib.f -F gold/prp/prp.f -v gate=gate/prp/tn_prp_list.sv -v gate=gate/prp/tn_prp_rtab.sv tn_prp_list_miter.sv --top tn_prp_list_equiv
prep -top tn_prp_list_miter
async2sync
memory_map
opt -fast

[files]
gold ../gold
gate ../gate
tn_prp_list_miter.sv
