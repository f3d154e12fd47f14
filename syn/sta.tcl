# Static timing of the synthesized netlist of elm_core_top (make sta), ASAP7 slow corner.
# Reads the netlist database that make synth left in the flow's results folder, the slow-corner RVT
# standard-cell and macro Liberty files and the project's SDC, then judges, per unit, the worst
# setup path into that unit's register and macro data pins over every path group (core clock,
# reference clock, the clock-crossing bound), and the worst path to the output ports, and prints
# each with its slack, start point, end point and full path. What this excludes, printed at the
# top of the report: the reset ports (resets are unbuffered before placement), clock latency and
# skew (ideal clocks) and wires (no placement, no parasitics); hold is not checked. A unit without
# endpoints, a missing file, an unconstrained endpoint set or a slack that is not a number stops
# the script with status 1; negative slack in a unit or at the outputs gives status 2. The last
# line is "sta: PASS" only when every unit and the outputs were timed and none is negative.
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
# The worst path of an endpoint set: one path per path group (core clock, reference clock, the
# clock-crossing bound), and of those the one with the smallest slack. Fails unless every slack
# is a number.
proc worst_path {what eps} {
  set paths [find_timing_paths -path_delay max -to $eps -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} { fail "$what: no constrained path" }
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if {![string is double -strict $slack] || $slack eq "INF" || abs($slack) > 1e20} {
      fail "$what: slack '$slack' is not a number (unconstrained)"
    }
    if {$worst eq "" || $slack < [get_property $worst slack]} { set worst $path }
  }
  return [list $worst [llength $paths]]
}

proc judge {what eps} {
  lassign [worst_path $what $eps] path groups
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "sta: %-17s endpoints %6d  groups %d  worst slack %8.1f ps  from %s  to %s" \
    $what [llength $eps] $groups $slack $start $end]
  return $slack
}

set total 0
set failing {}
foreach unit $units {
  set eps $unit_eps($unit)
  if {[llength $eps] == 0} { fail "unit $unit: no register endpoints found" }
  set slack [judge "unit $unit" $eps]
  incr total
  if {$slack < 0} { lappend failing $unit }
}
set outs [all_outputs]
if {[llength $outs] == 0} { fail "no output ports" }
set out_slack [judge "outputs" $outs]
if {$out_slack < 0} { lappend failing outputs }
foreach unit $units {
  puts "sta: worst path of unit $unit, per path group"
  report_checks -path_delay max -to $unit_eps($unit) -format full -digits 1 -group_path_count 1 \
    -sort_by_slack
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
puts "sta: worst path to the outputs, per path group"
report_checks -path_delay max -to $outs -format full -digits 1 -group_path_count 1 -sort_by_slack
puts "sta: $total units and the outputs timed, [llength $failing] with negative slack"
if {[llength $failing] > 0} {
  puts "sta: FAIL: the 2500 ps core-clock target is missed in: [join $failing {, }]"
  exit 2
}
puts "sta: PASS"
exit 0
