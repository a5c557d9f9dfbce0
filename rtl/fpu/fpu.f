rtl/fpu/od_fpu_pkg.sv
rtl/fpu/od_fpu_classify.sv
rtl/fpu/od_fma.sv
rtl/fpu/od_fpu_round.sv
rtl/fpu/od_fpu_cvt.sv
rtl/fpu/od_fpu_cmp.sv
rtl/fpu/od_fpu_bfcvt.sv
rtl/fpu/od_fpu_bfdot.sv
rtl/fpu/od_fdivsqrt.sv
rtl/fpu/od_fpu.sv
