// od_ref_adapter: the one place where the environment calls the reference model
// (od_ref_pkg::od_ref_model, the C++ model over DPI). It builds the model for the test bench's
// configuration, boot address and hart ID, loads the program image, steps it and reads state.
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

  function bit [31:0] csr(bit [11:0] addr);
    return model.get_csr(addr);
  endfunction

  function bit [31:0] gpr(int unsigned idx);
    return model.get_gpr(idx);
  endfunction

endclass
