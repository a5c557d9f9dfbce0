// od_icache_ctrl_props: properties of the instruction cache's request queue (od_icache_ctrl),
// written from doc/icache.rst (Request queue and lookup, Interfaces). Bound into every
// od_icache_ctrl by od_icache_ctrl_bind.sv: with FORMAL defined the expressions are immediate
// assertions and the environment rule is an assumption (SymbiYosys); otherwise both are
// concurrent assertions (Verilator, top-level bench), so fetch is checked against the rule that
// the proof assumes.
// Model: a reference count (+1 for every request, -1 for every answer; a kill leaves only the
// request of its cycle) and one tracked request: the solver picks a request; the requests ahead
// of it count down with every answer, and the queue entry at the head plus that count must hold
// its address and pair bit until it is answered (a kill drops it unless it is the kill cycle's
// own request).
// Properties: the count equal to the reference and within axim_rd_outstanding; no answer with
// the queue empty and none in a kill cycle; the tracked request held in its entry, so the head is
// always the oldest request and answers come in request order.
// Environment: fetch keeps at most axim_rd_outstanding requests outstanding (a kill discards
// the earlier ones).
module od_icache_ctrl_props #(
    parameter int unsigned Depth = 4,   // queue entries (axim_rd_outstanding)
    parameter int unsigned PtrW  = 2,   // bits of a queue pointer
    parameter int unsigned CntW  = 3,   // bits of the queue count
    parameter int unsigned AddrW = 29   // bits of a fetch-line address
) (
    // Clock and reset
    input logic                        clk_i,
    input logic                        rst_ni,
    // Fetch side
    input logic                        req_valid_i,
    input logic [   AddrW-1:0]         req_addr_i,
    input logic                        req_pair_i,
    input logic                        kill_i,
    input logic                        rsp_valid_o,
    // Internal state: the queue
    input logic [   Depth-1:0][AddrW-1:0] q_addr_q,
    input logic [   Depth-1:0]         q_pair_q,
    input logic [    PtrW-1:0]         head_q,
    input logic [    CntW-1:0]         cnt_q,
    // Tracked request in simulation (the proof leaves it free in every cycle)
    input logic                        pick_i
);

  localparam int unsigned RefW = 4;  // Depth <= 8

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic [RefW-1:0] ref_cnt_q;
  logic [RefW-1:0] ref_after;  // requests outstanding after this cycle's answer or kill
  logic            trk_q;  // a request is tracked
  logic [RefW-1:0] trk_ahead_q;  // older requests still to be answered
  logic [AddrW-1:0] trk_addr_q;
  logic            trk_pair_q;
  logic            trk_new;
  logic            trk_done;  // the tracked request is answered
  logic [RefW-1:0] trk_pos;  // its queue entry
  logic            pick;

`ifdef FORMAL
  // A free bit, read once into a register (the front end gives each read of an undriven net a
  // value of its own): the choice of this cycle is the free value of the cycle before
  (* anyseq *)logic f_pick;
  logic pick_w;
  logic unused_pick;
  always_ff @(posedge clk_i) begin
    pick_w <= f_pick;
  end
  assign unused_pick = pick_i;
  assign pick        = pick_w;
`else
  assign pick = pick_i;
`endif

  assign ref_after = kill_i ? '0 : (ref_cnt_q - RefW'(rsp_valid_o));
  assign trk_new   = req_valid_i && pick && (!trk_q || kill_i);
  assign trk_done  = trk_q && !kill_i && rsp_valid_o && (trk_ahead_q == '0);
  assign trk_pos   = (RefW'(head_q) + trk_ahead_q >= RefW'(Depth)) ?
      (RefW'(head_q) + trk_ahead_q - RefW'(Depth)) : (RefW'(head_q) + trk_ahead_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q   <= '0;
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
      trk_addr_q  <= '0;
      trk_pair_q  <= 1'b0;
    end else begin
      ref_cnt_q <= ref_after + RefW'(req_valid_i);
      if (trk_new) begin
        trk_q       <= 1'b1;
        trk_ahead_q <= ref_after;
        trk_addr_q  <= req_addr_i;
        trk_pair_q  <= req_pair_i;
      end else if (kill_i || trk_done) begin
        trk_q <= 1'b0;
      end else if (trk_q && rsp_valid_o) begin
        trk_ahead_q <= trk_ahead_q - RefW'(1);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_count;
  logic p_range;
  logic p_rsp;
  logic p_kill;
  logic p_trk;
  logic e_room;

  assign p_count = (RefW'(cnt_q) == ref_cnt_q);
  assign p_range = (ref_cnt_q <= RefW'(Depth));
  assign p_rsp   = !rsp_valid_o || (ref_cnt_q != '0);
  assign p_kill  = !(kill_i && rsp_valid_o);
  assign p_trk   = !trk_q || ((trk_ahead_q < ref_cnt_q) &&
                              (q_addr_q[PtrW'(trk_pos)] == trk_addr_q) &&
                              (q_pair_q[PtrW'(trk_pos)] == trk_pair_q));
  assign e_room  = !req_valid_i || (ref_after < RefW'(Depth));

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (e_room);
      f_count : assert (p_count);
      f_range : assert (p_range);
      f_rsp : assert (p_rsp);
      f_kill : assert (p_kill);
      f_trk : assert (p_trk);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("od_icache_ctrl_props: queue count %0d, reference %0d", cnt_q, ref_cnt_q);
  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("od_icache_ctrl_props: %0d requests queued", ref_cnt_q);
  a_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_rsp)
  else $error("od_icache_ctrl_props: an answer with the queue empty");
  a_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_kill)
  else $error("od_icache_ctrl_props: an answer in a kill cycle");
  a_trk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_trk)
  else
    $error(
        "od_icache_ctrl_props: request 0x%08h not in entry %0d (%0d ahead)",
        {trk_addr_q, 3'b000},
        trk_pos,
        trk_ahead_q
    );
  a_env_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_room)
  else $error("od_icache_ctrl_props: fetch requested with %0d outstanding", ref_after);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
