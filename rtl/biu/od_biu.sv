// od_biu: bus interface unit, the AXI4 master (64-bit data, 32-bit address) of the core complex
// for instruction fetch, loads, stores and debug accesses outside the TCMs and the core-local
// region.
// Function: od_biu_rd serves fetch line reads, data loads (one at a time) and debug reads on AR
// with one ID each; od_biu_wr turns the store-buffer head into a posted AW + W write, keeps the
// stores in flight for the load overlap check, FENCE (wr_idle_o) and the imprecise write-error
// report (wr_err_o, to the interrupt controller), and sends debug writes with their own ID,
// answered at their B. This module keeps the debug port to one access in flight and ages a
// debug request by one cycle: in its first cycle the core's requests take the channel, from
// its second it goes before a fetch or a store, never before a load.
// Latency: request accepted in cycle t -> AR/AW/W from t+1; R/B in cycle t -> response, credit
// and error report in t+1. One read and one write accepted per cycle. A debug request is
// granted at the earliest in the cycle after it is first presented.
// Handshakes: AXI4. Every AXI valid and payload comes from a register (two-entry channel FIFOs);
// r_ready and b_ready are constant 1; line_req_ready_o, ld_gnt_o, st_gnt_o and dbg_gnt_o depend
// on registered state only. doc/biu.rst is the specification.
module od_biu
  import od_biu_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             axi_req_t  = od_axi_pkg::mst_req_t,
    parameter type             axi_rsp_t  = od_axi_pkg::mst_rsp_t,
    parameter type             line_req_t = od_pkg::od_line_req_t,
    parameter type             line_rsp_t = od_pkg::od_line_rsp_t,
    parameter type             ld_req_t   = od_biu_pkg::od_biu_ld_req_t,
    parameter type             ld_rsp_t   = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type             st_req_t   = od_biu_pkg::od_biu_st_req_t,
    parameter type             dbg_req_t  = od_dbg_pkg::od_dbg_biu_req_t,
    parameter type             dbg_rsp_t  = od_dbg_pkg::od_dbg_biu_rsp_t
) (
    // Clock and reset
    input  logic             clk_i,             // core and AXI clock
    input  logic             rst_ni,            // asynchronous reset, low
    // Fetch line-request interface (od_fetch)
    input  line_req_t        line_req_i,        // line address with valid
    output logic             line_req_ready_o,  // request taken
    output line_rsp_t        line_rsp_o,        // in request order
    // Data loads (od_lsu, E2)
    input  ld_req_t          ld_req_i,          // AXI load, held until gnt
    output logic             ld_gnt_o,          // load taken
    output ld_rsp_t          ld_rsp_o,          // load beat or error
    output logic             ld_overlap_o,      // an AXI write in flight overlaps it
    // Stores (od_store_buffer head for AXI space)
    input  st_req_t          st_req_i,          // store, held until gnt
    output logic             st_gnt_o,          // store taken (posted)
    output logic             wr_idle_o,         // no write in flight
    // Imprecise write errors
    output logic             wr_err_o,          // one pulse per error
    output logic      [31:0] wr_err_addr_o,     // its address
    // Debug memory accesses (od_dbg_access)
    input  dbg_req_t         dbg_req_i,         // read or write, held until gnt
    output logic             dbg_gnt_o,         // request taken
    output dbg_rsp_t         dbg_rsp_o,         // one per grant: read word or write done
    // AXI4 master
    output axi_req_t         axi_req_o,         // AW, W, AR, b/r ready
    input  axi_rsp_t         axi_rsp_i          // readies, B, R
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks (the sub-modules check the fields they use)
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_biu: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Debug port: one access in flight, aged one cycle before it competes with the core
  // -----------------------------------------------------------------------------------------------
  // dbg_busy_q: a debug access is granted and its response not yet delivered; a new debug
  // request waits for that response (od_dbg_access keeps one access at a time, across a debug
  // reset too: it holds its request to the grant and waits for the response).
  logic     dbg_busy_q;
  logic     dbg_age_q;  // the debug request was presented, not busy, in the previous cycle
  logic     dbg_present;  // a debug request that may be granted once aged
  logic     dbg_rd_ask;
  logic     dbg_wr_ask;
  logic     dbg_rd_gnt;
  logic     dbg_wr_gnt;
  dbg_rsp_t dbg_rd_rsp;
  dbg_rsp_t dbg_wr_rsp;

  assign dbg_present = dbg_req_i.valid & ~dbg_busy_q;
  assign dbg_rd_ask  = dbg_present & dbg_age_q & ~dbg_req_i.we;
  assign dbg_wr_ask  = dbg_present & dbg_age_q & dbg_req_i.we;
  assign dbg_gnt_o   = dbg_rd_gnt | dbg_wr_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_busy_q <= 1'b0;
      dbg_age_q  <= 1'b0;
    end else begin
      dbg_age_q <= dbg_present & ~dbg_gnt_o;
      if (dbg_gnt_o) begin
        dbg_busy_q <= 1'b1;
      end else if (dbg_rsp_o.valid) begin
        dbg_busy_q <= 1'b0;
      end
    end
  end

  // One access in flight: at most one of the two sides answers in a cycle
  always_comb begin
    dbg_rsp_o = dbg_wr_rsp;
    if (dbg_rd_rsp.valid) begin
      dbg_rsp_o = dbg_rd_rsp;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read and write sides
  // -----------------------------------------------------------------------------------------------
  axi_req_t rd_req;
  axi_req_t wr_req;

  od_biu_rd #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .line_req_t(line_req_t),
      .line_rsp_t(line_rsp_t),
      .ld_req_t  (ld_req_t),
      .ld_rsp_t  (ld_rsp_t),
      .dbg_req_t (dbg_req_t),
      .dbg_rsp_t (dbg_rsp_t)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_req_i      (line_req_i),
      .line_req_ready_o(line_req_ready_o),
      .line_rsp_o      (line_rsp_o),
      .ld_req_i        (ld_req_i),
      .ld_gnt_o        (ld_gnt_o),
      .ld_rsp_o        (ld_rsp_o),
      .dbg_req_i       (dbg_req_i),
      .dbg_ask_i       (dbg_rd_ask),
      .dbg_gnt_o       (dbg_rd_gnt),
      .dbg_rsp_o       (dbg_rd_rsp),
      .axi_req_o       (rd_req),
      .axi_rsp_i       (axi_rsp_i)
  );

  od_biu_wr #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .ld_req_t (ld_req_t),
      .st_req_t (st_req_t),
      .dbg_req_t(dbg_req_t),
      .dbg_rsp_t(dbg_rsp_t)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .st_req_i     (st_req_i),
      .st_gnt_o     (st_gnt_o),
      .wr_idle_o    (wr_idle_o),
      .dbg_req_i    (dbg_req_i),
      .dbg_ask_i    (dbg_wr_ask),
      .dbg_gnt_o    (dbg_wr_gnt),
      .dbg_rsp_o    (dbg_wr_rsp),
      .ld_req_i     (ld_req_i),
      .ld_overlap_o (ld_overlap_o),
      .wr_err_o     (wr_err_o),
      .wr_err_addr_o(wr_err_addr_o),
      .axi_req_o    (wr_req),
      .axi_rsp_i    (axi_rsp_i)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = wr_req.aw;
    axi_req_o.aw_valid = wr_req.aw_valid;
    axi_req_o.w        = wr_req.w;
    axi_req_o.w_valid  = wr_req.w_valid;
    axi_req_o.b_ready  = wr_req.b_ready;
    axi_req_o.ar       = rd_req.ar;
    axi_req_o.ar_valid = rd_req.ar_valid;
    axi_req_o.r_ready  = rd_req.r_ready;
  end

  // Each side drives only its own channels of its request struct
  logic unused_req;
  assign unused_req = ^{rd_req.aw, rd_req.aw_valid, rd_req.w, rd_req.w_valid, rd_req.b_ready,
                        wr_req.ar, wr_req.ar_valid, wr_req.r_ready};

  // -----------------------------------------------------------------------------------------------
  // Assertions: the AXI rule that a valid, once raised, stays until its handshake, on the port
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_ar_valid_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid
  )
  else $error("od_biu: ar_valid dropped before ar_ready");

  a_aw_valid_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid
  )
  else $error("od_biu: aw_valid dropped before aw_ready");

  a_w_valid_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid
  )
  else $error("od_biu: w_valid dropped before w_ready");

  a_ready_const :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.r_ready && axi_req_o.b_ready)
  else $error("od_biu: r_ready or b_ready low");

  // Debug port: one access in flight, one response per grant.
  a_dbg_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_gnt_o |-> !dbg_busy_q)
  else $error("od_biu: debug request granted while one is in flight");

  a_dbg_rsp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_rsp_o.valid |-> dbg_busy_q)
  else $error("od_biu: debug response without a debug access in flight");

  a_dbg_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dbg_rd_rsp.valid && dbg_wr_rsp.valid))
  else $error("od_biu: debug read and write answered in one cycle");

  a_dbg_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dbg_rd_gnt && dbg_wr_gnt))
  else $error("od_biu: debug read and write granted in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
