// od_lb_tb_pkg: classes of the loop-buffer unit testbench (one class per file).
package od_lb_tb_pkg;
  import od_lb_tb_types_pkg::*;

  `include "od_lb_rng.svh"
  `include "od_lb_cfg.svh"
  `include "od_lb_model.svh"
  `include "od_lb_prog.svh"
  `include "od_lb_dir.svh"
  `include "od_lb_gen.svh"
  `include "od_lb_meas.svh"
  `include "od_lb_test.svh"
endpackage
