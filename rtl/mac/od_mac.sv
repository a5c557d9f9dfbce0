// od_mac: MAC unit of slot 1 with the four 40-bit accumulators (doc/mac.rst).
// Function: E1 (od_mac_e1) computes four 16 x 16 lane products (byte products beside two of
// them) and their sums in carry-save form; E2 reads each accumulator operand (the W result when
// the W instruction writes it, else the committed value), accumulates with one 41-bit add and
// 40-bit saturation per accumulate lane (od_mac_acc; a complex MAC uses both for its pair) and
// extracts to the GPR result (od_mac_extract); W holds the speculative accumulator results,
// which become architectural with commit_i. CSRs acc0l..acc3h and odflags [11:8] (V flags), the
// accumulator predicate read port, the in-flight write masks and the shadow-stack hooks.
// Latency: MAC to MAC on one accumulator back to back (E2 to E2 forwarding through the W
// register); extract to GPR at the end of E2. The unit never stalls. A killed instruction
// (kill_e1_i, kill_e2_i) or a predicated-off one (e1_pred_off_i, registered) changes nothing.
// Handshakes: none; stage controls from od_core; the lockstep and commit rules are asserted.
// Clock gating: od_clk_gate on the E2 record, the W values and the accumulator file, enabled
// exactly when those registers load (the load enables stay, so gating never changes function).
module od_mac
  import od_pkg::*;
  import od_mac_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             mac_req_t    = od_mac_pkg::od_mac_req_t,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t
) (
    // Clock and reset
    input  logic                      clk_i,          // clock
    input  logic                      rst_ni,         // asynchronous reset, active low
    input  logic                      test_en_i,      // scan enable: clock gates on
    // Pipeline control from od_core
    input  logic                      e1_adv_i,       // E1 moves to E2
    input  logic                      e2_adv_i,       // E2 moves to W
    input  logic                      w_adv_i,        // W leaves (commit or trap)
    input  logic                      kill_e1_i,      // discard the slot-1 E1 instruction
    input  logic                      kill_e2_i,      // discard the slot-1 E2 instruction
    input  logic                      commit_i,       // the slot-1 W instruction commits
    input  logic                      e1_pred_off_i,  // E1 instruction predicated off (late)
    // E1 request
    input  mac_req_t                  req_i,          // slot-1 MAC-class instruction in E1
    output logic        [NUM_ACC-1:0] acc_wr_e1_o,    // accumulators the E1 request writes
    // E2 result
    output logic                      e2_valid_o,     // E2 holds a MAC-class instruction
    output word_t                     e2_result_o,    // GPR result (extracts, ACCRL, ACCRH)
    output od_dflags_t                e2_dflags_o,    // its dynamic flags
    output logic        [NUM_ACC-1:0] acc_wr_e2_o,    // accumulators the E2 instruction writes
    // W (speculative) results, retire record
    output logic        [NUM_ACC-1:0] w_acc_we_o,     // accumulators the W instruction writes
    output acc_t        [        1:0] w_acc_wdata_o,  // [0] lower index, [1] upper index
    output logic                      busy_o,         // E2 or W holds a MAC-class instruction
    // Accumulator predicate read port (E1)
    input  acc_idx_t                  pr_idx_i,       // accumulator the predicate tests
    output od_dflags_t                pr_dflags_o,    // its latest flags
    // CSR bus
    input  csr_rd_req_t               csr_rd_req_i,   // read in E1
    output csr_rd_rsp_t               csr_rd_rsp_o,   // hit and data for acc0l..acc3h
    input  csr_wr_t                   csr_wr_i,       // write at W
    output logic        [NUM_ACC-1:0] acc_v_o,        // committed V flags (odflags [11:8])
    // Shadow-stack hooks
    output acc_t        [NUM_ACC-1:0] ss_acc_o,       // committed accumulators
    input  logic                      ss_restore_i,   // restore the state below
    input  acc_t        [NUM_ACC-1:0] ss_acc_i,       // accumulator values
    input  logic        [NUM_ACC-1:0] ss_v_i          // V flags
);

  import od_isa_pkg::CSR_ACC0L;
  import od_isa_pkg::CSR_ODFLAGS;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mac: illegal configuration");
  end
  // widths of the type parameters and of the package structs they must match
  localparam int unsigned ReqW = $bits(mac_req_t);
  localparam int unsigned CsrRdReqW = $bits(csr_rd_req_t);
  localparam int unsigned CsrRdRspW = $bits(csr_rd_rsp_t);
  localparam int unsigned CsrWrW = $bits(csr_wr_t);
  localparam int unsigned PkgReqW = $bits(od_mac_req_t);
  localparam int unsigned PkgCsrRdReqW = $bits(od_csr_rd_req_t);
  localparam int unsigned PkgCsrRdRspW = $bits(od_csr_rd_rsp_t);
  localparam int unsigned PkgCsrWrW = $bits(od_csr_wr_t);

  if ((ReqW != PkgReqW) || (CsrRdReqW != PkgCsrRdReqW) || (CsrRdRspW != PkgCsrRdRspW) ||
      (CsrWrW != PkgCsrWrW)) begin : g_check_types
    $error("od_mac: request and CSR bus types must have the layout of their package structs");
  end
  if ((NUM_ACC != 4) || (MAC_LANES != 2)) begin : g_check_acc
    $error("od_mac: built for four accumulators and two lanes");
  end

  localparam int unsigned OdflagsAccLsb = 8;  // odflags [11:8]: V of acc3..acc0
  localparam int unsigned AccHiW = ACC_W - XLEN;  // guard bits, the acc{i}h field
  localparam logic [11:0] CsrAccLast = CSR_ACC0L + 12'(2 * NUM_ACC - 1);

  od_mac_req_t    req;
  // The CSR hit decode ignores re: the merge in od_csr qualifies it (doc/trap.rst).
  /* verilator lint_off UNUSEDSIGNAL */
  od_csr_rd_req_t csr_rd_req;
  /* verilator lint_on UNUSEDSIGNAL */
  od_csr_wr_t     csr_wr;

  assign req        = od_mac_req_t'(req_i);
  assign csr_rd_req = od_csr_rd_req_t'(csr_rd_req_i);
  assign csr_wr     = od_csr_wr_t'(csr_wr_i);

  // -----------------------------------------------------------------------------------------------
  // E1: products, sums, move rows and the E2 controls
  // -----------------------------------------------------------------------------------------------
  od_mac_e2_t e2_d;

  od_mac_e1 #(
      .Cfg(Cfg)
  ) u_e1 (
      .req_i    (req),
      .e2_o     (e2_d),
      .wr_mask_o(acc_wr_e1_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Register loads and clock gates. The gate enables are the load enables.
  // -----------------------------------------------------------------------------------------------
  logic e2_valid_q;
  logic e2_off_q;  // E2 instruction predicated off
  logic w_valid_q;
  logic e2_load;  // E1/E2 record loads
  logic w_load;  // W values load
  logic acc_load;  // some accumulator loads
  logic clk_e2;
  logic clk_w;
  logic clk_acc;

  assign e2_load = e1_adv_i && req.valid;
  assign w_load  = e2_adv_i && e2_valid_q;

  od_clk_gate u_cg_e2 (
      .clk_i    (clk_i),
      .en_i     (e2_load),
      .test_en_i(test_en_i),
      .clk_o    (clk_e2)
  );

  od_clk_gate u_cg_w (
      .clk_i    (clk_i),
      .en_i     (w_load),
      .test_en_i(test_en_i),
      .clk_o    (clk_w)
  );

  od_clk_gate u_cg_acc (
      .clk_i    (clk_i),
      .en_i     (acc_load),
      .test_en_i(test_en_i),
      .clk_o    (clk_acc)
  );

  // -----------------------------------------------------------------------------------------------
  // E1/E2 register: valid and predicated-off bits reset, the record on the gated clock
  // -----------------------------------------------------------------------------------------------
  od_mac_e2_t e2_q;
  logic       e2_valid_d;

  always_comb begin : p_e2_valid
    if (e1_adv_i) begin
      e2_valid_d = req.valid && !kill_e1_i && !kill_e2_i;
    end else if (e2_adv_i || kill_e2_i) begin
      e2_valid_d = 1'b0;
    end else begin
      e2_valid_d = e2_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_e2_ctrl
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_off_q   <= 1'b0;
    end else begin
      e2_valid_q <= e2_valid_d;
      if (e1_adv_i) begin
        e2_off_q <= e1_pred_off_i;
      end
    end
  end

  always_ff @(posedge clk_e2) begin : p_e2_data
    if (e2_load) begin
      e2_q <= e2_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Accumulator file and W register (declared here: both are E2 operand sources)
  // -----------------------------------------------------------------------------------------------
  acc_t     [  NUM_ACC-1:0]                acc_q;
  logic     [  NUM_ACC-1:0]                acc_v_q;
  logic     [MAC_LANES-1:0]                w_we_q;  // W lane writes (valid and not predicated off)
  acc_idx_t [MAC_LANES-1:0]                w_idx_q;
  acc_t     [MAC_LANES-1:0]                w_val_q;
  logic     [MAC_LANES-1:0]                w_v_q;

  // -----------------------------------------------------------------------------------------------
  // E2: accumulator operand read with forwarding from W (selects from registers only)
  // -----------------------------------------------------------------------------------------------
  acc_idx_t [MAC_LANES-1:0]                rd_idx;  // port p reads src | p
  logic     [MAC_LANES-1:0][MAC_LANES-1:0] w_hit;  // [port][W lane] forwarding select
  acc_t     [MAC_LANES-1:0]                opnd;  // forwarded accumulator value per port

  always_comb begin : p_fwd
    for (int unsigned p = 0; p < MAC_LANES; p++) begin
      rd_idx[p] = e2_q.src | acc_idx_t'(p);
      for (int unsigned l = 0; l < MAC_LANES; l++) begin
        w_hit[p][l] = w_we_q[l] && (w_idx_q[l] == rd_idx[p]);
      end
      opnd[p] = (w_hit[p] == '0) ? acc_q[rd_idx[p]] : '0;
      for (int unsigned l = 0; l < MAC_LANES; l++) begin
        opnd[p] = opnd[p] | (w_hit[p][l] ? w_val_q[l] : '0);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2: accumulate and extract
  // -----------------------------------------------------------------------------------------------
  acc_t  [MAC_LANES-1:0]                 lane_res;
  logic  [MAC_LANES-1:0]                 lane_v;
  // Port 1 serves only the upper half of EXTRP: its 32-bit extract is not used (synthesis removes
  // that logic).
  /* verilator lint_off UNUSEDSIGNAL */
  word_t [MAC_LANES-1:0]                 ext32;
  logic  [MAC_LANES-1:0]                 sat32;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [MAC_LANES-1:0][MAC_LANE_W-1:0] ext16;
  logic  [MAC_LANES-1:0]                 sat16;

  for (genvar l = 0; l < MAC_LANES; l++) begin : g_e2
    od_mac_acc #(
        .Cfg(Cfg)
    ) u_acc (
        .acc_i   (opnd[l]),
        .opnd_i  (e2_q.opnd),
        .rows_i  (e2_q.rows[l]),
        .vpre_i  (e2_q.vpre[l]),
        .result_o(lane_res[l]),
        .v_o     (lane_v[l])
    );

    od_mac_extract #(
        .Cfg(Cfg)
    ) u_extract (
        .acc_i  (opnd[l]),
        .sh_i   (e2_q.sh),
        .rnd_i  (e2_q.rnd),
        .sat_i  (e2_q.sat),
        .ext32_o(ext32[l]),
        .sat32_o(sat32[l]),
        .ext16_o(ext16[l]),
        .sat16_o(sat16[l])
    );
  end

  // GPR result (0 while E2 is empty)
  word_t result;
  logic  result_v;

  always_comb begin : p_result
    result   = '0;
    result_v = 1'b0;
    unique case (e2_q.res)
      RES_EXTR: begin
        result   = ext32[0];
        result_v = sat32[0];
      end
      RES_EXTRH: begin
        result   = word_t'($signed(ext16[0]));
        result_v = sat16[0];
      end
      RES_EXTRP: begin
        result   = {ext16[1], ext16[0]};
        result_v = sat16[0] || sat16[1];
      end
      RES_ACCRL: result = opnd[0][XLEN-1:0];
      RES_ACCRH: result = word_t'($signed(opnd[0][ACC_W-1:XLEN]));
      RES_NONE: begin
        result   = '0;
        result_v = 1'b0;
      end
      default: begin
        result   = '0;
        result_v = 1'b0;
      end
    endcase
    if (!e2_valid_q) begin
      result   = '0;
      result_v = 1'b0;
    end
  end

  assign e2_valid_o  = e2_valid_q;
  assign e2_result_o = result;
  assign e2_dflags_o = '{z: (result == '0), s: result[XLEN-1], v: result_v};

  // lane writes of the E2 instruction and their accumulators
  logic     [MAC_LANES-1:0] e2_we;
  acc_idx_t [MAC_LANES-1:0] e2_widx;

  always_comb begin : p_e2_we
    acc_wr_e2_o = '0;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      e2_we[l]   = e2_valid_q && !e2_off_q && e2_q.we[l];
      e2_widx[l] = e2_q.dst | acc_idx_t'(l);
      if (e2_we[l]) begin
        acc_wr_e2_o[e2_widx[l]] = 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2/W register: write enables and valid reset, the values on the gated clock
  // -----------------------------------------------------------------------------------------------
  logic                 e2_enter_w;  // the E2 instruction moves to W
  logic                 w_valid_d;
  logic [MAC_LANES-1:0] w_we_d;

  assign e2_enter_w = e2_adv_i && e2_valid_q && !kill_e2_i;

  always_comb begin : p_w_valid
    w_valid_d = w_valid_q;
    w_we_d    = w_we_q;
    if (w_adv_i) begin
      w_valid_d = e2_enter_w;
      w_we_d    = e2_enter_w ? e2_we : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_w_ctrl
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_we_q    <= '0;
    end else begin
      w_valid_q <= w_valid_d;
      w_we_q    <= w_we_d;
    end
  end

  always_ff @(posedge clk_w) begin : p_w_data
    if (w_load) begin
      w_idx_q <= e2_widx;
      w_val_q <= lane_res;
      w_v_q   <= lane_v;
    end
  end

  always_comb begin : p_w_out
    w_acc_we_o = '0;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      if (w_we_q[l]) begin
        w_acc_we_o[w_idx_q[l]] = 1'b1;
      end
    end
  end

  // lane 0 writes the lower index (dual operations write dst and dst | 1)
  assign w_acc_wdata_o = w_val_q;
  assign busy_o        = e2_valid_q || w_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Accumulator file: commit at W, CSR writes, shadow-stack restore
  // -----------------------------------------------------------------------------------------------
  logic               w_commit;  // the W instruction's writes become architectural
  logic               csr_flags_we;  // odflags write: V flags
  logic [NUM_ACC-1:0] csr_lo_we;  // acc{i}l write
  logic [NUM_ACC-1:0] csr_hi_we;  // acc{i}h write
  acc_t [NUM_ACC-1:0] acc_d;
  logic [NUM_ACC-1:0] acc_we;
  logic [NUM_ACC-1:0] acc_v_d;

  assign w_commit     = w_adv_i && commit_i && w_valid_q;
  assign csr_flags_we = csr_wr.we && (csr_wr.addr == CSR_ODFLAGS);

  always_comb begin : p_csr_wr_dec
    for (int unsigned k = 0; k < NUM_ACC; k++) begin
      csr_lo_we[k] = csr_wr.we && (csr_wr.addr == CSR_ACC0L + 12'(2 * k));
      csr_hi_we[k] = csr_wr.we && (csr_wr.addr == CSR_ACC0L + 12'(2 * k + 1));
    end
  end

  // priority: restore, then CSR write, then commit (the three never coincide; asserted)
  always_comb begin : p_acc_next
    acc_d   = acc_q;
    acc_we  = '0;
    acc_v_d = acc_v_q;
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      if (w_commit && w_we_q[l]) begin
        acc_d[w_idx_q[l]]   = w_val_q[l];
        acc_we[w_idx_q[l]]  = 1'b1;
        acc_v_d[w_idx_q[l]] = w_v_q[l];
      end
    end
    for (int unsigned k = 0; k < NUM_ACC; k++) begin
      if (csr_lo_we[k]) begin
        acc_d[k][XLEN-1:0] = csr_wr.wdata;
        acc_we[k]          = 1'b1;
        acc_v_d[k]         = 1'b0;
      end
      if (csr_hi_we[k]) begin
        acc_d[k][ACC_W-1:XLEN] = csr_wr.wdata[AccHiW-1:0];
        acc_we[k]              = 1'b1;
        acc_v_d[k]             = 1'b0;
      end
    end
    if (csr_flags_we) begin
      acc_v_d = csr_wr.wdata[OdflagsAccLsb+:NUM_ACC];
    end
    if (ss_restore_i) begin
      acc_d   = ss_acc_i;
      acc_we  = '1;
      acc_v_d = ss_v_i;
    end
  end

  assign acc_load = |acc_we;

  always_ff @(posedge clk_acc) begin : p_acc_data
    for (int unsigned k = 0; k < NUM_ACC; k++) begin
      if (acc_we[k]) begin
        acc_q[k] <= acc_d[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_acc_v
    if (!rst_ni) begin
      acc_v_q <= '0;
    end else begin
      acc_v_q <= acc_v_d;
    end
  end

  assign acc_v_o  = acc_v_q;
  assign ss_acc_o = acc_q;

  // -----------------------------------------------------------------------------------------------
  // Accumulator predicate read port: W result when W writes the accumulator, else committed
  // -----------------------------------------------------------------------------------------------
  logic [MAC_LANES-1:0] pr_hit;
  acc_t                 pr_val;
  logic                 pr_v;

  always_comb begin : p_pred_port
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      pr_hit[l] = w_we_q[l] && (w_idx_q[l] == pr_idx_i);
    end
    pr_val = (pr_hit == '0) ? acc_q[pr_idx_i] : '0;
    pr_v   = (pr_hit == '0) && acc_v_q[pr_idx_i];
    for (int unsigned l = 0; l < MAC_LANES; l++) begin
      pr_val = pr_val | (pr_hit[l] ? w_val_q[l] : '0);
      pr_v   = pr_v || (pr_hit[l] && w_v_q[l]);
    end
  end

  assign pr_dflags_o = '{z: (pr_val == '0), s: pr_val[ACC_W-1], v: pr_v};

  // -----------------------------------------------------------------------------------------------
  // CSR read (E1): acc{i}l, acc{i}h from the committed values; odflags is the branch file's
  // -----------------------------------------------------------------------------------------------
  od_csr_rd_rsp_t csr_rsp;
  acc_idx_t       csr_idx;

  assign csr_idx = csr_rd_req.addr[2:1];

  always_comb begin : p_csr_rd
    csr_rsp = '0;
    if ((csr_rd_req.addr >= CSR_ACC0L) && (csr_rd_req.addr <= CsrAccLast)) begin
      csr_rsp.hit = 1'b1;
      if (csr_rd_req.addr[0]) begin
        csr_rsp.rdata = word_t'($signed(acc_q[csr_idx][ACC_W-1:XLEN]));
      end else begin
        csr_rsp.rdata = acc_q[csr_idx][XLEN-1:0];
      end
    end
  end

  assign csr_rd_rsp_o = csr_rd_rsp_t'(csr_rsp);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // Lockstep: E1 moves only into an E2 that moves on (or is killed); E2 only into a W that leaves.
  a_mac_lockstep_e1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e1_adv_i && e2_valid_q && !kill_e2_i) |-> e2_adv_i)
  else $error("od_mac: E1 advanced into an occupied E2");
  a_mac_lockstep_e2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_adv_i && e2_valid_q && !kill_e2_i) |-> w_adv_i)
  else $error("od_mac: E2 advanced into an occupied W");
  a_mac_commit_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> w_adv_i)
  else $error("od_mac: commit while W is held");
  // A trap at W discards everything younger, E1 included.
  a_mac_kill_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_e2_i |-> kill_e1_i)
  else $error("od_mac: E2 killed without E1");
  // A W instruction that leaves without committing takes the E2 instruction (which used its
  // forwarded result) with it.
  a_mac_w_no_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_adv_i && w_valid_q && !commit_i) |-> kill_e2_i)
  else $error("od_mac: W instruction left uncommitted while E2 survives");
  // CSR writes and restores are serializing: no MAC-class instruction in E2 or W.
  a_mac_state_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((csr_lo_we != '0) || (csr_hi_we != '0) || csr_flags_we || ss_restore_i) |->
    (!e2_valid_q && !w_valid_q))
  else $error("od_mac: CSR write or restore beside a MAC-class instruction");
  a_mac_lane_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_we_q == '1) |-> (w_idx_q[0] != w_idx_q[1]))
  else $error("od_mac: both W lanes write one accumulator");
  for (genvar p = 0; p < MAC_LANES; p++) begin : g_assert_fwd
    a_mac_fwd_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(w_hit[p]))
    else $error("od_mac: more than one W lane forwards to one read port");
  end
  // Requests are legal encodings (decode raises illegal instruction for the others).
  logic req_known;
  logic req_legal;
  always_comb begin
    req_known = req.op inside {MOP_MACD, MOP_MSUD, MOP_MULD, MOP_MACS, MOP_MSUS, MOP_MULS,
                               MOP_MACXS, MOP_MACL, MOP_DOTSS, MOP_DOTUU, MOP_DOTSU, MOP_EXTR,
                               MOP_EXTRH, MOP_EXTRP, MOP_ACCRL, MOP_ACCRH, MOP_ACCWL, MOP_ACCWH,
                               MOP_ACCCLR, MOP_ACCMV} ||
        (Cfg.cmac_en && (req.op inside {MOP_CMAC, MOP_CMSU, MOP_CMUL}));
    req_legal = req_known &&
        !((req.op inside {MOP_MACD, MOP_MSUD, MOP_MULD}) && req.acc_d[0]) &&
        !((req.op == MOP_EXTRP) && req.acc_s[0]) &&
        !((req.op inside {MOP_DOTSS, MOP_DOTUU, MOP_DOTSU}) && req.frac) &&
        !((req.op inside {MOP_EXTR, MOP_EXTRH, MOP_EXTRP}) && (req.rnd == 2'b11));
  end
  a_mac_req_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req.valid && !kill_e1_i) |-> req_legal)
  else $error("od_mac: illegal MAC-class request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
