# Proof of the TCM bank arbiter (od_tcm_arb) with its two bank controllers (od_tcm_bank, their
# read-modify-write merge, write-back buffer and scrub) through the checker bound by
# od_tcm_arb_bind.sv. Every requester, the limit write, the banks' ECC check enable and the other
# arbiters' starve_o are free. The banks' RAM is od_ram_1p_free.sv: its read word is free in every
# cycle, so every read and merge may see a clean, a corrected (scrub) or an uncorrectable word; an
# over-approximation of the RAM (no property here depends on the data) that leaves the proof
# about 400 state bits instead of some 40,600.
# gnt tasks (OD_FORMAL_GROUP=1): grants exclusive per bank and only to present requests, core
# and fetch grants by their formulas of doc/tcm.rst, so neither in a forced cycle. abc pdr.
# bound tasks (OD_FORMAL_GROUP=2): every slave-port request, reads, full and partial writes,
# granted within max(L, 4) + 1 cycles of its presentation for any limit L != 0, every debug
# request within max(L, 5) + 1 (it enters the arbitration from a register a cycle later) (a
# request at a bank where a candidate waited across a limit write is excused until the bank has
# no candidate waiting). k-induction (smtbmc yices, depth 4) with the checker's lemmas, asserted
# and proved with the bound: the arbiter's wait counters equal the checker's waits saturated at
# the limit, and wait plus the arbiter's need stays within the bound (one above it in a forced
# cycle). PDR did not decide the bound alone within 1,500 s. With the scrub rule removed
# (scrub_hold_o tied to 0 in a copy of the RTL) the induction fails, and a base case of depth 10
# fails from reset at step 4 on the debug request's lemma; before the rule PDR had found a debug
# partial write granted in its sixth cycle at L = 4 (a scrub into the empty bank set busy while
# fill_q was still set).
# Tasks: X DTCM and ITCM (fetch with pairs), sensor-hub sizes.
# Run: sby -f od_tcm_arb.sby (or dv/formal/run.sh for all proofs).
[tasks]
dtcm_gnt_sensor gnt
itcm_gnt_sensor gnt
dtcm_bound_sensor bound
itcm_bound_sensor bound

[options]
mode prove
bound: depth 4

[engines]
gnt: abc pdr
bound: smtbmc yices

[script]
dtcm_bound_sensor: read_slang -D FORMAL -D OD_FORMAL_GROUP=2 -f od_tcm_arb.f --top od_tcm_arb_formal_top -G Sensor=1 -G Itcm=0
itcm_bound_sensor: read_slang -D FORMAL -D OD_FORMAL_GROUP=2 -f od_tcm_arb.f --top od_tcm_arb_formal_top -G Sensor=1 -G Itcm=1
dtcm_gnt_sensor: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_tcm_arb.f --top od_tcm_arb_formal_top -G Sensor=1 -G Itcm=0
itcm_gnt_sensor: read_slang -D FORMAL -D OD_FORMAL_GROUP=1 -f od_tcm_arb.f --top od_tcm_arb_formal_top -G Sensor=1 -G Itcm=1
prep -top od_tcm_arb_formal_top
memory_map
opt_clean

[files]
od_tcm_arb.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_tcm_pkg.sv
../../../rtl/common/od_ram_pkg.sv
od_ram_1p_free.sv
../../../rtl/tcm/od_ecc_enc.sv
../../../rtl/tcm/od_ecc_dec.sv
../../../rtl/tcm/od_tcm_bank.sv
../../../rtl/tcm/od_tcm_arb.sv
od_tcm_arb_props.sv
od_tcm_arb_bind.sv
od_tcm_arb_formal_harness.sv
od_tcm_arb_formal_top.sv
