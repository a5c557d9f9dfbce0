// tb_od_ram_1r1w: self-checking test of od_ram_1r1w against an array model written from
// doc/common.rst: masked writes change only the selected lanes, a read returns the word in the
// next cycle (the old word when the same address is written in that cycle) and rdata_o holds it
// until the next read. Words are preloaded with sim_write and checked at the end with sim_read.
// Built without and with OD_ASAP7_MACROS (macro tile model) and for several shapes.
module tb_od_ram_1r1w #(
    parameter int unsigned Depth  = 32,
    parameter int unsigned Width  = 64,
    parameter int unsigned MaskW  = 8,
    parameter int unsigned Cycles = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AddrW = unsigned'($clog2(Depth));
  localparam int unsigned LaneW = Width / MaskW;

  logic             clk;
  logic             rd_req;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rdata;
  logic             wr_req;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic [MaskW-1:0] wr_mask;

  od_ram_1r1w #(
      .Depth(Depth),
      .Width(Width),
      .MaskW(MaskW)
  ) u_dut (
      .clk_i    (clk),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_addr),
      .rdata_o  (rdata),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic        [Width-1:0] model     [Depth];
  logic        [Width-1:0] last_read;
  bit                      have_read;
  int unsigned             errors;
  int unsigned             reads;
  int unsigned             writes;
  int unsigned             same_addr;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] w;
    for (int unsigned i = 0; i < Width; i++) begin
      w[i] = 1'($urandom_range(1));
    end
    return w;
  endfunction

  initial begin
    errors    = 0;
    reads     = 0;
    writes    = 0;
    same_addr = 0;
    have_read = 1'b0;
    rd_req    = 1'b0;
    rd_addr   = '0;
    wr_req    = 1'b0;
    wr_addr   = '0;
    wr_data   = '0;
    wr_mask   = '0;
    for (int unsigned a = 0; a < Depth; a++) begin
      model[a] = random_word();
      u_dut.sim_write(a, model[a]);
    end
    @(negedge clk);
    for (int unsigned c = 0; c < Cycles; c++) begin
      if (have_read && (rdata !== last_read)) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR %0t: rdata %h, expected %h", $time, rdata, last_read);
        end
      end
      rd_req  = ($urandom_range(99) < 60);
      wr_req  = ($urandom_range(99) < 50);
      rd_addr = AddrW'($urandom_range(Depth - 1));
      wr_addr = (c % 4 == 0) ? rd_addr : AddrW'($urandom_range(Depth - 1));
      wr_data = random_word();
      for (int unsigned l = 0; l < MaskW; l++) begin
        wr_mask[l] = 1'($urandom_range(1));
      end
      @(posedge clk);
      // The read sees the array before this cycle's write.
      if (rd_req) begin
        last_read = model[rd_addr];
        have_read = 1'b1;
        reads++;
        if (wr_req && (wr_addr == rd_addr)) begin
          same_addr++;
        end
      end
      if (wr_req) begin
        for (int unsigned l = 0; l < MaskW; l++) begin
          if (wr_mask[l]) begin
            model[wr_addr][l*LaneW+:LaneW] = wr_data[l*LaneW+:LaneW];
          end
        end
        writes++;
      end
      @(negedge clk);
    end
    rd_req = 1'b0;
    wr_req = 1'b0;
    for (int unsigned a = 0; a < Depth; a++) begin
      if (u_dut.sim_read(a) !== model[a]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR: sim_read(%0d) %h, expected %h", a, u_dut.sim_read(a), model[a]);
        end
      end
    end
    $display("tb_od_ram_1r1w %0dx%0d mask %0d: %0d reads, %0d writes, %0d same-address", Depth,
             Width, MaskW, reads, writes, same_addr);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
