// od_trap_seq: interrupt entry and return sequencer of the trap unit (doc/trap.rst, The trap
// sequencer, Sequencer implementation).
// Function: states IDLE, ENTRY, OVF and FIRST. A take (IDLE, a request with mstatus.MIE, no W
// event and no serializing instruction in E2 or W) kills D and E1 and latches the candidate;
// old instructions in E2 and W are tracked until they have left. In ENTRY a higher candidate of
// another ID takes over the vector until the vector word is read (late arrival); the push
// (cycle p: drain complete and vector word read) raises the claim; with the stack full the take
// goes to OVF and ends in the overflow exception entry after the drain. FIRST lasts until the
// first instruction after the entry or a tail chain leaves W. An MRET pop or chain raises the
// complete of the top entry's source; a chain also claims the candidate.
// Latency: take_o is combinational from irq_req_i and registered state; push_o, ovf_go_o,
// claim_o and complete_o are registers (one-cycle pulses), decided one cycle ahead.
// Handshakes: vec_done_i is a pulse per vector read; w_exc_i cancels ENTRY and OVF.
module od_trap_seq
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input  logic                  clk_i,          // clock
    input  logic                  rst_ni,         // asynchronous reset, active low
    // Interrupt controller
    input  logic                  irq_req_i,      // request (few gates from its flops)
    input  od_irq_pkg::irq_id_t   cand_id_i,      // candidate ID (registered)
    input  od_irq_pkg::irq_prio_t cand_prio_i,    // its effective priority (registered)
    input  logic                  mstatus_mie_i,  // mstatus.MIE
    // W events (od_trap decode of the W-stage registers)
    input  logic                  w_event_i,      // exception, MRET or refetch at W
    input  logic                  w_exc_i,        // exception at W
    input  logic                  w_refetch_i,    // refetch at W (no exception or MRET)
    input  logic                  mret_pop_i,     // the MRET at W pops (interrupt return)
    input  logic                  mret_chain_i,   // the MRET at W chains to the candidate
    input  logic                  serial_e2w_i,   // a serializing instruction in E2 or W
    // Pipeline occupancy (od_core, from stage registers)
    input  logic                  e2_any_i,       // E2 holds an instruction
    input  logic                  w_any_i,        // W holds an instruction
    input  logic                  e2_adv_i,       // E2 advances this cycle
    input  logic                  w_adv_i,        // W advances this cycle
    input  logic                  w_retire_i,     // an instruction leaves W
    // Fetch
    input  logic                  vec_done_i,     // fetch read the vector word (F2)
    // Shadow stack
    input  logic                  ss_full_i,      // no free entry: a take goes to OVF
    input  od_irq_pkg::irq_id_t   ss_top_id_i,    // source of the top entry (complete ID)
    // Sequence
    output logic                  take_o,         // take this cycle: kill D and E1 (cycle c)
    output logic                  late_o,         // late arrival this cycle
    output logic                  revector_o,     // refetch in ENTRY: register the vector again
    output logic                  busy_o,         // ENTRY or OVF (issue hold, register)
    output logic                  ovf_state_o,    // OVF
    output logic                  first_o,        // FIRST
    output logic                  push_o,         // push and claim this cycle (cycle p)
    output logic                  ovf_go_o,       // overflow exception entry this cycle
    output od_irq_pkg::irq_id_t   id_o,           // latched source (take, late arrival)
    output od_irq_pkg::irq_prio_t prio_o,         // its priority
    output logic                  mark_o,         // mark the next record leaving W
    output logic                  ovf_o,          // ... as an overflow trap
    // Claim and complete (interrupt controller)
    output logic                  claim_o,        // claim of claim_id_o (register)
    output od_irq_pkg::irq_id_t   claim_id_o,
    output logic                  complete_o,     // complete of complete_id_o (register)
    output od_irq_pkg::irq_id_t   complete_id_o
);

  import od_irq_pkg::irq_id_t;
  import od_irq_pkg::irq_prio_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_trap_seq: illegal configuration");
  end

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,  // takes allowed
    SEQ_ENTRY = 2'd1,  // from the take to the push
    SEQ_OVF   = 2'd2,  // from the take to the overflow exception entry
    SEQ_FIRST = 2'd3   // until the first instruction after the entry leaves W
  } seq_e;

  // -----------------------------------------------------------------------------------------------
  // Registered state (declarations; next state below, by function)
  // -----------------------------------------------------------------------------------------------
  seq_e      seq_q;  // sequencer state
  irq_id_t   id_q;  // latched source (take, late arrival)
  irq_prio_t prio_q;  // its priority
  logic      mark_q;  // FIRST: mark the next record (0 after a chain)
  logic      ovf_q;  // FIRST: the entry was the overflow trap
  logic      old_e2_q;  // E2 holds an old instruction
  logic      old_w_q;  // W holds an old instruction
  logic      vec_seen_q;  // the vector word of the latest redirect was read
  logic      push_q;  // push and claim this cycle (cycle p)
  logic      ovf_go_q;  // overflow exception entry this cycle
  logic      claim_q;
  irq_id_t   claim_id_q;
  logic      complete_q;
  irq_id_t   complete_id_q;

  // -----------------------------------------------------------------------------------------------
  // Take and late arrival
  // -----------------------------------------------------------------------------------------------
  logic      take;  // cycle c
  logic      late;  // late arrival in ENTRY
  logic      seq_busy;  // ENTRY or OVF
  logic      drained_d;  // no old instruction in E2 or W next cycle

  assign seq_busy = (seq_q == SEQ_ENTRY) || (seq_q == SEQ_OVF);
  assign take = irq_req_i & mstatus_mie_i & (seq_q == SEQ_IDLE) & ~w_event_i & ~serial_e2w_i;
  assign late = irq_req_i & mstatus_mie_i & (seq_q == SEQ_ENTRY) & ~vec_seen_q & ~w_exc_i &
                (cand_prio_i > prio_q) & (cand_id_i != id_q);

  // -----------------------------------------------------------------------------------------------
  // Old-instruction tracking: E2 and W at the take, following the stage advance. A refetch at W
  // commits the W instruction and flushes the younger old ones (re-executed after the return).
  // -----------------------------------------------------------------------------------------------
  logic old_e2_d;
  logic old_w_d;

  always_comb begin : p_old
    old_e2_d = 1'b0;
    old_w_d  = 1'b0;
    if (take) begin
      old_w_d  = (w_any_i & ~w_adv_i) | (e2_any_i & e2_adv_i);
      old_e2_d = e2_any_i & ~e2_adv_i;
    end else if (seq_busy && !w_refetch_i) begin
      old_w_d  = (old_w_q & ~w_adv_i) | (old_e2_q & e2_adv_i);
      old_e2_d = old_e2_q & ~e2_adv_i;
    end
  end

  assign drained_d = ~old_e2_d & ~old_w_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_old_q
    if (!rst_ni) begin
      old_e2_q <= 1'b0;
      old_w_q  <= 1'b0;
    end else begin
      old_e2_q <= old_e2_d;
      old_w_q  <= old_w_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Sequencer state
  // -----------------------------------------------------------------------------------------------
  seq_e seq_d;
  logic mark_d;
  logic ovf_d;

  always_comb begin : p_seq
    seq_d  = seq_q;
    mark_d = mark_q;
    ovf_d  = ovf_q;
    unique case (seq_q)
      SEQ_IDLE: begin
        if (take) begin
          seq_d = ss_full_i ? SEQ_OVF : SEQ_ENTRY;
        end else if (mret_chain_i) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b0;
          ovf_d  = 1'b0;
        end
      end
      SEQ_ENTRY: begin
        if (w_exc_i) begin
          seq_d = SEQ_IDLE;
        end else if (push_q) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b1;
          ovf_d  = 1'b0;
        end
      end
      SEQ_OVF: begin
        if (w_exc_i) begin
          seq_d = SEQ_IDLE;
        end else if (ovf_go_q) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b1;
          ovf_d  = 1'b1;
        end
      end
      SEQ_FIRST: begin
        if (w_retire_i) begin
          seq_d = SEQ_IDLE;
        end
      end
      default: seq_d = SEQ_IDLE;
    endcase
  end

  // Vector word seen for the latest vector redirect; a new vector redirect forgets it
  logic revector;  // refetch at W in ENTRY: the vector redirect is registered again
  logic vec_seen_d;
  logic push_d;
  logic ovf_go_d;

  assign revector   = w_refetch_i & (seq_q == SEQ_ENTRY);
  assign vec_seen_d = (seq_d == SEQ_ENTRY) & ~take & ~late & ~revector & (vec_seen_q | vec_done_i);
  // Cycle p is the first cycle with the drain complete and the vector word read; the condition
  // is computed one cycle ahead so that the push, the claim and the issue hold are registers.
  assign push_d     = (seq_d == SEQ_ENTRY) & vec_seen_d & drained_d & ~push_q;
  assign ovf_go_d   = (seq_d == SEQ_OVF) & drained_d & ~ovf_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_seq_q
    if (!rst_ni) begin
      seq_q      <= SEQ_IDLE;
      mark_q     <= 1'b0;
      ovf_q      <= 1'b0;
      vec_seen_q <= 1'b0;
      push_q     <= 1'b0;
      ovf_go_q   <= 1'b0;
    end else begin
      seq_q      <= seq_d;
      mark_q     <= mark_d;
      ovf_q      <= ovf_d;
      vec_seen_q <= vec_seen_d;
      push_q     <= push_d;
      ovf_go_q   <= ovf_go_d;
    end
  end

  // Latched source: take, late arrival
  always_ff @(posedge clk_i) begin : p_src_q
    if (take || late) begin
      id_q   <= cand_id_i;
      prio_q <= cand_prio_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Claim and complete (registers)
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cc_q
    if (!rst_ni) begin
      claim_q    <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      claim_q    <= push_d | mret_chain_i;
      complete_q <= mret_pop_i | mret_chain_i;
    end
  end

  // In the cycle before p the latched source is final (no late arrival once the word is read).
  always_ff @(posedge clk_i) begin : p_cc_id_q
    if (mret_chain_i) begin
      claim_id_q <= cand_id_i;
    end else if (push_d) begin
      claim_id_q <= id_q;
    end
    if (mret_pop_i || mret_chain_i) begin
      complete_id_q <= ss_top_id_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------
  assign take_o        = take;
  assign late_o        = late;
  assign revector_o    = revector;
  assign busy_o        = seq_busy;
  assign ovf_state_o   = (seq_q == SEQ_OVF);
  assign first_o       = (seq_q == SEQ_FIRST);
  assign push_o        = push_q;
  assign ovf_go_o      = ovf_go_q;
  assign id_o          = id_q;
  assign prio_o        = prio_q;
  assign mark_o        = (seq_q == SEQ_FIRST) & mark_q;
  assign ovf_o         = ovf_q;
  assign claim_o       = claim_q;
  assign claim_id_o    = claim_id_q;
  assign complete_o    = complete_q;
  assign complete_id_o = complete_id_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_trap_seq_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(seq_q))
  else $error("od_trap_seq: sequencer state unknown");

  a_trap_take_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (seq_q == SEQ_IDLE))
  else $error("od_trap_seq: take outside IDLE");

  a_trap_claim_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |=> !claim_o)
  else $error("od_trap_seq: claim in two consecutive cycles");

  a_trap_complete_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_o |=> !complete_o)
  else $error("od_trap_seq: complete in two consecutive cycles");

  a_trap_push_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> busy_o)
  else $error("od_trap_seq: push without the issue hold");

  a_trap_push_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_q || ovf_go_q) |-> (!w_any_i && !e2_any_i && !w_retire_i && !w_event_i))
  else $error("od_trap_seq: push or overflow entry with instructions in E2 or W");

  a_trap_push_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_q || ovf_go_q) |-> (seq_q == (push_q ? SEQ_ENTRY : SEQ_OVF)))
  else $error("od_trap_seq: push or overflow entry outside its state");

  // The push clears the DSP context: no instruction commits in that cycle.
  a_trap_ctx_clear_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> !w_retire_i)
  else $error("od_trap_seq: context clear in a cycle in which an instruction commits");

  a_trap_vec_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_done_i |-> (seq_q != SEQ_IDLE))
  else $error("od_trap_seq: vector word read without a vector redirect");

  a_trap_claim_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_o |-> ((seq_q == SEQ_FIRST) || push_q))
  else $error("od_trap_seq: claim outside the push cycle and FIRST");

  // A pop or a chain needs an MRET at W, which never comes during an entry.
  a_trap_mret_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mret_pop_i || mret_chain_i) |-> !seq_busy)
  else $error("od_trap_seq: interrupt return during an entry");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
