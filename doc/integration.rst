Integration
===========

Top module ``od_dsp_top`` (``rtl/top/od_dsp_top.sv``). File list: ``rtl/od_dsp.f`` (paths relative
to the repository root; it includes one ``.f`` per unit folder).

Parameters
----------

==============  =======================================  ==========================================
parameter       default                                  meaning
==============  =======================================  ==========================================
``Cfg``         ``od_pkg::OD_CFG_NPU_CONTROL``           configuration struct ``od_pkg::od_cfg_t``;
                                                         ``OD_CFG_SENSOR_HUB`` is the other shipped
                                                         constant. Checked at elaboration.
``axim_req_t``  ``od_axi_pkg::mst_req_t``                AXI4 master request struct (ID 4 bits)
``axim_rsp_t``  ``od_axi_pkg::mst_rsp_t``                AXI4 master response struct
``axis_req_t``  ``od_axi_pkg::slv_req_t``                AXI4 slave request struct (ID 4 bits;
                                                         declare another width with
                                                         ``OD_AXI_TYPEDEF``)
``axis_rsp_t``  ``od_axi_pkg::slv_rsp_t``                AXI4 slave response struct
``apb_req_t``   ``od_apb_pkg::apb_req_t``                APB request struct (16-bit address)
``apb_rsp_t``   ``od_apb_pkg::apb_rsp_t``                APB response struct
==============  =======================================  ==========================================

Ports
-----

=================  ===  ======================  ================================================
port               dir  domain                  meaning
=================  ===  ======================  ================================================
``clk_i``          in   core                    core and AXI clock, 400 MHz
``rst_ni``         in   async                   core-domain reset, active low; asserted
                                                asynchronously, released through ``od_rst_sync``
``dbg_clk_i``      in   debug                   debug clock, 100 MHz, asynchronous to ``clk_i``
``dbg_rst_ni``     in   async                   debug-domain reset, active low
``test_mode_i``    in   static                  scan test: reset synchronizers bypassed; tie 0
``boot_addr_i``    in   static                  first instruction address, sampled at reset
                                                (below)
``hart_id_i``      in   static                  ``mhartid``, sampled at reset (below)
``ecc_init_i``     in   static                  1: after reset release every TCM's ECC
                                                initialization engine writes 0 with valid check
                                                bits to every word (doc/tcm.rst, ECC); the TCMs
                                                grant no request meanwhile: 4096 cycles
                                                (ITCM) and 8192 (X, Y DTCM) in npu-control,
                                                512 in sensor-hub; sampled in the first cycle
                                                after the core reset release. Tie 0 when the
                                                TCMs are loaded before the core runs; with 0,
                                                load every word whole first (64-bit beats with
                                                all strobes into the ITCM, 32-bit words into
                                                the DTCMs): on random contents a narrower
                                                write (every debug ITCM write among them) is
                                                a read-modify-write, refused (SLVERR,
                                                ``ERR_ECC``) when it meets an uncorrectable
                                                word
``axim_req_o``     out  core                    AXI4 master request channels (AW, W, AR, ready
                                                of B and R)
``axim_rsp_i``     in   core                    AXI4 master response channels
``axis_req_i``     in   core                    AXI4 slave request channels
``axis_rsp_o``     out  core                    AXI4 slave response channels
``apb_req_i``      in   debug                   APB request (PSEL, PENABLE, PWRITE, ...)
``apb_rsp_o``      out  debug                   APB response (PREADY, PRDATA, PSLVERR)
``irq_i``          in   async                   interrupt sources, ``Cfg.irq_sources`` bits
                                                (``u_irq``, through its two-flop synchronizer)
``sleep_o``        out  core                    the core waits in WFI
``halted_o``       out  core                    the core is halted by debug
``bus_err_o``      out  core                    an imprecise AXI write error is pending
                                                (``BERRST[0]`` of the interrupt controller)
``retire_o``       out  core                    retire trace, ``od_pkg::od_retire_bundle_t``
``trace_o``        out  core                    instruction trace words (``od_pkg::od_trace_port_t``:
                                                ``valid``, ``data[63:0]``) of the trace encoder's
                                                port sink (doc/trace.rst, Sinks); ``valid`` does
                                                not depend on ``trace_ready_i``
``trace_ready_i``  in   core                    the funnel takes ``trace_o.data``; tie 1 when
                                                the port sink is not used
=================  ===  ======================  ================================================

