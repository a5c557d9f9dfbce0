// od_dbg_pkg: types and constants of the debug unit (doc/debug.rst): the APB register map, the
// words that cross between the debug and the core clock domain, the halt causes and error codes,
// and the structs of the core-side ports of od_dbg_core.
// Function: shared definitions only; no logic.
// Handshakes: the crossing words move through od_cdc_handshake (valid/ready on both sides); the
// register, memory and loop-buffer port structs follow the protocols stated beside them.
package od_dbg_pkg;

  // ---------------------------------------------------------------------------------------------
  // APB register map: byte offsets inside the 16-bit APB window; every register is 32 bits wide
  // and word aligned. Windows give the first offset; the entry stride is stated beside each.
  // ---------------------------------------------------------------------------------------------
  typedef logic [15:0] dbg_off_t;

  localparam dbg_off_t REG_ID = 16'h0000;  // RO: identification and configuration
  localparam dbg_off_t REG_STATUS = 16'h0004;  // RO: synchronized core status
  localparam dbg_off_t REG_CMD = 16'h0008;  // WO: halt, resume, step, clear reset flag
  localparam dbg_off_t REG_CTRL = 16'h000C;  // RW: halt on reset, EBREAK halt
  localparam dbg_off_t REG_CAUSE = 16'h0010;  // RO: cause of the last halt
  localparam dbg_off_t REG_ERR = 16'h0014;  // RO, write clears: code of the last error
  localparam dbg_off_t REG_MEM_ADDR = 16'h0020;  // RW: memory access address
  localparam dbg_off_t REG_MEM_CTRL = 16'h0024;  // RW: memory access size, auto-increment
  localparam dbg_off_t REG_MEM_DATA = 16'h0028;  // RW: a read or write performs the access
  localparam dbg_off_t WIN_BP = 16'h0100;  // RW: BP_ADDR[n] at +4n
  localparam dbg_off_t WIN_WP = 16'h0200;  // RW: watchpoint n at +16n: ADDR, MASK, CTRL
  localparam dbg_off_t WIN_GPR = 16'h1000;  // RW: x[n] at +4n (halted)
  localparam dbg_off_t WIN_FPR = 16'h1080;  // RW: f[n] at +4n (halted)
  localparam dbg_off_t REG_DPC = 16'h1100;  // RW: PC of the next instruction (halted)
  localparam dbg_off_t WIN_LB = 16'h2000;  // RO: loop-buffer line i word w at +16i+4w
  localparam dbg_off_t WIN_IC = 16'h3400;  // instruction cache: IC_SEL (RW), then RO words
  localparam dbg_off_t WIN_CSR = 16'h4000;  // RW: CSR n at +4n (halted)

  // Watchpoint entries are 16 bytes apart; word index inside an entry:
  localparam int unsigned WP_REG_ADDR = 0;
  localparam int unsigned WP_REG_MASK = 1;
  localparam int unsigned WP_REG_CTRL = 2;
  // Loop-buffer lines are 16 bytes apart; word index inside a line:
  localparam int unsigned LB_WORD_TAG = 0;  // {line address [31:3], L, E, V}
  localparam int unsigned LB_WORD_LO = 1;  // data [31:0]
  localparam int unsigned LB_WORD_HI = 2;  // data [63:32]
  localparam int unsigned LB_MAX_LINES = 64;  // window size: 64 lines of 16 bytes
  // Instruction cache window, word index from WIN_IC (doc/icache.rst, Debug)
  localparam int unsigned IC_WORD_SEL = 0;  // IC_SEL: [0] way, [2:1] fetch line, [15:4] set
  localparam int unsigned IC_WORD_TAG = 1;  // IC_TAG
  localparam int unsigned IC_WORD_DLO = 2;  // IC_DLO: data [31:0]
  localparam int unsigned IC_WORD_DHI = 3;  // IC_DHI: data [63:32]
  localparam int unsigned IC_WORD_DPAR = 4;  // IC_DPAR: [1:0] stored parity, [3:2] errors
  localparam int unsigned IC_WORD_INFO = 5;  // IC_INFO: ICINFO

  // REG_ID fields
  localparam logic [7:0] ID_MAGIC = 8'hD5;  // [31:24]
  localparam logic [3:0] ID_VERSION = 4'd1;  // [23:20]
  // [19:16] log2 of the loop-buffer ways, [15:8] loop-buffer lines, [7:4] watchpoints,
  // [3:0] breakpoints

  // REG_STATUS bits
  localparam int unsigned STATUS_HALTED = 0;  // the core is halted
  localparam int unsigned STATUS_HALT_REQ = 1;  // a halt is requested or held
  localparam int unsigned STATUS_CORE_RESET = 2;  // sticky: the core was reset since cleared
  localparam int unsigned STATUS_IN_RESET = 3;  // the core is in reset now

  // REG_CMD bits (at most one of HALT, RESUME and STEP per write)
  localparam int unsigned CMD_HALT = 0;
  localparam int unsigned CMD_RESUME = 1;
  localparam int unsigned CMD_STEP = 2;
  localparam int unsigned CMD_CLR_RESET = 3;

  // REG_CTRL bits
  localparam int unsigned CTRL_HALT_ON_RESET = 0;
  localparam int unsigned CTRL_EBREAK_HALT = 1;

  // REG_MEM_CTRL fields: [1:0] size (log2 bytes: 0, 1, 2), [4] auto-increment
  localparam int unsigned MEMC_AUTOINC = 4;

  // Watchpoint CTRL bits
  localparam int unsigned WPC_LOAD = 0;  // match loads
  localparam int unsigned WPC_STORE = 1;  // match stores

  // Breakpoint register: [31:1] instruction address, [0] enable
  localparam int unsigned BP_EN = 0;

  // ---------------------------------------------------------------------------------------------
  // Halt causes (REG_CAUSE [2:0]; [9:8] the breakpoint or watchpoint index)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CAUSE_NONE  = 3'd0,  // no halt since reset
    CAUSE_HALT  = 3'd1,  // REG_CMD halt
    CAUSE_STEP  = 3'd2,  // single step completed
    CAUSE_BP    = 3'd3,  // instruction breakpoint
    CAUSE_WP    = 3'd4,  // data watchpoint (after the access)
    CAUSE_RESET = 3'd5,  // halt on reset
    CAUSE_EBRK  = 3'd6   // EBREAK with CTRL.EBREAK_HALT
  } od_dbg_cause_e;

  localparam int unsigned CAUSE_IDX_LSB = 8;

  // ---------------------------------------------------------------------------------------------
  // Error codes: status of a crossing response and content of REG_ERR. Any code but ERR_NONE
  // ends the APB transfer with PSLVERR.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ERR_NONE       = 3'd0,
    ERR_NOT_HALTED = 3'd1,  // the access needs a halted core
    ERR_ILLEGAL    = 3'd2,  // illegal CSR, register without its unit, illegal value
    ERR_ACCESS     = 3'd3,  // memory region without debug access, or bus error
    ERR_RESET      = 3'd4,  // the core is in reset
    ERR_DECODE     = 3'd5,  // undefined address or direction, partial strobes
    ERR_ALIGN      = 3'd6,  // memory address not aligned to the access size
    ERR_ECC        = 3'd7   // uncorrectable ECC word of a TCM (read, or base of a partial write)
  } od_dbg_err_e;

  // ---------------------------------------------------------------------------------------------
  // Words crossing from od_dbg_apb to od_dbg_core (request) and back (response)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SPACE_DBG = 3'd0,  // core-side debug registers; addr is the APB offset
    SPACE_GPR = 3'd1,  // addr is the register number
    SPACE_FPR = 3'd2,  // addr is the register number
    SPACE_CSR = 3'd3,  // addr is the CSR number
    SPACE_PC  = 3'd4,  // the debug PC
    SPACE_MEM = 3'd5,  // addr is the byte address, size the access size
    SPACE_LB  = 3'd6,  // addr is {line, word, 2'b00} relative to WIN_LB
    SPACE_IC  = 3'd7   // addr is {word, 2'b00} relative to WIN_IC
  } od_dbg_space_e;

  typedef struct packed {
    od_dbg_space_e space;
    logic          we;     // write (else read)
    logic [1:0]    size;   // memory access size, log2 bytes
    logic [31:0]   addr;
    logic [31:0]   wdata;  // register value, or memory data in bits [8*2^size-1:0]
  } od_dbg_req_t;

  typedef struct packed {
    od_dbg_err_e err;
    logic [31:0] rdata;  // read value; memory data zero-extended from bit 0
  } od_dbg_rsp_t;

  // Status bits synchronized into the debug clock domain (od_sync, one bit each)
  typedef struct packed {
    logic in_reset;    // the core is in reset
    logic reset_seen;  // sticky: the core was reset since the flag was cleared
    logic halt_req;    // a halt is requested or held
    logic halted;      // the core is halted
  } od_dbg_status_t;

  // ---------------------------------------------------------------------------------------------
  // Core-side ports of od_dbg_core
  // ---------------------------------------------------------------------------------------------
  // Register-file access (GPR and FPR) while halted: valid for one cycle; the core reads or
  // writes register idx in that cycle and returns the read value combinationally.
  typedef struct packed {
    logic          valid;
    logic          we;
    logic [4:0]    idx;
    od_pkg::word_t wdata;
  } od_dbg_rf_req_t;

  typedef struct packed {
    logic          err;    // the register file does not exist: the access failed
    od_pkg::word_t rdata;  // register value in the cycle of the request
  } od_dbg_rf_rsp_t;

  // Write of the debug PC (the PC the core resumes at) while halted, one cycle
  typedef struct packed {
    logic          we;
    od_pkg::word_t pc;  // halfword aligned
  } od_dbg_pc_wr_t;

  // Slot-0 data access in E2, from E2 registers: present when the access is performed (not
  // predicated off, no fault); the watchpoints compare it in the same cycle.
  typedef struct packed {
    logic          valid;
    logic          we;      // store (else load)
    logic [1:0]    size;    // log2 bytes of each access
    od_pkg::word_t addr;    // access address (X half of the dual load)
    logic          dual;    // dual X/Y load: addr_y is a second word access
    od_pkg::word_t addr_y;
  } od_dbg_acc_t;

  // Memory access through the BIU (addresses outside the TCMs and the core-local region). The
  // request is held, unchanged, until gnt (same cycle); one response per granted request, in
  // order: a read returns the 32-bit word holding the access (bytes in their lanes), a write
  // answers when its write response has returned; err reports a bus error.
  typedef struct packed {
    logic        valid;
    logic        we;
    logic [31:0] addr;   // byte address, naturally aligned to size
    logic [1:0]  size;   // log2 bytes: 0, 1 or 2
    logic [3:0]  be;     // byte enables of the word holding the access
    logic [31:0] wdata;  // write data in its byte lanes
  } od_dbg_biu_req_t;

  typedef struct packed {
    logic        valid;
    logic        err;
    logic [31:0] rdata;
  } od_dbg_biu_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Operations from the request executor (od_dbg_exec) to the core access port (od_dbg_access)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_RUN   = 4'd0,  // halt, resume or step (wdata holds the REG_CMD bits)
    OP_CAUSE = 4'd1,  // read the halt cause
    OP_GPR   = 4'd2,
    OP_FPR   = 4'd3,
    OP_CSR   = 4'd4,
    OP_PC    = 4'd5,
    OP_MEM   = 4'd6,
    OP_LB    = 4'd7,
    OP_IC    = 4'd8   // instruction cache window
  } od_dbg_op_e;

  // Instruction cache inspection port (od_dsp_top converts to and from od_icache's types)
  typedef struct packed {
    logic        valid;  // one inspection read of the position sel (one cycle)
    logic [15:0] sel;    // IC_SEL: [0] way, [2:1] fetch line, [15:4] set
  } od_dbg_ic_req_t;

  typedef struct packed {
    logic        valid;  // the answer, two cycles after the read
    logic [31:0] tag;    // IC_TAG word
    logic [63:0] data;   // the selected fetch line
    logic [3:0]  dpar;   // IC_DPAR word bits [3:0]
  } od_dbg_ic_rsp_t;

  typedef struct packed {
    od_dbg_op_e  kind;
    logic        we;
    logic [1:0]  size;
    logic [31:0] addr;
    logic [31:0] wdata;
  } od_dbg_op_t;

  // Byte enables of an access of 2^size bytes at byte offset off inside a 32-bit word
  function automatic logic [3:0] dbg_be(logic [1:0] size, logic [1:0] off);
    logic [3:0] m;
    case (size)
      2'd0:    m = 4'b0001;
      2'd1:    m = 4'b0011;
      default: m = 4'b1111;
    endcase
    return m << off;
  endfunction

  // The access is naturally aligned and of a legal size
  function automatic logic dbg_aligned(logic [1:0] size, logic [1:0] off);
    case (size)
      2'd0:    return 1'b1;
      2'd1:    return !off[0];
      2'd2:    return off == 2'b00;
      default: return 1'b0;
    endcase
  endfunction

  // Data of 2^size bytes at byte offset off, taken from a 32-bit word and zero-extended
  function automatic logic [31:0] dbg_extract(logic [31:0] w, logic [1:0] size, logic [1:0] off);
    logic [31:0] s;
    s = w >> {off, 3'b000};
    case (size)
      2'd0:    return {24'd0, s[7:0]};
      2'd1:    return {16'd0, s[15:0]};
      default: return s;
    endcase
  endfunction

endpackage
