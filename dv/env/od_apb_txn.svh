// od_apb_txn: one APB4 transfer of the debug port. The driver takes addr, write, wdata, strb
// and prot from it; the monitor fills in rdata, slverr and the timing of a completed transfer:
// t_start is the debug-clock cycle of the setup phase, t_end the cycle in which PREADY was
// sampled high (both counted by the monitor from the start of the simulation), core_cycle_end
// the core cycle counter of the environment (the retire monitor's, from the release of reset)
// when the transfer completed. The access phase therefore lasted t_end - t_start debug cycles.
class od_apb_txn;

  // fields set and read by the driver, monitor and callers through handles
  /* verilator lint_off UNDRIVEN */
  bit [15:0]       addr;
  bit              write;
  bit [31:0]       wdata;
  /* verilator lint_on UNDRIVEN */
  bit [3:0]        strb;       // set here (4'hF), by the caller or by the driver (reads: 0)
  // fields set and read by the driver, monitor and callers through handles
  /* verilator lint_off UNDRIVEN */
  bit [2:0]        prot;
  bit [31:0]       rdata;
  bit              slverr;
  longint unsigned t_start;
  longint unsigned t_end;
  longint unsigned core_cycle_end;
  /* verilator lint_on UNDRIVEN */
  // fields set and read by the driver, monitor and callers through handles
  /* verilator lint_off UNUSEDSIGNAL */
  bit              in_reset;   // the debug reset was asserted during the transfer
  bit              done;       // set by the driver when the transfer has completed
  /* verilator lint_on UNUSEDSIGNAL */

  function new();
    strb = 4'hF;
  endfunction

  // Access-phase length in debug cycles, the completing cycle included
  function longint unsigned latency();
    return t_end - t_start;
  endfunction

  function string sprint();
    return $sformatf("APB %s %04h %s %08h strb %h prot %0d%s  [dbg %0d..%0d, %0d cycles; core %0d]",
                     write ? "W" : "R", addr, write ? "<-" : "->", write ? wdata : rdata, strb,
                     prot, slverr ? " PSLVERR" : "", t_start, t_end, latency(), core_cycle_end);
  endfunction

endclass
