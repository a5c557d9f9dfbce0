// od_sync (formal model with sampling uncertainty): the ports and parameters of
// rtl/common/od_sync.sv, for the proofs that must hold whichever way each synchronized bit
// resolves (doc/common.rst, od_sync: up to one cycle of sampling uncertainty per bit). The chain
// has one stage more than Stages; in every cycle the solver picks, per bit, the output of stage
// Stages (on time) or of stage Stages + 1 (one cycle late), so each change of each bit reaches
// q_o after Stages or Stages + 1 cycles, independently of the other bits (a pulse of one cycle
// may also be stretched to two or lost, as a metastable first stage can resolve it). Read only
// by the .sby files that list it instead of the RTL cell; never part of the design.
module od_sync #(
    parameter int unsigned             Stages     = 2,
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages:0][Width-1:0] chain_q;
  (* anyseq *) logic [Width-1:0] late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {(Stages + 1) {ResetValue}};
    end else begin
      chain_q <= {chain_q[Stages-1:0], d_i};
    end
  end

  for (genvar b = 0; b < Width; b++) begin : g_bit
    assign q_o[b] = late[b] ? chain_q[Stages][b] : chain_q[Stages-1][b];
  end

endmodule
