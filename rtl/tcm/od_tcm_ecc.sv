// od_tcm_ecc: ECC registers of the three TCMs in the core-local region (doc/tcm.rst, ECC;
// doc/irq.rst, Register map, 0x3100 to 0x3138).
// Function: check enables (ECCCTRL), status bits CEP and UEP (ECCSTAT; inputs of the interrupt
// sources N+3 and N+4; CEP also from the instruction cache's parity events), initialization
// commands and status (ECCINIT), saturating error counters per TCM (ECCCNT), the first-error
// record (ECCREC, ECCRECOFF), the one-shot injection (ECCINJ,
// ECCINJLO, ECCINJHI) presented to the selected bank until it is used. It takes the register
// writes of the interrupt controller's request port itself and answers reads with rdata_o in
// the request cycle (od_irq_regs decodes the offsets and registers the response).
// Latency: events of the banks act at the end of their cycle; register writes at the end of the
// request cycle; reads combinational.
// Handshakes: none (the register port accepts one request per cycle).
module od_tcm_ecc
  import od_pkg::*;
  import od_tcm_pkg::*;
  import od_irq_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             reg_req_t = od_irq_pkg::od_reg_req_t,
    localparam int unsigned     NT        = ECC_NUM_TCM,
    localparam int unsigned     NB        = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                             clk_i,         // clock
    input  logic                             rst_ni,        // asynchronous reset, low
    // Register port (the interrupt controller's request)
    input  reg_req_t                         reg_req_i,     // request
    output word_t                            rdata_o,       // read data of the request
    // Interrupt source inputs
    output logic                             ce_pend_o,     // ECCSTAT.CEP
    output logic                             ue_pend_o,     // ECCSTAT.UEP
    // Banks, per TCM t (0 ITCM, 1 X DTCM, 2 Y DTCM) and bank b
    output logic            [NT-1:0]         chk_en_o,      // check enable of TCM t
    output od_tcm_inj_t     [NT-1:0][NB-1:0] inj_o,         // injection armed for bank
    input  logic            [NT-1:0][NB-1:0] inj_used_i,    // ... applied this cycle
    output logic            [NT-1:0]         init_start_o,  // start the engine of TCM t
    input  logic            [NT-1:0]         init_busy_i,   // the engine of TCM t runs
    input  od_tcm_ecc_evt_t [NT-1:0][NB-1:0] evt_i,         // errors of the banks
    // Instruction cache parity event (doc/icache.rst): sets CEP, counted and recorded there
    input  logic                             ic_perr_i
);

  localparam int unsigned CntW = 16;  // each counter field
  localparam int unsigned OffW = 16;  // offset bits decoded

  typedef logic [CntW-1:0] cnt_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_tcm_ecc: illegal configuration");
  end
  if ($bits(reg_req_t) != $bits(od_reg_req_t)) begin : g_check_types
    $error("od_tcm_ecc: reg_req_t must have the layout of od_irq_pkg::od_reg_req_t");
  end
  if (NT != 3) begin : g_check_nt
    $error("od_tcm_ecc: three TCMs");
  end

  // -----------------------------------------------------------------------------------------------
  // Offset decode and write strobes
  // -----------------------------------------------------------------------------------------------
  logic [OffW-1:0] off;
  logic            in_map;
  logic            wr;
  logic            sel_ctrl;
  logic            sel_stat;
  logic            sel_init;
  logic [  NT-1:0] sel_cnt;
  logic            sel_rec;
  logic            sel_recoff;
  logic            sel_inj;
  logic            sel_injlo;
  logic            sel_injhi;

  assign off        = {reg_req_i.addr[OffW-1:2], 2'b00};
  assign in_map     = ((reg_req_i.addr & (Cfg.periph_bytes - 1)) >> OffW) == '0;
  assign wr         = reg_req_i.valid & reg_req_i.we;
  assign sel_ctrl   = in_map && (off == IRQ_OFF_ECCCTRL);
  assign sel_stat   = in_map && (off == IRQ_OFF_ECCSTAT);
  assign sel_init   = in_map && (off == IRQ_OFF_ECCINIT);
  assign sel_rec    = in_map && (off == IRQ_OFF_ECCREC);
  assign sel_recoff = in_map && (off == IRQ_OFF_ECCRECOFF);
  assign sel_inj    = in_map && (off == IRQ_OFF_ECCINJ);
  assign sel_injlo  = in_map && (off == IRQ_OFF_ECCINJLO);
  assign sel_injhi  = in_map && (off == IRQ_OFF_ECCINJHI);

  for (genvar t = 0; t < NT; t++) begin : g_sel_cnt
    assign sel_cnt[t] = in_map && (off == IRQ_OFF_ECCCNT + 16'(4 * t));
  end

  // Byte-enable merge of a write into a register's current word
  function automatic word_t wmerge(word_t old);
    return irq_merge_be(old, reg_req_i.wdata, reg_req_i.be);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Check enables
  // -----------------------------------------------------------------------------------------------
  logic [NT-1:0] ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '1;
    end else if (wr && sel_ctrl) begin
      ctrl_q <= NT'(wmerge(32'(ctrl_q)));
    end
  end

  assign chk_en_o = ctrl_q;

  // -----------------------------------------------------------------------------------------------
  // Events of the cycle: counts per TCM, CEP and UEP, the record candidate
  // -----------------------------------------------------------------------------------------------
  logic [NT-1:0][2:0] ce_sum;  // corrected code words of TCM t this cycle (0 to 4)
  logic [NT-1:0][2:0] ue_sum;
  logic               any_ce;
  logic               drain_ue;  // an uncorrectable base word of a drain merge

  always_comb begin
    any_ce   = 1'b0;
    drain_ue = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      ce_sum[t] = '0;
      ue_sum[t] = '0;
      for (int unsigned b = 0; b < NB; b++) begin
        ce_sum[t] = ce_sum[t] + 3'(evt_i[t][b].ce_n);
        ue_sum[t] = ue_sum[t] + 3'(evt_i[t][b].ue_n);
        any_ce = any_ce | (evt_i[t][b].ce_n != '0);
        drain_ue  = drain_ue | ((evt_i[t][b].ue_n != '0) & evt_i[t][b].merge &
                                (evt_i[t][b].src == TCM_SRC_DRAIN));
      end
    end
  end

  // Record candidate: an uncorrectable report before a corrected one, then the lowest TCM and bank
  // (each bank's report already names its first failing half)
  logic                  cand_v;
  logic                  cand_ue;
  logic            [1:0] cand_tcm;
  logic                  cand_bank;
  // The counts of the chosen report are not needed (cand_ue says which kind it is).
  /* verilator lint_off UNUSEDSIGNAL */
  od_tcm_ecc_evt_t       cand;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cand_v    = 1'b0;
    cand_ue   = 1'b0;
    cand_tcm  = '0;
    cand_bank = 1'b0;
    cand      = '0;
    for (int t = NT - 1; t >= 0; t--) begin
      for (int b = NB - 1; b >= 0; b--) begin
        if (evt_i[t][b].ce_n != '0 && !cand_ue) begin
          cand_v    = 1'b1;
          cand_tcm  = 2'(t);
          cand_bank = 1'(b);
          cand      = evt_i[t][b];
        end
      end
    end
    for (int t = NT - 1; t >= 0; t--) begin
      for (int b = NB - 1; b >= 0; b--) begin
        if (evt_i[t][b].ue_n != '0) begin
          cand_v    = 1'b1;
          cand_ue   = 1'b1;
          cand_tcm  = 2'(t);
          cand_bank = 1'(b);
          cand      = evt_i[t][b];
        end
      end
    end
  end

  // Byte offset of the reported 32-bit word inside its TCM
  tcm_addr_t cand_off;

  always_comb begin
    if (cand_tcm == 2'(TCM_ITCM)) begin
      cand_off = tcm_addr_t'({cand.idx, cand_bank, cand.half, 2'b00});
    end else begin
      cand_off = tcm_addr_t'({cand.idx, cand_bank, 2'b00});
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Status bits (write 1 clears; an event wins over a clear)
  // -----------------------------------------------------------------------------------------------
  logic cep_q;
  logic uep_q;
  logic clr_cep;
  logic clr_uep;

  assign clr_cep = wr & sel_stat & reg_req_i.be[0] & reg_req_i.wdata[0];
  assign clr_uep = wr & sel_stat & reg_req_i.be[0] & reg_req_i.wdata[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cep_q <= 1'b0;
      uep_q <= 1'b0;
    end else begin
      cep_q <= any_ce | ic_perr_i | (cep_q & ~clr_cep);
      uep_q <= drain_ue | (uep_q & ~clr_uep);
    end
  end

  assign ce_pend_o = cep_q;
  assign ue_pend_o = uep_q;

  // -----------------------------------------------------------------------------------------------
  // Counters: saturating; a write clears both fields before the cycle's events are added
  // -----------------------------------------------------------------------------------------------
  cnt_t [NT-1:0] cnt_ce_q;
  cnt_t [NT-1:0] cnt_ue_q;

  function automatic cnt_t sat_add(cnt_t c, logic [2:0] n);
    logic [CntW:0] s;
    s = {1'b0, c} + (CntW + 1)'(n);
    return s[CntW] ? '1 : s[CntW-1:0];
  endfunction

  for (genvar t = 0; t < NT; t++) begin : g_cnt
    cnt_t ce_base;
    cnt_t ue_base;

    assign ce_base = (wr && sel_cnt[t]) ? '0 : cnt_ce_q[t];
    assign ue_base = (wr && sel_cnt[t]) ? '0 : cnt_ue_q[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_ce_q[t] <= '0;
        cnt_ue_q[t] <= '0;
      end else begin
        cnt_ce_q[t] <= sat_add(ce_base, ce_sum[t]);
        cnt_ue_q[t] <= sat_add(ue_base, ue_sum[t]);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // First-error record: taken when clear (or cleared in this cycle), replaced once by an
  // uncorrectable error when it holds a corrected one
  // -----------------------------------------------------------------------------------------------
  logic              rec_v_q;
  logic              rec_ue_q;
  logic        [1:0] rec_tcm_q;
  logic              rec_bank_q;
  logic              rec_half_q;
  logic              rec_merge_q;
  od_tcm_src_e       rec_src_q;
  ecc_syn_t          rec_syn_q;
  tcm_addr_t         rec_off_q;
  logic              rec_clr;
  logic              rec_take;

  assign rec_clr  = wr & sel_rec & reg_req_i.be[0] & reg_req_i.wdata[0];
  assign rec_take = cand_v & (~(rec_v_q & ~rec_clr) | (~rec_ue_q & cand_ue));

  // The record is status read by software: reset for a known read value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_v_q     <= 1'b0;
      rec_ue_q    <= 1'b0;
      rec_tcm_q   <= '0;
      rec_bank_q  <= 1'b0;
      rec_half_q  <= 1'b0;
      rec_merge_q <= 1'b0;
      rec_src_q   <= TCM_SRC_CORE;
      rec_syn_q   <= '0;
      rec_off_q   <= '0;
    end else if (rec_take) begin
      rec_v_q     <= 1'b1;
      rec_ue_q    <= cand_ue;
      rec_tcm_q   <= cand_tcm;
      rec_bank_q  <= cand_bank;
      rec_half_q  <= cand.half;
      rec_merge_q <= cand.merge;
      rec_src_q   <= cand.src;
      rec_syn_q   <= cand.syn;
      rec_off_q   <= cand_off;
    end else if (rec_clr) begin
      rec_v_q     <= 1'b0;
      rec_ue_q    <= 1'b0;
      rec_tcm_q   <= '0;
      rec_bank_q  <= 1'b0;
      rec_half_q  <= 1'b0;
      rec_merge_q <= 1'b0;
      rec_src_q   <= TCM_SRC_CORE;
      rec_syn_q   <= '0;
      rec_off_q   <= '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Injection: armed by a write, presented to the selected bank, disarmed when used
  // -----------------------------------------------------------------------------------------------
  logic                    arm_q;
  logic  [            1:0] inj_tcm_q;
  logic                    inj_bank_q;
  logic                    inj_half_q;
  logic  [ ECC_DATA_W-1:0] mask_lo_q;
  logic  [ECC_CHECK_W-1:0] mask_hi_q;
  logic                    inj_used;
  word_t                   inj_word;

  assign inj_word = {27'd0, inj_half_q, inj_bank_q, inj_tcm_q, arm_q};

  always_comb begin
    inj_used = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        inj_o[t][b]       = '0;
        inj_o[t][b].valid = arm_q & (inj_tcm_q == 2'(t)) & (inj_bank_q == 1'(b));
        inj_o[t][b].half  = inj_half_q;
        inj_o[t][b].mask  = {mask_hi_q, mask_lo_q};
        inj_used          = inj_used | (inj_used_i[t][b] & inj_o[t][b].valid);
      end
    end
  end

  // Control state and the masks are registers software reads back: reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q      <= 1'b0;
      inj_tcm_q  <= 2'd3;
      inj_bank_q <= 1'b0;
      inj_half_q <= 1'b0;
      mask_lo_q  <= '0;
      mask_hi_q  <= '0;
    end else begin
      if (wr && sel_inj) begin
        {inj_half_q, inj_bank_q, inj_tcm_q, arm_q} <= 5'(wmerge(inj_word));
      end else if (inj_used) begin
        arm_q <= 1'b0;
      end
      if (wr && sel_injlo) begin
        mask_lo_q <= wmerge(mask_lo_q);
      end
      if (wr && sel_injhi) begin
        mask_hi_q <= ECC_CHECK_W'(wmerge(32'(mask_hi_q)));
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Initialization: start pulses, done bits (set when an engine stops, cleared when it starts)
  // -----------------------------------------------------------------------------------------------
  logic [NT-1:0] busy_q;
  logic [NT-1:0] done_q;
  logic [NT-1:0] done;

  for (genvar t = 0; t < NT; t++) begin : g_init
    assign init_start_o[t] = wr & sel_init & reg_req_i.be[0] & reg_req_i.wdata[t] & ~init_busy_i[t];
  end

  assign done = (done_q | (busy_q & ~init_busy_i)) & ~init_start_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
    end else begin
      busy_q <= init_busy_i;
      done_q <= done;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read multiplexer
  // -----------------------------------------------------------------------------------------------
  word_t rec_word;

  always_comb begin
    rec_word        = '0;
    rec_word[0]     = rec_v_q;
    rec_word[1]     = rec_ue_q;
    rec_word[3:2]   = rec_tcm_q;
    rec_word[4]     = rec_bank_q;
    rec_word[5]     = rec_half_q;
    rec_word[6]     = rec_merge_q;
    rec_word[10:8]  = rec_src_q;
    rec_word[22:16] = rec_syn_q;
  end

  always_comb begin
    rdata_o = '0;
    if (sel_ctrl) begin
      rdata_o = 32'(ctrl_q);
    end else if (sel_stat) begin
      rdata_o = {30'd0, uep_q, cep_q};
    end else if (sel_init) begin
      rdata_o = {21'd0, done, 5'd0, init_busy_i};
    end else if (sel_rec) begin
      rdata_o = rec_word;
    end else if (sel_recoff) begin
      rdata_o = 32'(rec_off_q);
    end else if (sel_inj) begin
      rdata_o = inj_word;
    end else if (sel_injlo) begin
      rdata_o = mask_lo_q;
    end else if (sel_injhi) begin
      rdata_o = 32'(mask_hi_q);
    end else begin
      for (int unsigned t = 0; t < NT; t++) begin
        if (sel_cnt[t]) begin
          rdata_o = {cnt_ue_q[t], cnt_ce_q[t]};
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The injection is offered to at most one bank.
  a_inj_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        inj_o[0][0].valid,
        inj_o[0][1].valid,
        inj_o[1][0].valid,
        inj_o[1][1].valid,
        inj_o[2][0].valid,
        inj_o[2][1].valid
      }
  ))
  else $error("od_tcm_ecc: injection offered to more than one bank");

  // A used injection is disarmed unless rearmed by a write of the same cycle.
  a_inj_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_used && !(wr && sel_inj) |=> !arm_q)
  else $error("od_tcm_ecc: injection still armed after its write");

  // Register selects are one-hot.
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sel_ctrl, sel_stat, sel_init, sel_cnt, sel_rec, sel_recoff, sel_inj, sel_injlo, sel_injhi}
  ))
  else $error("od_tcm_ecc: register selects not one-hot");

  // The decode agrees with the package function.
  a_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_req_i.valid && in_map |-> (irq_ecc_mapped(
      off
  ) == (sel_ctrl || sel_stat || sel_init || (sel_cnt != '0) || sel_rec || sel_recoff || sel_inj ||
        sel_injlo || sel_injhi)))
  else $error("od_tcm_ecc: decode differs from irq_ecc_mapped");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
