// DPI-C layer of the reference model for the SystemVerilog scoreboard (dv/ref/od_ref_pkg.sv).
// All arguments are scalars: chandle <-> void*, int unsigned <-> unsigned int. od_ref_step()
// executes one instruction; the od_ref_get_* functions then read fields of its retire record
// (index arguments select mem[i], acc_wdata[i], ar_idx[i]/ar_wdata[i], xs_idx[i]/xs_wdata[i]).
// od_ref_new and od_ref_new_opt return a null handle for a memory map that violates
// od_cfg_check().
// od_ref_fp_result/od_ref_fp_flags give one single-precision operation of od_ref::fp without
// a model handle, for unit testbenches; od_ref_bf16_result/od_ref_bf16_flags one BF16 operation.
#include "od_ref.h"

using od_ref::Model;
using od_ref::Retire;

namespace {

Model* m(void* h) { return static_cast<Model*>(h); }
const Retire& r(void* h) { return static_cast<Model*>(h)->last(); }
unsigned idx2(unsigned i) { return i & 1u; }

// od_ref_pkg::od_ref_fp_op_e repeats the numbering of od_ref::fp::Op.
static_assert(od_ref::fp::NUM_OPS == 22, "od_ref_fp_op_e in od_ref_pkg.sv must match fp::Op");

}  // namespace

