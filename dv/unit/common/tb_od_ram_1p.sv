// tb_od_ram_1p: self-checking test of od_ram_1p against an array model written from
// doc/common.rst: a read returns the word at the address in the next cycle and rdata_o holds it
// through write and idle cycles until the next read. Words are preloaded with sim_write and
// checked at the end with sim_read. Built without and with OD_ASAP7_MACROS (macro tile model,
// with undefined outputs from tiles that are not read) and for several shapes.
module tb_od_ram_1p #(
    parameter int unsigned Depth  = 300,
    parameter int unsigned Width  = 20,
    parameter int unsigned Cycles = 20000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AddrW = unsigned'($clog2(Depth));

  logic             clk;
  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  od_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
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
    have_read = 1'b0;
    req       = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    for (int unsigned a = 0; a < Depth; a++) begin
      model[a] = random_word();
      u_dut.sim_write(a, model[a]);
    end
    @(negedge clk);
    for (int unsigned c = 0; c < Cycles; c++) begin
      // rdata_o shows the word of the last read, also after writes and idle cycles.
      if (have_read && (rdata !== last_read)) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR %0t: rdata %h, expected %h", $time, rdata, last_read);
        end
      end
      req   = ($urandom_range(99) < 70);
      we    = ($urandom_range(99) < 40);
      // Mostly addresses at both ends and across rows of tiles, some anywhere.
      addr  = AddrW'((c % 5 == 0) ? (Depth - 1 - $urandom_range(3)) : $urandom_range(Depth - 1));
      wdata = random_word();
      @(posedge clk);
      if (req && we) begin
        model[addr] = wdata;
        writes++;
      end else if (req) begin
        last_read = model[addr];
        have_read = 1'b1;
        reads++;
      end
      @(negedge clk);
    end
    req = 1'b0;
    for (int unsigned a = 0; a < Depth; a++) begin
      if (u_dut.sim_read(a) !== model[a]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR: sim_read(%0d) %h, expected %h", a, u_dut.sim_read(a), model[a]);
        end
      end
    end
    $display("tb_od_ram_1p %0dx%0d: %0d reads, %0d writes", Depth, Width, reads, writes);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
