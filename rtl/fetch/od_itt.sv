// od_itt: indirect target table with its path history, in flops.
// Function: Cfg.btb_entries targets (valid bit and target), direct mapped, untagged, indexed by
// fold(history) ^ fold(line address). The 16-bit path history steps once per taken control
// transfer: h' = (h << 5) ^ (target[12:1] ^ {lp[10:0], 0}), lp the halfword address of the
// transfer's last parcel. A speculative copy is stepped by the taken predictions used in F2, a
// resolved copy by the registered resolutions in program order; restore_i (any redirect or
// refetch) loads the speculative copy from the resolved copy including this cycle's step.
// The lookup uses the speculative copy's next value (the history the F1 line sees); a write
// uses the resolved copy before its own step (the history fetch saw for that transfer).
// Latency: lookup combinational (F1, registered by od_bpred into F2); writes and history steps
// take effect at the end of the cycle. Handshakes: none.
module od_itt #(
    parameter  od_pkg::od_cfg_t Cfg      = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     ContribW = 12                           // bits per transfer
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Lookup (F1)
    input od_pkg::line_addr_t lookup_line_i,  // F1 line address
    output logic lookup_valid_o,  // the entry holds a target
    output logic [31:1] lookup_target_o,  // its target
    // Speculative history (F2: a taken prediction that is used)
    input logic spec_step_i,  // step the speculative history
    input logic [ContribW-1:1] spec_lp_i,  // last parcel of the predicted transfer (low bits)
    input logic [ContribW:1] spec_target_i,  // its predicted target (low bits)
    // Resolved history and table write (registered resolution)
    input logic res_step_i,  // a taken control transfer resolved
    input logic [31:1] res_lp_i,  // last parcel of the resolved transfer
    input logic [31:1] res_target_i,  // its resolved target
    input logic res_write_i,  // it is an indirect jump or a return: write
    // Repair
    input logic restore_i  // speculative history := resolved history
);

  import od_pkg::*;

  localparam int unsigned Entries = Cfg.btb_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned HistW = 16;  // history bits
  localparam int unsigned HistStep = 5;  // shift per taken transfer
  localparam int unsigned LineW = 29;  // line-address bits
  localparam int unsigned HistSlices = (HistW + IdxW - 1) / IdxW;
  localparam int unsigned LineSlices = (LineW + IdxW - 1) / IdxW;

  typedef logic [HistW-1:0] hist_t;
  typedef logic [IdxW-1:0] idx_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_itt: illegal configuration");
  end
  if (!is_pow2(Entries) || (Entries < 4)) begin : g_check_entries
    $error("od_itt: Cfg.btb_entries must be a power of two of at least 4");
  end
  if ((ContribW > HistW) || (HistStep >= HistW)) begin : g_check_hist
    $error("od_itt: history contribution wider than the history");
  end

  // -----------------------------------------------------------------------------------------------
  // History step and index hash: fixed exclusive-or trees, no arithmetic
  // -----------------------------------------------------------------------------------------------
  // lp_lo: bits [ContribW-1:1] of the last parcel's address; target_lo: bits [ContribW:1] of the
  // target (the halfword-address bits that the contribution uses)
  function automatic hist_t hist_step(hist_t h, logic [ContribW-2:0] lp_lo,
                                      logic [ContribW-1:0] target_lo);
    logic [ContribW-1:0] c;
    c = target_lo ^ {lp_lo, 1'b0};
    return (h << HistStep) ^ hist_t'(c);
  endfunction

  function automatic idx_t fold_hist(hist_t h);
    logic [HistSlices*IdxW-1:0] v;
    idx_t                       r;
    v = (HistSlices * IdxW)'(h);
    r = '0;
    for (int unsigned k = 0; k < HistSlices; k++) begin
      r = r ^ v[k*IdxW+:IdxW];
    end
    return r;
  endfunction

  function automatic idx_t fold_line(line_addr_t l);
    logic [LineSlices*IdxW-1:0] v;
    idx_t                       r;
    v = (LineSlices * IdxW)'(l);
    r = '0;
    for (int unsigned k = 0; k < LineSlices; k++) begin
      r = r ^ v[k*IdxW+:IdxW];
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Histories: control state, reset
  // -----------------------------------------------------------------------------------------------
  hist_t spec_q;
  hist_t spec_d;
  hist_t res_q;
  hist_t res_d;

  always_comb begin
    res_d = res_q;
    if (res_step_i) begin
      res_d = hist_step(res_q, res_lp_i[ContribW-1:1], res_target_i[ContribW:1]);
    end
  end

  always_comb begin
    spec_d = spec_q;
    if (restore_i) begin
      spec_d = res_d;
    end else if (spec_step_i) begin
      spec_d = hist_step(spec_q, spec_lp_i, spec_target_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
      res_q  <= '0;
    end else begin
      spec_q <= spec_d;
      res_q  <= res_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Table: valid bits reset, targets written with an enable
  // -----------------------------------------------------------------------------------------------
  logic [Entries-1:0]       valid_q;
  logic [Entries-1:0][31:1] target_q;
  idx_t                     lk_idx;
  idx_t                     wr_idx;

  assign lk_idx          = fold_hist(spec_d) ^ fold_line(lookup_line_i);
  assign wr_idx          = fold_hist(res_q) ^ fold_line(res_lp_i[31:3]);
  assign lookup_valid_o  = valid_q[lk_idx];
  assign lookup_target_o = target_q[lk_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (res_write_i) begin
      valid_q[wr_idx] <= 1'b1;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (res_write_i && (wr_idx == idx_t'(unsigned'(e)))) begin
        target_q[e] <= res_target_i;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // a table write is the write of a taken transfer, which also steps the resolved history
  a_write_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_write_i |-> res_step_i)
  else $error("od_itt: table written without a resolved taken transfer");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
