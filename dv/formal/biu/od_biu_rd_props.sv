// od_biu_rd_props: properties of the BIU read side (od_biu_rd), written from doc/biu.rst (read
// channel, credits). Bound into every od_biu_rd by od_biu_rd_bind.sv: with FORMAL defined the
// expressions are immediate assertions and the environment rules are assumptions (SymbiYosys);
// otherwise both are concurrent assertions (Verilator, top-level bench), so the bench's AXI
// memory is checked against the same environment rules that the proof assumes.
// Model: reads accepted and not yet on AR (AR stage), reads handshaken on AR and not answered,
// per ID (fetch, load, debug), and loads granted and not answered.
// Properties: the credit count stays in range and equals AR-stage plus AXI-outstanding reads; no
// more than Cfg.axim_rd_outstanding reads are outstanding on AXI; at most two reads wait in the
// AR stage; a read is accepted only with a credit; one load at a time, a load response only for
// it; load, debug and fetch grants exclusive; AR held unchanged until taken, with a read ID;
// r_ready set.
// Environment: R only for an outstanding read of its ID, last on every load and debug beat (a
// fetch read may be a 4-beat line fill, which is outstanding until its last beat), assumed by the
// proof; the load request held unchanged until granted is checked in simulation only (the proof
// does not need it).
module od_biu_rd_props #(
    parameter od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     ArW  = 64,                          // bits of the AR payload
    parameter int unsigned     IdW  = 2,                           // AXI ID bits
    parameter int unsigned     LdW  = 35,                          // bits of the load request
    parameter int unsigned     CntW = 3                            // bits of the credit counter
) (
    // Clock and reset of the read side
    input logic            clk_i,
    input logic            rst_ni,
    // Fetch and load requests and responses
    input logic            line_req_ready_o,  // a fetch read is taken
    input logic            ld_req_valid_i,    // load request
    input logic [ LdW-1:0] ld_req_i,          // ... whole struct (for the hold rule)
    input logic            ld_gnt_o,          // the load is taken
    input logic            ld_rsp_valid_o,    // load response
    input logic            dbg_gnt_o,         // the debug read is taken
    // AXI4 read channels
    input logic            ar_valid_o,
    input logic            ar_ready_i,
    input logic [ ArW-1:0] ar_o,              // AR payload
    input logic [ IdW-1:0] ar_id_o,
    input logic            r_valid_i,
    input logic            r_ready_o,
    input logic [ IdW-1:0] r_id_i,
    input logic            r_last_i,
    // State of od_biu_rd
    input logic [CntW-1:0] rd_cnt_q,          // credits in use
    input logic            ld_busy_q,         // a load is in flight
    input logic            push               // a read is accepted
);

  localparam int unsigned RdMax = Cfg.axim_rd_outstanding;
  localparam int unsigned MW = 4;  // model counter width (0 to 15)
  localparam logic [IdW-1:0] IdFetch = IdW'(od_biu_pkg::BIU_ID_FETCH);
  localparam logic [IdW-1:0] IdLoad = IdW'(od_biu_pkg::BIU_ID_LOAD);
  localparam logic [IdW-1:0] IdDebug = IdW'(od_biu_pkg::BIU_ID_DEBUG);
  localparam int unsigned ArStageDepth = 2;

  typedef logic [MW-1:0] mcnt_t;

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  logic  ar_hs;  // AR handshake
  logic  ar_load;  // ... of a load
  logic  r_hs;  // R beat (r_ready is checked to be set)
  logic  r_load;  // ... of a load
  logic  ar_dbg;  // AR of a debug read
  logic  r_dbg;  // R beat of a debug read
  mcnt_t stage_q;  // accepted, not yet on AR
  mcnt_t out_fetch_q;  // fetch reads outstanding on AXI
  mcnt_t out_load_q;  // loads outstanding on AXI
  mcnt_t out_dbg_q;  // debug reads outstanding on AXI
  mcnt_t ld_q;  // loads granted and not answered
  mcnt_t out_all;

  assign ar_hs   = ar_valid_o & ar_ready_i;
  assign ar_load = (ar_id_o == IdLoad);
  assign r_hs    = r_valid_i & r_ready_o;
  assign r_load  = (r_id_i == IdLoad);
  assign ar_dbg  = (ar_id_o == IdDebug);
  assign r_dbg   = (r_id_i == IdDebug);
  assign out_all = out_fetch_q + out_load_q + out_dbg_q;

  logic ar_fetch_hs;  // AR handshake of a fetch read
  logic ar_load_hs;
  logic r_fetch_hs;  // R beat of a fetch read
  logic r_load_hs;
  logic ar_dbg_hs;  // AR handshake of a debug read
  logic r_dbg_hs;  // R beat of a debug read
  assign ar_fetch_hs = ar_hs & ~ar_load & ~ar_dbg;
  assign ar_load_hs  = ar_hs & ar_load;
  assign ar_dbg_hs   = ar_hs & ar_dbg;
  assign r_fetch_hs  = r_hs & ~r_load & ~r_dbg;
  assign r_load_hs   = r_hs & r_load;
  assign r_dbg_hs    = r_hs & r_dbg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q     <= '0;
      out_fetch_q <= '0;
      out_load_q  <= '0;
      out_dbg_q   <= '0;
      ld_q        <= '0;
    end else begin
      stage_q     <= stage_q + mcnt_t'(push) - mcnt_t'(ar_hs);
      out_fetch_q <= out_fetch_q + mcnt_t'(ar_fetch_hs) - mcnt_t'(r_fetch_hs && r_last_i);
      out_load_q  <= out_load_q + mcnt_t'(ar_load_hs) - mcnt_t'(r_load_hs);
      out_dbg_q   <= out_dbg_q + mcnt_t'(ar_dbg_hs) - mcnt_t'(r_dbg_hs);
      ld_q        <= ld_q + mcnt_t'(ld_gnt_o) - mcnt_t'(ld_rsp_valid_o);
    end
  end

  // Previous-cycle state for the hold rules
  logic           past_q;
  logic           ar_wait_q;  // AR presented and not taken
  logic           ld_wait_q;  // load request presented and not granted
  logic [ArW-1:0] ar_prev_q;
  logic [LdW-1:0] ld_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q    <= 1'b0;
      ar_wait_q <= 1'b0;
      ld_wait_q <= 1'b0;
    end else begin
      past_q    <= 1'b1;
      ar_wait_q <= ar_valid_o & ~ar_ready_i;
      ld_wait_q <= ld_req_valid_i & ~ld_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_prev_q <= ar_o;
    ld_prev_q <= ld_req_i;
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_credit_range;
  logic p_credit_count;
  logic p_axi_outstanding;
  logic p_ar_stage;
  logic p_accept_credit;
  logic p_ld_one;
  logic p_ld_rsp;
  logic p_ld_count;
  logic p_grant_excl;
  logic p_ar_hold;
  logic p_ar_id;
  logic p_r_ready;
  logic e_r_id;
  logic e_r_last;
  logic e_ld_hold;

  assign p_credit_range = (32'(rd_cnt_q) <= RdMax);
  assign p_credit_count = (32'(rd_cnt_q) == 32'(stage_q) + 32'(out_all));
  assign p_axi_outstanding = (32'(out_all) <= RdMax);
  assign p_ar_stage = (32'(stage_q) <= ArStageDepth);
  assign p_accept_credit = !push || (32'(rd_cnt_q) < RdMax);
  assign p_ld_one = !(ld_gnt_o && ld_busy_q);
  assign p_ld_rsp = !ld_rsp_valid_o || ld_busy_q;
  assign p_ld_count = (ld_q == mcnt_t'(ld_busy_q));
  assign p_grant_excl = !(ld_gnt_o && line_req_ready_o) && !(dbg_gnt_o && line_req_ready_o) &&
                        !(ld_gnt_o && dbg_gnt_o);
  assign p_ar_hold = !(past_q && ar_wait_q) || (ar_valid_o && (ar_o == ar_prev_q));
  assign p_ar_id = !ar_valid_o || (ar_id_o == IdFetch) || ar_load || ar_dbg;
  assign p_r_ready = r_ready_o;
  assign e_r_id            = !r_valid_i ||
                             (r_load ? (out_load_q != '0) :
                              r_dbg  ? (out_dbg_q != '0) :
                                       ((r_id_i == IdFetch) && (out_fetch_q != '0)));
  assign e_r_last = !r_valid_i || r_last_i || (!r_load && !r_dbg && (r_id_i == IdFetch));
  assign e_ld_hold = !(past_q && ld_wait_q) || (ld_req_valid_i && (ld_req_i == ld_prev_q));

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
      assume (e_r_id);
      assume (e_r_last);
      f_credit_range : assert (p_credit_range);
      f_credit_count : assert (p_credit_count);
      f_axi_outstanding : assert (p_axi_outstanding);
      f_ar_stage : assert (p_ar_stage);
      f_accept_credit : assert (p_accept_credit);
      f_ld_one : assert (p_ld_one);
      f_ld_rsp : assert (p_ld_rsp);
      f_ld_count : assert (p_ld_count);
      f_grant_excl : assert (p_grant_excl);
      f_ar_hold : assert (p_ar_hold);
      f_ar_id : assert (p_ar_id);
      f_r_ready : assert (p_r_ready);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_credit_range)
  else $error("od_biu_rd_props: credit count %0d above %0d", rd_cnt_q, RdMax);
  a_credit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_credit_count)
  else
    $error(
        "od_biu_rd_props: credits %0d, AR stage %0d + outstanding %0d", rd_cnt_q, stage_q, out_all
    );
  a_axi_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_axi_outstanding)
  else $error("od_biu_rd_props: %0d reads outstanding on AXI", out_all);
  a_ar_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ar_stage)
  else $error("od_biu_rd_props: %0d reads wait in the AR stage", stage_q);
  a_accept_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_accept_credit)
  else $error("od_biu_rd_props: read accepted without a credit");
  a_ld_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ld_one)
  else $error("od_biu_rd_props: second load granted");
  a_ld_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ld_rsp)
  else $error("od_biu_rd_props: load response without a load in flight");
  a_ld_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ld_count)
  else $error("od_biu_rd_props: %0d loads in flight", ld_q);
  a_grant_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_grant_excl)
  else $error("od_biu_rd_props: two of load, debug read and fetch granted together");
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ar_hold)
  else $error("od_biu_rd_props: AR withdrawn or changed before it was taken");
  a_ar_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ar_id)
  else $error("od_biu_rd_props: AR with an ID that is not a read ID");
  a_r_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_r_ready)
  else $error("od_biu_rd_props: r_ready low");
  a_env_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_r_id)
  else $error("od_biu_rd_props: R beat with ID %0d and no read of that ID outstanding", r_id_i);
  a_env_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_r_last)
  else $error("od_biu_rd_props: R beat of a load or debug read without last");
  a_env_ld_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_ld_hold)
  else $error("od_biu_rd_props: load request withdrawn or changed before it was granted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
