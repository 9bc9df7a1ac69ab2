# =============================================================================
# sta_unit.tcl : ASAP7 slow-corner setup check of a unit netlist
# =============================================================================
# Run: sta -exit syn/sta_unit.tcl
#   SYN_TOP  top module, SYN_OUT  folder with netlist.v
#   SYN_LIBS  liberty files (default: build/syn_canc/lib/*.lib)
#   STA_PERIOD  clock period in ps (2500)

set top    $::env(SYN_TOP)
set out    $::env(SYN_OUT)
set period [expr {[info exists ::env(STA_PERIOD)] ? $::env(STA_PERIOD) : 2500}]
set io     [expr {0.2 * $period}]

set libs [expr {[info exists ::env(SYN_LIBS)] ? $::env(SYN_LIBS) : [glob build/syn_canc/lib/*.lib]}]
foreach lib $libs { read_liberty $lib }
read_verilog $out/netlist.v
link_design $top

# ideal clock, ports at 20 percent of the period
create_clock -name clk -period $period [get_ports i_clk]
set_input_delay $io -clock clk [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay $io -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [delete_from_list [all_inputs] [get_ports i_clk]]
set_load 3.898 [all_outputs]

report_checks -path_delay max -fields {fanout} -digits 1
# register to register
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
