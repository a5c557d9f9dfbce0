// od_dbg_test_mem: memory access (doc/debug.rst, Memory access). Byte, halfword and word reads
// and writes at random aligned addresses of the ITCM, both DTCMs and AXI space (the BIU port),
// checked against an independent byte model and, for the TCMs, against the memory models;
// auto-increment block transfers; accesses while the core runs and while halted; slow grants
// and slow BIU responses; the loop-buffer invalidation after every ITCM write.
class od_dbg_test_mem extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  // A random aligned address in region r (0 ITCM, 1 X DTCM, 2 Y DTCM, 3 AXI space)
  function automatic logic [31:0] rand_addr(int unsigned r, int unsigned size);
    logic [31:0] a;
    case (r)
      0:       a = CFG.itcm_base + ($urandom() & (CFG.itcm_bytes - 1));
      1:       a = CFG.xdtcm_base + ($urandom() & (CFG.xdtcm_bytes - 1));
      2:       a = CFG.ydtcm_base + ($urandom() & (CFG.ydtcm_bytes - 1));
      default: a = 32'h8000_0000 + ($urandom() & 32'h0000_FFFF);
    endcase
    return a & ~((32'd1 << size) - 1);
  endfunction

  task automatic run();
    int unsigned inval0;
    int unsigned grants0;
    int unsigned itcm_wr;
    env.prog_spin();
    inval0  = env.cif.lb_inval_pulses;
    grants0 = env.cif.itcm_wr_grants;
    itcm_wr = 0;
    for (int phase = 0; phase < 4; phase++) begin
      // phase 0: running, fast; 1: running, slow grants; 2: halted, slow; 3: halted, fast
      env.cif.p_gnt       = (phase == 1 || phase == 2) ? 15 : 100;
      env.cif.p_biu_gnt   = (phase == 1 || phase == 2) ? 20 : 100;
      env.cif.biu_lat_max = (phase == 1 || phase == 2) ? 12 : 1;
      if (phase == 2) env.halt("halt for memory access");
      for (int i = 0; i < 120; i++) begin
        int unsigned        r;
        int unsigned        size;
        logic        [31:0] a;
        r    = $urandom_range(3);
        size = $urandom_range(2);
        a    = rand_addr(r, size);
        env.mem_setup(a, size, 1'b0);
        if ($urandom_range(1)) begin
          env.mem_write(a, size, $urandom(), $sformatf("phase %0d write", phase));
          if (r == 0) itcm_wr++;
          env.mem_read_check(a, size, $sformatf("phase %0d read-back", phase));
        end else begin
          env.mem_read_check(a, size, $sformatf("phase %0d read", phase));
        end
      end
      // Auto-increment block: words written, then read back with other sizes
      for (int r = 0; r < 4; r++) begin
        logic [31:0] a;
        a = rand_addr(r, 2) & ~32'h3F;
        env.mem_setup(a, 2, 1'b1);
        for (int k = 0; k < 8; k++) begin
          env.mem_write(a + 4 * k, 2, $urandom(), "block write");
          if (r == 0) itcm_wr++;
        end
        env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, a + 32, "MEM_ADDR after 8 auto-increment words");
        env.mem_setup(a, 0, 1'b1);
        for (int k = 0; k < 8; k++) env.mem_read_check(a + k, 0, "block byte read");
        env.mem_setup(a + 8, 1, 1'b1);
        for (int k = 0; k < 8; k++) env.mem_read_check(a + 8 + 2 * k, 1, "block half read");
        env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, a + 24, "MEM_ADDR after 8 auto-increment halves");
      end
      if (phase == 3) env.resume();
    end
    env.mem_compare("TCM models after the writes");
    env.core_cycles(5);
    od_dbg_log::check_eq("ITCM writes granted", env.cif.itcm_wr_grants - grants0, itcm_wr);
    od_dbg_log::check_eq("loop-buffer invalidations", env.cif.lb_inval_pulses - inval0, itcm_wr);
    env.cif.p_gnt       = 100;
    env.cif.p_biu_gnt   = 100;
    env.cif.biu_lat_max = 4;
  endtask
endclass
