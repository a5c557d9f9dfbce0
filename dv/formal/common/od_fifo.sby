# Proof of od_fifo: no overflow or underflow, count, order and value of a tracked word,
# fall-through data and output hold, for several depths (powers of two and not) in both modes.
# Run: sby -f od_fifo.sby (or dv/formal/common/run.sh for all proofs).
[tasks]
d1_reg
d1_ft
d2_reg
d3_reg
d3_ft
d4_reg
d4_ft
d5_reg

[options]
mode prove

[engines]
abc pdr

[script]
d1_reg: read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=1 -G FallThrough=0
d1_ft:  read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=1 -G FallThrough=1
d2_reg: read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=2 -G FallThrough=0
d3_reg: read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=3 -G FallThrough=0
d3_ft:  read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=3 -G FallThrough=1
d4_reg: read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=4 -G FallThrough=0
d4_ft:  read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=4 -G FallThrough=1
d5_reg: read_slang -D FORMAL od_fifo.sv od_fifo_props.sv od_fifo_formal_top.sv --top od_fifo_formal_top -G Depth=5 -G FallThrough=0
prep -top od_fifo_formal_top
# Storage as flops: keeps counterexample traces convertible by the witness tools.
memory_map
opt_clean

[files]
../../../rtl/common/od_fifo.sv
od_fifo_props.sv
od_fifo_formal_top.sv
