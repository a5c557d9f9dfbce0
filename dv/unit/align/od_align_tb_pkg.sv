// od_align_tb_pkg: classes of the align unit testbench (one class per file).
package od_align_tb_pkg;
  `include "od_align_rng.svh"
  `include "od_align_rvc_ref.svh"
  `include "od_align_cfg.svh"
  `include "od_align_line.svh"
  `include "od_align_gen.svh"
  `include "od_align_model.svh"
  `include "od_align_test.svh"
endpackage
