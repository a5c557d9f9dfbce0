Timing
======

This page gives the timing targets of Omaha-DSP, the way they are measured, and the measured figures
for the whole block and each unit. The targets are the requirement's: the core and AXI clock
``clk_i`` at 400 MHz (2.5 ns) and the debug clock ``dbg_clk_i`` at 100 MHz (10 ns), at the ASAP7
slow corner. A result never changes a target. A unit that misses its target is listed as missing,
with its best figure, in the known-issues list.

Targets
-------

===========================  ==========  =====================================================
clock                        period      corner and scope
===========================  ==========  =====================================================
``clk_i`` (core, AXI)        2.5 ns      ASAP7 WC (SS, 0.63 V, 100 C), every register-to-register
                                         path; ports with 30 % of the period outside the block
``dbg_clk_i`` (APB debug)    10 ns       same corner; the two clocks are asynchronous and cross
                                         only through the common CDC cells
===========================  ==========  =====================================================

Hold is checked only after clock-tree synthesis (``make pnr``), at both corners (WC and BC).

Make targets
------------

All targets run from the repository root; ``syn/syn.mk`` holds them and the settings of the
flow, and every result goes to ``build/syn/``. At most two synthesis jobs should run at a time on
a shared machine; each uses ``SYN_NUM_CORES`` (2) threads.

``make synth [CFG=npu|sensor]``
    Synthesizes ``od_dsp_top`` in the configuration (npu-control by default) with the stock
    OpenROAD-flow-scripts (ORFS) synthesis, then times the netlist at WC against
    ``syn/od_dsp.sdc``. Writes ``build/syn/<cfg>/timing.rpt`` (worst setup slack, worst path of
    each kind, the 20 worst paths by end point and by distinct start and end signal, full reports
    with per-stage delays, cell count and area), ``distinct.rpt``, ``check_setup.rpt`` (registers
    without a clock, unconstrained end points and ports, combinational loops), ``cell_usage.rpt``,
    ``synth_stat.txt`` (Yosys) and ``summary.txt``. About 10 minutes for npu-control, 8 for
    sensor-hub, on two threads. A combinational loop is reported as invalidating the figures.
    ``SYN_STRICT=1`` makes a negative slack or a loop fail the target. ``SYN_HIER=1`` keeps the
    unit hierarchy (to locate a path) and ``SYN_ABC_PS`` sets ABC's delay target; both write to
    folders of their own.

``make synth-unit UNIT=<module> [CFG=npu|sensor]``
    Synthesizes one module as the top (the configuration struct is applied when the module has
    the ``Cfg`` parameter; other parameters keep their defaults) and times it at 2.5 ns with
    ``syn/od_unit.sdc``: every input driven by a flop's clock-to-Q arc, every output captured with
    a flop's setup time and load. The unit's own logic thus gets the full cycle; a path that only
    closes at the top (through another unit) is measured by ``make synth``. With
    ``OD_UNIT_IO_PCT=30`` the ports get the block-boundary budget of ``syn/od_dsp.sdc`` instead.
    Writes ``build/syn/unit/<module>_<cfg>/`` with the same files as ``make synth``.

``make synth-units [CFG=]``
    ``synth-unit`` for every module of the unit file lists (``rtl/<unit>/<unit>.f``, packages
    excluded), one line per unit; ``-j2`` runs two at once.

``make pnr [CFG=sensor] [UNIT=<module>] [SYN_PNR_WHOLE=1]``
    The release check: ORFS to a routed layout (``finish``), then setup and hold at WC and BC
    with propagated clocks and extracted parasitics; fails on a router DRC violation or a negative
    slack. The sensor-hub top synthesizes to about 137,000 cells, past the 40,000 for which the
    requirement allows a whole-block layout, so by default ``make pnr`` takes the units of
    ``SYN_PNR_UNITS`` (the units ``od_core`` and ``od_dsp_top`` instantiate) one by one with
    ``syn/unit/config.mk`` and ``syn/od_unit.sdc`` (a repeated unit once), the ports with the
    30 % budget of ``syn/od_dsp.sdc``. It runs for hours; it is not part of CI.

Flow settings
-------------

* ORFS on the ``asap7`` platform, RVT cells, ``SYN_HDL_FRONTEND = slang`` with ``OD_ASAP7_MACROS``
  defined, so ``od_ram_1p`` tiles arrays above 4,096 bits onto the fakeram7 macros. The macro
  lists are ``syn/npu/macros.mk`` (24 x ``fakeram7_2048x39``) and ``syn/sensor/macros.mk``
  (16 x ``fakeram7_128x64``, 8 x ``fakeram7_256x32``); a macro missing from the list stops
  synthesis.
