// od_dbg_tb_pkg: classes of the debug-unit testbench: check log, APB master, environment, the
// test base and one class per test, and the list of tests by name.
package od_dbg_tb_pkg;

  import od_pkg::*;
  import od_dbg_tb_cfg_pkg::*;

  `include "od_dbg_log.svh"
  `include "od_dbg_apb_bfm.svh"
  `include "od_dbg_env.svh"
  `include "od_dbg_test.svh"
  `include "od_dbg_test_regs.svh"
  `include "od_dbg_test_err.svh"
  `include "od_dbg_test_cdc.svh"
  `include "od_dbg_test_halt.svh"
  `include "od_dbg_test_step.svh"
  `include "od_dbg_test_bp.svh"
  `include "od_dbg_test_wp.svh"
  `include "od_dbg_test_mem.svh"
  `include "od_dbg_test_reset.svh"
  `include "od_dbg_test_random.svh"

  localparam int unsigned NUM_TESTS = 10;
  localparam string TEST_NAMES[NUM_TESTS] = '{
      "regs",
      "err",
      "cdc",
      "halt",
      "step",
      "bp",
      "wp",
      "mem",
      "reset",
      "random"
  };

  function automatic od_dbg_test create_test(string name, od_dbg_env env);
    od_dbg_test_regs   t_regs;
    od_dbg_test_err    t_err;
    od_dbg_test_cdc    t_cdc;
    od_dbg_test_halt   t_halt;
    od_dbg_test_step   t_step;
    od_dbg_test_bp     t_bp;
    od_dbg_test_wp     t_wp;
    od_dbg_test_mem    t_mem;
    od_dbg_test_reset  t_reset;
    od_dbg_test_random t_random;
    case (name)
      "regs": begin
        t_regs = new(env);
        return t_regs;
      end
      "err": begin
        t_err = new(env);
        return t_err;
      end
      "cdc": begin
        t_cdc = new(env);
        return t_cdc;
      end
      "halt": begin
        t_halt = new(env);
        return t_halt;
      end
      "step": begin
        t_step = new(env);
        return t_step;
      end
      "bp": begin
        t_bp = new(env);
        return t_bp;
      end
      "wp": begin
        t_wp = new(env);
        return t_wp;
      end
      "mem": begin
        t_mem = new(env);
        return t_mem;
      end
      "reset": begin
        t_reset = new(env);
        return t_reset;
      end
      "random": begin
        t_random = new(env);
        return t_random;
      end
      default: return null;
    endcase
  endfunction

endpackage
