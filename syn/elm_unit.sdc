# Timing constraints of one unit of elm_core for make pnr (units: ps, fF). The clocks and the
# clock crossing rule of syn/elm_core.sdc; a unit has clk_i and, for the safety unit only,
# clk_ref_i.
#
# Port budget: a path between two units starts at a register of the driving unit and ends at a
# register of the receiving unit, and each unit is laid out alone with this file. Each side gets
# half of its clock's period: an output's external delay is the receiving unit's half, an
# input's external delay the driving unit's half, so the two sides of one inter-unit path sum to
# the period. Both sides also carry the clock uncertainty below.
# Setup: the port delays count from the ideal edge of a virtual copy of the port's clock, so
# after clock tree synthesis an input path is credited with this unit's insertion delay and an
# output path charged with it; the neighbours' registers are taken to see the clock when this
# unit's do (the core's clock tree balances the units' sinks), so the two sides still sum to
# the period.
# A pass-through path (input to output with no register, e.g. a ready signal or the walker
# port's lookup and response muxes) lies between two neighbours that already have a half each:
# the split leaves it nothing. It is held to ft_budget of its own by a set_max_delay (in which
# OpenSTA counts both port delays); its three parts together are timed only by make sta on the
# whole core.
# Hold: a neighbour's output changes no earlier than min_delay after the clock edge at its
# registers; each unit assumes that of its inputs and guarantees it at its outputs. The minimum
# delays count from the clock at one of the unit's own registers (-reference_pin, a register
# clocked straight from the clock port), so after clock tree synthesis the neighbour's launch
# and this unit's capture see the same insertion delay at each corner.

set core_period 2500
set ref_period  10000
set io_share    0.5

# Pass-through budget: 10 % of the core period, a few gates and the port buffers.
set ft_budget   250
# Earliest change of a neighbour's output: below the fast-corner clock-to-output of the
# platform's smallest flop (DFFHQNx1, 29 ps unloaded), i.e. a flop that drives the port directly.
set min_delay   20
# Setup uncertainty: the unit's clock tree is built alone, so the skew between its tree and its
# neighbours' in the core and the clock source's jitter are not in the run: 2 % of the period.
set setup_unc   50
# Hold uncertainty: the same inter-unit skew; jitter does not act between a launch and a capture
# on one edge.
set hold_unc    20
# Output load: four x1 gate inputs of the receiving unit (about 0.6 fF each) and 45 um of
# wire between the units at the platform's signal-wire figure (0.173 fF/um, setRC.tcl).
set port_load   10
# Driving cell: the flow buffers every unit output with the platform's minimum buffer
# (MIN_BUF_CELL_AND_PORTS, BUFx2), so that cell drives each input.
set drive_cell  BUFx2_ASAP7_75t_R

create_clock -name clk_core -period $core_period [get_ports clk_i]
create_clock -name clk_core_io -period $core_period
set has_ref [llength [get_ports -quiet clk_ref_i]]
if {$has_ref} {
  create_clock -name clk_ref -period $ref_period [get_ports clk_ref_i]
  create_clock -name clk_ref_io -period $ref_period
  foreach core {clk_core clk_core_io} {
    foreach ref {clk_ref clk_ref_io} {
      foreach {a b} [list $core $ref $ref $core] {
        set_max_delay $core_period -ignore_clock_latency -from [get_clocks $a] -to [get_clocks $b]
        set_false_path -hold -from [get_clocks $a] -to [get_clocks $b]
      }
    }
  }
}
set_clock_uncertainty -setup $setup_unc [all_clocks]
set_clock_uncertainty -hold $hold_unc [all_clocks]

# A register clock pin on the clock port's own net (not one behind a clock gate).
proc elm_reference_pin {clock_port} {
  foreach pin [all_registers -clock_pins] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} { continue }
    if {[get_full_name $net] eq $clock_port} { return $pin }
  }
  error "elm_unit.sdc: no register clocked straight from $clock_port"
}
set core_ref [elm_reference_pin clk_i]

# rst_ref_ni comes from a reference-clock register in elm_core: the same rule on that clock.
set ref_in {}
if {$has_ref} { set ref_in [get_ports -quiet rst_ref_ni] }
set core_in {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ref_ni"} { lappend core_in $port }
}
set core_io [expr {$core_period * $io_share}]
set_input_delay -max $core_io -clock clk_core_io $core_in
set_input_delay -min $min_delay -clock clk_core -reference_pin $core_ref -add_delay $core_in
set_output_delay -max $core_io -clock clk_core_io [all_outputs]
set_output_delay -min [expr {-$min_delay}] -clock clk_core -reference_pin $core_ref -add_delay \
  [all_outputs]
if {[llength $ref_in]} {
  set ref_ref [elm_reference_pin clk_ref_i]
  set ref_io [expr {$ref_period * $io_share}]
  set_input_delay -max $ref_io -clock clk_ref_io $ref_in
  set_input_delay -min $min_delay -clock clk_ref -reference_pin $ref_ref -add_delay $ref_in
}
set_max_delay [expr {$core_period + $ft_budget}] -from [all_inputs -no_clocks] -to [all_outputs]

set_driving_cell -lib_cell $drive_cell -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]
