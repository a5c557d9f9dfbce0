// tb_od_arb_fixed: self-checking test of od_arb_fixed against a scan model written from
// doc/common.rst (the lowest-indexed request wins, idx_o is its index, any_o is set with any
// request). Every request vector is applied for N up to 12, random vectors of several densities
// otherwise. od_arb_props runs beside the arbiter with its concurrent assertions (sampled on a
// testbench clock; the arbiter itself has none).
module tb_od_arb_fixed #(
    parameter int unsigned N       = 4,
    parameter int unsigned Vectors = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1;
  // Number of inputs applied in the exhaustive case
  localparam int unsigned NumAll = (N <= 12) ? (1 << N) : 1;

  logic            clk;
  logic            rst_n;
  logic [   N-1:0] req;
  logic [   N-1:0] gnt;
  logic [IdxW-1:0] idx;
  logic            any;

  od_arb_fixed #(
      .N(N)
  ) u_dut (
      .req_i(req),
      .gnt_o(gnt),
      .idx_o(idx),
      .any_o(any)
  );

  od_arb_props #(
      .N         (N),
      .RoundRobin(1'b0)
  ) u_props (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .ready_i(1'b0),
      .gnt_o  (gnt),
      .idx_o  (idx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  int unsigned applied;

  task automatic check_vector(input logic [N-1:0] r);
    int w;
    req = r;
    #1;
    w = -1;
    for (int unsigned i = 0; i < N; i++) begin
      if (r[i] && (w < 0)) begin
        w = int'(i);
      end
    end
    applied++;
    if (w < 0) begin
      if ((gnt != '0) || any) begin
        errors++;
        $display("ERROR: req %b: grant %b any %b, expected none", r, gnt, any);
      end
    end else if ((gnt != (N'(1) << w)) || (32'(idx) != w) || !any) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR: req %b: grant %b idx %0d any %b, expected index %0d", r, gnt, idx, any, w);
      end
    end
    @(negedge clk);
  endtask

  initial begin
    errors  = 0;
    applied = 0;
    rst_n   = 1'b0;
    req     = '0;
    @(negedge clk);
    rst_n = 1'b1;
    if (N <= 12) begin
      for (int unsigned v = 0; v < NumAll; v++) begin
        check_vector(N'(v));
      end
    end else begin
      for (int unsigned v = 0; v < Vectors; v++) begin
        logic [N-1:0] r;
        for (int unsigned i = 0; i < N; i++) begin
          r[i] = ($urandom_range(99) < (v % 4 == 0 ? 3 : (v % 4 == 1 ? 10 : 50)));
        end
        check_vector(r);
      end
    end
    $display("tb_od_arb_fixed N=%0d: %0d request vectors", N, applied);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
