rtl/tcm/od_tcm_bank.sv
rtl/tcm/od_tcm_arb.sv
