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
    without a clock, unconstrained end points and ports, combinational loops), ``crossings.rpt``
    (every timed path between the two clocks, split into those under the crossing max delay and
    the others, and the exceptions in force with the objects they name), ``cell_usage.rpt``,
    ``synth_stat.txt`` (Yosys) and ``summary.txt``. On 2026-12-19, with the machine shared, a run
    took 53 to 62 minutes (npu-control on two threads, sensor-hub on one), most of it in ABC.
    A combinational loop is reported as invalidating the figures, and a timed path between the
    clocks that no crossing constraint names is reported as an error of the constraints or the
    design. ``SYN_STRICT=1`` makes a negative slack, a loop or such a crossing fail the target.
    ``SYN_HIER=1`` keeps the unit hierarchy (to locate a path) and ``SYN_ABC_PS`` sets ABC's
    delay target; both write to folders of their own.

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
    setup or hold slack at either corner. The sensor-hub top synthesizes to about 287,000 cells,
    past the 40,000 for which the requirement allows a whole-block layout, so by default
    ``make pnr`` takes the units of ``SYN_PNR_UNITS`` one by one with ``syn/unit/config.mk`` and
    ``syn/od_unit.sdc`` (a repeated unit once), the ports with the 30 % budget of
    ``syn/od_dsp.sdc``. The list is every module ``od_core`` and ``od_dsp_top`` instantiate,
    smallest first; ``od_tcm_bank`` and ``od_tcm_arb`` run with their default parameters (the X
    DTCM bank and arbiter; the Y DTCM instances are the same module and parameters, the ITCM
    instances are not covered). The glue logic of ``od_core`` and ``od_dsp_top`` themselves (the
    registered retire port, the reset synchronizers' wiring) is in no unit. Each unit writes
    ``build/syn/pnr/<module>_sensor/summary.txt`` (the figures of ``make synth`` plus the hold
    slack per corner, the worst hold path, the router DRC count and the run time) and one line in
    ``line.txt``; a failed flow step is named with its log. ``make -k pnr`` goes on after a failing
    unit. It runs for hours; it is not part of CI.

``make gls [GLS_TEST=<test>]``
    The gate-level check of the requirement on the sensor-hub netlist of ``make synth
    CFG=sensor`` (run that first; without the netlist the target fails). Icarus simulates the
    netlist with the platform's cell models (read in place from the ORFS platform folder) and the
    macro models of ``syn/gls`` (the bench's macro models of ``dv/macros`` need class support
    Icarus lacks). Every flop starts unknown (X); both resets are asserted from time 0, the TCM
    macros are loaded after eight clock edges with the program images of the top-level test
    (default ``rv32i_alu``) as SECDED code words (doc/tcm.rst; zero elsewhere, as the RTL bench
    loads them), and the resets are released. From the release on, every control output (the
    valid and ready bits of both AXI ports, ``pready``, ``sleep_o``, ``halted_o``,
    ``bus_err_o``, the two retire valid bits and the trace port's valid;
    ``syn/gls/od_gls_ports.sv``) is checked at every falling clock edge; one unknown bit fails.
    The test passes as on the RTL bench, by the program's store of 1 to ``tohost`` (read from
    the retire trace port) within the test's cycle limit of ``dv/tests/tests.list``; the AXI,
    APB and interrupt inputs stay idle, and the test's other plusargs are not applied. Writes
    ``build/syn/gls/<test>_sensor/sim.log``.

Flow settings
-------------

* ORFS on the ``asap7`` platform, RVT cells, ``SYN_HDL_FRONTEND = slang`` with ``OD_ASAP7_MACROS``
  defined, so ``od_ram_1p`` tiles arrays above 4,096 bits onto the fakeram7 macros. The macro
  lists are ``syn/npu/macros.mk`` and ``syn/sensor/macros.mk`` (each macro type of the
  configuration and its count); a macro missing from the list stops synthesis.
* Flat synthesis, ``SYNTH_ARGS = -noabc`` with the flow's Kogge-Stone carry map and no ASAP7
  adder-cell map, ABC mapping at the slow corner with a 2,500 ps target. The configuration struct
  is passed as a top-level parameter (``VERILOG_TOP_PARAMS = Cfg od_pkg::OD_CFG_...``).
* ``OD_ASAP7_CELLS`` is defined too (``syn/common.mk``, synthesis only): ``od_clk_gate``
  instantiates the platform's integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` instead of the
  latch-and-AND model (doc/common.rst, "Clock gate"). Its enable (ENA) and scan-enable (SE) pins
  are timed as clock-gating setup and hold checks against the rising clock edge; nothing in
  ``syn/od_dsp.sdc`` or ``syn/od_unit.sdc`` disables them (no ``set_disable_clock_gating_check``,
  ``set_clock_gating_check``, ``set_case_analysis`` or ``set_disable_timing``, and the false
  paths and max delays of ``syn/od_dsp.sdc`` name only the crossing flops and the debug reset
  port, see "Constraint file"). The report (``syn/report.tcl``) counts these end points in the
  worst slack and the path tables, not under "to flops" or "to latches".
* Hold repair keeps a margin of 20 ps (``HOLD_SLACK_MARGIN``, ``syn/common.mk``): the flow
  repairs hold on estimated parasitics, and the extracted wires of the routed layout moved the
  fast-corner hold slack of ``od_tcm_bank`` from zero to -1.4 ps. Setup repair keeps the same
  margin (``SETUP_SLACK_MARGIN``).
* Hold repair may insert buffers up to 60 % of the design's instances (``syn/od_repair.tcl``,
  sourced before the repair of the clock-tree and global-route steps): the ports' hold budget
  ("Constraint file") needs a delay buffer on most input-to-flop paths of a unit with many ports,
  and the resizer's default cap of 20 % stopped the repair of ``od_branch_file`` and ``od_trap``
  (RSZ-0060, 425 buffers on 1,966 cells in ``od_branch_file``).
* Layout of a unit (``syn/unit/config.mk``): core utilization 40 %, placement density 0.60;
  the units whose cells or pins do not fit that die get a utilization of their own ("Layout").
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

Slacks are worst setup slacks at WC. The whole-design figures ("Whole design") are those of
``make synth`` after synthesis; the unit figures ("Units") are those of ``make synth-unit
UNIT=<module> CFG=<cfg>`` on the RTL of the dates their tables give; the layout figures
("Layout") are those of ``make pnr``, unit by unit. No layout of the whole design has run.

Whole design
~~~~~~~~~~~~

The latest ``make synth`` of each configuration, figures of its ``summary.txt``
(``syn/report.tcl``), measured on a machine shared with layout flows, simulations and a CI run.
``0ceae9d`` (2026-12-21) has the RTL of the current tree; ``e198323`` (2026-12-21) the RTL before
the debug configuration's write enable, the TCM arbiter's debug register, fetch's redirect
select and the D/E1 changes; ``07b5a5d`` (2026-12-20) the cache in ``od_dsp_top`` before the
boot-strap registers, the layout port-path mends of ``od_core_ex``, ``od_core_fp`` and
``od_icache``, the two-port trace window and the reset-domain cells; ``09ff392`` is older still,
before the cache joined the top.

