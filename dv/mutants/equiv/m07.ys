# eqy cuts at every matched flop, and irq_up_q only matters together with irq_done_q,
# so this proof runs Yosys's own equivalence passes with induction over the whole unit.
# It runs at the TN_SMALL sizes, where the park and info RAMs are small enough for the
# solver. The changed flop and the gates that read it do not depend on any size.
read_slang -D SYNTHESIS -D TN_SMALL -F gold/lib/lib.f -F gold/cq/cq.f --top tn_cq
prep -flatten -top tn_cq
memory_map
opt_clean
rename tn_cq gold
design -stash gold
read_slang -D SYNTHESIS -D TN_SMALL -F gate/lib/lib.f -F gate/cq/cq.f --top tn_cq
prep -flatten -top tn_cq
memory_map
opt_clean
rename tn_cq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# irq_up_q is the flop the mutant changes, so it is left unmatched
equiv_make -blacklist equiv/m07.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 2
equiv_status -assert
