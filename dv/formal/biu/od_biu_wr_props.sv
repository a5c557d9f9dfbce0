// od_biu_wr_props: properties of the BIU write side (od_biu_wr), from doc/biu.rst (write channel,
// credits, write errors, load overlap). Bound into every od_biu_wr by od_biu_wr_bind.sv: with
// FORMAL the expressions are immediate assertions and the environment rules assumptions
// (SymbiYosys); otherwise all are concurrent assertions (Verilator, top-level bench).
// Model: stores and debug writes granted and not answered (debug writes carry the debug ID and
// no write-table entry, doc/biu.rst); AW and W handshakes not yet answered by B; one tracked
// store (track_i marks a granted store while none is tracked): byte address, byte enables and
// the older stores still waiting for B.
// Properties: credits in range and equal to the granted, unanswered stores; write table, its
// pointers and valid bits consistent with them; at most Cfg.axim_wr_outstanding writes
// outstanding on AW and on W; channel stages equal to the FIFO counts, at most two; accept only
// with a credit; AW and W held until taken; wr_idle_o exactly with nothing in flight; the
// tracked store sits in its table entry, a load reading one of its bytes sees ld_overlap_o, its
// B reports its byte address, with wr_err_o exactly for an error response.
// Environment: B only after both the AW and the W of a write, with the store ID for a store and
// the debug ID for a debug write; legal byte
// enables (assumed by the proof); store requests held until granted (simulation only).
module od_biu_wr_props #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned AwW = 64,  // bits of the AW payload
    parameter int unsigned WW = 73,  // bits of the W payload
    parameter int unsigned IdW = 2,  // AXI ID bits
    parameter int unsigned StW = 67,  // bits of the store request
    parameter int unsigned CntW = 3,  // bits of the credit counter
    parameter int unsigned PtrW = 2  // bits of the write table pointers
) (
    // Clock and reset of the write side
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // Stores
    input logic                                     st_req_valid_i,
    input logic [                       31:2]       st_req_addr_i,
    input logic [                        3:0]       st_req_be_i,
    input logic [                    StW-1:0]       st_req_i,        // whole struct (hold rule)
    input logic                                     st_gnt_o,
    input logic                                     dbg_ask_i,       // a debug write asks
    input logic                                     dbg_gnt_o,       // a debug write is taken
    input logic                                     wr_idle_o,
    // Overlap lookup of a waiting load
    input logic [                       31:0]       ld_addr_i,
    input logic [                        1:0]       ld_size_i,
    input logic                                     ld_overlap_o,
    // Write errors
    input logic                                     wr_err_o,
    input logic [                       31:0]       wr_err_addr_o,
    // AXI4 write channels
    input logic                                     aw_valid_o,
    input logic                                     aw_ready_i,
    input logic [                    AwW-1:0]       aw_o,
    input logic [                    IdW-1:0]       aw_id_o,
    input logic                                     w_valid_o,
    input logic                                     w_ready_i,
    input logic [                     WW-1:0]       w_o,
    input logic                                     b_valid_i,
    input logic                                     b_ready_o,
    input logic [                    IdW-1:0]       b_id_i,
    input logic                                     b_err_i,         // SLVERR or DECERR (resp[1])
    // State of od_biu_wr
    input logic [                   CntW-1:0]       cnt_q,           // table entries in use
    input logic [                   CntW-1:0]       crd_q,           // credits in use (both kinds)
    input logic [Cfg.axim_wr_outstanding-1:0]       trk_valid_q,     // write table entries in use
    input logic [                   PtrW-1:0]       head_q,          // oldest entry
    input logic [                   PtrW-1:0]       tail_q,          // next free entry
    input logic [Cfg.axim_wr_outstanding-1:0][31:2] trk_addr_q,      // write table word addresses
    input logic [Cfg.axim_wr_outstanding-1:0][ 3:0] trk_be_q,        // write table byte enables
    input logic [                        1:0]       aw_fifo_cnt_i,   // entries of the AW stage
    input logic [                        1:0]       w_fifo_cnt_i,    // entries of the W stage
    // Verification control
    input logic                                     track_i          // track the store granted now
);

  localparam int unsigned WrMax = Cfg.axim_wr_outstanding;
  localparam int unsigned MW = 4;  // model counter width (0 to 15)
  localparam logic [IdW-1:0] IdStore = IdW'(od_biu_pkg::BIU_ID_STORE);
  localparam logic [IdW-1:0] IdDebug = IdW'(od_biu_pkg::BIU_ID_DEBUG);
  localparam int unsigned StageDepth = 2;

  typedef logic [MW-1:0] mcnt_t;

  // Offset of the first written byte (doc/biu.rst, write channel)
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

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  logic  aw_hs;
  logic  w_hs;
  logic  b_hs;
  logic  b_err;
  mcnt_t fly_q;  // stores granted, no B yet
  mcnt_t dfly_q;  // debug writes granted, no B yet
  mcnt_t fly_all;  // writes of both kinds granted, no B yet
  mcnt_t daw_out_q;  // debug AW handshaken, no B yet
  logic  b_dbg;  // B of the debug write
  logic  b_st;  // B of a store
  mcnt_t aw_out_q;  // AW handshaken, no B yet
  mcnt_t w_out_q;  // W handshaken, no B yet
  mcnt_t aw_stage;  // granted, AW not yet handshaken
  mcnt_t w_stage;

  assign aw_hs    = aw_valid_o & aw_ready_i;
  assign w_hs     = w_valid_o & w_ready_i;
  assign b_hs     = b_valid_i & b_ready_o;
  assign b_err    = b_err_i;
  assign b_dbg    = b_hs & (b_id_i == IdDebug);
  assign b_st     = b_hs & ~b_dbg;
  assign fly_all  = fly_q + dfly_q;
  assign aw_stage = fly_all - aw_out_q;
  assign w_stage  = fly_all - w_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_q     <= '0;
      dfly_q    <= '0;
      daw_out_q <= '0;
      aw_out_q  <= '0;
      w_out_q   <= '0;
    end else begin
      fly_q     <= fly_q + mcnt_t'(st_gnt_o) - mcnt_t'(b_st);
      dfly_q    <= dfly_q + mcnt_t'(dbg_gnt_o) - mcnt_t'(b_dbg);
      daw_out_q <= daw_out_q + mcnt_t'(aw_hs && (aw_id_o == IdDebug)) - mcnt_t'(b_dbg);
      aw_out_q <= aw_out_q + mcnt_t'(aw_hs) - mcnt_t'(b_hs);
      w_out_q  <= w_out_q + mcnt_t'(w_hs) - mcnt_t'(b_hs);
    end
  end

  // Tracked store
  logic         start_track;
  logic         track_b;  // the B of the tracked store is taken
  logic         tracking_q;
  mcnt_t        ahead_q;  // older stores without B
  logic  [31:2] trk_word_q;
  logic  [ 3:0] trk_bytes_q;
  logic         err_chk_q;  // the tracked store's B was taken in the previous cycle
  logic         err_exp_q;  // ... with an error
  logic  [31:0] err_addr_exp_q;

  // The proof chooses the tracked store freely; the bench passes track_i.
  logic         track;
