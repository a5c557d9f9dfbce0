// od_trap_pkg: shadow-stack entry type of the trap unit and its 21-word window view
// (doc/trap.rst, Shadow stack).
// Function: od_ss_entry_t is the stored form of one entry (fields only, constant bits dropped);
// ss_word() reads word SSW_* of an entry for the odssdata window, ss_word_write() writes one
// word into an entry (the staging entry) with the bits that do not exist dropped. No logic.
package od_trap_pkg;

  import od_pkg::*;

  localparam int unsigned SS_WORDS = 21;  // words of the window view of one entry
  localparam int unsigned SS_IDX_W = 5;  // odssidx bits
  localparam int unsigned MCAUSE_CODE_W = 7;  // mcause code bits (interrupt codes 16 + ID)
  localparam int unsigned SSCTL_CNT_W = 4;  // odssctl [3:0] entries in use, [7:4] depth
  localparam int unsigned SSCTL_SPL_W = 8;  // odssctl [15:8] entries spilled
  localparam int unsigned VTAB_LSB = 9;  // odvtab: the table is 512-byte aligned

  typedef logic [SS_IDX_W-1:0] ss_idx_t;

  // Window word numbers beyond the ones named in od_isa_pkg (SSW_*)
  localparam ss_idx_t SSW_LP0_START = od_isa_pkg::SSW_LP0START;
  localparam ss_idx_t SSW_LP0_END = od_isa_pkg::SSW_LP0START + 5'd1;
  localparam ss_idx_t SSW_LP0_COUNT = od_isa_pkg::SSW_LP0START + 5'd2;
  localparam ss_idx_t SSW_LP1_START = od_isa_pkg::SSW_LP0START + 5'd3;
  localparam ss_idx_t SSW_LP1_END = od_isa_pkg::SSW_LP0START + 5'd4;
  localparam ss_idx_t SSW_LP1_COUNT = od_isa_pkg::SSW_LP0START + 5'd5;
  localparam ss_idx_t SSW_ACC0L = od_isa_pkg::SSW_ACC0L;
  localparam ss_idx_t SSW_ACC0H = od_isa_pkg::SSW_ACC0L + 5'd1;
  localparam ss_idx_t SSW_ACC1L = od_isa_pkg::SSW_ACC0L + 5'd2;
  localparam ss_idx_t SSW_ACC1H = od_isa_pkg::SSW_ACC0L + 5'd3;
  localparam ss_idx_t SSW_ACC2L = od_isa_pkg::SSW_ACC0L + 5'd4;
  localparam ss_idx_t SSW_ACC2H = od_isa_pkg::SSW_ACC0L + 5'd5;
  localparam ss_idx_t SSW_ACC3L = od_isa_pkg::SSW_ACC0L + 5'd6;
  localparam ss_idx_t SSW_ACC3H = od_isa_pkg::SSW_ACC0L + 5'd7;

  // One shadow-stack entry: the interrupted context (values before the entry's own updates)
  typedef struct packed {
    logic [XLEN-1:1]          ret_pc;       // return PC (bit 0 is 0)
    logic [XLEN-1:1]          mepc;         // mepc (bit 0 is 0)
    logic                     mcause_irq;   // mcause[31]
    logic [MCAUSE_CODE_W-1:0] mcause_code;  // mcause[6:0]
    od_irq_pkg::irq_id_t      id;           // source in service of this entry
    od_irq_pkg::irq_prio_t    level;        // odlevel
    logic [1:0]               priv;         // privilege
    logic                     mpie;         // mstatus.MPIE
    logic [1:0]               mpp;          // mstatus.MPP
    logic                     exc;          // odssctl.EXC
    od_ss_ctx_t               ctx;          // DSP context
  } od_ss_entry_t;

  // Word i of the window view (0 above the last word)
  function automatic word_t ss_word(od_ss_entry_t e, ss_idx_t i);
    word_t w;
    w = '0;
    unique case (i)
      od_isa_pkg::SSW_RET_PC: w = {e.ret_pc, 1'b0};
      od_isa_pkg::SSW_MEPC:   w = {e.mepc, 1'b0};
      od_isa_pkg::SSW_MCAUSE: begin
        w[XLEN-1]            = e.mcause_irq;
        w[MCAUSE_CODE_W-1:0] = e.mcause_code;
      end
      od_isa_pkg::SSW_STATUS: begin
        w[od_isa_pkg::SSS_ID+:od_irq_pkg::IRQ_ID_W]      = e.id;
        w[od_isa_pkg::SSS_LEVEL+:od_irq_pkg::IRQ_PRIO_W] = e.level;
        w[od_isa_pkg::SSS_PRIV+:2]                       = e.priv;
        w[od_isa_pkg::SSS_MPIE]                          = e.mpie;
        w[od_isa_pkg::SSS_MPP+:2]                        = e.mpp;
        w[od_isa_pkg::SSS_EXC]                           = e.exc;
        w[od_isa_pkg::SSS_LOCK]                          = e.ctx.lb_lock;
        w[od_isa_pkg::SSS_ACCV+:NUM_ACC]                 = e.ctx.acc_v;
        w[od_isa_pkg::SSS_SFLAGS+:NUM_SFLAG]             = e.ctx.sflags;
      end
      SSW_LP0_START:          w = e.ctx.lp_start[0];
      SSW_LP0_END:            w = e.ctx.lp_end[0];
      SSW_LP0_COUNT:          w = e.ctx.lp_count[0];
      SSW_LP1_START:          w = e.ctx.lp_start[1];
      SSW_LP1_END:            w = e.ctx.lp_end[1];
      SSW_LP1_COUNT:          w = e.ctx.lp_count[1];
      od_isa_pkg::SSW_GPR_V:  w = {e.ctx.gpr_v[NUM_GPR-1:1], 1'b0};
      od_isa_pkg::SSW_GPR_Z:  w = {e.ctx.gpr_z[NUM_GPR-1:1], 1'b0};
      od_isa_pkg::SSW_GPR_S:  w = {e.ctx.gpr_s[NUM_GPR-1:1], 1'b0};
      SSW_ACC0L:              w = e.ctx.acc[0][XLEN-1:0];
      SSW_ACC0H:              w = word_t'(e.ctx.acc[0][ACC_W-1:XLEN]);
      SSW_ACC1L:              w = e.ctx.acc[1][XLEN-1:0];
      SSW_ACC1H:              w = word_t'(e.ctx.acc[1][ACC_W-1:XLEN]);
      SSW_ACC2L:              w = e.ctx.acc[2][XLEN-1:0];
      SSW_ACC2H:              w = word_t'(e.ctx.acc[2][ACC_W-1:XLEN]);
      SSW_ACC3L:              w = e.ctx.acc[3][XLEN-1:0];
      SSW_ACC3H:              w = word_t'(e.ctx.acc[3][ACC_W-1:XLEN]);
      default:                w = '0;
    endcase
    return w;
  endfunction

  // Entry e with word i replaced by w (bits that the entry does not hold are dropped; loop start
  // and end keep bit 0 at 0, the x0 flag bits stay 0)
  function automatic od_ss_entry_t ss_word_write(od_ss_entry_t e, ss_idx_t i, word_t w);
    od_ss_entry_t r;
    r = e;
    unique case (i)
      od_isa_pkg::SSW_RET_PC: r.ret_pc = w[XLEN-1:1];
      od_isa_pkg::SSW_MEPC:   r.mepc = w[XLEN-1:1];
      od_isa_pkg::SSW_MCAUSE: begin
        r.mcause_irq  = w[XLEN-1];
        r.mcause_code = w[MCAUSE_CODE_W-1:0];
      end
      od_isa_pkg::SSW_STATUS: begin
        r.id          = w[od_isa_pkg::SSS_ID+:od_irq_pkg::IRQ_ID_W];
        r.level       = w[od_isa_pkg::SSS_LEVEL+:od_irq_pkg::IRQ_PRIO_W];
        r.priv        = w[od_isa_pkg::SSS_PRIV+:2];
        r.mpie        = w[od_isa_pkg::SSS_MPIE];
        r.mpp         = w[od_isa_pkg::SSS_MPP+:2];
        r.exc         = w[od_isa_pkg::SSS_EXC];
        r.ctx.lb_lock = w[od_isa_pkg::SSS_LOCK];
        r.ctx.acc_v   = w[od_isa_pkg::SSS_ACCV+:NUM_ACC];
        r.ctx.sflags  = w[od_isa_pkg::SSS_SFLAGS+:NUM_SFLAG];
      end
      SSW_LP0_START:          r.ctx.lp_start[0] = {w[XLEN-1:1], 1'b0};
      SSW_LP0_END:            r.ctx.lp_end[0] = {w[XLEN-1:1], 1'b0};
      SSW_LP0_COUNT:          r.ctx.lp_count[0] = w;
      SSW_LP1_START:          r.ctx.lp_start[1] = {w[XLEN-1:1], 1'b0};
      SSW_LP1_END:            r.ctx.lp_end[1] = {w[XLEN-1:1], 1'b0};
      SSW_LP1_COUNT:          r.ctx.lp_count[1] = w;
      od_isa_pkg::SSW_GPR_V:  r.ctx.gpr_v = {w[NUM_GPR-1:1], 1'b0};
      od_isa_pkg::SSW_GPR_Z:  r.ctx.gpr_z = {w[NUM_GPR-1:1], 1'b0};
      od_isa_pkg::SSW_GPR_S:  r.ctx.gpr_s = {w[NUM_GPR-1:1], 1'b0};
      SSW_ACC0L:              r.ctx.acc[0][XLEN-1:0] = w;
      SSW_ACC0H:              r.ctx.acc[0][ACC_W-1:XLEN] = w[ACC_W-XLEN-1:0];
      SSW_ACC1L:              r.ctx.acc[1][XLEN-1:0] = w;
      SSW_ACC1H:              r.ctx.acc[1][ACC_W-1:XLEN] = w[ACC_W-XLEN-1:0];
      SSW_ACC2L:              r.ctx.acc[2][XLEN-1:0] = w;
      SSW_ACC2H:              r.ctx.acc[2][ACC_W-1:XLEN] = w[ACC_W-XLEN-1:0];
      SSW_ACC3L:              r.ctx.acc[3][XLEN-1:0] = w;
      SSW_ACC3H:              r.ctx.acc[3][ACC_W-1:XLEN] = w[ACC_W-XLEN-1:0];
      default:                r = e;
    endcase
    return r;
  endfunction

endpackage
