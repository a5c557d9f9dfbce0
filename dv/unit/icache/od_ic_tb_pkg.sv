// od_ic_tb_pkg: classes of the instruction-cache unit testbench (one class per file).
package od_ic_tb_pkg;
  import od_ic_tb_types_pkg::*;

  `include "od_ic_rng.svh"
  `include "od_ic_cfg.svh"
  `include "od_ic_mem.svh"
  `include "od_ic_model.svh"
  `include "od_ic_bus.svh"
  `include "od_ic_sb.svh"
  `include "od_ic_env.svh"
  `include "od_ic_seq.svh"
  `include "od_ic_dir.svh"
  `include "od_ic_cyc.svh"
  `include "od_ic_rand.svh"
  `include "od_ic_test.svh"
endpackage
