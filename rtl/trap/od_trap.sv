// od_trap: trap sequencer at W: exception entry, MRET, refetch (FENCE.I) and WFI.
// Function: turns the W stage's events into the CSR update for od_csr (mepc, mcause, mtval and
// the mstatus/privilege change), the flush of every instruction younger than the one in W and
// the redirect to F1: exception -> mtvec BASE, MRET -> mepc, refetch -> the next PC. Priority
// exception > MRET > refetch. ECALL causes follow the current privilege (8 user, 11 machine).
// A WFI in W holds W (wfi_stall_o) until an enabled interrupt is pending.
// Latency: flush_o and the CSR update are combinational in the W cycle (the update takes effect
// at its clock edge); redirect_o is registered and valid for one cycle, the cycle after W.
// Handshakes: trap_req_i.exc and .mret are single-cycle events of the cycle the instruction
// leaves W; .wfi is a level while a WFI is in W; refetch_i is an event like exc.
// Interrupt entry, the shadow stack and priority levels extend this unit (doc/trap.rst).
module od_trap
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             trap_req_t = od_pkg::od_trap_req_t,
    parameter type             redirect_t = od_pkg::od_redirect_t
) (
    input  logic            clk_i,          // clock
    input  logic            rst_ni,         // asynchronous reset, active low
    // W stage
    input  trap_req_t       trap_req_i,     // exception, MRET, WFI of the instruction in W
    input  logic            refetch_i,      // FENCE.I leaves W: refetch from refetch_pc_i
    input  word_t           refetch_pc_i,   // PC of the next instruction
    // CSR state (od_csr)
    input  logic      [1:0] priv_i,         // current privilege, 11 machine, 00 user
    input  word_t           mtvec_i,        // exception entry address (MODE bits read 0)
    input  word_t           mepc_i,         // return address
    input  logic            irq_wake_i,     // an enabled interrupt is pending
    // Update to od_csr
    output logic            trap_enter_o,   // exception entry this cycle
    output word_t           trap_mcause_o,  // mcause value
    output word_t           trap_mepc_o,    // mepc value
    output word_t           trap_mtval_o,   // mtval value
    output logic            trap_mret_o,    // MRET this cycle
    // Pipeline
    output logic            flush_o,        // kill everything younger than the instruction in W
    output redirect_t       redirect_o,     // registered redirect to F1
    output logic            wfi_stall_o,    // hold W: WFI waits for an interrupt
    output logic            sleep_o         // registered: sleeping in WFI
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_trap: illegal configuration");
  end
  if ($bits(
          trap_req_t
      ) != $bits(
          od_trap_req_t
      ) || $bits(
          redirect_t
      ) != $bits(
          od_redirect_t
      )) begin : g_check_types
    $error("od_trap: request and redirect types must have the layout of the od_pkg structs");
  end

  localparam logic [1:0] PrivM = 2'b11;

  // -----------------------------------------------------------------------------------------------
  // Event decode
  // -----------------------------------------------------------------------------------------------
  logic       take_exc;
  logic       take_mret;
  logic       take_refetch;
  logic [5:0] cause;

  assign take_exc     = trap_req_i.exc;
  assign take_mret    = trap_req_i.mret & ~trap_req_i.exc;
  assign take_refetch = refetch_i & ~trap_req_i.exc & ~trap_req_i.mret;

  always_comb begin
    cause = trap_req_i.cause;
    if ((cause == od_isa_pkg::EXC_ECALL_U) || (cause == od_isa_pkg::EXC_ECALL_M)) begin
      cause = (priv_i == PrivM) ? od_isa_pkg::EXC_ECALL_M : od_isa_pkg::EXC_ECALL_U;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // CSR update and flush (W cycle)
  // -----------------------------------------------------------------------------------------------
  assign trap_enter_o  = take_exc;
  assign trap_mcause_o = {{(XLEN - 6) {1'b0}}, cause};
  assign trap_mepc_o   = trap_req_i.pc;
  assign trap_mtval_o  = trap_req_i.tval;
  assign trap_mret_o   = take_mret;
  assign flush_o       = take_exc | take_mret | take_refetch;

  // -----------------------------------------------------------------------------------------------
  // Registered redirect
  // -----------------------------------------------------------------------------------------------
  redirect_t redirect_q;
  redirect_t redirect_d;

  always_comb begin
    redirect_d       = '0;
    redirect_d.valid = flush_o;
    if (take_exc) begin
      redirect_d.pc    = mtvec_i;
      redirect_d.cause = REDIR_TRAP;
    end else if (take_mret) begin
      redirect_d.pc    = mepc_i;
      redirect_d.cause = REDIR_XRET;
    end else begin
      redirect_d.pc    = refetch_pc_i;
      redirect_d.cause = REDIR_FENCEI;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q <= '0;
    end else begin
      redirect_q <= redirect_d;
    end
  end

  assign redirect_o = redirect_q;

  // -----------------------------------------------------------------------------------------------
  // WFI
  // -----------------------------------------------------------------------------------------------
  logic sleep_q;

  // trap_req_i.wfi is only set for a WFI that does not trap, and a WFI is alone in W, so no
  // exception can come with it: the stall does not look at trap_req_i.exc, which depends on the
  // younger instruction's fate and through it on the W commit that the stall gates.
  assign wfi_stall_o = trap_req_i.wfi & ~irq_wake_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= 1'b0;
    end else begin
      sleep_q <= wfi_stall_o;
    end
  end

  assign sleep_o = sleep_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_trap_exc_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trap_req_i.exc && trap_req_i.mret))
  else $error("od_trap: exception and MRET in one cycle");

  a_trap_refetch_alone :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    refetch_i |-> !(trap_req_i.exc || trap_req_i.mret)
  )
  else $error("od_trap: refetch together with an exception or MRET");

  // The redirect is a one-cycle pulse: events at W are separated by the pipeline refill.
  a_trap_redirect_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_o.valid |=> !redirect_o.valid)
  else $error("od_trap: redirect valid in two consecutive cycles");

  // A new trap event needs the flush of the previous one to have emptied the pipeline.
  a_trap_wfi_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_req_i.wfi |-> !trap_req_i.exc)
  else $error("od_trap: WFI together with an exception");

  a_trap_flush_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |=> !flush_o)
  else $error("od_trap: flush in two consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
