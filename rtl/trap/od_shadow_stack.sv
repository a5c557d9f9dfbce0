// od_shadow_stack: hardware shadow stack of the interrupt entries (doc/trap.rst, Shadow stack).
// Function: Cfg.shadow_depth entries in flops as a circular buffer with a bottom (oldest) index,
// a top index and a count. Push writes above the top, pop removes the top, the ID update rewrites
// the top entry's source ID (tail chain), spill removes the oldest, fill inserts the staging entry
// below the oldest. The staging entry is written word by word (odssdata writes); the window reads
// one word of the oldest entry. The spilled counter saturates at 255 and stops at 0.
// Latency: every operation takes effect at the clock edge; top_o, the window word and the
// counts are read from the registers in the same cycle (no forwarding of a write of the cycle).
// Handshakes: at most one of push, pop, ID update, spill, fill per cycle (asserted). Push needs a
// free entry, pop and ID update an entry (asserted: the sequencer checks them); spill with no
// entry and fill with no free entry are ignored (software commands), counter included.
module od_shadow_stack
  import od_pkg::*;
  import od_trap_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Hardware operations (sequencer)
    input logic push_i,  // push push_entry_i above the top
    input od_ss_entry_t push_entry_i,  // entry to push
    input logic pop_i,  // remove the top entry
    input logic upd_id_i,  // set the top entry's source ID
    input od_irq_pkg::irq_id_t upd_id_val_i,  // new ID
    // Software commands (odssctl writes at W)
    input logic spill_i,  // remove the oldest entry
    input logic fill_i,  // insert the staging entry as oldest
    // Staging entry and window (odssdata)
    input logic stg_we_i,  // write one staging word
    input ss_idx_t stg_idx_i,  // its word index
    input word_t stg_wdata_i,  // its value
    input ss_idx_t win_idx_i,  // window word index
    output word_t win_rdata_o,  // word of the oldest entry (or 0)
    // State
    output od_ss_entry_t top_o,  // top entry (when not empty)
    output logic empty_o,  // no hardware entry
    output logic full_o,  // Cfg.shadow_depth entries
    output logic [SSCTL_CNT_W-1:0] count_o,  // hardware entries in use
    output logic [SSCTL_SPL_W-1:0] spilled_o  // entries spilled to software
);

  // -----------------------------------------------------------------------------------------------
  // Parameters
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned Depth = Cfg.shadow_depth;
  localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [SSCTL_SPL_W-1:0] SpilledMax = '1;

  typedef logic [IdxW-1:0] idx_t;

  localparam idx_t LastIdx = idx_t'(Depth - 1);

  if ((Depth < 1) || (Depth >= (1 << SSCTL_CNT_W))) begin : g_check_depth
    $error("od_shadow_stack: shadow_depth must be 1 to 15 (odssctl count field)");
  end

  // Index arithmetic modulo Depth without a modulo operator
  function automatic idx_t idx_inc(idx_t i);
    return (i == LastIdx) ? '0 : i + idx_t'(1);
  endfunction

  function automatic idx_t idx_dec(idx_t i);
    return (i == '0) ? LastIdx : i - idx_t'(1);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  od_ss_entry_t [      Depth-1:0] ent_q;  // entries (datapath, written with enables)
  od_ss_entry_t                   stg_q;  // staging entry
  idx_t                           top_q;  // top entry; bot - 1 when empty
  idx_t                           bot_q;  // oldest entry
  logic         [SSCTL_CNT_W-1:0] cnt_q;
  logic         [SSCTL_SPL_W-1:0] spl_q;

  logic                           empty;
  logic                           full;
  logic                           spill_do;
  logic                           fill_do;

  assign empty    = (cnt_q == '0);
  assign full     = (cnt_q == SSCTL_CNT_W'(Depth));
  assign spill_do = spill_i & ~empty;
  assign fill_do  = fill_i & ~full;

  // -----------------------------------------------------------------------------------------------
  // Index and count next state
  // -----------------------------------------------------------------------------------------------
  idx_t                   top_d;
  idx_t                   bot_d;
  logic [SSCTL_CNT_W-1:0] cnt_d;
  idx_t                   wr_idx;  // entry written by push or fill

  always_comb begin : p_index
    top_d  = top_q;
    bot_d  = bot_q;
    cnt_d  = cnt_q;
    wr_idx = idx_inc(top_q);
    if (push_i) begin
      top_d = idx_inc(top_q);
      cnt_d = cnt_q + 1'b1;
    end else if (pop_i) begin
      top_d = idx_dec(top_q);
      cnt_d = cnt_q - 1'b1;
    end else if (spill_do) begin
      bot_d = idx_inc(bot_q);
      cnt_d = cnt_q - 1'b1;
    end else if (fill_do) begin
      wr_idx = idx_dec(bot_q);
      bot_d  = idx_dec(bot_q);
      cnt_d  = cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_index_q
    if (!rst_ni) begin
      top_q <= LastIdx;
      bot_q <= '0;
      cnt_q <= '0;
    end else begin
      top_q <= top_d;
      bot_q <= bot_d;
      cnt_q <= cnt_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Spilled counter: saturating at 255, not below 0
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_spilled_q
    if (!rst_ni) begin
      spl_q <= '0;
    end else if (spill_do && (spl_q != SpilledMax)) begin
      spl_q <= spl_q + 1'b1;
    end else if (fill_do && (spl_q != '0)) begin
      spl_q <= spl_q - 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Entries: a full write (push, fill) or the ID of the top entry (tail chain)
  // -----------------------------------------------------------------------------------------------
  od_ss_entry_t wr_data;

  assign wr_data = push_i ? push_entry_i : stg_q;

  for (genvar k = 0; k < Depth; k++) begin : g_ent
    logic we_full;
    logic we_id;

    assign we_full = (push_i || fill_do) && (wr_idx == idx_t'(k));
    assign we_id   = upd_id_i && (top_q == idx_t'(k));

    always_ff @(posedge clk_i) begin : p_ent_q
      if (we_full) begin
        ent_q[k] <= wr_data;
      end else if (we_id) begin
        ent_q[k].id <= upd_id_val_i;
      end
    end
  end

  // Staging entry: one word per odssdata write
  always_ff @(posedge clk_i) begin : p_stg_q
    if (stg_we_i) begin
      stg_q <= ss_word_write(stg_q, stg_idx_i, stg_wdata_i);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Reads
  // -----------------------------------------------------------------------------------------------
  od_ss_entry_t oldest;

  assign oldest = ent_q[bot_q];
  assign top_o = ent_q[top_q];
  assign win_rdata_o = (empty || (win_idx_i >= ss_idx_t'(SS_WORDS))) ? '0 : ss_word(
      oldest, win_idx_i
  );
  assign empty_o = empty;
  assign full_o = full;
  assign count_o = cnt_q;
  assign spilled_o = spl_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_ss_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {push_i, pop_i, upd_id_i, spill_i, fill_i}
  ))
  else $error("od_shadow_stack: more than one operation in a cycle");

  a_ss_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full)
  else $error("od_shadow_stack: push into a full stack");

  a_ss_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i || upd_id_i) |-> !empty)
  else $error("od_shadow_stack: pop or ID update of an empty stack");

  a_ss_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= SSCTL_CNT_W'(Depth))
  else $error("od_shadow_stack: count above the depth");

  a_ss_idx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(top_q) < Depth) && (int'(bot_q) < Depth))
  else $error("od_shadow_stack: index out of range");

  // The top is the entry count - 1 places above the bottom (modulo the depth; the sum is below
  // three times the depth, so two conditional subtractions wrap it)
  function automatic int unsigned exp_top(idx_t bot, logic [SSCTL_CNT_W-1:0] cnt);
    int unsigned t;
    t = int'(bot) + int'(cnt) + Depth - 1;
    if (t >= Depth) t = t - Depth;
    if (t >= Depth) t = t - Depth;
    return t;
  endfunction

  a_ss_top_bot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(top_q) == exp_top(bot_q, cnt_q))
  else $error("od_shadow_stack: top, bottom and count inconsistent");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
