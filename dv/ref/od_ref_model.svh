// od_ref_model: handle on one C++ reference-model hart (included by od_ref_pkg).
// step_ev() executes the next instruction in program order, after the interrupt entry the
// design reports, and returns its od_pkg::od_retire_t record, filled per the field comments of
// od_pkg; event_error() then names every rule the design's events broke. step() is the same
// without events. The remaining methods load memory, read state for end-of-test dumps and set
// initial state.
class od_ref_model;
  local chandle h;

  // Memory map, interrupt sources, shadow-stack depth and PMP entries (pmp_regions) from the
  // configuration; boot_pc and hart_id as sampled at reset. has_fpu enables the F extension;
  // axi_data / axi_fetch let loads/stores / fetch reach AXI space (access faults otherwise).
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the memory-map, interrupt and pmp_regions fields of the configuration are architectural.
  function new(od_pkg::od_cfg_t cfg, logic [31:0] boot_pc, logic [31:0] hart_id, bit has_fpu = 1'b0,
               bit axi_data = 1'b0, bit axi_fetch = 1'b0);
    int unsigned opt_fpu;
    int unsigned opt_axi_data;
    int unsigned opt_axi_fetch;
    opt_fpu = 32'(has_fpu);
    opt_axi_data = 32'(axi_data);
    opt_axi_fetch = 32'(axi_fetch);
    h = od_ref_new_cfg(
        cfg.itcm_base,
        cfg.itcm_bytes,
        cfg.xdtcm_base,
        cfg.xdtcm_bytes,
        cfg.ydtcm_base,
        cfg.ydtcm_bytes,
        cfg.periph_base,
        cfg.periph_bytes,
        boot_pc,
        hart_id,
        opt_fpu,
        opt_axi_data,
        opt_axi_fetch,
        cfg.irq_sources,
        cfg.shadow_depth
    );
    if (h == null) begin
      $fatal(1, "od_ref_model: configuration violates od_cfg_check()");
    end
    if (od_ref_set_pmp_regions(h, cfg.pmp_regions) == 0) begin
      $fatal(1, "od_ref_model: pmp_regions %0d is not 1 to 16", cfg.pmp_regions);
    end
    od_ref_set_trace_ram(h, cfg.trace_ram_bytes);
    od_ref_set_icache(h, cfg.icache_bytes);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Releases the C++ object; the handle must not be used afterwards.
  function void free();
    od_ref_free(h);
    h = null;
  endfunction

  function void write_byte(logic [31:0] addr, logic [7:0] data);
    od_ref_write_byte(h, addr, {24'd0, data});
  endfunction

  function logic [7:0] read_byte(logic [31:0] addr);
    return 8'(od_ref_read_byte(h, addr));
  endfunction

  // Little-endian word write (program and data loading).
  function void write_word(logic [31:0] addr, logic [31:0] data);
    for (int unsigned i = 0; i < 4; i++) begin
      od_ref_write_byte(h, addr + i, {24'd0, data[8*i+:8]});
    end
  endfunction

  // Executes the next instruction in program order and returns its retire record.
  // dut_csr_rdata: the value the design read if the instruction reads cycle, mcycle or an
  // event counter (either half); ignored otherwise.
  function od_pkg::od_retire_t step(input int unsigned dut_csr_rdata);
    od_ref_step(h, dut_csr_rdata);
    return record();
  endfunction

  // Executes the next instruction with the design's view of it: dut_csr_rdata as for step();
  // load_rdata, the design's load data of a core-local load; intr_before/intr_ovf with intr_id
  // and intr_prio, the interrupt entry (or overflow trap) before the instruction; tail_chain, the
  // chain of an MRET into intr_id. The events are checked against the model's state. dut_trap
  // with dut_cause and dut_tval: the design's trap, taken by the model only for a bus error of
  // a load or fetch in AXI space at that address.
  function od_pkg::od_retire_t step_ev(input int unsigned dut_csr_rdata,
                                       input int unsigned load_rdata, input bit intr_before,
                                       input bit intr_ovf, input bit tail_chain,
                                       input logic [6:0] intr_id, input logic [3:0] intr_prio,
                                       input bit dut_trap = 1'b0,
                                       input logic [5:0] dut_cause = '0,
                                       input logic [31:0] dut_tval = '0);
    int unsigned ev;
    int unsigned tr;
    ev = {29'd0, tail_chain, intr_ovf, intr_before};
    tr = {23'd0, dut_trap, 2'd0, dut_cause};
    od_ref_step_ev(h, dut_csr_rdata, load_rdata, ev, {25'd0, intr_id}, {28'd0, intr_prio}, tr,
                   dut_tval);
    return record();
  endfunction

  // The rules the events of the last step broke, "" when none.
  function string event_error();
    return od_ref_get_event_error(h);
  endfunction

  // Retire record of the last step.
  local function od_pkg::od_retire_t record();
    od_pkg::od_retire_t r;
    r = '0;
    r.valid = 1'b1;
    r.pc = od_ref_get_pc(h);
    r.raw = od_ref_get_raw(h);
    r.rvc = 1'(od_ref_get_rvc(h));
    r.pred_off = 1'(od_ref_get_pred_off(h));
    r.trap = 1'(od_ref_get_trap(h));
    r.trap_cause = 6'(od_ref_get_trap_cause(h));
    r.trap_tval = od_ref_get_trap_tval(h);
    r.intr_before = 1'(od_ref_get_intr_before(h));
    r.intr_ovf = 1'(od_ref_get_intr_ovf(h));
    r.tail_chain = 1'(od_ref_get_tail_chain(h));
    r.intr_id = 7'(od_ref_get_intr_id(h));
    r.intr_prio = 4'(od_ref_get_intr_prio(h));
    r.gpr_we = 1'(od_ref_get_gpr_we(h));
    r.gpr_waddr = od_pkg::reg_idx_t'(od_ref_get_gpr_waddr(h));
    r.gpr_wdata = od_ref_get_gpr_wdata(h);
    r.gpr2_we = 1'(od_ref_get_gpr2_we(h));
    r.gpr2_waddr = od_pkg::reg_idx_t'(od_ref_get_gpr2_waddr(h));
    r.gpr2_wdata = od_ref_get_gpr2_wdata(h);
    r.fpr_we = 1'(od_ref_get_fpr_we(h));
    r.fpr_waddr = od_pkg::reg_idx_t'(od_ref_get_fpr_waddr(h));
    r.fpr_wdata = od_ref_get_fpr_wdata(h);
    r.fflags_we = 1'(od_ref_get_fflags_we(h));
    r.fflags_wdata = 5'(od_ref_get_fflags_wdata(h));
    r.acc_we = od_pkg::NUM_ACC'(od_ref_get_acc_we(h));
    for (int unsigned i = 0; i < 2; i++) begin
      r.acc_wdata[i] = {8'(od_ref_get_acc_wdata_hi(h, i)), od_ref_get_acc_wdata_lo(h, i)};
    end
    r.ar_we = 2'(od_ref_get_ar_we(h));
    for (int unsigned i = 0; i < 2; i++) begin
      r.ar_idx[i]   = od_pkg::ar_idx_t'(od_ref_get_ar_idx(h, i));
      r.ar_wdata[i] = od_ref_get_ar_wdata(h, i);
    end
    r.xs_we = od_pkg::xs_we_t'(od_ref_get_xs_we(h));
    for (int unsigned i = 0; i < od_pkg::NUM_XS_WR; i++) begin
      r.xs_idx[i]   = od_pkg::xs_reg_t'(od_ref_get_xs_idx(h, i));
      r.xs_wdata[i] = od_ref_get_xs_wdata(h, i);
    end
    r.sflag_we = 1'(od_ref_get_sflag_we(h));
    r.sflag_wdata = od_pkg::NUM_SFLAG'(od_ref_get_sflag_wdata(h));
    r.csr_we = 1'(od_ref_get_csr_we(h));
    r.csr_addr = 12'(od_ref_get_csr_addr(h));
    r.csr_wdata = od_ref_get_csr_wdata(h);
    for (int unsigned i = 0; i < 2; i++) begin
      r.mem[i].kind  = od_pkg::od_mem_kind_e'(2'(od_ref_get_mem_kind(h, i)));
      r.mem[i].addr  = od_ref_get_mem_addr(h, i);
      r.mem[i].size  = 2'(od_ref_get_mem_size(h, i));
      r.mem[i].wdata = od_ref_get_mem_wdata(h, i);
      r.mem[i].rdata = od_ref_get_mem_rdata(h, i);
    end
    r.next_pc = od_ref_get_next_pc(h);
    return r;
  endfunction

  // State access for end-of-test dumps and initial state.
  function logic [31:0] get_gpr(int unsigned i);
    return od_ref_get_gpr(h, i);
  endfunction

  function logic [31:0] get_fpr(int unsigned i);
    return od_ref_get_fpr(h, i);
  endfunction

  function od_pkg::acc_t get_acc(int unsigned i);
    return {8'(od_ref_get_acc_hi(h, i)), od_ref_get_acc_lo(h, i)};
  endfunction

  // CSR value as a machine-mode read returns it (no side effects); 0 if unimplemented.
  // Counters give the model's own value (cycle and event counters are not predicted).
  function logic [31:0] get_csr(logic [11:0] addr);
    return od_ref_get_csr(h, {20'd0, addr});
  endfunction

  // PC of the next instruction the model will execute, and its privilege (3 M, 0 U).
  function logic [31:0] get_pc();
    return od_ref_get_cur_pc(h);
  endfunction

  function logic [1:0] get_priv();
    return 2'(od_ref_get_priv(h));
  endfunction

  function void set_gpr(int unsigned i, logic [31:0] v);
    od_ref_set_gpr(h, i, v);
  endfunction

  function void set_fpr(int unsigned i, logic [31:0] v);
    od_ref_set_fpr(h, i, v);
  endfunction

  // CSR write with the CSR's write semantics and no access check; 0 if unimplemented.
  function bit set_csr(logic [11:0] addr, logic [31:0] v);
    return 1'(od_ref_set_csr(h, {20'd0, addr}, v));
  endfunction

  // Debug port (doc/debug.rst). A debug GPR write: the value, its Z and S flags, V = 0 (x0
  // ignores it).
  function void dbg_write_gpr(int unsigned i, logic [31:0] v);
    od_ref_dbg_write_gpr(h, i, v);
  endfunction

  // The next PC (the debug PC of a halted core): the next step fetches there.
  function void set_pc(logic [31:0] v);
    od_ref_set_pc(h, v);
  endfunction

  // A debug CSR write: write semantics; an FP CSR write sets mstatus.FS Dirty (FS not Off).
  function void dbg_write_csr(logic [11:0] addr, logic [31:0] v);
    od_ref_dbg_write_csr(h, {20'd0, addr}, v);
  endfunction

  // Legality of a debug CSR access with machine privilege: 0 legal, 1 illegal (2, either, is
  // returned for no CSR: the specification fixes every case).
  function int unsigned dbg_csr_access(logic [11:0] addr, bit write);
    return od_ref_dbg_csr_access(h, {20'd0, addr}, 32'(write));
  endfunction

  // 1 when the model predicts a debug read of the CSR (not mip, cycle, mcycle or an event
  // counter, whose values the scoreboard takes from the design).
  function bit dbg_csr_predicted(logic [11:0] addr);
    return 1'(od_ref_dbg_csr_predicted(h, {20'd0, addr}));
  endfunction

  // Memory of 2^size bytes (size 0 to 2) at a naturally aligned address, zero-extended.
  function logic [31:0] dbg_mem_read(logic [31:0] addr, logic [1:0] size);
    return od_ref_dbg_mem_read(h, addr, 32'd1 << size);
  endfunction

  function void dbg_mem_write(logic [31:0] addr, logic [1:0] size, logic [31:0] v);
    od_ref_dbg_mem_write(h, addr, 32'd1 << size, v);
  endfunction

  // Hardware shadow-stack entries in use.
  function int unsigned get_ss_count();
    return od_ref_get_ss_count(h);
  endfunction
endclass
