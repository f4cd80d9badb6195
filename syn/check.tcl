set check_start [clock seconds]
source $::env(SCRIPTS_DIR)/load.tcl

# LOAD
# Resets are not buffered before placement, so until then only the clock
# path groups count and recovery and removal are printed unjudged. A stage
# before routing is timed with parasitics estimated from the placement, so
# that a stopped run still gets a report.
set stage $::env(SBT_STAGE)
set stages {synth floorplan place cts grt final}
set order [lsearch -exact $stages $stage]
if {$order < 0} {
  puts "unknown stage $stage, expected one of $stages"
  exit 1
}
set odb [lindex {1_synth 2_floorplan 3_place 4_cts 5_1_grt 6_final} $order].odb
set sdc_file [lindex [find_sdc_file $odb] 1]
if {$sdc_file eq ""} {
  puts "no SDC file for $odb"
  exit 1
}
load_design $odb [file tail $sdc_file]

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
set clocks [lmap clock {clk_core clk_fabric} {
  if {![llength [get_clocks -quiet $clock]]} continue
  set clock
}]
set groups [concat $clocks [expr {$order >= 2 ? "asynchronous" : ""}]]

set report [open $::env(SBT_REPORT) w]
set failed 0
puts $report "$::env(DESIGN_NAME) after $stage, [llength [[ord::get_db_block] getInsts]] instances,\
  timed as one netlist with $parasitics"

proc fail {text} {
  puts $::report $text
  set ::failed 1
}

# UNIT SIZES
# Cells are counted by the module that holds them in the synthesized
# netlist, with macros and blackboxed blocks apart. Budgets are in ASAP7
# cells without macros. The two queues share one budget, and the data unit
# has one for its data queue and compressor together.
proc visit {module path} {
  global size_own size_children size_copies size_whole encoder_paths
  dict incr size_copies $module
  if {$module eq "sbt_encoder" && $path ne ""} {
    lappend encoder_paths $path
  }
  set whole [dict get $size_own $module]
  foreach {type instance} [dict get $size_children $module] {
    set whole [lmap total $whole part [visit $type [string trimleft $path/$instance /]] {expr {$total + $part}}]
  }
  dict set size_whole $module $whole
  return $whole
}

proc size_row {label copies cells macros budget} {
  set result [expr {$budget eq "" ? "-" : $cells > $budget ? "over" : "pass"}]
  puts $::report [format "%-26s %6s %9s %7d %9s  %s" $label $copies $cells $macros $budget $result]
  if {$result eq "over"} {
    set ::failed 1
  }
}

