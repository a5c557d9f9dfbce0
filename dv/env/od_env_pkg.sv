// od_env_pkg: the class-based top-level verification environment (one class per file).
// Depends on od_pkg, od_isa_pkg, od_axi_pkg, od_ref_pkg (reference model over DPI) and the
// interfaces od_tb_if (dv/tb).
package od_env_pkg;

  `include "od_instr_info.svh"
  `include "od_tb_cfg.svh"
  `include "od_test_status.svh"
  `include "od_retire_txn.svh"
  `include "od_retire_fmt.svh"
  `include "od_retire_listener.svh"
  `include "od_backdoor.svh"
  `include "od_mem_image.svh"
  `include "od_ref_adapter.svh"
  `include "od_scoreboard.svh"
  `include "od_coverage.svh"
  `include "od_eot.svh"
  `include "od_commit_log.svh"
  `include "od_retire_monitor.svh"
  `include "od_watchdog.svh"
  `include "od_axi_txn.svh"
  `include "od_axi_checker.svh"
  `include "od_axi_scoreboard.svh"
  `include "od_axi_mst_driver.svh"
  `include "od_axi_mst_monitor.svh"
  `include "od_axi_traffic.svh"
  `include "od_axi_mst_agent.svh"
  `include "od_axi_slv_mem.svh"
  `include "od_axi_slv_driver.svh"
  `include "od_axi_slv_agent.svh"
  `include "od_axi_bank_probe.svh"
  `include "od_axi_cmd.svh"
  `include "od_axi_mbox.svh"
  `include "od_env.svh"

endpackage
