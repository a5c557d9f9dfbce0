// od_fifo_props: properties of od_fifo observed at its ports, written from the od_fifo section
// of doc/common.rst. Instantiated beside the FIFO by the formal top (FORMAL defined: immediate
// assertions, which SymbiYosys takes) and by the unit testbench (concurrent SVA for Verilator);
// both forms check the same expressions.
// Model: a count of stored words (push adds one, pop removes one, flush clears; a fall-through
// word pushed and popped in one cycle nets zero) and one tracked word. track_i marks the word
// pushed in this cycle as tracked (ignored while a word is tracked); its value and the number of
// older stored words are recorded, the count of older words goes down with every pop, and when
// it reaches zero the tracked word must be presented at the output.
// Properties: no push when full, no output word without a stored or fall-through word, count_o
// equals the model count, the tracked word leaves in order with its value, a fall-through word
// equals the input, a presented word stays until taken or flushed.
module od_fifo_props #(
    parameter  int unsigned Depth       = 2,
    parameter  int unsigned DataW       = 8,
    parameter  bit          FallThrough = 1'b0,
    localparam int unsigned CntW        = unsigned'($clog2(Depth + 1))
) (
    // Clock and reset of the FIFO
    input logic             clk_i,
    input logic             rst_ni,
    // FIFO ports
    input logic             flush_i,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [DataW-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [DataW-1:0] out_data_o,
    input logic [ CntW-1:0] count_o,
    // Verification control
    input logic             track_i       // track the word pushed in this cycle
);

  localparam logic [CntW-1:0] CntFull = CntW'(Depth);

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  logic             push;
  logic             pop;
  logic             model_empty;
  logic             start_track;
  logic [ CntW-1:0] model_cnt_q;  // stored words
  logic             tracking_q;  // a tracked word is stored
  logic [ CntW-1:0] ahead_q;  // stored words older than the tracked word
  logic [DataW-1:0] track_data_q;  // value of the tracked word

  assign push        = in_valid_i & in_ready_o;
  assign pop         = out_valid_o & out_ready_i;
  assign model_empty = (model_cnt_q == '0);
  // A word pushed into an empty fall-through FIFO and popped in the same cycle is never stored.
  assign start_track = track_i & push & ~flush_i & ~tracking_q & ~(model_empty & pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_cnt_q <= '0;
    end else if (flush_i) begin
      model_cnt_q <= '0;
    end else if (push && !pop) begin
      model_cnt_q <= model_cnt_q + 1'b1;
    end else if (pop && !push) begin
      model_cnt_q <= model_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (start_track) begin
      tracking_q <= 1'b1;
      ahead_q    <= model_cnt_q - CntW'(pop);
    end else if (tracking_q && pop) begin
      tracking_q <= (ahead_q != '0);
      ahead_q    <= (ahead_q != '0) ? ahead_q - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_track) begin
      track_data_q <= in_data_i;
    end
  end

  // Previous-cycle output state for the hold property
  logic             past_valid_q;
  logic             prev_hold_q;  // an output word was presented and not taken, no flush
  logic [DataW-1:0] prev_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      prev_hold_q  <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      prev_hold_q  <= out_valid_o & ~out_ready_i & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_data_q <= out_data_o;
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each must hold in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_no_overflow;
  logic p_no_underflow;
  logic p_count;
  logic p_track_valid;
  logic p_track_data;
  logic p_ahead;
  logic p_fall_through;
  logic p_out_hold;

  assign p_no_overflow = !(push && (model_cnt_q == CntFull));
  assign p_no_underflow = !out_valid_o || !model_empty || (FallThrough && in_valid_i);
  assign p_count = (count_o == model_cnt_q);
  assign p_track_valid = !(tracking_q && (ahead_q == '0)) || out_valid_o;
  assign p_track_data = !(tracking_q && (ahead_q == '0)) || (out_data_o == track_data_q);
  assign p_ahead = !tracking_q || (ahead_q < model_cnt_q);
  assign p_fall_through = !(out_valid_o && model_empty) || (out_data_o == in_data_i);
  assign p_out_hold     = !(past_valid_q && prev_hold_q) ||
                          (out_valid_o && (out_data_o == prev_data_q));

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      f_no_overflow : assert (p_no_overflow);
      f_no_underflow : assert (p_no_underflow);
      f_count : assert (p_count);
      f_track_valid : assert (p_track_valid);
      f_track_data : assert (p_track_data);
      f_ahead : assert (p_ahead);
      f_fall_through : assert (p_fall_through);
      f_out_hold : assert (p_out_hold);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_no_overflow)
  else $error("od_fifo_props: push into a full FIFO");
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_no_underflow)
  else $error("od_fifo_props: output valid without a word");
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("od_fifo_props: count_o %0d, model %0d", count_o, model_cnt_q);
  a_track_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_track_valid)
  else $error("od_fifo_props: tracked word at the head but output not valid");
  a_track_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_track_data)
  else $error("od_fifo_props: head %h, tracked word %h", out_data_o, track_data_q);
  a_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ahead)
  else $error("od_fifo_props: tracked word beyond the stored words");
  a_fall_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fall_through)
  else $error("od_fifo_props: fall-through word differs from the input");
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out_hold)
  else $error("od_fifo_props: presented word withdrawn or changed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