proc report_sizes {top netlist} {
  global report size_own size_children size_copies size_whole
  set blackboxes [expr {[info exists ::env(SYNTH_BLACKBOXES)] ? $::env(SYNTH_BLACKBOXES) : {}}]
  set handle [open $netlist]
  while {[gets $handle line] >= 0} {
    if {[regexp {^module\s+\\?(\S+?)\s*\(} $line -> module]} {
      dict set instances $module {}
    } elseif {[regexp {^\s+\\?(\S+)\s+\\?(\S+)\s*(?:/\*.*\*/\s*)?\($} $line -> type instance]} {
      dict lappend instances $module $type $instance
    }
  }
  close $handle
  lassign {} size_own size_children size_copies size_whole
  dict for {module list} $instances {
    set counts {0 0}
    dict set size_children $module {}
    foreach {type instance} $list {
      if {[dict exists $instances $type]} {
        dict lappend size_children $module $type $instance
      } else {
        set kind [expr {[string match fake* $type] || $type in $blackboxes}]
        lset counts $kind [expr {[lindex $counts $kind] + 1}]
      }
    }
    dict set size_own $module $counts
  }
  visit $top ""

  puts $report ""
  puts $report [format "%-26s %6s %9s %7s %9s  %s" unit copies cells macros budget result]
  set budgets [dict create sbt_ras 15000 sbt_former 25000 sbt_evq "" sbt_bq "" $top "" \
    sbt_encoder [expr {[dict exists $size_children sbt_encoder] \
    && [llength [dict get $size_children sbt_encoder]] ? 30000 : ""}]]
  set queue_cells 0
  set queue_macros 0
  dict for {module copies} $size_copies {
    lassign [dict get $size_own $module] cells macros
    if {$module in {sbt_evq sbt_bq}} {
      incr queue_cells $cells
      incr queue_macros $macros
    }
    set label [expr {$module in [list $top sbt_encoder sbt_enc_data] ? "$module own logic" : $module}]
    set budget [expr {[dict exists $budgets $module] ? [dict get $budgets $module] : 30000}]
    size_row $label $copies $cells $macros $budget
    if {$module eq "sbt_encoder"} {
      size_row "sbt_encoder whole" $copies {*}[dict get $size_whole $module] 120000
    }
    if {$module eq "sbt_enc_data"} {
      size_row "sbt_enc_data whole" $copies {*}[dict get $size_whole $module] 30000
    }
  }
  if {$queue_cells || $queue_macros} {
    size_row "sbt_evq and sbt_bq" "" $queue_cells $queue_macros 15000
  }
  lassign [dict get $size_whole $top] cells macros
  puts $report [format "%-26s %6d %9d %7d" "whole design" 1 $cells $macros]
  if {$top ne "sbt_encoder" && [dict exists $size_whole sbt_encoder]} {
    set total [expr {$cells + $macros}]
    set encoder [tcl::mathop::+ {*}[dict get $size_whole sbt_encoder]]
    set count [dict get $size_copies sbt_encoder]
    puts $report ""
    puts $report "instances: $total in all, $encoder in each of $count encoders,\
      [expr {$total - $count * $encoder}] in the rest"
  }
  puts $report ""
}

# CLOCKS AND PORT DELAYS
# Each clock must have its specified period, and every port but the
# clocks and the supplies must carry both a minimum and a maximum delay
# in the SDC that the flow wrote for this stage. A delay given without
# -min or -max counts as both.
set periods [dict create clk_core 1667 clk_fabric 2500]
foreach clock $clocks {
  set period [get_property [get_clocks $clock] period]
  if {abs($period - [dict get $periods $clock]) > 0.01} {
    fail [format "%s period %.1f ps, not the specified %d ps" $clock $period [dict get $periods $clock]]
  }
}
set delays [dict create]
set handle [open $sdc_file]
while {[gets $handle line] >= 0} {
  if {[regexp {^set_(?:input|output)_delay\s} $line] \
      && ([regexp {\[get_ports \{(.+)\}\]\s*$} $line -> names]
        || [regexp {\[get_ports (\S+)\]\s*$} $line -> names])} {
    set kinds [lmap kind {min max} {
      if {[string first "-$kind " $line] < 0 && ([string first "-min " $line] >= 0 \
        || [string first "-max " $line] >= 0)} continue
      set kind
    }]
    foreach name $names {
      foreach kind $kinds {
        dict set delays $name $kind 1
      }
    }
  }
}
close $handle
# The supply ports that the power grid adds carry no signal to time.
set undelayed {}
set block [ord::get_db_block]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk_core clk_fabric}} continue
  set bterm [$block findBTerm $name]
  if {$bterm ne "NULL" && [$bterm getSigType] in {POWER GROUND}} continue
  if {![dict exists $delays $name min] || ![dict exists $delays $name max]} {
    lappend undelayed $name
  }
}
if {[llength $undelayed]} {
  fail "[llength $undelayed] ports without both a minimum and a maximum delay, first\
    [lrange [lsort -dictionary $undelayed] 0 4]"
} else {
  puts $report "clock periods as specified, and every port has a minimum and a maximum delay"
}
puts $report ""

set encoder_paths {}
if {$stage eq "synth"} {
  report_sizes $::env(DESIGN_NAME) $::env(RESULTS_DIR)/1_2_yosys.v
}

# SLACK
# Worst slack per clock, corner and delay type, over every endpoint or
# over the endpoints given. Recovery and removal checks have no clock of
# their own.
proc worst_slack {args} {
  set paths [find_timing_paths -sort_by_slack -group_path_count 1 {*}$args]
  return [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : ""}]
}

proc report_slack {groups endpoints judged} {
  global report failed
  set to [expr {[llength $endpoints] ? [list -to $endpoints] : {}}]
  foreach group $groups {
    set period [expr {$group eq "asynchronous" ? "-" \
      : [format %.0f [get_property [get_clocks $group] period]]}]
    foreach corner $::env(CORNERS) {
      foreach delay {max min} {
        set slack [worst_slack -path_group $group -path_delay $delay -corner $corner {*}$to]
        if {$slack eq ""} {
          puts $report [format "%-12s %9s  %-3s %-3s no constrained path" $group "" $corner $delay]
        } else {
          puts $report [format "%-12s %6s ps  %-3s %-3s worst slack %8.1f ps" $group $period \
            $corner $delay $slack]
        }
        if {$judged && ($slack eq "" ? $group ne "asynchronous" : $slack < 0)} {
          set failed 1
        }
      }
    }
  }
}

