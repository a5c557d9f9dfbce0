// od_ram_1p (formal abstraction, dv/formal/tcm only): the one-port RAM of a TCM bank with its
// contents abstracted away. The ports and parameters are those of rtl/common/od_ram_1p.sv; the
// read word is chosen by the solver in every cycle, so every read and every merge of the bank may
// see a clean, a corrected or an uncorrectable word (and any data). This over-approximates the
// real RAM, whose read word is one the bank wrote or an arbitrary initial one: a property that
// holds here holds for the real RAM. The TCM arbiter's properties (od_tcm_arb_props.sv) do not
// depend on the data; the RAM's 2 x Depth x Width state bits are removed from the proof.
module od_ram_1p #(
    parameter int unsigned Depth = 256,  // words, at least 2
    parameter int unsigned Width = 32,  // bits per word, at least 1
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 32'd1
) (
    // Clock
    input  logic             clk_i,    // clock
    // Access port
    input  logic             req_i,    // access this cycle
    input  logic             we_i,     // write (with req_i); read otherwise
    input  logic [AddrW-1:0] addr_i,   // word address, below Depth
    input  logic [Width-1:0] wdata_i,  // write data
    output logic [Width-1:0] rdata_o   // read data: free in every cycle
);

  if (Depth < 2) begin : g_check_depth
    $error("od_ram_1p: Depth must be at least 2");
  end
  if (Width < 1) begin : g_check_width
    $error("od_ram_1p: Width must be at least 1");
  end

  (* anyseq *) logic [Width-1:0] free_word;

  assign rdata_o = free_word;

endmodule
