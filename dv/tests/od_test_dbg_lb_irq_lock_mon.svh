// od_test_dbg_lb_irq_lock_mon: a retire listener for od_test_dbg_lb_irq_lock. Between two
// clear() calls it records the interrupt entries (records with intr_before): their number, the
// entered source, the line of the handler's first instruction and the lines of the handler's
// first NHandler instructions (up to its MRET), and the instruction that retired last before
// the first entry (its PC, cycle and whether it was a load from AXI space), and the cycle of
// the last command to the interrupt agent before that entry (CSRW mscratch, t6: the pulse that
// raised the request).
class od_test_dbg_lb_irq_lock_mon extends od_env_pkg::od_retire_listener;

  localparam int unsigned NHandler = 4;
  localparam bit [31:0] CsrwMscratchT6 = 32'h340f_9073;
  localparam bit [31:0] MretRaw = 32'h3020_0073;
  localparam bit [31:0] AxiBase = 32'h8000_0000;

  int unsigned     n_entries;
  bit [6:0]        entry_id;
  bit [28:0]       entry_line;
  bit              hlines[bit [28:0]];
  int unsigned     n_handler;
  bit [31:0]       old_pc;
  longint unsigned old_cycle;
  bit              old_axi_load;
  longint unsigned pend_cycle;
  longint unsigned cmd_cycle;
  bit              prev_valid;
  bit [31:0]       prev_pc;
  longint unsigned prev_cycle;
  bit              prev_axi_load;

  function new();
    clear();
  endfunction

  function void clear();
    n_entries = 0;
    entry_id = '0;
    entry_line = '0;
    hlines.delete();
    n_handler = 0;
    old_pc = '0;
    old_cycle = 0;
    old_axi_load = 1'b0;
    pend_cycle = 0;
    cmd_cycle = 0;
    prev_valid = 1'b0;
    prev_pc = '0;
    prev_cycle = 0;
    prev_axi_load = 1'b0;
  endfunction

  virtual function void write(od_env_pkg::od_retire_txn t);
    bit [28:0] l;
    if (t.rec.intr_before) begin
      if (n_entries == 0) begin
        entry_id = t.rec.intr_id;
        entry_line = t.rec.pc[31:3];
        old_pc = prev_valid ? prev_pc : '0;
        old_cycle = prev_cycle;
        old_axi_load = prev_valid && prev_axi_load;
        pend_cycle = cmd_cycle;
        n_handler = 0;
      end
      n_entries++;
    end
    if (t.rec.trap) return;
    if (n_entries == 1 && n_handler < NHandler) begin
      l = t.rec.pc[31:3];
      hlines[l] = 1'b1;
      if (!t.rec.rvc && t.rec.pc[2:1] == 2'd3) hlines[l+1] = 1'b1;
      n_handler = (!t.rec.rvc && t.rec.raw == MretRaw) ? NHandler : n_handler + 1;
    end
    if (!t.rec.rvc && t.rec.raw == CsrwMscratchT6) cmd_cycle = t.cycle;
    prev_valid = 1'b1;
    prev_pc = t.rec.pc;
    prev_cycle = t.cycle;
    prev_axi_load = t.rec.mem[0].kind == od_pkg::MEMK_LOAD && !t.rec.pred_off &&
                    t.rec.mem[0].addr >= AxiBase;
  endfunction

endclass
