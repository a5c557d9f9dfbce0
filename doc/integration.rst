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
``hart_id_i``      in   static                  ``mhartid``, sampled at reset
``axim_req_o``     out  core                    AXI4 master request channels (AW, W, AR, ready
                                                of B and R)
``axim_rsp_i``     in   core                    AXI4 master response channels
``axis_req_i``     in   core                    AXI4 slave request channels
``axis_rsp_o``     out  core                    AXI4 slave response channels
``apb_req_i``      in   debug                   APB request (PSEL, PENABLE, PWRITE, ...)
``apb_rsp_o``      out  debug                   APB response (PREADY, PRDATA, PSLVERR)
``irq_i``          in   async                   interrupt sources, ``Cfg.irq_sources`` bits
``sleep_o``        out  core                    the core waits in WFI
``halted_o``       out  core                    the core is halted by debug
``bus_err_o``      out  core                    an imprecise AXI write error is pending
``retire_o``       out  core                    retire trace, ``od_pkg::od_retire_bundle_t``
=================  ===  ======================  ================================================

State of the ports in this release: the AXI slave serves ``axis_req_i``/``axis_rsp_o``
(doc/axi_slave.rst); the BIU drives ``axim_req_o``/``axim_rsp_i`` for fetches and data accesses
outside the TCMs and the core-local region and raises ``bus_err_o`` on a write error
(doc/biu.rst). The interrupt controller and the debug unit are built as units but not at the
top level: ``apb_rsp_o`` answers every access at once with ``PSLVERR``, ``irq_i`` is not used,
``halted_o`` is 0, and every access to the core-local region raises an access fault.
``retire_o`` is registered: it shows the instructions two cycles after they leave W (``od_core``
registers the records once, to add the FPU results written one cycle after W, and the port once
more).

Clocks and resets
-----------------

Two clock domains, ``clk_i`` and ``dbg_clk_i``, asynchronous to each other (``syn/od_dsp.sdc``
declares them as asynchronous groups). Each reset is asserted asynchronously and released
synchronously by ``od_rst_sync`` in its domain. The only crossings will be the debug handshake
CDC and the halt-status synchronizer, both common cells. Interrupt inputs are asynchronous and
pass through ``od_sync`` (two flops) before edge detection.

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
                                                               capture (not built yet)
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

``syn/od_dsp.sdc`` constrains both clocks with 30 % input and output delays on all data ports.
The TCM RAMs map to the ASAP7 fakeram macros through ``od_ram_1p`` when ``OD_ASAP7_MACROS`` is
defined; behavioural arrays are used otherwise (simulation).
