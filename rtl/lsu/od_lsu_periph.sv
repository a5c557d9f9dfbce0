// od_lsu_periph: the load-store unit's side of the core-local register port (od_irq_ctrl):
// the one-entry store register and the issue of core-local loads.
// Function: a core-local store that leaves W with commit_i loads the store register, which
// presents the write in the next cycle (stores never enter the store buffer). A core-local load
// in E2 issues its read from the E2 address register in the first cycle in which no older
// core-local store is in W or in the store register, so it reads every older store's value;
// the issue cycle is its E2 hold cycle. A read in the first E2 cycle is gated with kill_e2_i, so
// a killed load never reaches the port, nor one the PMP denies (deny_i).
// Latency: store: presented the cycle after its commit. Load: issued in its first E2 cycle when
// no older core-local store is in flight (else after it), response in the next cycle.
// Handshakes: the port has no ready (one request per cycle, always accepted, response the next
// cycle); pl_wait_o and busy_o are functions of registers only.
module od_lsu_periph
  import od_pkg::*;
#(
    parameter type reg_req_t = od_irq_pkg::od_reg_req_t
) (
    // Clock and reset
    input  logic           clk_i,      // clock
    input  logic           rst_ni,     // asynchronous reset, active low
    // E2 load (E2 registers of od_lsu)
    input  logic           e2_pl_i,    // a core-local load in E2 (not predicated off, no fault)
    input  logic           deny_i,     // the PMP denies it: no read, one hold cycle, then fault
    input  logic           e2_done_i,  // its result is already captured
    input  logic           e2_chg_i,   // E2 takes another instruction or empties
    input  logic           kill_e2_i,  // discard E2
    input  word_t          e2_addr_i,  // its address
    output logic           pl_wait_o,  // the load waits for its response (E2 hold, registered)
    output logic           pl_rsp_o,   // its response is on the port this cycle
    // W store (W register of od_lsu)
    input  logic           w_pst_i,    // a core-local store in W (commits with commit_i)
    input  logic           commit_i,   // the slot-0 instruction in W commits
    input  word_t          w_addr_i,   // its word address
    input  logic     [3:0] w_be_i,     // its byte enables
    input  word_t          w_wdata_i,  // its data in the byte lanes
    output logic           busy_o,     // a committed store waits in the store register
    // Register port
    output reg_req_t       req_o       // request (read from E2 or write from the register)
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if ($bits(reg_req_t) != $bits(od_irq_pkg::od_reg_req_t)) begin : g_check_req
    $error("od_lsu_periph: reg_req_t must have the layout of od_irq_pkg::od_reg_req_t");
  end

  // -----------------------------------------------------------------------------------------------
  // Store register: loaded at commit, presented for exactly one cycle (one store leaves W per
  // cycle at most, and the port always accepts, so it is always free)
  // -----------------------------------------------------------------------------------------------
  logic        st_load;  // the W core-local store commits
  logic        st_valid_q;  // the store register presents its write this cycle
  word_t       st_addr_q;
  logic  [3:0] st_be_q;
  word_t       st_wdata_q;

  assign st_load = commit_i & w_pst_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= st_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_load) begin
      st_addr_q  <= w_addr_i;
      st_be_q    <= w_be_i;
      st_wdata_q <= w_wdata_i;
    end
  end

  assign busy_o = st_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Load issue: behind every older core-local store (W and the store register are registered
  // state), never for a killed load; the response comes in the next cycle
  // -----------------------------------------------------------------------------------------------
  logic ld_go;  // the load's issue cycle
  logic ld_sent_q;  // issued last cycle: the response is on the port
  logic ld_deny_q;  // denied by the PMP: the load leaves E2 with its fault, without a read

  // The hold stays a function of registers: a denied load holds one cycle, like a mapped one,
  // and its registered denial ends the hold (the request itself is gated with the check).
  assign ld_go = e2_pl_i & ~deny_i & ~e2_done_i & ~ld_sent_q & ~st_valid_q & ~w_pst_i & ~kill_e2_i;
  assign pl_wait_o = e2_pl_i & ~e2_done_i & ~ld_sent_q & ~ld_deny_q;
  assign pl_rsp_o = ld_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_sent_q <= 1'b0;
      ld_deny_q <= 1'b0;
    end else begin
      ld_sent_q <= ld_go & ~e2_chg_i;
      ld_deny_q <= e2_pl_i & deny_i & ~e2_chg_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Request: the store register first, else the E2 load
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    req_o = '0;
    if (st_valid_q) begin
      req_o.valid = 1'b1;
      req_o.we    = 1'b1;
      req_o.addr  = st_addr_q;
      req_o.be    = st_be_q;
      req_o.wdata = st_wdata_q;
    end else begin
      req_o.valid = ld_go;
      req_o.we    = 1'b0;
      req_o.addr  = e2_addr_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A read only from a core-local load in E2 that is not killed, a write only from the register.
  a_rd_src :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_o.valid && !req_o.we |-> e2_pl_i && !deny_i && !kill_e2_i && !st_valid_q
  )
  else $error("od_lsu_periph: core-local read without a core-local load in E2");

  a_wr_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o.valid && req_o.we |-> st_valid_q)
  else $error("od_lsu_periph: core-local write not from the store register");

  // A load never issues ahead of an older core-local store.
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_go |-> !w_pst_i && !st_valid_q)
  else $error("od_lsu_periph: core-local load issued ahead of an older core-local store");

  // The response belongs to the load still waiting in E2 (no flush after the issue cycle: E2 was
  // held, so W holds a bubble).
  a_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_sent_q |-> e2_pl_i && !e2_done_i)
  else $error("od_lsu_periph: core-local response without its load in E2");

  a_rsp_no_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_sent_q |-> !kill_e2_i)
  else $error("od_lsu_periph: core-local load discarded after its read");
`endif

endmodule
