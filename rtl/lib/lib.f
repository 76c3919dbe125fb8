+incdir+../include
../pkg/tn_pkg.sv
tn_ram_1r1w.sv
tn_ram_1rw.sv
tn_cg.sv
tn_sync.sv
tn_rst_sync.sv
tn_fifo.sv
tn_ram_fifo.sv
