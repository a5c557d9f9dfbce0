// od_irq_src: state of one interrupt source: configuration (control word and morph interval),
// level or edge detection, pending, in service, and priority morphing (doc/irq.rst, Per-source
// state).
// Function: req_o = pending & en & cls_en_i & !in service, where an edge source is pending from
// the cycle its rise arrives (edge latch or the rise itself) and a level source while src_i is
// high. prio_o is the effective priority: the base priority after a restart (not requesting,
// morphing off, claim, control or interval write), then one level toward the limit every
// mint cycles of requesting (mint = 0 means 2^IRQ_MORPH_W), never past the limit.
// Latency: req_o and pending_o follow src_i in the same cycle (a few gates on flops); every
// register write, set, clear, claim and complete acts at the end of its cycle.
// Handshakes: none; the register strobes and claim_i/complete_i are single-cycle events.
module od_irq_src
  import od_pkg::*;
  import od_irq_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic            clk_i,       // clock
    input  logic            rst_ni,      // asynchronous reset, active low
    // Source input
    input  logic            src_i,       // synchronized external request or internal level
    input  logic            cls_en_i,    // mie bit of the source's class
    // Register writes (od_irq_regs)
    input  logic            ctrl_we_i,   // write of the control word
    input  logic            mint_we_i,   // write of the morph interval
    input  word_t           wdata_i,     // write data
    input  logic      [3:0] be_i,        // byte enables
    input  logic            pset_i,      // software set of the edge latch
    input  logic            pclr_i,      // software clear of the edge latch
    // Trap unit
    input  logic            claim_i,     // the source's handler is entered
    input  logic            complete_i,  // the source's handler returns
    // State
    output irq_ctrl_t       ctrl_o,      // configuration
    output irq_mint_t       mint_o,      // morph interval
    output logic            pending_o,   // pending (level high, or edge latched or arriving)
    output logic            ins_o,       // in service
    output logic            req_o,       // requesting: candidate for arbitration
    output irq_prio_t       prio_o       // effective priority
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_irq_src: illegal configuration");
  end
  if (IRQ_MORPH_W > 16) begin : g_check_mint
    $error("od_irq_src: the morph interval occupies the low half of its register");
  end

  // -----------------------------------------------------------------------------------------------
  // Configuration registers
  // -----------------------------------------------------------------------------------------------
  irq_ctrl_t ctrl_q;
  irq_ctrl_t ctrl_d;
  irq_mint_t mint_q;
  irq_mint_t mint_d;

  assign ctrl_d = irq_ctrl_from_word(irq_merge_be(irq_ctrl_to_word(ctrl_q), wdata_i, be_i));
  assign mint_d = IRQ_MORPH_W'(irq_merge_be(32'(mint_q), wdata_i, be_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else if (ctrl_we_i) begin
      ctrl_q <= ctrl_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mint_q <= '0;
    end else if (mint_we_i) begin
      mint_q <= mint_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Edge detection and pending
  // -----------------------------------------------------------------------------------------------
  logic src_q;  // src_i of the previous cycle
  logic rise;
  logic epend_q;  // edge latch (edge mode only)
  logic epend_d;
  logic pending;

  assign rise    = src_i & ~src_q;

  // A rise or a software set in the cycle of a claim or clear is a new event and stays latched.
  assign epend_d = ctrl_q.edge_trig & ((epend_q & ~claim_i & ~pclr_i) | rise | pset_i);
  assign pending = ctrl_q.edge_trig ? (epend_q | rise) : src_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q   <= 1'b0;
      epend_q <= 1'b0;
    end else begin
      src_q   <= src_i;
      epend_q <= epend_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // In service and request
  // -----------------------------------------------------------------------------------------------
  logic ins_q;
  logic ins_d;
  logic req;

  assign ins_d = (ins_q & ~complete_i) | claim_i;
  assign req   = pending & ctrl_q.en & cls_en_i & ~ins_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_q <= 1'b0;
    end else begin
      ins_q <= ins_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Priority morphing: interval counter and effective priority
  // -----------------------------------------------------------------------------------------------
  irq_mint_t cnt_q;
  irq_mint_t cnt_d;
  irq_mint_t cnt_inc;
  irq_prio_t eff_q;
  irq_prio_t eff_d;
  logic      restart;
  logic      can_step;
  logic      step;

  // A restart reloads the base priority: the one being written in a control-word write cycle.
  assign restart  = ~req | ~ctrl_q.men | claim_i | ctrl_we_i | mint_we_i;
  assign can_step = ctrl_q.mdown ? (eff_q > ctrl_q.mlim) : (eff_q < ctrl_q.mlim);
  assign cnt_inc  = cnt_q + IRQ_MORPH_W'(1);
  assign step     = (cnt_inc == mint_q);

  always_comb begin
    cnt_d = cnt_inc;
    eff_d = eff_q;
    if (restart) begin
      cnt_d = '0;
      eff_d = ctrl_we_i ? ctrl_d.prio : ctrl_q.prio;
    end else if (!can_step) begin
      cnt_d = '0;
    end else if (step) begin
      cnt_d = '0;
      eff_d = ctrl_q.mdown ? (eff_q - IRQ_PRIO_W'(1)) : (eff_q + IRQ_PRIO_W'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      eff_q <= '0;
    end else begin
      cnt_q <= cnt_d;
      eff_q <= eff_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------
  assign ctrl_o    = ctrl_q;
  assign mint_o    = mint_q;
  assign pending_o = pending;
  assign ins_o     = ins_q;
  assign req_o     = req;
  assign prio_o    = eff_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  irq_prio_t sva_lo;
  irq_prio_t sva_hi;

  always_comb begin
    sva_lo = ctrl_q.prio;
    sva_hi = ctrl_q.prio;
    if (ctrl_q.mdown && (ctrl_q.mlim < ctrl_q.prio)) begin
      sva_lo = ctrl_q.mlim;
    end
    if (!ctrl_q.mdown && (ctrl_q.mlim > ctrl_q.prio)) begin
      sva_hi = ctrl_q.mlim;
    end
  end

  // The effective priority stays between the base priority and the limit; after a cycle without
  // a request it is the base priority.
  a_src_eff_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (eff_q >= sva_lo) && (eff_q <= sva_hi))
  else $error("od_irq_src: effective priority outside base..limit");

  a_src_eff_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_o |=> (eff_q == ctrl_q.prio))
  else $error("od_irq_src: effective priority not back to base after the request ended");

  // An edge source is pending only after a rise or a software set.
  a_src_epend_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(epend_q) |-> $past(rise || pset_i))
  else $error("od_irq_src: edge latch set without a rise or a set");

  // A source in service does not request.
  a_src_ins_noreq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_o |-> !req_o)
  else $error("od_irq_src: request while in service");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
