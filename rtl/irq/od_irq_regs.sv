// od_irq_regs: register block of the interrupt controller (doc/irq.rst, Register port and
// Register map) with the bus-error capture registers.
// Function: decodes the offset of each register request; a write produces one-hot write strobes
// to the per-source state (CTRL, MINT, PEND set, PCLR clear, with the data and byte enables
// broadcast) and updates the bus-error status; a read selects the register (per-source words,
// pending, in-service, INFO, CAND, bus error, or the od_mtimer block's answer). The response
// register holds valid, read data and err (unmapped offset) for the cycle after the request.
// TCMSTARVE: a write with be[0] drives tcm_limit_wr_o (the arbiters hold the limit); a read
// returns tcm_limit_i (the ITCM arbiter's limit_o). ECC registers (0x3100 to 0x3138): decoded
// here, read data from ecc_rdata_i (od_tcm_ecc, which takes the writes itself); ecc_stat_wr_o
// flags a write of ECCSTAT.
// Bus error: bus_err_i sets the pending bit and, when it was clear, captures bus_err_addr_i; a
// second error while pending sets overflow; a new error wins over a clear of the same cycle.
// Latency: response one cycle after the request; writes act at the end of the request cycle.
// Handshakes: one request per cycle, always accepted.
module od_irq_regs
  import od_pkg::*;
  import od_irq_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             reg_req_t  = od_irq_pkg::od_reg_req_t,
    parameter  type             reg_rsp_t  = od_irq_pkg::od_reg_rsp_t,
    parameter  type             limit_wr_t = od_tcm_pkg::od_tcm_limit_wr_t,
    localparam int unsigned     N          = irq_num_src(Cfg),
    localparam int unsigned     NW         = irq_num_words(Cfg)
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Register port
    input reg_req_t reg_req_i,  // request
    output reg_rsp_t reg_rsp_o,  // response, the cycle after the request
    // Source state (read)
    input irq_ctrl_t [N-1:0] ctrl_i,  // configuration
    input irq_mint_t [N-1:0] mint_i,  // morph interval
    input logic [N-1:0] pending_i,  // pending
    input logic [N-1:0] ins_i,  // in service
    input logic [N-1:0] req_i,  // requesting
    input irq_prio_t [N-1:0] prio_i,  // effective priority
    // Candidate (read)
    input logic cand_valid_i,  // candidate valid
    input irq_id_t cand_id_i,  // candidate ID
    input irq_prio_t cand_prio_i,  // candidate priority
    input logic irq_req_i,  // request to the trap unit
    // Timer block (od_mtimer) read answer
    input logic tmr_hit_i,  // the request addresses the timer block
    input word_t tmr_data_i,  // its read data
    // Writes to the sources
    output logic [N-1:0] ctrl_we_o,  // control word write
    output logic [N-1:0] mint_we_o,  // interval write
    output logic [N-1:0] pset_o,  // set the edge latch
    output logic [N-1:0] pclr_o,  // clear the edge latch
    output logic [N-1:0] pclr_wr_o,  // the PCLR word of the source is written
    output word_t wdata_o,  // write data
    output logic [3:0] be_o,  // byte enables
    // Bus-error capture
    input logic bus_err_i,  // AXI write error (one-cycle pulse)
    input word_t bus_err_addr_i,  // its address
    output logic berr_pend_o,  // bus error pending
    output logic berr_wr_o,  // BERRST is written this cycle
    // TCM starvation limit (TCMSTARVE)
    output limit_wr_t tcm_limit_wr_o,  // write of the limit, to all three arbiters
    input od_tcm_pkg::starve_cnt_t tcm_limit_i,  // current limit (ITCM arbiter)
    // TCM ECC registers (od_tcm_ecc)
    input word_t ecc_rdata_i,  // read data of the addressed ECC register
    output logic ecc_stat_wr_o,  // ECCSTAT is written this cycle
    // Instruction cache registers (od_icache): it decodes the request and takes writes itself
    input logic ic_mapped_i,  // the offset is a cache register (the cache's own decode)
    input word_t ic_rdata_i,  // read data of the addressed cache register
    // Instruction trace registers (od_trace): read data in the request cycle; RAM data in the
    // response cycle replace the registered data while trc_late_i is set
    input word_t trc_rdata_i,  // read data of the addressed trace register
    input logic trc_late_i,  // this cycle's response carries trace RAM data
    input word_t trc_late_rdata_i  // ... this word
);

  localparam int unsigned IdW = $clog2(N);
  localparam int unsigned NSel = 1 << IdW;  // entries of the per-source read multiplexers
  localparam int unsigned OffW = 16;  // offset bits decoded (regions of at least 16 KB)
  localparam int unsigned BlkIdxW = IRQ_BLOCK_W - 2;  // word index within CTRL or MINT
  localparam int unsigned VecIdxW = IRQ_VEC_W - 2;  // word index within PEND, PCLR, INSERV

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_irq_regs: illegal configuration");
  end
  if (Cfg.periph_bytes < IRQ_REGION_MIN) begin : g_check_region
    $error("od_irq_regs: the core-local region is too small for the register map");
  end
  if ($bits(limit_wr_t) != $bits(od_tcm_pkg::od_tcm_limit_wr_t)) begin : g_check_limit
    $error("od_irq_regs: limit_wr_t must have the layout of od_tcm_limit_wr_t");
  end
  if ((N > (1 << BlkIdxW)) || (NW > (1 << VecIdxW))) begin : g_check_blocks
    $error("od_irq_regs: more sources than the register blocks hold");
  end

  // -----------------------------------------------------------------------------------------------
  // Offset decode
  // -----------------------------------------------------------------------------------------------
  logic [   OffW-1:0] off;
  logic               in_map;  // offset bits above the 16 decoded ones are zero
  logic [BlkIdxW-1:0] blk_idx;  // ID of a CTRL or MINT word
  logic [VecIdxW-1:0] vec_idx;  // word of a PEND, PCLR or INSERV register
  logic               blk_ok;
  logic               vec_ok;
  logic               sel_ctrl;
  logic               sel_mint;
  logic               sel_pend;
  logic               sel_pclr;
  logic               sel_insv;
  logic               sel_info;
  logic               sel_cand;
  logic               sel_berrst;
  logic               sel_berraddr;
  logic               sel_starve;
  logic               sel_ecc;
  logic               sel_ic;
  logic               sel_trc;
  logic               hit;

  assign off = {reg_req_i.addr[OffW-1:2], 2'b00};
  assign in_map = ((reg_req_i.addr & (Cfg.periph_bytes - 1)) >> OffW) == '0;
  assign blk_idx = off[IRQ_BLOCK_W-1:2];
  assign vec_idx = off[IRQ_VEC_W-1:2];
  assign blk_ok = in_map && (32'(blk_idx) < N);
  assign vec_ok = in_map && (32'(vec_idx) < NW);

  assign sel_ctrl = blk_ok && (off[OffW-1:IRQ_BLOCK_W] == IRQ_OFF_CTRL[OffW-1:IRQ_BLOCK_W]);
  assign sel_mint = blk_ok && (off[OffW-1:IRQ_BLOCK_W] == IRQ_OFF_MINT[OffW-1:IRQ_BLOCK_W]);
  assign sel_pend = vec_ok && (off[OffW-1:IRQ_VEC_W] == IRQ_OFF_PEND[OffW-1:IRQ_VEC_W]);
  assign sel_pclr = vec_ok && (off[OffW-1:IRQ_VEC_W] == IRQ_OFF_PCLR[OffW-1:IRQ_VEC_W]);
  assign sel_insv = vec_ok && (off[OffW-1:IRQ_VEC_W] == IRQ_OFF_INSERV[OffW-1:IRQ_VEC_W]);
  assign sel_info = in_map && (off == IRQ_OFF_INFO);
  assign sel_cand = in_map && (off == IRQ_OFF_CAND);
  assign sel_berrst = in_map && (off == IRQ_OFF_BERRST);
  assign sel_berraddr = in_map && (off == IRQ_OFF_BERRADDR);
  assign sel_starve = in_map && (off == IRQ_OFF_TCMSTARVE);
  assign sel_ecc = in_map && irq_ecc_mapped(off);
  assign sel_ic = ic_mapped_i;
  assign sel_trc = irq_trc_mapped(Cfg, reg_req_i.addr) || irq_trcram_mapped(Cfg, reg_req_i.addr);

  assign hit = sel_ctrl | sel_mint | sel_pend | sel_pclr | sel_insv | sel_info | sel_cand |
      sel_berrst | sel_berraddr | sel_starve | sel_ecc | sel_ic | sel_trc | tmr_hit_i;

  // -----------------------------------------------------------------------------------------------
  // Write strobes to the sources
  // -----------------------------------------------------------------------------------------------
  logic wr;

  assign wr      = reg_req_i.valid & reg_req_i.we;
  assign wdata_o = reg_req_i.wdata;
  assign be_o    = reg_req_i.be;

  for (genvar k = 0; k < N; k++) begin : g_wr
    localparam int unsigned Word = k / 32;  // PEND/PCLR word and bit of the source
    localparam int unsigned Bit = k % 32;
    logic word_hit;

    assign word_hit     = (32'(vec_idx) == Word);
    assign ctrl_we_o[k] = wr & sel_ctrl & (32'(blk_idx) == k);
    assign mint_we_o[k] = wr & sel_mint & (32'(blk_idx) == k);
    assign pset_o[k]    = wr & sel_pend & word_hit & reg_req_i.be[Bit/8] & reg_req_i.wdata[Bit];
    assign pclr_o[k]    = wr & sel_pclr & word_hit & reg_req_i.be[Bit/8] & reg_req_i.wdata[Bit];
    assign pclr_wr_o[k] = wr & sel_pclr & word_hit;
  end

  // -----------------------------------------------------------------------------------------------
  // Bus-error capture
  // -----------------------------------------------------------------------------------------------
  logic  berr_pend_q;
  logic  berr_pend_d;
  logic  berr_ovf_q;
  logic  berr_ovf_d;
  word_t berr_addr_q;
  logic  berr_clr_pend;
  logic  berr_clr_ovf;
  logic  berr_capture;

  assign berr_wr_o     = wr & sel_berrst;
  assign ecc_stat_wr_o = wr & sel_ecc & (off == IRQ_OFF_ECCSTAT);
  assign berr_clr_pend = berr_wr_o & reg_req_i.be[0] & reg_req_i.wdata[0];
  assign berr_clr_ovf  = berr_wr_o & reg_req_i.be[0] & reg_req_i.wdata[1];
  assign berr_capture  = bus_err_i & (~berr_pend_q | berr_clr_pend);
  assign berr_pend_d   = bus_err_i | (berr_pend_q & ~berr_clr_pend);
  assign berr_ovf_d    = (bus_err_i & berr_pend_q & ~berr_clr_pend) | (berr_ovf_q & ~berr_clr_ovf);

  // The captured address is a status register read by software: reset for a known read value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      berr_pend_q <= 1'b0;
      berr_ovf_q  <= 1'b0;
      berr_addr_q <= '0;
    end else begin
      berr_pend_q <= berr_pend_d;
      berr_ovf_q  <= berr_ovf_d;
      if (berr_capture) begin
        berr_addr_q <= bus_err_addr_i;
      end
    end
  end

  assign berr_pend_o = berr_pend_q;

  // -----------------------------------------------------------------------------------------------
  // TCM starvation limit: the arbiters hold it (reset value there); the field is byte 0
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned LimW = $bits(od_tcm_pkg::starve_cnt_t);

  always_comb begin
    tcm_limit_wr_o       = '0;
    tcm_limit_wr_o.we    = wr & sel_starve & reg_req_i.be[0];
    tcm_limit_wr_o.limit = reg_req_i.wdata[LimW-1:0];
  end

  // -----------------------------------------------------------------------------------------------
  // Read multiplexer
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NVec = 1 << VecIdxW;  // words of the PEND/PCLR/INSERV multiplexers

  word_t [NSel-1:0] ctrl_word;  // CTRL[ID] with its status fields
  word_t [NSel-1:0] mint_word;
  word_t [NVec-1:0] pend_word;
  word_t [NVec-1:0] insv_word;
  word_t            info_word;
  word_t            cand_word;
  word_t            rdata;

  for (genvar k = 0; k < NSel; k++) begin : g_rd
    if (k < N) begin : g_src
      always_comb begin
        ctrl_word[k]                         = irq_ctrl_to_word(ctrl_i[k]);
        ctrl_word[k][CTRL_EPRIO+:IRQ_PRIO_W] = prio_i[k];
        ctrl_word[k][CTRL_PEND]              = pending_i[k];
        ctrl_word[k][CTRL_INSERV]            = ins_i[k];
        ctrl_word[k][CTRL_REQ]               = req_i[k];
      end
      assign mint_word[k] = 32'(mint_i[k]);
    end else begin : g_none
      assign ctrl_word[k] = '0;
      assign mint_word[k] = '0;
    end
  end

  for (genvar b = 0; b < NVec * 32; b++) begin : g_vec
    if (b < N) begin : g_src
      assign pend_word[b/32][b%32] = pending_i[b];
      assign insv_word[b/32][b%32] = ins_i[b];
    end else begin : g_none
      assign pend_word[b/32][b%32] = 1'b0;
      assign insv_word[b/32][b%32] = 1'b0;
    end
  end

  always_comb begin
    info_word        = '0;
    info_word[7:0]   = 8'(N);
    info_word[15:8]  = 8'(Cfg.irq_sources);
    info_word[23:16] = 8'(IRQ_MORPH_W);
    info_word[27:24] = 4'(IRQ_CAND_LATENCY);
  end

  always_comb begin
    cand_word = '0;
    if (cand_valid_i) begin
      cand_word[0]             = 1'b1;
      cand_word[1]             = irq_req_i;
      cand_word[4+:IRQ_PRIO_W] = cand_prio_i;
      cand_word[8+:IRQ_ID_W]   = cand_id_i;
    end
  end

  always_comb begin
    rdata = '0;
    unique case (1'b1)
      sel_ctrl:     rdata = ctrl_word[blk_idx[IdW-1:0]];
      sel_mint:     rdata = mint_word[blk_idx[IdW-1:0]];
      sel_pend:     rdata = pend_word[vec_idx];
      sel_pclr:     rdata = pend_word[vec_idx];
      sel_insv:     rdata = insv_word[vec_idx];
      sel_info:     rdata = info_word;
      sel_cand:     rdata = cand_word;
      sel_berrst:   rdata = {30'd0, berr_ovf_q, berr_pend_q};
      sel_berraddr: rdata = berr_addr_q;
      sel_starve:   rdata = 32'(tcm_limit_i);
      sel_ecc:      rdata = ecc_rdata_i;
      sel_ic:       rdata = ic_rdata_i;
      sel_trc:      rdata = trc_rdata_i;
      tmr_hit_i:    rdata = tmr_data_i;
      default:      rdata = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Response register
  // -----------------------------------------------------------------------------------------------
  logic  rsp_valid_q;
  logic  rsp_err_q;
  word_t rsp_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= reg_req_i.valid;
      rsp_err_q   <= reg_req_i.valid & ~hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_req_i.valid) begin
      rsp_rdata_q <= reg_req_i.we ? '0 : rdata;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.valid = rsp_valid_q;
    reg_rsp_o.rdata = trc_late_i ? trc_late_rdata_i : rsp_rdata_q;
    reg_rsp_o.err   = rsp_err_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_regs_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        sel_ctrl,
        sel_mint,
        sel_pend,
        sel_pclr,
        sel_insv,
        sel_info,
        sel_cand,
        sel_berrst,
        sel_berraddr,
        sel_starve,
        sel_ecc,
        sel_ic,
        sel_trc,
        tmr_hit_i
      }
  ))
  else $error("od_irq_regs: register selects not one-hot");

  // The decode agrees with the package function the LSU uses for its access fault. The
  // instruction cache decodes its own registers (ic_mapped_i): they are the ones the package
  // function lists, and without the cache (a unit bench ties ic_mapped_i to 0) their offsets
  // answer err.
  logic req_ic_off;  // the request names an instruction cache register

  assign req_ic_off = in_map && irq_ic_mapped(off);

  a_regs_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_req_i.valid && !req_ic_off) |-> (hit == irq_reg_mapped(
      Cfg, reg_req_i.addr
  )))
  else $error("od_irq_regs: decode differs from irq_reg_mapped");

  a_regs_ic_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_req_i.valid && ic_mapped_i) |-> req_ic_off)
  else $error("od_irq_regs: cache register outside the offsets irq_reg_mapped lists");

  a_regs_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |=> reg_rsp_o.valid)
  else $error("od_irq_regs: no response in the cycle after a request");

  a_regs_rsp_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_req_i.valid |=> !reg_rsp_o.valid)
  else $error("od_irq_regs: response without a request");

  a_regs_strobe_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ctrl_we_o | mint_we_o
  ) && !((ctrl_we_o != '0) && (mint_we_o != '0)))
  else $error("od_irq_regs: more than one source configuration written");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
