# Structural checks on the whole design
yosys read_slang -F $::env(TN_TOP_F) -D SYNTHESIS --top tn_top
yosys hierarchy -check -top tn_top
yosys proc
yosys opt_clean

# Combinational loops, undriven and multiply driven nets
yosys check -assert

# The clock gate holds the only intended latch. read_slang flattens the
# design, so the gate's latch is recognised by its source file.
yosys select -assert-none {t:$dlatch} {t:$adlatch} %u {t:$dlatchsr} %u {t:$_DLATCH_*} %u {a:src=*tn_cg.sv*} %d
yosys tee -o elab_stat.txt stat
