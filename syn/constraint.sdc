# CLOCKS
# ASAP7 libraries use picoseconds. 600 MHz core and 400 MHz fabric.
set core_period 1667
set fabric_period 2500

if {![llength [get_ports -quiet clk_core]]} {
  error "the design has no clk_core port"
}
create_clock -name clk_core -period $core_period [get_ports clk_core]

set has_fabric [llength [get_ports -quiet clk_fabric]]
if {$has_fabric} {
  create_clock -name clk_fabric -period $fabric_period [get_ports clk_fabric]
  set_clock_groups -asynchronous -group {clk_core} -group {clk_fabric}
}

# PORT DOMAINS
# Retire, stall, trigger and timebase ports and the encoder side of each
# FIFO belong to clk_core. Every other port belongs to clk_fabric when the
# unit has that clock.
set core_patterns {rst_core_n rt_* stall* trigger* time_* fifo_wr_* fifo_free* enc_* ovf_count_gray* hart_enable* fabric_reset*}

set core_inputs {}
set core_outputs {}
set fabric_inputs {}
set fabric_outputs {}

foreach port [get_ports *] {
  set name [get_name $port]
  if {$name eq "clk_core" || $name eq "clk_fabric"} {
    continue
  }
  set core 1
  if {$has_fabric} {
    set core 0
    foreach pattern $core_patterns {
      if {[string match $pattern $name]} {
        set core 1
        break
      }
    }
  }
  set out [expr {[get_property $port direction] eq "output"}]
  if {$core && $out} {
    lappend core_outputs $port
  } elseif {$core} {
    lappend core_inputs $port
  } elseif {$out} {
    lappend fabric_outputs $port
  } else {
    lappend fabric_inputs $port
  }
}

# PORT DELAYS
proc constrain_ports {clock period inputs outputs} {
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max [expr {0.30 * $period}] $inputs
    set_input_delay -clock $clock -min [expr {0.05 * $period}] $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max [expr {0.30 * $period}] $outputs
    set_output_delay -clock $clock -min 0 $outputs
  }
}

constrain_ports clk_core $core_period $core_inputs $core_outputs
if {$has_fabric} {
  constrain_ports clk_fabric $fabric_period $fabric_inputs $fabric_outputs
}

# RESETS
# At the top level both resets are asserted asynchronously and released
# through reset synchronizers, so their port paths are not timed. The
# encoder unit takes its reset from such a synchronizer, so there it stays
# timed like any other input, flattened or not.
set reset_ports [get_ports -quiet {rst_core_n rst_fabric_n}]
set unit_name ""
if {[info exists ::env(SBT_UNIT)]} {
  set unit_name $::env(SBT_UNIT)
}
if {[llength $reset_ports] && ![string match "encoder*" $unit_name]} {
  set_false_path -from $reset_ports
}