.. list-table::
   :header-rows: 1
   :widths: 13 17 10 16 14 30

   * - configuration
     - make target
     - tree
     - slack (core clock)
     - cells
     - worst path, crossings
   * - sensor-hub
     - ``make synth CFG=sensor``
     - ``0ceae9d``
     - +186.6 ps, met; TNS 0; register to register +186.6 ps; input to register +1,339.1 ps
     - 334,911, 53 macros
     - register to register: the hardware-loop state of fetch (``u_hwloop.hwl_arm_o``) through
       the F1 address into the cache's data-array macro address; the E1 LSU request, now from
       ``od_agu``'s own D/E1 register, into the Y DTCM macro write data follows at +269.9 ps.
       391 crossing end points under the named crossings (101 core to debug clock, 290 debug to
       core clock: the debug configuration now takes the request crossing's word), no other
       path between the clocks (``xing_other`` 0); no ``check_setup`` item, no combinational
       loop. The RTL of the current tree
   * - sensor-hub
     - ``make synth CFG=sensor``
     - ``e198323``
     - +114.2 ps, met; TNS 0; register to register +114.2 ps; input to register +1,339.1 ps
     - 326,193, 53 macros
     - register to register: the E1 LSU request (``u_core.u_exec.u_ex.lsu_req_o``) into the
       X DTCM macro write data (through the SECDED encoder). 307 crossing end points under the
       named crossings (101 core to debug clock, 206 debug to core clock), no other path
       between the clocks (``xing_other`` 0); no ``check_setup`` item, no combinational loop.
       The RTL before the debug configuration, TCM arbiter, fetch and D/E1 changes
   * - sensor-hub
     - ``make synth CFG=sensor``
     - ``07b5a5d``
     - +178.1 ps, met; TNS 0; register to register +244.3 ps
     - 324,521, 53 macros
     - ``boot_addr_i`` (port, 750 ps input delay) into the fetch PC and the align unit's
       bundle register. 583 crossing end points under the named crossings, no other path
       between the clocks (``xing_other`` 0)
   * - sensor-hub
     - ``make synth CFG=sensor``
     - ``09ff392``
     - +54.4 ps, met
     - 287,361, 29 macros
     - register to register: the E1 LSU request (``u_core.u_exec.u_ex.lsu_req_o``) into the
       X DTCM macro write data. 582 crossing end points under the named crossings, no other
       path between the clocks (``xing_other`` 0); no ``check_setup`` item
   * - npu-control
     - ``make synth``
     - ``0ceae9d``
     - +318.3 ps, met; TNS 0; register to register +318.3 ps; input to register +1,361.1 ps
     - 471,545, 48 macros
     - register to register: the E2 address-register write select of ``od_agu``
       (``e2_arwr_sel_o``) into the Y DTCM macro write data; the hardware-loop state of fetch
       into the ITCM bank's held data follows at +378.3 ps. 521 crossing end points under the
       named crossings (101 core to debug clock, 420 debug to core clock: the debug
       configuration now takes the request crossing's word), no other path between the clocks
       (``xing_other`` 0); no ``check_setup`` item, no combinational loop. The RTL of the
       current tree
   * - npu-control
     - ``make synth``
     - ``e198323``
     - +167.7 ps, met; TNS 0; register to register +167.7 ps; input to register +1,361.2 ps
     - 464,998, 48 macros
     - register to register: the E1 LSU request (``u_core.u_exec.u_ex.lsu_req_o``) into the
       Y DTCM macro write data. 307 crossing end points under the named crossings (101 core to
       debug clock, 206 debug to core clock), no other path between the clocks (``xing_other``
       0); no ``check_setup`` item, no combinational loop. The RTL before the debug
       configuration, TCM arbiter, fetch and D/E1 changes
   * - npu-control
     - ``make synth``
     - ``07b5a5d``
     - -4.8 ps, missed; TNS -18.4 ps; register to register +90.3 ps
     - 458,042, 48 macros
     - ``boot_addr_i`` (port, 750 ps input delay) through fetch's F1 boot select and the
       cache's L1 address into the tag arrays' read register (``u_tag.rdata_o`` of
       ``u_icache.u_arrays``); the boot straps are sampled into registers in reset since
       ``bc81a61``. 785 crossing end points under the named crossings, no other path between
       the clocks
   * - npu-control
     - ``make synth``
     - ``09ff392``
     - +46.3 ps, met
     - 384,064, 32 macros
     - ``boot_addr_i[4]`` (port, 750 ps input delay) into the fetch PC. 784 crossing end points
       under the named crossings, no other path between the clocks

The named crossing end points of the ``e198323`` runs (307 in each configuration) are fewer
than the 583 and 785 of ``07b5a5d``: the rows of ``syn/od_xing.tcl`` changed with the
reset-domain handshake and combined-reset cells; the difference was not traced end point by end
point. The ``0ceae9d`` runs have 84 (sensor-hub) and 214 (npu-control) more debug-to-core end
points than ``e198323``: the configuration flops (132 and 262 bits: CTRL's two bits, 32 per
breakpoint, 66 per watchpoint) now load the request crossing's word themselves, where before the
48 bits of the held offset and data did (206 - 48 + 132 = 290, 206 - 48 + 262 = 420). No path
between the clocks is outside a named crossing in any run (``xing_other`` 0).

The npu-control run of ``334f1ce`` missed the target by -52.8 ps: W valid
(``u_core.u_exec.u_wb.w_valid_o``) into the trace sink's RAM pointer and flags
(``u_trace.u_sink.wrap_o``, ``wptr_o``, ``full_o``). Since ``0ddaabc`` the sink's pointer and
flags take a write one cycle later, behind one-bit registers, and the ``09ff392`` run above
includes that change.

The path of the smallest margin, the E1 LSU request into the DTCM macros (the SECDED encoder
sits on that path), is below what wires take after placement; it is the path to fix first
("Paths to fix or watch"). The boot-address input, the other one of the earlier runs, is
sampled into registers in reset since ``bc81a61``.

``od_clk_gate`` is the platform cell ``ICGx1_ASAP7_75t_R`` in every run: there is no latch end
point, and a clock-gate enable is a clock-gating setup check to the rising edge, counted with
the flop and macro data pins.

Reading these figures: ABC maps towards its delay target (the period) and gives up speed for area
on every path that its own estimate puts inside the target, so in a design of this size the
slacks gather just above zero and a small margin does not by itself mean deep logic. The buffer
chains, on the other hand, are real fan-out: a select that drives a thousand inputs stays slow
after placement too, where it becomes a tree of a few levels plus the wire it spans.
``SYN_HIER=1`` keeps the unit boundaries and shows where a path runs; ``SYN_ABC_PS`` tightens
the mapping target to show the margin paths really have. Neither was run on these trees.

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
   * - ``od_itt``
     - +1677
     -
     - 11,397
     - 2026-12-19
     - resolved history through the restore select and the index fold into the table read
       (``lookup_target_o``); sensor-hub not run
   * - ``od_bpred``
     - +1435
     -
     - 45,398
     - 2026-12-19
     - registered update (``bp_pc_q``) through the last-parcel increment and the tag compare into
       the BTB valid bits; sensor-hub not run
   * - ``od_fetch``
     - +1326
     - +1477
     - 46,690
     - 2026-12-19
     - with the indirect target table, before the line pairs: return-stack control through the F2 target, the F1 address and the BTB lookup into
       ``f2_hit_q`` (the F2-to-F1 loop; through the history step and the indirect target table
       index into ``f2_itt_target_q`` +1345)
   * - ``od_fetch``
     - +1373
     -
     - 37,157
     - 2026-12-19
     - with the line pairs, before the indirect target table: F2 prediction record (``bp_pc_q``) into the BTB valid bits
       (allocation and invalidate); before the pairs +1377 (npu, 36,082 cells), +1604 (sensor)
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
   * - ``od_icache``
     - +815.2
     - +855.8
     - 76,472
     - 2026-12-20
     - ``make synth-unit UNIT=od_icache CFG=npu`` and ``CFG=sensor`` (34,264 cells): the queue
       head pointer (``u_ctrl.head_q``) into the address of a data macro (16 ``fakeram7_256x34``
       for the four 512 x 66 data arrays in npu-control; in sensor-hub too, +855.8, write
       enable +874.9); inputs to registers +1363.5 (+1079.2 in sensor-hub); in sensor-hub the
       lookup's RAM outputs into the fill buffers' state (the miss and next-line decisions) from
       +1082.5. The sensor-hub run has the prefetch tests' tag-parity clears, the single read
       withdrawn in a kill cycle, the next-line decision in the miss's cycle, the class stored
       at acceptance and the line invalidations from the command's arrival; the npu-control
       figure was not measured with them. ``od_icache_port`` and fetch's class compare (the
       non-cacheable window on ``f1_addr``) are not synthesized as units. Most cells are the flop tag arrays and the per-set valid and LRU updates.
       With the layout's port budget (``make synth-unit UNIT=od_icache CFG=sensor
       OD_UNIT_IO_PCT=30``, 33,934 cells, the debug write's grant registered inside the unit):
       port to port +384.1 or more (``kill_i`` into the hit event; ``fill_rsp_i`` into
       ``rsp_o`` +547.5), inputs to registers +488.3, registers to outputs +457.3
   * - ``od_loop_buffer``
     - +1511
     -
     - 32,326
     - 2026-12-19
     - with the pair lookup and the lock at commit: F2 line register through the victim
       select of its set into the lock bits (``l_q``); before them +636 (npu, 22,421 cells),
       +744 (sensor), into the enable latch of the data clock gate
   * - ``od_align``
     - +1153
     -
     - 18,149
     - 2026-12-19
     - with the line pairs (second queue write and its bypass): fetch-queue head pointer through
       the queue read and realignment into the position registers (``pos_q``); before the pairs
       +1179 (both configurations, 16,468 cells, into ``bundle_o``)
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
     - +1380
     -
     - 7,425
     - 2026-12-19
     - comb: with the complex MAC's two multiplier lanes (``make synth-unit UNIT=od_mac_e1
       CFG=npu``): the request's operation bits through the lane negate selects, the lane-0
       multiplier and its 4:2 compressor to the E2 record (``rows[0]``). Before the complex
       MAC (2026-12-18): +1335, 6,043 cells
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
     - +997
     - +997
     - 12,972
     - 2026-12-19
     - with the complex MAC (four 16 x 16 multiplier lanes; ``make synth-unit UNIT=od_mac
       CFG=npu``, 1,537.7 um2): the E2 read index (``e2_q``, ``src``) through the extract and
       the GPR result flags to the ``e2_dflags_o`` port; register to register +1,077, the
       accumulator feedback (read index, W forwarding match, operand multiplexer, 3:2
       compressor, 41-bit add, saturation into ``w_acc_wdata_o``, 1,364 ps arrival); request
       port into the E1/E2 record +1,228 (the operation bits through the lane negate selects
       and the multiplier tree); clock-gate enables from +2,015. Sensor-hub (``CFG=sensor``)
       the same, 12,972 cells. Before the complex MAC: +1,018 in both, 10,400 cells; with the
       latch-and-AND model of 2026-12-18 +767 at the accumulator gate's enable latch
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
     - +1545.8
     - +1545.8
     - 2,289
     - 2026-12-21
     - the slave wait counter (``wait_q``) through the order compare and the need into the
       full-buffer flag (``fill_q``); sensor-hub 2,289 cells. With the layout's port budget
       (``make synth-unit UNIT=od_tcm_arb CFG=sensor OD_UNIT_IO_PCT=30 SYN_NUM_CORES=2``): port
       to port +372.8 or more (``drain_req_i`` to ``bank_req_o``; ``dbg_req_i`` reaches only
       the debug register), inputs to registers +1101.6, registers to outputs +840.6; the ITCM
       instance through its wrapper (``UNIT=od_pnr_itcm_arb``, the same options, 3,014 cells):
       port to port +348.5 or more (``drain_req_i`` to ``bank_req_o``), inputs to registers
       +1019.0, registers to outputs +797.4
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
     - comb: partial-product rows through the carry-save tree (measured before the tree became the
       common cell ``od_csa_tree``, which ``od_fma``, ``od_mul`` and ``od_mac_mul`` now instantiate;
       the module of this row no longer exists)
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
     - +676
     - -
     - 18,539
     - 2026-12-19
     - with the BF16 operations (``make synth-unit UNIT=od_fpu CFG=npu SYN_NUM_CORES=2``):
       BFDOT E2, the E2 record through the 3:2 compressor, the compound adder, the magnitude
       and its zero detect into the W record; BFDOT E1 (request to the E2 record) +749 ps,
       BFDOT W window into the rounder's FW record +1027 ps, FMA E2 +897 ps; sensor-hub not
       run on this RTL (the unit does not depend on the configuration). Before the BF16
       operations: +767 ps in both configurations, 11,211 cells, request into the enable latch
       of the divide/square-root datapath clock gate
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
   * - ``od_trace``
     - +1447
     - +1426
     - 48,920
     - 2026-12-19
     - the event-queue read pointer through the queue's pop into the loop-context queue's count;
       the event-queue read through the serializer's slot formats into its output register
       +1450 ps (``make synth-unit UNIT=od_trace CFG=npu``; eight fakeram7_128x64 macros for
       the 8 KB trace RAM; about 9,000 flops, most of them the two event queues); sensor-hub
       (``CFG=sensor``, 1 KB trace RAM) 47,992 cells, measured before the one-bit map slot
       (BMAP2) was added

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
the one cell (see "Units"). The whole-design runs of "Whole design" use the cell.

