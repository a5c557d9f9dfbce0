// od_regfile: integer register file x0..x31 in flops, four read ports and three write ports.
// Function: read ports are combinational (D stage); write ports are applied at the clock edge
// (W stage commit). A read of a register that a write port writes in the same cycle returns the
// write data (write-through): this is the W-to-D forwarding path, so an instruction in D never
// needs a forwarding source for a producer that is leaving W. x0 reads zero and ignores writes.
// Write ports are in program order (a higher index is younger); two ports never write one
// register in the same cycle (issue does not pair two writers of one register, and the dual
// load's two destinations differ), which is asserted. Registers reset to zero so that the
// values agree with the dynamic flags of the branch file (z = 1 after reset).
// Latency: write at the end of the cycle, visible to reads of the same cycle through the
// write-through and from the register in the next cycle. Handshakes: none.
module od_regfile
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     NumRd = 4,                           // read ports
    parameter int unsigned     NumWr = 3                            // write ports
) (
    // Clock and reset
    input  logic                 clk_i,    // clock
    input  logic                 rst_ni,   // asynchronous reset, active low
    // Read ports (D)
    input  reg_idx_t [NumRd-1:0] raddr_i,  // register to read
    output word_t    [NumRd-1:0] rdata_o,  // its value (with write-through)
    // Write ports (W)
    input  logic     [NumWr-1:0] we_i,     // write enable
    input  reg_idx_t [NumWr-1:0] waddr_i,  // register to write
    input  word_t    [NumWr-1:0] wdata_i   // value
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if ((NumRd < 1) || (NumWr < 1)) begin : g_check_ports
    $error("od_regfile: at least one read and one write port");
  end
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_regfile: unsupported configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Storage: x1..x31 (x0 is not stored)
  // -----------------------------------------------------------------------------------------------
  word_t [NUM_GPR-1:1]            regs_q;

  // Per register: which write port writes it this cycle (one-hot or zero)
  logic  [NUM_GPR-1:1][NumWr-1:0] wr_hit;

  always_comb begin : p_wr_hit
    for (int unsigned r = 1; r < NUM_GPR; r++) begin
      for (int unsigned p = 0; p < NumWr; p++) begin
        wr_hit[r][p] = we_i[p] && (waddr_i[p] == reg_idx_t'(r));
      end
    end
  end

  // Write data per register: the youngest writing port (ports never collide; see header)
  word_t [NUM_GPR-1:1] wr_data;

  always_comb begin : p_wr_data
    for (int unsigned r = 1; r < NUM_GPR; r++) begin
      wr_data[r] = regs_q[r];
      for (int unsigned p = 0; p < NumWr; p++) begin
        if (wr_hit[r][p]) begin
          wr_data[r] = wdata_i[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      for (int unsigned r = 1; r < NUM_GPR; r++) begin
        if (|wr_hit[r]) begin
          regs_q[r] <= wr_data[r];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read ports with write-through
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_read
    for (int unsigned i = 0; i < NumRd; i++) begin
      if (raddr_i[i] == '0) begin
        rdata_o[i] = '0;
      end else begin
        rdata_o[i] = wr_data[raddr_i[i]];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar r = 1; r < NUM_GPR; r++) begin : g_assert
    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_hit[r]))
    else $error("od_regfile: two write ports write x%0d in one cycle", r);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
