current_design $::env(DESIGN_NAME)

set clock_period 3255
set input_max [expr {$clock_period * 0.2}]
set input_min 50
set output_max [expr {$clock_period * 0.2}]
set output_min 50

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The reset net has no buffer tree until placement, so its slew says nothing
# before then. make synth sets OZK_RESET_UNTIMED and only data paths are timed.
if {[info exists ::env(OZK_RESET_UNTIMED)] && $::env(OZK_RESET_UNTIMED)} {
  set_false_path -from [get_ports i_rst_n]
}
