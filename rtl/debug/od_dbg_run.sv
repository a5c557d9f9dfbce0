// od_dbg_run: run control of the debug unit in the core clock domain: halt request, resume,
// single step, halt on reset, instruction breakpoints, data watchpoints and the halt cause
// (doc/debug.rst, Run control).
// Function: halt_req_o is held from a halt event until a resume or step command. Halt events: the
// halt command, halt on reset (in the first cycle after a reset when enabled), a breakpoint on the
// oldest D instruction once E1, E2 and W are empty, a committed watchpoint hit, the issue of the
// stepped instruction and an EBREAK that reached W under CTRL.EBREAK_HALT (its cause replaces that
// of a halt already requested, since DPC is at the EBREAK, which did not execute). issue_block_o
// stops D: everything while a halt is requested or the core is halted, an instruction at a
// breakpoint and the ones behind it, and the younger instruction of a bundle during a step. The
// first instruction issued after a resume or step ignores its breakpoint so that execution leaves
// it. Interrupts are masked while a halt is requested, while halted and during a step.
// Latency: breakpoint and watchpoint compares are combinational (D and E2 registers in, a few
// gate levels out); halt events take effect on halt_req_o in the next cycle.
// Handshakes: cmd_*_i are single-cycle commands; the core reports halted_i, issue_i and
// wp_commit_i as described in doc/debug.rst. Resets: the core reset (asynchronous) and the debug
// reset through dbg_live_i (synchronized: the state returns to its reset values at a clock edge),
// so the running core never sees a change from a debug reset between clock edges.
module od_dbg_run
  import od_dbg_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     NumBp = (Cfg.num_breakpoints > 0) ? Cfg.num_breakpoints : 1,
    localparam int unsigned     NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1
) (
    // Clock and reset
    input  logic                            clk_i,            // core clock
    input  logic                            rst_ni,           // core reset
    input  logic                            dbg_live_i,       // 0: debug reset (synchronized)
    // Commands (od_dbg_access), one cycle each
    input  logic                            cmd_halt_i,       // request a halt
    input  logic                            cmd_resume_i,     // release the core
    input  logic                            cmd_step_i,       // execute one instruction
    // Configuration (od_dbg_exec)
    input  logic                            halt_on_reset_i,  // halt before the first
    input  logic          [NumBp-1:0][31:0] bp_i,             // [31:1] address, [0] on
    input  logic          [NumWp-1:0][31:0] wp_addr_i,        // watched address
    input  logic          [NumWp-1:0][31:0] wp_mask_i,        // 1: bit not compared
    input  logic          [NumWp-1:0][ 1:0] wp_ctrl_i,        // [0] loads, [1] stores
    // Run control (od_core)
    output logic                            halt_req_o,       // stop issue, drain, halt
    output logic                            step_o,           // issue one, then halt
    output logic                            irq_mask_o,       // take no interrupt
    input  logic                            halted_i,         // halted (registered)
    input  logic                            issue_i,          // D issued this cycle
    input  logic                            pipe_empty_i,     // E1, E2 and W are empty
    // Breakpoints: the D bundle ([0] older)
    input  logic          [      1:0]       d_valid_i,        // bundle position valid
    input  od_pkg::word_t [      1:0]       d_pc_i,           // its PC
    output logic          [      1:0]       issue_block_o,    // position may not issue
    // Watchpoints: the slot-0 access in E2, and its commit at W
    input  od_dbg_acc_t                     e2_acc_i,         // access performed in E2
    output logic          [NumWp-1:0]       wp_hit_o,         // watchpoint n matches it
    input  logic          [NumWp-1:0]       wp_commit_i,      // a hit instruction commits
    // EBREAK at W under CTRL.EBREAK_HALT (one cycle; it does not commit)
    input  logic                            ebreak_i,         // EBREAK halts the core
    // Halt cause
    output logic          [     31:0]       cause_o           // REG_CAUSE value
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_dbg_run: illegal configuration");
  end
  if ((Cfg.num_breakpoints > 4) || (Cfg.num_watchpoints > 2)) begin : g_check_trig
    $error("od_dbg_run: at most four breakpoints and two watchpoints (index field of CAUSE)");
  end

  // Breakpoints and watchpoints that exist (the arrays have at least one entry)
  localparam logic [NumBp-1:0] BpExist = NumBp'((64'd1 << Cfg.num_breakpoints) - 64'd1);
  localparam logic [NumWp-1:0] WpExist = NumWp'((64'd1 << Cfg.num_watchpoints) - 64'd1);

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  logic                boot_q;  // first cycle after a reset
  logic                hold_q;  // a halt is requested or held
  logic                step_q;  // a step is in progress (the stepped instruction has not issued)
  logic                skip_q;  // the next issue ignores the breakpoint of position 0
  od_dbg_cause_e       cause_q;
  logic          [1:0] cause_idx_q;

  logic                boot_halt;  // halt on reset applies in this cycle

  assign boot_halt  = boot_q && halt_on_reset_i;
  assign halt_req_o = hold_q || boot_halt;
  assign step_o     = step_q;
  assign irq_mask_o = halt_req_o || halted_i || step_q;

  // -----------------------------------------------------------------------------------------------
  // Breakpoints: compare every enabled breakpoint with both D PCs
  // -----------------------------------------------------------------------------------------------
  logic [1:0][NumBp-1:0] bp_eq;
  logic [1:0]            bp_match;
  logic [1:0]            bp_idx0;  // lowest breakpoint matching position 0

  always_comb begin : p_bp_match
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned n = 0; n < NumBp; n++) begin
        bp_eq[p][n] = BpExist[n] && bp_i[n][BP_EN] && (bp_i[n][31:1] == d_pc_i[p][31:1]);
      end
      bp_match[p] = d_valid_i[p] && (bp_eq[p] != '0);
    end
  end

  always_comb begin : p_bp_idx
    bp_idx0 = '0;
    for (int n = NumBp - 1; n >= 0; n--) begin
      if (bp_eq[0][n]) begin
        bp_idx0 = 2'(n);
      end
    end
  end

  // A breakpoint fires only when the instruction is the oldest one in the pipeline, so an
  // instruction on a path that an older branch or trap discards never halts the core.
  logic bp_fire;

  assign bp_fire = bp_match[0] && !skip_q && pipe_empty_i && !halt_req_o && !halted_i;

  always_comb begin : p_issue_block
    issue_block_o[0] = halt_req_o || halted_i || (bp_match[0] && !skip_q);
    issue_block_o[1] = issue_block_o[0] || bp_match[1] || step_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Watchpoints: masked compare of each access address; the access-size bits are ignored too,
  // so a watched byte matches every access that covers it.
  // -----------------------------------------------------------------------------------------------
  logic [31:0] size_mask;

  always_comb begin : p_size_mask
    case (e2_acc_i.size)
      2'd0:    size_mask = 32'h0000_0000;
      2'd1:    size_mask = 32'h0000_0001;
      default: size_mask = 32'h0000_0003;
    endcase
  end

  logic [NumWp-1:0][31:0] wp_care;  // address bits compared
  logic [NumWp-1:0]       wp_kind;  // the watchpoint watches this kind of access
  logic [NumWp-1:0]       wp_eq_x;
  logic [NumWp-1:0]       wp_eq_y;

  always_comb begin : p_wp_hit
    for (int unsigned n = 0; n < NumWp; n++) begin
      wp_care[n]  = ~(wp_mask_i[n] | size_mask);
      wp_kind[n]  = e2_acc_i.we ? wp_ctrl_i[n][WPC_STORE] : wp_ctrl_i[n][WPC_LOAD];
      wp_eq_x[n]  = ((e2_acc_i.addr ^ wp_addr_i[n]) & wp_care[n]) == '0;
      wp_eq_y[n]  = e2_acc_i.dual && (((e2_acc_i.addr_y ^ wp_addr_i[n]) & wp_care[n]) == '0);
      wp_hit_o[n] = WpExist[n] && e2_acc_i.valid && wp_kind[n] && (wp_eq_x[n] || wp_eq_y[n]);
    end
  end

  logic [1:0] wp_idx;  // lowest committed watchpoint

  always_comb begin : p_wp_idx
    wp_idx = '0;
    for (int n = NumWp - 1; n >= 0; n--) begin
      if (wp_commit_i[n]) begin
        wp_idx = 2'(n);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Halt events and the cause of the halt they start
  // -----------------------------------------------------------------------------------------------
  logic ev_wp;
  logic ev_step;
  logic ev_any;  // some event requests a halt this cycle

  assign ev_wp   = (wp_commit_i & WpExist) != '0;
  assign ev_step = step_q && issue_i;
  assign ev_any  = ev_wp || bp_fire || ev_step || cmd_halt_i || boot_halt || ebreak_i;

  od_dbg_cause_e       cause_d;
  logic          [1:0] cause_idx_d;

  // Priority when several start the same halt: watchpoint, breakpoint, step, command, reset
  always_comb begin : p_cause_d
    cause_d     = cause_q;
    cause_idx_d = cause_idx_q;
    if (ebreak_i) begin
      // the EBREAK is alone in W (serializing): no watchpoint commit comes with it
      cause_d     = CAUSE_EBRK;
      cause_idx_d = '0;
    end else if (!hold_q && ev_any) begin
      cause_idx_d = '0;
      if (ev_wp) begin
        cause_d     = CAUSE_WP;
        cause_idx_d = wp_idx;
      end else if (bp_fire) begin
        cause_d     = CAUSE_BP;
        cause_idx_d = bp_idx0;
      end else if (ev_step) begin
        cause_d = CAUSE_STEP;
      end else if (cmd_halt_i) begin
        cause_d = CAUSE_HALT;
      end else begin
        cause_d = CAUSE_RESET;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cause
    if (!rst_ni) begin
      cause_q     <= CAUSE_NONE;
      cause_idx_q <= '0;
    end else if (!dbg_live_i) begin
      cause_q     <= CAUSE_NONE;
      cause_idx_q <= '0;
    end else begin
      cause_q     <= cause_d;
      cause_idx_q <= cause_idx_d;
    end
  end

  always_comb begin : p_cause_o
    cause_o                                = '0;
    cause_o[2:0]                           = cause_q;
    cause_o[CAUSE_IDX_LSB+1:CAUSE_IDX_LSB] = cause_idx_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Hold, step and breakpoint skip. Resume and step commands come only from od_dbg_access,
  // which sends a step only to a halted core; a halted core issues nothing, so a command never
  // meets an issue or a commit in the same cycle.
  // -----------------------------------------------------------------------------------------------
  logic hold_d;
  logic step_d;
  logic skip_d;

  always_comb begin : p_hold_d
    hold_d = hold_q;
    if (cmd_resume_i || cmd_step_i) begin
      hold_d = 1'b0;
    end else if (ev_any) begin
      hold_d = 1'b1;
    end
  end

  always_comb begin : p_step_d
    step_d = step_q;
    if (cmd_step_i) begin
      step_d = 1'b1;
    end else if (cmd_resume_i || ev_step) begin
      step_d = 1'b0;
    end
  end

  always_comb begin : p_skip_d
    skip_d = skip_q;
    if (cmd_step_i) begin
      skip_d = 1'b1;
    end else if (cmd_resume_i) begin
      skip_d = halted_i;
    end else if (issue_i) begin
      skip_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_run
    if (!rst_ni) begin
      boot_q <= 1'b1;
      hold_q <= 1'b0;
      step_q <= 1'b0;
      skip_q <= 1'b0;
    end else if (!dbg_live_i) begin
      boot_q <= 1'b1;
      hold_q <= 1'b0;
      step_q <= 1'b0;
      skip_q <= 1'b0;
    end else begin
      boot_q <= 1'b0;
      hold_q <= hold_d;
      step_q <= step_d;
      skip_q <= skip_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_cmd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cmd_halt_i, cmd_resume_i, cmd_step_i}
  ))
  else $error("od_dbg_run: more than one command in a cycle");

  a_step_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_step_i |-> halted_i)
  else $error("od_dbg_run: step command while the core runs");

  // The core follows the block: nothing issues while a halt is requested or the core is halted,
  // and a step issues one instruction.
  a_no_issue_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (halt_req_o || halted_i) |-> !issue_i)
  else $error("od_dbg_run: the core issued while halted or halting");

  a_halted_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(halted_i) |-> $past(halt_req_o))
  else $error("od_dbg_run: the core halted without a halt request");

  a_no_commit_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_i |-> (wp_commit_i == '0))
  else $error("od_dbg_run: commit while halted");

  a_no_ebreak_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_i |-> !ebreak_i)
  else $error("od_dbg_run: EBREAK event while halted");

  a_ebreak_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ebreak_i |-> (wp_commit_i == '0))
  else $error("od_dbg_run: EBREAK event together with a watchpoint commit");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
