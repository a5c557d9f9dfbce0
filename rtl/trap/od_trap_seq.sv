// od_trap_seq: interrupt entry and return sequencer of the trap unit (doc/trap.rst, The trap
// sequencer, Sequencer implementation).
// Function: states IDLE, ENTRY, OVF and FIRST. A take (IDLE, or FIRST after an entry with an
// instruction in E2 or W, or FIRST after a chain once its vector word is read) kills D and E1 and
// latches the candidate; old instructions in E2 and W are tracked until they have left. The push
// (cycle p: drain complete and vector word read) starts FIRST; with the stack full the take goes
// to OVF and ends in the overflow exception entry. An entry is provisional until its handler's
// first instruction is in E2, a chain until its vector word is read: meanwhile a higher candidate
// of another ID replaces the latched source (late arrival: before p a new vector, in p the push
// of the new source, in FIRST the chain-like replacement update with D and E1 killed). The claim
// follows the end of the provisional window; the mark of an entry stays pending until an
// instruction leaves W. An MRET pop or chain raises the complete of the top entry's source.
// Latency: take_o and late_o are combinational from irq_req_i, the candidate, e2_any_i/w_any_i
// and registered state; push_o, ovf_go_o, claim_o, complete_o, busy_o are registers (decided
// one cycle ahead). Handshakes: vec_done_i is a pulse per vector read; w_exc_i cancels ENTRY and
// OVF.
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
    output logic                  late_o,         // late arrival this cycle (any state)
    output logic                  late_first_o,   // ... in FIRST: replacement update, kill
    output logic                  revector_o,     // refetch in ENTRY: register the vector again
    output logic                  busy_o,         // ENTRY or OVF (register)
    output logic                  hold_o,         // issue hold: ENTRY, OVF or after a late
    output logic                  ovf_state_o,    // OVF
    output logic                  first_o,        // FIRST
    output logic                  first_chain_o,  // FIRST after a tail chain
    output logic                  push_o,         // push this cycle (cycle p)
    output logic                  ovf_go_o,       // overflow exception entry this cycle
    output od_irq_pkg::irq_id_t   id_o,           // latched source (take, late, chain)
    output od_irq_pkg::irq_prio_t prio_o,         // its priority
    output logic                  mark_o,         // mark the next record leaving W
    output logic                  ovf_o,          // ... as an overflow trap
    output od_irq_pkg::irq_id_t   mark_id_o,      // ... with this ID
    output od_irq_pkg::irq_prio_t mark_prio_o,    // ... and priority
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
    SEQ_FIRST = 2'd3   // until the first instruction after the entry or chain leaves W
  } seq_e;

  // -----------------------------------------------------------------------------------------------
  // Registered state (declarations; next state below, by function)
  // -----------------------------------------------------------------------------------------------
  seq_e      seq_q;  // sequencer state
  logic      chain_q;  // FIRST: entered by a tail chain
  logic      fovf_q;  // FIRST: entered by the overflow exception entry
  logic      prov_q;  // FIRST: the sequence is provisional (late arrival allowed)
  logic      hold_q;  // issue hold in the cycle after a late arrival into FIRST
  irq_id_t   id_q;  // latched source (take, late arrival, chain)
  irq_prio_t prio_q;  // its priority
  logic      mk_q;  // mark pending: the next record leaving W carries the entry
  logic      mk_ovf_q;  // ... as the overflow trap
  irq_id_t   mk_id_q;  // ... with this source
  irq_prio_t mk_prio_q;  // ... and priority
  logic      old_e2_q;  // E2 holds an old instruction
  logic      old_w_q;  // W holds an old instruction
  logic      vec_seen_q;  // ENTRY: the vector word of the latest redirect was read
  logic      push_q;  // push this cycle (cycle p)
  logic      ovf_go_q;  // overflow exception entry this cycle
  logic      claim_q;
  irq_id_t   claim_id_q;
  logic      complete_q;
  irq_id_t   complete_id_q;

  // -----------------------------------------------------------------------------------------------
  // Take and late arrival (exclusive windows)
  // -----------------------------------------------------------------------------------------------
  logic      seq_busy;  // ENTRY or OVF
  logic      in_first;  // FIRST
  logic      first_ent;  // FIRST after an entry (push)
  logic      first_chn;  // FIRST after a chain
  logic      e2w_any;  // E2 or W holds an instruction
  logic      req_ok;  // request with interrupts enabled
  logic      take_win;  // the state allows a take
  logic      late_win;  // the sequence is provisional this cycle
  logic      take;  // cycle c
  logic      late;  // late arrival
  logic      late_first;  // late arrival in FIRST: replacement update
  logic      fin;  // the provisional window ends this cycle: claim next cycle
  logic      drained_d;  // no old instruction in E2 or W next cycle

  assign seq_busy   = (seq_q == SEQ_ENTRY) || (seq_q == SEQ_OVF);
  assign in_first   = (seq_q == SEQ_FIRST);
  assign first_ent  = in_first & ~chain_q & ~fovf_q;
  assign first_chn  = in_first & chain_q;
  assign e2w_any    = e2_any_i | w_any_i;
  assign req_ok     = irq_req_i & mstatus_mie_i;
  assign take_win   = (seq_q == SEQ_IDLE) | (first_ent & e2w_any) | (first_chn & ~prov_q);
  assign late_win   = (seq_q == SEQ_ENTRY) | (in_first & prov_q & ~e2w_any);
  assign take       = req_ok & take_win & ~w_event_i & ~serial_e2w_i;
  assign late       = req_ok & late_win & ~w_exc_i & (cand_prio_i > prio_q) & (cand_id_i != id_q);
  assign late_first = late & in_first;
  // An entry is final once its handler's first instruction is in E2; a chain once its vector
  // word is read without a late arrival in that cycle.
  assign fin        = prov_q & ((first_ent & e2_any_i) | (first_chn & vec_done_i & ~late));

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
  // Sequencer state and the FIRST flags
  // -----------------------------------------------------------------------------------------------
  seq_e seq_d;
  logic chain_d;
  logic fovf_d;
  logic prov_d;

  always_comb begin : p_seq
    seq_d   = seq_q;
    chain_d = chain_q;
    fovf_d  = fovf_q;
    prov_d  = prov_q & ~fin;
    unique case (seq_q)
      SEQ_IDLE: begin
        if (take) begin
          seq_d = ss_full_i ? SEQ_OVF : SEQ_ENTRY;
        end else if (mret_chain_i) begin
          seq_d   = SEQ_FIRST;
          chain_d = 1'b1;
          fovf_d  = 1'b0;
          prov_d  = 1'b1;
        end
      end
      SEQ_ENTRY: begin
        if (w_exc_i) begin
          seq_d = SEQ_IDLE;
        end else if (push_q) begin
          seq_d   = SEQ_FIRST;
          chain_d = 1'b0;
          fovf_d  = 1'b0;
          prov_d  = 1'b1;
        end
      end
      SEQ_OVF: begin
        if (w_exc_i) begin
          seq_d = SEQ_IDLE;
        end else if (ovf_go_q) begin
          seq_d   = SEQ_FIRST;
          chain_d = 1'b0;
          fovf_d  = 1'b1;
          prov_d  = 1'b0;
        end
      end
      SEQ_FIRST: begin
        if (take) begin
          seq_d = ss_full_i ? SEQ_OVF : SEQ_ENTRY;
        end else if (w_retire_i) begin
          seq_d = SEQ_IDLE;
        end
      end
      default: seq_d = SEQ_IDLE;
    endcase
    if (seq_d != SEQ_FIRST) begin
      prov_d = 1'b0;
    end
  end

  // Vector word seen for the latest vector redirect; a new vector redirect forgets it
  logic revector;  // refetch at W in ENTRY: the vector redirect is registered again
  logic vec_seen_d;
  logic push_d;
  logic ovf_go_d;
  logic hold_d;

  assign revector   = w_refetch_i & (seq_q == SEQ_ENTRY);
  assign vec_seen_d = (seq_d == SEQ_ENTRY) & ~take & ~late & ~revector & (vec_seen_q | vec_done_i);
  // Cycle p is the first cycle with the drain complete and the vector word read; the condition
  // is computed one cycle ahead so that the push and the issue hold are registers.
  assign push_d     = (seq_d == SEQ_ENTRY) & vec_seen_d & drained_d & ~push_q;
  assign ovf_go_d   = (seq_d == SEQ_OVF) & drained_d & ~ovf_go_q;
  assign hold_d     = late & (seq_d == SEQ_FIRST);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_seq_q
    if (!rst_ni) begin
      seq_q      <= SEQ_IDLE;
      chain_q    <= 1'b0;
      fovf_q     <= 1'b0;
      prov_q     <= 1'b0;
      hold_q     <= 1'b0;
      vec_seen_q <= 1'b0;
      push_q     <= 1'b0;
      ovf_go_q   <= 1'b0;
    end else begin
      seq_q      <= seq_d;
      chain_q    <= chain_d;
      fovf_q     <= fovf_d;
      prov_q     <= prov_d;
      hold_q     <= hold_d;
      vec_seen_q <= vec_seen_d;
      push_q     <= push_d;
      ovf_go_q   <= ovf_go_d;
    end
  end

  // Latched source: take, late arrival, chain
  always_ff @(posedge clk_i) begin : p_src_q
    if (take || late || mret_chain_i) begin
      id_q   <= cand_id_i;
      prio_q <= cand_prio_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Pending mark: set by the push (the source pushed, the candidate after a late arrival in p)
  // and the overflow entry, following a replacement, cleared when an instruction leaves W
  // -----------------------------------------------------------------------------------------------
  logic mk_d;
  logic mk_set;  // push or overflow entry this cycle

  assign mk_set = push_q | ovf_go_q;
  assign mk_d   = mk_set | (mk_q & ~w_retire_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_mk_q
    if (!rst_ni) begin
      mk_q <= 1'b0;
    end else begin
      mk_q <= mk_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_mk_src_q
    if (mk_set || (late_first && mk_q)) begin
      mk_ovf_q  <= ovf_go_q;
      mk_id_q   <= late ? cand_id_i : id_q;
      mk_prio_q <= late ? cand_prio_i : prio_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Claim (end of the provisional window) and complete (pop, chain): registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cc_q
    if (!rst_ni) begin
      claim_q    <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      claim_q    <= fin;
      complete_q <= mret_pop_i | mret_chain_i;
    end
  end

  // No late arrival comes with fin, so the latched source is final.
  always_ff @(posedge clk_i) begin : p_cc_id_q
    if (fin) begin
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
  assign late_first_o  = late_first;
  assign revector_o    = revector;
  assign busy_o        = seq_busy;
  assign hold_o        = seq_busy | hold_q;
  assign ovf_state_o   = (seq_q == SEQ_OVF);
  assign first_o       = in_first;
  assign first_chain_o = first_chn;
  assign push_o        = push_q;
  assign ovf_go_o      = ovf_go_q;
  assign id_o          = id_q;
  assign prio_o        = prio_q;
  assign mark_o        = mk_q;
  assign ovf_o         = mk_ovf_q;
  assign mark_id_o     = mk_id_q;
  assign mark_prio_o   = mk_prio_q;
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

  a_trap_take_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> ((seq_q == SEQ_IDLE) || (first_ent && e2w_any) || (first_chn && !prov_q)))
  else $error("od_trap_seq: take outside IDLE and the nesting window of FIRST");

  a_trap_late_prov :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    late |-> (!take && ((seq_q == SEQ_ENTRY) || (in_first && prov_q && !fovf_q))))
  else $error("od_trap_seq: late arrival outside a provisional sequence or with a take");

  a_trap_late_first_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_first |-> (!w_any_i && !w_retire_i && !w_event_i && !e2_any_i))
  else $error("od_trap_seq: replacement with an instruction of the handler in E2 or W");

  a_trap_mark_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_q || ovf_go_q) |-> !mk_q)
  else $error("od_trap_seq: push or overflow entry with the previous entry's mark pending");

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> (seq_q != SEQ_IDLE))
  else $error("od_trap_seq: claim outside a sequence");

  // A pop or a chain needs an MRET at W, which never comes during an entry.
  a_trap_mret_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mret_pop_i || mret_chain_i) |-> !seq_busy)
  else $error("od_trap_seq: interrupt return during an entry");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
