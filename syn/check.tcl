source $::env(SCRIPTS_DIR)/load.tcl

# STAGE
# Resets are not buffered before placement, so after synthesis only the
# clock path groups count and recovery and removal wait for the layout.
set stage $::env(SBT_STAGE)
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set groups {clk_core clk_fabric}
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set groups {clk_core clk_fabric asynchronous}
}

set report [open $::env(SBT_REPORT) w]
set block [ord::get_db_block]
puts $report "$::env(DESIGN_NAME) after $stage, [llength [$block getInsts]] instances"
set failed 0

# SLACK
foreach group $groups {
  if {$group ne "asynchronous" && ![llength [get_clocks -quiet $group]]} {
    continue
  }
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
        -group_path_count 1]
      if {![llength $paths]} {
        puts $report [format "%-12s %-3s %-3s no constrained path" $group $corner $delay]
        if {$group ne "asynchronous"} {
          set failed 1
        }
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      puts $report [format "%-12s %-3s %-3s worst slack %8.1f ps" $group $corner $delay $slack]
      if {$slack < 0} {
        set failed 1
      }
    }
  }
}

# ROUTING
if {$stage ne "synth"} {
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_file]} {
    puts $report "no router DRC report"
    set failed 1
  } elseif {[file size $drc_file] > 0} {
    puts $report "router DRC violations, see $drc_file"
    set failed 1
  } else {
    puts $report "router DRC report empty"
  }
  if {![design_is_routed]} {
    puts $report "unrouted nets"
    set failed 1
  } else {
    puts $report "every net routed"
  }
}

report_checks -path_delay max -group_path_count 3 -corner WC > $::env(SBT_REPORT).paths
close $report
if {$failed} {
  puts "check failed, see $::env(SBT_REPORT)"
  exit 1
}
