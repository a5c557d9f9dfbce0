// od_align: align unit. Realigns the fetch-line stream into bundles of two instructions for D.
// Function: lines from od_fetch enter the four-line od_fetch_queue; the valid halfwords of the
// queued lines form the instruction stream, cut at 16-bit granularity into 16-bit (RVC, expanded
// by od_rvc_expand) and 32-bit instructions. bundle_o presents the two oldest, inst[0] older;
// decode returns consume_i (0, 1 or 2) in the same cycle. Specification: doc/align.rst.
// Timing: three candidate bundles (decode takes 0, 1 or 2) are built every cycle from registered
// state and from the line being written (bypass); consume_i only drives the select of the 3:1
// multiplexers in front of the bundle, position and queue registers.
// Latency: a line written in cycle t can be decoded in cycle t+1. flush_i (any redirect)
// invalidates bundle_o in the same cycle and empties the queue at the end of it.
// Handshakes: the writer keeps fq_count_o below four lines before writing (registered room);
// consume_i never exceeds the valid instructions. Both are asserted.
module od_align #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Line write from od_fetch (end of F2)
    input logic fl_valid_i,  // a line is written this cycle
    input od_pkg::line_addr_t fl_addr_i,  // line address
    input logic [1:0] fl_start_i,  // first valid halfword
    input logic [1:0] fl_end_i,  // last valid halfword
    input logic [63:0] fl_data_i,  // halfword i in bits [16*i+15:16*i]
    input logic [1:0] fl_fault_i,  // [k]: instruction access fault on bytes 4k..4k+3
    input logic fl_taken_i,  // the instruction ending the line is predicted taken
    input logic [31:0] fl_target_i,  // predicted target
    input logic [1:0] fl_loop_end_i,  // loop back edge marks (L1, L0)
    // Second line of a fetch pair: line fl_addr_i + 1, valid halfword 0 only, not taken
    input logic fl2_valid_i,  // written after the first line (only with fl_valid_i)
    input logic [63:0] fl2_data_i,  // its data
    input logic [1:0] fl2_fault_i,  // its fault words
    // Queue status to od_fetch
    output logic [2:0] fq_count_o,  // lines held (registered)
    // Flush
    input logic flush_i,  // a redirect is in F1 this cycle
    // Bundle to decode
    output od_pkg::od_bundle_t bundle_o,  // two oldest instructions, [0] older
    input logic [1:0] consume_i  // instructions taken this cycle (0, 1, 2)
);

  import od_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_align: illegal configuration");
  end
  if (Cfg.fq_lines != 4) begin : g_check_fq
    $error("od_align: Cfg.fq_lines must be 4");
  end

  localparam int unsigned NumCand = 3;  // candidate bundles: decode takes 0, 1 or 2
  localparam int unsigned WinHw = 4;  // stream halfwords a bundle can cover

  // -----------------------------------------------------------------------------------------------
  // Types
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    line_addr_t  addr;
    logic [1:0]  first;     // first valid halfword
    logic [1:0]  last;      // last valid halfword
    logic [63:0] data;
    logic [1:0]  fault;     // per 4-byte word
    logic        taken;
    logic [31:0] target;
    logic [1:0]  loop_end;
  } fq_line_t;

  // Read position: queue entry and halfword offset; offset 0 means "first valid halfword"
  typedef struct packed {
    logic [1:0] slot;
    logic [1:0] off;
  } pos_t;

  // -----------------------------------------------------------------------------------------------
  // Fetch queue
  // -----------------------------------------------------------------------------------------------
  fq_line_t       wr_line;
  fq_line_t       wr_line2;  // second line of a pair
  fq_line_t [3:0] fq_entry;
  logic     [1:0] fq_head;
  logic     [2:0] fq_count;
  logic     [1:0] fq_pop;

  assign wr_line.addr      = fl_addr_i;
  assign wr_line.first     = fl_start_i;
  assign wr_line.last      = fl_end_i;
  assign wr_line.data      = fl_data_i;
  assign wr_line.fault     = fl_fault_i;
  assign wr_line.taken     = fl_taken_i;
  assign wr_line.target    = fl_target_i;
  assign wr_line.loop_end  = fl_loop_end_i;
  assign wr_line2.addr     = fl_addr_i + 29'd1;
  assign wr_line2.first    = 2'd0;
  assign wr_line2.last     = 2'd0;
  assign wr_line2.data     = fl2_data_i;
  assign wr_line2.fault    = fl2_fault_i;
  assign wr_line2.taken    = 1'b0;
  assign wr_line2.target   = '0;
  assign wr_line2.loop_end = '0;

  od_fetch_queue #(
      .Cfg   (Cfg),
      .line_t(fq_line_t)
  ) u_fetch_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .wr_valid_i (fl_valid_i),
      .wr_line_i  (wr_line),
      .wr2_valid_i(fl2_valid_i),
      .wr2_line_i (wr_line2),
      .pop_i      (fq_pop),
      .entries_o  (fq_entry),
      .head_o     (fq_head),
      .count_o    (fq_count)
  );

  assign fq_count_o = fq_count;

  // -----------------------------------------------------------------------------------------------
  // Registered align state: the bundle and the positions of its instructions
  // -----------------------------------------------------------------------------------------------
  od_inst_t [        1:0] bnd_q;  // bundle register (valid bits reset, fields with enable)
  logic     [        1:0] bnd_valid_q;
  pos_t     [NumCand-1:0] pos_q;  // [0] oldest instruction, [1] after inst0, [2] after inst1

  // -----------------------------------------------------------------------------------------------
  // Position after advancing adv stream halfwords from a candidate's position: still in X, at the
  // start of Y, inside Y, or at the start of the line after Y. The first two cases do not use Y's
  // fields, so a Y that has not arrived never decides the position of an instruction inside X.
  // -----------------------------------------------------------------------------------------------
  function automatic pos_t pos_after(logic [2:0] adv, logic [1:0] slot_x, logic [1:0] slot_y,
                                     logic [1:0] eff_off, logic [2:0] x_hw, logic [1:0] y_first,
                                     logic [2:0] y_hw);
    pos_t       r;
    logic [2:0] in_y;
    in_y = adv - x_hw;
    if (adv < x_hw) begin
      r.slot = slot_x;
      r.off  = eff_off + adv[1:0];
    end else if (adv == x_hw) begin
      r.slot = slot_y;
      r.off  = 2'd0;
    end else if (in_y < y_hw) begin
      r.slot = slot_y;
      r.off  = y_first + in_y[1:0];
    end else begin
      r.slot = slot_y + 2'd1;
      r.off  = 2'd0;
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Candidate bundles, one per value of consume_i
  // -----------------------------------------------------------------------------------------------
  od_inst_t [NumCand-1:0][1:0] cand_inst;
  pos_t     [NumCand-1:0]      cand_pos1;  // position after the candidate's inst0
  pos_t     [NumCand-1:0]      cand_pos2;  // position after the candidate's inst1
  logic     [NumCand-1:0][1:0] cand_pop;  // lines freed when the candidate is selected

  for (genvar c = 0; c < NumCand; c++) begin : g_cand
    // ---- the two lines the candidate can use: X holds its first parcel, Y follows -------------
    logic     [1:0] rel_x;  // X relative to the queue head (0..2)
    logic     [2:0] rel_y;
    logic     [1:0] slot_y;
    logic           avail_x;
    logic           avail_y;
    fq_line_t       line_x;
    fq_line_t       line_y;

    assign rel_x  = pos_q[c].slot - fq_head;
    assign rel_y  = {1'b0, rel_x} + 3'd1;
    assign slot_y = pos_q[c].slot + 2'd1;
    // A line is available when held, or when it is a line written this cycle (bypass): the
    // first line at the count, the second line of a pair one entry after it.
    logic [2:0] fq_count2;  // entry of the second line relative to the head

    assign fq_count2 = fq_count + 3'd1;
    assign avail_x = ({1'b0, rel_x} < fq_count) || (({1'b0, rel_x} == fq_count) && fl_valid_i) ||
                     (({1'b0, rel_x} == fq_count2) && fl2_valid_i);
    assign avail_y = (rel_y < fq_count) || ((rel_y == fq_count) && fl_valid_i) ||
                     ((rel_y == fq_count2) && fl2_valid_i);
    assign line_x  = ({1'b0, rel_x} == fq_count) ? wr_line :
                     ({1'b0, rel_x} == fq_count2) ? wr_line2 : fq_entry[pos_q[c].slot];
    assign line_y  = (rel_y == fq_count) ? wr_line :
                     (rel_y == fq_count2) ? wr_line2 : fq_entry[slot_y];

    // ---- stream window: four halfwords from the position, X first, then Y ---------------------
    logic     [      1:0]       eff_off;  // offset inside X: max(position offset, first valid)
    logic     [      2:0]       x_hw;  // halfwords of X from the position (1..4)
    logic     [      2:0]       y_hw;  // valid halfwords of Y (1..4)
    logic     [WinHw-1:0]       w_in_y;  // window halfword comes from Y
    logic     [WinHw-1:0]       w_valid;  // window halfword is available
    logic     [WinHw-1:0]       w_end;  // window halfword is the last valid one of its line
    logic     [WinHw-1:0][ 1:0] w_off;  // halfword offset inside its line
    logic     [WinHw-1:0][15:0] w_hw;  // halfword bits
    fq_line_t [WinHw-1:0]       w_line;  // line of the halfword (fields other than data)

    assign eff_off = (pos_q[c].off > line_x.first) ? pos_q[c].off : line_x.first;
    assign x_hw    = {1'b0, line_x.last} - {1'b0, eff_off} + 3'd1;
    assign y_hw    = {1'b0, line_y.last} - {1'b0, line_y.first} + 3'd1;

    for (genvar j = 0; j < WinHw; j++) begin : g_win
      localparam int unsigned JIdx = j;
      localparam logic [2:0] JHw = JIdx[2:0];
      logic [2:0] y_idx;  // index among Y's valid halfwords when w_in_y
      assign w_in_y[j]  = (JHw >= x_hw);
      assign y_idx      = JHw - x_hw;
      assign w_off[j]   = w_in_y[j] ? (line_y.first + y_idx[1:0]) : (eff_off + JHw[1:0]);
      assign w_line[j]  = w_in_y[j] ? line_y : line_x;
      assign w_hw[j]    = w_line[j].data[{w_off[j], 4'b0000}+:16];
      assign w_valid[j] = w_in_y[j] ? (avail_y && (y_idx < y_hw)) : avail_x;
      assign w_end[j]   = w_in_y[j] ? (y_idx == (y_hw - 3'd1)) : (JHw == (x_hw - 3'd1));
    end

    // ---- instruction boundaries ---------------------------------------------------------------
    logic [1:0] first_idx[2];  // window index of each instruction's first parcel
    logic [1:0] upper_idx[2];  // window index of its second parcel (inst1 starts at 1 or 2)
    logic [1:0] is_rvc;
    logic [1:0] complete;  // every parcel of the instruction is available
    logic [2:0] len_hw[2];  // halfwords of each instruction

    assign first_idx[0] = 2'd0;
    assign is_rvc[0]    = (w_hw[0][1:0] != 2'b11);
    assign first_idx[1] = is_rvc[0] ? 2'd1 : 2'd2;
    assign is_rvc[1]    = (w_hw[first_idx[1]][1:0] != 2'b11);

    for (genvar k = 0; k < 2; k++) begin : g_inst
      logic       [15:0] parcel0;
      logic       [15:0] parcel1;
      logic       [31:0] expanded;  // all zero for an illegal RVC encoding
      line_addr_t        addr0;  // line of the first parcel
      logic              fault0;  // fault of the first parcel's word
      logic              fault1;  // fault of the second parcel's word
      logic              mark_sel;  // 1: the second parcel's line gives the prediction fields
      logic              mark_any;  // the instruction ends a line
      logic              mark_taken;
      logic       [31:0] mark_target;
      logic       [ 1:0] mark_loop_end;
      od_inst_t          inst;

      assign upper_idx[k] = first_idx[k] + 2'd1;
      assign len_hw[k]    = is_rvc[k] ? 3'd1 : 3'd2;
      assign parcel0      = w_hw[first_idx[k]];
      assign parcel1      = w_hw[upper_idx[k]];
      assign addr0        = w_line[first_idx[k]].addr;
      assign fault0       = w_line[first_idx[k]].fault[w_off[first_idx[k]][1]];
      assign fault1       = w_line[upper_idx[k]].fault[w_off[upper_idx[k]][1]];

      od_rvc_expand #(
          .Cfg(Cfg)
      ) u_rvc_expand (
          .parcel_i(parcel0),
          .instr_o (expanded)
      );

      assign complete[k]   = w_valid[first_idx[k]] && (is_rvc[k] || w_valid[upper_idx[k]]);
      assign mark_sel      = !is_rvc[k] && w_end[upper_idx[k]];
      assign mark_any      = mark_sel || w_end[first_idx[k]];
      assign mark_taken    = w_line[mark_sel?upper_idx[k] : first_idx[k]].taken;
      assign mark_target   = w_line[mark_sel?upper_idx[k] : first_idx[k]].target;
      assign mark_loop_end = w_line[mark_sel?upper_idx[k] : first_idx[k]].loop_end;

      always_comb begin
        inst             = '0;
        inst.valid       = (k == 0) ? complete[0] : (complete[0] && complete[1]);
        inst.pc          = {addr0, w_off[first_idx[k]], 1'b0};
        inst.rvc         = is_rvc[k];
        inst.instr       = is_rvc[k] ? expanded : {parcel1, parcel0};
        inst.raw         = is_rvc[k] ? {16'h0000, parcel0} : {parcel1, parcel0};
        inst.pred_taken  = mark_any && mark_taken;
        inst.pred_target = (mark_any && mark_taken) ? mark_target : 32'd0;
        inst.loop_end    = mark_any ? mark_loop_end : 2'b00;
        inst.fault       = (fault0 || (!is_rvc[k] && fault1)) ? FETCH_ACCESS : FETCH_OK;
        inst.fault_upper = !is_rvc[k] && !fault0 && fault1;
      end

      assign cand_inst[c][k] = inst;
    end

    // ---- positions after inst0 and after inst1 ------------------------------------------------
    assign cand_pos1[c] = pos_after(
        len_hw[0], pos_q[c].slot, slot_y, eff_off, x_hw, line_y.first, y_hw
    );
    assign cand_pos2[c] = pos_after(
        len_hw[0] + len_hw[1], pos_q[c].slot, slot_y, eff_off, x_hw, line_y.first, y_hw
    );
    assign cand_pop[c] = rel_x;
  end

  // -----------------------------------------------------------------------------------------------
  // consume select: a 3:1 multiplexer of precomputed candidates
  // -----------------------------------------------------------------------------------------------
  logic     [NumCand-1:0] cand_sel;  // one-hot
  od_inst_t [        1:0] bnd_d;
  pos_t     [NumCand-1:0] pos_d;

  assign cand_sel[0] = (consume_i != 2'd1) && (consume_i != 2'd2);
  assign cand_sel[1] = (consume_i == 2'd1);
  assign cand_sel[2] = (consume_i == 2'd2);

  always_comb begin
    bnd_d  = cand_inst[0];
    pos_d  = {cand_pos2[0], cand_pos1[0], pos_q[0]};
    fq_pop = cand_pop[0];
    unique case (1'b1)
      cand_sel[1]: begin
        bnd_d  = cand_inst[1];
        pos_d  = {cand_pos2[1], cand_pos1[1], pos_q[1]};
        fq_pop = cand_pop[1];
      end
      cand_sel[2]: begin
        bnd_d  = cand_inst[2];
        pos_d  = {cand_pos2[2], cand_pos1[2], pos_q[2]};
        fq_pop = cand_pop[2];
      end
      cand_sel[0]: ;  // defaults above
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bnd_valid_q <= '0;
      pos_q       <= '0;
    end else if (flush_i) begin
      bnd_valid_q <= '0;
      pos_q       <= '0;
    end else begin
      bnd_valid_q <= {bnd_d[1].valid, bnd_d[0].valid};
      pos_q       <= pos_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_i) begin
      bnd_q <= bnd_d;
    end
  end

  always_comb begin
    bundle_o          = bnd_q;
    bundle_o[0].valid = bnd_valid_q[0] && !flush_i;
    bundle_o[1].valid = bnd_valid_q[1] && !flush_i;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_write_room :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl_valid_i && !flush_i |-> (fq_count < 3'd4)
  )
  else $error("od_align: line written into a full fetch queue");

  a_pair_room :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl2_valid_i && !flush_i |-> fl_valid_i && (fq_count < 3'd3)
  )
  else $error("od_align: line pair written into a queue without two free entries");

  a_pair_fault_zero :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl2_valid_i |-> (!fl2_fault_i[0] || (fl2_data_i[31:0] == 32'd0)) &&
        (!fl2_fault_i[1] || (fl2_data_i[63:32] == 32'd0))
  )
  else $error("od_align: faulting word of a pair's second line with nonzero data");

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl_valid_i |-> (fl_start_i <= fl_end_i))
  else $error("od_align: line with first valid halfword after the last one");

  a_fault_zero :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl_valid_i |-> (!fl_fault_i[0] || (fl_data_i[31:0] == 32'd0)) &&
        (!fl_fault_i[1] || (fl_data_i[63:32] == 32'd0))
  )
  else $error("od_align: faulting word with nonzero data");

  a_untaken_zero :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl_valid_i && !fl_taken_i |-> ((fl_target_i == 32'd0) && (fl_loop_end_i == 2'b00))
  )
  else $error("od_align: target or loop marks on a line not taken");

  a_consume_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |-> (consume_i != 2'd3))
  else $error("od_align: consume of 3");

  a_consume_valid0 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !flush_i && (consume_i != 2'd0) |-> bundle_o[0].valid
  )
  else $error("od_align: consume without a valid inst[0]");

  a_consume_valid1 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !flush_i && (consume_i == 2'd2) |-> bundle_o[1].valid
  )
  else $error("od_align: consume of 2 without a valid inst[1]");

  a_bundle_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bnd_valid_q[1] |-> bnd_valid_q[0])
  else $error("od_align: inst[1] valid without inst[0]");

  a_hold_inst0 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !flush_i && bnd_valid_q[0] && (consume_i == 2'd0) |=>
      (flush_i || (bnd_valid_q[0] && (bnd_q[0] == $past(
      bnd_q[0]
  )))))
  else $error("od_align: held inst[0] changed");

  a_hold_inst1 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !flush_i && bnd_valid_q[1] && (consume_i == 2'd0) |=>
      (flush_i || (bnd_valid_q[1] && (bnd_q[1] == $past(
      bnd_q[1]
  )))))
  else $error("od_align: held inst[1] changed or disappeared");

  a_head_is_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_q[0].slot == fq_head)
  else $error("od_align: read position outside the queue head");

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(cand_sel))
  else $error("od_align: candidate select not one-hot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
