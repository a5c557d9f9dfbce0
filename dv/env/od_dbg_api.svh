// od_dbg_api: the debugger's view of the debug port, on top of the APB agent. Register offsets,
// fields, halt causes and error codes are those of the register map of doc/debug.rst (Register
// map), written here from that page. Every task performs its transfers through the agent (one
// at a time, shared with other sequences) and returns PSLVERR of the transfer that matters as
// `err`; tasks without an err output leave it in last_err (set when any of their transfers
// ended with PSLVERR).
class od_dbg_api;

  // register offsets
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] STATUS = 16'h0004;
  localparam bit [15:0] CMD = 16'h0008;
  localparam bit [15:0] CTRL = 16'h000C;
  localparam bit [15:0] CAUSE = 16'h0010;
  localparam bit [15:0] ERR = 16'h0014;
  localparam bit [15:0] MEM_ADDR = 16'h0020;
  localparam bit [15:0] MEM_CTRL = 16'h0024;
  localparam bit [15:0] MEM_DATA = 16'h0028;
  localparam bit [15:0] BP_BASE = 16'h0100;      // + 4n
  localparam bit [15:0] WP_BASE = 16'h0200;      // + 16n: ADDR, MASK (+4), CTRL (+8)
  localparam bit [15:0] GPR_BASE = 16'h1000;     // + 4n
  localparam bit [15:0] FPR_BASE = 16'h1080;     // + 4n
  localparam bit [15:0] DPC = 16'h1100;
  localparam bit [15:0] LB_BASE = 16'h2000;      // + 16i: TAG, LO (+4), HI (+8)
  localparam bit [15:0] CSR_BASE = 16'h4000;     // + 4n, n < 4096
  // STATUS bits
  localparam int unsigned ST_HALTED = 0;
  localparam int unsigned ST_HALT_REQ = 1;
  localparam int unsigned ST_CORE_RESET = 2;
  localparam int unsigned ST_IN_RESET = 3;
  // CMD bits
  localparam bit [31:0] CMD_HALT = 32'h1;
  localparam bit [31:0] CMD_RESUME = 32'h2;
  localparam bit [31:0] CMD_STEP = 32'h4;
  localparam bit [31:0] CMD_CLR_RESET = 32'h8;
  // CTRL bits
  // part of the register map and of the API used by the sequences
  /* verilator lint_off UNUSEDPARAM */
  localparam bit [31:0] CTRL_HALT_ON_RESET = 32'h1;
  localparam bit [31:0] CTRL_EBREAK_HALT = 32'h2;
  /* verilator lint_on UNUSEDPARAM */
  // MEM_CTRL fields
  // part of the register map and of the API used by the sequences
  /* verilator lint_off UNUSEDPARAM */
  localparam bit [31:0] MEM_AUTOINC = 32'h10;
  /* verilator lint_on UNUSEDPARAM */
  localparam bit [31:0] MEM_CTRL_RESET = 32'h2;
  // halt causes (CAUSE[2:0])
  localparam bit [2:0] CAUSE_NONE = 3'd0;
  localparam bit [2:0] CAUSE_HALT = 3'd1;
  localparam bit [2:0] CAUSE_STEP = 3'd2;
  localparam bit [2:0] CAUSE_BP = 3'd3;
  localparam bit [2:0] CAUSE_WP = 3'd4;
  localparam bit [2:0] CAUSE_RESET = 3'd5;
  localparam bit [2:0] CAUSE_EBREAK = 3'd6;
  // error codes (ERR[2:0])
  localparam bit [2:0] ERR_NONE = 3'd0;
  localparam bit [2:0] ERR_NOT_HALTED = 3'd1;
  localparam bit [2:0] ERR_ILLEGAL = 3'd2;
  localparam bit [2:0] ERR_ACCESS = 3'd3;
  localparam bit [2:0] ERR_RESET = 3'd4;
  localparam bit [2:0] ERR_DECODE = 3'd5;
  localparam bit [2:0] ERR_ALIGN = 3'd6;
  // ID fields
  localparam bit [7:0] ID_MAGIC = 8'hD5;
  localparam bit [3:0] ID_VERSION = 4'd1;

  od_apb_agent apb;
  // part of the register map and of the API used by the sequences
  /* verilator lint_off UNUSEDSIGNAL */
  bit          last_err;
  /* verilator lint_on UNUSEDSIGNAL */

  function new(od_apb_agent a);
    apb = a;
    last_err = 1'b0;
  endfunction

  static function string cause_name(bit [2:0] c);
    case (c)
      CAUSE_NONE: return "NONE";
      CAUSE_HALT: return "HALT";
      CAUSE_STEP: return "STEP";
      CAUSE_BP: return "BP";
      CAUSE_WP: return "WP";
      CAUSE_RESET: return "RESET";
      CAUSE_EBREAK: return "EBREAK";
      default: return "?";
    endcase
  endfunction

  static function string err_name(bit [2:0] c);
    case (c)
      ERR_NONE: return "NONE";
      ERR_NOT_HALTED: return "NOT_HALTED";
      ERR_ILLEGAL: return "ILLEGAL";
      ERR_ACCESS: return "ACCESS";
      ERR_RESET: return "RESET";
      ERR_DECODE: return "DECODE";
      ERR_ALIGN: return "ALIGN";
      default: return "?";
    endcase
  endfunction

  // raw register access
  task rd(input bit [15:0] addr, output bit [31:0] data, output bit err);
    apb.read(addr, data, err);
    last_err = err;
  endtask

  task wr(input bit [15:0] addr, input bit [31:0] data, output bit err);
    apb.write(addr, data, err);
    last_err = err;
  endtask

  // run control
  task cmd(input bit [31:0] bits, output bit err);
    wr(CMD, bits, err);
  endtask

  task halt();
    cmd(CMD_HALT, last_err);
  endtask

  task resume();
    cmd(CMD_RESUME, last_err);
  endtask

  task step();
    cmd(CMD_STEP, last_err);
  endtask

  task clr_reset();
    cmd(CMD_CLR_RESET, last_err);
  endtask

  task read_status(output bit [31:0] s, output bit err);
    rd(STATUS, s, err);
  endtask

  task read_cause(output bit [31:0] c, output bit err);
    rd(CAUSE, c, err);
  endtask

  // Polls STATUS until HALTED; ok = 0 when max_dbg_cycles debug cycles passed without it
  task wait_halted(input int unsigned max_dbg_cycles, output bit ok);
    longint unsigned t0;
    bit [31:0] s;
    bit e;
    t0 = apb.mon.cycle;
    ok = 1'b0;
    forever begin
      rd(STATUS, s, e);
      if (!e && s[ST_HALTED]) begin
        ok = 1'b1;
        return;
      end
      if (apb.mon.cycle - t0 > longint'(max_dbg_cycles)) return;
    end
  endtask

  task set_ctrl(input bit halt_on_reset, input bit ebreak_halt);
    wr(CTRL, {30'd0, ebreak_halt, halt_on_reset}, last_err);
  endtask

  task read_err(output bit [2:0] code);
    bit [31:0] v;
    rd(ERR, v, last_err);
    code = v[2:0];
    // ERR[31:3] read 0 (unlisted bits)
    if (v[31:3] != 29'd0) last_err = 1'b1;
  endtask

  task clear_err();
    wr(ERR, 32'd0, last_err);
  endtask

  // registers of a halted core
  task read_gpr(input int unsigned n, output bit [31:0] data, output bit err);
    rd(GPR_BASE + 16'(4 * n), data, err);
  endtask

  task write_gpr(input int unsigned n, input bit [31:0] data, output bit err);
    wr(GPR_BASE + 16'(4 * n), data, err);
  endtask

  task read_fpr(input int unsigned n, output bit [31:0] data, output bit err);
    rd(FPR_BASE + 16'(4 * n), data, err);
  endtask

  task write_fpr(input int unsigned n, input bit [31:0] data, output bit err);
    wr(FPR_BASE + 16'(4 * n), data, err);
  endtask

  task read_csr(input int unsigned n, output bit [31:0] data, output bit err);
    rd(CSR_BASE + 16'(4 * n), data, err);
  endtask

  task write_csr(input int unsigned n, input bit [31:0] data, output bit err);
    wr(CSR_BASE + 16'(4 * n), data, err);
  endtask

  task read_dpc(output bit [31:0] data, output bit err);
    rd(DPC, data, err);
  endtask

  task write_dpc(input bit [31:0] data, output bit err);
    wr(DPC, data, err);
  endtask

  // memory: MEM_ADDR and MEM_CTRL, then one MEM_DATA access of 2^size bytes
  // part of the register map and of the API used by the sequences
  /* verilator lint_off UNUSEDSIGNAL */
  task mem_setup(input bit [31:0] addr, input int unsigned size, input bit autoinc,
  /* verilator lint_on UNUSEDSIGNAL */
                 output bit err);
    bit e1;
    bit e2;
    wr(MEM_ADDR, addr, e1);
    wr(MEM_CTRL, {27'd0, autoinc, 2'd0, 2'(size)}, e2);
    err = e1 | e2;
    last_err = err;
  endtask

  task mem_read(input bit [31:0] addr, input int unsigned size, output bit [31:0] data,
                output bit err);
    bit e;
    mem_setup(addr, size, 1'b0, e);
    rd(MEM_DATA, data, err);
    err |= e;
    last_err = err;
  endtask

  task mem_write(input bit [31:0] addr, input int unsigned size, input bit [31:0] data,
                 output bit err);
    bit e;
    mem_setup(addr, size, 1'b0, e);
    wr(MEM_DATA, data, err);
    err |= e;
    last_err = err;
  endtask

  // breakpoints and watchpoints
  // part of the register map and of the API used by the sequences
  /* verilator lint_off UNUSEDSIGNAL */
  task set_bp(input int unsigned n, input bit [31:0] addr, input bit en);
  /* verilator lint_on UNUSEDSIGNAL */
    wr(BP_BASE + 16'(4 * n), {addr[31:1], en}, last_err);
  endtask

  task set_wp(input int unsigned n, input bit [31:0] addr, input bit [31:0] mask,
              input bit load, input bit store);
    bit e1;
    bit e2;
    bit e3;
    wr(WP_BASE + 16'(16 * n), addr, e1);
    wr(WP_BASE + 16'(16 * n + 4), mask, e2);
    wr(WP_BASE + 16'(16 * n + 8), {30'd0, store, load}, e3);
    last_err = e1 | e2 | e3;
  endtask

  // loop-buffer line i (set i mod sets, way i / sets): {line address [31:3], L, E, V}, data
  task lb_read(input int unsigned i, output bit [31:0] tag, output bit [31:0] lo,
               output bit [31:0] hi);
    bit e1;
    bit e2;
    bit e3;
    rd(LB_BASE + 16'(16 * i), tag, e1);
    rd(LB_BASE + 16'(16 * i + 4), lo, e2);
    rd(LB_BASE + 16'(16 * i + 8), hi, e3);
    last_err = e1 | e2 | e3;
  endtask

endclass