`ifdef FORMAL
  (* anyseq *) logic track_any;
  assign track = track_any;
  logic unused_track;
  assign unused_track = track_i;
`else
  assign track = track_i;
`endif

  assign start_track = track & st_gnt_o & ~tracking_q;
  assign track_b     = tracking_q & b_st & (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      err_chk_q  <= 1'b0;
    end else begin
      err_chk_q <= track_b;
      if (start_track) begin
        tracking_q <= 1'b1;
        ahead_q    <= fly_q - mcnt_t'(b_st);
      end else if (track_b) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && b_st) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_track) begin
      trk_word_q  <= st_req_addr_i;
      trk_bytes_q <= st_req_be_i;
    end
    if (track_b) begin
      err_exp_q      <= b_err;
      err_addr_exp_q <= {trk_word_q, be_offset(trk_bytes_q)};
    end
  end

  // Previous-cycle state for the hold rules
  logic           past_q;
  logic           aw_wait_q;
  logic           w_wait_q;
  logic           st_wait_q;
  logic [AwW-1:0] aw_prev_q;
  logic [ WW-1:0] w_prev_q;
  logic [StW-1:0] st_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q    <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      st_wait_q <= 1'b0;
    end else begin
      past_q    <= 1'b1;
      aw_wait_q <= aw_valid_o & ~aw_ready_i;
      w_wait_q  <= w_valid_o & ~w_ready_i;
      st_wait_q <= st_req_valid_i & ~st_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_prev_q <= aw_o;
    w_prev_q  <= w_o;
    st_prev_q <= st_req_i;
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_credit_range;
  logic p_credit_count;
  logic p_table;
  logic p_axi_outstanding;
  logic p_stage;
  logic p_out_le_fly;
  logic p_dbg_out;
  logic p_accept_credit;
  logic p_aw_hold;
  logic p_w_hold;
  logic p_idle;
  logic p_overlap;
  logic p_err_report;
  logic p_ahead;
  logic p_track_entry;
  logic p_ptrs;
  logic p_valid_range;
  logic e_b_after_aw_w;
  logic e_b_id;
  logic e_st_be;
  logic e_st_hold;

  assign p_credit_range = (32'(cnt_q) <= WrMax);
  assign p_credit_count = (32'(cnt_q) == 32'(fly_q)) && (32'(crd_q) == 32'(fly_all)) &&
                          (32'(crd_q) <= WrMax);
  assign p_table = ($countones(
      trk_valid_q
  ) == 32'(cnt_q)) && ((cnt_q == '0) || trk_valid_q[head_q]) &&
      ((32'(cnt_q) == WrMax) || !trk_valid_q[tail_q]);
  assign p_axi_outstanding = (32'(aw_out_q) <= WrMax) && (32'(w_out_q) <= WrMax);
  assign p_stage           = (aw_out_q <= fly_all) && (w_out_q <= fly_all) &&
                             (32'(aw_stage) <= StageDepth) && (32'(w_stage) <= StageDepth);
  assign p_out_le_fly      = (aw_out_q <= fly_all) && (w_out_q <= fly_all) &&
                             (aw_stage == mcnt_t'(aw_fifo_cnt_i)) &&
                             (w_stage == mcnt_t'(w_fifo_cnt_i)) &&
                             (32'(aw_fifo_cnt_i) <= StageDepth) &&
                             (32'(w_fifo_cnt_i) <= StageDepth);
  // Debug AW handshakes not answered: at most the debug writes in flight, and the other AW
  // handshakes at most the stores in flight (an inductive strengthening of p_out_le_fly)
  assign p_dbg_out = (daw_out_q <= dfly_q) && (daw_out_q <= aw_out_q) &&
                     ((aw_out_q - daw_out_q) <= fly_q);
  assign p_accept_credit = !(st_gnt_o || dbg_gnt_o) || (32'(crd_q) < WrMax);
  assign p_aw_hold = !(past_q && aw_wait_q) || (aw_valid_o && (aw_o == aw_prev_q));
  assign p_w_hold = !(past_q && w_wait_q) || (w_valid_o && (w_o == w_prev_q));
  assign p_idle = (wr_idle_o == (fly_q == '0));
  assign p_overlap = !(tracking_q && (ld_addr_i[31:2] == trk_word_q) && ((load_be(
      ld_addr_i[1:0], ld_size_i
  ) & trk_bytes_q) != '0)) || ld_overlap_o;
  assign p_err_report      = !err_chk_q ||
                             ((wr_err_o == err_exp_q) && (wr_err_addr_o == err_addr_exp_q));
  assign p_ahead = !tracking_q || (ahead_q < fly_q);
  // The tracked store sits in the table ahead_q entries after the head (an inductive
  // strengthening of p_overlap and p_err_report)
  int unsigned            trk_sum;
  logic        [PtrW-1:0] trk_idx;
  assign trk_sum = 32'(head_q) + 32'(ahead_q);
  assign trk_idx = (trk_sum >= WrMax) ? PtrW'(trk_sum - WrMax) : PtrW'(trk_sum);
  // Pointers and valid bits: tail is head plus the count (modulo the table size), and exactly
  // the entries from the head up to the tail are valid (inductive strengthening of p_table)
  int unsigned             tail_sum;
  logic        [WrMax-1:0] valid_exp;
  assign tail_sum = 32'(head_q) + 32'(cnt_q);
  assign p_ptrs   = (32'(head_q) < WrMax) && (32'(tail_q) < WrMax) &&
                    ((tail_sum >= WrMax) ? (32'(tail_q) == tail_sum - WrMax)
                                         : (32'(tail_q) == tail_sum));
  always_comb begin
    for (int unsigned j = 0; j < WrMax; j++) begin
      // distance of entry j from the head, modulo the table size
      valid_exp[j] = (j >= 32'(head_q)) ? (j - 32'(head_q) < 32'(cnt_q))
                                        : (j + WrMax - 32'(head_q) < 32'(cnt_q));
    end
  end
  assign p_valid_range = (trk_valid_q == valid_exp);
  assign p_track_entry = !tracking_q ||
                         (trk_valid_q[trk_idx] && (trk_addr_q[trk_idx] == trk_word_q) &&
                          (trk_be_q[trk_idx] == trk_bytes_q));
  assign e_b_after_aw_w = !b_valid_i || ((w_out_q != '0) &&
                          ((b_id_i == IdDebug) ? (daw_out_q != '0) : (aw_out_q != daw_out_q)));
  assign e_b_id = !b_valid_i || (b_id_i == IdStore) || ((b_id_i == IdDebug) && (dfly_q != '0));
  assign e_st_be           = !st_req_valid_i ||
                             (st_req_be_i inside {4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011,
                                                  4'b1100, 4'b1111});
  assign e_st_hold = !(past_q && st_wait_q) || (st_req_valid_i && (st_req_i == st_prev_q));

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
`ifdef OD_FORMAL_GROUP
  localparam int unsigned Group = `OD_FORMAL_GROUP;
`else
  localparam int unsigned Group = 0;
