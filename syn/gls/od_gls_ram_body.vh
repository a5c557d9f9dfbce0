// od_gls_ram_body.vh: the body of the Icarus models of the ASAP7 fakeram7 macros for the
// gate-level check (make gls), included by syn/gls/fakeram7_<words>x<width>.v, which declare the
// macro's ports (clk, ce_in, we_in, addr_in, wd_in, rd_out) and the localparams Words and Width.
// Behaviour as the macro's LEF and Liberty views give it: every input is sampled at the rising
// edge of clk; with ce_in and we_in wd_in is written to the word at addr_in, with ce_in alone that
// word is read and rd_out shows it after the edge until the next edge. After a write or an edge
// without ce_in rd_out is unknown (X), as the views define it only after a read. An edge with
// ce_in, we_in or addr_in unknown (and ce_in possibly set) makes the addressed word, or every
// word when the address is unknown, unknown. The words start unknown; od_gls_tb.sv loads them
// through mem. Latency: read data the cycle after the read. Simulation only.

  reg     [Width-1:0] mem[0:Words-1];
  integer             i;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {Width{1'bx}};
    end else if (ce_in !== 1'b1 || (^we_in) === 1'bx || (^addr_in) === 1'bx) begin
      if ((^addr_in) === 1'bx) begin
        for (i = 0; i < Words; i = i + 1) mem[i] = {Width{1'bx}};
      end else begin
        mem[addr_in] = {Width{1'bx}};
      end
      rd_out <= {Width{1'bx}};
      $display("%m: unknown chip enable, write enable or address at %0t", $time);
    end else if (we_in) begin
      mem[addr_in] = wd_in;
      rd_out <= {Width{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end
