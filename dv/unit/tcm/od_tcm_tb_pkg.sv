// od_tcm_tb_pkg: classes of the TCM arbitration testbench (one class per file).
package od_tcm_tb_pkg;
  import od_tcm_tb_types_pkg::*;
  `include "od_tcm_rng.svh"
  `include "od_tcm_cfg.svh"
  `include "od_tcm_addr.svh"
  `include "od_tcm_ref.svh"
  `include "od_tcm_bound.svh"
  `include "od_tcm_core_agent.svh"
  `include "od_tcm_fetch_agent.svh"
  `include "od_tcm_drain_agent.svh"
  `include "od_tcm_slave_agent.svh"
  `include "od_tcm_dbg_agent.svh"
  `include "od_tcm_test.svh"
endpackage
