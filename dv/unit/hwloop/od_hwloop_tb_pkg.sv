// od_hwloop_tb_pkg: classes of the od_hwloop unit testbench.
package od_hwloop_tb_pkg;
  `include "od_hwloop_rng.svh"
  `include "od_hwloop_prog.svh"
  `include "od_hwloop_iss.svh"
endpackage
