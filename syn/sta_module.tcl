# =============================================================================
# sta_module.tcl : ASAP7 slow-corner setup check of one module netlist
# =============================================================================
# Run from the repository root: sta -exit syn/sta_module.tcl
#   SYN_TOP        module name, SYN_OUT  folder with netlist.v
#   SYN_LIBS       ASAP7 RVT slow-corner liberty files
#   STA_MACRO_LIBS liberty files of the SRAM macros
#   STA_PERIOD     clock period in ps (2500)

set top    $::env(SYN_TOP)
set out    $::env(SYN_OUT)
set period [expr {[info exists ::env(STA_PERIOD)] ? $::env(STA_PERIOD) : 2500}]
set io     [expr {0.2 * $period}]

foreach lib $::env(SYN_LIBS) { read_liberty $lib }
foreach lib $::env(STA_MACRO_LIBS) { read_liberty $lib }
# The verilog reader takes no parameters, so they are stripped from the
# black-box instances of wrapper netlists.
set file [open $out/netlist.v]
set text [read $file]
close $file
regsub -all {#\(\s*(\.\w+\([^()]*\),?\s*)*\)} $text "" text
set file [open $out/netlist_sta.v w]
puts -nonewline $file $text
close $file
read_verilog $out/netlist_sta.v
link_design $top

# ------------------------------------------------------------------------------
# Constraints
# ------------------------------------------------------------------------------
# ideal clock, ports at 20 percent of the period
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
create_clock -name clk -period $period [get_ports i_clk]
set_input_delay  $io -clock clk $inputs
set_output_delay $io -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 3.898 [all_outputs]

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
report_checks -path_delay max -fields {fanout} -digits 1
# register to register, when the module has registers
if {[llength [all_registers]] > 0} {
  report_checks -path_delay max -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -fields {fanout} -digits 1
}
report_worst_slack -max -digits 1
report_tns -digits 1

# every failing endpoint, once
report_checks -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1 \
  > $out/violations.txt
