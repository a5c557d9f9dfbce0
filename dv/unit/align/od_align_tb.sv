// od_align_tb: unit testbench top of the align unit (od_align with its fetch queue and RVC
// expanders) and of od_rvc_expand alone. +test=NAME selects a named random seed of
// od_align_cfg, or rvc_all: every 16-bit parcel of quadrants 00, 01 and 10 through
// od_rvc_expand against the reference expansion; +list prints the test names. Prints
// "RESULT: PASS" or "RESULT: FAIL".
// Clock period 10 ns; inputs change after the falling edge. Assertions of the design are on
// (--assert); the properties below restate the bundle rules of the specification at the ports.
module od_align_tb;
  import od_align_tb_pkg::*;

  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;

  logic        clk;
  logic [15:0] rvc_parcel;
  logic [31:0] rvc_instr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_align_if u_if (.clk_i(clk));

  od_align #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (u_if.rst_ni),
    .fl_valid_i   (u_if.fl_valid_i),
    .fl_addr_i    (u_if.fl_addr_i),
    .fl_start_i   (u_if.fl_start_i),
    .fl_end_i     (u_if.fl_end_i),
    .fl_data_i    (u_if.fl_data_i),
    .fl_fault_i   (u_if.fl_fault_i),
    .fl_taken_i   (u_if.fl_taken_i),
    .fl_target_i  (u_if.fl_target_i),
    .fl_loop_end_i(u_if.fl_loop_end_i),
    // line pairs of fetch are exercised at the top level only
    .fl2_valid_i  (1'b0),
    .fl2_data_i   ('0),
    .fl2_fault_i  ('0),
    .fq_count_o   (u_if.fq_count_o),
    .flush_i      (u_if.flush_i),
    .bundle_o     (u_if.bundle_o),
    .consume_i    (u_if.consume_i)
  );

  od_rvc_expand #(
    .Cfg(Cfg)
  ) u_rvc (
    .parcel_i(rvc_parcel),
    .instr_o (rvc_instr)
  );

  // Every 16-bit parcel against the reference expansion
  task automatic rvc_all(output bit ok);
    int unsigned errors;
    int unsigned illegal;
    logic [31:0] exp;
    errors  = 0;
    illegal = 0;
    for (int unsigned p = 0; p < 65536; p++) begin
      if (p[1:0] == 2'b11) continue;
      rvc_parcel = 16'(p);
      #1;
      exp = od_align_rvc_ref::expand(16'(p));
      if (exp == 32'd0) illegal++;
      if (rvc_instr !== exp) begin
        if (errors < 20) begin
          $display("FAIL rvc_all: parcel %04h expected %08h got %08h", p, exp, rvc_instr);
        end
        errors++;
      end
    end
    $display("     rvc_all: 49152 parcels, %0d illegal, %0d mismatches", illegal, errors);
    ok = (errors == 0);
  endtask

  initial begin
    string        name;
    od_align_cfg  cfg;
    od_align_test test;
    bit           ok;
    string        names[$];
    rvc_parcel = 16'h0001;
    // +list: the tests run.sh runs, one per line
    if ($test$plusargs("list")) begin
      od_align_cfg::names(names);
      $display("TEST rvc_all");
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) begin
      name = "";
    end
    ok = 1'b0;
    if (name == "rvc_all") begin
      // od_align is held in reset with idle inputs while od_rvc_expand is swept
      u_if.rst_ni     = 1'b1;
      u_if.fl_valid_i = 1'b0;
      u_if.flush_i    = 1'b0;
      u_if.consume_i  = 2'd0;
      #1;
      u_if.rst_ni = 1'b0;
      rvc_all(ok);
    end else begin
      cfg = od_align_cfg::by_name(name);
      if (cfg == null) begin
        $display("FAIL unknown test '%s'", name);
      end else begin
        test = new(u_if, cfg);
        test.run();
        ok = test.report();
      end
    end
    $display("RESULT: %s %s", ok ? "PASS" : "FAIL", name);
    $finish;
  end

  // -----------------------------------------------------------------------------------------------
  // Port-level properties of the bundle (specification: Bundle, consume)
  // -----------------------------------------------------------------------------------------------
  a_inst1_needs_inst0: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.bundle_o[1].valid |-> u_if.bundle_o[0].valid
  ) else $error("inst[1] valid without inst[0]");

  a_count_range: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.fq_count_o <= 3'd4
  ) else $error("fq_count_o above 4");

  a_held_inst0: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.bundle_o[0].valid && u_if.consume_i == 2'd0 && !u_if.flush_i ##1 !u_if.flush_i
    |-> u_if.bundle_o[0] == $past(u_if.bundle_o[0])
  ) else $error("held inst[0] changed");

  a_held_inst1: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.bundle_o[1].valid && u_if.consume_i == 2'd0 && !u_if.flush_i ##1 !u_if.flush_i
    |-> u_if.bundle_o[1] == $past(u_if.bundle_o[1])
  ) else $error("held inst[1] changed or became invalid");

  a_flush_kills: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.flush_i |-> !u_if.bundle_o[0].valid && !u_if.bundle_o[1].valid
  ) else $error("valid bundle in a flush cycle");
endmodule
