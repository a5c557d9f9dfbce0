// od_pkg: configuration struct, shipped configurations, memory map and the typed interfaces
// between the units of the Omaha-DSP core complex.
// Function: shared definitions only; no logic. Every module takes one parameter of type od_cfg_t
// and checks the fields it uses at elaboration. Interface structs are documented in
// doc/interfaces.rst; their valid bits follow the handshake stated beside each struct.
package od_pkg;

  // ---------------------------------------------------------------------------------------------
  // Architectural widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 32;
  localparam int unsigned FETCH_W = 64;  // fetch line width in bits
  localparam int unsigned FETCH_HW = 4;  // halfwords per fetch line
  localparam int unsigned NUM_GPR = 32;
  localparam int unsigned NUM_FPR = 32;
  localparam int unsigned NUM_ACC = 4;
  localparam int unsigned ACC_W = 40;  // 8 guard bits over Q31
  localparam int unsigned NUM_AR = 8;  // address registers (each with m, b, l)
  localparam int unsigned NUM_SFLAG = 8;  // static flags of the branch file
  localparam int unsigned NUM_HWLOOP = 2;
  localparam int unsigned NUM_SLOT = 2;
  localparam int unsigned DIV_CYCLES = 34;  // fixed E1 occupancy of DIV/DIVU/REM/REMU

  typedef logic [XLEN-1:0] word_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [4:0] reg_idx_t;
  typedef logic [1:0] acc_idx_t;
  typedef logic [2:0] ar_idx_t;
  typedef logic [2:0] sflag_idx_t;
  typedef logic [31:3] line_addr_t;  // address of an aligned 64-bit fetch line

  // ---------------------------------------------------------------------------------------------
  // Configuration struct. All sizes in bytes or entries. Fields are checked at elaboration by
  // od_cfg_check() (called from od_dsp_top) and by each unit for the fields it uses.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned itcm_bytes;  // ITCM size, two 64-bit banks interleaved on the line address
    int unsigned xdtcm_bytes;  // X DTCM size, two 32-bit banks interleaved on the word address
    int unsigned ydtcm_bytes;  // Y DTCM size, two 32-bit banks interleaved on the word address
    logic [31:0] itcm_base;  // each base aligned to its region size
    logic [31:0] xdtcm_base;
    logic [31:0] ydtcm_base;
    logic [31:0] periph_base;  // core-local peripheral region
    int unsigned periph_bytes;
    int unsigned lb_lines;  // loop buffer lines (one 64-bit fetch line each)
    int unsigned lb_ways;  // loop buffer associativity
    int unsigned btb_entries;
    int unsigned bht_entries;  // bimodal 2-bit counters
    int unsigned ras_entries;  // return stack
    int unsigned irq_sources;  // external interrupt sources
    int unsigned shadow_depth;  // hardware shadow-stack entries
    int unsigned pmp_regions;
    int unsigned num_breakpoints;
    int unsigned num_watchpoints;
    int unsigned axim_rd_outstanding;
    int unsigned axim_wr_outstanding;
    int unsigned axis_outstanding;  // AXI slave transactions outstanding
    int unsigned fq_lines;  // fetch-queue lines
    int unsigned sb_entries;  // store-buffer entries
    // Next-release features (doc/architecture.rst, Next release). Each is on in both shipped
    // configurations; a unit that implements one checks its field at elaboration.
    logic ecc_en;  // SECDED (39,32) on the ITCM, X and Y DTCM (doc/tcm.rst, ECC)
    int unsigned icache_bytes;  // instruction cache size (2 ways, 32-byte lines; doc/icache.rst)
    int unsigned icache_ways;  // instruction cache associativity (2)
    int unsigned trace_ram_bytes;  // trace encoder's on-chip trace RAM (doc/trace.rst)
    logic cmac_en;  // complex multiply-accumulate in the MAC unit (doc/mac.rst)
    logic bf16_en;  // BF16 dot product and conversions in the FPU (doc/fpu.rst)
  } od_cfg_t;

  localparam od_cfg_t OD_CFG_NPU_CONTROL = '{
      itcm_bytes: 32'd65536,
      xdtcm_bytes: 32'd65536,
      ydtcm_bytes: 32'd65536,
      itcm_base: 32'h0000_0000,
      xdtcm_base: 32'h0002_0000,
      ydtcm_base: 32'h0003_0000,
      periph_base: 32'h0004_0000,
      periph_bytes: 32'd65536,
      lb_lines: 32'd32,
      lb_ways: 32'd4,
      btb_entries: 32'd64,
      bht_entries: 32'd512,
      ras_entries: 32'd4,
      irq_sources: 32'd64,
      shadow_depth: 32'd4,
      pmp_regions: 32'd8,
      num_breakpoints: 32'd4,
      num_watchpoints: 32'd2,
      axim_rd_outstanding: 32'd4,
      axim_wr_outstanding: 32'd4,
      axis_outstanding: 32'd4,
      fq_lines: 32'd4,
      sb_entries: 32'd4,
      ecc_en: 1'b1,
      icache_bytes: 32'd16384,
      icache_ways: 32'd2,
      trace_ram_bytes: 32'd8192,
      cmac_en: 1'b1,
      bf16_en: 1'b1
  };

  localparam od_cfg_t OD_CFG_SENSOR_HUB = '{
      itcm_bytes: 32'd8192,
      xdtcm_bytes: 32'd4096,
      ydtcm_bytes: 32'd4096,
      itcm_base: 32'h0000_0000,
      xdtcm_base: 32'h0002_0000,
      ydtcm_base: 32'h0003_0000,
      periph_base: 32'h0004_0000,
      periph_bytes: 32'd65536,
      lb_lines: 32'd8,
      lb_ways: 32'd2,
      btb_entries: 32'd8,
      bht_entries: 32'd64,
      ras_entries: 32'd2,
      irq_sources: 32'd16,
      shadow_depth: 32'd2,
      pmp_regions: 32'd4,
      num_breakpoints: 32'd2,
      num_watchpoints: 32'd1,
      axim_rd_outstanding: 32'd2,
      axim_wr_outstanding: 32'd2,
      axis_outstanding: 32'd2,
      fq_lines: 32'd4,
      sb_entries: 32'd4,
      ecc_en: 1'b1,
      icache_bytes: 32'd4096,
      icache_ways: 32'd2,
      trace_ram_bytes: 32'd1024,
      cmac_en: 1'b1,
      bf16_en: 1'b1
  };

  function automatic bit is_pow2(int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  function automatic bit aligned_to(logic [31:0] base, int unsigned size);
    return (base & (size - 1)) == 0;
  endfunction

  // Returns 1 when every field of the configuration is legal. od_dsp_top calls it in an
  // elaboration-time check; units check the fields they index with in their own generate checks.
  function automatic bit od_cfg_check(od_cfg_t c);
    bit ok;
    ok = 1'b1;
    ok &= is_pow2(c.itcm_bytes) && (c.itcm_bytes >= 32'd1024) && (c.itcm_bytes <= 32'd131072);
    ok &= is_pow2(c.xdtcm_bytes) && (c.xdtcm_bytes >= 32'd512) && (c.xdtcm_bytes <= 32'd65536);
    ok &= is_pow2(c.ydtcm_bytes) && (c.ydtcm_bytes >= 32'd512) && (c.ydtcm_bytes <= 32'd65536);
    ok &= aligned_to(c.itcm_base, c.itcm_bytes);
    ok &= aligned_to(c.xdtcm_base, c.xdtcm_bytes);
    ok &= aligned_to(c.ydtcm_base, c.ydtcm_bytes);
    ok &= is_pow2(c.periph_bytes) && aligned_to(c.periph_base, c.periph_bytes);
    ok &= is_pow2(c.lb_lines) && is_pow2(c.lb_ways) && (c.lb_ways <= c.lb_lines);
    ok &= (c.lb_lines >= 32'd2) && (c.lb_lines <= 32'd64);
    ok &= is_pow2(c.btb_entries) && (c.btb_entries >= 32'd2) && (c.btb_entries <= 32'd256);
    ok &= is_pow2(c.bht_entries) && (c.bht_entries >= 32'd16) && (c.bht_entries <= 32'd4096);
    ok &= (c.ras_entries >= 32'd1) && (c.ras_entries <= 32'd16);
    ok &= (c.irq_sources >= 32'd1) && (c.irq_sources <= 32'd64);
    ok &= (c.shadow_depth >= 32'd1) && (c.shadow_depth <= 32'd8);
    ok &= (c.pmp_regions <= 32'd16);
    ok &= (c.num_breakpoints <= 32'd4) && (c.num_watchpoints <= 32'd2);
    ok &= (c.axim_rd_outstanding >= 32'd1) && (c.axim_rd_outstanding <= 32'd8);
    ok &= (c.axim_wr_outstanding >= 32'd1) && (c.axim_wr_outstanding <= 32'd8);
    ok &= (c.axis_outstanding >= 32'd1) && (c.axis_outstanding <= 32'd8);
    ok &= (c.fq_lines == 32'd4);
    ok &= is_pow2(c.sb_entries) && (c.sb_entries >= 32'd2) && (c.sb_entries <= 32'd8);
    ok &= is_pow2(c.icache_bytes) && (c.icache_bytes >= 32'd2048) && (c.icache_bytes <= 32'd65536);
    ok &= (c.icache_ways == 32'd2);
    ok &= is_pow2(c.trace_ram_bytes) && (c.trace_ram_bytes >= 32'd512);
    ok &= (c.trace_ram_bytes <= 32'd65536);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Memory regions (decode of a 32-bit address against the configuration)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REGION_ITCM   = 3'd0,
    REGION_XDTCM  = 3'd1,
    REGION_YDTCM  = 3'd2,
    REGION_PERIPH = 3'd3,
    REGION_AXI    = 3'd4
  } od_region_e;

  function automatic od_region_e addr_region(od_cfg_t c, logic [31:0] a);
    if ((a & ~(c.itcm_bytes - 1)) == c.itcm_base) return REGION_ITCM;
    if ((a & ~(c.xdtcm_bytes - 1)) == c.xdtcm_base) return REGION_XDTCM;
    if ((a & ~(c.ydtcm_bytes - 1)) == c.ydtcm_base) return REGION_YDTCM;
    if ((a & ~(c.periph_bytes - 1)) == c.periph_base) return REGION_PERIPH;
    return REGION_AXI;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fetch line-request interface (fetch to BIU, later the instruction cache). Valid/ready on the
  // request; responses return in request order, one per request, with valid only (the requester
  // never issues more requests than it has queue room for).
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    line_addr_t addr;   // the fetch line read (the critical one of a burst)
    logic       burst;  // 1: 4-beat wrapping line fill of the instruction cache; 0: one beat
  } od_line_req_t;

  typedef struct packed {
    logic               valid;
    logic [FETCH_W-1:0] data;
    logic               err;    // bus error: instruction access fault if an instruction commits
  } od_line_rsp_t;

  // Instruction cache ports (doc/icache.rst, Interfaces). Fetch to cache: the line-request
  // interface with the pair bit (the next fetch line as well); the cache answers in request order
  // with both lines of a pair, and a kill discards every request accepted before it. Cache to
  // BIU: od_line_req_t above (a burst or a single read), answered with one od_line_rsp_t per
  // beat, in issue order.
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    logic       pair;   // read addr + 1 as well (the second line of a pair)
  } od_ic_req_t;

  typedef struct packed {
    logic               valid;
    logic [FETCH_W-1:0] data;
    logic               err;    // bus error on this line
    logic [FETCH_W-1:0] data2;  // second line of a pair
    logic               err2;
  } od_ic_rsp_t;

  // ITCM fetch port (fetch to TCM arbiter). req in F1 with the line address; gnt is a function of
  // registered arbiter state only; rdata is valid in the cycle after a granted request (F2).
  // A pair reads line addr and line addr2 = addr + 1 (the other bank) under the one grant.
  typedef struct packed {
    logic       req;
    line_addr_t addr;
    logic       lb_hit;   // the loop buffer holds the line: arbitrate as a read, read no bank
    logic       pair;     // read addr2 from the other bank as well
    line_addr_t addr2;    // second line of a pair (addr + 1)
    logic       lb_hit2;  // the loop buffer holds the second line: read neither bank for it
  } od_itcm_fetch_req_t;

  typedef struct packed {
    logic               gnt;
    logic [FETCH_W-1:0] rdata;   // line addr
    logic [FETCH_W-1:0] rdata2;  // line addr2 of a pair
    logic [1:0]         err;     // [k]: 32-bit word k of line addr is uncorrectable (ECC)
    logic [1:0]         err2;    // the same for line addr2
  } od_itcm_fetch_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Align to decode: one instruction of the two-instruction bundle. inst[0] is the older.
  // The align unit presents up to two; decode returns how many it consumed (0, 1 or 2, oldest
  // first) in the same cycle.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FETCH_OK       = 2'd0,
    FETCH_ACCESS   = 2'd1,  // instruction access fault (bus error or PMP)
    FETCH_MISALIGN = 2'd2   // reserved: with C, targets are always halfword aligned
  } od_fetch_fault_e;

  typedef enum logic [2:0] {
    CF_NONE   = 3'd0,
    CF_BRANCH = 3'd1,  // conditional (RV branch or branch on flag)
    CF_JAL    = 3'd2,  // direct jump, no link
    CF_JALR   = 3'd3,  // indirect jump, no link
    CF_CALL   = 3'd4,  // jal/jalr with rd = x1 or x5
    CF_RET    = 3'd5   // jalr x0, 0(x1 or x5)
  } od_cf_kind_e;

  typedef struct packed {
    logic            valid;
    logic [31:0]     pc;
    logic [31:0]     instr;        // 32-bit form (RVC expanded)
    logic [31:0]     raw;          // original bits; upper half zero for RVC
    logic            rvc;          // 16-bit instruction
    logic            pred_taken;   // fetch predicted taken (branch, jump or loop back edge)
    logic [31:0]     pred_target;  // predicted next PC when pred_taken
    od_fetch_fault_e fault;
    logic            fault_upper;  // fault was on the second line of a straddling instruction
    logic [1:0]      loop_end;     // hardware-loop back edge taken after this instruction (L1,L0)
  } od_inst_t;

  typedef od_inst_t [NUM_SLOT-1:0] od_bundle_t;

  // ---------------------------------------------------------------------------------------------
  // Redirect and branch-prediction update (E1 and trap unit to fetch)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REDIR_MISPREDICT = 3'd0,  // E1 branch resolution
    REDIR_TRAP       = 3'd1,  // exception or interrupt entry
    REDIR_XRET       = 3'd2,  // MRET or interrupt return
    REDIR_FENCEI     = 3'd3,  // FENCE.I and other refetch after serialization
    REDIR_DEBUG      = 3'd4,
    REDIR_LOOP       = 3'd5,  // loop setup with count zero skips the body
    REDIR_VECTOR     = 3'd6   // interrupt entry: pc is the vector-table entry to read
  } od_redir_cause_e;

  typedef struct packed {
    logic            valid;
    logic [31:0]     pc;
    od_redir_cause_e cause;
  } od_redirect_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] pc;          // address of the control-flow instruction
    logic        rvc;
    od_cf_kind_e kind;
    logic        taken;
    logic [31:0] target;
    logic        mispredict;
  } od_bp_update_t;

  // ---------------------------------------------------------------------------------------------
  // Execute-unit operations (decode to the integer pipes)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [5:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND,
    ALU_PASSB,    // LUI, moves
    // packed SIMD (doc/isa.rst, SIMD ALU operations)
    ALU_ADD16,
    ALU_SUB16,
    ALU_ADDS16,
    ALU_SUBS16,
    ALU_ADD8,
    ALU_SUB8,
    ALU_ADDS8,
    ALU_SUBS8,
    ALU_MIN16,
    ALU_MAX16,
    ALU_MIN8,
    ALU_MAX8,
    ALU_PKLL16,
    ALU_PKHH16,
    ALU_SRAR16,
    ALU_SRAR,
    ALU_BFEXT,
    ALU_BFEXTU,
    ALU_BFINS,
    ALU_ABS16,
    ALU_ABS8,
    ALU_ABS,
    ALU_CLS,
    ALU_CLS16,
    ALU_UNPKL8,
    ALU_UNPKH8,
    ALU_UNPKL8U,
    ALU_UNPKH8U,
    ALU_SWAP16,
    ALU_SLL16,
    ALU_SRA16,
    ALU_CLIP,
    ALU_CLIPU,
    ALU_QNT8,
    ALU_QNT16,
    // compares writing a static flag (result bit 0)
    ALU_CMPEQ,
    ALU_CMPNE,
    ALU_CMPLT,
    ALU_CMPGE,
    ALU_CMPLTU,
    ALU_CMPGEU
  } od_alu_op_e;

  typedef enum logic [1:0] {
    MUL_MUL    = 2'd0,
    MUL_MULH   = 2'd1,
    MUL_MULHSU = 2'd2,
    MUL_MULHU  = 2'd3
  } od_mul_op_e;

  typedef enum logic [1:0] {
    DIV_DIV  = 2'd0,
    DIV_DIVU = 2'd1,
    DIV_REM  = 2'd2,
    DIV_REMU = 2'd3
  } od_div_op_e;

  typedef enum logic [3:0] {
    BR_BEQ,
    BR_BNE,
    BR_BLT,
    BR_BGE,
    BR_BLTU,
    BR_BGEU,
    BR_JAL,
    BR_JALR,
    BR_BRF    // branch on predicate (doc/isa.rst, BRF)
  } od_br_op_e;

  typedef enum logic [2:0] {
    FLOG_AND  = 3'd0,
    FLOG_OR   = 3'd1,
    FLOG_XOR  = 3'd2,
    FLOG_ANDN = 3'd3,
    FLOG_ORN  = 3'd4,
    FLOG_SET  = 3'd5,
    FLOG_CLR  = 3'd6,
    FLOG_MOV  = 3'd7
  } od_flog_op_e;

  // Dynamic flags latched with every GPR and accumulator write
  typedef struct packed {
    logic z;  // value is zero
    logic s;  // sign bit of the value
    logic v;  // the write saturated (any lane)
  } od_dflags_t;


  // ---------------------------------------------------------------------------------------------
  // Pipeline to load-store unit (slot 0). The request is presented while the instruction is in E1
  // with forwarded operand values; the LSU computes the address (od_agu, pointer forwarding
  // inside the LSU), starts the TCM read in the same cycle and answers in E2. See
  // doc/interfaces.rst for the stall, hold, commit and flush signals that go with it.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LSU_NONE   = 4'd0,
    LSU_LOAD   = 4'd1,  // RV load (base + imm) or AR load (ar_form)
    LSU_STORE  = 4'd2,  // RV store or AR store
    LSU_DUAL   = 4'd3,  // dual X/Y load
    LSU_ARWR   = 4'd4,  // write a, m, b or l of an address register from base
    LSU_ARRD   = 4'd5,  // read a, m, b or l of an address register
    LSU_ARADDI = 4'd6,  // a <- upd(a, offset)
    LSU_FENCE  = 4'd7   // FENCE / FENCE.I: drain the store buffer
  } od_lsu_op_e;

  typedef struct packed {
    logic       valid;    // slot 0 in E1 holds an LSU instruction (not a bubble)
    od_lsu_op_e op;
    logic [1:0] size;     // log2 bytes
    logic       uns;      // zero-extend loads
    logic       fp;       // FLW/FSW (data from/to the FPR file)
    logic       ar_form;  // addressing through an address register
    logic [2:0] amode;    // od_isa_pkg::od_amode_e for ar_form accesses
    ar_idx_t    ar;       // address register (ar_x of the dual load)
    ar_idx_t    ar_y;     // ar_y of the dual load
    logic [1:0] ar_sel;   // a, m, b, l for ARWR/ARRD
    word_t      base;     // x[rs1] for RV forms, ARWR source value
    word_t      offset;   // byte offset: sext imm (RV), off * size (AR forms), ARADDI imm
    word_t      index;    // x[idx] for the GPR-indexed mode
    word_t      wdata;    // store data
  } od_lsu_req_t;

  typedef struct packed {
    logic          valid;     // E2 holds an LSU instruction; fields below describe it
    word_t         rdata;     // load data after extension (X half of the dual load)
    word_t         rdata_y;   // Y half of the dual load
    logic          fault;     // precise exception raised in E2
    logic [5:0]    cause;     // exception code
    word_t         tval;
    word_t         addr;      // access address (retire record)
    word_t         addr_y;
    logic [1:0]    ar_we;     // pointer updates this instruction makes at commit
    ar_idx_t [1:0] ar_idx;
    word_t [1:0]   ar_wdata;
    logic          arwr_we;   // ARWR of m, b or l at commit (register ar_idx[0], ar_wdata[0])
    logic [1:0]    arwr_sel;  // its field: 1 m, 2 b, 3 l (the ARWR sel encoding)
  } od_lsu_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // DSP context saved by the shadow stack (doc/trap.rst, Shadow stack). Committed state of
  // od_hwloop (loop registers, loop-buffer lock mode), od_branch_file (static flags, the dynamic
  // flags of x1..x31) and od_mac (accumulators and their V flags). Bit 0 of each GPR flag vector
  // is x0 and is always 0.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    word_t [NUM_HWLOOP-1:0] lp_start;  // odlp{i}start (bit 0 is 0)
    word_t [NUM_HWLOOP-1:0] lp_end;    // odlp{i}end, exclusive (bit 0 is 0)
    word_t [NUM_HWLOOP-1:0] lp_count;  // remaining iterations (0: inactive)
    logic                   lb_lock;   // odlbctl[0], loop-buffer lock mode
    logic [NUM_SFLAG-1:0]   sflags;    // static flags f7..f0
    logic [NUM_GPR-1:0]     gpr_z;     // z flag of x[i]
    logic [NUM_GPR-1:0]     gpr_s;     // s flag of x[i]
    logic [NUM_GPR-1:0]     gpr_v;     // v flag of x[i] (odgprsat)
    acc_t [NUM_ACC-1:0]     acc;       // accumulators
    logic [NUM_ACC-1:0]     acc_v;     // accumulator V flags (MAC status, odflags[11:8])
  } od_ss_ctx_t;

  // ---------------------------------------------------------------------------------------------
  // CSR bus. CSR instructions are serializing: the read is done in E1 when no older instruction
  // is in flight, the write is broadcast when the instruction leaves W. Units that own CSRs
  // (address registers, loops, branch file, MAC) decode their own numbers and answer reads.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        re;    // read strobe (E1)
    logic [11:0] addr;
  } od_csr_rd_req_t;

  typedef struct packed {
    logic  hit;    // this unit owns the number
    word_t rdata;
  } od_csr_rd_rsp_t;

  typedef struct packed {
    logic        we;     // commit of a CSR write (W)
    logic [11:0] addr;
    word_t       wdata;
  } od_csr_wr_t;

  // Exception or return reported by W to the trap unit
  typedef struct packed {
    logic       exc;    // the older instruction in W takes an exception
    logic [5:0] cause;
    word_t      tval;
    word_t      pc;     // its PC (mepc)
    logic       mret;   // an MRET leaves W
    logic       wfi;    // a WFI is in W
  } od_trap_req_t;

  // ---------------------------------------------------------------------------------------------
  // Retire interface (W to the verification environment and, later, the trace encoder).
  // One record per slot per cycle; rec[0] is always the older instruction. A record with valid
  // describes an instruction leaving W: committed, predicated off, or trapping.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MEMK_NONE  = 2'd0,
    MEMK_LOAD  = 2'd1,
    MEMK_STORE = 2'd2
  } od_mem_kind_e;

  typedef struct packed {
    od_mem_kind_e kind;
    logic [31:0]  addr;
    logic [1:0]   size;   // log2 bytes
    logic [31:0]  wdata;  // store data, aligned to bit 0
    logic [31:0]  rdata;  // load data after extension
  } od_retire_mem_t;

  // Extension-state writes (doc/interfaces.rst, Retire interface): DSP-extension registers that
  // have no record field of their own, written by the instruction itself. xs_idx names the
  // register by its CSR number (od_isa_pkg::CSR_*), xs_wdata is its value after the write;
  // entries fill from 0 up. LPSETUP/LPSETUPI of loop i: [0] lp{i}start, [1] lp{i}end,
  // [2] lp{i}count. ARWR of m, b, l: [0] m/b/l{ar}. LBCTL: [0] odlbctl as the CSR write of the
  // same effect ([0] lock mode after, [1] unlock all lines, [2] invalidate all lines).
  localparam int unsigned NUM_XS_WR = 3;  // the most one instruction writes (a loop setup)
  localparam int unsigned XS_LP_START = 0;  // entries of a loop setup
  localparam int unsigned XS_LP_END = 1;
  localparam int unsigned XS_LP_COUNT = 2;
  localparam int unsigned XS_ONE = 0;  // the entry of ARWR and LBCTL
  typedef logic [11:0] xs_reg_t;  // one register, by its CSR number
  typedef logic [NUM_XS_WR-1:0] xs_we_t;  // one enable per entry
  typedef xs_reg_t [NUM_XS_WR-1:0] xs_idx_t;
  typedef word_t [NUM_XS_WR-1:0] xs_wdata_t;

  typedef struct packed {
    logic                 valid;
    logic [31:0]          pc;
    logic [31:0]          raw;           // instruction bits as fetched (16-bit in [15:0] for RVC)
    logic                 rvc;
    logic                 pred_off;      // predicated off: wrote nothing, accessed no memory
    logic                 trap;          // instruction took an exception (it did not commit)
    logic [5:0]           trap_cause;    // mcause exception code
    logic [31:0]          trap_tval;
    // Asynchronous events (doc/trap.rst, Interrupt entry and return). intr_before marks the
    // first instruction that leaves W after an interrupt entry (the handler's first), with the
    // entered source; with intr_ovf the entry was refused for a full shadow stack and the
    // shadow-stack overflow trap (cause 24) was taken instead at the same point. tail_chain marks
    // an MRET that returned into the handler of intr_id without pop and push.
    logic                 intr_before;   // an interrupt entry precedes this instruction
    logic                 intr_ovf;      // ... and it was the shadow-stack overflow trap
    logic                 tail_chain;    // this MRET chained into the handler of intr_id
    logic [6:0]           intr_id;       // entered (or chained) source ID
    logic [3:0]           intr_prio;     // its effective priority at the take
    // integer register writes (second write is the Y half of the dual load)
    logic                 gpr_we;
    reg_idx_t             gpr_waddr;
    word_t                gpr_wdata;
    logic                 gpr2_we;
    reg_idx_t             gpr2_waddr;
    word_t                gpr2_wdata;
    // floating-point register write (FLW, and every FPU instruction with an FPR destination)
    logic                 fpr_we;
    reg_idx_t             fpr_waddr;
    word_t                fpr_wdata;
    // fflags accrual: fflags_we is set for every committed FPU instruction (OP-FP and the FMADD
    // family, GPR destination or not, flags raised or not); fflags_wdata is the whole fflags
    // (NV DZ OF UF NX in [4:0]) after this instruction's flags were ORed in. CSR writes of
    // fflags/fcsr are reported through csr_we/csr_wdata instead.
    logic                 fflags_we;
    logic [4:0]           fflags_wdata;
    // accumulator write (dual MAC writes two: acc_we is a mask)
    logic [NUM_ACC-1:0]   acc_we;
    acc_t [1:0]           acc_wdata;     // [0] for the lower written index, [1] for the upper
    // address-register pointer updates (the dual load updates two)
    logic [1:0]           ar_we;
    ar_idx_t [1:0]        ar_idx;
    word_t [1:0]          ar_wdata;
    // extension-state writes (loop setup, ARWR of m, b, l, LBCTL; see above)
    xs_we_t               xs_we;
    xs_idx_t              xs_idx;
    xs_wdata_t            xs_wdata;
    // branch file static flags (whole set after the write)
    logic                 sflag_we;
    logic [NUM_SFLAG-1:0] sflag_wdata;
    // CSR write (value after the write)
    logic                 csr_we;
    logic [11:0]          csr_addr;
    word_t                csr_wdata;
    // memory accesses ([1] only for the Y half of the dual load)
    od_retire_mem_t [1:0] mem;
    // taken: a conditional branch or jump that went to its target, the branch unit's resolved
    // outcome (0 for every other and every trapping record). A not-taken branch that ends an
    // active loop body has next_pc = the loop start (the back edge) and taken 0.
    logic                 taken;
    logic [31:0]          next_pc;       // PC of the next instruction in program order
  } od_retire_t;

  typedef od_retire_t [NUM_SLOT-1:0] od_retire_bundle_t;

  // Trace port of od_dsp_top (doc/trace.rst, Sinks): valid does not depend on the ready input;
  // the word leaves when valid and ready are both set.
  typedef struct packed {
    logic        valid;
    logic [63:0] data;   // stream bytes 0 .. 7 in lanes 0 .. 7
  } od_trace_port_t;

endpackage
