// od_trace_sink: agent of the trace port of od_dsp_top (doc/trace.rst, Sinks): trace_o (valid,
// 64-bit data) and trace_ready_i. It samples on the bus agents' strobe (just before each rising
// core clock edge) and takes a word when valid and ready are both high; it drives ready after
// the falling edge. ready_pct (0 to 100) is the chance of ready in each cycle; with blocked set
// ready stays low (the funnel never takes a word); block_at/block_len hold it low for a window
// of cycles counted from the release of reset. Every word taken goes to the queue words, in
// order; bytes of the stream are data[8j+7:8j], byte 0 first.
class od_trace_sink;

  virtual od_tb_if  vif;
  int unsigned      ready_pct;
  bit               blocked;
  longint unsigned  block_at;
  longint unsigned  block_len;
  bit [63:0]        words[$];
  longint unsigned  cycle;
  longint unsigned  last_valid_cycle;
  longint unsigned  blocked_cycles;
  bit               running;

  function new(virtual od_tb_if v);
    vif = v;
    ready_pct = 100;
    blocked = 1'b0;
    block_at = 0;
    block_len = 0;
    cycle = 0;
    last_valid_cycle = 0;
    blocked_cycles = 0;
    running = 1'b0;
  endfunction

  local function bit ready_now();
    if (blocked) return 1'b0;
    if (block_len != 0 && cycle >= block_at && cycle < block_at + block_len) return 1'b0;
    if (ready_pct >= 100) return 1'b1;
    return $urandom_range(99) < ready_pct;
  endfunction

  task run();
    running = 1'b1;
    fork
      forever begin
        @(posedge vif.smp);
        if (vif.rst_n !== 1'b1) begin
          words.delete();   // a reset starts the stream again
          continue;
        end
        if (vif.trace.valid === 1'b1) begin
          last_valid_cycle = cycle;
          if (vif.trace_ready === 1'b1) words.push_back(vif.trace.data);
        end
      end
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          vif.trace_ready <= 1'b1;
          continue;
        end
        cycle++;
        begin
          bit r;
          r = ready_now();
          vif.trace_ready <= r;
          if (!r) blocked_cycles++;
        end
      end
    join_none
  endtask

  // Ends every back-pressure (the funnel takes every word from now on)
  function void release_port();
    blocked = 1'b0;
    block_len = 0;
    ready_pct = 100;
  endfunction

  // Waits until the port has shown no valid word for `quiet` cycles (at most `limit` cycles)
  task drain(int unsigned quiet, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (cycle - last_valid_cycle < 64'(quiet) && cycle - start < 64'(limit)) @(negedge vif.clk);
  endtask

endclass