# HOLD AT THE INPUTS
# A boundary input may change at the clock edge, so its hold is met only
# once the flow has inserted hold buffers, which it does in the clock tree
# step. Before that step the worst hold with the inputs is printed for
# reference, and the hold checks from the input ports to the flops' and
# macros' data pins are then cut for the rest of the check. Reset pins
# keep their removal checks.
if {$order < 3} {
  puts $report "hold before repair, inputs included, for reference only"
  foreach clock $clocks {
    foreach corner $::env(CORNERS) {
      set slack [worst_slack -path_group $clock -path_delay min -corner $corner]
      puts $report [format "  %-12s %-3s %s" $clock $corner \
        [expr {$slack eq "" ? "no constrained path" : [format "worst slack %8.1f ps" $slack]}]]
    }
  }
  set async_pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set data_pins [lmap pin [all_registers -data_pins] {
    if {[dict exists $async_pins [get_full_name $pin]]} continue
    set pin
  }]
  set_false_path -hold -from [all_inputs] -to $data_pins
  puts $report ""
}

# RESET NETS
# Before placement each reset synchronizer drives its whole domain without
# buffers, so a data path that leaves its output flop (the fabric's core
# reset output to the encoders) is printed for reference and judged from
# placement on.
set reset_syncs [get_cells -hierarchical -quiet *reset_stages*]
if {$order < 2 && [llength $reset_syncs]} {
  puts $report "setup from the reset synchronizers before buffering, for reference only"
  foreach clock $clocks {
    foreach corner $::env(CORNERS) {
      set slack [worst_slack -path_group $clock -path_delay max -corner $corner -from $reset_syncs]
      puts $report [format "  %-12s %-3s %s" $clock $corner \
        [expr {$slack eq "" ? "no constrained path" : [format "worst slack %8.1f ps" $slack]}]]
    }
  }
  set_false_path -setup -from $reset_syncs -to [concat $data_pins [all_outputs]]
  puts $report ""
}
if {$order < 3} {
  puts $report "hold judged without the input ports, not yet repaired"
}

# A synthesized netlist with kept units has paths that ABC could not
# optimize across, so its slacks are printed for reference only and the
# flattened netlist of the same unit is judged instead.
set kept [expr {$stage eq "synth" && [info exists ::env(SYNTH_KEEP_MODULES)] \
  && $::env(SYNTH_KEEP_MODULES) ne ""}]
if {$kept} {
  puts $report "units kept as modules, slacks for reference only"
}
report_slack $groups {} [expr {!$kept}]

# PATHS UNDER A MAXIMUM DELAY
# A path held by the crossing bound of the SDC leaves its clock's group
# for OpenSTA's path delay group, so that group is judged as well. Before
# placement its recovery paths carry unbuffered resets, so only its data
# pins and outputs are judged until then.
puts $report ""
set bounded [expr {$order >= 2 ? {} : [list -to [concat $data_pins [all_outputs]]]}]
puts $report [expr {$order >= 2 ? "paths under a maximum delay" \
  : "paths under a maximum delay, to data pins and outputs before placement"}]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set slack [worst_slack -path_group [list "path delay"] -path_delay $delay -corner $corner {*}$bounded]
    puts $report [format "  %-3s %-3s %s" $corner $delay \
      [expr {$slack eq "" ? "no constrained path" : [format "worst slack %8.1f ps" $slack]}]]
    if {!$kept && $slack ne "" && $slack < 0} {
      set failed 1
    }
  }
}
puts $report ""

# Before placement the total would count the unbuffered reset paths.
if {$order >= 2} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      puts $report [format "total negative slack %-3s %-3s %10.1f ps" $corner $delay \
        [total_negative_slack -corner $corner -$delay]]
    }
  }
}

# RECOVERY AND REMOVAL
# Worst recovery and removal check into the flops of each clock. A clock
# without both has untimed resets, which fails at every stage. Before
# placement the resets are not buffered, so the slacks are not judged.
puts $report ""
puts $report [expr {$order >= 2 ? "recovery and removal" \
  : "recovery and removal, for reference only before placement"}]
