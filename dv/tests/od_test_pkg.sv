// od_test_pkg: the top-level test classes (one per file) and the factory that selects one.
package od_test_pkg;

  `include "od_test_base.svh"
  `include "od_test_program.svh"
  `include "od_test_reset.svh"
  `include "od_test_axi_base.svh"
  `include "od_test_axi_errors.svh"
  `include "od_test_axi_traffic.svh"
  `include "od_test_axi_starve.svh"
  `include "od_test_axi_wrap.svh"
  `include "od_test_fir_axi.svh"
  `include "od_test_irq.svh"
  `include "od_test_irq_reset.svh"
  `include "od_test_ind_biu.svh"
  `include "od_test_ind_axi_slave.svh"
  `include "od_test_factory.svh"

endpackage
