// od_ras: return address stack with a speculative and a resolved copy, Cfg.ras_entries deep.
// Function: the speculative stack is pushed and popped by predictions in F2; the resolved stack
// by the resolutions of calls and returns in E1, in program order. restore_i (any redirect or
// refetch) loads the speculative stack (entries, pointer and count) from the resolved stack as it
// is after this cycle's resolved update, which repairs it after a mispredict. Both are circular:
// a push on a full stack overwrites the oldest entry; a pop on an empty stack does nothing.
// Latency: top and valid are registers read combinationally; updates at the end of the cycle.
// Handshakes: none; push and pop of one copy never coincide (asserted).
module od_ras #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic        clk_i,             // core clock
    input  logic        rst_ni,            // asynchronous reset, active low
    // Speculative stack (F2 predictions)
    input  logic        spec_push_i,       // a predicted call
    input  logic        spec_pop_i,        // a predicted return
    input  logic [31:1] spec_push_addr_i,  // return address of the call
    output logic        spec_valid_o,      // the stack is not empty
    output logic [31:1] spec_top_o,        // predicted return address
    // Resolved stack (E1 resolutions)
    input  logic        res_push_i,        // a resolved call
    input  logic        res_pop_i,         // a resolved return
    input  logic [31:1] res_push_addr_i,   // return address of the call
    // Repair
    input  logic        restore_i          // speculative stack := resolved stack
);

  import od_pkg::*;

  localparam int unsigned Depth = Cfg.ras_entries;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);

  localparam logic [PtrW-1:0] PtrLast = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] CntFull = CntW'(Depth);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_ras: illegal configuration");
  end
  if ((Depth < 1) || (Depth > 16)) begin : g_check_depth
    $error("od_ras: Cfg.ras_entries must be 1 to 16");
  end

  typedef logic [Depth-1:0][31:1] stack_t;

  typedef struct packed {
    logic [PtrW-1:0] ptr;    // entry of the top
    logic [CntW-1:0] count;  // entries held
  } ras_ctl_t;

  // -----------------------------------------------------------------------------------------------
  // Next-state function of one stack: pointer wrap by compare (Depth need not be a power of two)
  // -----------------------------------------------------------------------------------------------
  function automatic ras_ctl_t ctl_next(ras_ctl_t c, logic push, logic pop);
    ras_ctl_t n;
    n = c;
    if (push) begin
      n.ptr   = (c.ptr == PtrLast) ? '0 : (c.ptr + 1'b1);
      n.count = (c.count == CntFull) ? c.count : (c.count + 1'b1);
    end else if (pop && (c.count != '0)) begin
      n.ptr   = (c.ptr == '0) ? PtrLast : (c.ptr - 1'b1);
      n.count = c.count - 1'b1;
    end
    return n;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State: pointers and counts reset; entries written with an enable
  // -----------------------------------------------------------------------------------------------
  ras_ctl_t spec_ctl_q;
  ras_ctl_t spec_ctl_d;
  ras_ctl_t res_ctl_q;
  ras_ctl_t res_ctl_d;
  stack_t   spec_stk_q;
  stack_t   spec_stk_d;
  stack_t   res_stk_q;
  stack_t   res_stk_d;

  // Resolved stack
  always_comb begin
    res_ctl_d = ctl_next(res_ctl_q, res_push_i, res_pop_i);
    res_stk_d = res_stk_q;
    if (res_push_i) begin
      res_stk_d[res_ctl_d.ptr] = res_push_addr_i;
    end
  end

  // Speculative stack, repaired from the resolved stack
  always_comb begin
    if (restore_i) begin
      spec_ctl_d = res_ctl_d;
      spec_stk_d = res_stk_d;
    end else begin
      spec_ctl_d = ctl_next(spec_ctl_q, spec_push_i, spec_pop_i);
      spec_stk_d = spec_stk_q;
      if (spec_push_i) begin
        spec_stk_d[spec_ctl_d.ptr] = spec_push_addr_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_ctl_q <= '0;
      res_ctl_q  <= '0;
    end else begin
      spec_ctl_q <= spec_ctl_d;
      res_ctl_q  <= res_ctl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_push_i) begin
      res_stk_q <= res_stk_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_i || spec_push_i) begin
      spec_stk_q <= spec_stk_d;
    end
  end

  assign spec_valid_o = (spec_ctl_q.count != '0);
  assign spec_top_o   = spec_stk_q[spec_ctl_q.ptr];

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_spec_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(spec_push_i && spec_pop_i))
  else $error("od_ras: speculative push and pop in one cycle");

  a_res_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_push_i && res_pop_i))
  else $error("od_ras: resolved push and pop in one cycle");

  a_count_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (spec_ctl_q.count <= CntFull) && (res_ctl_q.count <= CntFull)
  )
  else $error("od_ras: count out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
