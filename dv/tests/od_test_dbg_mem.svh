// od_test_dbg_mem (+dbg_seq=mem, program dbg_mem): the memory window of doc/debug.rst in every
// region: ITCM, X DTCM and Y DTCM (the buffers' values DBG_PAT of the program), AXI space
// through the BIU (the AXI slave agent's memory gives the expected bytes: a pattern of the
// address where nothing was written) and its error window (ERR_ACCESS). Every size; a read
// returns the bytes zero-extended from bit 0. Halted at WAIT 1 and running at WAIT 2 (the
// program spins and touches no buffer): reads of every buffer; scratch words written with
// words, halfwords and bytes (the program checks them). Halted at WAIT 2: writes into the
// buffers, a block written and read back with auto-increment (MEM_ADDR advances by the size
// after each access), and an ITCM write of the first instruction of patch_fn, which the program
// has executed before: the loop-buffer lines are read before and after it (no valid line may
// still hold the old instruction) and the program checks that the new instruction runs.
class od_test_dbg_mem extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam bit [31:0] AxiBase = 32'h8000_0100;
  localparam bit [31:0] AxiErrBase = 32'h9000_0000;
  localparam bit [31:0] AxiErrSize = 32'h0000_1000;
  localparam bit [31:0] InsnOld = 32'h0010_0513;  // addi a0, zero, 1
  localparam bit [31:0] InsnNew = 32'h0020_0513;  // addi a0, zero, 2

  bit [31:0] tab[8];
  int unsigned n_axi;

  function new();
    super.new("mem");
    n_axi = 0;
  endfunction

  virtual function void configure();
    env.axi_slv.mem.add_err_region(AxiErrBase, AxiErrSize, 2'b10);
  endfunction

  static function bit [31:0] pat(bit [7:0] tag, int unsigned i);
    return {tag, 8'(i), 8'(255 - i), 8'((i * 7) & 255)};
  endfunction

  static function bit [31:0] scr(bit [3:0] tag, int unsigned i);
    return {tag, 28'h500_0000} | 32'(i << 4) | 32'(i);
  endfunction

  // Word `w` read with every size: the word, both halfwords, all four bytes
  task read_all_sizes(input bit [31:0] a, input bit [31:0] w, input string what);
    bit [31:0] v;
    bit e;
    dbg.mem_read(a, 2, v, e);
    check(!e && v == w, $sformatf("%s: word at %08h = %08h (err %0b), expected %08h", what, a, v,
                                  e, w));
    for (int h = 0; h < 2; h++) begin
      dbg.mem_read(a + 32'(2 * h), 1, v, e);
      check(!e && v == {16'h0, w[16*h+:16]}, $sformatf("%s: halfword at %08h = %08h, expected %04h",
                                                       what, a + 32'(2 * h), v, w[16*h+:16]));
    end
    for (int b = 0; b < 4; b++) begin
      dbg.mem_read(a + 32'(b), 0, v, e);
      check(!e && v == {24'h0, w[8*b+:8]}, $sformatf("%s: byte at %08h = %08h, expected %02h",
                                                     what, a + 32'(b), v, w[8*b+:8]));
    end
  endtask

  // Buffer tags of the program (DBG_PAT) and region names, per region (ITCM, X, Y)
  static function bit [7:0] buf_tag(int r);
    return (r == 0) ? 8'h49 : (r == 1) ? 8'h58 : 8'h59;
  endfunction

  static function string region_name(int r);
    return (r == 0) ? "ITCM" : (r == 1) ? "X DTCM" : "Y DTCM";
  endfunction

  task read_buffers(input int unsigned n, input string when);
    for (int r = 0; r < 3; r++) begin
      for (int unsigned i = 0; i < n; i++) begin
        read_all_sizes(tab[r] + 32'(4 * i), pat(buf_tag(r), i), {region_name(r), ", ", when});
      end
    end
  endtask

  // Scratch word i of each region: words 0..3 as words, 4..5 as halfwords, 6..7 as bytes
  task write_scratch();
    bit [3:0] tag;
    bit e;
    for (int r = 0; r < 3; r++) begin
      tag = 4'(4'hA + r);
      for (int unsigned i = 0; i < 8; i++) begin
        bit [31:0] a;
        bit [31:0] w;
        a = tab[3 + r] + 32'(4 * i);
        w = scr(tag, i);
        if (i < 4) begin
          dbg.mem_write(a, 2, w, e);
          expect_ok(e, $sformatf("word write at %08h", a));
        end else if (i < 6) begin
          dbg.mem_write(a, 1, {16'h0, w[15:0]}, e);
          expect_ok(e, $sformatf("halfword write at %08h", a));
          dbg.mem_write(a + 2, 1, {16'h0, w[31:16]}, e);
          expect_ok(e, $sformatf("halfword write at %08h", a + 2));
        end else begin
          for (int b = 0; b < 4; b++) begin
            // bits above the size are ignored
            dbg.mem_write(a + 32'(b), 0, {24'hFFFFFF, w[8*b+:8]}, e);
            expect_ok(e, $sformatf("byte write at %08h", a + 32'(b)));
          end
        end
      end
      for (int unsigned i = 0; i < 8; i++) begin
        bit [31:0] v;
        dbg.mem_read(tab[3 + r] + 32'(4 * i), 2, v, e);
        check(!e && v == scr(tag, i), $sformatf("scratch word %08h = %08h, written %08h",
                                                 tab[3 + r] + 32'(4 * i), v, scr(tag, i)));
      end
    end
  endtask

  function bit [31:0] axi_word(bit [31:0] a);
    return {env.axi_slv.mem.rd(a + 3), env.axi_slv.mem.rd(a + 2), env.axi_slv.mem.rd(a + 1),
            env.axi_slv.mem.rd(a)};
  endfunction

  // AXI space through the BIU: reads of every size against the agent's memory, writes read back
  task axi_accesses();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    for (int unsigned i = 0; i < 4; i++) begin
      read_all_sizes(AxiBase + 32'(4 * i), axi_word(AxiBase + 32'(4 * i)), "AXI space");
    end
    dbg.mem_write(AxiBase + 32'h40, 2, 32'h1234_5678, e);
    expect_ok(e, "AXI word write");
    dbg.mem_write(AxiBase + 32'h46, 1, 32'h0000_9ABC, e);
    expect_ok(e, "AXI halfword write");
    dbg.mem_write(AxiBase + 32'h49, 0, 32'h0000_00DE, e);
    expect_ok(e, "AXI byte write");
    check(axi_word(AxiBase + 32'h40) == 32'h1234_5678, "AXI word write not in the slave's memory");
    v = axi_word(AxiBase + 32'h44);
    check(v[31:16] == 16'h9ABC, "AXI halfword write not in the slave's memory");
    check(env.axi_slv.mem.rd(AxiBase + 32'h49) == 8'hDE,
          "AXI byte write not in the slave's memory");
    read_all_sizes(AxiBase + 32'h40, 32'h1234_5678, "AXI space after a write");
    read_all_sizes(AxiBase + 32'h44, axi_word(AxiBase + 32'h44), "AXI space after a write");
    read_all_sizes(AxiBase + 32'h48, axi_word(AxiBase + 32'h48), "AXI space after a write");
    dbg.mem_read(AxiErrBase + 32'h10, 2, v, e);
    expect_err(e, api::ERR_ACCESS, "AXI read in an error window");
    dbg.mem_write(AxiErrBase + 32'h14, 2, 32'h0, e);
    expect_err(e, api::ERR_ACCESS, "AXI write in an error window");
    n_axi++;
  endtask

  // Auto-increment: xblk written with words 0..3, halfwords (words 4, 5), bytes (words 6, 7),
  // then read back the same way; MEM_ADDR checked after each block
  task autoinc_block();
    bit [31:0] base;
    bit [31:0] v;
    bit [31:0] w;
    bit e;
    base = tab[6];
    dbg.mem_setup(base, 2, 1'b1, e);
    for (int unsigned i = 0; i < 4; i++) dbg.wr(api::MEM_DATA, scr(4'hD, i), e);
    dbg.mem_setup(base + 16, 1, 1'b1, e);
    for (int unsigned i = 4; i < 6; i++) begin
      w = scr(4'hD, i);
      dbg.wr(api::MEM_DATA, {16'h0, w[15:0]}, e);
      dbg.wr(api::MEM_DATA, {16'h0, w[31:16]}, e);
    end
    dbg.mem_setup(base + 24, 0, 1'b1, e);
    for (int unsigned i = 6; i < 8; i++) begin
      w = scr(4'hD, i);
      for (int b = 0; b < 4; b++) dbg.wr(api::MEM_DATA, {24'h0, w[8*b+:8]}, e);
    end
    dbg.rd(api::MEM_ADDR, v, e);
    check(v == base + 32, $sformatf("MEM_ADDR %08h after 32 bytes written from %08h", v, base));
    dbg.mem_setup(base, 2, 1'b1, e);
    for (int unsigned i = 0; i < 8; i++) begin
      dbg.rd(api::MEM_DATA, v, e);
      check(!e && v == scr(4'hD, i), $sformatf("auto-increment word read %0d: %08h, expected %08h",
                                               i, v, scr(4'hD, i)));
    end
    dbg.rd(api::MEM_ADDR, v, e);
    check(v == base + 32, $sformatf("MEM_ADDR %08h after eight word reads from %08h", v, base));
    dbg.mem_setup(base, 1, 1'b1, e);
    for (int unsigned i = 0; i < 4; i++) begin
      w = scr(4'hD, i / 2);
      dbg.rd(api::MEM_DATA, v, e);
      check(!e && v == {16'h0, w[16*(i%2)+:16]},
            $sformatf("auto-increment halfword read %0d: %08h", i, v));
    end
    dbg.mem_setup(base, 0, 1'b1, e);
    for (int unsigned i = 0; i < 8; i++) begin
      w = scr(4'hD, i / 4);
      dbg.rd(api::MEM_DATA, v, e);
      check(!e && v == {24'h0, w[8*(i%4)+:8]},
            $sformatf("auto-increment byte read %0d: %08h", i, v));
    end
    dbg.rd(api::MEM_ADDR, v, e);
    check(v == base + 8, $sformatf("MEM_ADDR %08h after eight byte reads from %08h", v, base));
    dbg.mem_setup(32'h0, 2, 1'b0, e);
  endtask

  // Loop-buffer lines holding the address of pc, and whether their data has the old word
  // an output of the call that this test does not need (or read for the predictor)
  /* verilator lint_off UNUSEDSIGNAL */
  task lb_lines_of(input bit [31:0] pc, output int unsigned n_valid, output int unsigned n_old);
  /* verilator lint_on UNUSEDSIGNAL */
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] tag;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] lo;
    bit [31:0] hi;
    n_valid = 0;
    n_old = 0;
    for (int unsigned i = 0; i < cfg.dut_cfg.lb_lines; i++) begin
      dbg.lb_read(i, tag, lo, hi);
      check(!dbg.last_err, $sformatf("loop-buffer line %0d read", i));
      if (tag[0] && tag[31:3] == pc[31:3]) begin
        n_valid++;
        if ((pc[2] ? hi : lo) == InsnOld) n_old++;
      end
    end
  endtask

  task patch();
    bit [31:0] v;
    bit e;
    int unsigned nv;
    int unsigned no;
    dbg.mem_read(tab[7], 2, v, e);
    check(!e && v == InsnOld, $sformatf("patch_fn starts with %08h, expected %08h", v, InsnOld));
    lb_lines_of(tab[7], nv, no);
    $display("[%0t] mem: %0d valid loop-buffer lines hold patch_fn before the ITCM write", $time,
             nv);
    dbg.mem_write(tab[7], 2, InsnNew, e);
    expect_ok(e, "ITCM write of patch_fn");
    lb_lines_of(tab[7], nv, no);
    check(no == 0, $sformatf("%0d valid loop-buffer lines still hold the old instruction", no));
    dbg.mem_read(tab[7], 2, v, e);
    check(!e && v == InsnNew, $sformatf("patch_fn reads %08h after the write", v));
  endtask

  virtual task body();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] base;
    bit [31:0] v;
    bit e;
    // WAIT 1: halted
    halt_at(1);
    dbg.read_gpr(16, base, e);
    foreach (tab[i]) begin
      dbg.mem_read(base + 32'(4 * i), 2, tab[i], e);
      expect_ok(e, $sformatf("mem_tab[%0d] read", i));
    end
    read_buffers(8, "halted");
    axi_accesses();
    resume_checked();
    // WAIT 2: running (the program spins), then halted
    wait_at(2);
    read_buffers(4, "running");
    write_scratch();
    axi_accesses();
    dbg.read_status(v, e);
    check(!e && !v[api::ST_HALTED], "the core halted during the running accesses");
    halt_and_wait(dpc);
    dbg.mem_write(tab[1] + 1, 0, 32'hEE, e);
    expect_ok(e, "X DTCM byte write");
    dbg.mem_write(tab[2] + 6, 1, 32'hBEEF, e);
    expect_ok(e, "Y DTCM halfword write");
    dbg.mem_write(tab[0] + 8, 2, 32'hCAFE_F00D, e);
    expect_ok(e, "ITCM word write");
    read_all_sizes(tab[1], (pat(8'h58, 0) & 32'hFFFF_00FF) | 32'h0000_EE00, "X DTCM after a write");
    read_all_sizes(tab[2] + 4, (pat(8'h59, 1) & 32'h0000_FFFF) | 32'hBEEF_0000,
                   "Y DTCM after a write");
    read_all_sizes(tab[0] + 8, 32'hCAFE_F00D, "ITCM after a write");
    autoinc_block();
    patch();
    release_wait();
    resume_checked();
    halt_at(3);
    resume_checked();
  endtask

endclass
