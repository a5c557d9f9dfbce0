// od_dbg_test_random: random mix on a fixed seed: memory reads and writes of every region
// (checked against the byte model), halts, steps and resumes (each step commits one
// instruction), GPR and CSR accesses of the halted core (checked against what was written),
// breakpoints on the running loop, with random E2 holds, fetch bubbles, pairing and grants.
class od_dbg_test_random extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  task automatic run();
    logic        [31:0] gpr_exp[32];
    bit                 halted;
    int unsigned        n0;
    env.prog_spin();
    for (int r = 0; r < 32; r++) gpr_exp[r] = 32'h0;
    halted = 1'b0;
    for (int i = 0; i < 400; i++) begin
      env.cif.p_hold      = $urandom_range(40);
      env.cif.p_bubble    = $urandom_range(30);
      env.cif.p_pair      = $urandom_range(100);
      env.cif.p_interlock = $urandom_range(30);
      env.cif.p_gnt       = $urandom_range(10, 100);
      case ($urandom_range(
          9
      ))
        0, 1: begin
          int unsigned        size;
          logic        [31:0] a;
          size = $urandom_range(2);
          case ($urandom_range(
              3
          ))
            0:       a = CFG.itcm_base + ($urandom() & (CFG.itcm_bytes - 1));
            1:       a = CFG.xdtcm_base + ($urandom() & (CFG.xdtcm_bytes - 1));
            2:       a = CFG.ydtcm_base + ($urandom() & (CFG.ydtcm_bytes - 1));
            default: a = 32'h8000_0000 + ($urandom() & 32'h0FFF);
          endcase
          a = a & ~((32'd1 << size) - 1);
          env.mem_setup(a, size, 1'b0);
          if ($urandom_range(1)) env.mem_write(a, size, $urandom(), "random write");
          env.mem_read_check(a, size, "random read");
        end
        2: begin
          if (!halted) env.halt("random halt");
          halted = 1'b1;
        end
        3: begin
          if (halted) env.resume("random resume");
          halted = 1'b0;
        end
        4: begin
          if (halted) begin
            n0 = env.commits();
            env.step("random step");
            od_dbg_log::check_eq("random step commits one", env.commits() - n0, 1);
          end
        end
        5, 6: begin
          int unsigned r;
          r = $urandom_range(31);
          if (halted) begin
            if ($urandom_range(1)) begin
              gpr_exp[r] = (r == 0) ? 32'h0 : $urandom();
              env.wr(od_dbg_pkg::WIN_GPR + 16'(4 * r), gpr_exp[r], "random GPR write");
            end
            env.rd_exp(od_dbg_pkg::WIN_GPR + 16'(4 * r), gpr_exp[r], "random GPR read");
          end else begin
            env.expect_err(1'b0, od_dbg_pkg::WIN_GPR + 16'(4 * r), '0, od_dbg_pkg::ERR_NOT_HALTED,
                           "random GPR while running");
          end
        end
        7: begin
          if (halted) begin
            logic [31:0] v;
            v = $urandom();
            env.wr(od_dbg_pkg::WIN_CSR + 16'(4 * 12'h340), v, "random CSR write");
            env.rd_exp(od_dbg_pkg::WIN_CSR + 16'(4 * 12'h340), v, "random CSR read");
          end
        end
        8: begin
          // breakpoint on the loop: halts there
          logic [31:0] pc;
          pc = PROG_BASE + 32'(4 * $urandom_range(63));
          env.wr(od_dbg_pkg::WIN_BP, pc | 32'h1, "random BP0");
          // the core may reach the breakpoint at once: no running check after this resume
          if (halted) env.cmd(od_dbg_pkg::CMD_RESUME, "resume to the breakpoint");
          env.wait_halted("random breakpoint");
          env.expect_cause(od_dbg_pkg::CAUSE_BP, 0, "random breakpoint cause");
          env.expect_dpc(pc, "random breakpoint DPC");
          env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
          halted = 1'b1;
        end
        default: env.core_cycles($urandom_range(100));
      endcase
    end
    if (halted) env.resume("final resume");
    env.mem_compare("TCM models after the random mix");
  endtask
endclass
