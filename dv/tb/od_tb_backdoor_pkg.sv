// od_tb_backdoor_pkg: od_tb_backdoor, the implementation of od_env_pkg::od_backdoor over the
// interface od_tb_backdoor_if instantiated in tb_top.
package od_tb_backdoor_pkg;

  `include "od_tb_backdoor.svh"

endpackage
