// od_biu_wr: write side of the bus interface unit: posted single-beat writes of the store-buffer
// head, debug writes, the write credit counter with the addresses of the stores in flight, the
// overlap lookup of a waiting load, the imprecise write-error report and the debug write response.
// Function: a granted store becomes one AW (ID BIU_ID_STORE, size and byte address from its byte
// enables) and one W beat (the word in both halves, strobes in its half); AW and W each go through
// a two-entry FIFO, so one write per cycle is taken while every AXI handshake side comes from
// registers. A store is posted at its grant; its word address and byte enables stay in an
// in-order table until its B (one store ID: B in table order). An aged debug write (dbg_ask_i)
// goes before a store, uses ID BIU_ID_DEBUG and no table entry; its B is the debug response.
// Stores and debug writes share the Cfg.axim_wr_outstanding credits. A store B with SLVERR or
// DECERR raises wr_err_o for one cycle with its address (the capture is the interrupt
// controller's); a debug write's error goes to dbg_rsp_o only. b_ready is always set.
// Latency: a write granted in cycle t is on AW and W from t+1; a B in cycle t frees its credit
// (and table entry) from t+1 and gives wr_err_o or dbg_rsp_o in t+1.
// Handshakes: store and debug requests held until their grant (grants depend on registered state
// only); wr_idle_o and ld_overlap_o are functions of registers and of the load request's address.
module od_biu_wr
  import od_biu_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             axi_req_t = od_axi_pkg::mst_req_t,
    parameter type             axi_rsp_t = od_axi_pkg::mst_rsp_t,
    parameter type             ld_req_t  = od_biu_pkg::od_biu_ld_req_t,
    parameter type             st_req_t  = od_biu_pkg::od_biu_st_req_t,
    parameter type             dbg_req_t = od_dbg_pkg::od_dbg_biu_req_t,
    parameter type             dbg_rsp_t = od_dbg_pkg::od_dbg_biu_rsp_t
) (
    // Clock and reset
    input  logic            clk_i,          // clock
    input  logic            rst_ni,         // asynchronous reset, active low
    // Stores (store-buffer head for AXI space)
    input  st_req_t         st_req_i,       // word address, byte enables, data
    output logic            st_gnt_o,       // the store is taken this cycle
    output logic            wr_idle_o,      // no store granted and unanswered
    // Debug writes (address, size, byte enables and data of dbg_req_i; valid is dbg_ask_i)
    input  dbg_req_t        dbg_req_i,      // payload of the debug request
    input  logic            dbg_ask_i,      // a debug write asks (registered in od_biu)
    output logic            dbg_gnt_o,      // the debug write is taken this cycle
    output dbg_rsp_t        dbg_rsp_o,      // its B has returned (err: SLVERR or DECERR)
    // Overlap lookup of a waiting load
    input  ld_req_t         ld_req_i,       // address and size (valid not used)
    output logic            ld_overlap_o,   // a write in flight writes a loaded byte
    // Write errors
    output logic            wr_err_o,       // one cycle per write error response
    output logic     [31:0] wr_err_addr_o,  // its address (valid with wr_err_o)
    // AXI4 master write channels (AW, W and b_ready driven; other fields zero)
    output axi_req_t        axi_req_o,      // AW, W, b_ready
    input  axi_rsp_t        axi_rsp_i       // aw_ready, w_ready, B
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_biu_wr: illegal configuration");
  end
  if ((Cfg.axim_wr_outstanding < 1) || (Cfg.axim_wr_outstanding > 8)) begin : g_check_out
    $error("od_biu_wr: axim_wr_outstanding must be 1 to 8");
  end
  if (($bits(axi_req_o.w.data) != 64) || ($bits(axi_req_o.aw.addr) != 32)) begin : g_check_axi
    $error("od_biu_wr: the AXI port must have 64-bit data and 32-bit addresses");
  end
  if ((1 << $bits(axi_req_o.aw.id)) <= BIU_ID_DEBUG) begin : g_check_id
    $error("od_biu_wr: AXI ID too narrow for the write ID");
  end

  localparam int unsigned WrMax = Cfg.axim_wr_outstanding;
  localparam int unsigned CntW = $clog2(WrMax + 1);
  localparam int unsigned PtrW = (WrMax > 1) ? $clog2(WrMax) : 1;
  localparam int unsigned IdW = $bits(axi_req_o.aw.id);
  localparam logic [IdW-1:0] IdStore = IdW'(BIU_ID_STORE);
  localparam logic [IdW-1:0] IdDebug = IdW'(BIU_ID_DEBUG);
  localparam logic [CntW-1:0] CntMax = CntW'(WrMax);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(WrMax - 1);

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic        dbg;   // debug write (else store)
    logic [31:0] addr;  // byte address of the first written byte
    logic [2:0]  size;
  } aw_ent_t;

  typedef struct packed {
    logic [31:0] data;  // the word, driven in both halves of the beat
    logic [7:0]  strb;
  } w_ent_t;

  // Byte enables of a store are one byte, an aligned halfword or the word: the AXI size and
  // the offset of the first byte follow from them.
  function automatic logic [2:0] be_size(logic [3:0] be);
    case (be)
      4'b1111:          return 3'd2;
      4'b0011, 4'b1100: return 3'd1;
      default:          return 3'd0;
    endcase
  endfunction

  function automatic logic [1:0] be_offset(logic [3:0] be);
    case (be)
      4'b0010:          return 2'd1;
      4'b0100, 4'b1100: return 2'd2;
      4'b1000:          return 2'd3;
      default:          return 2'd0;
    endcase
  endfunction

  // Bytes of the word that a load of the given size reads
  function automatic logic [3:0] load_be(logic [1:0] off, logic [1:0] size);
    case (size)
      2'd0:    return 4'b0001 << off;
      2'd1:    return 4'b0011 << off;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic ptr_t ptr_inc(ptr_t p);
    return (p == PtrLast) ? '0 : p + 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Acceptance: a credit and room in both channel FIFOs (all registered); an aged debug write
  // goes before a store
  // -----------------------------------------------------------------------------------------------
  logic    [CntW-1:0] crd_q;  // writes of both kinds granted and not answered (credits in use)
  logic    [CntW-1:0] cnt_q;  // stores granted and not answered (table entries in use)
  logic               credit;
  logic               aw_room;
  logic               w_room;
  logic               accept;  // a write can be taken this cycle
  logic               push;  // a store is taken (table entry)
  logic               push_any;  // a store or a debug write is taken (credit, AW and W)
  aw_ent_t            aw_in;
  w_ent_t             w_in;

  assign credit    = (crd_q != CntMax);
  assign accept    = credit & aw_room & w_room;
  assign dbg_gnt_o = dbg_ask_i & accept;
  assign st_gnt_o  = st_req_i.valid & ~dbg_ask_i & accept;
  assign push      = st_gnt_o;
  assign push_any  = st_gnt_o | dbg_gnt_o;

  always_comb begin
    if (dbg_ask_i) begin
      aw_in.dbg  = 1'b1;
      aw_in.addr = dbg_req_i.addr;
      aw_in.size = {1'b0, dbg_req_i.size};
      w_in.data  = dbg_req_i.wdata;
      w_in.strb  = dbg_req_i.addr[2] ? {dbg_req_i.be, 4'b0000} : {4'b0000, dbg_req_i.be};
    end else begin
      aw_in.dbg  = 1'b0;
      aw_in.addr = {st_req_i.addr, be_offset(st_req_i.be)};
      aw_in.size = be_size(st_req_i.be);
      w_in.data  = st_req_i.data;
      w_in.strb  = st_req_i.addr[2] ? {st_req_i.be, 4'b0000} : {4'b0000, st_req_i.be};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // AW and W stages
  // -----------------------------------------------------------------------------------------------
  logic    aw_valid;
  aw_ent_t aw_out;
  logic    w_valid;
  w_ent_t  w_out;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy counts of the FIFOs are not needed: in_ready_o gives room
  od_fifo #(
      .Depth      (2),
      .T          (aw_ent_t),
      .FallThrough(1'b0)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_any),
      .in_ready_o (aw_room),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (aw_out),
      .count_o    ()
  );

  od_fifo #(
      .Depth      (2),
      .T          (w_ent_t),
      .FallThrough(1'b0)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_any),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (w_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = aw_out.dbg ? IdDebug : IdStore;
    axi_req_o.aw.addr  = aw_out.addr;
    axi_req_o.aw.len   = 8'd0;
    axi_req_o.aw.size  = aw_out.size;
    axi_req_o.aw.burst = od_axi_pkg::BURST_INCR;
    axi_req_o.aw.lock  = 1'b0;
    axi_req_o.aw.cache = BIU_CACHE_DATA;
    axi_req_o.aw.prot  = aw_out.dbg ? BIU_PROT_DEBUG : BIU_PROT_DATA;
    axi_req_o.aw.qos   = 4'd0;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = {w_out.data, w_out.data};
    axi_req_o.w.strb   = w_out.strb;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.b_ready  = 1'b1;
  end

  // -----------------------------------------------------------------------------------------------
  // Table of stores in flight, in issue order (store B order): overlap lookup, error address
  // -----------------------------------------------------------------------------------------------
  logic [WrMax-1:0][31:2] trk_addr_q;  // word addresses, written with an enable, not reset
  logic [WrMax-1:0][ 3:0] trk_be_q;
  logic [WrMax-1:0]       trk_valid_q;
  ptr_t                   head_q;  // oldest write (the next B)
  ptr_t                   tail_q;  // next free entry
  logic                   b_hs;  // a B response is taken
  logic                   b_dbg;  // ... for the debug write
  logic                   b_st;  // ... for the oldest store
  logic                   b_err;  // ... with SLVERR or DECERR
  logic [     31:0]       head_addr;  // byte address of the oldest write

  assign b_hs      = axi_rsp_i.b_valid;  // b_ready is constant 1
  assign b_dbg     = b_hs & (axi_rsp_i.b.id == IdDebug);
  assign b_st      = b_hs & ~b_dbg;
  assign b_err     = axi_rsp_i.b.resp[1];
  assign head_addr = {trk_addr_q[head_q], be_offset(trk_be_q[head_q])};
  assign wr_idle_o = (cnt_q == '0);

  always_comb begin
    logic [3:0] lbe;
    lbe          = load_be(ld_req_i.addr[1:0], ld_req_i.size);
    ld_overlap_o = 1'b0;
    for (int unsigned j = 0; j < WrMax; j++) begin
      if (trk_valid_q[j] && (trk_addr_q[j] == ld_req_i.addr[31:2]) && ((trk_be_q[j] & lbe) != '0))
      begin
        ld_overlap_o = 1'b1;
      end
    end
  end

  logic [CntW-1:0] cnt_d;
  logic [CntW-1:0] crd_d;

  always_comb begin
    cnt_d = cnt_q;
    if (push && !b_st) begin
      cnt_d = cnt_q + 1'b1;
    end else if (b_st && !push) begin
      cnt_d = cnt_q - 1'b1;
    end
  end

  always_comb begin
    crd_d = crd_q;
    if (push_any && !b_hs) begin
      crd_d = crd_q + 1'b1;
    end else if (b_hs && !push_any) begin
      crd_d = crd_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q       <= '0;
      cnt_q       <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      trk_valid_q <= '0;
    end else begin
      crd_q <= crd_d;
      cnt_q <= cnt_d;
      if (push) begin
        tail_q              <= ptr_inc(tail_q);
        trk_valid_q[tail_q] <= 1'b1;
      end
      if (b_st) begin
        head_q              <= ptr_inc(head_q);
        // a push in the same cycle writes another entry: with a credit free, tail differs
        trk_valid_q[head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      trk_addr_q[tail_q] <= st_req_i.addr;
      trk_be_q[tail_q]   <= st_req_i.be;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Write errors: one-cycle report of each error response with its address
  // -----------------------------------------------------------------------------------------------
  logic        err_q;
  logic [31:0] err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else begin
      err_q <= b_st & b_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_st) begin
      err_addr_q <= head_addr;
    end
  end

  assign wr_err_o      = err_q;
  assign wr_err_addr_o = err_addr_q;

  // -----------------------------------------------------------------------------------------------
  // Debug write response: one cycle after its B, with its error; never a bus-error report
  // -----------------------------------------------------------------------------------------------
  logic dbg_rsp_q;
  logic dbg_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_rsp_q <= 1'b0;
    end else begin
      dbg_rsp_q <= b_dbg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_dbg) begin
      dbg_err_q <= b_err;
    end
  end

  always_comb begin
    dbg_rsp_o       = '0;
    dbg_rsp_o.valid = dbg_rsp_q;
    dbg_rsp_o.err   = dbg_err_q;
  end

  // Fields of the response and request structs that the write side does not use
  logic unused_wr;
  assign unused_wr = ^{axi_rsp_i.b.resp[0], axi_rsp_i.ar_ready, axi_rsp_i.r_valid, axi_rsp_i.r,
                       ld_req_i.valid, dbg_req_i.valid, dbg_req_i.we};

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  if ((1 << CntW) - 1 > WrMax) begin : g_cnt_range
    a_wr_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= CntMax)
    else $error("od_biu_wr: more writes outstanding than credits");
  end

  // Credits, table pointers and valid bits agree.
  a_wr_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(
      trk_valid_q
  ) == 32'(cnt_q)) && ((cnt_q == '0) || trk_valid_q[head_q]) &&
      ((cnt_q == CntMax) || !trk_valid_q[tail_q]))
  else $error("od_biu_wr: write table out of step with the credit count");

  a_wr_no_accept_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_any |-> (crd_q != CntMax))
  else $error("od_biu_wr: write accepted without a credit");

  // The stores in flight are a part of all writes in flight; at most one more (the debug write).
  a_wr_credit_split :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (crd_q >= cnt_q) && (32'(crd_q) <= 32'(cnt_q) + 32'd1)
  )
  else $error("od_biu_wr: credit count and store count disagree");

  a_wr_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_gnt_o && dbg_gnt_o))
  else $error("od_biu_wr: store and debug write accepted in one cycle");

  // A debug write asks with byte enables that are exactly the bytes its address and size name.
  a_dbg_be :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_ask_i |-> (dbg_req_i.be == load_be(
      dbg_req_i.addr[1:0], dbg_req_i.size
  )) && (dbg_req_i.size != 2'd3) &&
      ((dbg_req_i.addr[1:0] & ((2'b01 << dbg_req_i.size) - 2'b01)) == 2'b00))
  else $error("od_biu_wr: debug write byte enables, size and address disagree");

  // AXI: presented AW and W stay, unchanged, until taken.
  a_aw_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("od_biu_wr: AW withdrawn or changed before it was taken");

  a_w_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("od_biu_wr: W withdrawn or changed before it was taken");

  // B: only for writes in flight, with the write ID.
  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_st |-> (cnt_q != '0))
  else $error("od_biu_wr: store B response without an outstanding store");

  a_b_dbg_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_dbg |-> (crd_q != cnt_q))
  else $error("od_biu_wr: debug B response without an outstanding debug write");

  a_b_id :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> (axi_rsp_i.b.id == IdStore) || (axi_rsp_i.b.id == IdDebug)
  )
  else $error("od_biu_wr: B response with an ID the BIU never issued");

  // Store requests: legal byte enables, held unchanged until granted.
  a_st_be :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    st_req_i.valid |-> (st_req_i.be inside {4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011,
                                            4'b1100, 4'b1111})
  )
  else $error("od_biu_wr: store byte enables are not a byte, halfword or word");

  a_st_req_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    st_req_i.valid && !st_gnt_o |=> st_req_i.valid && $stable(
      st_req_i
  ))
  else $error("od_biu_wr: store request withdrawn or changed before it was granted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
