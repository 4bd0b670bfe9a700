# worst slack per corner at one stage of a flow run
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(STAGE)] ? $::env(STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc

# parasitics from extraction, else from placement, else none
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
} elseif {![regexp {^[12]_} $stage]} {
  estimate_parasitics -placement
}

# Reset nets are buffered only during placement, so before it the recovery
# and removal checks are turned off and only data pins are timed.
if {[regexp {^[123]_} $stage]} {
  set ::sta_recovery_removal_checks_enabled 0
}

# clocks stay ideal until the clock tree is built
if {[regexp {^[456]_} $stage]} {
  set_propagated_clock [all_clocks]
}

set failed 0
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -$check -corner $corner]
    puts [format "slack %s %s %s %.1f" $stage $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

# worst endpoints and the worst path
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay max -corner WC -fields {fanout}

# router violations left in the layout
set drc $::env(REPORTS_DIR)/5_route_drc.rpt
if {[string match "6_*" $stage] && [file exists $drc] && [file size $drc] > 0} {
  puts "router violations in $drc"
  set failed 1
}
if {$failed} {
  exit 1
}
