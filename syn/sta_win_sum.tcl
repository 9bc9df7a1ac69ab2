# =============================================================================
# sta_win_sum.tcl : window replica sum from engine register to sum register
# =============================================================================
# Run from the repository root: sta -exit syn/sta_win_sum.tcl
#   SYN_OUT        synthesis folder holding the unit results
#   SYN_LIBS       ASAP7 RVT slow-corner liberty files
#   STA_PERIOD     clock period in ps (2500)

set out    $::env(SYN_OUT)
set period [expr {[info exists ::env(STA_PERIOD)] ? $::env(STA_PERIOD) : 2500}]
set io     [expr {0.2 * $period}]

foreach lib $::env(SYN_LIBS) { read_liberty $lib }

# The window engines, the window pair and the replica sum are linked from their
# own unit netlists, so the path crosses both module boundaries unbroken.
# Parameters are stripped from the instances as in sta_module.tcl.
foreach unit {ffir_window window_pair replica win_sum} {
  set file [open $out/$unit/netlist.v]
  set text [read $file]
  close $file
  regsub -all {#\(\s*(\.\w+\([^()]*\),?\s*)*\)} $text "" text
  set file [open $out/win_sum/$unit.v w]
  puts -nonewline $file $text
  close $file
  read_verilog $out/win_sum/$unit.v
}
link_design apd_win_sum_timing

# ------------------------------------------------------------------------------
# Constraints
# ------------------------------------------------------------------------------
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
create_clock -name clk -period $period [get_ports i_clk]
set_input_delay  $io -clock clk $inputs
set_output_delay $io -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 3.898 [all_outputs]

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
# engine output registers through the pair's sum into the replica sum register
report_checks -path_delay max -through [get_pins u_window_pair/o_y*] -fields {fanout} -digits 1