* Flat synthesis, ``SYNTH_ARGS = -noabc`` with the flow's Kogge-Stone carry map and no ASAP7
  adder-cell map, ABC mapping at the slow corner with a 2,500 ps target. The configuration struct
  is passed as a top-level parameter (``VERILOG_TOP_PARAMS = Cfg od_pkg::OD_CFG_...``).
* ``OD_ASAP7_CELLS`` is defined too (``syn/common.mk``, synthesis only): ``od_clk_gate``
  instantiates the platform's integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` instead of the
  latch-and-AND model (doc/common.rst, "Clock gate"). Its enable (ENA) and scan-enable (SE) pins
  are timed as clock-gating setup and hold checks against the rising clock edge; nothing in
  ``syn/od_dsp.sdc`` or ``syn/od_unit.sdc`` disables them (no ``set_disable_clock_gating_check``,
  ``set_clock_gating_check``, ``set_case_analysis``, ``set_false_path`` or
  ``set_disable_timing``). The report (``syn/report.tcl``) counts these end points in the
  worst slack and the path tables, not under "to flops" or "to latches".
* ``syn/od_dsp_flow.sdc`` is the flow's entry constraint file: it supplies
  ``remove_from_collection``, which OpenSTA lacks, and reads ``syn/od_dsp.sdc``.

What a synthesis figure includes and leaves out:

* Clocks are ideal (no tree, no skew); the 50 ps uncertainty of the SDC is applied.
* There are no wire parasitics: wires add delay after placement that synthesis does not see, so
  a small synthesis margin is the first thing to check after ``make pnr``.
* High-fanout nets carry the buffer chains ABC inserts; placement rebuilds them as trees, which
  are usually faster.
* The asynchronous reset is not buffered before placement, so recovery and removal checks are
  left out until ``make pnr``; only data pins are timed.
* The fakeram7 macros have one Liberty view (typical, 0.7 V, 25 C) that serves both corners: their
  218 ps clock-to-output and 50 ps setup are not slow-corner figures.

Results
-------

Measured on 2026-12-18 and 2026-12-19 on the RTL of those days, while units were still landing;
each table gives the date of its figures. The whole configuration was measured with
``make synth``; each unit with ``make synth-unit UNIT=<module> CFG=<cfg>``. Slacks are worst
setup slacks at WC, after synthesis.

Whole design
~~~~~~~~~~~~

Measured on 2026-12-19 with ``make synth CFG=npu`` and ``make synth CFG=sensor``, with the units
the top level instantiated that day (the BIU included; the FPU, the interrupt controller, PMP and
the debug unit not yet). The worst slack of every end point is given first, then that of the flop
and macro data pins, as the clock-gate latches borrow time (see below).

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 14 46

   * - configuration
     - slack
     - cells
     - area (um2)
     - critical paths
   * - npu-control
     - 0 ps at a latch (207 ps borrowed), met; data pins +324 ps; outputs +1249 ps; inputs
       +286 ps
     - 182,417 cells, 24 macros
     - 22,856 cells, 81,288 macros
     - (1) W valid (the commit decision) into the enable latch of the MAC accumulator clock gate
       (``u_core.u_mac.u_cg_acc``), arriving 1,407 ps after the edge, 207 ps after the latch
       opens. (2) The F2 line register through the loop-buffer tag compare into the enable
       latch of the loop-buffer data clock gate, +285 ps. (3) The address-register index of the
       E1 LSU request (``u_core.u_ex.lsu_req_o``, field ``ar``) through the address-register view
       of ``od_agu``, the pre-modify and modulo update and the bank and row select into the X
       DTCM macro address, +324 ps. (4) The 64-bit counters of ``od_csr``, +386 ps; the MAC W
       accumulator index into the accumulator write data, +396 ps.
   * - sensor-hub
     - 0 ps at a latch (39 ps borrowed), met; data pins +280 ps; outputs +1228 ps; inputs
       +260 ps
     - 139,303 cells, 24 macros
     - 17,258 cells, 8,587 macros
     - (1) The same MAC accumulator clock-gate enable, 39 ps after the latch opens; the MAC E2
       clock-gate enable follows at +252 ps. (2) The address-register index into the Y DTCM
       macro write data, +280 ps, and into the macro addresses from +294 ps.

