// od_axi_slave_ax_props: properties of the AXI-slave request queue (od_axi_slave_ax), written
// from doc/axi_slave.rst (Request queues). Bound into every od_axi_slave_ax by
// od_axi_slave_ax_bind.sv (the read path's u_ar and the write path's u_aw), and instantiated
// beside the queue by od_axi_slave_ax_formal_top.sv. With FORMAL defined the expressions are
// immediate assertions (SymbiYosys); otherwise concurrent assertions (Verilator).
// Model: a reference FIFO of AX_DEPTH requests (ID and address fields) filled by every accepted
// request and emptied by every head handshake; the bursts accepted and not yet answered; the
// bursts that left the head and are not yet answered.
// Properties: ax_ready is exactly "reference FIFO not full and fewer than NOut bursts
// outstanding", so the outstanding count never passes NOut and the FIFO never overflows; the head
// is valid exactly when the reference FIFO holds a request, and it is the oldest one (ID and
// fields): requests leave in acceptance order.
// Environment: burst_done only for a burst that has left the head and is not yet answered.
// AssumeDone = 1 (the queue's own proof) assumes it; AssumeDone = 0 (bound into the read and write
// paths) asserts it, so the paths' proofs and every simulation check the rule that this proof
// assumes.
module od_axi_slave_ax_props #(
    parameter int unsigned NOut       = 4,    // Cfg.axis_outstanding
    parameter int unsigned IdW        = 4,    // AXI ID bits
    parameter int unsigned AxW        = 45,   // bits of the address fields (ax_t)
    parameter int unsigned Depth      = 2,    // AX_DEPTH
    parameter bit          AssumeDone = 1'b0
) (
    // Clock and reset
    input logic           clk_i,
    input logic           rst_ni,
    // Request channel
    input logic           ax_valid_i,
    input logic           ax_ready_o,
    input logic [IdW-1:0] ax_id_i,
    input logic [AxW-1:0] ax_i,
    // FIFO head
    input logic           head_valid_o,
    input logic           head_ready_i,
    input logic [IdW-1:0] head_id_o,
    input logic [AxW-1:0] head_o,
    // Response side
    input logic           burst_done_i
);

  localparam int unsigned EntW = IdW + AxW;
  localparam int unsigned MW = 5;  // model counter bits (0 to 31)

  typedef logic [MW-1:0] mcnt_t;

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic                        take;  // request accepted
  logic                        pop;  // head taken
  logic  [Depth-1:0][EntW-1:0] ref_q;  // reference FIFO, entry 0 the oldest
  mcnt_t                       ref_n_q;  // entries in it
  mcnt_t                       out_q;  // accepted, not answered
  mcnt_t                       gone_q;  // left the head, not answered

  assign take = ax_valid_i & ax_ready_o;
  assign pop  = head_valid_o & head_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_n_q <= '0;
      out_q   <= '0;
      gone_q  <= '0;
    end else begin
      ref_n_q <= ref_n_q + mcnt_t'(take) - mcnt_t'(pop);
      out_q   <= out_q + mcnt_t'(take) - mcnt_t'(burst_done_i);
      gone_q  <= gone_q + mcnt_t'(pop) - mcnt_t'(burst_done_i);
    end
  end

  // Storage of the reference FIFO: shift out at the head, write behind the last entry
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (pop) begin
        ref_q[i] <= (i + 1 < Depth) ? ref_q[i+1] : ref_q[i];
      end
      if (take && (32'(ref_n_q) - 32'(pop) == i)) begin
        ref_q[i] <= {ax_id_i, ax_i};
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_ready;
  logic p_out_range;
  logic p_fifo_range;
  logic p_head_valid;
  logic p_head_order;
  logic e_done;

  assign p_ready      = (ax_ready_o == ((32'(ref_n_q) < Depth) && (32'(out_q) < NOut)));
  assign p_out_range  = (32'(out_q) <= NOut);
  assign p_fifo_range = (32'(ref_n_q) <= Depth) && (ref_n_q <= out_q);
  assign p_head_valid = (head_valid_o == (ref_n_q != '0));
  assign p_head_order = !head_valid_o || ({head_id_o, head_o} == ref_q[0]);
  assign e_done       = !burst_done_i || (gone_q != '0);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions; the first cycle is in reset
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
      if (AssumeDone) begin
        assume (e_done);
      end else begin
        f_done : assert (e_done);
      end
      f_ready : assert (p_ready);
      f_out_range : assert (p_out_range);
      f_fifo_range : assert (p_fifo_range);
      f_head_valid : assert (p_head_valid);
      f_head_order : assert (p_head_order);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ready)
  else
    $error(
        "od_axi_slave_ax_props: ready %0d, queued %0d, outstanding %0d", ax_ready_o, ref_n_q, out_q
    );
  a_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out_range)
  else $error("od_axi_slave_ax_props: %0d bursts outstanding, limit %0d", out_q, NOut);
  a_fifo_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fifo_range)
  else $error("od_axi_slave_ax_props: %0d requests queued", ref_n_q);
  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_head_valid)
  else $error("od_axi_slave_ax_props: head valid %0d with %0d queued", head_valid_o, ref_n_q);
  a_head_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_head_order)
  else $error("od_axi_slave_ax_props: head is not the oldest accepted request");
  a_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_done)
  else $error("od_axi_slave_ax_props: burst answered that has not left the queue");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
