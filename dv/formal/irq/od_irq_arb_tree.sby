# Proof of the interrupt arbitration tree (od_irq_arb_tree) through the checker bound by
# od_irq_arb_tree_bind.sv: stage-A register equal to the group winners, candidate equal to the
# two-step model of doc/irq.rst (Pipeline), candidate ID in range, in both shipped
# configurations. k-induction (smtbmc, depth 4): the stage-A property makes the candidate's
# inductive.
# Run: sby -f od_irq_arb_tree.sby (or dv/formal/run.sh for all proofs).
[tasks]
sensor
npu

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
sensor: read_slang -D FORMAL -f od_irq_arb_tree.f --top od_irq_arb_tree_formal_top -G Sensor=1
npu: read_slang -D FORMAL -f od_irq_arb_tree.f --top od_irq_arb_tree_formal_top -G Sensor=0
prep -top od_irq_arb_tree_formal_top

[files]
od_irq_arb_tree.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/irq/od_irq_pkg.sv
../../../rtl/common/od_lzc.sv
../../../rtl/common/od_arb_fixed.sv
../../../rtl/irq/od_irq_arb_tree.sv
od_irq_arb_tree_props.sv
od_irq_arb_tree_bind.sv
od_irq_arb_tree_formal_top.sv
