// od_issue: steering and issue decision for the two-instruction D bundle.
// Function: combinational. The older instruction (position 0) issues when it is valid, its
// sources are ready (d_stall_i from the scoreboard), E1 can take a bundle, no serializing
// instruction is in E1, E2 or W, and, when it is serializing itself, E1, E2 and W are empty. It
// goes to the slot its class needs; an instruction allowed in both slots goes to slot 0 unless
// the younger one can only use slot 0. The younger instruction (position 1) issues with it when
// it fits the other slot, its own sources are ready, neither is serializing or unpairable, and
// it does not depend on the older one: GPR read or write of a GPR the older writes, static flag
// read or write of the flag the older writes, address-register or accumulator overlap, FPR read
// (rs1, rs2, rs3, FSW data) or write of an FPR the older writes. An
// instruction that does not issue stays in the align unit and is the older of the next bundle.
// consume_o (0, 1 or 2) goes to the align unit; it depends on the bundle's decoded class bits,
// registered scoreboard masks, registered pipeline state and the debug block d_block_i (a
// breakpoint compare of the align registers with registered state), a late input ANDed last.
// Outputs per slot: valid and the bundle position it takes (swap_o: slot 0 takes position 1).
// Latency: none (D stage). Handshakes: consume_o is the align unit's consume.
module od_issue
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // D bundle, by position ([0] older)
    input  od_dec_t [NUM_SLOT-1:0] d_dec_i,        // decoded instructions
    input  logic    [NUM_SLOT-1:0] d_stall_i,      // source not ready
    input  logic    [NUM_SLOT-1:0] d_block_i,      // debug: position may not issue (late)
    // Pipeline state (registered)
    input  logic                   e1_free_i,      // E1 takes a bundle
    input  logic                   pipe_empty_i,   // E1, E2 and W are empty
    input  logic                   serial_busy_i,  // a serializing one in flight
    // Issue decision
    output logic    [         1:0] consume_o,      // instructions taken (0..2)
    output logic    [NUM_SLOT-1:0] slot_valid_o,   // slot receives an instruction
    output logic                   swap_o,         // slot 0 takes position 1
    output logic    [NUM_SLOT-1:0] slot_older_o,   // slot holds the older one
    // Events
    output logic                   ev_dual_o,      // two instructions issue
    output logic                   ev_stall_o      // D waits on an interlock
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_issue: built for two slots");
  end
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_issue: unsupported configuration");
  end

  // Only the steering and dependency fields of the decoded records are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  od_dec_t o;  // older
  od_dec_t y;  // younger
  /* verilator lint_on UNUSEDSIGNAL */

  assign o = d_dec_i[0];
  assign y = d_dec_i[1];

  // -----------------------------------------------------------------------------------------------
  // Intra-bundle dependencies of the younger on the older
  // -----------------------------------------------------------------------------------------------
  function automatic logic gpr_match(logic en_a, reg_idx_t a, logic en_b, reg_idx_t b);
    return en_a && en_b && (a == b) && (a != '0);
  endfunction

  logic                 dep_gpr;
  logic                 dep_fpr;
  logic                 dep_sf;
  logic                 dep_ar;
  logic                 dep_acc;
  logic                 y_pr_gpr;
  logic [NUM_SFLAG-1:0] o_sf_wr;
  logic [NUM_SFLAG-1:0] y_sf_wr;

  assign y_pr_gpr = y.pred_dyn && !y.pred_acc;

  always_comb begin : p_dep_gpr
    dep_gpr = 1'b0;
    // read after write: A, B and the dynamic predicate register against rd and rd_y
    dep_gpr |= gpr_match(y.ra_en, y.ra, o.rd_we, o.rd);
    dep_gpr |= gpr_match(y.ra_en, y.ra, o.rd2_we, o.rd2);
    dep_gpr |= gpr_match(y.rb_en, y.rb, o.rd_we, o.rd);
    dep_gpr |= gpr_match(y.rb_en, y.rb, o.rd2_we, o.rd2);
    dep_gpr |= gpr_match(y_pr_gpr, y.pred_reg, o.rd_we, o.rd);
    dep_gpr |= gpr_match(y_pr_gpr, y.pred_reg, o.rd2_we, o.rd2);
    // write after write: one register is never written twice in one stage
    dep_gpr |= gpr_match(y.rd_we, y.rd, o.rd_we, o.rd);
    dep_gpr |= gpr_match(y.rd_we, y.rd, o.rd2_we, o.rd2);
    dep_gpr |= gpr_match(y.rd2_we, y.rd2, o.rd_we, o.rd);
    dep_gpr |= gpr_match(y.rd2_we, y.rd2, o.rd2_we, o.rd2);
  end

  // FPRs have no register 0: f0 is an ordinary register
  function automatic logic fpr_match(logic en_a, reg_idx_t a, logic en_b, reg_idx_t b);
    return en_a && en_b && (a == b);
  endfunction

  always_comb begin : p_dep_fpr
    dep_fpr = fpr_match(y.fa_en, y.fa, o.frd_we, o.frd) || fpr_match(y.fb_en, y.fb, o.frd_we, o.frd)
        || fpr_match(y.fc_en, y.fc, o.frd_we, o.frd) || fpr_match(y.frd_we, y.frd, o.frd_we, o.frd);
  end

  always_comb begin : p_dep_other
    o_sf_wr = o.sf_we ? ({{(NUM_SFLAG - 1) {1'b0}}, 1'b1} << o.sf_idx) : '0;
    y_sf_wr = y.sf_we ? ({{(NUM_SFLAG - 1) {1'b0}}, 1'b1} << y.sf_idx) : '0;
    dep_sf = |(o_sf_wr & (y.sf_rd | y_sf_wr));
    dep_ar = |(o.ar_wr & (y.ar_rd | y.ar_wr)) || |(o.ar_rd & y.ar_wr);
    dep_acc = |(o.acc_wr & (y.acc_rd | y.acc_wr)) || |(o.acc_rd & y.acc_wr) ||
              (y.pred_dyn && y.pred_acc && o.acc_wr[y.pred_reg[1:0]]);
  end

  // -----------------------------------------------------------------------------------------------
  // Steering
  // -----------------------------------------------------------------------------------------------
  logic o_slot;  // slot of the older instruction
  logic y_fits;  // the younger can use the other slot

  always_comb begin : p_steer
    if (o.slot0_ok && o.slot1_ok) begin
      // leave slot 0 to a younger instruction that can only use slot 0
      o_slot = y.valid && y.slot0_ok && !y.slot1_ok;
    end else begin
      o_slot = !o.slot0_ok;
    end
    y_fits = o_slot ? y.slot0_ok : y.slot1_ok;
  end

  // -----------------------------------------------------------------------------------------------
  // Issue decision
  // -----------------------------------------------------------------------------------------------
  logic o_issue;
  logic y_issue;

  // d_block_i (breakpoints, halt, step) arrives late: it enters at the end of both terms
  logic o_ready;  // the older may issue but for the debug block

  assign o_ready = o.valid && !d_stall_i[0] && e1_free_i && !serial_busy_i &&
                   !(o.serial && !pipe_empty_i);
  assign o_issue = o_ready && !d_block_i[0];
  assign y_issue = o_issue && !d_block_i[1] && y.valid && y_fits && !d_stall_i[1] &&
                   !o.serial && !y.serial && !o.no_pair && !y.no_pair &&
                   !dep_gpr && !dep_fpr && !dep_sf && !dep_ar && !dep_acc;

  always_comb begin : p_outputs
    consume_o             = {y_issue, o_issue && !y_issue};
    swap_o                = o_slot;
    slot_valid_o          = '0;
    slot_older_o          = '0;
    slot_valid_o[o_slot]  = o_issue;
    slot_older_o[o_slot]  = 1'b1;
    slot_valid_o[!o_slot] = y_issue;
  end

  assign ev_dual_o  = y_issue;
  // an interlock cycle, not a cycle blocked by debug
  assign ev_stall_o = o.valid && e1_free_i && !o_ready;

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational: the module has no clock; the bundle's own rules are checked with
  // reset in od_core_id)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin : p_assert
    if (o_issue) begin
      assert final (o_slot ? o.slot1_ok : o.slot0_ok)
      else $error("od_issue: older instruction steered to a slot it cannot use");
    end
    if (y_issue) begin
      assert final (o_slot ? y.slot0_ok : y.slot1_ok)
      else $error("od_issue: younger instruction steered to a slot it cannot use");
    end
  end

  // Issue rules of doc/core.rst (Issue and steering), checked on the outputs
  logic [1:0] n_slot;  // slots that receive an instruction
  logic       y_dep;  // the younger depends on the older (GPR, FPR or accumulator)

  assign n_slot = 2'(slot_valid_o[0]) + 2'(slot_valid_o[1]);

  // A GPR the older writes (x0 excluded) that the younger reads on A or B or writes
  function automatic logic a_gpr_dep(logic we, reg_idx_t r);
    return we && (r != '0) && ((y.ra_en && (y.ra == r)) || (y.rb_en && (y.rb == r)) ||
                               (y.rd_we && (y.rd == r)) || (y.rd2_we && (y.rd2 == r)));
  endfunction

  assign y_dep = a_gpr_dep(
      o.rd_we, o.rd
  ) || a_gpr_dep(
      o.rd2_we, o.rd2
  ) || (o.frd_we && ((y.fa_en && (y.fa == o.frd)) || (y.fb_en && (y.fb == o.frd)) ||
                     (y.fc_en && (y.fc == o.frd)) || (y.frd_we && (y.frd == o.frd)))) ||
      ((o.acc_wr & (y.acc_rd | y.acc_wr)) != '0);

  always_comb begin : p_assert_rules
    a_issue_consume :
    assert final ((consume_o != 2'd3) && (2'(consume_o) == n_slot) && (ev_dual_o == (n_slot == 2)))
    else $error("od_issue: consume %0d against %0d slots", consume_o, n_slot);
    a_issue_older_slot :
    assert final (slot_older_o == (swap_o ? 2'b10 : 2'b01))
    else $error("od_issue: older-slot mark does not follow the steering");
    // No issue under an interlock, a full E1, a serialization wait or a debug block
    a_issue_interlock :
    assert final (consume_o == 2'd0 || (o.valid && !d_stall_i[0] && !d_block_i[0] && e1_free_i &&
                                       !serial_busy_i && (!o.serial || pipe_empty_i)))
    else $error("od_issue: older instruction issued under an interlock");
    // Pairing: both valid, the younger ready and unblocked, neither serializing nor no_pair, no
    // dependency of the younger on the older
    a_issue_pair :
    assert final (consume_o != 2'd2 || (y.valid && !d_stall_i[1] && !d_block_i[1] && !o.serial &&
                                       !y.serial && !o.no_pair && !y.no_pair && !y_dep))
    else $error("od_issue: pair issued against the pairing rules");
    // Steering: an instruction allowed in both slots takes slot 0 unless the younger can only
    // use slot 0; a serializing instruction issues alone into slot 0
    a_issue_steer :
    assert final (consume_o == 2'd0 || !(o.slot0_ok && o.slot1_ok) ||
                  (swap_o == (y.valid && y.slot0_ok && !y.slot1_ok)))
    else $error("od_issue: instruction for both slots steered against the rule");
    a_issue_serial :
    assert final (consume_o == 2'd0 || !o.serial || ((consume_o == 2'd1) && !swap_o))
    else $error("od_issue: serializing instruction paired or not in slot 0");
  end
`endif

endmodule
