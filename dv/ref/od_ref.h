// Omaha-DSP transaction-level reference model.
//
// One Model object is one hart: RV32IMC (RV32F behind a constructor flag), Zicsr, Zifencei,
// machine and user modes, precise exceptions and the whole Omaha-DSP extension (doc/isa.rst,
// doc/registers.rst), the interrupt entry and return sequences with the shadow stack and its CSR
// window (doc/trap.rst, Interrupt entry and return) and the access rules of the core-local
// region (doc/irq.rst, Register map). step() executes exactly one instruction in program order
// and returns a Retire record whose fields mirror od_pkg::od_retire_t. The model has no notion of
// time: asynchronous events (interrupt entries, tail chains) and unpredictable read data
// (counters, mip, core-local registers) come from the design's retire record through StepIn, and
// the model checks the events against its own state (event_error()).
// The model is written from the specification only; doc/refmodel.rst describes it.
#ifndef OD_REF_H
#define OD_REF_H

#include <cstdint>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "od_ref_pmp.h"

namespace od_ref {

// Configuration: the memory map of od_pkg::od_cfg_t plus reset inputs and model options.
struct Config {
  uint32_t itcm_base = 0x00000000u;
  uint32_t itcm_bytes = 65536;
  uint32_t xdtcm_base = 0x00020000u;
  uint32_t xdtcm_bytes = 65536;
  uint32_t ydtcm_base = 0x00030000u;
  uint32_t ydtcm_bytes = 65536;
  uint32_t periph_base = 0x00040000u;
  uint32_t periph_bytes = 65536;
  uint32_t boot_pc = 0x00000000u;
  uint32_t hart_id = 0;
  uint32_t irq_sources = 64;  // external interrupt sources N (IDs 0..N-1; N+3 sources in all)
  uint32_t shadow_depth = 4;  // hardware shadow-stack entries
  bool has_fpu = false;    // F present: misa.F, FPRs, fcsr and every RV32F instruction
  bool axi_data = false;   // loads and stores to AXI space succeed (else load/store access fault)
  bool axi_fetch = false;  // instruction fetch from AXI space succeeds (else access fault)
  unsigned pmp_regions = 8;  // Cfg.pmp_regions: implemented PMP entries, 1..16
  // Cfg.trace_ram_bytes: the trace encoder's registers and RAM window in the core-local region
  // (doc/trace.rst); 0 leaves them unmapped
  uint32_t trace_ram_bytes = 0;
  // Cfg.icache_bytes: the instruction cache (doc/icache.rst): its machine CSRs 0x7C8..0x7CD,
  // its core-local registers 0x3200..0x3210 and the event counters 10 to 13; 0: no cache (the
  // CSRs are illegal, the registers fault, the counters read 0)
  uint32_t icache_bytes = 0;
  // Next-release features, on in both shipped configurations (od_pkg: cmac_en, bf16_en).
  bool has_cmac = true;  // complex MAC (custom-3 MAC op4 1011..1101), else illegal
  bool has_bf16 = true;  // BF16 operations (custom-0 f3 = 101, f2 != 0); they also need the FPU
};

// True when the configuration obeys the rules of od_pkg::od_cfg_check() that the model depends
// on: power-of-two region sizes, each base aligned to its size, an ITCM of at least 1 KB (the
// vector table), a core-local region of at least 16 KB (doc/irq.rst, Register map), 1 to 64
// interrupt sources, 1 to 8 shadow-stack entries and 1 to 16 PMP entries. The model assumes it.
inline bool config_ok(const Config& c) {
  const uint32_t sz[4] = {c.itcm_bytes, c.xdtcm_bytes, c.ydtcm_bytes, c.periph_bytes};
  const uint32_t ba[4] = {c.itcm_base, c.xdtcm_base, c.ydtcm_base, c.periph_base};
  for (unsigned i = 0; i < 4; ++i) {
    if (sz[i] == 0 || (sz[i] & (sz[i] - 1u)) != 0 || (ba[i] & (sz[i] - 1u)) != 0) return false;
  }
  if (c.itcm_bytes < 1024 || c.periph_bytes < 16384) return false;
  if (c.irq_sources < 1 || c.irq_sources > 64) return false;
  if (c.shadow_depth < 1 || c.shadow_depth > 8) return false;
  return Pmp::valid_regions(c.pmp_regions);
}

// Extension-state entries of a retire record (od_pkg::NUM_XS_WR).
constexpr unsigned kXsWr = 3;

// Number of words of a shadow-stack entry (od_isa_pkg::SS_WORDS) and of the entry words.
constexpr unsigned kSsWords = 21;

// Memory regions, in the decode order of od_pkg::addr_region().
enum Region : uint8_t { REGION_ITCM = 0, REGION_XDTCM, REGION_YDTCM, REGION_PERIPH, REGION_AXI };

enum MemKind : uint8_t { MEMK_NONE = 0, MEMK_LOAD = 1, MEMK_STORE = 2 };

struct RetireMem {
  uint8_t kind;    // MemKind
  uint32_t addr;
  uint8_t size;    // log2 bytes
  uint32_t wdata;  // store data aligned to bit 0
  uint32_t rdata;  // load data after extension
};

// Mirror of od_pkg::od_retire_t (field comments there are normative).
struct Retire {
  bool valid;
  uint32_t pc;
  uint32_t raw;  // 16-bit instructions in [15:0]
  bool rvc;
  bool pred_off;
  bool trap;
  uint8_t trap_cause;
  uint32_t trap_tval;
  bool intr_before;  // an interrupt entry (or the overflow trap) precedes this instruction
  bool intr_ovf;     // ... and it was the shadow-stack overflow trap (cause 24)
  bool tail_chain;   // this MRET chained into the handler of intr_id
  uint8_t intr_id;   // entered (or chained) source ID
  uint8_t intr_prio; // its priority (written to odlevel)
  bool gpr_we;
  uint8_t gpr_waddr;
  uint32_t gpr_wdata;
  bool gpr2_we;
  uint8_t gpr2_waddr;
  uint32_t gpr2_wdata;
  bool fpr_we;
  uint8_t fpr_waddr;
  uint32_t fpr_wdata;
  bool fflags_we;        // a committed FPU instruction (OP-FP, fused multiply-add)
  uint8_t fflags_wdata;  // the whole fflags after its flags were or'ed in
  uint8_t acc_we;         // mask over the four accumulators
  uint64_t acc_wdata[2];  // 40-bit values; [0] lower written index, [1] upper
  uint8_t ar_we;          // bit i: ar_idx[i]/ar_wdata[i] valid
  uint8_t ar_idx[2];
  uint32_t ar_wdata[2];
  // extension-state writes without a field of their own (od_pkg NUM_XS_WR entries, from 0 up):
  // register by CSR number, value after the write (loop setup, ARWR of m/b/l, LBCTL)
  uint8_t xs_we;          // bit i: xs_idx[i]/xs_wdata[i] valid
  uint16_t xs_idx[3];
  uint32_t xs_wdata[3];
  bool sflag_we;
  uint8_t sflag_wdata;  // whole static flag set after the write
  bool csr_we;
  uint16_t csr_addr;
  uint32_t csr_wdata;  // value read back after the write
  RetireMem mem[2];    // [1] only for the Y half of the dual load
  uint32_t next_pc;
};

// What the design's retire record tells the model about one step: the events the model cannot
// predict (their legality is checked) and the read data that depends on time.
struct StepIn {
  uint32_t csr_rdata = 0;    // value read from cycle, mcycle, an event counter or mip
  uint32_t load_rdata = 0;   // load data of a core-local load (the low bytes of the access size)
  bool intr_before = false;  // an interrupt entry precedes the instruction
  bool intr_ovf = false;     // ... refused for a full shadow stack: overflow trap instead
  bool tail_chain = false;   // the instruction is an MRET that chains into intr_id
  uint8_t intr_id = 0;
  uint8_t intr_prio = 0;
  // The design's trap of the instruction: used only where the model cannot predict it, a bus
  // error on a load from AXI space (load access fault) or on a fetch from AXI space
  // (instruction access fault), accepted when its tval is the model's access address.
  bool dut_trap = false;
  uint8_t dut_cause = 0;
  uint32_t dut_tval = 0;
};

// Sparse byte memory: flat arrays for the three TCMs, 4 KiB pages for every other address
// except the core-local region, which holds device registers and no memory (writes are
// dropped, reads give 0). Unwritten bytes read 0.
class Memory {
 public:
  explicit Memory(const Config& cfg);
  Region region(uint32_t addr) const;
  uint8_t read8(uint32_t addr) const;
  void write8(uint32_t addr, uint8_t data);
  // Naturally aligned accesses of 1, 2 or 4 bytes (never cross a region or page).
  uint32_t read(uint32_t addr, unsigned bytes) const;
  void write(uint32_t addr, unsigned bytes, uint32_t data);

