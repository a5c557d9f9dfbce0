// od_btb: branch target buffer, two-way set-associative on the fetch-line address, in flops.
// Function: Cfg.btb_entries entries in btb_entries/2 sets of two ways; an entry holds valid, tag,
// position (halfword index of the branch's last parcel in its line), kind, target and backward
// bit. A lookup reads both ways of the set and compares their tags in parallel; a way hits when
// it is valid, the tag matches and the position is at or after the first fetched halfword. Two
// branches of one line are held in the two ways of its set. A write goes to the way holding the
// same line and position, else to an invalid way (way 0 first), else to the way named by the
// set's replacement bit, which then names the other way (least recently written).
// Latency: lookup combinational (F1, registered by od_bpred into F2); write and invalidate take
// effect at the end of the cycle (visible to the next lookup).
// Handshakes: none. An invalidate clears every way of the set whose tag matches; with a write
// to the same set in the cycle the write wins on its own way.
module od_btb #(
    parameter  od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     Ways = 2                            // ways per set
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Lookup (F1)
    input logic [31:1] lookup_pc_i,  // F1 fetch address
    output logic [Ways-1:0] hit_o,  // way w holds a branch in the fetched halfwords
    output logic [Ways-1:0][1:0] hit_pos_o,  // halfword index of its last parcel
    output od_pkg::od_cf_kind_e [Ways-1:0] hit_kind_o,  // its kind
    output logic [Ways-1:0][31:1] hit_target_o,  // its last resolved target
    output logic [Ways-1:0] hit_bwd_o,  // target below the branch address
    // Write (taken resolution)
    input logic wr_valid_i,  // write an entry
    input od_pkg::line_addr_t wr_line_i,  // line of the branch's last parcel
    input logic [1:0] wr_pos_i,  // halfword index of the last parcel
    input od_pkg::od_cf_kind_e wr_kind_i,  // kind
    input logic [31:1] wr_target_i,  // target
    input logic wr_bwd_i,  // backward branch
    // Invalidate (the ways holding the line, if any)
    input logic inv_valid_i,  // invalidate the entries of inv_line_i
    input od_pkg::line_addr_t inv_line_i  // line whose entries are removed
);

  import od_pkg::*;

  localparam int unsigned Entries = Cfg.btb_entries;
  localparam int unsigned Sets = Entries / Ways;
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned TagW = 29 - IdxW;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_btb: illegal configuration");
  end
  if (!is_pow2(Entries) || (Entries < 4)) begin : g_check_entries
    $error("od_btb: Cfg.btb_entries must be a power of two of at least 4");
  end
  if (Ways != 2) begin : g_check_ways
    $error("od_btb: the replacement bit and the way selects are built for two ways");
  end

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [1:0]      pos;
    od_cf_kind_e     kind;
    logic [31:1]     target;
    logic            bwd;
  } btb_entry_t;

  // Entry {set, way}: the set index is the entry index without its way bit, so the ways of a set
  // are neighbours.

  // -----------------------------------------------------------------------------------------------
  // State: valid and replacement bits reset, entry fields written with an enable
  // -----------------------------------------------------------------------------------------------
  logic       [Entries-1:0] valid_q;
  logic       [Entries-1:0] valid_d;
  logic       [   Sets-1:0] repl_q;  // way to replace next when both are valid
  logic       [   Sets-1:0] repl_d;
  btb_entry_t               entry_q                                            [Entries];

  // -----------------------------------------------------------------------------------------------
  // Lookup: both ways of the set in parallel
  // -----------------------------------------------------------------------------------------------
  logic       [   IdxW-1:0] lk_set;
  logic       [   TagW-1:0] lk_tag;

  assign lk_set = lookup_pc_i[IdxW+2:3];
  assign lk_tag = lookup_pc_i[31:IdxW+3];

  for (genvar w = 0; w < Ways; w++) begin : g_lookup
    btb_entry_t lk_entry;
    logic       lk_valid;

    assign lk_entry = entry_q[{lk_set, 1'(w)}];
    assign lk_valid = valid_q[{lk_set, 1'(w)}];

    assign hit_o[w] = lk_valid && (lk_entry.tag == lk_tag) && (lk_entry.pos >= lookup_pc_i[2:1]);
    assign hit_pos_o[w] = lk_entry.pos;
    assign hit_kind_o[w] = lk_entry.kind;
    assign hit_target_o[w] = lk_entry.target;
    assign hit_bwd_o[w] = lk_entry.bwd;
  end

  // -----------------------------------------------------------------------------------------------
  // Write way: the way holding the same line and position, else an invalid way, else the
  // replacement bit's way
  // -----------------------------------------------------------------------------------------------
  logic [IdxW-1:0] wr_set;
  logic [TagW-1:0] wr_tag;
  logic [Ways-1:0] wr_match;  // way w holds the written branch
  logic [Ways-1:0] wr_free;  // way w is invalid
  logic            wr_way;  // the way written

  assign wr_set = wr_line_i[IdxW+2:3];
  assign wr_tag = wr_line_i[31:IdxW+3];

  for (genvar w = 0; w < Ways; w++) begin : g_wr_match
    assign wr_free[w] = !valid_q[{wr_set, 1'(w)}];
    assign wr_match[w] = !wr_free[w] && (entry_q[{wr_set, 1'(w)}].tag == wr_tag) &&
                         (entry_q[{wr_set, 1'(w)}].pos == wr_pos_i);
  end

  always_comb begin
    if (wr_match != '0) begin
      wr_way = wr_match[1];
    end else if (wr_free != '0) begin
      wr_way = !wr_free[0];
    end else begin
      wr_way = repl_q[wr_set];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Invalidate: every way of the set whose tag matches the line
  // -----------------------------------------------------------------------------------------------
  logic [IdxW-1:0] inv_set;
  logic [Ways-1:0] inv_match;  // way w holds the line to invalidate

  assign inv_set = inv_line_i[IdxW+2:3];

  for (genvar w = 0; w < Ways; w++) begin : g_inv_match
    assign inv_match[w] = (entry_q[{inv_set, 1'(w)}].tag == inv_line_i[31:IdxW+3]);
  end

  // -----------------------------------------------------------------------------------------------
  // Valid and replacement state
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    valid_d = valid_q;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (inv_valid_i && inv_match[w]) begin
        valid_d[{inv_set, 1'(w)}] = 1'b0;
      end
    end
    if (wr_valid_i) begin
      valid_d[{wr_set, wr_way}] = 1'b1;
    end
  end

  always_comb begin
    repl_d = repl_q;
    if (wr_valid_i) begin
      repl_d[wr_set] = !wr_way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      repl_q  <= '0;
    end else begin
      valid_q <= valid_d;
      repl_q  <= repl_d;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (wr_valid_i && ({wr_set, wr_way} == (IdxW + 1)'(unsigned'(e)))) begin
        entry_q[e] <= '{
            tag: wr_tag,
            pos: wr_pos_i,
            kind: wr_kind_i,
            target: wr_target_i,
            bwd: wr_bwd_i
        };
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_kind_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> (wr_kind_i != CF_NONE))
  else $error("od_btb: entry written without a control-flow kind");

  // a branch is written into the way that already holds it, so the two ways never hold one
  // branch twice and at most one way matches a write
  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_match))
  else $error("od_btb: both ways of a set hold the same branch");

  // the two hits of a lookup are at different positions (they are different branches)
  a_hits_distinct :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (hit_o == '1) |-> (hit_pos_o[0] != hit_pos_o[1])
  )
  else $error("od_btb: two ways hit at the same position");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
