// od_icache_regs: CSRs and core-local registers of the instruction cache (doc/icache.rst,
// Register and CSR map). Function: odicctl (enable, prefetch, parity check, allocation and lock
// masks; PFBUSY and FILLBUSY read only), the command CSRs odicinva, odicinvl, odicpf (one-cycle
// commands, registered), the non-cacheable window odicncb/odicncm; core-local ICINFO, the
// saturating parity-event counter ICPERRCNT, the first-event record ICPREC/ICPRECADDR and the
// one-shot parity injection ICINJ.
// Latency: a CSR write broadcast in cycle w is in the registers and the commands in w + 1;
// CSR and register reads are combinational in the request cycle (od_irq_regs registers them).
// Handshakes: none (one register request per cycle, always accepted).
module od_icache_regs
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             reg_req_t = od_irq_pkg::od_reg_req_t
) (
    // Clock and reset
    input  logic                 clk_i,         // core clock
    input  logic                 rst_ni,        // asynchronous reset, low
    // CSR bus
    input  od_csr_rd_req_t       csr_rd_i,      // E1 read
    output od_csr_rd_rsp_t       csr_rd_o,      // hit and data (combinational)
    input  od_csr_wr_t           csr_wr_i,      // W write broadcast
    // Core-local register port
    input  reg_req_t             reg_req_i,     // request
    output logic                 reg_mapped_o,  // the offset is a cache register
    output word_t                reg_rdata_o,   // read data of the request
    // FENCE.I commit
    input  logic                 fencei_i,
    // Control and commands
    output od_ic_ctl_t           ctl_o,
    output od_ic_nc_t            nc_o,
    output logic                 inval_all_o,   // odicinva or FENCE.I
    output logic                 inv_o,         // odicinvl
    output cl_addr_t             inv_cl_o,
    output logic                 pf_o,          // odicpf
    output line_addr_t           pf_line_o,
    output od_ic_inj_t           inj_o,
    input  logic                 inj_used_i,
    // Status
    input  logic                 pf_busy_i,     // PFBUSY
    input  logic                 fill_busy_i,   // FILLBUSY
    // Parity events
    input  logic                 perr_i,        // one or more events this cycle
    input  logic           [2:0] perr_n_i,      // their number
    input  logic                 perr_tag_i,
    input  logic                 perr_way_i,
    input  cl_addr_t             perr_cl_i
);

  localparam int unsigned OffW = 16;
  localparam logic [OffW-1:0] OffInfo = 16'h3200;
  localparam logic [OffW-1:0] OffPerrCnt = 16'h3204;
  localparam logic [OffW-1:0] OffPrec = 16'h3208;
  localparam logic [OffW-1:0] OffPrecAddr = 16'h320C;
  localparam logic [OffW-1:0] OffInj = 16'h3210;
  localparam word_t IcInfo = word_t'((32'd5 << 24) | (IC_WAYS << 16) | ic_sets(Cfg));

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_regs: illegal configuration");
  end
  if (Cfg.periph_bytes < 32'h4000) begin : g_check_periph
    $error("od_icache_regs: the core-local region must hold offset 0x3200");
  end

  // -----------------------------------------------------------------------------------------------
  // CSRs
  // -----------------------------------------------------------------------------------------------
  od_ic_ctl_t ctl_q;
  od_ic_nc_t  nc_q;
  logic       wr_ctl;
  logic       wr_inva;
  logic       wr_invl;
  logic       wr_pf;
  logic       wr_ncb;
  logic       wr_ncm;

  assign wr_ctl  = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICCTL);
  assign wr_inva = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICINVA);
  assign wr_invl = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICINVL);
  assign wr_pf   = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICPF);
  assign wr_ncb  = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICNCB);
  assign wr_ncm  = csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODICNCM);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q.en    <= 1'b0;
      ctl_q.pfen  <= 1'b0;
      ctl_q.pchk  <= 1'b1;
      ctl_q.alloc <= 2'b11;
      ctl_q.lock  <= 2'b00;
      nc_q        <= '0;
      inval_all_o <= 1'b0;
      inv_o       <= 1'b0;
      pf_o        <= 1'b0;
    end else begin
      if (wr_ctl) begin
        ctl_q.en    <= csr_wr_i.wdata[0];
        ctl_q.pfen  <= csr_wr_i.wdata[1];
        ctl_q.pchk  <= csr_wr_i.wdata[2];
        ctl_q.alloc <= csr_wr_i.wdata[5:4];
        ctl_q.lock  <= csr_wr_i.wdata[9:8];
      end
      if (wr_ncb) begin
        nc_q.en   <= csr_wr_i.wdata[0];
        nc_q.base <= csr_wr_i.wdata[31:5];
      end
      if (wr_ncm) begin
        nc_q.mask <= csr_wr_i.wdata[31:5];
      end
      inval_all_o <= wr_inva || fencei_i;
      inv_o       <= wr_invl;
      pf_o        <= wr_pf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_invl) begin
      inv_cl_o <= csr_wr_i.wdata[31:5];
    end
    if (wr_pf) begin
      pf_line_o <= csr_wr_i.wdata[31:3];
    end
  end

  assign ctl_o = ctl_q;
  assign nc_o  = nc_q;

  always_comb begin
    csr_rd_o = '0;
    unique case (csr_rd_i.re ? csr_rd_i.addr : 12'h000)
      od_isa_pkg::CSR_ODICCTL: begin
        csr_rd_o.hit = 1'b1;
        csr_rd_o.rdata = {
          14'd0,
          fill_busy_i,
          pf_busy_i,
          6'd0,
          ctl_q.lock,
          2'd0,
          ctl_q.alloc,
          1'b0,
          ctl_q.pchk,
          ctl_q.pfen,
          ctl_q.en
        };
      end
      od_isa_pkg::CSR_ODICINVA, od_isa_pkg::CSR_ODICINVL, od_isa_pkg::CSR_ODICPF: begin
        csr_rd_o.hit = 1'b1;
      end
      od_isa_pkg::CSR_ODICNCB: begin
        csr_rd_o.hit   = 1'b1;
        csr_rd_o.rdata = {nc_q.base, 4'd0, nc_q.en};
      end
      od_isa_pkg::CSR_ODICNCM: begin
        csr_rd_o.hit   = 1'b1;
        csr_rd_o.rdata = {nc_q.mask, 5'd0};
      end
      default: ;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Core-local registers
  // -----------------------------------------------------------------------------------------------
  logic [OffW-1:0] off;
  logic            in_map;
  logic            wr;
  logic            sel_info;
  logic            sel_cnt;
  logic            sel_prec;
  logic            sel_precaddr;
  logic            sel_inj;

  assign off          = {reg_req_i.addr[OffW-1:2], 2'b00};
  assign in_map       = ((reg_req_i.addr & (Cfg.periph_bytes - 1)) >> OffW) == '0;
  assign wr           = reg_req_i.valid && reg_req_i.we;
  assign sel_info     = in_map && (off == OffInfo);
  assign sel_cnt      = in_map && (off == OffPerrCnt);
  assign sel_prec     = in_map && (off == OffPrec);
  assign sel_precaddr = in_map && (off == OffPrecAddr);
  assign sel_inj      = in_map && (off == OffInj);
  assign reg_mapped_o = sel_info || sel_cnt || sel_prec || sel_precaddr || sel_inj;

  function automatic word_t wmerge(word_t old);
    return od_irq_pkg::irq_merge_be(old, reg_req_i.wdata, reg_req_i.be);
  endfunction

  logic       [IC_CNT_W-1:0] cnt_q;
  logic                      rec_q;  // the record holds an event
  logic                      rec_tag_q;
  logic                      rec_way_q;
  cl_addr_t                  rec_cl_q;
  od_ic_inj_t                inj_q;
  logic       [         4:0] inj_w;

  assign inj_w = 5'(wmerge({27'd0, inj_q.line, inj_q.word, inj_q.tag, inj_q.arm}));

  // The counter plus 0 to 4 events, saturating, formed from the register alone (the number of
  // events only selects)
  localparam int unsigned MaxEv = 4;
  logic [     MaxEv:1][IC_CNT_W-1:0] cnt_sum;
  logic [IC_CNT_W-1:0]               cnt_next;

  for (genvar k = 1; k <= MaxEv; k++) begin : g_cnt_sum
    logic [IC_CNT_W:0] sum;

    assign sum        = (IC_CNT_W + 1)'(cnt_q) + (IC_CNT_W + 1)'(k);
    assign cnt_sum[k] = sum[IC_CNT_W] ? '1 : sum[IC_CNT_W-1:0];
  end

  always_comb begin
    unique case (perr_n_i)
      3'd2:    cnt_next = cnt_sum[2];
      3'd3:    cnt_next = cnt_sum[3];
      3'd4:    cnt_next = cnt_sum[4];
      default: cnt_next = cnt_sum[1];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      rec_q <= 1'b0;
      inj_q <= '0;
    end else begin
      if (wr && sel_cnt) begin
        cnt_q <= '0;
      end else if (perr_i) begin
        cnt_q <= cnt_next;
      end
      if (perr_i && !rec_q) begin
        rec_q <= 1'b1;
      end else if (wr && sel_prec && reg_req_i.be[0] && reg_req_i.wdata[0]) begin
        rec_q <= 1'b0;
      end
      if (wr && sel_inj) begin
        inj_q.arm  <= inj_w[0];
        inj_q.tag  <= inj_w[1];
        inj_q.word <= inj_w[2];
        inj_q.line <= inj_w[4:3];
      end else if (inj_used_i) begin
        inj_q.arm <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (perr_i && !rec_q) begin
      rec_tag_q <= perr_tag_i;
      rec_way_q <= perr_way_i;
      rec_cl_q  <= perr_cl_i;
    end
  end

  assign inj_o = inj_q;

  always_comb begin
    reg_rdata_o = '0;
    if (sel_info) begin
      reg_rdata_o = IcInfo;
    end else if (sel_cnt) begin
      reg_rdata_o = word_t'(cnt_q);
    end else if (sel_prec) begin
      reg_rdata_o = rec_q ? {29'd0, rec_way_q, rec_tag_q, 1'b1} : '0;
    end else if (sel_precaddr) begin
      reg_rdata_o = rec_q ? {rec_cl_q, 5'd0} : '0;
    end else if (sel_inj) begin
      reg_rdata_o = {27'd0, inj_q.line, inj_q.word, inj_q.tag, inj_q.arm};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_ctl, wr_inva, wr_invl, wr_pf, wr_ncb, wr_ncm}
  ))
  else $error("od_icache_regs: two CSR writes in one cycle");

  a_events_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (perr_i == (perr_n_i != '0)) && (perr_n_i <= 3'(MaxEv)))
  else $error("od_icache_regs: parity event number out of range");

  a_count_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cnt_q == '1) && !(wr && sel_cnt) |=> (cnt_q == '1))
  else $error("od_icache_regs: the parity counter wrapped");
`endif

endmodule
