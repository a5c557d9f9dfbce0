// od_test_dbg_irq_mon: a retire listener for od_test_dbg_irq: counts the records that carry an
// interrupt entry (intr_before, overflow traps included) and keeps the core cycle of the last.
class od_test_dbg_irq_mon extends od_env_pkg::od_retire_listener;

  int unsigned     n_intr;
  /* verilator lint_off UNUSEDSIGNAL */
  // kept for the log of a failing run
  longint unsigned last_cycle;
  bit [31:0]       last_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  function new();
    n_intr = 0;
    last_cycle = 0;
    last_pc = 0;
  endfunction

  virtual function void write(od_env_pkg::od_retire_txn t);
    if (t.rec.intr_before) begin
      n_intr++;
      last_cycle = t.cycle;
      last_pc = t.rec.pc;
    end
  endfunction

endclass