 private:
  static constexpr unsigned kPageBits = 12;
  struct Flat {
    uint32_t base;
    uint32_t mask;  // ~(bytes - 1)
    std::vector<uint8_t> data;
  };
  const uint8_t* ptr(uint32_t addr) const;  // nullptr: unwritten page or core-local region
  uint8_t* wptr(uint32_t addr);              // nullptr: core-local region
  Flat tcm_[3];
  uint32_t periph_base_;
  uint32_t periph_mask_;
  std::unordered_map<uint32_t, std::unique_ptr<uint8_t[]>> pages_;
};

// Single-precision arithmetic of the F extension, bit-exact and computed with integer
// arithmetic only (independent of the host's floating-point unit and its settings). Values are
// IEEE 754 binary32 bit patterns; NaN results are the canonical NaN. Used by the F instructions
// of Model and available to unit testbenches.
namespace fp {

// Operations (a, b, c are rs1, rs2, rs3; integer operands and results are 32-bit patterns).
// The numbering is shared with od_ref_pkg::od_ref_fp_op_e (DPI-C).
enum Op : uint8_t {
  OP_ADD = 0,        // a + b
  OP_SUB = 1,        // a - b
  OP_MUL = 2,        // a * b
  OP_DIV = 3,        // a / b
  OP_SQRT = 4,       // sqrt(a)
  OP_MADD = 5,       // a * b + c, one rounding
  OP_MSUB = 6,       // a * b - c
  OP_NMSUB = 7,      // -(a * b) + c
  OP_NMADD = 8,      // -(a * b) - c
  OP_SGNJ = 9,       // sign injection: sign of b
  OP_SGNJN = 10,     // inverted sign of b
  OP_SGNJX = 11,     // sign of a xor sign of b
  OP_MIN = 12,       // minimumNumber (-0 < +0)
  OP_MAX = 13,       // maximumNumber
  OP_EQ = 14,        // quiet compare: 1 or 0
  OP_LT = 15,        // signaling compare
  OP_LE = 16,        // signaling compare
  OP_CLASS = 17,     // 10-bit class mask
  OP_CVT_W_S = 18,   // float to int32, saturating
  OP_CVT_WU_S = 19,  // float to uint32, saturating
  OP_CVT_S_W = 20,   // int32 to float
  OP_CVT_S_WU = 21,  // uint32 to float
  NUM_OPS
};

// Rounding modes (the rm encoding; 5..7 are not rounding modes).
enum : uint8_t { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

// Accrued exception flags in fflags bit order.
enum : uint8_t { FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_DZ = 8, FLAG_NV = 16 };

constexpr uint32_t kCanonicalNaN = 0x7FC00000u;

struct Result {
  uint32_t value;
  uint8_t flags;  // FLAG_* raised by this operation
};

// rm must be RM_RNE..RM_RMM (it is ignored by the operations that do not round).
Result compute(Op op, uint32_t a, uint32_t b, uint32_t c, unsigned rm);

// BF16 operations (doc/isa.rst, BF16 operations), computed apart from the operations above: the
// exact sum in a wide fixed-point integer and one rounding of their own (od_ref_fp.cc).
// bfdot: c + a.hi * b.hi + a.lo * b.lo (a, b packed BF16, c single), one rounding by rm.
Result bfdot(uint32_t a, uint32_t b, uint32_t c, unsigned rm);
// Two singles rounded to BF16 by rm: {bf16(hi), bf16(lo)}; flags of both conversions.
Result bf16_pack(uint32_t lo, uint32_t hi, unsigned rm);
// One BF16 value (the low 16 bits of h) widened to single: exact, canonical NaN, NV for sNaN.
Result bf16_to_s(uint32_t h);

}  // namespace fp

class Model {
 public:
  enum Priv : uint8_t { PRIV_U = 0, PRIV_M = 3 };
  enum Fs : uint8_t { FS_OFF = 0, FS_INITIAL = 1, FS_CLEAN = 2, FS_DIRTY = 3 };

