// od_irq_arb_tree_formal_top: formal harness of od_irq_arb_tree. Every input is free (chosen by
// the solver in every cycle); the checker bound by od_irq_arb_tree_bind.sv holds the model and
// the assertions. Sensor selects the sensor-hub configuration (16 + 5 sources, three groups),
// else npu-control (64 + 5 sources, nine groups).
module od_irq_arb_tree_formal_top
  import od_irq_pkg::*;
#(
    parameter bit Sensor = 1'b1,
    localparam od_pkg::od_cfg_t Cfg    = Sensor ? od_pkg::OD_CFG_SENSOR_HUB
                                                : od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned N = irq_num_src(Cfg),
    localparam int unsigned IdW = $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic      [  N-1:0] req_i,
    input  irq_prio_t [  N-1:0] prio_i,
    input  logic      [  N-1:0] drop_i,
    output logic                cand_valid_o,
    output logic      [IdW-1:0] cand_id_o,
    output irq_prio_t           cand_prio_o
);

  od_irq_arb_tree #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req_i),
      .prio_i      (prio_i),
      .drop_i      (drop_i),
      .cand_valid_o(cand_valid_o),
      .cand_id_o   (cand_id_o),
      .cand_prio_o (cand_prio_o)
  );

endmodule
