// od_test_irq_reset: reset under interrupt traffic. As od_test_reset (the program runs for
// +reset_at cycles, rst_ni is asserted mid-cycle with instructions and interrupts in flight, the
// program reruns from the boot address), with the interrupt agent required; its storm
// (+irq_storm=MEAN and the pin masks) keeps running across the reset, and the controller checker
// and the latency monitor restart with the design. The test needs at least +irq_min_entries
// entries over both runs.
class od_test_irq_reset extends od_test_reset;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  virtual task body();
    int unsigned n;
    env.irq.required = 1'b1;
    super.body();
    // the monitor's counts run over both runs (a reset clears its queues, not its counts)
    if ($value$plusargs("irq_min_entries=%d", n) && env.irq.mon.n_entry < n) begin
      env.st.fail("test", $sformatf("%0d interrupt entries measured, the test needs at least %0d",
                                    env.irq.mon.n_entry, n));
    end
  endtask

endclass