  explicit Model(const Config& cfg);

  // Test-bench access to memory (program and data loading, end-of-test dumps).
  void write_byte(uint32_t addr, uint8_t data) { mem_.write8(addr, data); }
  uint8_t read_byte(uint32_t addr) const { return mem_.read8(addr); }

  // Executes one instruction, after the interrupt entry that in.intr_before announces. The
  // fields of `in` are used only where the model cannot predict the value: csr_rdata for reads
  // of cycle, mcycle, the event counters and mip, load_rdata for core-local loads, the intr_*
  // and tail_chain fields for the asynchronous events, whose legality is checked, and dut_trap
  // for bus errors of AXI loads and fetches.
  const Retire& step(const StepIn& in);
  // The same without asynchronous events; core-local loads read 0.
  const Retire& step(uint32_t dut_csr_rdata = 0) {
    StepIn in;
    in.csr_rdata = dut_csr_rdata;
    return step(in);
  }
  const Retire& last() const { return r_; }
  // Empty when the events of the last step were legal, else one line per violated rule.
  const std::string& event_error() const { return err_; }

  // State inspection for end-of-test dumps and tests.
  uint32_t pc() const { return pc_; }
  Priv priv() const { return priv_; }
  uint32_t gpr(unsigned i) const { return x_[i & 31]; }
  uint32_t fpr(unsigned i) const { return f_[i & 31]; }
  uint64_t acc(unsigned i) const { return static_cast<uint64_t>(acc_[i & 3]) & kAccMask; }
  // CSR value as a CSR read in machine mode returns it, without side effects; counters give
  // the model's own value; unimplemented numbers give 0.
  uint32_t csr(uint16_t addr) const;

