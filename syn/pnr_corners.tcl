# Worst setup and hold slack of one unit's routed layout at each corner of the flow (make pnr).
# Run by the flow's "run" target (RUN_SCRIPT), so the flow's corners, Liberty files and results
# folder are those of the layout. Reads the final database and constraints with the extracted
# parasitics (the global-routing estimate where the platform has no extraction rules), with
# propagated clocks as the flow's final report has them, and prints one line per corner
# ("pnr-corner: <corner> setup <ps> hold <ps>") and that corner's worst setup and hold path.
# syn/pnr_check.py reads those lines.

source $::env(SCRIPTS_DIR)/load.tcl
set sdc 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} { set sdc 6_1_fill.sdc }
load_design 6_final.odb $sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "pnr-corner: %s setup %.1f hold %.1f" $corner $setup $hold]
  report_checks -path_delay max -corner $corner -format full -digits 1
  report_checks -path_delay min -corner $corner -format full -digits 1
}
