// od_fpr_file: floating-point register file f0..f31 (32 x 32 bits) in flops, NumRd read ports and
// two write ports.
// Function: read ports are combinational (D stage). Write port 0 is the FLW write at W commit
// (slot 0); a read of the register it writes returns the write data (write-through: the W-to-D
// path, its data is the W result register). Write port 1 is the FPU's FW write; its data is late
// in the cycle (the FPU rounds in FW), so it has no write-through: a reader in D while the
// producer is in FW takes the FPU's registered forwarding copy in E1 instead (od_fp_scoreboard).
// When both ports write one register in a cycle, port 0 wins: the FLW in W is younger than the FP
// instruction in FW (doc/fpu.rst, ordering with FLW). f0 is an ordinary register. The registers
// are not reset (architecturally undefined after reset); software writes an FPR before reading
// it. They are datapath registers loaded only with a write.
// Latency: write at the end of the cycle. Handshakes: none.
module od_fpr_file
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     NumRd = 4                            // read ports
) (
    // Clock and reset (the reset is used by the assertions only)
    input  logic                 clk_i,       // clock
    // the registers are not reset; rst_ni only disables the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 rst_ni,      // asynchronous reset, active low
    /* verilator lint_on UNUSEDSIGNAL */
    // Read ports (D)
    input  reg_idx_t [NumRd-1:0] raddr_i,     // register to read
    output word_t    [NumRd-1:0] rdata_o,     // its value (with the FLW write-through)
    // Write port 0: FLW at W (early data, write-through)
    input  logic                 ld_we_i,     // write enable
    input  reg_idx_t             ld_waddr_i,  // register
    input  word_t                ld_wdata_i,  // value
    // Write port 1: FPU result in FW (late data, no write-through)
    input  logic                 fw_we_i,     // write enable
    input  reg_idx_t             fw_waddr_i,  // register
    input  word_t                fw_wdata_i   // value
);

  localparam int unsigned NumFpr = 32;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NumRd < 1) begin : g_check_ports
    $error("od_fpr_file: at least one read port");
  end
  if ((XLEN != 32) || ($bits(reg_idx_t) != $clog2(NumFpr))) begin : g_check_width
    $error("od_fpr_file: built for 32 registers of 32 bits (F without D)");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_fpr_file: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Storage
  // -----------------------------------------------------------------------------------------------
  word_t [NumFpr-1:0] regs_q;
  logic  [NumFpr-1:0] ld_hit;
  logic  [NumFpr-1:0] fw_hit;

  always_comb begin : p_hit
    for (int unsigned r = 0; r < NumFpr; r++) begin
      ld_hit[r] = ld_we_i && (ld_waddr_i == reg_idx_t'(r));
      fw_hit[r] = fw_we_i && (fw_waddr_i == reg_idx_t'(r));
    end
  end

  always_ff @(posedge clk_i) begin : p_regs
    for (int unsigned r = 0; r < NumFpr; r++) begin
      if (ld_hit[r]) begin
        regs_q[r] <= ld_wdata_i;
      end else if (fw_hit[r]) begin
        regs_q[r] <= fw_wdata_i;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read ports with the FLW write-through
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_read
    for (int unsigned i = 0; i < NumRd; i++) begin
      rdata_o[i] = (ld_we_i && (ld_waddr_i == raddr_i[i])) ? ld_wdata_i : regs_q[raddr_i[i]];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_ld_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ld_hit))
  else $error("od_fpr_file: FLW write decode not one-hot");
  a_fw_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fw_hit))
  else $error("od_fpr_file: FW write decode not one-hot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
