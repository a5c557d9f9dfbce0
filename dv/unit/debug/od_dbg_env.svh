// od_dbg_env: handles and helpers of the debug-unit tests: the APB master, the two interfaces,
// register accesses with their expected outcome (from the register map of doc/debug.rst),
// run-control sequences, the program of the core model, resets of either side, and the
// independent byte model of memory that memory reads are checked against.
class od_dbg_env;
  virtual od_dbg_core_if       cif;
  virtual od_dbg_apb_if        aif;
  od_dbg_apb_bfm               apb;

  // Expected memory content, byte by byte (absent bytes: initial content of the models)
  logic                  [7:0] mem_exp[logic [31:0]];

  function new(virtual od_dbg_core_if cif, virtual od_dbg_apb_if aif);
    this.cif = cif;
    this.aif = aif;
    apb      = new(aif);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------------------------
  task automatic core_cycles(int unsigned n);
    repeat (n) @(posedge cif.clk);
  endtask

  task automatic dbg_cycles(int unsigned n);
    repeat (n) @(negedge aif.clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register accesses with expected outcome
  // ---------------------------------------------------------------------------------------------
  task automatic rd(logic [15:0] a, output logic [31:0] d, input string what = "");
    bit err;
    apb.read(a, d, err);
    od_dbg_log::check(!err, $sformatf("read %04h %s: unexpected PSLVERR", a, what));
  endtask

  task automatic wr(logic [15:0] a, logic [31:0] d, input string what = "");
    bit err;
    apb.write(a, d, err);
    od_dbg_log::check(!err, $sformatf("write %04h %s: unexpected PSLVERR", a, what));
  endtask

  task automatic rd_exp(logic [15:0] a, logic [31:0] exp, string what);
    logic [31:0] d;
    rd(a, d, what);
    od_dbg_log::check_eq($sformatf("read %04h %s", a, what), d, exp);
  endtask

  // An access expected to fail: PSLVERR, and ERR then holds the code (ERR is cleared after)
  task automatic expect_err(bit write, logic [15:0] a, logic [31:0] d,
                            od_dbg_pkg::od_dbg_err_e code, string what, logic [3:0] strb = 4'hF);
    bit          err;
    logic [31:0] rdata;
    apb.xfer(write, a, d, write ? strb : 4'h0, rdata, err);
    od_dbg_log::check(err, $sformatf(
                      "%s %04h %s: PSLVERR expected", write ? "write" : "read", a, what));
    od_dbg_log::check_eq($sformatf("%s: PRDATA of a failed transfer", what), rdata, '0);
    rd_exp(od_dbg_pkg::REG_ERR, 32'(code), $sformatf("ERR after %s", what));
    wr(od_dbg_pkg::REG_ERR, '0, "clear ERR");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------------
  task automatic status(output logic [31:0] s);
    rd(od_dbg_pkg::REG_STATUS, s, "STATUS");
  endtask

  task automatic wait_halted(string what, int unsigned polls = 400);
    logic        [31:0] s;
    int unsigned        n;
    n = 0;
    do begin
      status(s);
      n++;
    end while (!s[od_dbg_pkg::STATUS_HALTED] && (n < polls));
    od_dbg_log::check(s[od_dbg_pkg::STATUS_HALTED], $sformatf("%s: core did not halt", what));
  endtask

  task automatic cmd(int unsigned bit_idx, string what);
    wr(od_dbg_pkg::REG_CMD, 32'(1) << bit_idx, what);
  endtask

  task automatic halt(string what = "halt");
    cmd(od_dbg_pkg::CMD_HALT, what);
    wait_halted(what);
  endtask

  task automatic resume(string what = "resume");
    logic [31:0] s;
    cmd(od_dbg_pkg::CMD_RESUME, what);
    status(s);
    od_dbg_log::check(!s[od_dbg_pkg::STATUS_HALTED] && !s[od_dbg_pkg::STATUS_HALT_REQ], $sformatf(
                      "%s: STATUS %08h right after RESUME", what, s));
  endtask

  task automatic step(string what = "step");
    cmd(od_dbg_pkg::CMD_STEP, what);
    wait_halted(what);
  endtask

  task automatic expect_cause(od_dbg_pkg::od_dbg_cause_e c, int unsigned idx, string what);
    rd_exp(od_dbg_pkg::REG_CAUSE, 32'(c) | (32'(idx) << od_dbg_pkg::CAUSE_IDX_LSB), what);
  endtask

  task automatic expect_dpc(logic [31:0] pc, string what);
    rd_exp(od_dbg_pkg::REG_DPC, pc, what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Core model program
  // ---------------------------------------------------------------------------------------------
  function automatic void prog_clear();
    for (int i = 0; i < PROG_HW; i++) begin
      cif.prog[i] = '{
          kind: 4'(K_ALU),
          len: 3'd4,
          target: '0,
          addr: '0,
          addr_y: '0,
          size: 2'd2
      };
    end
    cif.lp_start = '0;
    cif.lp_end   = '1;
    cif.lp_count = 0;
  endfunction

  function automatic void prog_set(logic [31:0] pc, kind_e k, int unsigned len = 4,
                                   logic [31:0] target = '0, logic [31:0] addr = '0,
                                   int unsigned size = 2, logic [31:0] addr_y = '0);
    int i;
    i = int'((pc - PROG_BASE) >> 1);
    cif.prog[i] = '{
        kind: 4'(k),
        len: 3'(len),
        target: target,
        addr: addr,
        addr_y: addr_y,
        size: 2'(size)
    };
  endfunction

  // Loop from start to end_pc (the PC of its last instruction), iterations times
  function automatic void prog_loop(logic [31:0] start, logic [31:0] end_pc,
                                    int unsigned iterations);
    prog_set(end_pc, K_LOOPEND);
    cif.lp_start = start;
    cif.lp_end   = end_pc;
    cif.lp_count = iterations;
  endfunction

  // A program that keeps the core busy: PROG_BASE .. PROG_BASE+0x100 in a loop of 4-byte
  // instructions, with a jump back at its end
  function automatic void prog_spin();
    prog_clear();
    prog_set(PROG_BASE + 32'h100, K_JUMP, 4, PROG_BASE);
  endfunction

  function automatic int unsigned commits();
    return cif.log_n;
  endfunction

  function automatic logic [31:0] last_commit_pc();
    return cif.log_pc[(cif.log_n-1)%65536];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Resets (raw inputs of the reset synchronizers)
  // ---------------------------------------------------------------------------------------------
  task automatic reset_core(int unsigned cycles);
    @(negedge cif.clk);
    cif.rst_n = 1'b0;
    core_cycles(cycles);
    @(negedge cif.clk);
    cif.rst_n = 1'b1;
  endtask

  task automatic reset_dbg(int unsigned cycles);
    @(negedge aif.clk);
    aif.rst_n = 1'b0;
    dbg_cycles(cycles);
    aif.rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Memory through MEM_ADDR / MEM_CTRL / MEM_DATA, checked against the byte model
  // ---------------------------------------------------------------------------------------------
  // Content of a byte in the TCM models now; for AXI space the BIU model's initial content
  function automatic logic [7:0] mem_model_byte(logic [31:0] a);
    od_pkg::od_region_e        r;
    logic               [31:0] off;
    r = od_pkg::addr_region(CFG, a);
    case (r)
      od_pkg::REGION_ITCM: begin
        off = a & (CFG.itcm_bytes - 1);
        return cif.itcm_mem[off>>3][8*off[2:0]+:8];
      end
      od_pkg::REGION_XDTCM: begin
        off = a & (CFG.xdtcm_bytes - 1);
        return cif.xdtcm_mem[off>>2][8*off[1:0]+:8];
      end
      od_pkg::REGION_YDTCM: begin
        off = a & (CFG.ydtcm_bytes - 1);
        return cif.ydtcm_mem[off>>2][8*off[1:0]+:8];
      end
      default: return biu_init_word(a) >> (8 * a[1:0]);
    endcase
  endfunction

  function automatic logic [7:0] exp_byte(logic [31:0] a);
    if (mem_exp.exists(a)) return mem_exp[a];
    return mem_model_byte(a);
  endfunction

  task automatic mem_setup(logic [31:0] addr, int unsigned size, bit autoinc);
    wr(od_dbg_pkg::REG_MEM_ADDR, addr, "MEM_ADDR");
    wr(od_dbg_pkg::REG_MEM_CTRL, 32'(size) | (32'(autoinc) << od_dbg_pkg::MEMC_AUTOINC),
       "MEM_CTRL");
  endtask

  // Read of the access set up in MEM_ADDR/MEM_CTRL, compared with the byte model
  task automatic mem_read_check(logic [31:0] addr, int unsigned size, string what);
    logic [31:0] d;
    logic [31:0] e;
    rd(od_dbg_pkg::REG_MEM_DATA, d, what);
    e = '0;
    for (int b = 0; b < (1 << size); b++) e[8*b+:8] = exp_byte(addr + b);
    od_dbg_log::check_eq($sformatf("%s: read %08h size %0d", what, addr, size), d, e);
  endtask

  task automatic mem_write(logic [31:0] addr, int unsigned size, logic [31:0] data, string what);
    wr(od_dbg_pkg::REG_MEM_DATA, data, what);
    for (int b = 0; b < (1 << size); b++) mem_exp[addr+b] = data[8*b+:8];
  endtask

  // The models' memories equal the byte model at every written byte
  function automatic void mem_compare(string what);
    foreach (mem_exp[a]) begin
      od_pkg::od_region_e r;
      r = od_pkg::addr_region(CFG, a);
      if (r != od_pkg::REGION_AXI) begin
        od_dbg_log::check_eq($sformatf("%s: memory byte %08h", what, a), 32'(mem_model_byte(a)),
                             32'(mem_exp[a]));
      end
    end
  endfunction
endclass
