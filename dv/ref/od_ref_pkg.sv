// od_ref_pkg: SystemVerilog view of the C++ transaction-level reference model
// (dv/ref/od_ref.h) over DPI-C, and the class od_ref_model (od_ref_model.svh) used by the
// scoreboard.
// od_ref_model::step_ev() executes one instruction in program order and returns its
// od_pkg::od_retire_t record, filled per the field comments of od_pkg. The model has no notion
// of time: the scoreboard calls it once per instruction the design retires, passing what the
// design's record says that the model cannot predict: the value read from cycle, mcycle, an
// event counter or mip, the data of a core-local load, and the asynchronous events (interrupt
// entry, overflow trap, tail chain), whose legality the model checks (event_error()).
// Compile after od_pkg and link od_ref*.cc (see doc/refmodel.rst).
package od_ref_pkg;

  // ---------------------------------------------------------------------------------------------
  // DPI-C imports (dv/ref/od_ref_dpi.cc)
  // ---------------------------------------------------------------------------------------------
  import "DPI-C" function chandle od_ref_new(
    input int unsigned itcm_base,
    input int unsigned itcm_bytes,
    input int unsigned xdtcm_base,
    input int unsigned xdtcm_bytes,
    input int unsigned ydtcm_base,
    input int unsigned ydtcm_bytes,
    input int unsigned periph_base,
    input int unsigned periph_bytes,
    input int unsigned boot_pc,
    input int unsigned hart_id
  );
  import "DPI-C" function chandle od_ref_new_opt(
    input int unsigned itcm_base,
    input int unsigned itcm_bytes,
    input int unsigned xdtcm_base,
    input int unsigned xdtcm_bytes,
    input int unsigned ydtcm_base,
    input int unsigned ydtcm_bytes,
    input int unsigned periph_base,
    input int unsigned periph_bytes,
    input int unsigned boot_pc,
    input int unsigned hart_id,
    input int unsigned has_fpu,
    input int unsigned axi_data,
    input int unsigned axi_fetch
  );
  import "DPI-C" function chandle od_ref_new_cfg(
    input int unsigned itcm_base,
    input int unsigned itcm_bytes,
    input int unsigned xdtcm_base,
    input int unsigned xdtcm_bytes,
    input int unsigned ydtcm_base,
    input int unsigned ydtcm_bytes,
    input int unsigned periph_base,
    input int unsigned periph_bytes,
    input int unsigned boot_pc,
    input int unsigned hart_id,
    input int unsigned has_fpu,
    input int unsigned axi_data,
    input int unsigned axi_fetch,
    input int unsigned irq_sources,
    input int unsigned shadow_depth
  );
  import "DPI-C" function int unsigned od_ref_set_pmp_regions(
    input chandle h,
    input int unsigned regions
  );
  import "DPI-C" function void od_ref_free(input chandle h);
  // Cfg.trace_ram_bytes: maps the trace encoder's registers and RAM window (doc/trace.rst)
  import "DPI-C" function void od_ref_set_trace_ram(
    input chandle h,
    input int unsigned bytes
  );
  // Cfg.icache_bytes: the instruction cache's CSRs, registers and event counters (doc/icache.rst)
  import "DPI-C" function void od_ref_set_icache(
    input chandle h,
    input int unsigned bytes
  );
  import "DPI-C" function void od_ref_write_byte(
    input chandle h,
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned od_ref_read_byte(
    input chandle h,
    input int unsigned addr
  );
  import "DPI-C" function void od_ref_step(
    input chandle h,
    input int unsigned dut_csr_rdata
  );
  // events: bit 0 intr_before, bit 1 intr_ovf, bit 2 tail_chain; dut_trap: bit 8 the design's
  // record traps, [5:0] its cause (used for bus errors of AXI loads and fetches only)
  import "DPI-C" function void od_ref_step_ev(
    input chandle h,
    input int unsigned dut_csr_rdata,
    input int unsigned load_rdata,
    input int unsigned events,
    input int unsigned intr_id,
    input int unsigned intr_prio,
    input int unsigned dut_trap,
    input int unsigned dut_tval
  );
  import "DPI-C" function string od_ref_get_event_error(input chandle h);

  // retire record of the last step
  import "DPI-C" function int unsigned od_ref_get_pc(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_raw(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_rvc(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_pred_off(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_trap(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_trap_cause(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_trap_tval(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_intr_before(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_intr_ovf(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_tail_chain(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_intr_id(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_intr_prio(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr_waddr(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr2_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr2_waddr(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_gpr2_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_fpr_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_fpr_waddr(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_fpr_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_fflags_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_fflags_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_acc_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_acc_wdata_lo(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_acc_wdata_hi(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_ar_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_ar_idx(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_ar_wdata(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_xs_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_xs_idx(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_xs_wdata(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_sflag_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_sflag_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_csr_we(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_csr_addr(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_csr_wdata(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_mem_kind(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_mem_addr(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_mem_size(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_mem_wdata(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_mem_rdata(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_next_pc(input chandle h);

  // architectural state
  import "DPI-C" function int unsigned od_ref_get_gpr(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_fpr(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_acc_lo(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_acc_hi(
    input chandle h,
    input int unsigned i
  );
  import "DPI-C" function int unsigned od_ref_get_csr(
    input chandle h,
    input int unsigned addr
  );
  import "DPI-C" function int unsigned od_ref_get_cur_pc(input chandle h);
  import "DPI-C" function int unsigned od_ref_get_priv(input chandle h);
  import "DPI-C" function void od_ref_set_gpr(
    input chandle h,
    input int unsigned i,
    input int unsigned v
  );
  import "DPI-C" function int unsigned od_ref_set_csr(
    input chandle h,
    input int unsigned addr,
    input int unsigned v
  );
  import "DPI-C" function void od_ref_set_fpr(
    input chandle h,
    input int unsigned i,
    input int unsigned v
  );

  // debug port: state writes of a halted core, CSR access rules (0 legal, 1 illegal, 2 either),
  // predictability of a CSR read, memory of 1, 2 or 4 bytes (naturally aligned)
  import "DPI-C" function void od_ref_dbg_write_gpr(
    input chandle h,
    input int unsigned i,
    input int unsigned v
  );
  import "DPI-C" function void od_ref_set_pc(
    input chandle h,
    input int unsigned v
  );
  import "DPI-C" function void od_ref_dbg_write_csr(
    input chandle h,
    input int unsigned addr,
    input int unsigned v
  );
  import "DPI-C" function int unsigned od_ref_dbg_csr_access(
    input chandle h,
    input int unsigned addr,
    input int unsigned write
  );
  import "DPI-C" function int unsigned od_ref_dbg_csr_predicted(
    input chandle h,
    input int unsigned addr
  );
  import "DPI-C" function int unsigned od_ref_dbg_mem_read(
    input chandle h,
    input int unsigned addr,
    input int unsigned bytes
  );
  import "DPI-C" function void od_ref_dbg_mem_write(
    input chandle h,
    input int unsigned addr,
    input int unsigned bytes,
    input int unsigned v
  );
  import "DPI-C" function int unsigned od_ref_get_ss_count(input chandle h);

  // single-precision arithmetic without a model (unit testbenches): result and fflags bits of
  // one operation; an undefined op or an rm above 4 gives 0 and 32'hFFFF_FFFF
  typedef enum int unsigned {
    OD_REF_FP_ADD = 0,
    OD_REF_FP_SUB = 1,
    OD_REF_FP_MUL = 2,
    OD_REF_FP_DIV = 3,
    OD_REF_FP_SQRT = 4,
    OD_REF_FP_MADD = 5,
    OD_REF_FP_MSUB = 6,
    OD_REF_FP_NMSUB = 7,
    OD_REF_FP_NMADD = 8,
    OD_REF_FP_SGNJ = 9,
    OD_REF_FP_SGNJN = 10,
    OD_REF_FP_SGNJX = 11,
    OD_REF_FP_MIN = 12,
    OD_REF_FP_MAX = 13,
    OD_REF_FP_EQ = 14,
    OD_REF_FP_LT = 15,
    OD_REF_FP_LE = 16,
    OD_REF_FP_CLASS = 17,
    OD_REF_FP_CVT_W_S = 18,
    OD_REF_FP_CVT_WU_S = 19,
    OD_REF_FP_CVT_S_W = 20,
    OD_REF_FP_CVT_S_WU = 21
  } od_ref_fp_op_e;
  import "DPI-C" function int unsigned od_ref_fp_result(
    input int unsigned op,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned rm
  );
  import "DPI-C" function int unsigned od_ref_fp_flags(
    input int unsigned op,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned rm
  );
  // BF16 operations (doc/isa.rst, BF16 operations) for unit testbenches: kind 0 BFDOT (a, b
  // packed BF16, c = fd), 1 BFCVT.BF16.S (a low-half single, b high-half single), 2 BFCVT.S.BF16
  // (a[15:0]); an unknown kind or rm gives result 0 and flags 'hFFFFFFFF
  typedef enum int unsigned {
    OD_REF_BF16_DOT = 0,
    OD_REF_BF16_CVT_BF16_S = 1,
    OD_REF_BF16_CVT_S_BF16 = 2
  } od_ref_bf16_op_e;
  import "DPI-C" function int unsigned od_ref_bf16_result(
    input int unsigned kind,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned rm
  );
  import "DPI-C" function int unsigned od_ref_bf16_flags(
    input int unsigned kind,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned rm
  );

  // ---------------------------------------------------------------------------------------------
  // Model handle class
  // ---------------------------------------------------------------------------------------------
  // ---------------------------------------------------------------------------------------------
  // Trace decoder of doc/trace.rst (dv/ref/od_trace_dec.cc): image regions and words, the
  // stream as 64-bit words (lo, hi) or bytes, run (start byte, search for a SYNC), then the
  // decoded items (which: 0 kind, 1 pc, 2 aux, 3 privilege, 4 packet index) and the packet
  // counts by type (od_trc::PType order: PAD BMAP ITGT EXC INT RET CHAIN SYNC OVF HALT RESUME
  // OFF LCTX TS)
  // ---------------------------------------------------------------------------------------------
  import "DPI-C" function chandle od_trc_dec_new();
  import "DPI-C" function void od_trc_dec_free(input chandle h);
  import "DPI-C" function void od_trc_dec_region(
    input chandle h,
    input int unsigned base,
    input int unsigned bytes
  );
  import "DPI-C" function void od_trc_dec_write_word(
    input chandle h,
    input int unsigned addr,
    input int unsigned w
  );
  import "DPI-C" function void od_trc_dec_push_word(
    input chandle h,
    input int unsigned lo,
    input int unsigned hi
  );
  import "DPI-C" function void od_trc_dec_push_byte(
    input chandle h,
    input int unsigned b
  );
  import "DPI-C" function void od_trc_dec_clear(input chandle h);
  import "DPI-C" function int unsigned od_trc_dec_run(
    input chandle h,
    input int unsigned start,
    input int unsigned search
  );
  import "DPI-C" function string od_trc_dec_error(input chandle h);
  import "DPI-C" function int unsigned od_trc_dec_items(input chandle h);
  import "DPI-C" function int unsigned od_trc_dec_item(
    input chandle h,
    input int unsigned i,
    input int unsigned which
  );
  import "DPI-C" function int unsigned od_trc_dec_bytes(input chandle h);
  import "DPI-C" function int unsigned od_trc_dec_count(
    input chandle h,
    input int unsigned ptype
  );
  import "DPI-C" function int unsigned od_trc_dec_start(input chandle h);

  `include "od_ref_model.svh"

endpackage
