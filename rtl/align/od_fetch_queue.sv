// od_fetch_queue: the four-line fetch queue of the align unit, a circular buffer of flops.
// Function: one line (type line_t) is written per cycle at the tail, or two (a fetch line pair,
// the second after the first); every entry is visible to the
// align logic, which frees 0, 1 or 2 lines per cycle from the head (pop_i). flush_i empties the
// queue and restarts both pointers at entry 0; a line written in a flush cycle is dropped.
// Latency: a line written in cycle t is visible in entries_o from cycle t+1 (the align unit
// bypasses the write port itself; the entry written is head_o + count_o). count_o and head_o are
// registers.
// Handshakes: the writer never writes a full queue (room is reserved by the fetch unit from
// count_o); pop_i never exceeds count_o. Both are asserted.
module od_fetch_queue #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type line_t = logic [63:0],  // one queue entry (line and its fields)
    localparam int unsigned Lines = Cfg.fq_lines,
    localparam int unsigned PtrW = $clog2(Lines),
    localparam int unsigned CntW = $clog2(Lines + 1)
) (
    // Clock and reset
    input  logic              clk_i,        // core clock
    input  logic              rst_ni,       // asynchronous reset, active low
    // Control
    input  logic              flush_i,      // discard every line
    // Write port (end of F2)
    input  logic              wr_valid_i,   // write wr_line_i at the tail
    input  line_t             wr_line_i,    // line to write
    input  logic              wr2_valid_i,  // write wr2_line_i after it (with wr_valid_i)
    input  line_t             wr2_line_i,   // second line of a pair
    // Free port (align unit)
    input  logic  [      1:0] pop_i,        // lines freed at the head this cycle
    // State
    output line_t [Lines-1:0] entries_o,    // every entry, indexed by entry number
    output logic  [ PtrW-1:0] head_o,       // oldest entry
    output logic  [ CntW-1:0] count_o       // lines held
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks: the align unit's pointer arithmetic wraps modulo four entries.
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_fetch_queue: illegal configuration");
  end
  if (Lines != 4) begin : g_check_lines
    $error("od_fetch_queue: Cfg.fq_lines must be 4");
  end

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  line_t [Lines-1:0] mem_q;  // entries, written with an enable, not reset
  logic  [ PtrW-1:0] head_q;
  logic  [ PtrW-1:0] head_d;
  logic  [ CntW-1:0] count_q;
  logic  [ CntW-1:0] count_d;
  logic  [ PtrW-1:0] tail;
  logic              wr_en;  // write accepted (not flushed)
  logic              wr2_en;  // second write accepted
  logic  [ PtrW-1:0] tail2;  // entry of the second write

  assign tail   = head_q + PtrW'(count_q);
  assign wr_en  = wr_valid_i && !flush_i;
  assign wr2_en = wr_en && wr2_valid_i;
  assign tail2  = tail + PtrW'(1);

  // -----------------------------------------------------------------------------------------------
  // Pointer and count update
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    if (flush_i) begin
      head_d  = '0;
      count_d = '0;
    end else begin
      head_d  = head_q + pop_i;
      count_d = count_q - CntW'(pop_i) + CntW'(wr_en) + CntW'(wr2_en);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Storage: only the tail entry is written
  // -----------------------------------------------------------------------------------------------
  for (genvar e = 0; e < Lines; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (wr_en && (tail == PtrW'(unsigned'(e)))) begin
        mem_q[e] <= wr_line_i;
      end else if (wr2_en && (tail2 == PtrW'(unsigned'(e)))) begin
        mem_q[e] <= wr2_line_i;
      end
    end
  end

  assign entries_o = mem_q;
  assign head_o    = head_q;
  assign count_o   = count_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam logic [CntW-1:0] CntFull = CntW'(Lines);

  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && !flush_i |-> (count_q != CntFull)
  )
  else $error("od_fetch_queue: write into a full queue");

  a_pair_room :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    wr2_valid_i && !flush_i |-> wr_valid_i && (count_q < CntFull - CntW'(1))
  )
  else $error("od_fetch_queue: second line without the first or without two free entries");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |-> (CntW'(pop_i) <= count_q))
  else $error("od_fetch_queue: more lines freed than held");

  a_pop_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i != 2'd3)
  else $error("od_fetch_queue: at most two lines are freed per cycle");

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CntFull)
  else $error("od_fetch_queue: count beyond the queue size");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
