// od_axi_cmd: one command of a test program to the AXI tests (od_axi_mbox), with the retire
// cycle and a snapshot of the AXI master monitor's beat counts taken when it retired.
class od_axi_cmd;
  bit [7:0]        cmd;
  bit [23:0]       arg;
  longint unsigned cycle;        // retire monitor cycle
  longint unsigned axi_cycle;    // AXI agent cycle at that point
  longint unsigned w_beats[4];   // od_axi_mst_monitor counts at that point (per TCM, errors)
  longint unsigned r_beats[4];

  function new(bit [7:0] c, bit [23:0] a);
    cmd = c;
    arg = a;
  endfunction
endclass
