// od_trace_pack_props: properties of the trace packer (od_trace_pack), written from doc/trace.rst
// (Packet format, Pipeline, Sinks). Bound into every od_trace_pack by od_trace_pack_bind.sv:
// with FORMAL defined the expressions are immediate assertions and the environment rules are
// assumptions (SymbiYosys); otherwise both are concurrent assertions (Verilator, top-level
// bench), so the serializer is checked against the rules that the proof assumes.
// Model: a reference fill (bytes held: + the length of a taken packet, - 8 for a word that
// leaves, up to 8 when a pad completes a partial word in a cycle without a packet) and one
// tracked byte: the solver picks a byte of a taken packet; its position in the stream buffer
// falls by 8 with every word that leaves, and the word that carries it must hold its value.
// Properties: fill equal to the reference and below the 24-byte buffer; a word offered exactly
// when 8 bytes are held; a packet taken exactly when at most 7 bytes stay after this cycle's
// word; empty exactly with no byte; every byte at or above the fill zero (a pad byte is 0x00);
// the tracked byte held at its position and leaving in its lane with its value.
// Environment: a packet of 1 to 16 bytes, zero above its length (the serializer's rule).
module od_trace_pack_props #(
    parameter int unsigned BufBytes = 24,  // bytes of the packer's buffer
    parameter int unsigned FillW    = 5,   // bits of the fill
    parameter int unsigned PktBytes = 16,  // bytes of a packet field
    parameter int unsigned LenW     = 5    // bits of a packet length
) (
    // Clock and reset
    input logic                     clk_i,
    input logic                     rst_ni,
    // Packet in, pad request
    input logic                     pkt_valid_i,
    input logic                     pkt_ready_o,
    input logic [PktBytes-1:0][7:0] pkt_bytes_i,
    input logic [    LenW-1:0]      pkt_len_i,
    input logic                     pad_i,
    // Word out, status
    input logic                     word_valid_o,
    input logic                     word_ready_i,
    input logic [         7:0][7:0] word_o,
    input logic                     empty_o,
    // Internal state: the buffer and its fill
    input logic [BufBytes-1:0][7:0] buf_q,
    input logic [   FillW-1:0]      fill_q,
    // Tracked byte in simulation (the proof leaves both free in every cycle)
    input logic                     pick_i,        // track a byte of the packet taken now
    input logic [    LenW-2:0]      pick_idx_i     // its index in the packet
);

  localparam int unsigned PosW = FillW;  // positions 0 .. BufBytes - 1

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic [FillW-1:0] ref_fill_q;
  logic [FillW-1:0] ref_after;  // fill after this cycle's word
  logic             ref_out;  // a word leaves
  logic             ref_take;  // a packet is taken
  logic             ref_pad;  // a pad completes the partial word
  logic [FillW-1:0] ref_fill_d;
  logic             trk_q;  // a byte is tracked
  logic [ PosW-1:0] trk_pos_q;  // its position in the buffer
  logic [      7:0] trk_val_q;  // its value
  logic             trk_new;
  logic [ PosW-1:0] trk_pos_new;
  logic             trk_leave;  // the tracked byte leaves in this cycle's word
  logic             pick;
  logic [ LenW-2:0] pick_idx;

`ifdef FORMAL
  // A free word, read once into a register (the front end gives each read of an undriven net
  // a value of its own): the choice of this cycle is the free value of the cycle before
  (* anyseq *)logic [LenW-1:0] f_pick;
  logic [LenW-1:0] pick_w;
  logic            unused_pick;
  always_ff @(posedge clk_i) begin
    pick_w <= f_pick;
  end
  assign unused_pick = pick_i ^ (^pick_idx_i);
  assign pick        = pick_w[LenW-1];
  assign pick_idx    = pick_w[LenW-2:0];
`else
  assign pick     = pick_i;
  assign pick_idx = pick_idx_i;
