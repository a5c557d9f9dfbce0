// tb_od_clk_gate: self-checking test of od_clk_gate written from doc/common.rst. The enables
// change at random times, also while the clock is high. Checks: clk_o is high only while clk_i is
// high, every clk_o pulse is a whole clk_i high phase (no cut or extended pulse), and clk_o pulses
// exactly in the cycles whose enable (en_i or test_en_i) was set before the rising edge.
module tb_od_clk_gate #(
    parameter int unsigned Cycles = 5000
);
  timeunit 1ns; timeprecision 100fs;

  localparam real Period = 10.0;

  logic clk;
  logic en;
  logic test_en;
  logic clk_gated;

  od_clk_gate u_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  int unsigned errors;
  int unsigned expected_pulses;
  int unsigned pulses;
  realtime     t_rise;
  bit          en_at_edge;

  // Clock edges sit half a picosecond off the enable changes (whole picoseconds), so an enable
  // never changes in the same instant as an edge.
  initial begin
    clk = 1'b0;
    #0.0005;
    forever #(Period / 2.0) clk = ~clk;
  end

  // Enable seen at each rising edge of clk_i (the latch closes there).
  initial begin
    forever begin
      @(posedge clk);
      en_at_edge = en | test_en;
      if (en_at_edge) begin
        expected_pulses++;
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk_gated);
      t_rise = $realtime;
      pulses++;
      if (!clk) begin
        errors++;
        $display("ERROR %0t: clk_o rose while clk_i is low", $time);
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk_gated);
      if ((($realtime - t_rise) < Period / 2.0 - 0.001) ||
          (($realtime - t_rise) > Period / 2.0 + 0.001)) begin
        errors++;
        $display("ERROR %0t: clk_o pulse of %0.3f ns", $time, $realtime - t_rise);
      end
    end
  end

  // Enable changes: just before edges, just after edges and in the middle of both phases.
  initial begin
    errors          = 0;
    pulses          = 0;
    expected_pulses = 0;
    en              = 1'b0;
    test_en         = 1'b0;
    for (int unsigned c = 0; c < Cycles; c++) begin
      unique case ($urandom_range(
          4
      ))
        0:       #0.2;
        1:       #2.6;
        2:       #4.9;
        3:       #5.1;
        default: #7.3;
      endcase
      en      = ($urandom_range(99) < 50);
      test_en = ($urandom_range(99) < 10);
      if (clk_gated && !clk) begin
        errors++;
        $display("ERROR %0t: clk_o high while clk_i is low", $time);
      end
    end
    en      = 1'b0;
    test_en = 1'b0;
    #(3.0 * Period);
    if (pulses != expected_pulses) begin
      errors++;
      $display("ERROR: %0d gated pulses, expected %0d", pulses, expected_pulses);
    end
    $display("tb_od_clk_gate: %0d gated pulses", pulses);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
