// tb_od_arb_rr: self-checking test of od_arb_rr against a pointer model written from
// doc/common.rst: the high group is the requests at or above the pointer, the lowest-indexed
// request of the high group wins, else the lowest-indexed request; an accepted grant moves the
// pointer to the winner plus one. Phases: requests held until granted (valid/ready requesters),
// then requests that also drop at random, with random ready and a reset under traffic. The wait
// of every held request is measured in accepted grants to others and must stay within N-1.
// od_arb_props runs beside the arbiter with its concurrent assertions.
module tb_od_arb_rr #(
    parameter int unsigned N      = 4,
    parameter int unsigned Cycles = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1;

  logic            clk;
  logic            rst_n;
  logic [   N-1:0] req;
  logic            ready;
  logic [   N-1:0] gnt;
  logic [IdxW-1:0] idx;

  od_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .ready_i(ready),
      .gnt_o  (gnt),
      .idx_o  (idx)
  );

  od_arb_props #(
      .N         (N),
      .RoundRobin(1'b1)
  ) u_props (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .ready_i(ready),
      .gnt_o  (gnt),
      .idx_o  (idx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  int unsigned         ptr;
  int unsigned         errors;
  int unsigned         accepted;
  int unsigned         wait_cnt                                   [N];
  int unsigned         max_wait;
  logic        [N-1:0] done;  // grant accepted at the coming edge

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR %0t: %s", $time, msg);
      end
    end
  endtask

  function automatic int model_winner(logic [N-1:0] r);
    for (int unsigned i = ptr; i < N; i++) begin
      if (r[i]) begin
        return int'(i);
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (r[i]) begin
        return int'(i);
      end
    end
    return -1;
  endfunction

  task automatic step_model();
    int w;
    w = model_winner(req);
    if (w < 0) begin
      check(gnt == '0, $sformatf("grant %b without requests", gnt));
    end else begin
      check(gnt == (N'(1) << w), $sformatf(
            "req %b ptr %0d: grant %b, expected index %0d", req, ptr, gnt, w));
      check(32'(idx) == w, $sformatf("idx %0d, expected %0d", idx, w));
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (!req[i] || (ready && (w == int'(i)))) begin
        wait_cnt[i] = 0;
      end else if (ready && (w >= 0)) begin
        wait_cnt[i]++;
        if (wait_cnt[i] > max_wait) begin
          max_wait = wait_cnt[i];
        end
      end
    end
    if (ready && (w >= 0)) begin
      ptr = 32'(w) + 1;
      accepted++;
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Stimulus
  // -----------------------------------------------------------------------------------------------
  initial begin
    errors   = 0;
    accepted = 0;
    max_wait = 0;
    ptr      = 0;
    for (int unsigned i = 0; i < N; i++) begin
      wait_cnt[i] = 0;
    end
    rst_n = 1'b0;
    req   = '0;
    done  = '0;
    ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      if (c == Cycles / 2) begin
        rst_n = 1'b0;
        ptr   = 0;
        req   = '0;
        done  = '0;
        for (int unsigned i = 0; i < N; i++) begin
          wait_cnt[i] = 0;
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
      // The grant accepted at the last edge clears its held request.
      req = req & ~done;
      for (int unsigned i = 0; i < N; i++) begin
        if (c < Cycles / 2) begin
          // Held requests: a request stays until its grant is accepted.
          if (!req[i]) begin
            req[i] = ($urandom_range(99) < 50);
          end
        end else begin
          req[i] = ($urandom_range(99) < 60);
        end
      end
      ready = ($urandom_range(99) < 70);
      #1;
      step_model();
      done = ready ? gnt : '0;
    end

    check(max_wait <= N - 1, $sformatf("a held request waited %0d accepted grants", max_wait));
    $display("tb_od_arb_rr N=%0d: %0d accepted grants, longest wait %0d grants (bound %0d)", N,
             accepted, max_wait, N - 1);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
