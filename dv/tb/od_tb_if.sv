// od_tb_if: the signals the class-based environment sees: clocks, resets, reset-sampled inputs,
// the retire bundle and the status outputs of od_dsp_top; the two AXI4 ports with the
// sampling strobe of the bus agents; an observation of the Y DTCM bank arbiter; and probes of
// the interrupt path, of the debug outputs into the core and of the instruction cache.
// The model-only bench (tb_ref_only) compiles this interface without the design's files: it
// then takes od_axi_pkg (the structs of the AXI ports) from here. The full bench has compiled
// od_axi_pkg with the design already (its typedef header defines OD_AXI_TYPEDEF_SVH).
`ifndef OD_AXI_TYPEDEF_SVH
`include "od_axi_pkg.sv"
`endif
// the APB agent's interface (od_env_pkg names it); the full bench lists it in tb.f as well
`include "od_apb_if.sv"

interface od_tb_if (
  input logic clk,
  input logic dbg_clk
);
  logic                      rst_n = 1'b0;       // low from time 0 (power-up reset)
  logic                      dbg_rst_n = 1'b0;
  logic [31:0]               boot_addr;
  logic [31:0]               hart_id;
  logic                      ecc_init = 1'b0;    // od_dsp_top ecc_init_i (a test may set it)
  logic                      trace_ready = 1'b1; // od_dsp_top trace_ready_i (a test may clear it)
  od_pkg::od_trace_port_t    trace;              // od_dsp_top trace_o
  od_pkg::od_retire_bundle_t retire;
  logic                      sleep;
  logic                      halted;
  logic                      bus_err;

  // AXI4 slave port of the design: requests driven by the AXI master agent (idle until it
  // drives them), responses from the design
  od_axi_pkg::slv_req_t      axis_req = '0;
  od_axi_pkg::slv_rsp_t      axis_rsp;
  // AXI4 master port of the design: requests from the design, responses driven by the AXI
  // slave agent (idle until it drives them)
  od_axi_pkg::mst_req_t      axim_req;
  od_axi_pkg::mst_rsp_t      axim_rsp = '0;
  // Bus-agent timing: agents drive after the falling clock edge and sample on the rising edge
  // of smp, which comes shortly before every rising clock edge (tb_top), so that they see the
  // values that edge captures, combinational responses included
  logic                      smp;

  // Y DTCM arbiter observation (doc/tcm.rst ports of od_tcm_arb): the core request (valid and
  // byte offset) and grant, the AXI-slave request and grant per bank, bank busy (held partial
  // write) and the forced slot. Read only; for the bank-conflict cover points and the
  // starvation bound.
  logic                      y_core_valid;
  logic [31:0]               y_core_addr;
  logic                      y_core_gnt;
  logic [1:0]                y_slv_valid;
  logic [1:0]                y_slv_gnt;
  logic [1:0]                y_busy;
  logic                      y_force;

  // Interrupt sources: the pins irq_i of the design, driven by the interrupt agent at a random
  // phase of the core clock (bits above Cfg.irq_sources are not connected)
  logic [63:0]               irq = '0;
  // Interrupt probes (dv/tb/od_tb_irq_probe.svh, read only). irq_probes is 1 when the design
  // has the interrupt controller at the top and the trap unit's interrupt hooks; else every
  // probe below is 0 and the interrupt tests fail.
  logic                      irq_probes;
  // od_irq_ctrl (u_irq) ports: reset, synchronized external inputs (u_sync), trap side,
  // mip outputs, bus-error capture and the register port
  logic                      irq_rst_n;
  logic [63:0]               irq_sync;
  logic [3:0]                irq_level;
  logic [3:0]                irq_thresh;
  logic                      irq_msie;
  logic                      irq_mtie;
  logic                      irq_meie;
  logic                      irq_cand_valid;
  logic [6:0]                irq_cand_id;
  logic [3:0]                irq_cand_prio;
  logic                      irq_req;
  logic                      irq_claim;
  logic [6:0]                irq_claim_id;
  logic                      irq_complete;
  logic [6:0]                irq_complete_id;
  logic                      irq_msip;
  logic                      irq_mtip;
  logic                      irq_meip;
  logic                      irq_berr_in;
  logic [31:0]               irq_berr_addr;
  logic [31:0]               irq_ecc_rdata;    // od_irq_ctrl ecc_rdata_i, ecc_ce_i, ecc_ue_i
  logic                      irq_ecc_ce;
  logic                      irq_ecc_ue;
  logic                      irq_berr_out;
  logic                      irq_reg_valid;
  logic                      irq_reg_we;
  logic [31:0]               irq_reg_addr;
  logic [3:0]                irq_reg_be;
  logic [31:0]               irq_reg_wdata;
  logic                      irq_rsp_valid;
  logic [31:0]               irq_rsp_rdata;
  logic                      irq_rsp_err;
  // od_trap (u_core.u_cs.u_trap) ports: take (D and E1 killed), issue hold, retire mark, chain,
  // vector word read, the W-stage events and the redirect to fetch
  logic                      trap_kill;
  logic                      trap_hold;
  logic                      trap_mark;
  logic                      trap_mark_ovf;
  logic                      trap_chain;
  logic                      trap_vec_done;
  logic                      trap_exc;
  logic                      trap_mret;
  logic                      trap_wfi;
  logic                      trap_serial;
  logic                      trap_redir_valid;
  logic [2:0]                trap_redir_cause;
  logic [31:0]               trap_redir_pc;
  // od_csr (u_core.u_cs.u_csr): mstatus.MIE and the privilege
  logic                      csr_mie;
  logic [1:0]                csr_priv;
  // D stage: the bundle of od_align (u_core.u_front.u_align.bundle_o), valid and PC per slot,
  // and the loop-end marks
  logic [1:0]                d_valid;
  logic [1:0][31:0]          d_pc;
  logic [1:0]                d_loop_end;
  // store buffer (od_dsp_top): full, and a drain request to the ITCM
  logic                      sb_full;
  logic                      sb_itcm_drain;
  // Debug outputs as their core-clock receivers take them (dv/tb/od_tb_dbg_probe.svh, read
  // only), for od_dbg_rdc_checker: the run control and configuration at od_core's ports (halt
  // request, CTRL.EBREAK_HALT, interrupt mask, issue block, watchpoint hits), the register
  // ports, the loop-buffer read and invalidation at od_core's ports, the TCM debug requests at
  // the three arbiters, the BIU debug request at the BIU, the run commands of the access port
  // at od_dbg_run; the configuration write enable of od_dbg_exec and the configuration as
  // od_dbg_run takes it (halt on reset, every breakpoint, every watchpoint's address, mask and
  // control; entry n in bits [32n+31:32n], [2n+1:2n] for the controls); and the core's
  // synchronized reset. A struct is carried as its bits, zero-extended to DbgProbeW. For the
  // debug-reset sweeps: the start of an operation of od_dbg_exec, before its synchronizer into
  // od_dbg_access.
  localparam int unsigned    DbgProbeW = 128;
  logic                      dbg_core_halt_req;
  logic                      dbg_core_ebreak_halt;
  logic                      dbg_core_irq_mask;
  logic [1:0]                dbg_core_issue_block;
  logic [3:0]                dbg_core_wp_hit;
  logic [DbgProbeW-1:0]      dbg_core_gpr_req;
  logic [DbgProbeW-1:0]      dbg_core_fpr_req;
  logic [DbgProbeW-1:0]      dbg_core_csr_rd_req;
  logic                      dbg_core_csr_rd_we;
  logic [DbgProbeW-1:0]      dbg_core_csr_wr;
  logic [DbgProbeW-1:0]      dbg_core_dpc_wr;
  logic [DbgProbeW-1:0]      dbg_core_lb_rd;       // {read, set, way}
  logic                      dbg_core_lb_inval;
  logic [DbgProbeW-1:0]      dbg_itcm_req;
  logic [DbgProbeW-1:0]      dbg_xdtcm_req;
  logic                      dbg_xdtcm_gnt;        // debug request granted (X DTCM)
  logic [DbgProbeW-1:0]      dbg_ydtcm_req;
  logic [DbgProbeW-1:0]      dbg_biu_req;
  logic [2:0]                dbg_run_cmd;          // {halt, resume, step}
  logic                      dbg_cfg_wr;           // a configuration write ends this cycle
  logic                      dbg_run_hor;          // CTRL.HALT_ON_RESET
  logic [DbgProbeW-1:0]      dbg_run_bp;           // BP_ADDR[n]
  logic [DbgProbeW-1:0]      dbg_run_wp_addr;      // WP_ADDR[n]
  logic [DbgProbeW-1:0]      dbg_run_wp_mask;      // WP_MASK[n]
  logic [7:0]                dbg_run_wp_ctrl;      // WP_CTRL[n]
  logic                      core_rst_n;
  logic                      dbg_exec_op_start;
  // Synchronizer skew hook (od_tb_skew.svh): armed, and core cycles in which it took effect
  logic                      skew_armed;
  logic [31:0]               skew_cycles;
  // Instruction-cache probes (dv/tb/od_tb_ic_probe.svh, read only), for od_ic_coverage
  logic                      ic_hit;               // od_icache evt_o
  logic                      ic_miss;
  logic                      ic_prefetch;
  logic                      ic_nl_pf;             // next-line prefetch decided (od_icache_ctrl)
  logic                      ic_cmd_pf;            // odicpf probe loads (od_icache_state)
  logic                      ic_bypass;            // an uncached read taken (od_icache_port)
  logic                      ic_en;                // odicctl.EN (od_icache route_en_o)
  logic [1:0]                ic_alloc;             // odicctl.ALLOC (od_icache_regs ctl_o)
  logic [1:0]                ic_lock;              // odicctl.LOCK
  logic                      ic_fill_take;         // a fill request taken (od_icache fill port)
  logic                      ic_fill_burst;
  logic                      ic_fill_beat;         // a fill beat, and its bus error
  logic                      ic_fill_err;
  logic                      ic_perr;              // parity event (od_icache_regs perr_i)
  logic                      ic_perr_tag;          // ... of a tag
  logic                      ic_csr_we;            // committed CSR write (od_icache csr_wr_i)
  logic [11:0]               ic_csr_addr;
  logic                      ic_fencei;            // FENCE.I commit
  logic                      ic_dbg_rd;            // debug inspection read (dbg_rd_i)
  logic                      ic_dbg_inval;         // debug-write invalidation
endinterface