`endif

  assign ref_out     = (ref_fill_q >= FillW'(8)) && word_ready_i;
  assign ref_after   = ref_out ? (ref_fill_q - FillW'(8)) : ref_fill_q;
  assign ref_take    = pkt_valid_i && (ref_after <= FillW'(7));
  assign ref_pad     = !ref_take && pad_i && (ref_after != '0) && (ref_after < FillW'(8));
  assign ref_fill_d  = ref_take ? (ref_after + FillW'(pkt_len_i)) : ref_pad ? FillW'(8) : ref_after;
  assign trk_new     = !trk_q && ref_take && pick && (LenW'(pick_idx) < pkt_len_i);
  assign trk_pos_new = ref_after + PosW'(pick_idx);
  assign trk_leave   = trk_q && ref_out && (trk_pos_q < PosW'(8));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_fill_q <= '0;
      trk_q      <= 1'b0;
      trk_pos_q  <= '0;
      trk_val_q  <= '0;
    end else begin
      ref_fill_q <= ref_fill_d;
      if (trk_new) begin
        trk_q     <= 1'b1;
        trk_pos_q <= trk_pos_new;
        trk_val_q <= pkt_bytes_i[pick_idx];
      end else if (trk_leave) begin
        trk_q <= 1'b0;
      end else if (trk_q && ref_out) begin
        trk_pos_q <= trk_pos_q - PosW'(8);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_fill;
  logic p_range;
  logic p_valid;
  logic p_ready;
  logic p_empty;
  logic p_zero;
  logic p_trk_held;
  logic p_trk_out;
  logic e_len;
  logic e_zero;

  assign p_fill     = (fill_q == ref_fill_q);
  assign p_range    = (fill_q < FillW'(BufBytes));
  assign p_valid    = (word_valid_o == (ref_fill_q >= FillW'(8)));
  assign p_ready    = (pkt_ready_o == (ref_after <= FillW'(7)));
  assign p_empty    = (empty_o == (ref_fill_q == '0));
  assign p_zero     = ((buf_q >> (8 * fill_q)) == '0);
  assign p_trk_held = !trk_q || ((trk_pos_q < ref_fill_q) && (buf_q[trk_pos_q] == trk_val_q));
  assign p_trk_out  = !trk_leave || (word_o[trk_pos_q[2:0]] == trk_val_q);
  assign e_len      = !pkt_valid_i || ((pkt_len_i != '0) && (32'(pkt_len_i) <= PktBytes));
  assign e_zero     = !pkt_valid_i || ((pkt_bytes_i >> (8 * pkt_len_i)) == '0);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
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
      assume (e_len);
      assume (e_zero);
      f_fill : assert (p_fill);
      f_range : assert (p_range);
      f_valid : assert (p_valid);
      f_ready : assert (p_ready);
      f_empty : assert (p_empty);
      f_zero : assert (p_zero);
      f_trk_held : assert (p_trk_held);
      f_trk_out : assert (p_trk_out);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fill)
  else $error("od_trace_pack_props: fill %0d, reference %0d", fill_q, ref_fill_q);
  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("od_trace_pack_props: fill %0d beyond the buffer", fill_q);
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid)
  else
    $error("od_trace_pack_props: word valid %0d with reference fill %0d", word_valid_o, ref_fill_q);
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_ready)
  else
    $error(
        "od_trace_pack_props: packet ready %0d with %0d bytes after the word",
        pkt_ready_o,
        ref_after
    );
  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_empty)
  else $error("od_trace_pack_props: empty %0d with reference fill %0d", empty_o, ref_fill_q);
  a_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_zero)
  else $error("od_trace_pack_props: a buffer byte at or above the fill is not zero");
  a_trk_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_trk_held)
  else $error("od_trace_pack_props: tracked byte lost from buffer position %0d", trk_pos_q);
  a_trk_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_trk_out)
  else
    $error(
        "od_trace_pack_props: tracked byte 0x%02h left in lane %0d with another value",
        trk_val_q,
        trk_pos_q[2:0]
    );
  a_env_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_len)
  else $error("od_trace_pack_props: packet length %0d out of range", pkt_len_i);
  a_env_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_zero)
  else $error("od_trace_pack_props: packet bytes beyond its length are not zero");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
