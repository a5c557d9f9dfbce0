// tb_od_fifo: self-checking test of od_fifo against a queue model written from doc/common.rst.
// Phases: random traffic with backpressure and flushes, a reset under traffic, and a throughput
// measurement with both sides always ready. The producer keeps a presented word until it is
// taken. od_fifo_props runs beside the FIFO with its concurrent assertions. Inputs are driven on
// the falling edge; the handshakes of the next rising edge are evaluated just after.
module tb_od_fifo #(
    parameter int unsigned Depth       = 4,
    parameter bit          FallThrough = 1'b0,
    parameter int unsigned Cycles      = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DataW = 16;
  localparam int unsigned CntW = unsigned'($clog2(Depth + 1));

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             in_valid;
  logic             in_ready;
  logic [DataW-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [DataW-1:0] out_data;
  logic [ CntW-1:0] count;
  logic             track;

  od_fifo #(
      .Depth      (Depth),
      .T          (logic [DataW-1:0]),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  od_fifo_props #(
      .Depth      (Depth),
      .DataW      (DataW),
      .FallThrough(FallThrough)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count),
      .track_i    (track)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // -----------------------------------------------------------------------------------------------
  // Model and checks
  // -----------------------------------------------------------------------------------------------
  logic        [DataW-1:0] model_q   [$];
  int unsigned             errors;
  int unsigned             pushes;
  int unsigned             pops;
  logic        [DataW-1:0] next_word;

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR %0t: %s", $time, msg);
      end
    end
  endtask

  // Evaluate the handshakes that the coming rising edge performs and update the model.
  task automatic step_model();
    bit push;
    bit pop;
    push = in_valid && in_ready;
    pop  = out_valid && out_ready;
    check(count == CntW'(model_q.size()), $sformatf("count %0d, model %0d", count, model_q.size()));
    check(in_ready == (model_q.size() < Depth), "in_ready differs from not-full");
    if (FallThrough) begin
      check(out_valid == ((model_q.size() > 0) || in_valid), "out_valid wrong (fall-through)");
    end else begin
      check(out_valid == (model_q.size() > 0), "out_valid wrong");
    end
    if (push) begin
      model_q.push_back(in_data);
      pushes++;
    end
    if (pop) begin
      check(model_q.size() > 0, "pop from an empty model");
      if (model_q.size() > 0) begin
        check(out_data == model_q[0], $sformatf("out_data %h, expected %h", out_data, model_q[0]));
        void'(model_q.pop_front());
      end
      pops++;
    end
    if (flush) begin
      model_q.delete();
    end
  endtask

  // Producer: keeps a presented word until it is taken (or a flush/reset discards the FIFO).
  task automatic drive_producer(input int unsigned valid_pct);
    if (!in_valid || in_ready) begin
      in_valid = ($urandom_range(99) < valid_pct);
      in_data  = next_word;
      if (in_valid) begin
        next_word = next_word + 1'b1;
      end
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Stimulus
  // -----------------------------------------------------------------------------------------------
  int unsigned tp_pops;
  int unsigned tp_expected;

  initial begin
    errors    = 0;
    pushes    = 0;
    pops      = 0;
    next_word = '0;
    rst_n     = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    track     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic with backpressure and occasional flushes; a reset under traffic halfway.
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      if (c == Cycles / 2) begin
        rst_n = 1'b0;
        model_q.delete();
        in_valid = 1'b0;
        #2;
        check(count == '0, "count not cleared by reset");
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive_producer((c % 4000 < 2000) ? 70 : 30);
      out_ready = ($urandom_range(99) < ((c % 3000 < 1500) ? 40 : 80));
      flush     = ($urandom_range(999) < 5);
      track     = ($urandom_range(99) < 20);
      #1;
      step_model();
    end

    // Drain, then measure throughput with both sides always ready.
    @(negedge clk);
    flush    = 1'b1;
    in_valid = 1'b0;
    #1;
    step_model();
    @(negedge clk);
    flush     = 1'b0;
    out_ready = 1'b1;
    tp_pops   = pops;
    for (int unsigned c = 0; c < 200; c++) begin
      in_valid = 1'b1;
      in_data  = next_word;
      #1;
      if (in_ready) begin
        next_word = next_word + 1'b1;
      end
      step_model();
      @(negedge clk);
    end
    tp_pops     = pops - tp_pops;
    // Depth 1 without fall-through alternates fill and drain: one word every two cycles.
    tp_expected = (Depth == 1 && !FallThrough) ? 99 : 198;
    check(tp_pops >= tp_expected, $sformatf(
          "throughput %0d words in 200 cycles, expected at least %0d", tp_pops, tp_expected));
    $display("tb_od_fifo Depth=%0d FallThrough=%0d: %0d pushes, %0d pops, %0d/200 at full rate",
             Depth, FallThrough, pushes, pops, tp_pops);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