  // Direct state writes for test benches (initial state); they do not retire anything.
  void set_gpr(unsigned i, uint32_t v);
  void set_fpr(unsigned i, uint32_t v) { f_[i & 31] = v; }
  // CSR write with the CSR's write semantics and no access check; false if unimplemented.
  bool set_csr(uint16_t addr, uint32_t v);
  // Debug access of a halted core (doc/debug.rst, Register map; od_ref_dbg.cc): the state
  // writes of the APB debug port, applied between two steps. A GPR write latches the Z and S
  // flags of the value and clears its V flag, like the design's debug write port; x0 ignores
  // it. set_pc sets the next PC (the debug PC): the next step fetches there.
  void dbg_write_gpr(unsigned i, uint32_t v);
  void set_pc(uint32_t v) { pc_ = v; }
  // Legality of a debug CSR access with machine privilege and without the counter-enable
  // check: DBG_CSR_OK or DBG_CSR_ILLEGAL (no such CSR, a write of a read-only number, or
  // fflags, frm or fcsr while mstatus.FS is Off). DBG_CSR_EITHER (the outcome is not fixed) is
  // returned for no CSR today; the code stays for the predictor's interface.
  enum DbgCsr : uint8_t { DBG_CSR_OK = 0, DBG_CSR_ILLEGAL = 1, DBG_CSR_EITHER = 2 };
  DbgCsr dbg_csr_access(uint16_t addr, bool write) const;
  // A debug CSR write: the CSR's write semantics, and a write of fflags, frm or fcsr sets
  // mstatus.FS to Dirty as the CSR instruction does (doc/debug.rst, Register map).
  void dbg_write_csr(uint16_t addr, uint32_t v);
  // True when a debug read of the CSR has a value the model predicts: false for mip and for
  // cycle, mcycle and the event counters 3 to 9 (and their high halves and user shadows),
  // whose values the scoreboard takes from the design.
  bool dbg_csr_predicted(uint16_t addr) const;
  // Naturally aligned memory access of 1, 2 or 4 bytes through the debug port (no access
  // rules: the caller decides the region); writes to the core-local region are dropped.
  uint32_t dbg_mem_read(uint32_t addr, unsigned bytes) const { return mem_.read(addr, bytes); }
  void dbg_mem_write(uint32_t addr, unsigned bytes, uint32_t v) { mem_.write(addr, bytes, v); }
  // Number of implemented PMP entries (1..16); resets the PMP state. False when out of range.
  bool set_pmp_regions(unsigned n);
  const Pmp& pmp() const { return pmp_; }

