// od_trace_in: input stage of the instruction trace encoder (doc/trace.rst, Pipeline).
// Function: classifies each retire record from its instruction bits (conditional branch,
// indirect jump, MRET, loop-writing instruction), takes a branch's outcome from the record's
// taken bit (at a loop end next_pc cannot tell a not-taken branch from a taken one) and compares
// its PC with the two filter addresses, then registers the result with halted_i.
// The privilege and the committed loop registers come from od_core in the cycle the records are
// in W; LP_DELAY registers line them up with the records (od_core's retire register,
// od_retire_port and this stage), so they describe the state before the records of the cycle;
// priv_after_m_o is the privilege one cycle later (after the records' commit, for an MRET).
// Latency: one cycle from retire_i to rec_o.
// Handshakes: none; the valid bits are reset, the payloads load with their valid.
module od_trace_in
  import od_pkg::*;
  import od_trace_pkg::*;
(
    input  logic                               clk_i,           // core clock
    input  logic                               rst_ni,          // asynchronous reset, active low
    // Retire port and core state
    input  od_retire_bundle_t                  retire_i,        // od_retire_port records
    input  logic                               halted_i,        // od_retire_port halted_o
    input  logic              [           1:0] priv_i,          // od_core privilege (11 M)
    input  od_trace_lp_t      [NUM_HWLOOP-1:0] lp_i,            // committed loop registers
    // Filter addresses
    input  logic              [          31:1] start_i,         // TRSTART
    input  logic              [          31:1] stop_i,          // TRSTOP
    // To od_trace_ev
    output od_trace_rec_t     [  NUM_SLOT-1:0] rec_o,           // classified records
    output logic                               halted_o,        // halted, with the records
    output logic                               priv_m_o,        // machine mode, before
    output logic                               priv_after_m_o,  // machine mode, after
    output od_trace_lp_t      [NUM_HWLOOP-1:0] lp_o             // loop registers, before
);

  localparam logic [31:0] InsMret = 32'h3020_0073;

  // ---------------------------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------------------------
  // The function takes the whole retire record and reads the fields the encoder uses.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic od_trace_rec_t classify(od_retire_t r, logic [31:1] start, logic [31:1] stop);
    od_trace_rec_t        c;
    logic          [31:0] ins;
    logic                 rv_br;
    logic                 c_br;
    logic                 brf;
    logic                 rv_jalr;
    logic                 c_jr;
    logic                 lpset;
    logic                 csr_lp;
    ins = r.raw;
    rv_br = !r.rvc && (ins[6:0] == od_isa_pkg::OPC_BRANCH);
    c_br = r.rvc && (ins[1:0] == 2'b01) && (ins[15:14] == 2'b11);
    brf = !r.rvc && (ins[6:0] == od_isa_pkg::OPC_CUSTOM3) && (ins[14:12] == od_isa_pkg::C3_BRF);
    rv_jalr = !r.rvc && (ins[6:0] == od_isa_pkg::OPC_JALR);
    c_jr       = r.rvc && (ins[1:0] == 2'b10) && (ins[15:13] == 3'b100) && (ins[6:2] == 5'd0) &&
        (ins[11:7] != 5'd0);
    lpset      = !r.rvc && (ins[6:0] == od_isa_pkg::OPC_CUSTOM3) &&
        ((ins[14:12] == od_isa_pkg::C3_LPSETUP) || (ins[14:12] == od_isa_pkg::C3_LPSETUPI));
    csr_lp     = !r.rvc && (ins[6:0] == od_isa_pkg::OPC_SYSTEM) && (ins[13:12] != 2'b00) &&
        (ins[31:20] >= od_isa_pkg::CSR_LP0START) && (ins[31:20] <= od_isa_pkg::CSR_LP1COUNT);
    c = '0;
    c.valid = r.valid;
    c.pc = r.pc;
    c.next_pc = r.next_pc;
    c.trap = r.trap;
    c.cause = r.trap_cause;
    c.intr = r.intr_before;
    c.intr_ovf = r.intr_ovf;
    c.chain = r.tail_chain;
    c.id = r.intr_id;
    c.br = (rv_br || c_br || brf) && !r.trap;
    c.taken = r.taken;
    c.ind = (rv_jalr || c_jr) && !r.trap;
    c.mret = !r.rvc && (ins == InsMret) && !r.trap;
    c.lpw = (lpset || csr_lp) && !r.trap;
    c.in_range = (r.pc[31:1] >= start) && (r.pc[31:1] < stop);
    c.eq_start = (r.pc[31:1] == start);
    c.eq_stop = (r.pc[31:1] == stop);
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  od_trace_rec_t [NUM_SLOT-1:0] rec_d;

  always_comb begin : p_classify
    for (int s = 0; s < NUM_SLOT; s++) begin
      rec_d[s] = classify(retire_i[s], start_i, stop_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Record and halted registers
  // ---------------------------------------------------------------------------------------------
  logic          [NUM_SLOT-1:0] valid_q;
  od_trace_rec_t [NUM_SLOT-1:0] rec_q;
  logic                         halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_q
    if (!rst_ni) begin
      valid_q  <= '0;
      halted_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        valid_q[s] <= rec_d[s].valid;
      end
      halted_q <= halted_i;
    end
  end

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_rec_q
    always_ff @(posedge clk_i) begin : p_rec_q
      if (rec_d[s].valid) begin
        rec_q[s] <= rec_d[s];
      end
    end
  end

  always_comb begin : p_rec
    rec_o = rec_q;
    for (int s = 0; s < NUM_SLOT; s++) begin
      rec_o[s].valid = valid_q[s];
    end
  end

  assign halted_o = halted_q;

  // ---------------------------------------------------------------------------------------------
  // Privilege and loop registers, delayed to the records
  // ---------------------------------------------------------------------------------------------
  logic         [LP_DELAY-1:0]                 priv_m_q;
  od_trace_lp_t [LP_DELAY-1:0][NUM_HWLOOP-1:0] lp_q;

  // Control state (privilege) is reset; the loop registers are a datapath copy loaded every
  // cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_priv_q
    if (!rst_ni) begin
      priv_m_q <= {LP_DELAY{1'b1}};
    end else begin
      priv_m_q <= {priv_m_q[LP_DELAY-2:0], (priv_i == 2'b11)};
    end
  end

  always_ff @(posedge clk_i) begin : p_lp_q
    lp_q <= {lp_q[LP_DELAY-2:0], lp_i};
  end

  assign priv_m_o       = priv_m_q[LP_DELAY-1];
  assign priv_after_m_o = priv_m_q[LP_DELAY-2];
  assign lp_o           = lp_q[LP_DELAY-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_in_slot1_needs_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> valid_q[0])
  else $error("od_trace_in: record in slot 1 without one in slot 0");
  a_in_no_record_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> (valid_q == '0))
  else $error("od_trace_in: record while halted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
