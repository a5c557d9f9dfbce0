// od_dbg_access: core access port of the debug unit (doc/debug.rst, Resets). It executes one
// operation of od_dbg_exec at a time against the core: run commands, the halt cause, GPR, FPR,
// CSR and debug-PC accesses of a halted core, memory accesses through the debug ports of the
// three TCM arbiters or the BIU, loop-buffer and cache reads.
// Function: an operation is accepted with op_take_i, the take of the responder side of the
// reset-domain handshake (od_rdc_handshake in od_dbg_core), which also holds the operation word
// (op_i) and the result (error code and read data, op_done_o with op_err_o and op_rdata_o in the
// completing cycle) across a reset. A register access needs halted_i at acceptance (else
// ERR_NOT_HALTED) and
// takes one cycle on the core's ports (two for a CSR write: legality check, then write
// broadcast). A memory access decodes its address region: ITCM, X DTCM and Y DTCM go to the TCM
// debug ports (held until granted, read data or the partial write's merge in the cycle after the
// grant; an uncorrectable word ends it with ERR_ECC), other addresses but the core-local region
// to the BIU port (held until granted, one response). An ITCM write pulses lb_inval_o one cycle
// after its grant. Resume and step of a halted core complete when the core has left halt.
// Latency: register operations 2 to 3 cycles, memory 3 plus the grant wait (and the BIU
// response), loop-buffer reads 3, cache reads 4 (IC_SEL write 2), each from op_take_i.
// Handshakes: port requests from registers, held while they wait. Resets: the core reset
// (asynchronous; abandons the operation) and the debug reset via dbg_live_i (synchronized: no
// new operation; the current one ends, its result dropped by the handshake).
module od_dbg_access
  import od_dbg_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             rf_req_t     = od_dbg_pkg::od_dbg_rf_req_t,
    parameter  type             rf_rsp_t     = od_dbg_pkg::od_dbg_rf_rsp_t,
    parameter  type             pc_wr_t      = od_dbg_pkg::od_dbg_pc_wr_t,
    parameter  type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter  type             csr_wr_t     = od_pkg::od_csr_wr_t,
    parameter  type             itcm_req_t   = od_tcm_pkg::od_itcm_req_t,
    parameter  type             itcm_rsp_t   = od_tcm_pkg::od_itcm_rsp_t,
    parameter  type             dtcm_req_t   = od_tcm_pkg::od_dtcm_req_t,
    parameter  type             dtcm_rsp_t   = od_tcm_pkg::od_dtcm_rsp_t,
    parameter  type             biu_req_t    = od_dbg_pkg::od_dbg_biu_req_t,
    parameter  type             biu_rsp_t    = od_dbg_pkg::od_dbg_biu_rsp_t,
    localparam int unsigned     LbSets       = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned     LbIdxW       = $clog2(LbSets),
    localparam int unsigned     LbIdxPW      = (LbIdxW > 0) ? LbIdxW : 1,
    localparam int unsigned     LbWayW       = $clog2(Cfg.lb_ways),
    localparam int unsigned     LbWayPW      = (LbWayW > 0) ? LbWayW : 1
) (
    // Clock and reset
    input  logic                             clk_i,          // core clock
    input  logic                             rst_ni,         // core reset
    input  logic                             dbg_live_i,     // 0: debug reset (synchronized)
    // Operation handshake (responder side of od_rdc_handshake)
    input  logic                             op_take_i,      // the operation is accepted
    input  od_dbg_op_t                       op_i,           // the operation
    output logic                             op_done_o,      // it completes in this cycle
    output od_dbg_err_e                      op_err_o,       // its error code
    output logic               [       31:0] op_rdata_o,     // its read data
    // Run control (od_dbg_run)
    output logic                             cmd_halt_o,     // halt command, one cycle
    output logic                             cmd_resume_o,   // resume command, one cycle
    output logic                             cmd_step_o,     // step command, one cycle
    input  logic               [       31:0] cause_i,        // REG_CAUSE value
    input  logic                             halted_i,       // the core is halted
    // Register access of a halted core (od_core)
    output rf_req_t                          gpr_req_o,      // GPR read or write
    input  rf_rsp_t                          gpr_rsp_i,      // GPR value
    output rf_req_t                          fpr_req_o,      // FPR read or write
    input  rf_rsp_t                          fpr_rsp_i,      // FPR value or missing FPU
    output csr_rd_req_t                      csr_rd_req_o,   // CSR read and legality check
    output logic                             csr_rd_we_o,    // the access writes
    input  od_pkg::word_t                    csr_rdata_i,    // CSR value
    input  logic                             csr_illegal_i,  // the access is illegal
    output csr_wr_t                          csr_wr_o,       // CSR write broadcast
    input  od_pkg::word_t                    dpc_i,          // PC of the next instruction
    output pc_wr_t                           dpc_wr_o,       // new next PC
    // TCM debug requesters (od_tcm_arb debug ports)
    output itcm_req_t                        itcm_req_o,     // ITCM request
    input  logic                             itcm_gnt_i,     // accepted
    input  itcm_rsp_t                        itcm_rsp_i,     // read data after the grant
    output dtcm_req_t                        xdtcm_req_o,    // X DTCM request
    input  logic                             xdtcm_gnt_i,    // accepted
    input  dtcm_rsp_t                        xdtcm_rsp_i,    // read data after the grant
    output dtcm_req_t                        ydtcm_req_o,    // Y DTCM request
    input  logic                             ydtcm_gnt_i,    // accepted
    input  dtcm_rsp_t                        ydtcm_rsp_i,    // read data after the grant
    output logic                             lb_inval_o,     // an ITCM write was performed
    // BIU debug port (addresses outside the TCMs and the core-local region)
    output biu_req_t                         biu_req_o,      // request, held until gnt
    input  logic                             biu_gnt_i,      // accepted
    input  biu_rsp_t                         biu_rsp_i,      // response
    // Loop-buffer debug read port (od_loop_buffer)
    output logic                             lb_req_o,       // read one line
    output logic               [LbIdxPW-1:0] lb_set_o,       // its set
    output logic               [LbWayPW-1:0] lb_way_o,       // its way
    input  logic                             lb_valid_i,     // response of last cycle's read
    input  od_pkg::line_addr_t               lb_line_i,      // line address held
    input  logic                             lb_v_i,         // valid bit
    input  logic                             lb_e_i,         // executed bit
    input  logic                             lb_l_i,         // lock bit
    input  logic               [       63:0] lb_data_i,      // line data
    // Instruction cache inspection port (od_icache through od_dsp_top)
    output od_dbg_ic_req_t                   ic_rd_o,        // one read of the IC_SEL position
    input  od_dbg_ic_rsp_t                   ic_rd_i         // its answer, two cycles later
);

  import od_tcm_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_dbg_access: illegal configuration");
  end
  // Port types must have the layout of the structs the code assigns field by field
  localparam int unsigned RfReqW = $bits(rf_req_t);
  localparam int unsigned RfReqRef = $bits(od_dbg_rf_req_t);
  localparam int unsigned RfRspW = $bits(rf_rsp_t);
  localparam int unsigned RfRspRef = $bits(od_dbg_rf_rsp_t);
  localparam int unsigned PcWrW = $bits(pc_wr_t);
  localparam int unsigned PcWrRef = $bits(od_dbg_pc_wr_t);
  localparam int unsigned BiuReqW = $bits(biu_req_t);
  localparam int unsigned BiuReqRef = $bits(od_dbg_biu_req_t);
  localparam int unsigned BiuRspW = $bits(biu_rsp_t);
  localparam int unsigned BiuRspRef = $bits(od_dbg_biu_rsp_t);
  localparam int unsigned CsrRdW = $bits(csr_rd_req_t);
  localparam int unsigned CsrRdRef = $bits(od_pkg::od_csr_rd_req_t);
  localparam int unsigned CsrWrW = $bits(csr_wr_t);
  localparam int unsigned CsrWrRef = $bits(od_pkg::od_csr_wr_t);
  localparam int unsigned ItcmReqW = $bits(itcm_req_t);
  localparam int unsigned ItcmReqRef = $bits(od_itcm_req_t);
  localparam int unsigned ItcmRspW = $bits(itcm_rsp_t);
  localparam int unsigned ItcmRspRef = $bits(od_itcm_rsp_t);
  localparam int unsigned DtcmReqW = $bits(dtcm_req_t);
  localparam int unsigned DtcmReqRef = $bits(od_dtcm_req_t);
  localparam int unsigned DtcmRspW = $bits(dtcm_rsp_t);
  localparam int unsigned DtcmRspRef = $bits(od_dtcm_rsp_t);
  localparam bit PortsOk = (RfReqW == RfReqRef) && (RfRspW == RfRspRef) && (PcWrW == PcWrRef) &&
      (BiuReqW == BiuReqRef) && (BiuRspW == BiuRspRef) && (CsrRdW == CsrRdRef) &&
      (CsrWrW == CsrWrRef);
  localparam bit TcmOk = (ItcmReqW == ItcmReqRef) && (ItcmRspW == ItcmRspRef) &&
      (DtcmReqW == DtcmReqRef) && (DtcmRspW == DtcmRspRef);

  if (!PortsOk) begin : g_check_types
    $error("od_dbg_access: port types must have the layout of the od_dbg_pkg and od_pkg structs");
  end
  if (!TcmOk) begin : g_check_tcm
    $error("od_dbg_access: TCM types must have the layout of the od_tcm_pkg structs");
  end

  // Instruction cache window (doc/icache.rst, Register and CSR map): ICINFO and the IC_SEL bits
  // that exist (way, fetch line, the set index of the configuration)
  localparam int unsigned IcSets = Cfg.icache_bytes / (2 * 32);
  localparam int unsigned IcIdxW = $clog2(IcSets);
  localparam logic [31:0] IcInfo = {4'd0, 4'd5, 4'd0, 4'(Cfg.icache_ways), 16'(IcSets)};
  localparam logic [15:0] IcSelMask = 16'((1 << (IcIdxW + 4)) - 1) & 16'hFFF7;

  logic [15:0] ic_sel_q;  // IC_SEL

  localparam logic [31:0] ItcmMask = Cfg.itcm_bytes - 1;
  localparam logic [31:0] XdtcmMask = Cfg.xdtcm_bytes - 1;
  localparam logic [31:0] YdtcmMask = Cfg.ydtcm_bytes - 1;

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    P_IDLE     = 4'd0,   // no operation, or the result is held
    P_FIN      = 4'd1,   // the result was decided at acceptance
    P_RUN      = 4'd2,   // the run command is presented to od_dbg_run
    P_RUN_WAIT = 4'd3,   // waiting for the core to leave the halted state
    P_REG      = 4'd4,   // register access on the core's port
    P_CSR_WR   = 4'd5,   // CSR write broadcast after a legal check
    P_TCM      = 4'd6,   // TCM request waits for its grant
    P_TCM_RD   = 4'd7,   // TCM read data arrives
    P_BIU      = 4'd8,   // BIU request waits for its grant
    P_BIU_RSP  = 4'd9,   // waiting for the BIU response
    P_LB       = 4'd10,  // loop-buffer read request
    P_LB_RSP   = 4'd11,  // loop-buffer response
    P_IC       = 4'd12,  // instruction cache read request
    P_IC_RSP   = 4'd13   // waiting for the cache's answer
  } acc_state_e;

  typedef enum logic [1:0] {
    TGT_ITCM  = 2'd0,
    TGT_XDTCM = 2'd1,
    TGT_YDTCM = 2'd2,
    TGT_BIU   = 2'd3
  } mem_tgt_e;

  acc_state_e         state_q;
  acc_state_e         state_d;
  od_dbg_op_t         opq;  // the operation being executed
  logic               run_wait_q;  // a resume or step of a halted core waits for it to run
  mem_tgt_e           tgt_q;  // memory target
  od_dbg_err_e        acc_err_q;  // result decided at acceptance (P_FIN)
  logic        [31:0] acc_rdata_q;
  logic               accept;

  // The handshake takes an operation only from its settled synchronized state, with no
  // operation running and none presented across a reset, and never while the synchronized debug
  // reset shows (od_rdc_handshake). A take may pulse while the core reset asserts: it loads only
  // flops that the core reset holds and registers read only after the next take loads them.
  assign accept = op_take_i;

  // -----------------------------------------------------------------------------------------------
  // Acceptance: first state, or the result when the operation needs no port
  // -----------------------------------------------------------------------------------------------
  acc_state_e                acc_state;
  od_dbg_err_e               acc_err;
  logic               [31:0] acc_rdata;
  logic                      acc_run_wait;
  mem_tgt_e                  acc_tgt;
  od_pkg::od_region_e        acc_region;
  logic               [ 2:0] run_bits;
  logic               [ 5:0] lb_line;

  assign acc_region = od_pkg::addr_region(Cfg, op_i.addr);
  assign run_bits   = op_i.wdata[CMD_STEP:CMD_HALT];
  assign lb_line    = op_i.addr[9:4];

  always_comb begin : p_accept
    acc_state    = P_FIN;
    acc_err      = ERR_NONE;
    acc_rdata    = '0;
    acc_run_wait = 1'b0;
    acc_tgt      = TGT_BIU;
    unique case (op_i.kind)
      OP_RUN: begin
        if ((run_bits != 3'b001) && (run_bits != 3'b010) && (run_bits != 3'b100)) begin
          acc_err = ERR_ILLEGAL;
        end else if (run_bits[CMD_STEP] && !halted_i) begin
          acc_err = ERR_NOT_HALTED;
        end else begin
          acc_state    = P_RUN;
          acc_run_wait = !run_bits[CMD_HALT] && halted_i;
        end
      end
      OP_CAUSE: acc_rdata = cause_i;
      OP_GPR, OP_FPR, OP_CSR: begin
        if (!halted_i) begin
          acc_err = ERR_NOT_HALTED;
        end else begin
          acc_state = P_REG;
        end
      end
      OP_PC: begin
        if (!halted_i) begin
          acc_err = ERR_NOT_HALTED;
        end else if (!op_i.we) begin
          acc_rdata = dpc_i;
        end else if (op_i.wdata[0]) begin
          acc_err = ERR_ILLEGAL;
        end else begin
          acc_state = P_REG;
        end
      end
      OP_MEM: begin
        if (!dbg_aligned(op_i.size, op_i.addr[1:0])) begin
          acc_err = ERR_ALIGN;
        end else begin
          unique case (acc_region)
            od_pkg::REGION_ITCM: begin
              acc_state = P_TCM;
              acc_tgt   = TGT_ITCM;
            end
            od_pkg::REGION_XDTCM: begin
              acc_state = P_TCM;
              acc_tgt   = TGT_XDTCM;
            end
            od_pkg::REGION_YDTCM: begin
              acc_state = P_TCM;
              acc_tgt   = TGT_YDTCM;
            end
            od_pkg::REGION_AXI: acc_state = P_BIU;
            default:            acc_err = ERR_ACCESS;
          endcase
        end
      end
      OP_LB: begin
        if ((32'(lb_line) >= Cfg.lb_lines) || (op_i.addr[3:2] > 2'(LB_WORD_HI)) || op_i.we) begin
          acc_err = ERR_ILLEGAL;
        end else begin
          acc_state = P_LB;
        end
      end
      OP_IC: begin
        // IC_SEL and IC_INFO are answered here, the other words read the cache
        unique case (32'(op_i.addr[4:2]))
          IC_WORD_SEL:  acc_rdata = op_i.we ? '0 : 32'(ic_sel_q);
          IC_WORD_INFO: acc_rdata = IcInfo;
          default:      acc_state = P_IC;
        endcase
      end
      default:  acc_err = ERR_ILLEGAL;
    endcase
  end

  always_ff @(posedge clk_i) begin : p_op
    if (accept) begin
      opq        <= op_i;
      run_wait_q <= acc_run_wait;
      tgt_q      <= acc_tgt;
    end
  end

  // The result decided at acceptance, handed to the handshake when the operation completes
  always_ff @(posedge clk_i) begin : p_acc_res
    if (accept) begin
      acc_err_q   <= acc_err;
      acc_rdata_q <= acc_rdata;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Memory data lanes of the operation being executed
  // -----------------------------------------------------------------------------------------------
  logic [ 3:0] be4;  // byte enables in the 32-bit word
  logic [31:0] wdata32;  // write data in its lanes
  logic [31:0] size_bits;  // data bits of the access size
  logic [31:0] rword;  // read word of the target holding the access

  assign be4 = dbg_be(opq.size, opq.addr[1:0]);

  always_comb begin : p_lanes
    case (opq.size)
      2'd0:    size_bits = 32'h0000_00FF;
      2'd1:    size_bits = 32'h0000_FFFF;
      default: size_bits = 32'hFFFF_FFFF;
    endcase
    wdata32 = (opq.wdata & size_bits) << {opq.addr[1:0], 3'b000};
  end

  od_itcm_req_t    itcm_req;
  od_dtcm_req_t    xdtcm_req;
  od_dtcm_req_t    ydtcm_req;
  od_itcm_rsp_t    itcm_rsp;
  od_dtcm_rsp_t    xdtcm_rsp;
  od_dtcm_rsp_t    ydtcm_rsp;
  logic            tcm_gnt;  // the grant of the target TCM
  logic            tcm_rvalid;  // the read data of the target TCM
  logic            tcm_rerr;  // ... has an uncorrectable ECC word in the accessed word
  logic            tcm_werr;  // the partial write granted last cycle was dropped (ECC)
  logic            tcm_part;  // the write is partial (a read-modify-write in the bank)
  od_dbg_biu_rsp_t biu_rsp;

  assign biu_rsp   = od_dbg_biu_rsp_t'(biu_rsp_i);

  assign itcm_rsp  = od_itcm_rsp_t'(itcm_rsp_i);
  assign xdtcm_rsp = od_dtcm_rsp_t'(xdtcm_rsp_i);
  assign ydtcm_rsp = od_dtcm_rsp_t'(ydtcm_rsp_i);

  always_comb begin : p_tcm_req
    itcm_req        = '0;
    itcm_req.valid  = (state_q == P_TCM) && (tgt_q == TGT_ITCM);
    itcm_req.we     = opq.we;
    itcm_req.addr   = tcm_addr_t'(opq.addr & ItcmMask);
    itcm_req.be     = opq.addr[2] ? {be4, 4'b0000} : {4'b0000, be4};
    itcm_req.wdata  = {wdata32, wdata32};
    xdtcm_req       = '0;
    xdtcm_req.valid = (state_q == P_TCM) && (tgt_q == TGT_XDTCM);
    xdtcm_req.we    = opq.we;
    xdtcm_req.addr  = tcm_addr_t'(opq.addr & XdtcmMask);
    xdtcm_req.be    = be4;
    xdtcm_req.wdata = wdata32;
    ydtcm_req       = xdtcm_req;
    ydtcm_req.valid = (state_q == P_TCM) && (tgt_q == TGT_YDTCM);
    ydtcm_req.addr  = tcm_addr_t'(opq.addr & YdtcmMask);
  end

  assign itcm_req_o  = itcm_req_t'(itcm_req);
  assign xdtcm_req_o = dtcm_req_t'(xdtcm_req);
  assign ydtcm_req_o = dtcm_req_t'(ydtcm_req);

  always_comb begin : p_tcm_sel
    unique case (tgt_q)
      TGT_ITCM: begin
        tcm_gnt    = itcm_gnt_i;
        tcm_rvalid = itcm_rsp.rvalid;
        rword      = opq.addr[2] ? itcm_rsp.rdata[63:32] : itcm_rsp.rdata[31:0];
        tcm_rerr   = itcm_rsp.err[opq.addr[2]];
        tcm_werr   = itcm_rsp.err != '0;
        tcm_part   = 1'b1;
      end
      TGT_XDTCM: begin
        tcm_gnt    = xdtcm_gnt_i;
        tcm_rvalid = xdtcm_rsp.rvalid;
        rword      = xdtcm_rsp.rdata;
        tcm_rerr   = xdtcm_rsp.err[0];
        tcm_werr   = xdtcm_rsp.err[0];
        tcm_part   = be4 != 4'hF;
      end
      TGT_YDTCM: begin
        tcm_gnt    = ydtcm_gnt_i;
        tcm_rvalid = ydtcm_rsp.rvalid;
        rword      = ydtcm_rsp.rdata;
        tcm_rerr   = ydtcm_rsp.err[0];
        tcm_werr   = ydtcm_rsp.err[0];
        tcm_part   = be4 != 4'hF;
      end
      default: begin
        tcm_gnt    = 1'b0;
        tcm_rvalid = 1'b0;
        rword      = biu_rsp.rdata;
        tcm_rerr   = 1'b0;
        tcm_werr   = 1'b0;
        tcm_part   = 1'b0;
      end
    endcase
  end

  od_dbg_biu_req_t biu_req;

  always_comb begin : p_biu_req
    biu_req       = '0;
    biu_req.valid = (state_q == P_BIU);
    biu_req.we    = opq.we;
    biu_req.addr  = opq.addr;
    biu_req.size  = opq.size;
    biu_req.be    = be4;
    biu_req.wdata = wdata32;
  end

  assign biu_req_o = biu_req_t'(biu_req);

  // An ITCM write changes lines the loop buffer may hold: invalidate it after the grant
  logic lb_inval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lb_inval
    if (!rst_ni) begin
      lb_inval_q <= 1'b0;
    end else begin
      lb_inval_q <= (state_q == P_TCM) && (tgt_q == TGT_ITCM) && opq.we && itcm_gnt_i;
    end
  end

  assign lb_inval_o = lb_inval_q;

  // -----------------------------------------------------------------------------------------------
  // Register and run-control ports
  // -----------------------------------------------------------------------------------------------
  od_dbg_rf_req_t         gpr_req;
  od_dbg_rf_req_t         fpr_req;
  od_dbg_rf_rsp_t         gpr_rsp;
  od_dbg_rf_rsp_t         fpr_rsp;
  od_dbg_pc_wr_t          dpc_wr;
  od_pkg::od_csr_rd_req_t csr_rd_req;
  od_pkg::od_csr_wr_t     csr_wr;

  assign gpr_rsp = od_dbg_rf_rsp_t'(gpr_rsp_i);
  assign fpr_rsp = od_dbg_rf_rsp_t'(fpr_rsp_i);

  always_comb begin : p_reg_ports
    gpr_req         = '0;
    gpr_req.valid   = (state_q == P_REG) && (opq.kind == OP_GPR);
    gpr_req.we      = opq.we;
    gpr_req.idx     = opq.addr[4:0];
    gpr_req.wdata   = opq.wdata;
    fpr_req         = gpr_req;
    fpr_req.valid   = (state_q == P_REG) && (opq.kind == OP_FPR);
    csr_rd_req      = '0;
    csr_rd_req.re   = (state_q == P_REG) && (opq.kind == OP_CSR);
    csr_rd_req.addr = opq.addr[11:0];
    csr_wr          = '0;
    csr_wr.we       = (state_q == P_CSR_WR);
    csr_wr.addr     = opq.addr[11:0];
    csr_wr.wdata    = opq.wdata;
    dpc_wr          = '0;
    dpc_wr.we       = (state_q == P_REG) && (opq.kind == OP_PC);
    dpc_wr.pc       = opq.wdata;
  end

  assign gpr_req_o    = rf_req_t'(gpr_req);
  assign fpr_req_o    = rf_req_t'(fpr_req);
  assign csr_rd_req_o = csr_rd_req_t'(csr_rd_req);
  assign csr_rd_we_o  = csr_rd_req.re && opq.we;
  assign csr_wr_o     = csr_wr_t'(csr_wr);
  assign dpc_wr_o     = pc_wr_t'(dpc_wr);

  assign cmd_halt_o   = (state_q == P_RUN) && opq.wdata[CMD_HALT];
  assign cmd_resume_o = (state_q == P_RUN) && opq.wdata[CMD_RESUME];
  assign cmd_step_o   = (state_q == P_RUN) && opq.wdata[CMD_STEP];

  // Loop-buffer line i: set i mod sets, way i / sets
  logic [5:0] lbq_line;

  assign lbq_line = opq.addr[9:4];
  assign lb_req_o = (state_q == P_LB);
  assign lb_set_o = (LbIdxW > 0) ? LbIdxPW'(lbq_line) : '0;
  assign lb_way_o = (LbWayW > 0) ? LbWayPW'(lbq_line >> LbIdxW) : '0;

  // Instruction cache window: IC_SEL (core clock; reset by the core reset and, at a clock edge,
  // by the synchronized debug reset, as the other debug registers of the core side) and the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ic_sel
    if (!rst_ni) begin
      ic_sel_q <= '0;
    end else if (!dbg_live_i) begin
      ic_sel_q <= '0;
    end else if (accept && (op_i.kind == OP_IC) && op_i.we &&
                 (32'(op_i.addr[4:2]) == IC_WORD_SEL)) begin
      ic_sel_q <= op_i.wdata[15:0] & IcSelMask;
    end
  end

  always_comb begin : p_ic_rd
    ic_rd_o       = '0;
    ic_rd_o.valid = (state_q == P_IC);
    ic_rd_o.sel   = ic_sel_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Execution: next state and the result of the cycle that completes the operation
  // -----------------------------------------------------------------------------------------------
  logic               fin;  // the operation completes in this cycle
  logic               fin_set;  // ... and this cycle provides its result
  od_dbg_err_e        fin_err;
  logic        [31:0] fin_rdata;
  logic        [31:0] lb_word;
  logic        [31:0] ic_word;

  always_comb begin : p_lb_word
    case (32'(opq.addr[3:2]))
      LB_WORD_TAG: lb_word = {lb_line_i, lb_l_i, lb_e_i, lb_v_i};
      LB_WORD_LO:  lb_word = lb_data_i[31:0];
      default:     lb_word = lb_data_i[63:32];
    endcase
  end

  always_comb begin : p_ic_word
    case (32'(opq.addr[4:2]))
      IC_WORD_TAG:  ic_word = ic_rd_i.tag;
      IC_WORD_DLO:  ic_word = ic_rd_i.data[31:0];
      IC_WORD_DHI:  ic_word = ic_rd_i.data[63:32];
      IC_WORD_DPAR: ic_word = 32'(ic_rd_i.dpar);
      default:      ic_word = '0;
    endcase
  end

  always_comb begin : p_exec
    state_d   = state_q;
    fin       = 1'b0;
    fin_set   = 1'b0;
    fin_err   = ERR_NONE;
    fin_rdata = '0;
    unique case (state_q)
      P_IDLE: begin
        if (accept) begin
          state_d = acc_state;
        end
      end
      P_FIN: begin
        state_d = P_IDLE;
        fin     = 1'b1;
      end
      P_RUN: begin
        if (run_wait_q) begin
          state_d = P_RUN_WAIT;
        end else begin
          state_d = P_IDLE;
          fin     = 1'b1;
          fin_set = 1'b1;
        end
      end
      P_RUN_WAIT: begin
        if (!halted_i) begin
          state_d = P_IDLE;
          fin     = 1'b1;
          fin_set = 1'b1;
        end
      end
      P_REG: begin
        state_d = P_IDLE;
        fin     = 1'b1;
        fin_set = 1'b1;
        unique case (opq.kind)
          OP_GPR: begin
            fin_err   = gpr_rsp.err ? ERR_ILLEGAL : ERR_NONE;
            fin_rdata = opq.we ? '0 : gpr_rsp.rdata;
          end
          OP_FPR: begin
            fin_err   = fpr_rsp.err ? ERR_ILLEGAL : ERR_NONE;
            fin_rdata = opq.we ? '0 : fpr_rsp.rdata;
          end
          OP_CSR: begin
            if (csr_illegal_i) begin
              fin_err = ERR_ILLEGAL;
            end else if (opq.we) begin
              state_d = P_CSR_WR;
              fin     = 1'b0;
              fin_set = 1'b0;
            end else begin
              fin_rdata = csr_rdata_i;
            end
          end
          default: fin_rdata = '0;
        endcase
      end
      P_CSR_WR: begin
        state_d = P_IDLE;
        fin     = 1'b1;
        fin_set = 1'b1;
      end
      P_TCM: begin
        if (tcm_gnt) begin
          if (opq.we && !tcm_part) begin
            state_d = P_IDLE;
            fin     = 1'b1;
            fin_set = 1'b1;
          end else begin
            state_d = P_TCM_RD;
          end
        end
      end
      P_TCM_RD: begin
        // a read's data, or the merge of a partial write, one cycle after the grant
        if (opq.we) begin
          state_d = P_IDLE;
          fin     = 1'b1;
          fin_set = 1'b1;
          if (tcm_werr) begin
            fin_err = ERR_ECC;
          end
        end else if (tcm_rvalid) begin
          state_d   = P_IDLE;
          fin       = 1'b1;
          fin_set   = 1'b1;
          fin_rdata = dbg_extract(rword, opq.size, opq.addr[1:0]);
          if (tcm_rerr) begin
            fin_err = ERR_ECC;
          end
        end
      end
      P_BIU: begin
        if (biu_gnt_i) begin
          state_d = P_BIU_RSP;
        end
      end
      P_BIU_RSP: begin
        if (biu_rsp.valid) begin
          state_d = P_IDLE;
          fin     = 1'b1;
          fin_set = 1'b1;
          if (biu_rsp.err) begin
            fin_err = ERR_ACCESS;
          end else if (!opq.we) begin
            fin_rdata = dbg_extract(rword, opq.size, opq.addr[1:0]);
          end
        end
      end
      P_LB:    state_d = P_LB_RSP;
      P_IC:    state_d = P_IC_RSP;
      P_IC_RSP: begin
        if (ic_rd_i.valid) begin
          state_d   = P_IDLE;
          fin       = 1'b1;
          fin_set   = 1'b1;
          fin_rdata = ic_word;
        end
      end
      P_LB_RSP: begin
        if (lb_valid_i) begin
          state_d   = P_IDLE;
          fin       = 1'b1;
          fin_set   = 1'b1;
          fin_rdata = lb_word;
        end
      end
      default: state_d = P_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state
    if (!rst_ni) begin
      state_q <= P_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // A debug reset alone does not cut an operation: the requests on the core's ports stay as they
  // are and the operation runs to its end (a TCM or BIU request to its grant and its data or
  // response), so every receiver sees a whole transaction and nothing changes between clock
  // edges; the handshake drops its result. The result of the completing cycle goes to the
  // handshake's answer register: the port's result (fin_set) or the one decided at acceptance.
  assign op_done_o  = fin;
  assign op_err_o   = fin_set ? fin_err : acc_err_q;
  assign op_rdata_o = fin_set ? fin_rdata : acc_rdata_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // TCM and BIU requests stay presented, unchanged, until granted (doc/tcm.rst).
  a_itcm_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_req.valid && !itcm_gnt_i |=> itcm_req.valid && $stable(
      itcm_req
  ))
  else $error("od_dbg_access: ITCM request changed before its grant");

  a_xdtcm_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xdtcm_req.valid && !xdtcm_gnt_i |=> xdtcm_req.valid && $stable(
      xdtcm_req
  ))
  else $error("od_dbg_access: X DTCM request changed before its grant");

  a_ydtcm_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ydtcm_req.valid && !ydtcm_gnt_i |=> ydtcm_req.valid && $stable(
      ydtcm_req
  ))
  else $error("od_dbg_access: Y DTCM request changed before its grant");

  a_biu_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    biu_req.valid && !biu_gnt_i |=> biu_req.valid && $stable(
      biu_req
  ))
  else $error("od_dbg_access: BIU request changed before its grant");

  // At most one port request at a time
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        itcm_req.valid,
        xdtcm_req.valid,
        ydtcm_req.valid,
        biu_req.valid,
        lb_req_o,
        ic_rd_o.valid,
        gpr_req.valid,
        fpr_req.valid,
        csr_rd_req.re,
        csr_wr.we,
        dpc_wr.we
      }
  ))
  else $error("od_dbg_access: two core ports used in one cycle");

  // A TCM read returns its data in the cycle after the grant (a partial write waits there for
  // its merge, without data); a loop-buffer read likewise.
  a_tcm_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == P_TCM_RD) && !opq.we |-> tcm_rvalid)
  else $error("od_dbg_access: TCM read data missing in the cycle after the grant");

  a_lb_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == P_LB_RSP) |-> lb_valid_i)
  else $error("od_dbg_access: loop-buffer response missing");

  // The cache answers an inspection read two cycles after it (doc/icache.rst, Debug)
  a_ic_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ic_rd_o.valid |-> ##2 ic_rd_i.valid)
  else $error("od_dbg_access: instruction cache answer missing two cycles after the read");

  // Register ports are used only while the core is halted
  a_reg_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gpr_req.valid || fpr_req.valid || csr_rd_req.re || csr_wr.we || dpc_wr.we) |-> halted_i)
  else $error("od_dbg_access: register port used while the core runs");

  // A debug reset alone: no operation accepted while it is shown.
  a_dbg_reset_no_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dbg_live_i |-> !accept)
  else $error("od_dbg_access: operation accepted during the synchronized debug reset");

  // The state machine and the handshake agree: an operation is accepted only when idle (the
  // handshake asserts that it completes only while accepted).
  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (state_q == P_IDLE))
  else $error("od_dbg_access: operation accepted while another runs");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
