rtl/irq/od_irq_pkg.sv
rtl/irq/od_irq_src.sv
rtl/irq/od_irq_arb_tree.sv
rtl/irq/od_mtimer.sv
rtl/irq/od_irq_regs.sv
rtl/irq/od_irq_ctrl.sv