`endif

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (e_b_after_aw_w);
      assume (e_b_id);
      assume (e_st_be);
      // Property groups, one per proof task (OD_FORMAL_GROUP; 0 or undefined: all): 1 credits,
      // write table, channel stages, idle and hold; 2 the tracked store, with the count, pointer
      // and valid-bit invariants it rests on (both groups are proved by PDR, debug writes free)
      if (Group != 2) begin
        f_credit_range : assert (p_credit_range);
        f_credit_count : assert (p_credit_count);
        f_table : assert (p_table);
        f_axi_outstanding : assert (p_axi_outstanding);
        f_stage : assert (p_stage);
        f_stage_dbg : assert (p_dbg_out);
        f_accept_credit : assert (p_accept_credit);
        f_idle : assert (p_idle);
        f_aw_hold : assert (p_aw_hold);
        f_w_hold : assert (p_w_hold);
      end
      if (Group != 1) begin
        f_track_credit_range : assert (p_credit_range);
        f_track_credit_count : assert (p_credit_count);
        f_track_out : assert (p_out_le_fly);
        f_ptrs : assert (p_ptrs);
        f_valid_range : assert (p_valid_range);
        f_overlap : assert (p_overlap);
        f_err_report : assert (p_err_report);
        f_ahead : assert (p_ahead);
        f_track_entry : assert (p_track_entry);
      end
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
  else $error("od_biu_wr_props: credit count %0d above %0d", cnt_q, WrMax);
  a_credit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_credit_count)
  else $error("od_biu_wr_props: credits %0d, stores in flight %0d", cnt_q, fly_q);
  a_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_table)
  else $error("od_biu_wr_props: write table out of step with the credits");
  a_axi_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_axi_outstanding)
  else $error("od_biu_wr_props: AW %0d / W %0d outstanding", aw_out_q, w_out_q);
  a_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_stage)
  else $error("od_biu_wr_props: channel stage over two entries");
  a_dbg_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_dbg_out)
  else $error("od_biu_wr_props: %0d debug AW unanswered, %0d debug writes, %0d AW, %0d stores",
              daw_out_q, dfly_q, aw_out_q, fly_q);
  a_out_le_fly :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out_le_fly)
  else $error("od_biu_wr_props: AW/W outstanding or stage entries out of step with the stores");
  a_accept_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_accept_credit)
  else $error("od_biu_wr_props: store granted without a credit");
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_aw_hold)
  else $error("od_biu_wr_props: AW withdrawn or changed before it was taken");
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_w_hold)
  else $error("od_biu_wr_props: W withdrawn or changed before it was taken");
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_idle)
  else $error("od_biu_wr_props: wr_idle_o %0d with %0d stores in flight", wr_idle_o, fly_q);
  a_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_overlap)
  else $error("od_biu_wr_props: load overlaps a write in flight, ld_overlap_o low");
  a_err_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_err_report)
  else
    $error(
        "od_biu_wr_props: write error report %0d at %h, expected %0d at %h",
        wr_err_o,
        wr_err_addr_o,
        err_exp_q,
        err_addr_exp_q
    );
  a_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ahead)
  else $error("od_biu_wr_props: tracked store beyond the stores in flight");
  a_track_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_track_entry)
  else $error("od_biu_wr_props: tracked store not at its write table entry");
  a_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ptrs)
  else $error("od_biu_wr_props: tail %0d, head %0d, count %0d", tail_q, head_q, cnt_q);
  a_valid_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_range)
  else $error("od_biu_wr_props: write table valid bits %b, expected %b", trk_valid_q, valid_exp);
  a_env_b_after_aw_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_b_after_aw_w)
  else $error("od_biu_wr_props: B before both AW and W of a write");
  a_env_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_b_id)
  else $error("od_biu_wr_props: B with an ID that is not the store ID");
  a_env_st_be :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_st_be)
  else $error("od_biu_wr_props: store byte enables not a byte, halfword or word");
  a_env_st_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_st_hold)
  else $error("od_biu_wr_props: store request withdrawn or changed before it was granted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
