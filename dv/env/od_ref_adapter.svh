// od_ref_adapter: the one place where the environment calls the reference model
// (od_ref_pkg::od_ref_model, the C++ model over DPI). It builds the model for the test bench's
// configuration (memory map, interrupt sources, shadow-stack depth), boot address and hart ID,
// loads the program image, steps it and reads state.
// step_dut(rec) steps the model with the design's record of the same instruction: the read data
// the model cannot predict (counters and mip: the value the design read; a core-local load: the
// design's load data; a bus error of an AXI load or fetch: the design's access fault at that
// address) and the asynchronous events (interrupt entry, overflow trap, tail chain), which the
// model checks; event_error() gives the rules those events broke. step(v) is the step
// without a design record (model-only runs): no events, core-local loads read 0. The debug
// predictor reads the halted core's state and applies the debug port's writes through the
// functions at the end.
class od_ref_adapter;

  od_ref_pkg::od_ref_model model;

  // The BIU is at the top level: data accesses and fetches outside the TCMs and the core-local
  // region go to AXI space (the AXI slave agent's memory on the design side). The F extension is
  // part of both shipped configurations (RV32IMFC).
  function new(od_pkg::od_cfg_t c, bit [31:0] boot_addr, bit [31:0] hart_id);
    model = new(c, boot_addr, hart_id, 1'b1, 1'b1, 1'b1);
  endfunction

  // Whole TCMs, zero where the image has no contents, exactly as the design memories
  function void load(od_mem_image img);
    od_pkg::od_region_e regs[3];
    regs = '{od_pkg::REGION_ITCM, od_pkg::REGION_XDTCM, od_pkg::REGION_YDTCM};
    foreach (regs[r]) begin
      for (int unsigned i = 0; i < img.words(regs[r]); i++) begin
        bit [31:0] w;
        bit [31:0] a;
        w = img.word(regs[r], i);
        a = img.base(regs[r]) + (i << 2);
        model.write_word(a, w);
      end
    end
  endfunction

  // Releases the C++ model (before a replacement after reset)
  function void free();
    model.free();
  endfunction

  function od_pkg::od_retire_t step(bit [31:0] dut_csr_rdata);
    return model.step(dut_csr_rdata);
  endfunction

  // The value an unpredictable CSR read returned is the destination write, or, for rd = x0,
  // the CSR value the record reports (a read-only or ignored write reads back the same value).
  /* verilator lint_off UNUSEDSIGNAL */
  // only the fields of the record that the model cannot predict are passed to it
  function od_pkg::od_retire_t step_dut(od_pkg::od_retire_t d);
    bit [31:0] csr_rdata;
    csr_rdata = (d.gpr_we && d.gpr_waddr != 5'd0) ? d.gpr_wdata : d.csr_wdata;
    return model.step_ev(csr_rdata, d.mem[0].rdata, d.intr_before, d.intr_ovf, d.tail_chain,
                         d.intr_id, d.intr_prio, d.trap, d.trap_cause, d.trap_tval);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function string event_error();
    return model.event_error();
  endfunction

  function bit [31:0] csr(bit [11:0] addr);
    return model.get_csr(addr);
  endfunction

  function bit [31:0] gpr(int unsigned idx);
    return model.get_gpr(idx);
  endfunction

  // Debug port (od_dbg_predictor; doc/refmodel.rst, Debug): the halted core's state between two
  // steps, and the debug writes applied to it
  function bit [31:0] fpr(int unsigned idx);
    return model.get_fpr(idx);
  endfunction

  function bit [31:0] next_pc();
    return model.get_pc();
  endfunction

  function bit [7:0] read_byte(bit [31:0] addr);
    return model.read_byte(addr);
  endfunction

  function bit [31:0] mem_read(bit [31:0] addr, bit [1:0] size);
    return model.dbg_mem_read(addr, size);
  endfunction

  function void mem_write(bit [31:0] addr, bit [1:0] size, bit [31:0] v);
    model.dbg_mem_write(addr, size, v);
  endfunction

  function void write_gpr(int unsigned idx, bit [31:0] v);
    model.dbg_write_gpr(idx, v);
  endfunction

  function void write_fpr(int unsigned idx, bit [31:0] v);
    model.set_fpr(idx, v);
  endfunction

  function void write_csr(bit [11:0] addr, bit [31:0] v);
    model.dbg_write_csr(addr, v);
  endfunction

  function void write_pc(bit [31:0] v);
    model.set_pc(v);
  endfunction

  // 0 legal, 1 illegal, 2 either (doc/refmodel.rst, Debug)
  function int unsigned csr_access(bit [11:0] addr, bit write);
    return model.dbg_csr_access(addr, write);
  endfunction

  function bit csr_predicted(bit [11:0] addr);
    return model.dbg_csr_predicted(addr);
  endfunction

endclass
