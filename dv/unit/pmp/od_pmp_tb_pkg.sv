// od_pmp_tb_pkg: classes of the od_pmp unit testbench.
package od_pmp_tb_pkg;
  `include "od_pmp_rng.svh"
  `include "od_pmp_cfg.svh"
  `include "od_pmp_model.svh"
  `include "od_pmp_events.svh"
  `include "od_pmp_gen.svh"
  `include "od_pmp_test.svh"
endpackage
