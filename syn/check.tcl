set check_start [clock seconds]
source $::env(SCRIPTS_DIR)/load.tcl

# STAGE
# Resets are not buffered before placement, so until then only the clock
# path groups count and recovery and removal wait for the layout. A stage
# before routing is timed with parasitics estimated from the placement, so
# that a stopped run still gets a report.
set stage $::env(SBT_STAGE)
set stems {synth 1_synth floorplan 2_floorplan place 3_place cts 4_cts grt 5_1_grt final 6_final}
if {![dict exists $stems $stage]} {
  puts "unknown stage $stage, expected one of [dict keys $stems]"
  exit 1
}
set stem [dict get $stems $stage]
set order [lsearch [dict keys $stems] $stage]
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  set sdc_file [lindex [find_sdc_file $stem.odb] 1]
  if {$sdc_file eq ""} {
    puts "no SDC file for $stem.odb"
    exit 1
  }
  load_design $stem.odb [file tail $sdc_file]
}
set parasitics "no parasitics"
if {$stage eq "final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics "extracted parasitics"
} elseif {$order >= 2} {
  estimate_parasitics -placement
  set parasitics "parasitics estimated from placement"
}
if {$order >= 3} {
  set_propagated_clock [all_clocks]
}
set groups {clk_core clk_fabric}
if {$order >= 2} {
  lappend groups asynchronous
}

set report [open $::env(SBT_REPORT) w]
set block [ord::get_db_block]
puts $report "$::env(DESIGN_NAME) after $stage, [llength [$block getInsts]] instances,\
  timed as one netlist with $parasitics"
set failed 0

# UNIT SIZES
# Instances are counted by the module that holds them in the synthesized
# hierarchy, with RAM macros apart. Budgets are in ASAP7 cells without
# macros, and the two queues share one budget.
proc group_digits {value} {
  set text [string reverse $value]
  regsub -all {(\d{3})(?=\d)} $text {\1,} text
  return [string reverse $text]
}

proc netlist_children {file} {
  set modules {}
  set cells {}
  set module ""
  set handle [open $file r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^module\s+\\?(\S+?)\s*\(} $line -> name]} {
      set module $name
      lappend modules $module
    } elseif {[regexp {^\s+\\?(\S+)\s+\\?(\S+)\s*\($} $line -> type instance]} {
      lappend cells $module $type $instance
    }
  }
  close $handle
  set children [dict create]
  foreach module $modules {
    dict set children $module {}
  }
  foreach {module type instance} $cells {
    if {[dict exists $children $type]} {
      dict lappend children $module $type $instance
    }
  }
  return $children
}

proc hierarchy_paths {children module path} {
  set paths [list $path $module]
  foreach {type instance} [dict get $children $module] {
    set child [expr {$path eq "" ? $instance : "$path/$instance"}]
    lappend paths {*}[hierarchy_paths $children $type $child]
  }
  return $paths
}