Boot straps: ``boot_addr_i`` and ``hart_id_i`` are taken into registers of ``od_dsp_top`` at
every ``clk_i`` edge while the core reset is asserted and at the first edge after its release,
and are held from then on; the core reads the registers (the first fetch address, ``mhartid`` and
the debug PC before the first fetch), so a change of the pins after the release has no effect
until the next core reset. The core reset is released only after two ``clk_i`` edges with
``rst_ni`` high, so the pins need to be stable over those two edges; no path in ``clk_i`` starts
at them other than into these registers. ``ecc_init_i`` goes through a register of its own
(above).

State of the ports in this release: the AXI slave serves ``axis_req_i``/``axis_rsp_o``
(doc/axi_slave.rst); the BIU drives ``axim_req_o``/``axim_rsp_i`` for fetches and data accesses
outside the TCMs and the core-local region and reports each write error response (one pulse
with its address) to the interrupt controller (doc/biu.rst). The interrupt controller ``u_irq``
(``od_irq_ctrl``, doc/irq.rst) is at the top level: it takes ``irq_i``, serves the core-local
region through the load-store unit's register port (``od_core`` ``periph_req_o``/``periph_rsp_i``,
doc/lsu.rst, Core-local accesses), exchanges the interrupt signals with the trap unit through
``od_core``'s ``irq_*`` ports, holds the only bus-error capture (``BERRST``, ``BERRADDR``; its
pending bit is ``bus_err_o`` and the bus-error source) and drives the starvation limit of the
three TCM arbiters (``TCMSTARVE``: the write goes to all three ``limit_wr_i``, the read returns
``u_itcm_arb.limit_o``). The debug unit ``u_dbg`` (``od_dbg``, doc/debug.rst) serves
``apb_req_i``/``apb_rsp_o`` in the debug clock domain (APB4, 16-bit address, 32-bit data, one
wait state for a local register, PREADY low during the round trip of a core-side access,
PSLVERR for a refused access); ``halted_o`` is the core's halted register (``u_core.u_dbg``,
set from the cycle after the core has drained for a halt until the cycle after the debugger
releases it) delayed by two registers, like the retire trace. The debug unit reaches the core
through ``od_core``'s ``dbg_*`` ports, the TCMs through the debug requester port of each arbiter
and AXI space through the BIU's debug port.
``retire_o`` is registered: it shows the instructions two cycles after they leave W (``od_core``
registers the records once, to add the FPU results written one cycle after W, and the port once
more, in ``u_retire_port``: ``od_retire_port``, which also holds the two-register delay of
``halted_o``). ``halted_o`` has the same two-cycle delay: the record of the last instruction
before a halt is on ``retire_o`` before ``halted_o`` rises, no record appears while it is set,
and the first record after a resume appears several cycles after it falls.

The trace encoder ``u_trace`` (``od_trace``, doc/trace.rst) takes ``retire_o`` and ``halted_o``
from ``u_retire_port`` and ``u_core``'s ``trc_priv_o``, ``trc_lp_start_o``, ``trc_lp_end_o`` and
``trc_lp_count_o``; its registers answer in the core-local region (0x3300 to 0x33FF, RAM window
0x8000 to 0x9FFF) through ``u_irq``'s register block and at APB offsets 0x3800 to 0x3FFF:
``od_dsp_top`` sends an APB transfer whose ``PADDR[15:11]`` is ``00111`` to ``u_trace`` (its own
crossing into the core domain) and every other one to ``u_dbg``, and returns the selected
slave's response. Its issue hold (stall mode) is ORed into ``u_core``'s ``dbg_issue_block_i``.

Interrupt controller connections in ``od_dsp_top`` (``irq_*``, ``periph_*``: ports of
``u_core``):

===========================  ====================================  ==============================
``u_irq`` port               connected to                          note
===========================  ====================================  ==============================
``irq_i``                    ``irq_i``                             asynchronous; ``u_irq.u_sync``
``bus_err_i``                ``u_biu.wr_err_o``                    one pulse per write error
``bus_err_addr_i``           ``u_biu.wr_err_addr_o``               its address
``bus_err_o``                ``bus_err_o``                         BERRST pending bit
``reg_req_i``                ``periph_req_o``                      from LSU registers
``reg_rsp_o``                ``periph_rsp_i``                      the cycle after the request
``level_i``                  ``irq_level_o``                       ``odlevel``
``thresh_i``                 ``irq_thresh_o``                      ``odthresh``
``m{s,t,e}ie_i``             ``irq_m{s,t,e}ie_o``                  ``mie`` bits
``cand_valid_o``             ``irq_cand_valid_i``                  candidate (registered)
``cand_id_o``                ``irq_cand_id_i``                     its ID
``cand_prio_o``              ``irq_cand_prio_i``                   its priority
``irq_req_o``                ``irq_req_i``                         request
``claim_i``, ``claim_id_i``  ``irq_claim_o``, ``irq_claim_id_o``   trap-unit registers
``complete_i``, ``_id_i``    ``irq_complete_o``, ``_id_o``         trap-unit registers
``m{s,t,e}ip_o``             ``irq_m{s,t,e}ip_i``                  ``mip`` bits
``tcm_limit_wr_o``           ``limit_wr_i`` of the three arbiters  TCMSTARVE write
``tcm_limit_i``              ``u_itcm_arb.limit_o``                TCMSTARVE read
===========================  ====================================  ==============================