Layout
~~~~~~

``make pnr UNIT=<module> CFG=sensor`` lays out one unit of ``SYN_PNR_UNITS`` (``syn/syn.mk``)
to a routed layout with ``syn/unit/config.mk`` and ``syn/od_unit.sdc``; ``make pnr`` runs every
unit of the list with the same target. The unit constraints are those of the block
("Constraint file") applied to the unit's ports:

* Port budgets: every input and output gets 30 % of its clock's period as maximum delay
  (``SYN_PNR_IO_PCT``, 750 ps on the core clock), so a path from an input port to an output
  port of a unit has the 1,000 ps the two budgets leave, less the 50 ps uncertainty, and a path
  from an input port to a register about 1,700 ps.
* Hold budget: every input has a minimum delay of 30 ps and every output of -15 ps, referenced
  to the clock pin of one of the unit's own flops, so hold at the ports is checked and repaired
  after the clock tree.
* Crossings: the rows of ``syn/od_xing.tcl`` under the unit's instance path; the unit's ports
  are timed against the clock of their domain.
* Margins: setup and hold repair each keep 20 ps (``SETUP_SLACK_MARGIN`` and
  ``HOLD_SLACK_MARGIN``, ``syn/common.mk``); hold repair may insert buffers up to 60 % of the
  instances (``syn/od_repair.tcl``). The setup margin is in force for the runs started from
  2026-12-20 15:39 UTC; the rows of ``ed87e5e`` below and the first attempts of ``od_tcm_arb``
  and ``od_pnr_itcm_arb`` were repaired without it. A margin only aims the repair: the pass limit is
  a slack of zero.
