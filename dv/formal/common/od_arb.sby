# Proof of od_arb_rr (one-hot grant, grant implies request, work conservation, index, fairness
# bound of N-1 accepted grants to others) and od_arb_fixed (the same without fairness, plus fixed
# priority), for several N.
# Run: sby -f od_arb.sby (or dv/formal/common/run.sh for all proofs).
[tasks]
rr_n1 rr
rr_n2 rr
rr_n3 rr
rr_n4 rr
rr_n5 rr
rr_n8 rr
fixed_n1 fixed
fixed_n3 fixed
fixed_n4 fixed
fixed_n8 fixed

[options]
mode prove

[engines]
abc pdr

[script]
rr_n1: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=1
rr_n2: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=2
rr_n3: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=3
rr_n4: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=4
rr_n5: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=5
rr_n8: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_rr.sv od_arb_props.sv od_arb_rr_formal_top.sv --top od_arb_rr_formal_top -G N=8
fixed_n1: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_props.sv od_arb_fixed_formal_top.sv --top od_arb_fixed_formal_top -G N=1
fixed_n3: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_props.sv od_arb_fixed_formal_top.sv --top od_arb_fixed_formal_top -G N=3
fixed_n4: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_props.sv od_arb_fixed_formal_top.sv --top od_arb_fixed_formal_top -G N=4
fixed_n8: read_slang -D FORMAL od_lzc.sv od_arb_fixed.sv od_arb_props.sv od_arb_fixed_formal_top.sv --top od_arb_fixed_formal_top -G N=8
rr: prep -top od_arb_rr_formal_top
fixed: prep -top od_arb_fixed_formal_top

[files]
../../../rtl/common/od_lzc.sv
../../../rtl/common/od_arb_fixed.sv
../../../rtl/common/od_arb_rr.sv
od_arb_props.sv
od_arb_rr_formal_top.sv
od_arb_fixed_formal_top.sv
