[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -Werror=unconnected-port -D FORMAL -D TN_SMALL -F rtl/lib/lib.f -F rtl/irq/irq.f formal/env/tn_fv_hold.sv formal/env/tn_fv_const.sv formal/env/tn_fv_reset.sv formal/env/tn_fv_hwr_sink.sv formal/checkers/tn_msg_after_cqe_chk.sv formal/env/tn_irq_fv.sv --top tn_irq_fv
prep -top tn_irq_fv
async2sync
memory_map
opt -fast

[files]
rtl ../../../rtl
formal ..