  // Shadow stack: hardware entries in use, entries spilled, and word w of the entry k places
  // below the top (0 the top).
  unsigned ss_count() const { return static_cast<unsigned>(ss_.size()); }
  unsigned ss_spilled() const { return spilled_; }
  uint32_t ss_word(unsigned k, unsigned w) const;
  // Core-local region: 1 when the word at addr (inside the region) is a register of the map.
  bool periph_mapped(uint32_t addr) const;
  // Trace encoder map: registers and the RAM window (a store there is ignored)
  bool trace_mapped(uint32_t addr, bool store) const;
  void set_trace_ram(uint32_t bytes) { cfg_.trace_ram_bytes = bytes; }
  // Instruction cache size (Cfg.icache_bytes; 0: none), before the first step
  void set_icache(uint32_t bytes) { cfg_.icache_bytes = bytes; }
  // Instruction cache registers of the core-local region (0x3200 .. 0x3210)
  bool icache_mapped(uint32_t addr) const;

  static constexpr uint64_t kAccMask = (1ull << 40) - 1;

 private:
  // Predicate register classes of doc/isa.rst: none (static predicates only), GPR, accumulator.
  enum PredReg : uint8_t { PRED_STATIC_ONLY, PRED_GPR, PRED_ACC };

  // od_ref.cc: step, traps, loops, retire helpers
  void fetch_execute();
  void execute(uint32_t insn, unsigned len);
  void raise(uint8_t cause, uint32_t tval);
  void illegal() { raise(2, raw_); }
  void enter_trap();
  void commit();
  void loop_end_check();
  void wr_gpr(unsigned rd, uint32_t v, bool sat);
  void wr_gpr2(unsigned rd, uint32_t v, bool sat);
  void wr_acc(unsigned idx, int64_t v, bool sat);
  void wr_ar(unsigned slot, unsigned idx, uint32_t v);
  void rec_xs(uint16_t csr, uint32_t v);  // next extension-state entry of the record
  void rec_mem(unsigned slot, MemKind k, uint32_t addr, unsigned bytes, uint32_t wdata,
               uint32_t rdata);
  void jump(uint32_t target);
  // Returns true when the instruction executes; false when it is illegal (trap raised) or
  // predicated off (recorded). Must be called after every field check of the instruction.
  bool predicate(uint32_t insn, PredReg kind, unsigned reg);
  int eval_pred(uint32_t insn, PredReg kind, unsigned reg);  // 1, 0, or -1 (illegal)

  // od_ref_mem.cc: data access checks, load data (memory or the design's core-local data)
  int data_fault(uint32_t addr, unsigned bytes, bool store) const;  // -1 or exception code
  bool pmp_allows(uint32_t addr, unsigned bytes, Pmp::Access acc) const;  // current privilege
  bool fetch16(uint32_t addr, uint32_t& half) const;
  uint32_t load(uint32_t addr, unsigned bytes) const;
  void store_periph(uint32_t addr, uint32_t data);
  // od_ref_ecc.cc: SECDED error state of the TCM words (doc/tcm.rst, ECC), as far as the
  // model sees it: the ECC registers written by stores, the injection applied to the next core
  // store (or initialization) of the selected bank, the flip mask of every 32-bit word, loads and
  // fetches of uncorrectable words, the data of reads with the check disabled.
  void store_mem(uint32_t addr, unsigned bytes, uint32_t d);  // core store into memory
  bool ecc_locate(uint32_t addr, unsigned& tcm, unsigned& bank, unsigned& half) const;
  // the word of addr is checked and uncorrectable (no lookup while no word holds an error)
  bool ecc_ue(uint32_t addr) const { return !ecc_flip_.empty() && ecc_ue_word(addr); }
  bool ecc_ue_word(uint32_t addr) const;
  // memory data as the requester sees it
  uint32_t ecc_read(uint32_t addr, unsigned bytes) const {
    return ecc_flip_.empty() ? mem_.read(addr, bytes) : ecc_read_word(addr, bytes);
  }
  uint32_t ecc_read_word(uint32_t addr, unsigned bytes) const;
  void ecc_store_periph(uint32_t off, uint32_t data);
  bool ecc_periph_load(uint32_t off, uint32_t& word) const;  // false: the design's value
  // 32-bit loads (doc/isa.rst, 32-bit loads in the DTCMs): access address a, upper-halfword
  // address a2. In a DTCM the halfwords at a and a2 are read; elsewhere the word at a.
  static bool is_dtcm(Region rg) { return rg == REGION_XDTCM || rg == REGION_YDTCM; }
  bool ld32_misaligned(uint32_t a, uint32_t a2) const;
  bool ld32_pmp_allows(uint32_t a, uint32_t a2) const;
  int ld32_fault(uint32_t a, uint32_t a2) const;  // -1 or exception code (mtval is a)
  uint32_t ld32(uint32_t a, uint32_t a2) const;    // data of a load that passed ld32_fault()

