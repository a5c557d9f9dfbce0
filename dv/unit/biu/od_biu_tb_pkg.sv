// od_biu_tb_pkg: classes of the BIU testbench (one class per file).
package od_biu_tb_pkg;
  import od_biu_tb_types_pkg::*;
  `include "od_biu_rng.svh"
  `include "od_biu_status.svh"
  `include "od_biu_cfg.svh"
  `include "od_biu_mem.svh"
  `include "od_biu_slave.svh"
  `include "od_biu_fetch.svh"
  `include "od_biu_lsu.svh"
  `include "od_biu_err_model.svh"
  `include "od_biu_dbg.svh"
  `include "od_biu_test.svh"
endpackage
