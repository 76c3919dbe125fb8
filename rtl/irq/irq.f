tn_irq_pkg.sv
tn_irq_coal.sv
tn_irq.sv
