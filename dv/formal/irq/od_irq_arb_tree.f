// Sources of the od_irq_arb_tree proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_irq_pkg.sv
od_lzc.sv
od_arb_fixed.sv
od_irq_arb_tree.sv
od_irq_arb_tree_props.sv
od_irq_arb_tree_bind.sv
od_irq_arb_tree_formal_top.sv
