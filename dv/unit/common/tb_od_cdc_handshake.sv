// tb_od_cdc_handshake: self-checking test of od_cdc_handshake with two unrelated clocks.
// Every word taken on the source side must arrive once, in order and unchanged, on the
// destination side. Phases: random source valid (held until taken) and random destination ready,
// a reset of both domains under traffic, then both sides always ready to measure the transfer
// period, which doc/common.rst bounds by SyncStages + 2 cycles of each clock per word.
// Each side is driven just after the falling edge of its own clock and its handshake is decided
// from values that only its own rising edge changes.
module tb_od_cdc_handshake #(
    parameter real         SrcPeriod = 10.0,  // ns
    parameter real         DstPeriod = 2.5,   // ns
    parameter int unsigned Words     = 3000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DataW = 24;
  localparam int unsigned SyncStages = 2;

  logic             clk_src;
  logic             rst_src_n;
  logic             src_valid;
  logic             src_ready;
  logic [DataW-1:0] src_data;
  logic             clk_dst;
  logic             rst_dst_n;
  logic             dst_valid;
  logic             dst_ready;
  logic [DataW-1:0] dst_data;

  od_cdc_handshake #(
      .T         (logic [DataW-1:0]),
      .SyncStages(SyncStages)
  ) u_dut (
      .clk_src_i  (clk_src),
      .rst_src_ni (rst_src_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .clk_dst_i  (clk_dst),
      .rst_dst_ni (rst_dst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
  );

  // Unrelated clocks: different periods and a start offset that is not a multiple of either.
  initial begin
    clk_src = 1'b0;
    #(SrcPeriod * 0.37);
    forever #(SrcPeriod / 2.0) clk_src = ~clk_src;
  end

  initial begin
    clk_dst = 1'b0;
    #(DstPeriod * 0.81);
    forever #(DstPeriod / 2.0) clk_dst = ~clk_dst;
  end

  // -----------------------------------------------------------------------------------------------
  // Scoreboard
  // -----------------------------------------------------------------------------------------------
  logic        [DataW-1:0] sent_q                                                      [$];
  int unsigned             errors;
  int unsigned             sent;
  int unsigned             received;
  bit                      random_phase;  // random valid/ready; else both always ready
  bit                      in_reset;  // both sides idle, words in flight discarded
  bit                      src_stop;  // the source offers no new words
  logic        [DataW-1:0] next_word;

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR %0t: %s", $time, msg);
      end
    end
  endtask

  // Source side: keeps a presented word until it is taken.
  initial begin
    src_valid = 1'b0;
    src_data  = '0;
    forever begin
      @(negedge clk_src);
      #(SrcPeriod * 0.1);
      if (in_reset || (src_stop && !src_valid)) begin
        src_valid = 1'b0;
      end else begin
        if (!src_valid) begin
          src_valid = random_phase ? ($urandom_range(99) < 50) : 1'b1;
          src_data  = next_word;
        end
        if (src_valid && src_ready) begin
          sent_q.push_back(src_data);
          sent++;
          next_word = next_word * 5 + 24'h3a7;
          // The word leaves at the coming edge; a new one may follow after it.
          @(posedge clk_src);
          #(SrcPeriod * 0.1);
          src_valid = 1'b0;
        end
      end
    end
  end

  // Destination side: random ready, checks each word taken.
  initial begin
    dst_ready = 1'b0;
    forever begin
      @(negedge clk_dst);
      #(DstPeriod * 0.1);
      dst_ready = random_phase ? ($urandom_range(99) < 40) : 1'b1;
      if (!in_reset && dst_valid && dst_ready) begin
        check(sent_q.size() > 0, "word received that was never sent");
        if (sent_q.size() > 0) begin
          check(dst_data == sent_q[0], $sformatf("received %h, expected %h", dst_data, sent_q[0]));
          void'(sent_q.pop_front());
        end
        received++;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Sequence
  // -----------------------------------------------------------------------------------------------
  real         t_start;
  real         t_word;
  real         t_bound;
  int unsigned rx_start;

  initial begin
    errors       = 0;
    sent         = 0;
    received     = 0;
    next_word    = 24'h000001;
    random_phase = 1'b1;
    in_reset     = 1'b1;
    src_stop     = 1'b0;
    rst_src_n    = 1'b0;
    rst_dst_n    = 1'b0;
    #(3.0 * (SrcPeriod + DstPeriod));
    rst_src_n = 1'b1;
    rst_dst_n = 1'b1;
    in_reset  = 1'b0;

    // Random traffic, then a reset of both domains under traffic.
    wait (received >= Words / 2);
    #(SrcPeriod * 1.3);
    in_reset  = 1'b1;
    rst_src_n = 1'b0;
    rst_dst_n = 1'b0;
    #(2.0 * (SrcPeriod + DstPeriod));
    sent_q.delete();
    rst_src_n = 1'b1;
    #(DstPeriod * 0.6);
    rst_dst_n = 1'b1;
    #(2.0 * (SrcPeriod + DstPeriod));
    in_reset = 1'b0;
    wait (received >= Words);

    // Both sides always ready: measure the period per word.
    random_phase = 1'b0;
    #(10.0 * (SrcPeriod + DstPeriod));
    rx_start = received;
    t_start  = $realtime;
    wait (received >= rx_start + 200);
    t_word  = ($realtime - t_start) / 200.0;
    t_bound = real'(SyncStages + 2) * (SrcPeriod + DstPeriod);
    check(t_word <= t_bound, $sformatf("%0.2f ns per word, bound %0.2f ns", t_word, t_bound));
    // Let words in flight arrive, then everything sent must have been received.
    random_phase = 1'b1;
    src_stop     = 1'b1;
    #(40.0 * (SrcPeriod + DstPeriod));
    check(sent_q.size() == 0, $sformatf("%0d words sent but not received", sent_q.size()));
    $display("tb_od_cdc_handshake src %0.2f ns dst %0.2f ns: %0d words, %0.2f ns per word",
             SrcPeriod, DstPeriod, received, t_word);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
