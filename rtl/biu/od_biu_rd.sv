// od_biu_rd: read side of the bus interface unit: AR channel for fetch line reads, data loads and
// debug reads, read credit counter, registered R channel split by ID into the three responses.
// Function: fetch lines are single-beat 64-bit INCR reads or, for the instruction cache, 4-beat
// WRAP line fills from the critical fetch line (ID BIU_ID_FETCH, in order), loads and debug
// reads single-beat reads of their access size at their byte address (ID BIU_ID_LOAD, one at a
// time; ID BIU_ID_DEBUG, one at a time, kept by od_biu). Priority: load, then a debug read that
// od_biu has aged by one cycle (dbg_ask_i), then fetch. The AR stage is a two-entry FIFO, so one
// read per cycle is accepted while both of its handshake sides come from registers. At most
// Cfg.axim_rd_outstanding reads of all kinds are accepted and not yet answered (credit
// counter; a line fill holds one credit until its last beat). r_ready is always set: every
// consumer has room for the responses it asked for.
// Latency: a request accepted in cycle t is on AR from t+1; an R beat in cycle t is on
// line_rsp_o / ld_rsp_o / dbg_rsp_o in t+1.
// Handshakes: line_req valid/ready (ready depends on registered state only; the request is
// sampled only when accepted); load and debug requests held until their grant; responses valid
// only.
module od_biu_rd
  import od_biu_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             axi_req_t  = od_axi_pkg::mst_req_t,
    parameter type             axi_rsp_t  = od_axi_pkg::mst_rsp_t,
    parameter type             line_req_t = od_pkg::od_line_req_t,
    parameter type             line_rsp_t = od_pkg::od_line_rsp_t,
    parameter type             ld_req_t   = od_biu_pkg::od_biu_ld_req_t,
    parameter type             ld_rsp_t   = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type             dbg_req_t  = od_dbg_pkg::od_dbg_biu_req_t,
    parameter type             dbg_rsp_t  = od_dbg_pkg::od_dbg_biu_rsp_t
) (
    // Clock and reset
    input  logic      clk_i,             // clock
    input  logic      rst_ni,            // asynchronous reset, active low
    // Fetch line requests
    input  line_req_t line_req_i,        // line address with valid
    output logic      line_req_ready_o,  // the request is taken this cycle
    output line_rsp_t line_rsp_o,        // line data or error, in request order
    // Data loads
    input  ld_req_t   ld_req_i,          // load from the LSU's E2 registers
    output logic      ld_gnt_o,          // the load is taken this cycle
    output ld_rsp_t   ld_rsp_o,          // load beat or error
    // Debug reads (address and size of dbg_req_i; valid is dbg_ask_i)
    input  dbg_req_t  dbg_req_i,         // payload of the debug request
    input  logic      dbg_ask_i,         // a debug read asks (registered in od_biu)
    output logic      dbg_gnt_o,         // the debug read is taken this cycle
    output dbg_rsp_t  dbg_rsp_o,         // the word holding the read, or error
    // AXI4 master read channels (AR and r_ready driven; other fields zero)
    output axi_req_t  axi_req_o,         // AR, r_ready
    input  axi_rsp_t  axi_rsp_i          // ar_ready, R
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_biu_rd: illegal configuration");
  end
  if ((Cfg.axim_rd_outstanding < 1) || (Cfg.axim_rd_outstanding > 8)) begin : g_check_out
    $error("od_biu_rd: axim_rd_outstanding must be 1 to 8");
  end
  if (($bits(axi_rsp_i.r.data) != 64) || ($bits(axi_req_o.ar.addr) != 32)) begin : g_check_axi
    $error("od_biu_rd: the AXI port must have 64-bit data and 32-bit addresses");
  end
  if ((1 << $bits(axi_req_o.ar.id)) <= BIU_ID_DEBUG) begin : g_check_id
    $error("od_biu_rd: AXI ID too narrow for the read IDs");
  end

  localparam int unsigned RdMax = Cfg.axim_rd_outstanding;
  localparam int unsigned CntW = $clog2(RdMax + 1);
  localparam int unsigned IdW = $bits(axi_req_o.ar.id);
  localparam logic [IdW-1:0] IdFetch = IdW'(BIU_ID_FETCH);
  localparam logic [IdW-1:0] IdLoad = IdW'(BIU_ID_LOAD);
  localparam logic [IdW-1:0] IdDebug = IdW'(BIU_ID_DEBUG);
  localparam logic [CntW-1:0] CntMax = CntW'(RdMax);

  // Kind of a read: selects its ID, its attributes and the consumer of its R beat
  typedef enum logic [1:0] {
    RD_FETCH = 2'd0,
    RD_LOAD  = 2'd1,
    RD_DEBUG = 2'd2
  } rd_kind_e;

  // AR FIFO entry: what differs between the kinds of read
  typedef struct packed {
    rd_kind_e    kind;
    logic [31:0] addr;
    logic [2:0]  size;
    logic        burst;  // fetch line fill: 4 beats, WRAP
  } ar_ent_t;

  // -----------------------------------------------------------------------------------------------
  // Request selection: load, then an aged debug read, then fetch; every term is registered
  // -----------------------------------------------------------------------------------------------
  logic    [CntW-1:0] rd_cnt_q;  // reads accepted and not answered (credits in use)
  logic               ld_busy_q;  // a load is accepted and its response not yet delivered
  logic               credit;  // a read may be accepted
  logic               ld_take;  // the load asks for the AR stage
  logic               dbg_take;  // the debug read asks and no load does
  logic               ar_room;  // the AR FIFO can take an entry (registered)
  logic               ar_in_valid;
  ar_ent_t            ar_in;
  logic               push;  // a read is accepted

  assign credit           = (rd_cnt_q != CntMax);
  assign ld_take          = ld_req_i.valid & ~ld_busy_q;
  assign dbg_take         = dbg_ask_i & ~ld_take;
  assign ld_gnt_o         = ld_take & credit & ar_room;
  assign dbg_gnt_o        = dbg_take & credit & ar_room;
  assign line_req_ready_o = ~ld_take & ~dbg_take & credit & ar_room;
  assign ar_in_valid      = (ld_take | dbg_take | line_req_i.valid) & credit;
  assign push             = ar_in_valid & ar_room;

  always_comb begin
    if (ld_take) begin
      ar_in.kind  = RD_LOAD;
      ar_in.addr  = ld_req_i.addr;
      ar_in.size  = {1'b0, ld_req_i.size};
      ar_in.burst = 1'b0;
    end else if (dbg_take) begin
      ar_in.kind  = RD_DEBUG;
      ar_in.addr  = dbg_req_i.addr;
      ar_in.size  = {1'b0, dbg_req_i.size};
      ar_in.burst = 1'b0;
    end else begin
      ar_in.kind  = RD_FETCH;
      ar_in.addr  = {line_req_i.addr, 3'b000};
      ar_in.size  = BIU_SIZE_LINE;
      ar_in.burst = line_req_i.burst;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // AR stage: two entries, so a full-rate stream needs no combinational ready path
  // -----------------------------------------------------------------------------------------------
  logic    ar_valid;
  ar_ent_t ar_out;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy count of the FIFO is not needed: in_ready_o gives room
  od_fifo #(
      .Depth      (2),
      .T          (ar_ent_t),
      .FallThrough(1'b0)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_room),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (ar_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.addr  = ar_out.addr;
    axi_req_o.ar.len   = ar_out.burst ? 8'd3 : 8'd0;
    axi_req_o.ar.size  = ar_out.size;
    axi_req_o.ar.burst = ar_out.burst ? od_axi_pkg::BURST_WRAP : od_axi_pkg::BURST_INCR;
    axi_req_o.ar.lock  = 1'b0;
    axi_req_o.ar.qos   = 4'd0;
    axi_req_o.r_ready  = 1'b1;
    case (ar_out.kind)
      RD_LOAD: begin
        axi_req_o.ar.id    = IdLoad;
        axi_req_o.ar.cache = BIU_CACHE_DATA;
        axi_req_o.ar.prot  = BIU_PROT_DATA;
      end
      RD_DEBUG: begin
        axi_req_o.ar.id    = IdDebug;
        axi_req_o.ar.cache = BIU_CACHE_DATA;
        axi_req_o.ar.prot  = BIU_PROT_DEBUG;
      end
      default: begin
        axi_req_o.ar.id    = IdFetch;
        axi_req_o.ar.cache = ar_out.burst ? BIU_CACHE_FILL : BIU_CACHE_FETCH;
        axi_req_o.ar.prot  = BIU_PROT_FETCH;
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // R stage: registered, split by ID
  // -----------------------------------------------------------------------------------------------
  logic        r_hs;  // an R beat is taken
  logic        r_valid_q;
  logic        r_load_q;  // the beat answers the load
  logic        r_dbg_q;  // the beat answers the debug read
  logic [63:0] r_data_q;
  logic        r_err_q;
  logic        dbg_hi_q;  // address bit 2 of the debug read in flight: its word in the beat

  assign r_hs = axi_rsp_i.r_valid;  // r_ready is constant 1

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_hs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_hs) begin
      r_load_q <= (axi_rsp_i.r.id == IdLoad);
      r_dbg_q  <= (axi_rsp_i.r.id == IdDebug);
      r_data_q <= axi_rsp_i.r.data;
      r_err_q  <= axi_rsp_i.r.resp[1];  // SLVERR or DECERR
    end
  end

  // One debug read at a time (od_biu), so the word select of the one in flight is a register
  always_ff @(posedge clk_i) begin
    if (dbg_gnt_o) begin
      dbg_hi_q <= dbg_req_i.addr[2];
    end
  end

  always_comb begin
    line_rsp_o       = '0;
    line_rsp_o.valid = r_valid_q & ~r_load_q & ~r_dbg_q;
    line_rsp_o.data  = r_data_q;
    line_rsp_o.err   = r_err_q;
    ld_rsp_o         = '0;
    ld_rsp_o.valid   = r_valid_q & r_load_q;
    ld_rsp_o.data    = r_data_q;
    ld_rsp_o.err     = r_err_q;
    dbg_rsp_o        = '0;
    dbg_rsp_o.valid  = r_valid_q & r_dbg_q;
    dbg_rsp_o.err    = r_err_q;
    dbg_rsp_o.rdata  = dbg_hi_q ? r_data_q[63:32] : r_data_q[31:0];
  end

  // -----------------------------------------------------------------------------------------------
  // Credit counter and the one load in flight
  // -----------------------------------------------------------------------------------------------
  logic [CntW-1:0] rd_cnt_d;
  logic            r_done;  // the last beat of a read is taken: its credit returns

  assign r_done = r_hs && axi_rsp_i.r.last;

  always_comb begin
    rd_cnt_d = rd_cnt_q;
    if (push && !r_done) begin
      rd_cnt_d = rd_cnt_q + 1'b1;
    end else if (r_done && !push) begin
      rd_cnt_d = rd_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cnt_q  <= '0;
      ld_busy_q <= 1'b0;
    end else begin
      rd_cnt_q <= rd_cnt_d;
      if (ld_gnt_o) begin
        ld_busy_q <= 1'b1;
      end else if (ld_rsp_o.valid) begin
        ld_busy_q <= 1'b0;
      end
    end
  end

  // Fields of the response and request structs that the read side does not use
  logic unused_rd;
  assign unused_rd = ^{axi_rsp_i.r.resp[0], axi_rsp_i.aw_ready,
                       axi_rsp_i.w_ready, axi_rsp_i.b_valid, axi_rsp_i.b, dbg_req_i.valid,
                       dbg_req_i.we, dbg_req_i.be, dbg_req_i.wdata};

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  if ((1 << CntW) - 1 > RdMax) begin : g_cnt_range
    a_rd_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cnt_q <= CntMax)
    else $error("od_biu_rd: more reads outstanding than credits");
  end

  a_rd_no_accept_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (rd_cnt_q != CntMax))
  else $error("od_biu_rd: read accepted without a credit");

  // AXI: a presented AR stays, unchanged, until taken; valid never waits for ready.
  a_ar_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("od_biu_rd: AR withdrawn or changed before it was taken");

  // Responses: only for reads outstanding, single beat, of the two read IDs.
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> (rd_cnt_q != '0))
  else $error("od_biu_rd: R beat without an outstanding read");

  a_r_id :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> (axi_rsp_i.r.id == IdFetch) || (axi_rsp_i.r.id == IdLoad) ||
        (axi_rsp_i.r.id == IdDebug)
  )
  else $error("od_biu_rd: R beat with an ID the BIU never issued");

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_rsp_i.r_valid && (axi_rsp_i.r.id != IdFetch)) |-> axi_rsp_i.r.last)
  else $error("od_biu_rd: R beat of a single-beat read without last");

  // A line fill is the only read that is not a single beat
  a_fill_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push && !ld_take && !dbg_take && line_req_i.burst) |-> (ar_in.size == BIU_SIZE_LINE))
  else $error("od_biu_rd: line fill of another size than 64 bits");

  // One load at a time: a load response only for the load in flight, no second grant.
  a_ld_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_gnt_o |-> !ld_busy_q)
  else $error("od_biu_rd: second load granted while one is in flight");

  a_ld_rsp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_rsp_o.valid |-> ld_busy_q)
  else $error("od_biu_rd: load response without a load in flight");

  // The load request is held, unchanged, until granted.
  a_ld_req_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ld_req_i.valid && !ld_gnt_o |=> ld_req_i.valid && $stable(
      ld_req_i
  ))
  else $error("od_biu_rd: load request withdrawn or changed before it was granted");

  // The three grants are exclusive.
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ld_gnt_o, dbg_gnt_o, line_req_ready_o && line_req_i.valid}
  ))
  else $error("od_biu_rd: two reads accepted in one cycle");

  // The debug read asks only with an address aligned to its size.
  a_dbg_align :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dbg_ask_i |-> ((dbg_req_i.size == 2'd0) || ((dbg_req_i.size == 2'd1) && !dbg_req_i.addr[0]) ||
                   ((dbg_req_i.size == 2'd2) && (dbg_req_i.addr[1:0] == 2'b00)))
  )
  else $error("od_biu_rd: debug read misaligned or of an illegal size");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