* Utilization (``syn/unit/config.mk``): 40 % core utilization and a placement density of 0.60,
  except where a unit's die does not fit its cells or pins: ``od_rst_sync`` 2 % (a few cells: at
  40 % its die is a few microns wide and no row has room for a flop beside the tap cells,
  DPL-0036), ``od_retire_port`` 8 % (about 5,700 ports), ``od_pnr_itcm_arb`` 25 % (1,277 ports:
  a die perimeter of 107.6 um at 40 % where the pins need 122.6 um), ``od_core_wb`` 15 %
  (5,221 ports: 343.8 um where they need 501.2 um), ``od_core_dbg`` 15 % (1,017 ports: 68.4 um
  where they need 97.6 um) and ``od_core_ex`` 30 % (3,977 ports: 348.7 um where they need
  381.8 um); each of these failed IO placement (PPL-0024) at 40 %. The small LSU modules:
  ``od_lsu_fault`` 10 % (179 cells: at 40 % no room for the clock-tree step's hold buffers,
  DPL-0036), ``od_lsu_ext`` 10 % (374 pins: PPL-0024 at 40 %), ``od_lsu_periph`` 10 % and
  ``od_lsu_dtcm`` 15 % (a few hundred cells each, set with the other two).
* ``od_lsu`` (34,415 cells; its placement did not end within 2 hours 50 minutes) runs as the
  seven modules it instantiates (``od_agu``, ``od_store_buffer``, ``od_lsu_fault``,
  ``od_lsu_dtcm``, ``od_lsu_ext``, ``od_lsu_periph``, ``od_lsu_data``), as ``od_trace`` runs as
  its sub-modules; its own E2 record register and steering, like ``od_trace``'s flush flag and
  the trace window's reset-domain handshake, are in no unit.
* ``od_tcm_bank`` and ``od_tcm_arb`` run with their default parameters (the X DTCM bank and
  arbiter; the Y DTCM instances are the same module and parameters); the ITCM instances run
  through the wrappers ``syn/unit/od_pnr_itcm_bank.sv`` and ``syn/unit/od_pnr_itcm_arb.sv``.
  The combinational glue of ``od_core``, its wrapper levels and ``od_dsp_top`` is in no unit,
  and a path from one unit into another is timed only by ``make synth``.

The figures are those of ``syn/pnr_report.tcl`` on the final database: worst setup and hold slack at
WC and BC with propagated clocks and extracted parasitics, the router's DRC violation count, the
signal nets (none unrouted in any row below), the logic cells (without fillers, decaps and tap
cells) and the run time. Each row is ``make pnr UNIT=<module> CFG=sensor SYN_NUM_CORES=2`` (the two
``a085876`` attempts with two to four threads) at low priority on the shared machine (8 cores,
23 GB), two to four flows at once beside simulation and synthesis, so the run times are those of a
loaded machine. A passed or failed row of a tree before ``63be556`` stands for the current RTL
only where the unit's RTL is the same in ``63be556`` (``git log <tree>..63be556`` on the unit's
files); a row of older RTL says so.

