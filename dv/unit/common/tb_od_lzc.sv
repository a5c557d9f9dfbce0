// tb_od_lzc: self-checking test of od_lzc against a scan model written from doc/common.rst
// (leading or trailing zero count, empty_o for a zero input, cnt_o all ones when empty). Every
// input is applied for Width up to 12; otherwise random inputs with one, few or many set bits.
module tb_od_lzc #(
    parameter int unsigned Width    = 8,
    parameter bit          Trailing = 1'b0,
    parameter int unsigned Vectors  = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CntW = (Width > 1) ? unsigned'($clog2(Width)) : 32'd1;
  // Number of inputs applied in the exhaustive case
  localparam int unsigned NumAll = (Width <= 12) ? (1 << Width) : 1;

  logic [Width-1:0] in;
  logic [ CntW-1:0] cnt;
  logic             empty;

  od_lzc #(
      .Width   (Width),
      .Trailing(Trailing)
  ) u_dut (
      .in_i   (in),
      .cnt_o  (cnt),
      .empty_o(empty)
  );

  int unsigned errors;
  int unsigned applied;

  task automatic check_vector(input logic [Width-1:0] v);
    int unsigned expected;
    bit          found;
    in = v;
    #1;
    expected = 0;
    found    = 1'b0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (!found) begin
        if (v[Trailing?i : Width-1-i]) begin
          found = 1'b1;
        end else begin
          expected++;
        end
      end
    end
    applied++;
    if (!found) begin
      if (!empty || (cnt != '1)) begin
        errors++;
        $display("ERROR: in 0: empty %b cnt %0d, expected empty, all ones", empty, cnt);
      end
    end else if (empty || (32'(cnt) != expected)) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR: in %h: cnt %0d empty %b, expected %0d", v, cnt, empty, expected);
      end
    end
    #1;
  endtask

  initial begin
    errors  = 0;
    applied = 0;
    if (Width <= 12) begin
      for (int unsigned v = 0; v < NumAll; v++) begin
        check_vector(Width'(v));
      end
    end else begin
      check_vector('0);
      for (int unsigned i = 0; i < Width; i++) begin
        check_vector(Width'(1) << i);
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        logic [Width-1:0] r;
        for (int unsigned i = 0; i < Width; i++) begin
          r[i] = ($urandom_range(99) < (v % 3 == 0 ? 2 : (v % 3 == 1 ? 10 : 50)));
        end
        check_vector(r);
      end
    end
    $display("tb_od_lzc Width=%0d Trailing=%0d: %0d vectors", Width, Trailing, applied);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
