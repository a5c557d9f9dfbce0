// od_btb: branch target buffer, direct mapped on the fetch-line address, in flops.
// Function: Cfg.btb_entries entries of valid, full tag, position (halfword index of the branch's
// last parcel in its line), kind, target and backward bit. A lookup hits when the entry is valid,
// the tag matches and the position is at or after the first fetched halfword of the line.
// Latency: lookup combinational (F1, registered by od_bpred into F2); write and invalidate take
// effect at the end of the cycle (visible to the next lookup).
// Handshakes: none. A write and an invalidate of the same entry in one cycle: the write wins.
module od_btb #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Lookup (F1)
    input logic [31:1] lookup_pc_i,  // F1 fetch address
    output logic hit_o,  // a predicted branch lies in the fetched halfwords
    output logic [1:0] hit_pos_o,  // halfword index of its last parcel
    output od_pkg::od_cf_kind_e hit_kind_o,  // its kind
    output logic [31:1] hit_target_o,  // its last resolved target
    output logic hit_bwd_o,  // target below the branch address
    // Write (taken resolution)
    input logic wr_valid_i,  // write an entry
    input od_pkg::line_addr_t wr_line_i,  // line of the branch's last parcel
    input logic [1:0] wr_pos_i,  // halfword index of the last parcel
    input od_pkg::od_cf_kind_e wr_kind_i,  // kind
    input logic [31:1] wr_target_i,  // target
    input logic wr_bwd_i,  // backward branch
    // Invalidate (entry matching the line, if any)
    input logic inv_valid_i,  // invalidate the entry of inv_line_i
    input od_pkg::line_addr_t inv_line_i  // line whose entry is removed
);

  import od_pkg::*;

  localparam int unsigned Entries = Cfg.btb_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned TagW = 29 - IdxW;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_btb: illegal configuration");
  end
  if (!is_pow2(Entries) || (Entries < 2)) begin : g_check_entries
    $error("od_btb: Cfg.btb_entries must be a power of two of at least 2");
  end

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [1:0]      pos;
    od_cf_kind_e     kind;
    logic [31:1]     target;
    logic            bwd;
  } btb_entry_t;

  // -----------------------------------------------------------------------------------------------
  // State: valid bits reset, entry fields written with an enable
  // -----------------------------------------------------------------------------------------------
  logic       [Entries-1:0] valid_q;
  logic       [Entries-1:0] valid_d;
  btb_entry_t               entry_q  [Entries];

  // -----------------------------------------------------------------------------------------------
  // Lookup
  // -----------------------------------------------------------------------------------------------
  logic       [   IdxW-1:0] lk_idx;
  logic       [   TagW-1:0] lk_tag;
  btb_entry_t               lk_entry;

  assign lk_idx = lookup_pc_i[IdxW+2:3];
  assign lk_tag = lookup_pc_i[31:IdxW+3];
  assign lk_entry = entry_q[lk_idx];

  assign hit_o = valid_q[lk_idx] && (lk_entry.tag == lk_tag) && (lk_entry.pos >= lookup_pc_i[2:1]);
  assign hit_pos_o = lk_entry.pos;
  assign hit_kind_o = lk_entry.kind;
  assign hit_target_o = lk_entry.target;
  assign hit_bwd_o = lk_entry.bwd;

  // -----------------------------------------------------------------------------------------------
  // Write and invalidate
  // -----------------------------------------------------------------------------------------------
  logic [IdxW-1:0] wr_idx;
  logic [IdxW-1:0] inv_idx;
  logic            inv_match;  // the entry holds the line to invalidate

  assign wr_idx    = wr_line_i[IdxW+2:3];
  assign inv_idx   = inv_line_i[IdxW+2:3];
  assign inv_match = (entry_q[inv_idx].tag == inv_line_i[31:IdxW+3]);

  always_comb begin
    valid_d = valid_q;
    if (inv_valid_i && inv_match) begin
      valid_d[inv_idx] = 1'b0;
    end
    if (wr_valid_i) begin
      valid_d[wr_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (wr_valid_i && (wr_idx == IdxW'(unsigned'(e)))) begin
        entry_q[e] <= '{
            tag: wr_line_i[31:IdxW+3],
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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
