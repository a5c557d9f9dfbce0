// od_bht: bimodal branch history table of Cfg.bht_entries 2-bit saturating counters in flops.
// Function: the counter of a branch is indexed by the halfword address of its last parcel. The
// table is read as rows of four counters (one per halfword of a fetch line), so F1 reads the row
// of the fetched line and F2 selects the counter at the position given by the BTB.
// Counters reset to weakly not taken (01); bit 1 of a counter is the taken prediction.
// Latency: lookup combinational (F1, registered by od_fetch into F2); an update changes one
// counter at the end of the cycle (increment when taken, decrement when not, saturating).
// Handshakes: none.
module od_bht #(
    parameter  od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     Rows = Cfg.bht_entries / 4,         // rows of four counters
    localparam int unsigned     RowW = $clog2(Rows)
) (
    // Clock and reset
    input  logic                 clk_i,         // core clock
    input  logic                 rst_ni,        // asynchronous reset, active low
    // Lookup (F1)
    input  logic [RowW-1:0]      lookup_row_i,  // low bits of the F1 line address
    output logic [     3:0][1:0] lookup_ctr_o,  // counters of the line, by halfword index
    // Update (resolution of a conditional branch)
    input  logic                 upd_valid_i,   // update one counter
    input  logic [RowW+1:0]      upd_idx_i,     // low bits of the last parcel's halfword address
    input  logic                 upd_taken_i    // the branch was taken
);

  import od_pkg::*;

  localparam int unsigned Entries = Cfg.bht_entries;

  localparam logic [1:0] CtrReset = 2'b01;  // weakly not taken
  localparam logic [1:0] CtrMax = 2'b11;
  localparam logic [1:0] CtrMin = 2'b00;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_bht: illegal configuration");
  end
  if (!is_pow2(Entries) || (Entries < 16)) begin : g_check_entries
    $error("od_bht: Cfg.bht_entries must be a power of two of at least 16");
  end

  // -----------------------------------------------------------------------------------------------
  // State: every counter is reset (predictor state is deterministic after reset)
  // -----------------------------------------------------------------------------------------------
  logic [Rows-1:0][3:0][1:0] ctr_q;

  assign lookup_ctr_o = ctr_q[lookup_row_i];

  logic [RowW-1:0] upd_row;
  logic [     1:0] upd_col;

  assign upd_row = upd_idx_i[RowW+1:2];
  assign upd_col = upd_idx_i[1:0];

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar h = 0; h < 4; h++) begin : g_ctr
      logic       upd_here;
      logic [1:0] ctr_d;

      assign upd_here = upd_valid_i && (upd_row == RowW'(unsigned'(r))) &&
                        (upd_col == 2'(unsigned'(h)));

      always_comb begin
        ctr_d = ctr_q[r][h];
        if (upd_taken_i && (ctr_q[r][h] != CtrMax)) begin
          ctr_d = ctr_q[r][h] + 2'd1;
        end else if (!upd_taken_i && (ctr_q[r][h] != CtrMin)) begin
          ctr_d = ctr_q[r][h] - 2'd1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ctr_q[r][h] <= CtrReset;
        end else if (upd_here) begin
          ctr_q[r][h] <= ctr_d;
        end
      end
    end
  end

endmodule