foreach clock $clocks {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set slack [worst_slack -path_group asynchronous -path_delay $delay -corner $corner \
        -to [get_clocks $clock]]
      if {$slack eq ""} {
        fail [format "  %-12s %-3s %-8s no constrained path" $clock $corner $check]
        continue
      }
      puts $report [format "  %-12s %-3s %-8s worst slack %8.1f ps" $clock $corner $check $slack]
      if {$order >= 2 && $slack < 0} {
        set failed 1
      }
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
      if {[string first $path/ $name] == 0} {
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
  report_slack $groups $endpoints 1
}

# CLOCK INSERTION
# Arrival of each clock at the flops' clock pins and at the reference pin
# of the port delays, per corner. Macros and hardened blocks are left out,
# because their clock pins end a tree of their own. The rising edge reaches
# a pin behind an odd number of clock inverters as a fall.
proc clock_arrival {clock corner pin} {
  sta::redirect_string_begin
  report_arrival -scene $corner $pin
  set text [sta::redirect_string_end]
  set edge [string map {( \\( ) \\) ^ \\^} "($clock ^)"]
  if {![regexp "$edge r (\\S+):(\\S+) f (\\S+):(\\S+)" $text -> rise_min rise_max fall_min fall_max]} {
    error "no arrival of $clock at [get_full_name $pin]: $text"
  }
  return [expr {$rise_min ne "---" ? [list $rise_min $rise_max] : [list $fall_min $fall_max]}]
}

puts $report ""
if {$order < 3} {
  puts $report "clock insertion not known before the clock tree, clocks ideal"
} else {
  set handle [open $sdc_file]
  set pattern {get_clocks \{([^\}]+)\}\][^\n]* -reference_pin \[get_pins \{([^\}]+)\}\]}
  set references {}
  foreach {- clock pin} [regexp -all -inline $pattern [read $handle]] {
    dict set references $clock $pin
  }
  close $handle
  puts $report "clock insertion at the flops and at the port delay reference pin"
  foreach clock $clocks {
    set flops [lmap pin [all_registers -clock [get_clocks $clock] -clock_pins -edge_triggered] {
      set library [get_name [get_property [get_property [get_cells -of_objects $pin] liberty_cell] library]]
      if {![string match asap7sc7p5t* $library]} continue
      set pin
    }]
    set reference [expr {[dict exists $references $clock] \
      ? [get_pins -quiet [dict get $references $clock]] : ""}]
    if {![llength $flops] || ![llength $reference]} {
      fail [format "  %-12s no flop or no reference pin" $clock]
      continue
    }
    foreach corner $::env(CORNERS) {
      set low 1e30
      set high -1e30
      foreach pin $flops {
        lassign [clock_arrival $clock $corner $pin] early late
        set low [expr {min($low, $early)}]
        set high [expr {max($high, $late)}]
      }
      lassign [clock_arrival $clock $corner $reference] early late
      puts $report [format "  %-12s %-3s min %7.1f ps  max %7.1f ps  reference %7.1f to %7.1f ps" \
        $clock $corner $low $high $early $late]
    }
    puts $report "  $clock reference pin [get_full_name $reference], [llength $flops] flops"
  }
}

# HOLD BUFFERS
# The resizer names each hold buffer it inserts hold and a number.
set names [lmap cell [get_cells -quiet hold*] {get_name $cell}]
puts $report "hold buffers [llength [lsearch -all -regexp $names {^hold\d+$}]]"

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
puts $report ""
puts $report "gray bus maximum delays"
foreach {label cell_pattern port_pattern required} $crossings {
  # Data pins only, because the reset pins of the same flops carry
  # recovery checks, which are not crossings.
  set pins {}
  foreach cell [expr {$cell_pattern eq "" ? {} : [get_cells -hierarchical -quiet $cell_pattern]}] {
    lappend pins {*}[get_pins -quiet -of_objects $cell -filter "name == D"]
  }
  set ports [expr {$port_pattern eq "" ? {} : [get_ports -quiet $port_pattern]}]
  if {[llength $pins]} {
    set targets [list -to $pins]
  } elseif {[llength $ports]} {
    set targets [list [expr {[get_property [lindex $ports 0] direction] eq "output" ? "-to" : "-from"}] $ports]
  } else {
    if {$required && "clk_fabric" in $clocks} {
      fail [format "  %-22s missing" $label]
    }
    continue
  }
  foreach corner $::env(CORNERS) {
    set slack [worst_slack -path_delay max -corner $corner {*}$targets]
    puts $report [format "  %-22s %-3s %s" $label $corner \
      [expr {$slack eq "" ? "no constrained path" : [format "worst slack %8.1f ps" $slack]}]]
    if {$slack eq "" || $slack < 0} {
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
    fail "no router DRC report"
  } elseif {[file size $drc_file] > 0} {
    fail "router DRC violations, see [file tail $drc_file]"
  } else {
    puts $report "router DRC report empty"
  }
  if {[design_is_routed]} {
    puts $report "every net routed"
  } else {
    fail "unrouted nets"
  }
}

report_checks -path_delay max -group_path_count 3 -corner WC > $::env(SBT_REPORT).paths
report_checks -path_delay min -group_path_count 3 -corner BC >> $::env(SBT_REPORT).paths

# RESULT
set status [open /proc/self/status]
regexp {VmHWM:\s+(\d+)} [read $status] -> peak
close $status
puts $report ""
puts $report "sign-off checks [expr {$failed ? "failed" : "passed"}] at $stage"
puts $report "check took [expr {[clock seconds] - $check_start}] s, peak memory [expr {$peak / 1024}] MB"
close $report
if {$failed} {
  puts "check failed, see $::env(SBT_REPORT)"
  exit 1
}
