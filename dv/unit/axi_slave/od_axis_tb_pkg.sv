// od_axis_tb_pkg: classes of the AXI-slave testbench (one class per file).
package od_axis_tb_pkg;
  import od_axis_tb_types_pkg::*;
  `include "od_axis_rng.svh"
  `include "od_axis_status.svh"
  `include "od_axis_cfg.svh"
  `include "od_axis_txn.svh"
  `include "od_axis_model.svh"
  `include "od_axis_core.svh"
  `include "od_axis_master.svh"
  `include "od_axis_test.svh"
endpackage
