// tb_od_rst_sync: self-checking test of od_rst_sync written from doc/common.rst. Resets are
// asserted at random points of the clock cycle and held for random lengths. Checks: rst_no falls
// at once (no clock needed), rises on exactly the Stages-th rising edge after rst_ni rose, and
// follows rst_ni directly in test mode.
module tb_od_rst_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Resets = 500
);
  timeunit 1ns; timeprecision 100fs;

  logic clk;
  logic rst_n;
  logic test_mode;
  logic rst_out_n;

  od_rst_sync #(
      .Stages(Stages)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode),
      .rst_no     (rst_out_n)
  );

  // Clock edges sit half a picosecond off the stimulus times.
  initial begin
    clk = 1'b0;
    #0.0005;
    forever #5 clk = ~clk;
  end

  int unsigned errors;

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR %0t: %s", $time, msg);
      end
    end
  endtask

  initial begin
    errors    = 0;
    test_mode = 1'b0;
    rst_n     = 1'b1;
    #0.2;
    rst_n = 1'b0;
    #0.1;
    check(!rst_out_n, "rst_no not low right after rst_ni fell");
    for (int unsigned r = 0; r < Resets; r++) begin
      // Hold the reset for a few cycles, release it at a random point of the cycle.
      repeat ($urandom_range(3)) @(posedge clk);
      unique case ($urandom_range(
          2
      ))
        0:       #1.3;
        1:       #4.2;
        default: #8.8;
      endcase
      rst_n = 1'b1;
      for (int unsigned e = 1; e <= Stages; e++) begin
        check(!rst_out_n, $sformatf("rst_no high %0d edges after release", e - 1));
        @(posedge clk);
        #0.1;
      end
      check(rst_out_n, $sformatf("rst_no low %0d edges after release", Stages));
      // Run, then assert the reset in the middle of a cycle.
      repeat ($urandom_range(4)) @(posedge clk);
      unique case ($urandom_range(
          2
      ))
        0:       #0.7;
        1:       #5.0;
        default: #9.1;
      endcase
      rst_n = 1'b0;
      #0.1;
      check(!rst_out_n, "rst_no not low right after rst_ni fell");
    end
    // Test mode: rst_no follows rst_ni with no clock edge in between.
    test_mode = 1'b1;
    for (int unsigned i = 0; i < 20; i++) begin
      #1.7;
      rst_n = ~rst_n;
      #0.1;
      check(rst_out_n == rst_n, "test-mode bypass does not follow rst_ni");
    end
    $display("tb_od_rst_sync Stages=%0d: %0d reset cycles", Stages, Resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
