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
// registered scoreboard masks, registered pipeline state and two late inputs ANDed last: the
// debug block d_block_i and the D exceptions d_exc_i (the legality check). The records come
// before od_decode's exception override; an excepting instruction is taken here as serializing
// and slot-0 only, without sources or interlock, exactly as the override would make it.
// Outputs per slot: valid and the bundle position it takes (swap_o: slot 0 takes position 1, the
// older instruction is in slot swap_o).
// Latency: none (D stage). Handshakes: consume_o is the align unit's consume.
module od_issue
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // D bundle, by position ([0] older)
    input  od_dec_t [NUM_SLOT-1:0] d_dec_i,        // decoded, before the exception override
    input  logic    [NUM_SLOT-1:0] d_exc_i,        // exception found in D (late)
    input  logic    [NUM_SLOT-1:0] d_stall_i,      // source not ready (ignored with d_exc_i)
    input  logic    [NUM_SLOT-1:0] d_block_i,      // debug: position may not issue (late)
    // Pipeline state (registered)
    input  logic                   e1_free_i,      // E1 takes a bundle
    input  logic                   pipe_empty_i,   // E1, E2 and W are empty
    input  logic                   serial_busy_i,  // a serializing one in flight
    // Issue decision
    output logic    [         1:0] consume_o,      // instructions taken (0..2)
    output logic    [NUM_SLOT-1:0] slot_valid_o,   // slot receives an instruction
    output logic                   swap_o,         // slot 0 takes position 1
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

  logic o_exc;  // the older has a D-stage exception
  logic y_exc;  // the younger has one

  assign o_exc = d_exc_i[0];
  assign y_exc = d_exc_i[1];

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

  // The exceptions enter last: an excepting older takes slot 0, an excepting younger only uses
  // slot 0 (and never issues with the older, so y_fits does not need it)
  logic o_both;  // the older may use both slots (before its exception)
  logic y_only0;  // the younger can only use slot 0

  assign o_both  = o.slot0_ok && o.slot1_ok;
  assign y_only0 = y.valid && ((y.slot0_ok && !y.slot1_ok) || y_exc);

  always_comb begin : p_steer
    if (o_both) begin
      // leave slot 0 to a younger instruction that can only use slot 0
      o_slot = !o_exc && y_only0;
    end else begin
      o_slot = !o_exc && !o.slot0_ok;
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

  // An excepting older has no source (no interlock) and waits for the empty pipeline; an
  // excepting instruction never pairs
  logic o_ready_ok;  // the older may issue if it has no exception
  logic o_ready_exc;  // ... if it has one
  logic y_pair;  // the younger pairs unless either has an exception

  assign o_ready_ok = o.valid && !d_stall_i[0] && e1_free_i && !serial_busy_i &&
                      !(o.serial && !pipe_empty_i);
  assign o_ready_exc = o.valid && e1_free_i && !serial_busy_i && pipe_empty_i;
  assign o_ready = o_exc ? o_ready_exc : o_ready_ok;
  assign o_issue = o_ready && !d_block_i[0];
  assign y_pair = o_ready_ok && !d_block_i[0] && !d_block_i[1] && y.valid && y_fits &&
                  !d_stall_i[1] && !o.serial && !y.serial && !o.no_pair && !y.no_pair &&
                  !dep_gpr && !dep_fpr && !dep_sf && !dep_ar && !dep_acc;
  assign y_issue = y_pair && !o_exc && !y_exc;

  always_comb begin : p_outputs
    consume_o             = {y_issue, o_issue && !y_issue};
    swap_o                = o_slot;
    slot_valid_o          = '0;
    slot_valid_o[o_slot]  = o_issue;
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
  // Slot and serialization bits as the exception override sets them: an excepting instruction is
  // serializing, slot 0 only, pairs with nothing and has no source
  logic o_s0;  // older may use slot 0
  logic o_s1;
  logic y_s0;
  logic y_s1;
  logic o_ser;  // older is serializing
  logic y_ser;

  assign o_s0  = o.slot0_ok | o_exc;
  assign o_s1  = o.slot1_ok & ~o_exc;
  assign y_s0  = y.slot0_ok | y_exc;
  assign y_s1  = y.slot1_ok & ~y_exc;
  assign o_ser = o.serial | o_exc;
  assign y_ser = y.serial | y_exc;

  always_comb begin : p_assert
    if (o_issue) begin
      assert final (o_slot ? o_s1 : o_s0)
      else $error("od_issue: older instruction steered to a slot it cannot use");
    end
    if (y_issue) begin
      assert final (o_slot ? y_s0 : y_s1)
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
    // The older instruction (position 0) is in the slot the steering names
    a_issue_older_slot :
    assert final (consume_o == 2'd0 || slot_valid_o[swap_o])
    else $error("od_issue: older instruction not in the slot of the steering");
    // No issue under an interlock, a full E1, a serialization wait or a debug block
    a_issue_interlock :
    assert final (consume_o == 2'd0 || (o.valid && (!d_stall_i[0] || o_exc) && !d_block_i[0] &&
                                       e1_free_i && !serial_busy_i && (!o_ser || pipe_empty_i)))
    else $error("od_issue: older instruction issued under an interlock");
    // Pairing: both valid, the younger ready and unblocked, neither serializing nor no_pair, no
    // dependency of the younger on the older
    a_issue_pair :
    assert final (consume_o != 2'd2 || (y.valid && !d_stall_i[1] && !d_block_i[1] && !o_ser &&
                                       !y_ser && !o.no_pair && !y.no_pair && !y_dep))
    else $error("od_issue: pair issued against the pairing rules");
    // Steering: an instruction allowed in both slots takes slot 0 unless the younger can only
    // use slot 0; a serializing instruction issues alone into slot 0
    a_issue_steer :
    assert final (consume_o == 2'd0 || !(o_s0 && o_s1) || (swap_o == (y.valid && y_s0 && !y_s1)))
    else $error("od_issue: instruction for both slots steered against the rule");
    a_issue_serial :
    assert final (consume_o == 2'd0 || !o_ser || ((consume_o == 2'd1) && !swap_o))
    else $error("od_issue: serializing instruction paired or not in slot 0");
  end
`endif

endmodule
