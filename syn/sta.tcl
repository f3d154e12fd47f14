# Static timing of the synthesized netlist of elm_core_top (make sta), ASAP7 slow corner.
# Reads the netlist database that make synth left in the flow's results folder, the slow-corner RVT
# standard-cell and macro Liberty files and the project's SDC, then prints, per unit, the worst
# setup path into that unit's register and macro data pins: slack, start point, end point, and
# the full path. What this excludes, printed at the top of the report: the reset ports (resets
# are unbuffered before placement), clock latency and skew (ideal clocks) and wires (no
# placement, no parasitics); hold is not checked. A unit without endpoints, a missing file or
# an unconstrained endpoint set stops the script with status 1; negative slack gives status 2.
# Environment: ELM_NETLIST (the flow's 1_synth.odb), ELM_SDC, ELM_UNITS (instance names under
# u_core).

set platform $::env(FLOW_HOME)/platforms/asap7
set netlist $::env(ELM_NETLIST)
set sdc $::env(ELM_SDC)
set units $::env(ELM_UNITS)

proc fail {msg} {
  puts "sta: FAIL: $msg"
  exit 1
}

foreach f [list $netlist $sdc] {
  if {![file exists $f]} { fail "missing file $f" }
}

foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {[string match "*DFFHQN*" $lib]} { continue }
  read_liberty $lib
}
foreach lib [glob $platform/lib/NLDM/fakeram*.lib $platform/lib/NLDM/fakeregfile*.lib] {
  read_liberty $lib
}
# The flow's database of the synthesized netlist (technology, macros and netlist in one file).
read_db $netlist
read_sdc $sdc
set_false_path -from [get_ports {rst_ni rst_ref_ni}]

puts "sta: corner slow (SS RVT), ideal clocks, no wires, reset ports excluded, setup only"
puts "sta: netlist $netlist"

# Data pins only: the asynchronous set and reset pins of the flops are left out with the reset
# ports, since the reset tree is not buffered before placement. Each endpoint belongs to the
# unit instance u_core/u_<unit> above it (a flattened submodule keeps it in its name).
array set unit_eps {}
foreach unit $units { set unit_eps($unit) {} }
foreach pin [all_registers -data_pins] {
  set pname [get_property $pin lib_pin_name]
  if {$pname eq "SETN" || $pname eq "RESETN"} { continue }
  if {[regexp {^u_core[/.]u_([a-z0-9_]+)[/.]} [get_full_name $pin] -> unit]} {
    if {[info exists unit_eps($unit)]} { lappend unit_eps($unit) $pin }
  }
}
set total 0
set failing 0
foreach unit $units {
  set eps $unit_eps($unit)
  if {[llength $eps] == 0} { fail "unit $unit: no register endpoints found" }
  set paths [find_timing_paths -path_delay max -to $eps -group_path_count 1]
  if {[llength $paths] == 0} { fail "unit $unit: no constrained path" }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  if {$slack eq "" || $slack eq "INF"} { fail "unit $unit: unconstrained" }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "sta: unit %-12s endpoints %6d  worst slack %8.1f ps  from %s  to %s" \
    $unit [llength $eps] $slack $start $end]
  incr total
  if {$slack < 0} { incr failing }
}
foreach unit $units {
  puts "sta: worst path of unit $unit"
  report_checks -path_delay max -to $unit_eps($unit) -format full -digits 1 -group_path_count 1
}
# Area per unit: cells, flops and cell area (square micrometres) of every instance under
# u_core/u_<unit>; instances of no unit (glue flattened into elm_core) are counted as "other".
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set area {}
array set cells {}
array set flops {}
foreach unit [concat $units other] {
  set area($unit) 0.0
  set cells($unit) 0
  set flops($unit) 0
}
foreach inst [$block getInsts] {
  if {![regexp {^u_core[/.]u_([a-z0-9_]+)[/.]} [$inst getName] -> unit] ||
      ![info exists area($unit)]} {
    set unit other
  }
  set master [$inst getMaster]
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set area($unit) [expr {$area($unit) + $cell_area}]
  incr cells($unit)
  if {[string match "DFF*" [$master getName]] || [string match "ASYNC_DFF*" [$master getName]]} {
    incr flops($unit)
  }
}
foreach unit [concat $units other] {
  puts [format "sta: area %-12s cells %8d  flops %7d  area %10.1f um2" \
    $unit $cells($unit) $flops($unit) $area($unit)]
}
puts "sta: outputs"
report_checks -path_delay max -to [all_outputs] -format full -digits 1 -group_path_count 1
puts "sta: $total units timed, $failing with negative slack"
if {$failing > 0} {
  puts "sta: FAIL: the 2500 ps core-clock target is missed in $failing units"
  exit 2
}
exit 0
