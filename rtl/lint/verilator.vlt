`verilator_config
// Every size lives in the package, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/tn_pkg.sv"
// The clock gate's enable latch is the one intended latch in the design
lint_off -rule LATCH -file "*/tn_cg.sv"
// Assertions name the asynchronous reset in disable iff, which Verilator
// counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Bytes 12 to 14 of an SGL descriptor carry nothing we use, and the buffer
// keeps only two flags in them
lint_off -rule UNUSEDSIGNAL -file "*/tn_prp_sgl*.sv" -match "*119:9*"
