../checkers/tn_msg_after_cqe_chk.sv
tn_irq_bind.sv