  // od_ref_irq.cc: interrupt entry and return, shadow stack, its CSRs
  struct SsEntry {
    uint32_t w[kSsWords];
  };
  void interrupt_entry(const StepIn& in);
  void exec_mret();
  void mret_standard();
  void ss_pop();
  void ss_chain();
  bool class_enabled(unsigned id) const;
  bool in_service(unsigned id, bool skip_top) const;
  uint32_t vector(unsigned id) const;
  void event_fail(const char* fmt, ...);
  void ss_ctl_write(uint32_t v);
  static uint32_t ss_mask(unsigned w);
  uint32_t status_word(unsigned id) const;

  // od_ref_rvc.cc: RVC expansion (0: reserved or not implemented)
  uint32_t expand_rvc(uint32_t c) const;

  // od_ref_base.cc: RV32IM and system
  void exec_op_imm(uint32_t in);
  void exec_op(uint32_t in);
  void exec_load(uint32_t in);
  void exec_store(uint32_t in);
  void exec_branch(uint32_t in);
  void exec_misc_mem(uint32_t in);
  void exec_system(uint32_t in);

  // od_ref_fp.cc: F loads and stores, OP-FP, fused multiply-add
  void exec_load_fp(uint32_t in);
  void exec_store_fp(uint32_t in);
  void exec_op_fp(uint32_t in);
  void exec_fma(uint32_t in);
  int fp_rm(uint32_t in) const;  // rounding mode of the rm field (dynamic: frm), -1 reserved
  bool fp_enabled() const { return cfg_.has_fpu && fs_ != FS_OFF; }  // F legal (FS not Off)
  void wr_fpr(unsigned rd, uint32_t v);
  void fpu_done(uint8_t flags);  // accrues the flags of an FPU instruction, records, dirties FS
  void exec_bf16(uint32_t in);   // custom-0 f3 = 101, f2 = 01, 10, 11

  // od_ref_csr.cc
  void exec_csr(uint32_t in);
  bool csr_exists(uint16_t a) const;
  bool csr_counter_blocked(uint16_t a) const;  // user-mode read denied by mcounteren
  bool csr_takes_dut_value(uint16_t a) const;
  // event counters 3 .. 2 + n_hpm() are implemented; their enable and inhibit bits
  unsigned n_hpm() const;
  uint32_t counter_mask() const;
  uint32_t csr_write(uint16_t a, uint32_t v);  // returns the value read back after the write

  // od_ref_simd.cc: custom-0
  void exec_simd(uint32_t in);

  // od_ref_agu.cc: address registers, custom-1, custom-2, address-register control
  uint32_t upd(unsigned ar, uint32_t a, uint32_t step) const;
  void exec_dual_load(uint32_t in);
  void exec_ar_mem(uint32_t in);
  void exec_ar_ctl(uint32_t in);

  // od_ref_ctrl.cc: custom-3 dispatch, compare, flag logic, BRF, loop setup
  void exec_custom3(uint32_t in);
  void exec_cmp(uint32_t in);
  void exec_flog(uint32_t in);
  void exec_brf(uint32_t in);
  void exec_lpsetup(uint32_t in, bool imm_form);

  // od_ref_mac.cc: MAC, complex MAC and accumulator operations
  void exec_mac(uint32_t in);
  void exec_cmac(uint32_t in);
  void exec_acc(uint32_t in);

