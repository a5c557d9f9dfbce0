// od_fifo: synchronous FIFO of Depth entries of type T, stored in flops.
// Handshakes: valid/ready on both sides; an entry moves when valid and ready are both set.
// in_ready_o is set when the FIFO is not full and depends on registered state only (a full FIFO
// does not accept in the cycle it pops). out_valid_o is set when an entry is stored; with
// FallThrough = 1 an empty FIFO also presents in_data_i combinationally, and a word accepted on
// both sides in one cycle is not stored.
// Latency: FallThrough = 0: a pushed entry is visible at the output in the next cycle; full
// throughput needs Depth >= 2. FallThrough = 1: zero cycles when empty.
// flush_i: empties the FIFO at the end of the cycle; a word pushed in that cycle is discarded, a
// word popped in that cycle is delivered.
// count_o: stored entries (registered; the fall-through word is not counted).
// Pointers wrap by compare with Depth-1, so Depth need not be a power of two. Storage registers
// are written with an enable and not reset; pointers and count are reset.
module od_fifo #(
    parameter int unsigned Depth = 2,  // entries, at least 1
    parameter type T = logic [31:0],  // entry type
    parameter bit FallThrough = 1'b0,  // present the input when empty
    localparam int unsigned CntW = unsigned'($clog2(Depth + 1))
) (
    // Clock and reset
    input  logic            clk_i,        // clock
    input  logic            rst_ni,       // asynchronous reset, active low
    // Control
    input  logic            flush_i,      // discard all entries
    // Input side
    input  logic            in_valid_i,   // in_data_i is valid
    output logic            in_ready_o,   // the FIFO takes in_data_i
    input  T                in_data_i,    // entry to store
    // Output side
    output logic            out_valid_o,  // out_data_o is valid
    input  logic            out_ready_i,  // the consumer takes out_data_o
    output T                out_data_o,   // oldest entry
    // Status
    output logic [CntW-1:0] count_o       // stored entries
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (Depth < 1) begin : g_check_depth
    $error("od_fifo: Depth must be at least 1");
  end

  localparam int unsigned PtrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 32'd1;
  localparam logic [PtrW-1:0] PtrLast = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] CntFull = CntW'(Depth);

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  T mem_q[Depth];  // storage, written with an enable, not reset
  logic [PtrW-1:0] wr_ptr_q;  // next entry to write
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;  // oldest entry
  logic [PtrW-1:0] rd_ptr_d;
  logic [CntW-1:0] count_q;  // stored entries
  logic [CntW-1:0] count_d;

  // -----------------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------------
  logic empty;
  logic push;  // input handshake
  logic pop;  // output handshake
  logic bypass;  // fall-through word taken by the consumer in the cycle it arrives
  logic store;  // write the input word into the storage
  logic drain;  // remove the oldest stored entry

  assign empty      = (count_q == '0);
  assign in_ready_o = (count_q != CntFull);
  assign push       = in_valid_i & in_ready_o;
  assign pop        = out_valid_o & out_ready_i;

  if (FallThrough) begin : g_out_fall_through
    assign out_valid_o = ~empty | in_valid_i;
    assign out_data_o  = empty ? in_data_i : mem_q[rd_ptr_q];
    assign bypass      = empty & push & out_ready_i;
  end else begin : g_out_registered
    assign out_valid_o = ~empty;
    assign out_data_o  = mem_q[rd_ptr_q];
    assign bypass      = 1'b0;
  end

  assign store = push & ~bypass;
  assign drain = pop & ~empty;

  // -----------------------------------------------------------------------------------------------
  // Next state: pointers wrap at Depth-1; flush has priority
  // -----------------------------------------------------------------------------------------------
  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrLast) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
    end else if (store) begin
      wr_ptr_d = ptr_inc(wr_ptr_q);
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      rd_ptr_d = '0;
    end else if (drain) begin
      rd_ptr_d = ptr_inc(rd_ptr_q);
    end
  end

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (store && !drain) begin
      count_d = count_q + 1'b1;
    end else if (drain && !store) begin
      count_d = count_q - 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  assign count_o = count_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Entries between the read and the write pointer, modulo Depth (0 for both empty and full).
  int unsigned ptr_span;
  assign ptr_span = (wr_ptr_q >= rd_ptr_q) ? 32'(wr_ptr_q) - 32'(rd_ptr_q)
                                           : Depth - 32'(rd_ptr_q) + 32'(wr_ptr_q);

  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // Range checks exist only where the register can hold values above the limit.
  if ((1 << CntW) - 1 > Depth) begin : g_count_range
    a_fifo_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CntFull)
    else $error("od_fifo: count above Depth");
  end

  if ((1 << PtrW) > Depth) begin : g_ptr_range
    a_fifo_ptr_range :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni) (wr_ptr_q <= PtrLast) && (rd_ptr_q <= PtrLast)
    )
    else $error("od_fifo: pointer out of range");
  end

  a_fifo_count_ptr :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (count_q == CntFull) ? (ptr_span == 0) : (ptr_span == 32'(count_q))
  )
  else $error("od_fifo: count does not match the pointers");

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == CntFull) |-> !in_ready_o)
  else $error("od_fifo: full FIFO accepts a push");

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !empty)
  else $error("od_fifo: pop from an empty FIFO");

  // A presented entry stays presented, unchanged, until it is taken or the FIFO is flushed.
  a_fifo_out_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("od_fifo: output entry withdrawn or changed before it was taken");

  a_fifo_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> (count_q == '0))
  else $error("od_fifo: flush did not empty the FIFO");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
