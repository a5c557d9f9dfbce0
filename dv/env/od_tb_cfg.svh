// od_tb_cfg: run-time settings of one test, from plusargs, plus the design configuration the
// test bench was built for.
//   +test=NAME          test class (od_test_factory)            default: program
//   +prog=PREFIX        program image PREFIX.{itcm,xdtcm,ydtcm}.hex (dv/sw/elf2img.py)
//   +tohost=HEX         address of the tohost word (from riscv64-unknown-elf-nm)
//   +result=HEX         address of the result word (optional)
//   +result_min=N / +result_max=N  limits every value stored to result must meet
//   +resultK_min=N / +resultK_max=N  limits of the K-th value (K = 0..7), replacing the above
//   +max_cycles=N       hard limit on the test length in core cycles    default: 200000
//   +stall_cycles=N     watchdog: cycles without any retirement         default: 2000
//   +max_errors=N       scoreboard mismatches before the test stops     default: 1
//   +reset_at=N         cycles after reset release at which od_test_reset asserts rst_ni
//   +commit_log=FILE    write the retired-instruction log (QEMU comparison)
//   +trace              print every retired instruction
//   +name=NAME          test name for the report                         default: test
//   +ecc_init           ecc_init_i of od_dsp_top = 1 at the reset release (the initialization
//                       engines zero the TCMs after reset, doc/tcm.rst)
class od_tb_cfg;

  od_pkg::od_cfg_t dut_cfg;
  string           cfg_name;
  string           test_class;
  string           test_name;
  string           prog;
  bit [31:0]       boot_addr;
  bit [31:0]       hart_id;
  bit              boot_pins_flip;  // invert boot_addr_i and hart_id_i after each reset release
  bit [31:0]       tohost_addr;
  bit              has_result;
  bit [31:0]       result_addr;
  bit              has_result_min;
  bit              has_result_max;
  longint          result_min;
  longint          result_max;
  bit              has_idx_min[8];
  bit              has_idx_max[8];
  longint          idx_min[8];
  longint          idx_max[8];
  longint unsigned max_cycles;
  int unsigned     stall_cycles;
  int unsigned     max_errors;
  longint unsigned reset_at;
  string           commit_log;
  bit              trace;
  bit              ecc_init;
  string           config_error;   // set when the settings cannot be used

  function new(od_pkg::od_cfg_t c, string name);
    dut_cfg = c;
    cfg_name = name;
    boot_addr = c.itcm_base;
    hart_id = 32'd0;
    max_cycles = 200000;
    stall_cycles = 2000;
    max_errors = 1;
    reset_at = 0;
    test_class = "program";
    test_name = "test";
  endfunction

  function void parse_plusargs();
    string s;
    longint v;
    if ($value$plusargs("test=%s", s)) test_class = s;
    if ($value$plusargs("name=%s", s)) test_name = s;
    if ($value$plusargs("prog=%s", s)) prog = s;
    void'($value$plusargs("tohost=%h", tohost_addr));
    if ($value$plusargs("result=%h", result_addr)) has_result = 1'b1;
    if ($value$plusargs("result_min=%d", v)) begin
      has_result_min = 1'b1;
      result_min = v;
    end
    if ($value$plusargs("result_max=%d", v)) begin
      has_result_max = 1'b1;
      result_max = v;
    end
    for (int k = 0; k < 8; k++) begin
      if ($value$plusargs($sformatf("result%0d_min=%%d", k), v)) begin
        has_idx_min[k] = 1'b1;
        idx_min[k] = v;
      end
      if ($value$plusargs($sformatf("result%0d_max=%%d", k), v)) begin
        has_idx_max[k] = 1'b1;
        idx_max[k] = v;
      end
    end
    if ($value$plusargs("max_cycles=%d", v)) max_cycles = longint'(v);
    if ($value$plusargs("stall_cycles=%d", v)) stall_cycles = int'(v);
    if ($value$plusargs("max_errors=%d", v)) max_errors = int'(v);
    if ($value$plusargs("reset_at=%d", v)) reset_at = longint'(v);
    if ($value$plusargs("commit_log=%s", s)) commit_log = s;
    void'($value$plusargs("boot_addr=%h", boot_addr));
    void'($value$plusargs("hart_id=%h", hart_id));
    boot_pins_flip = $test$plusargs("boot_pins_flip");
    trace = $test$plusargs("trace");
    ecc_init = $test$plusargs("ecc_init");
  endfunction

  // Limits that apply to the k-th figure stored to result
  function void limits(int k, output bit has_min, output longint min_v, output bit has_max,
                       output longint max_v);
    has_min = has_result_min;
    min_v = result_min;
    has_max = has_result_max;
    max_v = result_max;
    if (k < 8 && has_idx_min[k]) begin
      has_min = 1'b1;
      min_v = idx_min[k];
    end
    if (k < 8 && has_idx_max[k]) begin
      has_max = 1'b1;
      max_v = idx_max[k];
    end
  endfunction

  function bit any_limit();
    bit r;
    r = has_result_min || has_result_max;
    for (int k = 0; k < 8; k++) r |= has_idx_min[k] || has_idx_max[k];
    return r;
  endfunction

  // A check that cannot run fails: missing program or end-of-test address
  function bit valid(output string why);
    if (config_error != "") begin
      why = config_error;
      return 1'b0;
    end
    if (prog == "") begin
      why = "no +prog=PREFIX given";
      return 1'b0;
    end
    if (tohost_addr == 32'd0) begin
      why = "no +tohost=ADDR given";
      return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
