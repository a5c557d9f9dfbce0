// od_core_id: D stage of od_core.
// Function: decodes both instructions of the align bundle (two od_decode), reads the register
// file (od_regfile: ports 0/1 for position 0, 2/3 for position 1, write-through from W), decides
// the issue (od_issue) with the interlocks and forwarding selects of od_scoreboard, and forms
// the D/E1 record of each bundle position (the instruction, the operands captured in D, pc +
// length, the registered forwarding selects) with the steering (d_swap_o: slot 0 takes
// position 1) and the per-slot valid bits. od_core_ex holds the D/E1 register, steers the
// positions into the slots, applies the D-stage exception and adds the branch target. The issue
// logic, the interlocks, the selects and the read ports use the records before the exception
// override and take the exceptions last. FP side: od_fpr_file (read ports 0..2: rs1, rs2, rs3
// of the FPU operation, slot 1; port 3: the FSW data, slot 0; writes: FLW at W, FPU at FW) and
// od_fp_scoreboard; their D/E1 part is d_fp_o (register in od_core_fp).
// consume_o goes to the align unit in the same cycle; it does not depend on the late kill of
// the bundle (mispredict, trap, interrupt take): each is followed by a registered redirect that
// empties the align unit. issue_hold_i (a trap unit register) keeps the bundle during an
// interrupt entry, d_block_i (debug) per position. While halted, read port 0 of the GPR and FPR
// files serves the debug unit.
// Latency: combinational to the D/E1 register; the scoreboard and the register file are
// updated at the clock edge. Handshakes: consume_o (align unit).
module od_core_id
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                      clk_i,            // clock
    input  logic                      rst_ni,           // reset, active low
    // Bundle from the align unit
    input  od_bundle_t                bundle_i,         // [0] older
    output logic       [         1:0] consume_o,        // instructions taken
    // Processor state
    input  logic                      umode_i,          // user mode
    input  logic                      fs_off_i,         // mstatus.FS is Off
    input  logic       [         2:0] frm_i,            // committed frm
    // Pipeline state and control
    input  logic                      e1_hold_i,        // E1 keeps its contents
    input  logic                      e2_hold_i,        // E2 keeps its contents
    input  logic                      w_hold_i,         // W keeps its contents
    input  logic                      flush_i,          // trap flush from W
    input  logic                      iss_kill_i,       // the bundle issuing
                                                        // now is discarded
    input  logic                      issue_hold_i,     // interrupt entry: no issue
    input  logic       [         1:0] d_block_i,        // debug: position may not issue
    input  logic                      pipe_empty_i,     // E1, E2, W are empty
    input  logic                      serial_busy_i,    // serializing in flight
    input  logic       [NUM_SLOT-1:0] e1_wr_ok_i,       // E1 slot writes (late)
    input  logic       [NUM_SLOT-1:0] e1_kill_i,        // E1 slot is discarded
    // Register file write ports (W)
    input  logic       [         2:0] rf_we_i,          // slot 0, slot 1, rd_y
    input  reg_idx_t   [         2:0] rf_waddr_i,       // register
    input  word_t      [         2:0] rf_wdata_i,       // value
    // FPR file write ports: FLW at W, FPU at FW
    input  logic                      fl_we_i,          // FLW commits
    input  reg_idx_t                  fl_waddr_i,       // its FPR
    input  word_t                     fl_wdata_i,       // its data (W register)
    input  logic                      fw_we_i,          // FPU FW write
    input  reg_idx_t                  fw_waddr_i,       // its FPR (registered)
    input  word_t                     fw_wdata_i,       // its value (late)
    // Debug register reads of a halted core: read port 0 of each file
    input  logic                      dbg_rd_i,         // halted: port 0 takes the debug index
    input  reg_idx_t                  dbg_gpr_idx_i,    // GPR to read
    output word_t                     dbg_gpr_rdata_o,  // its value
    input  reg_idx_t                  dbg_fpr_idx_i,    // FPR to read
    output word_t                     dbg_fpr_rdata_o,  // its value
    // D/E1 records
    output logic       [NUM_SLOT-1:0] d_valid_o,        // slot issues (not killed)
    output logic                      d_swap_o,         // slot 0 takes position 1
    output od_e1_rec_t [NUM_SLOT-1:0] d_pos_o,          // record per bundle position
    output od_fp_e1_t  [NUM_SLOT-1:0] d_fp_o,           // FPR operands per slot
    // Events
    output logic                      ev_dual_o,        // two instructions issue
    output logic                      ev_stall_o        // D interlock cycle
);

  import od_dec_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Decode
  // -----------------------------------------------------------------------------------------------
  od_dec_t [NUM_SLOT-1:0] dec;  // with the exception override (E1 tracking of the scoreboards)
  od_dec_t [NUM_SLOT-1:0] dec_pre;  // before it (issue, interlocks, selects, read ports, record)
  logic    [NUM_SLOT-1:0] dec_exc;  // exception found in D (late: the legality check)

  for (genvar p = 0; p < NUM_SLOT; p++) begin : g_dec
    od_decode #(
        .Cfg(Cfg)
    ) u_decode (
        .inst_i   (bundle_i[p]),
        .umode_i  (umode_i),
        .fs_off_i (fs_off_i),
        .frm_i    (frm_i),
        .dec_o    (dec[p]),
        .dec_pre_o(dec_pre[p])
    );
    assign dec_exc[p] = dec[p].exc;
  end

  // -----------------------------------------------------------------------------------------------
  // Register file reads: ports 2p and 2p+1 serve bundle position p
  // -----------------------------------------------------------------------------------------------
  reg_idx_t [2*NUM_SLOT-1:0] rf_raddr;
  word_t    [2*NUM_SLOT-1:0] rf_rdata;

  // While halted nothing issues, so port 0 serves the debug unit (select from a register). The
  // addresses come before the exception override: an excepting instruction's operands are unused.
  always_comb begin : p_raddr
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      rf_raddr[2*p]   = dec_pre[p].ra;
      rf_raddr[2*p+1] = dec_pre[p].rb;
    end
    if (dbg_rd_i) begin
      rf_raddr[0] = dbg_gpr_idx_i;
    end
  end

  assign dbg_gpr_rdata_o = rf_rdata[0];

  od_regfile #(
      .Cfg  (Cfg),
      .NumRd(2 * NUM_SLOT),
      .NumWr(3)
  ) u_regfile (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata),
      .we_i   (rf_we_i),
      .waddr_i(rf_waddr_i),
      .wdata_i(rf_wdata_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Scoreboard and issue
  // -----------------------------------------------------------------------------------------------
  logic        [NUM_SLOT-1:0] d_stall;
  logic        [NUM_SLOT-1:0] gpr_stall;
  logic        [NUM_SLOT-1:0] fp_stall;
  od_fwd_sel_t [NUM_SLOT-1:0] d_sel_a;
  od_fwd_sel_t [NUM_SLOT-1:0] d_sel_b;
  logic        [NUM_SLOT-1:0] slot_valid;
  logic                       swap;
  od_dec_t     [NUM_SLOT-1:0] slot_dec;
  logic        [NUM_SLOT-1:0] iss_valid;

  od_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .d_dec_i      (dec_pre),
      .d_exc_i      (dec_exc),
      .d_stall_i    (d_stall),
      .d_block_i    (d_block_i),
      .e1_free_i    (!e1_hold_i && !issue_hold_i),
      .pipe_empty_i (pipe_empty_i),
      .serial_busy_i(serial_busy_i),
      .consume_o    (consume_o),
      .slot_valid_o (slot_valid),
      .swap_o       (swap),
      .ev_dual_o    (ev_dual_o),
      .ev_stall_o   (ev_stall_o)
  );

  // od_issue ignores the interlock of an excepting instruction (it has no sources)
  assign d_stall = gpr_stall | fp_stall;

  always_comb begin : p_slot_dec
    slot_dec[0] = swap ? dec[1] : dec[0];
    slot_dec[1] = swap ? dec[0] : dec[1];
    iss_valid   = slot_valid & {NUM_SLOT{!iss_kill_i}};
  end

  od_scoreboard #(
      .Cfg(Cfg)
  ) u_scoreboard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .d_dec_i    (dec_pre),
      .d_stall_o  (gpr_stall),
      .d_sel_a_o  (d_sel_a),
      .d_sel_b_o  (d_sel_b),
      .iss_valid_i(iss_valid),
      .iss_dec_i  (slot_dec),
      .e1_wr_ok_i (e1_wr_ok_i),
      .e1_kill_i  (e1_kill_i),
      .e1_hold_i  (e1_hold_i),
      .e2_hold_i  (e2_hold_i),
      .flush_i    (flush_i)
  );

  // -----------------------------------------------------------------------------------------------
  // FPR file and FPR scoreboard. A bundle holds at most one FPU operation that can issue (slot 1
  // only) and one FSW (slot 0 only); when both positions hold one, the older is the one that can
  // issue now, so the ports serve the older of them.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned FpRdPorts = 4;

  logic                            fpu_pos;  // position of the FPU operation
  logic                            fst_pos;  // position of the FSW
  reg_idx_t   [FpRdPorts-1:0]      fp_raddr;
  word_t      [FpRdPorts-1:0]      fp_rdata;
  od_fp_sel_t [ NUM_SLOT-1:0][2:0] fp_sel;

  // The port addresses come from the opcode and the register fields of the expanded instruction
  // (not from the decoded record, whose exception override is deep): for an instruction that
  // turns out illegal the value read is never used.
  // The BF16 operations (custom-0, f3 = 101, f2 != 00) are FPU operations; BFDOT reads its
  // operand c from FPR rd (bits [11:7]) instead of rs3 (bits [31:27]).
  function automatic logic is_bf16_ins(logic [6:0] opc, logic [2:0] f3, logic [1:0] f2);
    return (opc == od_isa_pkg::OPC_CUSTOM0) && (f3 == od_isa_pkg::C0_UNARY) && (f2 != 2'b00);
  endfunction

  function automatic logic is_fpu_ins(logic [6:0] opc, logic [2:0] f3, logic [1:0] f2);
    return (opc inside {od_isa_pkg::OPC_OP_FP, od_isa_pkg::OPC_MADD, od_isa_pkg::OPC_MSUB,
                            od_isa_pkg::OPC_NMSUB, od_isa_pkg::OPC_NMADD}) ||
        is_bf16_ins(opc, f3, f2);
  endfunction

  assign fpu_pos = !is_fpu_ins(
      bundle_i[0].instr[6:0], bundle_i[0].instr[14:12], bundle_i[0].instr[26:25]
  );
  assign fst_pos = (bundle_i[0].instr[6:0] != od_isa_pkg::OPC_STORE_FP);

  always_comb begin : p_fp_raddr
    fp_raddr[0] = dbg_rd_i ? dbg_fpr_idx_i : bundle_i[fpu_pos].instr[19:15];
    fp_raddr[1] = bundle_i[fpu_pos].instr[24:20];
    fp_raddr[2] = is_bf16_ins(bundle_i[fpu_pos].instr[6:0], bundle_i[fpu_pos].instr[14:12],
                              bundle_i[fpu_pos].instr[26:25]) ? bundle_i[fpu_pos].instr[11:7] :
        bundle_i[fpu_pos].instr[31:27];
    fp_raddr[3] = bundle_i[fst_pos].instr[24:20];
  end

  od_fpr_file #(
      .Cfg  (Cfg),
      .NumRd(FpRdPorts)
  ) u_fpr_file (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .raddr_i   (fp_raddr),
      .rdata_o   (fp_rdata),
      .ld_we_i   (fl_we_i),
      .ld_waddr_i(fl_waddr_i),
      .ld_wdata_i(fl_wdata_i),
      .fw_we_i   (fw_we_i),
      .fw_waddr_i(fw_waddr_i),
      .fw_wdata_i(fw_wdata_i)
  );

  od_fp_scoreboard #(
      .Cfg(Cfg)
  ) u_fp_scoreboard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .d_dec_i    (dec_pre),
      .d_stall_o  (fp_stall),
      .d_sel_o    (fp_sel),
      .iss_valid_i(iss_valid),
      .iss_dec_i  (slot_dec),
      .e1_kill_i  (e1_kill_i),
      .fw_we_i    (fw_we_i),
      .fw_idx_i   (fw_waddr_i),
      .e1_hold_i  (e1_hold_i),
      .e2_hold_i  (e2_hold_i),
      .w_hold_i   (w_hold_i),
      .flush_i    (flush_i)
  );

  assign dbg_fpr_rdata_o = fp_rdata[0];

  // slot 1 takes the FPU operation's operands, slot 0 the FSW data (operand b)
  always_comb begin : p_fp_rec
    d_fp_o[1].a     = fp_rdata[0];
    d_fp_o[1].b     = fp_rdata[1];
    d_fp_o[1].c     = fp_rdata[2];
    d_fp_o[1].sel_a = fp_sel[fpu_pos][0];
    d_fp_o[1].sel_b = fp_sel[fpu_pos][1];
    d_fp_o[1].sel_c = fp_sel[fpu_pos][2];
    d_fp_o[0].a     = '0;
    d_fp_o[0].b     = fp_rdata[3];
    d_fp_o[0].c     = '0;
    d_fp_o[0].sel_a = FPSEL_OPND;
    d_fp_o[0].sel_b = fp_sel[fst_pos][1];
    d_fp_o[0].sel_c = FPSEL_OPND;
  end

  // -----------------------------------------------------------------------------------------------
  // Position records: the record before the exception override with the exception fields, the
  // operands captured in D and the sequential PC (od_core_ex applies the exception and adds the
  // branch target pc + immediate from the registered fields)
  // -----------------------------------------------------------------------------------------------
  od_e1_rec_t [NUM_SLOT-1:0] pos_rec;

  always_comb begin : p_pos_rec
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      pos_rec[p].older         = 1'b0;
      pos_rec[p].pc            = bundle_i[p].pc;
      pos_rec[p].raw           = bundle_i[p].raw;
      pos_rec[p].rvc           = bundle_i[p].rvc;
      pos_rec[p].pred_taken    = bundle_i[p].pred_taken;
      pos_rec[p].pred_target   = bundle_i[p].pred_target;
      pos_rec[p].loop_end      = bundle_i[p].loop_end;
      pos_rec[p].seq_pc        = bundle_i[p].pc + (bundle_i[p].rvc ? 32'd2 : 32'd4);
      pos_rec[p].dec           = dec_pre[p];
      pos_rec[p].dec.exc       = dec[p].exc;
      pos_rec[p].dec.exc_cause = dec[p].exc_cause;
      pos_rec[p].dec.exc_tval  = dec[p].exc_tval;
      case (dec_pre[p].opa_sel)
        OPA_RS:   pos_rec[p].opa = rf_rdata[2*p];
        OPA_PC:   pos_rec[p].opa = bundle_i[p].pc;
        OPA_ZERO: pos_rec[p].opa = '0;
        OPA_IMM:  pos_rec[p].opa = dec_pre[p].imm;
        default:  pos_rec[p].opa = dec_pre[p].imm;
      endcase
      pos_rec[p].opb   = (dec_pre[p].opb_sel == OPB_IMM) ? dec_pre[p].imm : rf_rdata[2*p+1];
      // forwarding applies to register operands only
      pos_rec[p].sel_a = (dec_pre[p].opa_sel == OPA_RS) ? d_sel_a[p] : FWD_OPND;
      pos_rec[p].sel_b = (dec_pre[p].opb_sel == OPB_RS) ? d_sel_b[p] : FWD_OPND;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Records by position; the older flag is the steering's (position 0 is the older one)
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_d_out
    d_pos_o          = pos_rec;
    d_pos_o[0].older = 1'b1;
    d_pos_o[1].older = 1'b0;
    d_swap_o         = swap;
    d_valid_o        = iss_valid;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_bundle_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bundle_i[1].valid |-> bundle_i[0].valid)
  else $error("od_core_id: younger instruction valid without an older one");
  a_consume_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((consume_o == 2'd0) || bundle_i[0].valid) && ((consume_o != 2'd2) || bundle_i[1].valid) &&
    (consume_o != 2'd3))
  else $error("od_core_id: consume exceeds the valid instructions");
  a_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_valid != '0) |-> !e1_hold_i)
  else $error("od_core_id: issue into an occupied E1");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