proc report_sizes {report block children module_of} {
  set budgets {sbt_ras 15000 sbt_former 25000}
  set shared_budget {sbt_evq sbt_bq}

  set own [dict create]
  dict for {path module} $module_of {
    dict set own $path {0 0}
  }
  foreach inst [$block getInsts] {
    set name [string map {\\ ""} [$inst getName]]
    set parent ""
    set cut [string last "/" $name]
    while {$cut >= 0} {
      set candidate [string range $name 0 [expr {$cut - 1}]]
      if {[dict exists $module_of $candidate]} {
        set parent $candidate
        break
      }
      set cut [string last "/" $candidate]
    }
    lassign [dict get $own $parent] cells macros
    if {[[$inst getMaster] isBlock]} {
      incr macros
    } else {
      incr cells
    }
    dict set own $parent [list $cells $macros]
  }

  # per module, own logic and whole subtree
  set rows [dict create]
  dict for {path module} $module_of {
    lassign [dict get $own $path] cells macros
    set all_cells 0
    set all_macros 0
    dict for {other counts} $own {
      if {$path eq "" || $other eq $path || [string first "$path/" $other] == 0} {
        incr all_cells [lindex $counts 0]
        incr all_macros [lindex $counts 1]
      }
    }
    if {![dict exists $rows $module]} {
      dict set rows $module [list 0 $cells $macros $all_cells $all_macros]
    }
    dict set rows $module [lreplace [dict get $rows $module] 0 0 \
      [expr {[lindex [dict get $rows $module] 0] + 1}]]
  }

  puts $report ""
  puts $report [format "%-26s %6s %9s %7s %9s  %s" unit copies cells macros budget result]
  set over 0
  set shared_cells 0
  set shared_macros 0
  dict for {module row} $rows {
    lassign $row copies cells macros all_cells all_macros
    set budget ""
    if {$module eq $::env(DESIGN_NAME)} {
      set label "$module own logic"
    } elseif {$module in $shared_budget} {
      set label $module
      incr shared_cells $cells
      incr shared_macros $macros
    } else {
      set label $module
      set budget 30000
      if {[dict exists $budgets $module]} {
        set budget [dict get $budgets $module]
      }
    }
    if {$module eq "sbt_encoder"} {
      set label "$module own logic"
      set budget [expr {[dict size [dict get $children $module]] ? 30000 : ""}]
    }
    set result "-"
    if {$budget ne ""} {
      set result [expr {$cells > $budget ? "over" : "pass"}]
      if {$cells > $budget} {
        set over 1
      }
    }
    puts $report [format "%-26s %6d %9s %7d %9s  %s" $label $copies [group_digits $cells] \
      $macros [group_digits $budget] $result]
    if {$module eq "sbt_encoder"} {
      set result [expr {$all_cells > 120000 ? "over" : "pass"}]
      if {$all_cells > 120000} {
        set over 1
      }
      puts $report [format "%-26s %6d %9s %7d %9s  %s" "sbt_encoder whole" $copies \
        [group_digits $all_cells] $all_macros [group_digits 120000] $result]
    }
  }
  if {$shared_cells || $shared_macros} {
    set result [expr {$shared_cells > 15000 ? "over" : "pass"}]
    if {$shared_cells > 15000} {
      set over 1
    }
    puts $report [format "%-26s %6s %9s %7d %9s  %s" "sbt_evq and sbt_bq" "" \
      [group_digits $shared_cells] $shared_macros [group_digits 15000] $result]
  }
  lassign [dict get $rows $::env(DESIGN_NAME)] copies cells macros all_cells all_macros
  puts $report [format "%-26s %6d %9s %7d" "whole design" 1 [group_digits $all_cells] $all_macros]
  if {$::env(DESIGN_NAME) ne "sbt_encoder" && [dict exists $rows sbt_encoder]} {
    set total [expr {$all_cells + $all_macros}]
    lassign [dict get $rows sbt_encoder] copies - - encoder_cells encoder_macros
    set encoder [expr {$encoder_cells + $encoder_macros}]
    set rest [expr {$total - $copies * $encoder}]
    puts $report ""
    puts $report "instances: [group_digits $total] in all, [group_digits $encoder] in each of\
      $copies encoders, [group_digits $rest] in the rest"
  }
  puts $report ""
  return $over
}

set encoder_paths {}
if {$stage eq "synth"} {
  set children [netlist_children $::env(RESULTS_DIR)/1_2_yosys.v]
  set module_of [hierarchy_paths $children $::env(DESIGN_NAME) ""]
  if {[report_sizes $report $block $children $module_of]} {
    set failed 1
  }
  dict for {path module} $module_of {
    if {$module eq "sbt_encoder" && $path ne ""} {
      lappend encoder_paths $path
    }
  }
}

# SLACK
# Worst slack per clock, corner and delay type, over every endpoint or
# over the endpoints given.
proc report_slack {report groups endpoints} {
  set failed 0
  set to {}
  if {[llength $endpoints]} {
    set to [list -to $endpoints]
  }
  foreach group $groups {
    if {$group ne "asynchronous" && ![llength [get_clocks -quiet $group]]} {
      continue
    }
    foreach corner $::env(CORNERS) {
      foreach delay {max min} {
        set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
          -group_path_count 1 {*}$to]
        if {![llength $paths]} {
          puts $report [format "%-12s %9s  %-3s %-3s no constrained path" $group "" $corner $delay]
          if {$group ne "asynchronous"} {
            set failed 1
          }
          continue
        }
        set slack [get_property [lindex $paths 0] slack]
        # Recovery and removal checks have no clock of their own.
        set period "-"
        if {$group ne "asynchronous"} {
          set period [format %.0f [get_property [get_clocks $group] period]]
        }
        puts $report [format "%-12s %6s ps  %-3s %-3s worst slack %8.1f ps" $group $period \
          $corner $delay $slack]
        if {$slack < 0} {
          set failed 1
        }
      }
    }
  }
  return $failed
}

