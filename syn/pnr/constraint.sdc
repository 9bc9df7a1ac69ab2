# =============================================================================
# constraint.sdc : clock and port budget of the layout units
# =============================================================================
# PNR_PERIOD overrides the period in ps. The port budget follows the interface
# datasheet, Port Timing.

set period [expr {[info exists ::env(PNR_PERIOD)] ? $::env(PNR_PERIOD) : 2500}]

set input_max  [expr {0.20 * $period}]
set input_min  [expr {0.05 * $period}]
set output_max [expr {0.20 * $period}]
set output_min 0

create_clock -name clk -period $period [get_ports i_clk]

set inputs [all_inputs -no_clocks]

# ------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------
set_input_delay  -max $input_max  -clock clk $inputs
set_input_delay  -min $input_min  -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 3.898 [all_outputs]