The top level did not yet instantiate the debug unit: its debug clock domain held only the reset
synchronizer and the idle APB response, and no ``dbg_clk_i`` path is among the worst paths. The
debug unit alone (``od_dbg``, below) meets both of its clocks.

Latch end points (figures above, measured while synthesis mapped the latch-and-AND model of
``od_clk_gate``; the clock gate is now the platform cell, see "Clock-gate cell" below): the clock
gates hold their enable in a latch that is open while the clock is low. A path into the latch may
arrive after the latch opens and borrow time up to the rising edge; the timer then reports 0 ps
slack at the latch and passes the borrowed time on to the gating cell, whose clock-gating check it
also times. Such a path meets timing, but it spends the margin the gate would otherwise keep, and
the enable logic is the first to restructure.

Reading these figures: ABC maps towards its delay target (the period) and gives up speed for area
on every path that its own estimate puts inside the target, so in a design of this size the
slacks gather just above zero and a small margin does not by itself mean deep logic. The buffer
chains, on the other hand, are real fan-out: a select that drives a thousand inputs stays slow
after placement too, where it becomes a tree of a few levels plus the wire it spans.
``SYN_HIER=1`` keeps the unit boundaries and shows where a path runs; ``SYN_ABC_PS`` tightens
the mapping target to show the margin paths really have.

With the FPU in the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured on 2026-12-19 with ``make synth CFG=sensor`` (written to a build folder of its own with
``SYN_BUILD``), on the top level with the F extension connected (``od_core_fp``, ``od_fpu``, the
FPR file and FP scoreboard in ``od_core_id``, the registered retire bundle); npu-control was not
run with the FPU.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 14 46

   * - RTL
     - slack
     - cells
     - area (um2)
     - critical paths
   * - first connection (FPU operation decoded in E1 from the instruction bits, clock-gate
       enables equal to the load enables)
     - 0 ps at a latch (782 ps borrowed), met; data pins +258 ps; outputs +1260 ps; inputs
       +280 ps
     - 167,923 cells, 24 macros
     - 20,943 cells, 8,587 macros
     - (1) The slot-0 E1 operands through the JALR adder and the mispredict compare into the
       slot-1 kill, the divider's cancel and the enable latch of the ``od_fdivsqrt`` datapath
       clock gate (``u_core.u_fp.u_fpu.u_ds.u_cg_dp``), arriving 1,982 ps after the edge, 782 ps
       after the latch opens. (2) The MAC accumulator clock-gate enable as before (0 ps at the
       latch). (3) W valid through the W and E2 stalls into the E2 clock-gate enable of
       ``od_fpu_cvt``, +116 ps (114 ps borrowed). (4) The address-register index into the Y DTCM
       macro address, +258 ps (the path of the table above).
   * - as built (FPU operation decoded in D; FPU clock-gate enables from registers only, the
       load enables exact)
     - 0 ps at a latch (11 ps borrowed), met; data pins +259 ps; outputs +1253 ps; inputs
       +254 ps
     - 168,680 cells, 24 macros
     - 20,995 cells, 8,587 macros
     - (1) The MAC accumulator clock-gate enable (W valid through the commit), 11 ps after the
       latch opens. (2) The address-register index into the Y and X DTCM macro write data and
       addresses, from +259 ps. No FPU path and no FP-side core path is among the 20 worst
       distinct paths (the last at +349 ps); the FPU clock-gate latches no longer appear.

Remedy applied after the first run (``rtl/fpu``): every FPU clock-gate enable is a function of
registers only, a superset of its load enable (Floating-point unit page, Clock gating); the
cancel and the stalls reach the load enables only, which are flop data pins with the whole cycle.
The FPU operation is decoded in D and registered with the instruction, so the E1 request no longer
decodes the instruction bits.

Units
~~~~~

A unit figure is the unit's own logic with registered ports (``syn/od_unit.sdc``); a unit that is
purely combinational (marked comb) uses the cycle for one pass from input to output, which at the
top shares the cycle with the logic around it. Targets: 2.5 ns for every unit.

