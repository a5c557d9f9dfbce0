# Proof of the TCM SECDED decoder (od_ecc_dec) against the code of doc/tcm.rst (ECC, Code),
# through the checker od_ecc_dec_props instantiated by od_ecc_dec_formal_top: for every data
# word, every single-bit error of its 39-bit code word is corrected (data, ce, syndrome = the
# column), every double-bit error is detected (ue, syndrome), the poisoned word is uncorrectable
# and a disabled check passes the word unchanged. The harness is combinational: a proof of depth
# 1 covers every input (abc pdr proves it without a depth bound).
# Run: sby -f od_ecc_dec.sby (or dv/formal/run.sh for all proofs).
[tasks]
dec

[options]
mode prove
depth 1

[engines]
abc pdr

[script]
read_slang -D FORMAL -f od_ecc_dec.f --top od_ecc_dec_formal_top
prep -top od_ecc_dec_formal_top

[files]
od_ecc_dec.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_tcm_pkg.sv
../../../rtl/tcm/od_ecc_enc.sv
../../../rtl/tcm/od_ecc_dec.sv
od_ecc_dec_props.sv
od_ecc_dec_formal_top.sv