# A synthesized netlist with kept units has paths that ABC could not
# optimize across, so its slacks are printed for reference only and the
# flattened netlist of the same unit is judged instead.
set kept [expr {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""}]
if {$stage eq "synth" && $kept} {
  puts $report "units kept as modules, slacks for reference only"
  report_slack $report $groups {}
} elseif {[report_slack $report $groups {}]} {
  set failed 1
}

# Total negative slack per corner over every path group. Before placement
# it would count the unbuffered reset paths, so it starts there.
if {$order >= 2} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      puts $report [format "total negative slack %-3s %-3s %10.1f ps" $corner $delay \
        [total_negative_slack -corner $corner -$delay]]
    }
  }
}

# OUTSIDE THE ENCODERS
# In the full-size design the encoders' own paths hide those of the rest of
# the block, so the slacks are given again for the endpoints outside them.
if {[llength $encoder_paths]} {
  set macro_pins [get_pins -of_objects [get_cells -filter "ref_name =~ fake*" *] \
    -filter "direction == input"]
  set endpoints {}
  foreach pin [concat [all_registers -edge_triggered -data_pins] $macro_pins [all_outputs]] {
    set name [get_full_name $pin]
    set inside 0
    foreach path $encoder_paths {
      if {[string first "$path/" $name] == 0} {
        set inside 1
        break
      }
    }
    if {!$inside} {
      lappend endpoints $pin
    }
  }
  puts $report ""
  puts $report "outside the [llength $encoder_paths] encoders, [llength $endpoints] endpoints"
  if {[report_slack $report $groups $endpoints]} {
    set failed 1
  }
}

# CROSSINGS
# Every gray-coded bus is held to a maximum delay between the clocks. Its
# check is listed by the first synchronizer stage that it reaches, or by
# the unit port it leaves or enters. A unit with clk_fabric must show the
# FIFO pointer, overflow count and trigger ring checks.
set crossings {
  "FIFO write pointer" {*u_wr_ptr_sync*sync_meta*} {} 1
  "FIFO read pointer" {*u_rd_ptr_sync*sync_meta*} {} 1
  "overflow count" {*u_ovf_sync*sync_meta*} {} 1
  "trigger rings" {*u_trigger_sync*u_sync*sync_meta*} {} 1
  "timestamp" {*u_gray_sync*sync_meta*} {time_gray*} 0
  "overflow count port" {} {ovf_count_gray*} 0
}
set has_fabric [llength [get_clocks -quiet clk_fabric]]
puts $report ""
puts $report "gray bus maximum delays"
foreach {label cell_pattern port_pattern required} $crossings {
  set targets {}
  if {$cell_pattern ne ""} {
    # Data pins only, because the reset pins of the same flops carry
    # recovery checks, which are not crossings.
    set pins {}
    foreach cell [get_cells -hierarchical -quiet $cell_pattern] {
      foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
        if {[get_property $pin name] eq "D"} {
          lappend pins $pin
        }
      }
    }
    if {[llength $pins]} {
      set targets [list -to $pins]
    }
  }
  if {![llength $targets] && $port_pattern ne ""} {
    set ports [get_ports -quiet $port_pattern]
    if {[llength $ports]} {
      set direction [get_property [lindex $ports 0] direction]
      set targets [list [expr {$direction eq "output" ? "-to" : "-from"}] $ports]
    }
  }
  if {![llength $targets]} {
    if {$required && $has_fabric} {
      puts $report [format "  %-22s missing" $label]
      set failed 1
    }
    continue
  }
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 {*}$targets]
    if {![llength $paths]} {
      puts $report [format "  %-22s %-3s no constrained path" $label $corner]
      set failed 1
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $report [format "  %-22s %-3s worst slack %8.1f ps" $label $corner $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

# ROUTING
if {$stage ne "final"} {
  puts $report "not routed at this stage, so no router DRC or routing check"
} else {
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_file]} {
    puts $report "no router DRC report"
    set failed 1
  } elseif {[file size $drc_file] > 0} {
    puts $report "router DRC violations, see [file tail $drc_file]"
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
report_checks -path_delay min -group_path_count 3 -corner BC >> $::env(SBT_REPORT).paths

# RUN TIME
set peak 0
set status [open /proc/self/status r]
regexp {VmHWM:\s+(\d+)} [read $status] -> peak
close $status
puts $report ""
puts $report "check took [expr {[clock seconds] - $check_start}] s, peak memory [expr {$peak / 1024}] MB"
close $report
if {$failed} {
  puts "check failed, see $::env(SBT_REPORT)"
  exit 1
}