extern "C" {

void* od_ref_new(unsigned itcm_base, unsigned itcm_bytes, unsigned xdtcm_base,
                 unsigned xdtcm_bytes, unsigned ydtcm_base, unsigned ydtcm_bytes,
                 unsigned periph_base, unsigned periph_bytes, unsigned boot_pc,
                 unsigned hart_id) {
  od_ref::Config c;
  c.itcm_base = itcm_base;
  c.itcm_bytes = itcm_bytes;
  c.xdtcm_base = xdtcm_base;
  c.xdtcm_bytes = xdtcm_bytes;
  c.ydtcm_base = ydtcm_base;
  c.ydtcm_bytes = ydtcm_bytes;
  c.periph_base = periph_base;
  c.periph_bytes = periph_bytes;
  c.boot_pc = boot_pc;
  c.hart_id = hart_id;
  return od_ref::config_ok(c) ? new Model(c) : nullptr;
}

// Same as od_ref_new with the model options: has_fpu, axi_data, axi_fetch (0 or 1).
void* od_ref_new_opt(unsigned itcm_base, unsigned itcm_bytes, unsigned xdtcm_base,
                     unsigned xdtcm_bytes, unsigned ydtcm_base, unsigned ydtcm_bytes,
                     unsigned periph_base, unsigned periph_bytes, unsigned boot_pc,
                     unsigned hart_id, unsigned has_fpu, unsigned axi_data,
                     unsigned axi_fetch) {
  od_ref::Config c;
  c.itcm_base = itcm_base;
  c.itcm_bytes = itcm_bytes;
  c.xdtcm_base = xdtcm_base;
  c.xdtcm_bytes = xdtcm_bytes;
  c.ydtcm_base = ydtcm_base;
  c.ydtcm_bytes = ydtcm_bytes;
  c.periph_base = periph_base;
  c.periph_bytes = periph_bytes;
  c.boot_pc = boot_pc;
  c.hart_id = hart_id;
  c.has_fpu = has_fpu != 0;
  c.axi_data = axi_data != 0;
  c.axi_fetch = axi_fetch != 0;
  return od_ref::config_ok(c) ? new Model(c) : nullptr;
}

// Same as od_ref_new_opt with the interrupt configuration: external sources (1 to 64) and
// shadow-stack depth (1 to 8).
void* od_ref_new_cfg(unsigned itcm_base, unsigned itcm_bytes, unsigned xdtcm_base,
                     unsigned xdtcm_bytes, unsigned ydtcm_base, unsigned ydtcm_bytes,
                     unsigned periph_base, unsigned periph_bytes, unsigned boot_pc,
                     unsigned hart_id, unsigned has_fpu, unsigned axi_data,
                     unsigned axi_fetch, unsigned irq_sources, unsigned shadow_depth) {
  od_ref::Config c;
  c.itcm_base = itcm_base;
  c.itcm_bytes = itcm_bytes;
  c.xdtcm_base = xdtcm_base;
  c.xdtcm_bytes = xdtcm_bytes;
  c.ydtcm_base = ydtcm_base;
  c.ydtcm_bytes = ydtcm_bytes;
  c.periph_base = periph_base;
  c.periph_bytes = periph_bytes;
  c.boot_pc = boot_pc;
  c.hart_id = hart_id;
  c.has_fpu = has_fpu != 0;
  c.axi_data = axi_data != 0;
  c.axi_fetch = axi_fetch != 0;
  c.irq_sources = irq_sources;
  c.shadow_depth = shadow_depth;
  return od_ref::config_ok(c) ? new Model(c) : nullptr;
}

// Cfg.pmp_regions (1..16) of a new model, before its first step: 1, or 0 when out of range.
unsigned od_ref_set_pmp_regions(void* h, unsigned n) { return m(h)->set_pmp_regions(n) ? 1u : 0u; }

void od_ref_set_trace_ram(void* h, unsigned bytes) { m(h)->set_trace_ram(bytes); }

// Cfg.icache_bytes of a new model, before its first step (0: no instruction cache).
void od_ref_set_icache(void* h, unsigned bytes) { m(h)->set_icache(bytes); }

void od_ref_free(void* h) { delete m(h); }  // null is allowed

void od_ref_write_byte(void* h, unsigned addr, unsigned data) {
  m(h)->write_byte(addr, static_cast<uint8_t>(data));
}
unsigned od_ref_read_byte(void* h, unsigned addr) { return m(h)->read_byte(addr); }

void od_ref_step(void* h, unsigned dut_csr_rdata) { m(h)->step(dut_csr_rdata); }

// One instruction with the design's view: events is a bit set (0 intr_before, 1 intr_ovf,
// 2 tail_chain) with intr_id and intr_prio; load_rdata is the design's load data of a
// core-local load; dut_trap is the design's trap (bit 8 set, cause in [5:0]) with dut_tval,
// for bus errors of AXI loads and fetches.
void od_ref_step_ev(void* h, unsigned dut_csr_rdata, unsigned load_rdata, unsigned events,
                    unsigned intr_id, unsigned intr_prio, unsigned dut_trap,
                    unsigned dut_tval) {
  od_ref::StepIn in;
  in.csr_rdata = dut_csr_rdata;
  in.load_rdata = load_rdata;
  in.intr_before = (events & 1u) != 0;
  in.intr_ovf = (events & 2u) != 0;
  in.tail_chain = (events & 4u) != 0;
  in.intr_id = static_cast<uint8_t>(intr_id & 0x7Fu);
  in.intr_prio = static_cast<uint8_t>(intr_prio & 0xFu);
  in.dut_trap = (dut_trap & 0x100u) != 0;
  in.dut_cause = static_cast<uint8_t>(dut_trap & 0x3Fu);
  in.dut_tval = dut_tval;
  m(h)->step(in);
}

// Violated event rules of the last step, "" when none. Valid until the next step.
const char* od_ref_get_event_error(void* h) { return m(h)->event_error().c_str(); }

// Retire record of the last step
unsigned od_ref_get_pc(void* h) { return r(h).pc; }
unsigned od_ref_get_raw(void* h) { return r(h).raw; }
unsigned od_ref_get_rvc(void* h) { return r(h).rvc; }
unsigned od_ref_get_pred_off(void* h) { return r(h).pred_off; }
unsigned od_ref_get_trap(void* h) { return r(h).trap; }
unsigned od_ref_get_trap_cause(void* h) { return r(h).trap_cause; }
unsigned od_ref_get_trap_tval(void* h) { return r(h).trap_tval; }
unsigned od_ref_get_intr_before(void* h) { return r(h).intr_before; }
unsigned od_ref_get_intr_ovf(void* h) { return r(h).intr_ovf; }
unsigned od_ref_get_tail_chain(void* h) { return r(h).tail_chain; }
unsigned od_ref_get_intr_id(void* h) { return r(h).intr_id; }
unsigned od_ref_get_intr_prio(void* h) { return r(h).intr_prio; }
unsigned od_ref_get_gpr_we(void* h) { return r(h).gpr_we; }
unsigned od_ref_get_gpr_waddr(void* h) { return r(h).gpr_waddr; }
unsigned od_ref_get_gpr_wdata(void* h) { return r(h).gpr_wdata; }
unsigned od_ref_get_gpr2_we(void* h) { return r(h).gpr2_we; }
unsigned od_ref_get_gpr2_waddr(void* h) { return r(h).gpr2_waddr; }
unsigned od_ref_get_gpr2_wdata(void* h) { return r(h).gpr2_wdata; }
unsigned od_ref_get_fpr_we(void* h) { return r(h).fpr_we; }
unsigned od_ref_get_fpr_waddr(void* h) { return r(h).fpr_waddr; }
unsigned od_ref_get_fpr_wdata(void* h) { return r(h).fpr_wdata; }
unsigned od_ref_get_fflags_we(void* h) { return r(h).fflags_we; }
unsigned od_ref_get_fflags_wdata(void* h) { return r(h).fflags_wdata; }
unsigned od_ref_get_acc_we(void* h) { return r(h).acc_we; }
unsigned od_ref_get_acc_wdata_lo(void* h, unsigned i) {
  return static_cast<unsigned>(r(h).acc_wdata[idx2(i)]);
}
unsigned od_ref_get_acc_wdata_hi(void* h, unsigned i) {
  return static_cast<unsigned>(r(h).acc_wdata[idx2(i)] >> 32) & 0xFFu;
}
unsigned od_ref_get_ar_we(void* h) { return r(h).ar_we; }
unsigned od_ref_get_ar_idx(void* h, unsigned i) { return r(h).ar_idx[idx2(i)]; }
unsigned od_ref_get_ar_wdata(void* h, unsigned i) { return r(h).ar_wdata[idx2(i)]; }
unsigned od_ref_get_xs_we(void* h) { return r(h).xs_we; }
unsigned od_ref_get_xs_idx(void* h, unsigned i) {
  return i < od_ref::kXsWr ? r(h).xs_idx[i] : 0u;
}
unsigned od_ref_get_xs_wdata(void* h, unsigned i) {
  return i < od_ref::kXsWr ? r(h).xs_wdata[i] : 0u;
}
unsigned od_ref_get_sflag_we(void* h) { return r(h).sflag_we; }
unsigned od_ref_get_sflag_wdata(void* h) { return r(h).sflag_wdata; }
unsigned od_ref_get_csr_we(void* h) { return r(h).csr_we; }
unsigned od_ref_get_csr_addr(void* h) { return r(h).csr_addr; }
unsigned od_ref_get_csr_wdata(void* h) { return r(h).csr_wdata; }
unsigned od_ref_get_mem_kind(void* h, unsigned i) { return r(h).mem[idx2(i)].kind; }
unsigned od_ref_get_mem_addr(void* h, unsigned i) { return r(h).mem[idx2(i)].addr; }
unsigned od_ref_get_mem_size(void* h, unsigned i) { return r(h).mem[idx2(i)].size; }
unsigned od_ref_get_mem_wdata(void* h, unsigned i) { return r(h).mem[idx2(i)].wdata; }
unsigned od_ref_get_mem_rdata(void* h, unsigned i) { return r(h).mem[idx2(i)].rdata; }
unsigned od_ref_get_next_pc(void* h) { return r(h).next_pc; }

// Architectural state (end-of-test dumps, initial state)
unsigned od_ref_get_gpr(void* h, unsigned i) { return m(h)->gpr(i); }
unsigned od_ref_get_fpr(void* h, unsigned i) { return m(h)->fpr(i); }
unsigned od_ref_get_acc_lo(void* h, unsigned i) { return static_cast<unsigned>(m(h)->acc(i)); }
unsigned od_ref_get_acc_hi(void* h, unsigned i) {
  return static_cast<unsigned>(m(h)->acc(i) >> 32) & 0xFFu;
}
unsigned od_ref_get_csr(void* h, unsigned addr) {
  return m(h)->csr(static_cast<uint16_t>(addr & 0xFFFu));
}
unsigned od_ref_get_cur_pc(void* h) { return m(h)->pc(); }
unsigned od_ref_get_priv(void* h) { return m(h)->priv(); }
void od_ref_set_gpr(void* h, unsigned i, unsigned v) { m(h)->set_gpr(i, v); }
void od_ref_set_fpr(void* h, unsigned i, unsigned v) { m(h)->set_fpr(i, v); }
unsigned od_ref_set_csr(void* h, unsigned addr, unsigned v) {
  return m(h)->set_csr(static_cast<uint16_t>(addr & 0xFFFu), v) ? 1u : 0u;
}

// Debug port (doc/debug.rst): state writes of a halted core and access rules. bytes is 1, 2
// or 4 and addr naturally aligned. od_ref_dbg_csr_access returns 0 legal, 1 illegal, 2 either.
void od_ref_dbg_write_gpr(void* h, unsigned i, unsigned v) { m(h)->dbg_write_gpr(i, v); }
void od_ref_set_pc(void* h, unsigned v) { m(h)->set_pc(v); }
void od_ref_dbg_write_csr(void* h, unsigned addr, unsigned v) {
  m(h)->dbg_write_csr(static_cast<uint16_t>(addr & 0xFFFu), v);
}
unsigned od_ref_dbg_csr_access(void* h, unsigned addr, unsigned write) {
  return m(h)->dbg_csr_access(static_cast<uint16_t>(addr & 0xFFFu), write != 0);
}
unsigned od_ref_dbg_csr_predicted(void* h, unsigned addr) {
  return m(h)->dbg_csr_predicted(static_cast<uint16_t>(addr & 0xFFFu)) ? 1u : 0u;
}
unsigned od_ref_dbg_mem_read(void* h, unsigned addr, unsigned bytes) {
  return m(h)->dbg_mem_read(addr, bytes);
}
void od_ref_dbg_mem_write(void* h, unsigned addr, unsigned bytes, unsigned v) {
  m(h)->dbg_mem_write(addr, bytes, v);
}
unsigned od_ref_get_ss_count(void* h) { return m(h)->ss_count(); }

// Single-precision operation: op is an od_ref::fp::Op code, rm 0..4. Another op or rm gives
// result 0 and flags 0xFFFFFFFF (no valid flag set has bits above 4).
unsigned od_ref_fp_result(unsigned op, unsigned a, unsigned b, unsigned c, unsigned rm) {
  if (op >= od_ref::fp::NUM_OPS || rm > od_ref::fp::RM_RMM) return 0;
  return od_ref::fp::compute(static_cast<od_ref::fp::Op>(op), a, b, c, rm).value;
}
unsigned od_ref_fp_flags(unsigned op, unsigned a, unsigned b, unsigned c, unsigned rm) {
  if (op >= od_ref::fp::NUM_OPS || rm > od_ref::fp::RM_RMM) return 0xFFFFFFFFu;
  return od_ref::fp::compute(static_cast<od_ref::fp::Op>(op), a, b, c, rm).flags;
}

// BF16 operation of od_ref::fp for unit testbenches: kind 0 BFDOT (a, b packed BF16, c = fd),
// 1 BFCVT.BF16.S (a = the single for the low half, b = the one for the high half), 2
// BFCVT.S.BF16 (a[15:0] = the BF16 value); rm 0..4. Another kind or rm gives result 0 and flags
// 0xFFFFFFFF.
namespace {
bool bf16_op(unsigned kind, unsigned a, unsigned b, unsigned c, unsigned rm,
             od_ref::fp::Result& r) {
  if (kind > 2 || rm > od_ref::fp::RM_RMM) return false;
  if (kind == 0) {
    r = od_ref::fp::bfdot(a, b, c, rm);
  } else if (kind == 1) {
    r = od_ref::fp::bf16_pack(a, b, rm);
  } else {
    r = od_ref::fp::bf16_to_s(a & 0xFFFFu);
  }
  return true;
}
}  // namespace
unsigned od_ref_bf16_result(unsigned kind, unsigned a, unsigned b, unsigned c, unsigned rm) {
  od_ref::fp::Result r{0, 0};
  return bf16_op(kind, a, b, c, rm, r) ? r.value : 0u;
}
unsigned od_ref_bf16_flags(unsigned kind, unsigned a, unsigned b, unsigned c, unsigned rm) {
  od_ref::fp::Result r{0, 0};
  return bf16_op(kind, a, b, c, rm, r) ? r.flags : 0xFFFFFFFFu;
}

}  // extern "C"
