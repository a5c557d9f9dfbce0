// tb_od_sync: self-checking test of od_sync written from doc/common.rst. A Width-bit input changes
// at random points of the clock cycle; q_o must equal the input sampled Stages rising edges
// earlier, and the reset value during reset (also after a reset under traffic).
module tb_od_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Cycles = 5000
);
  timeunit 1ns; timeprecision 100fs;

  localparam int unsigned Width = 5;
  localparam logic [Width-1:0] ResetValue = 5'b10110;

  logic             clk;
  logic             rst_n;
  logic [Width-1:0] d;
  logic [Width-1:0] q;

  od_sync #(
      .Stages    (Stages),
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
  );

  // Clock edges sit half a picosecond off the stimulus times.
  initial begin
    clk = 1'b0;
    #0.0005;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  logic [Width-1:0] hist[$];  // input sampled at each rising edge out of reset, newest last

  // Input changes at random points of the cycle.
  initial begin
    d = '0;
    forever begin
      unique case ($urandom_range(
          3
      ))
        0:       #1.1;
        1:       #3.9;
        2:       #6.2;
        default: #12.7;
      endcase
      d = Width'($urandom_range((1 << Width) - 1));
    end
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    #0.3;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      if (c == 10 || c == Cycles / 2) begin
        rst_n = 1'b0;
        hist.delete();
      end else if (c == 13 || c == Cycles / 2 + 3) begin
        rst_n = 1'b1;
      end
      #0.1;
      if (!rst_n) begin
        if (q !== ResetValue) begin
          errors++;
          $display("ERROR %0t: q %b during reset, expected %b", $time, q, ResetValue);
        end
      end else begin
        // The edge just passed shifted in the input sampled at it.
        hist.push_back(d_at_edge);
        if (hist.size() > Stages) begin
          void'(hist.pop_front());
        end
        if ((hist.size() == Stages) && (q !== hist[0])) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR %0t: q %b, expected %b", $time, q, hist[0]);
          end
        end
      end
    end
    $display("tb_od_sync Stages=%0d: %0d cycles", Stages, Cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // Input value at each rising edge (stimulus never changes at an edge).
  logic [Width-1:0] d_at_edge;
  initial begin
    forever begin
      @(posedge clk);
      d_at_edge = d;
    end
  end

endmodule
