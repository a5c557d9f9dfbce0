// od_shadow_stack_props: properties of the shadow stack (od_shadow_stack), written from
// doc/trap.rst (Shadow stack, odssctl). Bound into every od_shadow_stack by
// od_shadow_stack_bind.sv: with FORMAL defined the expressions are immediate assertions and the
// environment rules are assumptions (SymbiYosys); otherwise both are concurrent assertions
// (Verilator, top-level bench and trap unit bench), so the sequencer and the CSR writes are
// checked against the same rules that the proof assumes.
// Model: a reference count of hardware entries (push +1, pop -1, SPILL -1 when an entry exists,
// FILL +1 when one is free) and a reference spilled count (SPILL +1 saturating at 255, FILL -1
// not below 0).
// Properties: count, empty and full agree with the reference count; the count stays within the
// depth; the spilled count agrees with its reference; the window reads 0 with no entry.
// Environment: at most one of push, pop, ID update, SPILL, FILL per cycle; push only with a free
// entry, pop and ID update only with an entry (the sequencer's rules; SPILL and FILL are
// software commands and may come at any count).
module od_shadow_stack_props #(
    parameter int unsigned Depth = 4,  // Cfg.shadow_depth
    parameter int unsigned CntW  = 4,  // bits of the entry count (odssctl [3:0])
    parameter int unsigned SplW  = 8,  // bits of the spilled count (odssctl [15:8])
    parameter int unsigned WordW = 32  // bits of a window word
) (
    // Clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Operations
    input logic             push_i,
    input logic             pop_i,
    input logic             upd_id_i,
    input logic             spill_i,
    input logic             fill_i,
    // State outputs
    input logic [WordW-1:0] win_rdata_o,
    input logic             empty_o,
    input logic             full_o,
    input logic [ CntW-1:0] count_o,
    input logic [ SplW-1:0] spilled_o
);

  localparam logic [CntW-1:0] DepthC = CntW'(Depth);
  localparam logic [SplW-1:0] SplMax = '1;

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic [CntW-1:0] ref_cnt_q;
  logic [SplW-1:0] ref_spl_q;
  logic            ref_empty;
  logic            ref_full;
  logic            spill_eff;  // a SPILL that removes an entry
  logic            fill_eff;  // a FILL that inserts one

  assign ref_empty = (ref_cnt_q == '0);
  assign ref_full  = (ref_cnt_q == DepthC);
  assign spill_eff = spill_i & ~ref_empty;
  assign fill_eff  = fill_i & ~ref_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
      ref_spl_q <= '0;
    end else begin
      if (push_i || fill_eff) begin
        ref_cnt_q <= ref_cnt_q + 1'b1;
      end else if (pop_i || spill_eff) begin
        ref_cnt_q <= ref_cnt_q - 1'b1;
      end
      if (spill_eff && (ref_spl_q != SplMax)) begin
        ref_spl_q <= ref_spl_q + 1'b1;
      end else if (fill_eff && (ref_spl_q != '0)) begin
        ref_spl_q <= ref_spl_q - 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic       p_count;
  logic       p_empty;
  logic       p_full;
  logic       p_range;
  logic       p_spilled;
  logic       p_window;
  logic       e_one_op;
  logic       e_push;
  logic       e_pop;
  logic [4:0] ops;  // push, pop, ID update, SPILL, FILL

  assign p_count   = (count_o == ref_cnt_q);
  assign p_empty   = (empty_o == ref_empty);
  assign p_full    = (full_o == ref_full);
  assign p_range   = (count_o <= DepthC);
  assign p_spilled = (spilled_o == ref_spl_q);
  assign p_window  = !ref_empty || (win_rdata_o == '0);
  assign ops       = {push_i, pop_i, upd_id_i, spill_i, fill_i};
  assign e_one_op  = ((ops & (ops - 5'd1)) == '0);
  assign e_push    = !push_i || !ref_full;
  assign e_pop     = !(pop_i || upd_id_i) || !ref_empty;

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
      assume (e_one_op);
      assume (e_push);
      assume (e_pop);
      f_count : assert (p_count);
      f_empty : assert (p_empty);
      f_full : assert (p_full);
      f_range : assert (p_range);
      f_spilled : assert (p_spilled);
      f_window : assert (p_window);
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
  else $error("od_shadow_stack_props: count %0d, reference %0d", count_o, ref_cnt_q);
  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_empty)
  else $error("od_shadow_stack_props: empty %0d, reference count %0d", empty_o, ref_cnt_q);
  a_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_full)
  else $error("od_shadow_stack_props: full %0d, reference count %0d", full_o, ref_cnt_q);
  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("od_shadow_stack_props: count %0d above the depth %0d", count_o, Depth);
  a_spilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_spilled)
  else $error("od_shadow_stack_props: spilled %0d, reference %0d", spilled_o, ref_spl_q);
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_window)
  else $error("od_shadow_stack_props: window word not 0 with no entry");
  a_env_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_one_op)
  else $error("od_shadow_stack_props: more than one operation in a cycle");
  a_env_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_push)
  else $error("od_shadow_stack_props: push into a full stack");
  a_env_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_pop)
  else $error("od_shadow_stack_props: pop or ID update of an empty stack");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