  Config cfg_;
  Memory mem_;
  Pmp pmp_;

  // Architectural state
  uint32_t pc_;
  Priv priv_;
  uint32_t x_[32];
  uint32_t gprsat_;  // bit i: V flag of x[i]
  uint32_t gprz_;    // bit i: Z flag of x[i], latched with every write (bit 0 is 1)
  uint32_t gprs_;    // bit i: S flag of x[i], latched with every write (bit 0 is 0)
  uint32_t f_[32];
  uint32_t fflags_;
  uint32_t frm_;
  int64_t acc_[4];   // 40-bit two's-complement values kept sign-extended
  uint32_t accsat_;  // bit i: V flag of acc i
  uint32_t sflags_;  // f7..f0
  uint32_t ar_a_[8];
  uint32_t ar_m_[8];
  uint32_t ar_b_[8];
  uint32_t ar_l_[8];
  uint32_t armode_;  // bit i: bit-reversed update of a[i]
  uint32_t lb_lock_;
  uint32_t lp_start_[2];
  uint32_t lp_end_[2];
  uint32_t lp_count_[2];
  uint32_t mstatus_;  // MIE, MPIE, MPP (FS is fs_)
  uint32_t fs_;       // mstatus.FS: 0 Off, 1 Initial, 2 Clean, 3 Dirty (0 without the FPU)
  uint32_t mie_;
  uint32_t mtvec_;
  uint32_t mscratch_;
  uint32_t mepc_;
  uint32_t mcause_;
  uint32_t mtval_;
  uint32_t mcounteren_;
  uint32_t mcountinhibit_;
  uint32_t odcfg_;
  uint64_t mcycle_;
  uint64_t minstret_;
  uint64_t mhpm_[11];  // mhpmcounter3..9, and 10..13 with the instruction cache
  // Instruction cache (doc/icache.rst): the software fields of odicctl, odicncb, odicncm and
  // the ICINJ fields [4:1]
  uint32_t icctl_;
  uint32_t icncb_;
  uint32_t icncm_;
  uint32_t icinj_sel_;
  // Interrupt level, threshold, vector table and shadow stack (doc/trap.rst, Shadow stack)
  uint32_t odlevel_;
  uint32_t odthresh_;
  uint32_t odvtab_;
  uint32_t odssidx_;
  bool exc_;                          // odssctl.EXC
  uint32_t spilled_;                  // odssctl spilled count (saturates at 255)
  std::vector<SsEntry> ss_;           // hardware entries, [0] the oldest
  SsEntry staging_;                   // written through odssdata, inserted by FILL
  std::vector<uint8_t> spilled_ids_;  // IDs of the spilled entries, most recent last
  uint32_t msip_;                     // core-local MSIP [0]
  // ECC (od_ref_ecc.cc)
  uint32_t ecc_ctrl_;     // ECCCTRL [2:0] check enables
  bool ecc_inj_arm_;      // ECCINJ.ARM as the model's own stores use it
  uint32_t ecc_written_;  // [0] ECCINJ, [1] ECCINJLO, [2] ECCINJHI written by the program
  uint32_t ecc_inj_sel_;  // ECCINJ [4:1]: TCM, bank, half
  uint32_t ecc_inj_lo_;   // ECCINJLO
  uint32_t ecc_inj_hi_;   // ECCINJHI [6:0]
  // word address -> stored bits XOR the code word; mutable: a checked read scrubs (below)
  mutable std::unordered_map<uint32_t, uint64_t> ecc_flip_;

  // Per-step working state
  Retire r_;
  uint32_t raw_;
  uint32_t len_;
  uint32_t next_pc_;
  uint32_t dut_csr_rdata_;
  StepIn in_;        // the design's view of this step
  std::string err_;  // violated event rules of this step
  bool trap_;
  bool taken_;       // taken control transfer (no loop-end action)
  uint8_t cause_;
  uint32_t tval_;
  bool inhibit_ir_;          // mcountinhibit.IR before the instruction
  uint64_t instret_start_;   // minstret before the instruction
  bool instret_wr_lo_;
  bool instret_wr_hi_;
  uint32_t instret_wval_lo_;
  uint32_t instret_wval_hi_;
};

}  // namespace od_ref

#endif  // OD_REF_H