.. list-table::
   :header-rows: 1
   :widths: 17 7 7 8 10 51

   * - unit
     - npu
     - sensor
     - cells (npu)
     - date
     - critical path (npu-control)
   * - ``od_sync``
     - +2311
     -
     - 5
     - 2026-12-18
     - first to second synchronizer flop
   * - ``od_rst_sync``
     - +2286
     -
     - 6
     - 2026-12-18
     - last synchronizer flop to ``rst_no``
   * - ``od_cdc_handshake``
     - +2154
     -
     - 124
     - 2026-12-18
     - source request flag into the load enable of the held data register
   * - ``od_lzc``
     - +2140
     -
     - 65
     - 2026-12-18
     - comb: input bit through the 32-bit zero-count tree to ``cnt_o``
   * - ``od_arb_fixed``
     - +2311
     -
     - 9
     - 2026-12-18
     - comb: request to ``any_o``
   * - ``od_arb_rr``
     - +2134
     -
     - 41
     - 2026-12-18
     - round-robin priority register update
   * - ``od_fifo``
     - +2134
     -
     - 307
     - 2026-12-18
     - occupancy count into the storage write enable
   * - ``od_clk_gate``
     - +1154
     -
     - 1
     - 2026-12-19
     - the cell ``ICGx1_ASAP7_75t_R``: clock input through the cell to the ``clk_o`` port (the
       unit SDC times a clock output as data); the enables are clock-gating checks, ENA
       +2,384 ps, SE +2,384 ps. With the latch-and-AND model (2026-12-18): +1080, 3 cells
   * - ``od_ram_1p``
     - +2136
     -
     - 106
     - 2026-12-18
     - defaults (256 x 32 on one macro): macro read data through the row select and hold mux to
       ``rdata_o``
   * - ``od_ram_1r1w``
     - +2064
     -
     - 13,186
     - 2026-12-18
     - defaults (flop array): read address through the read mux to the read data register
   * - ``od_btb``
     - +1789
     - +1950
     - 24,672
     - 2026-12-19
     - line-invalidate input into the entry valid bits
   * - ``od_bht``
     - +2035
     - +2111
     - 8,554
     - 2026-12-19
     - update index decode into the counter write enables
   * - ``od_ras``
     - +2060
     - +2139
     - 1,317
     - 2026-12-18
     - speculative stack-control register update
   * - ``od_fetch``
     - +1377
     - +1604
     - 36,082
     - 2026-12-19
     - F2 prediction record (``bp_rvc_q``) into the BTB valid bits (allocation and invalidate);
       next, the return-stack control into the F1 PC
   * - ``od_rvc_expand``
     - +2008
     -
     - 289
     - 2026-12-18
     - comb: 16-bit parcel to the expanded 32-bit instruction
   * - ``od_fetch_queue``
     - +2066
     - +2066
     - 906
     - 2026-12-18
     - head pointer into the entry write enables
   * - ``od_loop_buffer``
     - +636
     - +744
     - 22,421
     - 2026-12-19
     - F2 line register through the tag compare of its set (allocation) into the enable latch
       of the data clock gate
   * - ``od_align``
     - +1179
     - +1179
     - 16,468
     - 2026-12-18
     - fetch-queue head pointer through the queue read, 16/32-bit realignment and RVC expansion
       into the D bundle register (``bundle_o``)
   * - ``od_decode``
     - +1829
     - +1802
     - 1,246
     - 2026-12-19
     - comb: instruction bits to the decoded record
   * - ``od_decode_ext``
     - +1974
     -
     - 743
     - 2026-12-19
     - comb: extension instruction bits to the decoded record
   * - ``od_sb_track``
     - +2001
     -
     - 1,939
     - 2026-12-18
     - comb: source index compare to the late-result (load-use) output
   * - ``od_scoreboard``
     - +1886
     - +1886
     - 1,841
     - 2026-12-18
     - E1 write record compare to the D stall output
   * - ``od_issue``
     - +2037
     - +2037
     - 170
     - 2026-12-18
     - comb: decoded records to the consume count
   * - ``od_regfile``
     - +1822
     - +1822
     - 13,242
     - 2026-12-18
     - comb: write address through the write-to-read bypass to the read data
   * - ``od_alu``
     - +1512
     - +1512
     - 4,527
     - 2026-12-18
     - comb: operation select through the ALU to the result (about 0.9 ns)
   * - ``od_mul``
     - +1671
     - +1671
     - 5,833
     - 2026-12-18
     - E2 sum and carry registers through the final add to the product
   * - ``od_div``
     - +1661
     - +1661
     - 1,118
     - 2026-12-18
     - operand into the quotient register (start of the iteration)
   * - ``od_branch_file``
     - +2046
     - +2046
     - 1,478
     - 2026-12-18
     - GPR write address decode into the dynamic flag registers
   * - ``od_branch_unit``
     - +1738
     - +1738
     - 1,294
     - 2026-12-18
     - comb: operand compare to the predictor update
   * - ``od_mac_mul``
     - +1825
     -
     - 1,356
     - 2026-12-18
     - comb: 16 x 16 partial products to the carry-save sum
   * - ``od_mac_lane``
     - +1743
     -
     - 2,678
     - 2026-12-18
     - comb: lane operand to the dot-product sum
   * - ``od_mac_e1``
     - +1335
     -
     - 6,043
     - 2026-12-18
     - comb: request through the E1 multiplier stage to the E2 record
   * - ``od_mac_acc``
     - +1591
     -
     - 848
     - 2026-12-18
     - comb: operand through the accumulate add to the result
   * - ``od_mac_extract``
     - +1527
     -
     - 829
     - 2026-12-18
     - comb: shift amount through the extract shifter to the 16-bit result
   * - ``od_mac``
     - +1018
     - +1018
     - 10,400
     - 2026-12-19
     - W write enables (``w_we_q``) to the ``e2_dflags_o`` port; the clock-gate enables are
       clock-gating checks of the cell from +2,022 ps ("Clock-gate cell"). With the
       latch-and-AND model (2026-12-18): +767, the W write enable into the enable latch of the
       accumulator clock gate (``u_cg_acc``)
   * - ``od_hwloop``
     - +1373
     - +1373
     - 3,224
     - 2026-12-18
     - CSR write data into the loop-end register
   * - ``od_irq_src``
     - +1853
     -
     - 312
     - 2026-12-18
     - morphing interval counter increment
   * - ``od_irq_arb_tree``
     - +1472
     -
     - 3,340
     - 2026-12-19
     - first tree-level index register through the next comparison level to the candidate ID
   * - ``od_mtimer``
     - +1765
     -
     - 1,104
     - 2026-12-18
     - 64-bit ``mtime`` increment
   * - ``od_irq_regs``
     - +1966
     -
     - 5,934
     - 2026-12-18
     - comb: register request decode to the pending-clear output
   * - ``od_irq_ctrl``
     - +1346
     - +1433
     - 28,279
     - 2026-12-19
     - 64-bit ``mtime`` increment; next, the register request into the arbitration candidate
   * - ``od_agu_upd``
     - +1642
     -
     - 1,715
     - 2026-12-18
     - comb: step operand through the carry-save level and adders to the update candidates
   * - ``od_agu``
     - +1071
     - +1216
     - 21,685
     - 2026-12-18
     - E2 pointer-write index (forwarding compare) through the register view, the pre-modify
       update and the region decode to ``region_x_o``
   * - ``od_store_buffer``
     - +1738
     - +1738
     - 3,784
     - 2026-12-19
     - head pointer to the forwarding lookup data
   * - ``od_lsu``
     - +1017
     - +1022
     - 27,258
     - 2026-12-19
     - W pointer-write record (``u_agu.commit_wr``) through the AGU forwarding, the address
       update and the region decode into the E2 register
   * - ``od_tcm_bank``
     - +1930
     - +1930
     - 924
     - 2026-12-18
     - macro read data through the read-modify-write merge to the macro write data
   * - ``od_tcm_arb``
     - +1869
     - +1869
     - 1,106
     - 2026-12-19
     - starvation limit register to the bank request
   * - ``od_axi_slave_burst``
     - +1971
     -
     - 347
     - 2026-12-18
     - burst address increment
   * - ``od_axi_slave_port``
     - +2129
     -
     - 330
     - 2026-12-18
     - ownership register to the bank request
   * - ``od_axi_slave_rd``
     - +1849
     -
     - 4,210
     - 2026-12-18
     - burst address update
   * - ``od_axi_slave_wr``
     - +1775
     -
     - 3,662
     - 2026-12-18
     - W FIFO read pointer into the lane FIFO counts
   * - ``od_axi_slave``
     - +1818
     - +1797
     - 8,451
     - 2026-12-18
     - W FIFO read pointer into the B response register
   * - ``od_biu_rd``
     - +2067
     -
     - 894
     - 2026-12-19
     - load-busy flag into the AR FIFO storage
   * - ``od_biu_wr``
     - +2009
     -
     - 1,951
     - 2026-12-19
     - AW FIFO count into the write-tracking valid bits
   * - ``od_biu``
     - +2015
     - +2052
     - 2,627
     - 2026-12-19
     - W FIFO count into the write-tracking valid bits
   * - ``od_fpu_classify``
     - +2202
     -
     - 75
     - 2026-12-19
     - comb: operand to the class mask
   * - ``od_fpu_cmp``
     - +1875
     -
     - 211
     - 2026-12-19
     - comb: operand compare to the min/max result
   * - ``od_fpu_csa_tree``
     - +1822
     -
     - 3,479
     - 2026-12-19
     - comb: partial-product rows through the carry-save tree
   * - ``od_fpu_cvt``
     - +1115
     -
     - 836
     - 2026-12-19
     - E2 load enable into the enable latch of its clock gate
   * - ``od_fpu_round``
     - +1035
     -
     - 1,584
     - 2026-12-19
     - W load enable into the enable latch of its clock gate
   * - ``od_fma``
     - +993
     -
     - 6,244
     - 2026-12-19
     - W load enable into the enable latch of its clock gate; data: E2 register to the W
       record, +1086 ps
   * - ``od_fdivsqrt``
     - +809
     -
     - 2,174
     - 2026-12-19
     - iteration state into the enable latch of the datapath clock gate
   * - ``od_fpu``
     - +767
     - +767
     - 11,211
     - 2026-12-19
     - request into the enable latch of the divide/square-root datapath clock gate
   * - ``od_dbg_apb``
     - +1910
     -
     - 840
     - 2026-12-19
     - memory-address register update (measured at 2.5 ns; it runs on the 10 ns debug clock)
   * - ``od_dbg_run``
     - +2036
     -
     - 646
     - 2026-12-19
     - D-stage PC compare into the halt-cause register
   * - ``od_dbg_access``
     - +1952
     -
     - 1,661
     - 2026-12-19
     - access queue into the done tag
   * - ``od_dbg_exec``
     - +1970
     -
     - 1,825
     - 2026-12-19
     - state register into the breakpoint outputs
   * - ``od_dbg_core``
     - +1893
     -
     - 3,785
     - 2026-12-19
     - breakpoint registers through the match into the halt cause
   * - ``od_dbg``
     - +1931
     - +1825
     - 5,022
     - 2026-12-19
     - request synchronizer output into the watchpoint registers (core clock 2.5 ns, debug
       clock 10 ns)
   * - ``od_pmp``
     - +1744
     - +1804
     - 6,584
     - 2026-12-19
     - region configuration through the address match into the match register
   * - ``od_csr``
     - +1758
     - +1758
     - 6,768
     - 2026-12-18
     - 64-bit counter increment
   * - ``od_trap``
     - +2229
     - +2229
     - 327
     - 2026-12-19
     - comb: trap request to ``mcause``
   * - ``od_core_id``
     - +1332
     - +1332
     - 20,187
     - 2026-12-19
     - comb: bundle through decode, issue and scoreboard to the E1 record
   * - ``od_core_ex``
     - +1202
     - +1202
     - 23,066
     - 2026-12-19
     - E1 record (operands after forwarding) into the divider start registers (quotient, state,
       divisor)
   * - ``od_core_wb``
     - +1926
     - +1926
     - 10,745
     - 2026-12-19
     - W record to the retire record and the CSR write
   * - ``od_core``
     - 0 (latch)
     -
     - 161,677
     - 2026-12-19
     - W valid (the commit decision) into the enable latch of the MAC accumulator clock gate,
       arriving after the latch opens (0 ps, time borrowed); flop data pins +245 ps: the E1 LSU
       request address-register index through ``od_agu`` into the E2 register of ``od_lsu``