.. list-table::
   :header-rows: 1
   :widths: 13 12 9 9 11 10 9 7 20

   * - unit (``make pnr UNIT=``)
     - tree, date
     - result
     - cells
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - DRC, nets
     - run time
     - worst setup path, notes
   * - ``od_rst_sync``
     - ``ed87e5e``, 2026-12-20
     - passed
     - 27
     - +697.3 / +835.7
     - +80.0 / +23.4
     - 0, 30
     - 377 s
     - ``rst_ni`` to ``rst_no`` (port to port, the scan bypass)
   * - ``od_retire_port``
     - ``2e30f68`` (8 %), 2026-12-21
     - passed
     - 16,501
     - +898.5 / +1,305.9
     - +33.5 / +7.9
     - 0, 18,043
     - 12,235 s
     - ``core_retire_i[1635]`` to ``retire_o[1454]`` (port to register); the hold repair's
       buffers make most of the cells (about 5,700 ports into some 3,000 flops). The RTL of
       this tree; two earlier attempts on older RTL had failed (IO placement at 40 %, the
       resizer's buffer cap of that time at 8 %)
   * - ``od_trap``
     - ``334f1ce``, 2026-12-20
     - passed
     - 16,089
     - +235.8 / +635.7
     - +53.7 / +14.9
     - 0, 16,823
     - 1,942 s
     -
   * - ``od_tcm_bank``
     - ``334f1ce``, 2026-12-20
     - passed
     - 3,094, 4 macros
     - +228.3 / +618.9
     - +59.1 / +14.3
     - 0, 3,336
     - 490 s
     -
   * - ``od_pnr_itcm_bank``
     - ``334f1ce``, 2026-12-20
     - passed
     - 4,953 and the bank's macros
     - +71.7 / +555.9
     - +43.7 / +13.2
     - 0, 5,221
     - 726 s
     -
   * - ``od_tcm_arb``
     - ``b6a0f3c``, 2026-12-21
     - passed
     - 3,409
     - +130.3 / +561.6
     - +62.7 / +16.4
     - 0, 3,759
     - 2,106 s
     - ``drain_req_i[32]`` to ``bank_req_o[69]`` (port to port: the store-buffer drain into the bank
       request). The RTL of this tree takes the debug request from a register and selects the bank
       decision by the slave's and the bank's late bits last. Two earlier attempts on the RTL before
       it failed setup at WC port to port from the debug request to ``starve_o``: -1.1 ps without
       the setup margin, -22.5 ps with it (``334f1ce``)
   * - ``od_pnr_itcm_arb``
     - ``b6a0f3c`` (25 %), 2026-12-21
     - passed
     - 5,159
     - +86.9 / +520.3
     - +57.0 / +13.6
     - 0, 5,771
     - 3,053 s
     - ``drain_req_i[90]`` to ``bank_req_o[12]`` (port to port). The RTL of this tree (the arbiter's
       debug register, as ``od_tcm_arb``). Two earlier attempts on the RTL before it failed setup at
       WC port to port from the debug request to ``bank_req_o``: -52.7 ps without the setup margin,
       -63.5 ps with it (``334f1ce``, 25 %); a run at 40 % stopped in IO placement (PPL-0024, 1,277
       pins)
   * - ``od_branch_file``
     - ``ed87e5e``, 2026-12-20
     - passed
     - 2,461
     - +437.1 / +730.0
     - +64.6 / +15.4
     - 0, 2,708
     - 3,518 s
     - ``pr_idx_i`` to ``pr_dflags_o`` (port to port, the predicate read); the 60 % hold-repair
       cap given on the command line, with the content of ``syn/od_repair.tcl``
   * - ``od_pmp``
     - ``ed87e5e``, 2026-12-20
     - passed
     - 3,873
     - +203.0 / +606.2
     - +59.2 / +16.0
     - 0, 4,013
     - 3,046 s
     - ``data_req_i`` to ``data_allow_o`` (port to port through the entries' compare)
   * - ``od_biu``
     - ``ed87e5e``, 2026-12-20
     - passed
     - 4,044
     - +555.2 / +773.2
     - +55.3 / +15.9
     - 0, 4,310
     - 2,727 s
     - ``dbg_req_i`` to ``st_gnt_o`` (port to port); ``63be556`` differs from this tree in a
       comment of ``od_biu.sv`` only
   * - ``od_core_dbg``
     - ``334f1ce`` (15 %), 2026-12-20
     - passed
     - 2,780
     - +563.5 / +774.6
     - +64.4 / +14.5
     - 0, 3,422
     - 257 s
     - the run at 40 % stopped in IO placement (PPL-0024, 1,017 pins)
   * - ``od_dbg``
     - ``670908f``, 2026-12-21
     - passed
     - 6,776
     - +518.0 / +753.9
     - +59.9 / +14.0
     - 0, 7,442
     - 4,247 s
     - ``d_pc_i[15]`` to ``issue_block_o[1]`` (port to port: the breakpoint compare). The RTL of
       ``670908f``: the configuration write enable reset by the combined reset and cleared by the
       synchronized debug reset, the write taken from the request crossing's word. The current
       ``od_dbg_exec`` differs from it only in reading the request's own window decode instead of a
       second copy of it; the two were proved equivalent with Yosys (``equiv_make``,
       ``equiv_simple``, ``equiv_induct``, default npu-control parameters) and the unit was not laid
       out again
   * - ``od_csr``
     - ``63be556``, 2026-12-20
     - passed
     - 11,633
     - +119.0 / +548.8
     - +68.2 / +12.6
     - 0, 11,942
     - 1,432 s
     - the RTL of the current tree (the cache's CSRs, the counter-enable bits of
       ``mhpmcounter10`` to ``13``)
   * - ``od_axi_slave``
     - ``334f1ce``, 2026-12-20
     - passed
     - 12,288
     - +880.9 / +1,303.8
     - +66.7 / +16.3
     - 0, 12,665
     - 1,099 s
     -
   * - ``od_mac``
     - ``ed87e5e``, 2026-12-20
     - passed
     - 14,299
     - +42.7 / +696.4
     - +72.9 / +10.2
     - 0, 14,577
     - 9,983 s
     - the E2 register (``e2_q``) through the extract and flags to ``e2_dflags_o`` (register to
       port, in the 1,750 ps the output budget leaves)
   * - ``od_core_wb``
     - ``197894e`` (15 %), 2026-12-21
     - no layout
     -
     -
     -
     -
     -
     - the RTL of this tree: stopped at 50 % of the first iteration of detailed routing (2,370
       violations, 10.4 GB resident) after 2 h 31 min, beside five other flows, a whole-design
       synthesis and a CI run, to free memory for the CI run. ``make synth-unit UNIT=od_core_wb
       CFG=sensor OD_UNIT_IO_PCT=30`` +600.1 ps. Earlier runs were stopped at the start of detailed
       routing or in global routing, or killed by the out-of-memory handler
   * - ``od_core_fp``
     - ``197894e``, 2026-12-21
     - passed
     - 22,133
     - +74.7 / +799.1
     - +58.6 / +13.4
     - 0, 22,333
     - 16,896 s
     - ``w_ld_data_i[24]`` to ``u_fpu.u_fma.e2_q[9]`` (port to register: the W load data forwarded
       into the FMA's E2 register). The RTL of this tree (the FP operation registered inside the
       unit, the BF16 alignment in E2). The run of ``334f1ce`` (RTL before ``42db5f9``) failed setup
       at WC, -171.9 ps, ``e1_op_i[2]`` into the BF16 dot product's E1 stage; the run of ``42db5f9``
       was stopped in detailed routing for machine time
   * - ``od_align``
     - ``2e5ce7b``, 2026-12-20
     - passed
     - 18,997
     - +72.3 / +826.3
     - +49.8 / +14.7
     - 0, 19,152
     - 2,146 s
     - the RTL of the current tree (the loop buffer's commit lines reset); the run of ``334f1ce``
       before was killed by the out-of-memory handler in detailed routing
   * - ``od_irq_ctrl``
     - ``63be556``, 2026-12-20
     - passed
     - 13,518
     - +422.9 / +714.0
     - +62.6 / +15.5
     - 0, 13,722
     - 1,235 s
     - the RTL of the current tree (the cache's core-local registers in the decode)
   * - ``od_core_id``
     - ``0ceae9d``, 2026-12-21
     - no layout
     - 35,353 after synthesis
     -
     -
     -
     -
     - the RTL of this tree (D/E1 record by bundle position, steering, D exception and branch target
       in E1, exceptions entering the issue logic last) gives +116.5 ps in ``make synth-unit
       UNIT=od_core_id CFG=sensor OD_UNIT_IO_PCT=30``, every port path at least that (``bundle_i``
       to ``dbg_fpr_rdata_o``; ``d_valid_o`` +145.2 ps, ``consume_o`` +149.9 ps, the D record +156.6
       ps). Not laid out (machine time). The RTL before it gave -175.9 ps port to port (``bundle_i``
       to ``d_rec_o``); its run of ``334f1ce`` was killed by the out-of-memory handler in detailed
       routing
   * - ``od_core_fe``
     - ``0ceae9d``, 2026-12-21
     - passed
     - 30,531
     - +36.4 / +526.6
     - +52.7 / +13.6
     - 0, 31,448
     - 13,384 s
     - ``hw_lp_lid_i`` to ``hw_redirect_o[22]`` (port to port: the loop-setup input through the
       loop-end check into the loop refetch). The RTL of this tree selects the two redirect ports
       last, after decodes made per source group (doc/fetch.rst, F1), and reads the
       static-prediction bit from a copy register of the unit (``make synth-unit UNIT=od_core_fe
       CFG=sensor OD_UNIT_IO_PCT=30`` +178.9 ps). The RTL before it gave -67.1 ps after synthesis
       (``redirect_trap_i`` to ``itcm_fetch_req_o``); its run of ``07b5a5d`` was stopped in the
       first iteration of detailed routing
   * - ``od_core_ex``
     - ``0ceae9d`` (30 %), 2026-12-21
     - no layout
     - 27,997 after synthesis
     -
     -
     -
     -
     - the RTL of this tree (the D/E1 register by bundle position, steered and with the D exception
       applied in E1, the branch target added in E1, the E1 results out to ``od_agu``): ``make
       synth-unit UNIT=od_core_ex CFG=sensor OD_UNIT_IO_PCT=30`` gives +296.4 ps (register to
       output: the steering select through the ALU to ``e1_result_o``; port to port +598.4 ps). Its
       layout: stopped in the first iteration of detailed routing (7,311 violations) for machine
       time. The run of ``334f1ce`` (RTL before ``61be20c``, 30 %, 30,238 cells) failed setup at WC,
       -54.5 / +468.8 ps, hold +54.8 / +12.7 ps, ``w_rec_i[523]`` to ``e1_kill_o[1]`` (port to
       port); ``61be20c``'s own W forwarding registers gave +495.6 ps after synthesis, its layout
       (``42db5f9``) was stopped in detailed routing
   * - ``od_lsu``
     - \-
     - no layout
     -
     -
     -
     -
     -
     - its size (34,415 cells after synthesis; its placement stopped after 2 hours 50 minutes
       in ``a085876``): laid out as its sub-modules, the rows ``od_lsu_fault`` to ``od_agu``
       below; its own E2 record register and steering are in no unit
   * - ``od_lsu_fault``
     - ``673d84f`` (10 %), 2026-12-21
     - passed
     - 701
     - +401.9 / +706.3
     - +74.5 / +20.3
     - 0, 899
     - 474 s
     - ``region_x_i[0]`` to ``e1_tval_o[5]`` (port to port); the run at 40 % stopped in the
       clock-tree step (DPL-0036: no room for the hold buffers). The RTL of this tree
   * - ``od_lsu_ext``
     - ``673d84f`` (10 %), 2026-12-21
     - passed
     - 887
     - +563.0 / +773.9
     - +73.1 / +17.4
     - 0, 1,062
     - 567 s
     - ``e2_addr_i[2]`` to ``itcm_word_o[27]`` (port to port); the run at 40 % stopped in IO
       placement (PPL-0024, 374 pins). The RTL of this tree
   * - ``od_lsu_periph``
     - ``673d84f`` (10 %), 2026-12-21
     - passed
     - 903
     - +725.4 / +848.4
     - +62.3 / +17.3
     - 0, 1,005
     - 769 s
     - ``e2_pl_i`` to ``req_o[69]`` (port to port). The RTL of this tree
   * - ``od_lsu_dtcm``
     - ``673d84f`` (15 %), 2026-12-21
     - passed
     - 1,551
     - +473.2 / +735.3
     - +70.6 / +17.1
     - 0, 1,794
     - 671 s
     - ``e2_sec_y_i`` to ``ydtcm_core_req_o[91]`` (port to port). The RTL of this tree
   * - ``od_lsu_data``
     - ``673d84f``, 2026-12-21
     - passed
     - 3,189
     - +134.3 / +581.9
     - +71.4 / +17.3
     - 0, 3,701
     - 2,055 s
     - ``region_i[1]`` to ``rdata_x_o[22]`` (port to port). The RTL of this tree
   * - ``od_store_buffer``
     - ``673d84f``, 2026-12-21
     - passed
     - 5,613
     - +215.9 / +618.5
     - +55.4 / +16.1
     - 0, 5,809
     - 7,415 s
     - ``lkup_addr_i[37]`` to ``lkup_data_o[84]`` (port to port: the load's store-buffer
       lookup). The RTL of this tree
   * - ``od_agu``
     - ``0ceae9d``, 2026-12-21
     - no layout
     - 28,276 after synthesis
     -
     -
     -
     -
     - the RTL of this tree (the address-register view read in D, the unit's own D/E1 register and
       operand forwarding copies, "Paths to fix or watch"): ``make synth-unit UNIT=od_agu CFG=sensor
       OD_UNIT_IO_PCT=30`` gives +252.2 ps (register to output: the D/E1 register through the update
       and the region decode to ``region_x_o``; the only port-to-port path, the CSR read, +518.1
       ps). Its layout was stopped at 60 % of the first iteration of detailed routing (3,995
       violations) after 1 h 55 min, to free memory for the CI run. The RTL before it gave -367.8 ps
       port to port (``req_i`` to ``addr_x2_o``); its run of ``e198323`` was stopped in global
       routing
   * - ``od_trace``
     - \-
     - no layout
     -
     -
     -
     -
     -
     - its size (about 48,000 cells after synthesis, "Units"): to be laid out as its
       sub-modules, the rows ``od_trace_in`` to ``od_trace_apb`` below
   * - ``od_trace_in``
     - ``09ff392`` (12 %), 2026-12-20
     - passed
     - 5,966
     - +1,184.2 / +1,443.4
     - +49.4 / +14.4
     - 0, 6,417
     - 437 s
     - the RTL of the current tree; the run at 40 % stopped in IO placement (PPL-0024, 2,270
       pins)
   * - ``od_trace_ev``
     - ``197894e``, 2026-12-21
     - no layout
     - 39,896 after synthesis
     -
     -
     -
     -
     - the RTL of this tree: stopped at 30 % of the first iteration of detailed routing (1,660
       violations, 9.7 GB with swap) after 3 h 4 min, beside five other flows, a synthesis and a CI
       run, before the out-of-memory handler would take it; the third run without an end (the two
       before, of ``2e30f68`` and ``09ff392``, were killed by that handler at 9.2 and 13.5 GB). Its
       two 16-entry event queues (``od_fifo``) are flop arrays; the unit needs a machine of its own
       for the flow, or its queues behind the RAM wrapper
   * - ``od_trace_ser``
     - ``09ff392``, 2026-12-20
     - passed
     - 3,285
     - +484.0 / +739.6
     - +58.3 / +16.2
     - 0, 3,709
     - 471 s
     - the RTL of the current tree
   * - ``od_trace_pack``
     - ``09ff392``, 2026-12-20
     - passed
     - 2,448
     - +784.4 / +874.1
     - +52.4 / +16.2
     - 0, 2,571
     - 337 s
     - the RTL of the current tree
   * - ``od_trace_sink``
     - ``09ff392``, 2026-12-20
     - passed
     - 2,839, 1 macro
     - +803.5 / +883.1
     - +66.3 / +11.4
     - 0, 2,973
     - 332 s
     - the RTL of the current tree (the pointer and flags behind one-bit registers)
   * - ``od_trace_regs``
     - ``e198323``, 2026-12-21
     - passed
     - 3,127
     - +410.5 / +708.0
     - +63.4 / +17.0
     - 0, 3,328
     - 3,892 s
     - ``reg_req_i[38]`` to ``rd_req_o`` (port to port: the core-local request into the trace
       RAM read). The RTL of this tree (both ports in one cycle, the APB access from the
       reset-domain handshake)
   * - ``od_trace_apb``
     - ``e198323``, 2026-12-21
     - passed
     - 1,247
     - +793.5 / +877.7
     - +55.4 / +16.7
     - 0, 1,324
     - 2,815 s
     - ``hs_idle_i`` to ``hs_start_o`` (port to port). The RTL of this tree
   * - ``od_icache``
     - ``197894e``, 2026-12-21
     - no layout
     -
     -
     -
     -
     -
     - the RTL of this tree (the debug write's grant and line registered inside the unit: ``make
       synth-unit UNIT=od_icache CFG=sensor OD_UNIT_IO_PCT=30`` +384.1 ps on every port path, was
       +4.1 ps): stopped in the third iteration of detailed routing (1,431 violations) for machine
       time, after 6 h 20 min of flow. The run of ``4b3ac7b``'s RTL was stopped in the third
       iteration of detailed routing for machine time; the run of ``07b5a5d`` (RTL before
       ``4b3ac7b``, 43,971 cells, 24 macros) failed setup at WC, -63.0 ps / +431.0 ps, hold +41.3 /
       +16.7 ps, ``dbg_inval_cl_i[18]`` to ``evt_o[0]`` (port to port: the debug-write
       invalidation's line through the fill buffers' line compare into the hit event)
   * - ``od_icache_port``
     - ``07b5a5d`` (10 %), 2026-12-20
     - passed
     - 714
     - +595.2 / +787.4
     - +64.5 / +18.8
     - 0, 844
     - 89 s
     - the RTL of the current tree; the run at 40 % stopped in the clock-tree step (DPL-0036: a
       9.5 um die without room for the hold buffers)

The release check of the requirement (every unit routed, no router DRC violation, no negative setup
or hold slack at WC and BC) is not passed. Of the 38 units of ``SYN_PNR_UNITS`` (``od_lsu`` and
``od_trace`` as their sub-modules), 32 pass on their current RTL, among them the two arbiters
(``od_tcm_arb``, ``od_pnr_itcm_arb``), whose earlier RTL failed setup at WC twice each from the
debug request port, ``od_core_fp``, whose earlier RTL failed at its BF16 input path, and
``od_core_fe``, whose earlier RTL missed the port budgets after synthesis. Six have no finished
layout of their current RTL; every run of 2026-12-21 shared the machine (8 cores, 23 GB and
16 GB of swap) with up to six other flows, two whole-design syntheses and a CI run, and was
stopped before its end:

* ``od_icache`` (the unit of the bad-tag-copy mend): the earlier RTL failed setup at WC by -63.0 ps
  (port to port); the mended RTL (+384.1 ps after ``make synth-unit ... OD_UNIT_IO_PCT=30``) was
  stopped in the third iteration of detailed routing (``4b3ac7b``) and was stopped again in the
  third iteration with 1,431 violations (``197894e``, 6 h 20 min of flow).
* ``od_trace_ev``: three runs without an end (two killed by the out-of-memory handler in
  detailed routing at 13.5 and 9.2 GB, the third stopped at 30 % of the first iteration at
  9.7 GB); its two event queues are flop arrays.
* ``od_core_wb``: stopped at 50 % of the first iteration of detailed routing (10.4 GB); earlier
  runs stopped or killed likewise.
* ``od_agu``, ``od_core_ex`` and ``od_core_id``, whose RTL changed in this tree at their ports
  (synthesized port paths +252.2, +296.4 and +116.5 ps, "Layout" rows): ``od_agu`` stopped at
  60 % of the first iteration of detailed routing, ``od_core_ex`` in the first iteration (7,311
  violations); ``od_core_id`` was not run.

In ``make synth`` of the whole design, where these paths start and end at flops, they meet. The
glue between the units is in no layout.

Gate-level check
~~~~~~~~~~~~~~~~

``make gls`` simulates the sensor-hub netlist of ``make synth CFG=sensor`` in Icarus with the
platform's cell models and the macro models of ``syn/gls``, zero delays (no SDF): from X, with
both resets asserted from time 0 and the TCM macros loaded with the test's program images and
their SECDED check bits, it checks every control output at every falling clock edge from the
reset release on (one unknown bit fails) and passes on the program's store of 1 to ``tohost``
within the test's cycle limit ("Make targets"). It checks function and X propagation from
reset, not timing; one test (``rv32i_alu``) is run, with the AXI, APB and interrupt inputs idle.

=============  ==========  ===================================================================
netlist        result      notes
=============  ==========  ===================================================================
``0ceae9d``    passed      ``GLS PASS``: 1,074 cycles after the reset release, 1,230 retire
                           records, every control output known from the release on (the RTL
                           of the current tree; run 2026-12-21)
``e198323``    passed      ``GLS PASS`` with the same figures (before the debug configuration,
                           TCM arbiter, fetch and D/E1 changes)
``07b5a5d``    passed      ``GLS PASS`` with the same figures (the ``63be556`` netlist, before
                           the cache's last mends, too)
``09ff392``    failed      the test never ended: the bench wrote the TCM images without check
                           bits, so the first ITCM line failed its check and the core trapped
                           at PC 0 again and again; with the check bits the run stopped on
                           unknown TCM enables, because the loop buffer's commit-line register
                           had no reset. Both mended in ``2e5ce7b`` (the bench's images with
                           their check bits; the commit lines reset with the control state they
                           index)
=============  ==========  ===================================================================

Paths to fix or watch
---------------------

These paths had the smallest margins in the whole-design syntheses of 2026-12-19 (the figures with
each item, all met after synthesis), and each has an RTL remedy that keeps the cycle behaviour; of
them the boot-address remedy (in ``od_dsp_top``, ``bc81a61``) and the address-register remedy
(``od_agu``) were applied; the whole design was not synthesized with the second. In the latest runs
("Whole design") the E1 LSU request into the DTCM macros is the worst path of both configurations.
The failing layouts of "Layout" (the port-to-port paths of the two arbiters, the BF16 E1 input path
of ``od_core_fp``) are not among these paths.

* Address-register index into the DTCM address (merged tree: npu-control +233.6 ps, sensor-hub
  +217.4 ps, the worst path of both; with the debug unit +335.6 ps and +250.2 ps). The index
  ``lsu_req_t.ar`` (and ``ar_y``) arrives from the E1 pipeline register and first selects one of
  eight address registers for five 32-bit fields and compares against the four forwarding
  records (``view_of`` in ``rtl/lsu/od_agu.sv``); only then do the pre-modify update and the
  bank select start. One index bit drives a chain of 13 buffers (745 ps) before the first logic
  gate. Applied: D reads the committed address-register view of the decoded indices (with the W
  write-through) and registers it with match bits against the records that are in E2 and W in
  the next cycle; E1 applies only the flagged records. ``od_agu`` holds this D/E1 register
  itself, with the addressing fields and GPR operand A and copies of ``od_core_ex``'s E2 and W
  forwarding registers, so every E1 path of the unit starts at its own flops (LSU page, Address
  generation). ``make synth-unit UNIT=od_agu CFG=sensor OD_UNIT_IO_PCT=30``: -367.8 ps before,
  +252.2 ps after.
* 64-bit counters of ``od_csr`` (npu-control +293.9 ps, sensor-hub +317.5 ps) and ``mtime`` of
  ``od_mtimer`` (+357.5 ps, +309.6 ps): the increment is mapped as one 64-bit carry chain (35 and
  36 cell levels) ahead of the write select. Remedy: a registered carry out of the low 32 bits,
  added into the high half one cycle later, halves the chain; a read of the high half in that
  cycle adds the pending carry in the read multiplexer (``rtl/trap/od_csr.sv``,
  ``rtl/irq/od_mtimer.sv``; for ``mtime`` the compare with ``mtimecmp`` sees the same value).
* ``boot_addr_i`` into the F1 address (with the debug unit npu-control +256.7 ps and sensor-hub
  +201.1 ps, the worst path of both; merged tree sensor-hub +224.7 ps; 750 ps input delay): the
  port feeds the F1 address select in the boot cycle, and from there the region decode, the PMP
  fetch check and the line request. Applied: ``od_dsp_top`` samples ``boot_addr_i`` and
  ``hart_id_i`` into registers while the core reset is asserted (doc/integration.rst, boot
  straps), so no path in ``clk_i`` starts at these ports other than into those registers.
* Commit into the MAC accumulator clock-gate enable (npu-control +685.9 ps at the cell's ``ENA``,
  +886.3 ps with the debug unit; sensor-hub with the debug unit +1,067.3 ps).
  ``acc_load`` in ``rtl/mac/od_mac.sv`` is ``|acc_we``, which includes ``w_commit = w_adv_i &&
  commit_i && w_valid_q``, so the W commit decision of ``od_core_wb`` (and the W stall) reaches a
  clock-gate enable. Remedy: enable the accumulator clock from registered state only (a MAC write
  pending in W, ``w_valid_q && |w_we_q``, or a CSR or restore write) and keep ``w_commit`` in the
  per-accumulator load enable under the gated clock. The E2 and W clock gates of the MAC take W
  valid as well (+1,284.1 ps and +1,431.3 ps). The loop-buffer data clock gate follows at
  +1,470.9 ps and the FPU clock gates from +1,978.4 ps; clock-gate enables computed from requests
  and stalls of the same cycle remain the pattern to avoid.

Constraint file
---------------

``syn/od_dsp.sdc`` holds the constraints of ``od_dsp_top``; ``syn/od_dsp_flow.sdc`` is the file
the flow reads: it supplies ``remove_from_collection``, which OpenSTA (the timer of the flow) does
not have, and reads ``syn/od_dsp.sdc``. The flow writes the constraints back as the timer holds
them (``1_synth.sdc``): every object list of an exception below is then written out by name.

Clocks and ports:

* ``clk`` on ``clk_i``, 2,500 ps, and ``dbg_clk`` on ``dbg_clk_i``, 10,000 ps, 50 ps
  uncertainty each.
* Every port has a maximum input or output delay of 30 % of its clock's period (the setup
  budget): the APB request and response and ``dbg_rst_ni`` on ``dbg_clk`` (3,000 ps), every other
  port on ``clk`` (750 ps).
* Every port has a minimum delay (the hold budget): inputs 30 ps, outputs -15 ps, on both clocks,
  taken from the clock arrival at a clock pin of one of the block's flops of that clock
  (``-reference_pin``). The SoC's clock tree is taken to be balanced with the block's, so its
  boundary flops see the clock edge when the block's flops do; an input then changes no sooner
  than the launching flop's clock-to-output (at least 32 ps for ``DFFHQNx1_ASAP7_75t_R`` at BC)
  after that edge, and an output must stay stable for the capturing flop's hold time (at most
  14 ps). Before the clock tree exists (synthesis) the reference is the ideal edge.
  ``syn/od_unit.sdc`` gives every unit's ports the same minimum delays, referenced to one of the
  unit's own flops, so the flow checks and repairs hold at the ports of every layout.

The two clocks are asynchronous, but they are not declared as asynchronous clock groups: a clock
group removes every path between the clocks, the crossing words included, so that the max delay
the common-cells page gives them would not be checked. Each crossing is named instead, and every
other path between the clocks stays timed at the default relationship of the two periods
(2,500 ps), where a crossing outside the common cells shows up; ``crossings.rpt`` lists such paths
and ``make synth`` reports them as an error, as it does a design of two clocks with no path under
a crossing max delay. The crossings are one table in ``syn/od_xing.tcl`` (instance paths from
``od_dsp_top``), which ``syn/od_dsp.sdc`` applies whole and ``syn/od_unit.sdc`` applies under a
unit's instance path (``od_dbg``, ``od_dbg_core``, ``od_trace``, ``od_trace_apb``,
``od_irq_ctrl``; ``od_cdc_handshake`` and ``od_sync`` alone carry their own row), with the ports
of each unit timed against the clock of their domain (the APB port and ``dbg_rst_ni`` on the
debug clock). The exceptions, each with its reason in the file:

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - paths
     - exception
     - reason
   * - into the first flop of every ``od_sync``: the request and acknowledge toggles of
       ``u_dbg.u_req_cdc``, ``u_dbg.u_rsp_cdc``, ``u_trace.u_apb.u_cdc_req`` and
       ``u_trace.u_apb.u_cdc_rsp``, the status bits ``u_dbg.u_status_sync``, the interrupt
       inputs ``u_irq.u_sync``
     - false path (to the flops' D pins)
     - the input is asynchronous to the flop's clock; the next stage gives the flop a cycle to
       resolve (that stage-to-stage path stays timed); each bit is a toggle or a level held for
       many cycles, so no skew between bits matters
   * - into the first flop of ``u_dbg.u_core.u_sync_rdc``, ``u_dbg.u_core.u_sync_dbg_live``,
       ``u_sync_req`` and ``u_sync_rsp`` of the reset-domain handshakes ``u_dbg.u_core.u_op_hs``
       and ``u_trace.u_apb_hs``, and of the combined resets ``u_dbg.u_core.u_rst_both`` and
       ``u_trace.u_rst_both`` (core clock on both sides)
     - false path
     - reset-domain crossings: the sources of ``u_sync_rdc`` and of each ``u_sync_rsp`` are kept
       under the core reset and read under the debug reset, so an asynchronous core reset changes
       them at any time while the debug side runs; the source of ``u_sync_dbg_live`` (whose
       output serves the debug unit and the trace window's register block) is cleared by the
       debug reset, and the request of each ``u_sync_req`` is dropped by it, at any time while
       the core runs; the input of a combined reset falls when the second of its two resets
       asserts, at any time
   * - from the ``src_data_q`` registers (and the request toggle) of ``u_dbg.u_req_cdc`` and
       ``u_trace.u_apb.u_cdc_req`` to the core clock, and of ``u_dbg.u_rsp_cdc`` and
       ``u_trace.u_apb.u_cdc_rsp`` to the debug clock
     - max delay of one destination period (2,500 ps, 10,000 ps) without clock latency; hold
       false path
     - the word is stable from the source handshake until the acknowledge returns, and the
       destination uses it two synchronizer edges after the toggle: it must settle within one
       destination period; a hold check between unrelated clocks has no meaning for a word held
       that long
   * - from ``dbg_rst_ni`` to core-clock flops
     - false path
     - the debug reset asserts asynchronously and is released in the core clock by
       ``u_rst_sync_dbg_core``; its paths into the core clock are that synchronizer's
       asynchronous clear and, in scan test only, its bypass multiplexer, which the tester drives
       statically

The flat netlist names a flop after the net its output drives, which may be the register's name
or that of a port it feeds (in the synthesized netlist ``src_data_q`` appears as ``dst_data_o``
and the first synchronizer stage as ``sync_d``), so the file selects flops by the instance path
of the crossing cell and by structure: the first stage of an ``od_sync`` is each of its flops
whose D input is not driven, through buffers and inverters, by another flop of the instance, and
the source registers of a crossing are the instance's flops clocked by the source clock. Each
selection stops the constraints with an error when it finds nothing, so a renamed instance cannot
leave a crossing unconstrained. No SDC of the project declares a clock group. The unit
figures of ``od_dbg`` and ``od_trace`` above were measured with the earlier unit constraints,
which declared the two clocks of a unit asynchronous groups, so they do not include the
crossings.

The check that no path between the two clocks is left unconstrained, run by ``make synth`` on
both configurations of the tree with the debug unit (``syn/report.tcl``, OpenSTA, after
synthesis): ``check_setup -verbose -no_clock -unconstrained_endpoints -loops -no_input_delay
-no_output_delay`` lists no item (no register without a clock, no end point without a check, no
port without a delay, no loop), and every timed path from one clock to the other is under the
crossing max delay. ``crossings.rpt`` of npu-control (sensor-hub in brackets)::

  clk -> dbg_clk: 68 end points under max delay, 0 other, worst slack 8725.8 ps (8712.9)
    max delay from u_dbg.u_rsp_cdc.dst_data_o: 68 end points
  dbg_clk -> clk: 371 end points under max delay, 0 other, worst slack 1824.0 ps (241, 1879.1)
    max delay from u_dbg.u_req_cdc.dst_data_o: 371 end points
  exception: set_false_path (77 objects; 29 in sensor-hub)
    pins u_dbg.u_core.u_sync_rdc.sync_d (5)
    pins u_dbg.u_req_cdc.u_sync_ack.sync_d (1)
    pins u_dbg.u_req_cdc.u_sync_req.sync_d (1)
    pins u_dbg.u_rsp_cdc.u_sync_ack.sync_d (1)
    pins u_dbg.u_rsp_cdc.u_sync_req.sync_d (1)
    pins u_dbg.u_status_sync.sync_d (4)
    pins u_irq.u_sync.sync_d (64; 16 in sensor-hub)
  exception: set_false_path: ports dbg_rst_ni, clocks clk
  exception: set_max_delay 2500 from u_dbg.u_req_cdc.dst_data_o (70) and src_req_q to clk
  exception: set_max_delay 10000 from u_dbg.u_rsp_cdc.dst_data_o (35) and src_req_q to dbg_clk
  (and the hold false paths on the same two word lists)

A path under a false path is not timed and does not appear in these lists; that each false-path
pin is a synchronizer's first stage follows from its selection (above), and the lists show one
pin per synchronized bit. The merged tree without the debug unit was timed with the constraint
file of its commit, whose clock groups leave no path between the clocks to list. After
placement (``make pnr``, "Layout") the asynchronous reset checks (recovery and removal) and hold
at both corners are added.