Every ``u_irq`` input comes from a register of its source (LSU request registers, trap-unit
registers, the BIU's error register, the arbiter's limit register) except ``irq_i``, which is
synchronized inside; no new top-level port needs a constraint.

Clocks and resets
-----------------

Two clock domains, ``clk_i`` and ``dbg_clk_i``, asynchronous to each other; ``syn/od_dsp.sdc``
constrains each crossing by name (doc/timing.rst, Constraint file) rather than declaring the
clocks as asynchronous groups, so an unnamed crossing is timed and reported. Each reset is asserted asynchronously and released
synchronously by ``od_rst_sync``. Three synchronizers:

=========================  ==============  =========  ==========================================
instance                   reset pin       clock      resets
=========================  ==============  =========  ==========================================
``u_rst_sync_core``        ``rst_ni``      ``clk_i``  the core, the TCMs, the AXI slave, the BIU,
                                                      the interrupt controller, the trace
                                                      encoder; the debug run control and access
                                                      port (with the next)
``u_rst_sync_dbg``         ``dbg_rst_ni``  debug      the APB slave and the debug-side ends of
                                                      the debug crossings
``u_rst_sync_dbg_core``    ``dbg_rst_ni``  ``clk_i``  the core-side ends of the debug and trace
                                                      crossings; through synchronizers, at clock
                                                      edges: the debug configuration
                                                      (breakpoints, watchpoints, CTRL), run
                                                      control and access port and the trace
                                                      window's answer state
=========================  ==============  =========  ==========================================

The debug reset is independent of the core reset: a core reset keeps the debug configuration
(breakpoints, watchpoints, halt on reset) and the crossings, a debug reset alone releases a
halted core and leaves the core running (doc/debug.rst, Resets). The only clock-domain
crossings are the two handshake crossings of the debug unit (request and response word) and its
status synchronizer, and the two handshake crossings of the trace window's APB bridge, all common
cells (``od_cdc_handshake``, ``od_sync``; the table of syn/od_xing.tcl). Interrupt inputs are
asynchronous and pass through ``od_sync`` (two flops) before edge detection.

Memory map
----------

Bases are configuration fields, each region aligned to its size. Both shipped configurations use:

===============  ================  ============  ============  =================================
region           base              npu-control   sensor-hub    content
===============  ================  ============  ============  =================================
ITCM             ``0x0000_0000``   64 KB         8 KB          instructions and constants
X DTCM           ``0x0002_0000``   64 KB         4 KB          data (X side of the dual load)
Y DTCM           ``0x0003_0000``   64 KB         4 KB          data (Y side of the dual load)
core-local       ``0x0004_0000``   64 KB         64 KB         interrupt controller, timer,
                                                               software interrupt, bus-error
                                                               capture, TCM starvation limit
AXI              everything else                               AXI4 master
===============  ================  ============  ============  =================================

Configurations
--------------

See ``od_pkg::OD_CFG_NPU_CONTROL`` and ``od_pkg::OD_CFG_SENSOR_HUB``; the table of the
architecture page lists every field. ``od_pkg::od_cfg_check`` accepts a configuration when every
size that indexes a table is a power of two, each region base is aligned to its size, and each
field is inside the range the RTL supports.

Synthesis
---------

``syn/od_dsp.sdc`` constrains both clocks with input and output delays on all data ports: a
maximum of 30 % of the port's clock period (the setup budget: 750 ps on ``clk_i``, 3,000 ps on
``dbg_clk_i`` for the APB port and ``dbg_rst_ni``) and a minimum of 30 ps at inputs and -15 ps at
outputs (the hold budget), both taken from the clock edge at the block's own flops: the
integrating SoC balances its clock tree with the block's, so that its boundary flops see the
clock edge when the block's flops do; an input then changes no sooner than 30 ps after that
edge, and an output needs to hold only 15 ps after it. An integration whose boundary flops are
clocked earlier than the block's flops must add that skew to the hold budget.
The TCM RAMs map to the ASAP7 fakeram macros through ``od_ram_1p`` when ``OD_ASAP7_MACROS`` is
defined; behavioural arrays are used otherwise (simulation).