PMP in the pipeline
~~~~~~~~~~~~~~~~~~~

Measured on 2026-12-19 with ``od_pmp`` connected in ``od_core`` (fetch check in F1, data checks
in E2; doc/pmp.rst, connection to the pipeline): ``make synth-unit UNIT=od_core CFG=npu`` on that
RTL and, for comparison, on the same RTL without the connection (the day's committed tree), and
``make synth CFG=sensor``. The end-point figures come from the same databases (OpenSTA, worst
setup path to the named registers or from the named ones, WC). ABC remaps the whole design on
every run, so paths the change does not touch move by tens of picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - path (``od_core``, npu-control, registered ports)
     - without PMP
     - with PMP
     - sensor top, with PMP
   * - whole ``od_core``: latches / flop data pins
     - 0 / +414 ps
     - 0 / +492 ps
     - 0 / +189 ps (whole ``od_dsp_top``)
   * - cells
     - 162,598
     - 168,268
     - 142,178, 24 macros
   * - E2: LSU E2 registers into the W record (the data check, fault and cause)
     - +1,228 ps
     - +1,230 ps
     - +1,223 ps
   * - E2 load data: X DTCM read data (port) into the W record
     - +1,725 ps
     - +1,724 ps
     - \-
   * - E2 load data: Y DTCM read data (port) into the W record
     - +1,691 ps
     - +1,678 ps
     - \-
   * - E1: AGU into the LSU E2 registers (DTCM address path)
     - +414 ps
     - +582 ps
     - +324 ps
   * - PMP entry registers through a data check into the W record
     - \-
     - +980 ps
     - +646 ps
   * - E2 registers into the AXI load request (PMP in the raise)
     - +1,626 ps
     - +1,667 ps
     - +1,635 ps
   * - F1: address select through the fetch check into ``f2_allow_q``
     - \-
     - +763 ps
     - +747 ps (any F2 register)
   * - F1 into the line-request output (PMP in the AXI request)
     - +1,325 ps
     - +974 ps
     - +1,082 ps (into the BIU's AR FIFO)
   * - F1 into ``f1_pc_q`` (F1 fire)
     - +660 ps
     - +748 ps
     - \-

The data checks start from E2 registers and end in the fault multiplexer before the W record:
the E2 load data path (RAM data, store forwarding merge, alignment) and the E1 address path are
not lengthened (their figures move within the mapping noise). The fetch check adds one path
from the F1 address select into ``f2_allow_q`` and into the AXI request decision, about 1.7 ns
of 2.5 ns; the ITCM request and the loop-buffer lookup do not see it. The worst paths of both
runs are the clock-gate enables and the AGU address path listed below, none of them through
``od_pmp``.

Clock-gate cell
~~~~~~~~~~~~~~~

Measured on 2026-12-19 with ``make synth-unit UNIT=od_mac`` (npu-control) on the same RTL with
``od_clk_gate`` as the latch-and-AND model (without ``OD_ASAP7_CELLS``) and as the ASAP7
integrated clock-gate cell ``ICGx1_ASAP7_75t_R``; WC, ideal clocks, registered ports. With the
model, synthesis maps the enable latch to a ``DLLx1`` latch and the timer checks the enable
against the latch opening edge (the falling edge, 1,250 ps) with borrowing allowed up to the
rising edge; with the cell, the enable is a clock-gating check against the rising edge at
2,500 ps, as for a flop data pin, and nothing is borrowed. The hold figures are from the same
database (OpenSTA ``report_checks -path_delay min``, ideal clocks; the hold check that counts is
the one after clock-tree synthesis).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - end point (``od_mac``, npu-control)
     - model (latch)
     - cell (``ICGx1_ASAP7_75t_R``)
   * - accumulator gate ``u_cg_acc`` (W write enables)
     - +767 ps at the latch D (arrives 433 ps, to the 1,200 ps opening edge less uncertainty)
     - +2,051 ps setup at ENA (arrives 345 ps); hold +39 ps
   * - W gate ``u_cg_w`` (E2 valid)
     - +994 ps at the latch D
     - +2,022 ps setup at ENA (arrives 365 ps); hold +161 ps
   * - E2 gate ``u_cg_e2`` (E1 advance, a port)
     - +1,067 ps at the latch D
     - +2,124 ps setup at ENA (arrives 255 ps); hold +166 ps
   * - scan enable (``test_en_i``, a port) of each gate
     - in the latch D figures above
     - +2,375 ps setup at SE
   * - worst setup slack of the unit
     - +767 ps (the accumulator gate enable)
     - +1,018 ps (W write enables to the ``e2_dflags_o`` port); flop data pins +1,026 ps
   * - cells
     - 10,319
     - 10,400

The enable logic is unchanged; ABC remaps the unit on every run, so its delay into the gate
differs by tens of picoseconds between the two runs. The clock-gate enables are no longer the
worst paths of the unit. ``make synth-unit UNIT=od_mac CFG=sensor`` with the cell gives the same
figures (+1,018 ps, 10,400 cells), and ``make synth-unit UNIT=od_clk_gate`` maps the wrapper to
the one cell (see "Units"). The whole design (``make synth``) has not been run with the cell
(a sensor-hub run takes about 50 minutes and did not fit): the whole-design figures above are with
the model, and their latch end points become clock-gating checks at the next run.

Both configurations and every unit meet 2.5 ns after synthesis; no target is missing. The FPU,
the interrupt controller and the debug unit are measured as units only, as the top level
did not yet instantiate them (PMP: above); the debug unit's own clock domain is timed at 10 ns in its unit
Both configurations and every unit meet 2.5 ns after synthesis; no target is missing. The FPU is
in the top level of sensor-hub with the figures of "With the FPU in the pipeline"; npu-control
has not been synthesized with it. The interrupt controller, PMP and the debug unit are measured as
units only, as the top level did not yet instantiate them; the debug unit's own clock domain is timed at 10 ns in its unit
run. ``make pnr`` has not run on the design; it ran on ``od_ras`` (sensor-hub) as a smoke test
of the flow: routed in 3.5 minutes with no router DRC violation, setup slack +1128 ps at WC and
+1420 ps at BC, hold slack +2 ps, with the 30 % port budget. No other figure on this page
includes wires, the clock tree or hold.

Paths to fix or watch
---------------------

None misses 2.5 ns; these have the smallest margins and each has an RTL remedy that keeps the
cycle behaviour.

* Commit into the accumulator clock-gate enable (both configurations, 207 ps and 39 ps of time
  borrowed, measured with the latch-and-AND model; with the clock-gate cell the enable is a
  clock-gating check to the rising edge and borrows nothing, but the commit decision still reaches
  it late in the cycle). ``acc_load`` in ``rtl/mac/od_mac.sv`` is ``|acc_we``, which includes
  ``w_commit = w_adv_i && commit_i && w_valid_q``, so the W commit decision of ``od_core_wb`` (and
  the W stall) reaches a clock-gate enable. Remedy: enable the accumulator clock from registered
  state only (a MAC write pending in W, ``w_valid_q && |w_we_q``, or a CSR or restore write) and
  keep ``w_commit`` in the per-accumulator load enable under the gated clock. The E2 and W clock
  gates of the MAC (``u_cg_e2``, ``u_cg_w``) take W valid as well, with more margin.
* Loop-buffer allocation into the data clock-gate enable (npu-control +285 ps; +636 ps in the
  unit run). ``alloc = miss_f2 && (repl2 != '0)`` in ``rtl/align/od_loop_buffer.sv`` compares
  ``f2_line_q`` with the tags of its set in F2 and drives ``u_data_cg``. Remedy: register the
  F1 lookup result (miss and replaceable ways of the set) with ``f2_line_q``, corrected by the
  allocation of the cycle before, so ``alloc`` is a gate of flop outputs.
* Address-register index into the DTCM address (sensor-hub +280 ps, npu-control +324 ps). The
  index ``lsu_req_t.ar`` (and ``ar_y``) arrives from the E1 pipeline register and first selects
  one of eight address registers for five 32-bit fields and compares against the four forwarding
  records (``view_of`` in ``rtl/lsu/od_agu.sv``); only then do the pre-modify update and the bank
  select start. ``ar[0]`` and ``ar_y[0]`` each drive about 1,300 gate inputs. Remedy: read the
  committed address-register view in D from the decoded index into the D/E1 register (as a
  register file is read in D) and apply in E1 only the forwarding from the E2 and W records, with
  the index compares also made in D and registered as match bits; at least, register a one-hot
  copy of ``ar`` and ``ar_y`` in the D/E1 register of ``rtl/core/od_core_ex.sv`` so the select
  fans out from eight flops instead of one.
* 64-bit counters of ``od_csr`` (npu-control +386 ps): the increment ``ctr_q + ctr_inc`` is
  mapped as one 64-bit carry chain (34 cell levels) ahead of the CSR-write select. Remedy: a
  registered carry out of the low 32 bits, added into the high half one cycle later, halves the
  chain; a read of the high half in that cycle adds the pending carry in the read mux of
  ``rtl/trap/od_csr.sv``.
* FPU clock-gate enables: in the first run with the FPU at the top level, the mispredict kill
  reached the divider's datapath clock-gate latch through its cancel (782 ps borrowed) and the
  stalls reached the E2 clock gates through ``e1_adv`` (114 ps borrowed at ``od_fpu_cvt``). The
  enables are now registered-state supersets of the load enables (Floating-point unit page,
  Clock gating); the figures of the second run are in "With the FPU in the pipeline". Clock-gate
  enables computed from requests and stalls of the same cycle are the pattern to avoid, as in
  the MAC unit.

Constraint file
---------------

``syn/od_dsp.sdc`` uses ``remove_from_collection``, which OpenSTA (the timer of the flow) does
not have; ``syn/od_dsp_flow.sdc`` defines it and reads the file. Written with commands the timer
has, the two port lists would be ``[all_inputs -no_clocks]`` filtered by name, which makes the
wrapper unnecessary.
