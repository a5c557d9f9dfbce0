# Omaha-DSP timing constraints (units: ps, as the ASAP7 platform uses).
# Core and AXI clock 400 MHz, debug clock 100 MHz, asynchronous to each other: the only crossing
# is the debug handshake CDC and the halt-status synchronizer (common cells), so the two clocks
# are declared asynchronous groups. Every data port gets an input or output delay of 30 % of its
# clock period, the budget an integrating SoC leaves at the block boundary.
set core_period 2500
set dbg_period  10000
create_clock -name clk     -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period  [get_ports dbg_clk_i]
set_clock_groups -asynchronous -group {clk} -group {dbg_clk}
set_clock_uncertainty 50 [all_clocks]

set core_in  [remove_from_collection [all_inputs] [get_ports {clk_i dbg_clk_i apb_req_i* dbg_rst_ni}]]
set_input_delay  [expr {0.3 * $core_period}] -clock clk $core_in
set_output_delay [expr {0.3 * $core_period}] -clock clk [remove_from_collection [all_outputs] [get_ports apb_rsp_o*]]
set_input_delay  [expr {0.3 * $dbg_period}] -clock dbg_clk [get_ports {apb_req_i* dbg_rst_ni}]
set_output_delay [expr {0.3 * $dbg_period}] -clock dbg_clk [get_ports apb_rsp_o*]

# Interrupt inputs are asynchronous and pass through the common two-flop synchronizer: their
# first flop is the timing end point; no path to constrain beyond the input delay above.
# Reset inputs are asynchronous assert; release is synchronized inside the block.
