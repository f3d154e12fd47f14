# Timing constraints of one unit of elm_core for make pnr (units: ps). The clocks and the clock
# crossing rule of syn/elm_core.sdc; a unit has clk_i and, for the safety unit only, clk_ref_i.
# Every other port is given 20 % of the core period as external delay against the core clock:
# a unit's neighbours inside elm_core take part of the cycle on each side, and this budget is the
# one the top level gives its own ports.

set core_period 2500
set ref_period  10000
set io_pct      0.2

create_clock -name clk_core -period $core_period [get_ports clk_i]
set has_ref [llength [get_ports -quiet clk_ref_i]]
if {$has_ref} {
  create_clock -name clk_ref -period $ref_period [get_ports clk_ref_i]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_core] -to [get_clocks clk_ref]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_ref] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_ref]
  set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_core]
}

set_input_delay  [expr {$core_period * $io_pct}] -clock clk_core [all_inputs -no_clocks]
set_output_delay [expr {$core_period * $io_pct}] -clock clk_core [all_outputs]
if {$has_ref && [llength [get_ports -quiet rst_ref_ni]]} {
  set_input_delay [expr {$ref_period * $io_pct}] -clock clk_ref [get_ports rst_ref_ni]
}
