// od_mtimer: machine timer (64-bit mtime and mtimecmp) and software interrupt bit (msip) of the
// core-local region (doc/irq.rst, Machine timer and software interrupt).
// Function: mtime counts core clock cycles; mtip_o is registered: mtime >= mtimecmp (unsigned)
// of the previous cycle, forced to 0 in the cycle after a write of either half of mtime or
// mtimecmp. A write of one half replaces that half (bytes with be set); in that cycle the other
// half keeps its value when the low half is written and takes the incremented value when the
// high half is written. mtimecmp resets to all ones, mtime and msip to 0.
// Register access: decodes its own offsets of reg_req_i; rd_hit_o/rd_data_o answer a read of
// the current cycle combinationally (od_irq_regs registers the response); a write acts at the
// end of its cycle. soft_wr_o and timer_wr_o flag the writes that drop a candidate.
// Latency: mtip_o one cycle after the compare inputs; msip_o the cycle after its write.
module od_mtimer
  import od_pkg::*;
  import od_irq_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             reg_req_t = od_irq_pkg::od_reg_req_t
) (
    // Clock and reset
    input  logic     clk_i,       // clock
    input  logic     rst_ni,      // asynchronous reset, active low
    // Register access
    input  reg_req_t reg_req_i,   // request of this cycle
    output logic     rd_hit_o,    // the request addresses a register of this block
    output word_t    rd_data_o,   // its value in this cycle
    output logic     soft_wr_o,   // msip is written this cycle
    output logic     timer_wr_o,  // a half of mtime or mtimecmp is written this cycle
    // Interrupt levels
    output logic     msip_o,      // software interrupt pending
    output logic     mtip_o       // timer interrupt pending (registered compare)
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_mtimer: illegal configuration");
  end
  if (Cfg.periph_bytes < IRQ_REGION_MIN) begin : g_check_region
    $error("od_mtimer: the core-local region is too small for the register map");
  end

  localparam int unsigned OffW = 16;  // offset bits decoded (regions of at least 16 KB)

  // -----------------------------------------------------------------------------------------------
  // Offset decode
  // -----------------------------------------------------------------------------------------------
  logic [OffW-1:0] off;
  logic            in_map;  // offset bits above the 16 decoded ones are zero
  logic            sel_msip;
  logic            sel_cmp_lo;
  logic            sel_cmp_hi;
  logic            sel_time_lo;
  logic            sel_time_hi;

  assign off         = {reg_req_i.addr[OffW-1:2], 2'b00};
  assign in_map      = ((reg_req_i.addr & (Cfg.periph_bytes - 1)) >> OffW) == '0;
  assign sel_msip    = in_map && (off == IRQ_OFF_MSIP);
  assign sel_cmp_lo  = in_map && (off == IRQ_OFF_MTIMECMP_LO);
  assign sel_cmp_hi  = in_map && (off == IRQ_OFF_MTIMECMP_HI);
  assign sel_time_lo = in_map && (off == IRQ_OFF_MTIME_LO);
  assign sel_time_hi = in_map && (off == IRQ_OFF_MTIME_HI);

  logic wr;
  logic we_msip;
  logic we_cmp_lo;
  logic we_cmp_hi;
  logic we_time_lo;
  logic we_time_hi;

  assign wr         = reg_req_i.valid & reg_req_i.we;
  assign we_msip    = wr & sel_msip;
  assign we_cmp_lo  = wr & sel_cmp_lo;
  assign we_cmp_hi  = wr & sel_cmp_hi;
  assign we_time_lo = wr & sel_time_lo;
  assign we_time_hi = wr & sel_time_hi;

  // -----------------------------------------------------------------------------------------------
  // mtime
  // -----------------------------------------------------------------------------------------------
  logic [63:0] mtime_q;
  logic [63:0] mtime_d;
  logic [63:0] mtime_inc;

  assign mtime_inc = mtime_q + 64'd1;

  always_comb begin
    mtime_d = mtime_inc;
    if (we_time_lo) begin
      mtime_d = {mtime_q[63:32], irq_merge_be(mtime_q[31:0], reg_req_i.wdata, reg_req_i.be)};
    end else if (we_time_hi) begin
      mtime_d = {irq_merge_be(mtime_q[63:32], reg_req_i.wdata, reg_req_i.be), mtime_inc[31:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtime_q <= '0;
    end else begin
      mtime_q <= mtime_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // mtimecmp and the registered compare
  // -----------------------------------------------------------------------------------------------
  logic [63:0] mtimecmp_q;
  logic [63:0] mtimecmp_d;
  logic        mtip_q;
  logic        mtip_d;

  always_comb begin
    mtimecmp_d = mtimecmp_q;
    if (we_cmp_lo) begin
      mtimecmp_d[31:0] = irq_merge_be(mtimecmp_q[31:0], reg_req_i.wdata, reg_req_i.be);
    end
    if (we_cmp_hi) begin
      mtimecmp_d[63:32] = irq_merge_be(mtimecmp_q[63:32], reg_req_i.wdata, reg_req_i.be);
    end
  end

  // A write of either operand makes the compare of this cycle stale: it is suppressed for one
  // cycle, and the next cycle compares the new values.
  assign timer_wr_o = we_cmp_lo | we_cmp_hi | we_time_lo | we_time_hi;
  assign mtip_d     = ~timer_wr_o & (mtime_q >= mtimecmp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtimecmp_q <= '1;
      mtip_q     <= 1'b0;
    end else begin
      mtimecmp_q <= mtimecmp_d;
      mtip_q     <= mtip_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // msip
  // -----------------------------------------------------------------------------------------------
  logic msip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msip_q <= 1'b0;
    end else if (we_msip && reg_req_i.be[0]) begin
      msip_q <= reg_req_i.wdata[0];
    end
  end

  assign soft_wr_o = we_msip;

  // -----------------------------------------------------------------------------------------------
  // Read data and outputs
  // -----------------------------------------------------------------------------------------------
  assign rd_hit_o  = sel_msip | sel_cmp_lo | sel_cmp_hi | sel_time_lo | sel_time_hi;

  always_comb begin
    rd_data_o = '0;
    unique case (1'b1)
      sel_msip:    rd_data_o = {31'd0, msip_q};
      sel_cmp_lo:  rd_data_o = mtimecmp_q[31:0];
      sel_cmp_hi:  rd_data_o = mtimecmp_q[63:32];
      sel_time_lo: rd_data_o = mtime_q[31:0];
      sel_time_hi: rd_data_o = mtime_q[63:32];
      default:     rd_data_o = '0;
    endcase
  end

  assign msip_o = msip_q;
  assign mtip_o = mtip_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_mtimer_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sel_msip, sel_cmp_lo, sel_cmp_hi, sel_time_lo, sel_time_hi}
  ))
  else $error("od_mtimer: register selects not one-hot");

  a_mtimer_wr_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_wr_o |=> !mtip_o)
  else $error("od_mtimer: mtip set in the cycle after a timer write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
