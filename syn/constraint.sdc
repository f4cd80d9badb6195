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
}

set design_name [current_design]

# PORT CLASSES
# Retire, memory record, stall, trigger and timebase ports and the encoder
# side of each FIFO belong to clk_core. Every other port belongs to
# clk_fabric when the unit has that clock. Boundary ports join two layout
# units. Gray ports carry a gray-coded count across the clocks.
# Configuration ports are quasi-static.
set core_patterns {rst_core_n rt_* mr_* stall* trigger* time_* fifo_wr_* fifo_free* enc_*
  ovf_count_gray* hart_enable* fabric_reset* me_* bp_* dq_* dp_* data_idle* evq_take* bq_take*
  back_idle* fe_idle* cfg_*}
set boundary_patterns {rst_core_n time_count* enc_reset_n fifo_wr_* fifo_free* enc_idle* hart_enable*
  fabric_reset* me_* bp_* dq_* dp_* data_idle* evq_take* bq_take* back_idle* fe_idle* trigger*}
set gray_patterns {ovf_count_gray* time_gray*}
set config_patterns {cfg_*}

# A unit with both clocks takes both resets raw from the SoC. An encoder
# unit takes its core reset from a flop of the fabric unit.
set raw_resets [expr {$has_fabric ? {rst_core_n rst_fabric_n} : {}}]

proc port_matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set classes {core_in core_out fabric_in fabric_out boundary_in boundary_out gray_in gray_out
  config_in config_out}
foreach class $classes {
  set ports($class) {}
}

foreach port [get_ports *] {
  set name [get_name $port]
  if {$name eq "clk_core" || $name eq "clk_fabric"} {
    continue
  }
  set direction [expr {[get_property $port direction] eq "output" ? "out" : "in"}]
  if {[port_matches $name $config_patterns]} {
    set class config
  } elseif {[port_matches $name $gray_patterns]} {
    set class gray
  } elseif {$design_name ne "sbt_top" && $name ni $raw_resets
            && [port_matches $name $boundary_patterns]} {
    set class boundary
  } elseif {!$has_fabric || [port_matches $name $core_patterns]} {
    set class core
  } else {
    set class fabric
  }
  lappend ports(${class}_$direction) $port
}

# CLOCK REFERENCE
# Every port delay is taken from the clock as it reaches this design's
# flops, not from the ideal edge at the port, because the flops on the far
# side of a port see a clock tree of matching depth. The reference is one
# flop's clock pin. Before the clock tree is built its arrival is the ideal
# edge, and once the clock is propagated it is that leaf's own insertion at
# each corner, early for hold and late for setup. The first flop by name is
# taken, so the choice is the same in every step, and the macros are left
# out because their clock pins sit at the end of a tree of their own.
proc clock_leaf {clock} {
  set names {}
  foreach pin [all_registers -clock [get_clocks $clock] -clock_pins -edge_triggered] {
    set cell [get_cells -of_objects $pin]
    if {[string match fake* [get_property $cell ref_name]]} {
      continue
    }
    lappend names [get_full_name $pin]
  }
  if {![llength $names]} {
    error "no flop of $clock to take the port delays from"
  }
  return [get_pins [lindex [lsort -dictionary $names] 0]]
}

set leaf(clk_core) [clock_leaf clk_core]
if {$has_fabric} {
  set leaf(clk_fabric) [clock_leaf clk_fabric]
}

proc port_delay {kind clock args} {
  global leaf
  set_${kind}_delay -clock $clock -reference_pin $leaf($clock) {*}$args
}

# PORT DELAYS
# Ports to the SoC get 30% of their clock's period outside the unit.
proc constrain_ports {clock period inputs outputs} {
  if {[llength $inputs]} {
    port_delay input $clock -max [expr {0.30 * $period}] $inputs
    port_delay input $clock -min [expr {0.05 * $period}] $inputs
  }
  if {[llength $outputs]} {
    port_delay output $clock -max [expr {0.30 * $period}] $outputs
    port_delay output $clock -min 0 $outputs
  }
}

constrain_ports clk_core $core_period $ports(core_in) $ports(core_out)
if {$has_fabric} {
  constrain_ports clk_fabric $fabric_period $ports(fabric_in) $ports(fabric_out)
}

# BOUNDARY DELAYS
# Every boundary port leaves a flop or reaches one through a short cone, so
# each side gets 35% of the core period. The driver's output delay and the
# receiver's input delay are both 65%, which together cover the period and
# leave 30% for top-level wire and the difference between the two units'
# clock insertion. Both minimums are 0, because the driver holds its
# output until the clock edge at the unit's flops and an input may change
# from that edge on.
set boundary_share 0.65
if {[llength $ports(boundary_in)]} {
  port_delay input clk_core -max [expr {$boundary_share * $core_period}] $ports(boundary_in)
  port_delay input clk_core -min 0 $ports(boundary_in)
}
if {[llength $ports(boundary_out)]} {
  port_delay output clk_core -max [expr {$boundary_share * $core_period}] $ports(boundary_out)
  port_delay output clk_core -min 0 $ports(boundary_out)
}

# CROSSINGS
# The clocks are asynchronous but are not cut as clock groups, because a
# group would override the maximum delays below. The interface
# specification allows a fabric to core frequency ratio of 0.4 to 2.5, at
# which either clock can run at 1 GHz, so every gray-coded bus (FIFO
# pointers, overflow counts, the trigger rings, the timestamp) is held to
# one such period from its source flop to its first synchronizer flop. The
# same bound covers any other path between the clocks, so a crossing that
# nothing expects still shows up as a checked path.
set gray_bound 1000
set gray_syncs {*u_wr_ptr_sync*sync_meta* *u_rd_ptr_sync*sync_meta* *u_ovf_sync*sync_meta*
  *u_trigger_sync*u_sync*sync_meta* *u_gray_sync*sync_meta*}

if {$has_fabric} {
  set_max_delay $gray_bound -ignore_clock_latency -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_max_delay $gray_bound -ignore_clock_latency -from [get_clocks clk_fabric] -to [get_clocks clk_core]

  # A hold check between unrelated clock edges means nothing.
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_false_path -hold -from [get_clocks clk_fabric] -to [get_clocks clk_core]

  # Level synchronizers (enables, resets, busy) take one stable level, so
  # their data inputs have no delay requirement. Their reset pins keep
  # their recovery and removal checks.
  set level_syncs {}
  foreach cell [get_cells -hierarchical -quiet *sync_meta*] {
    if {![port_matches [get_full_name $cell] $gray_syncs]} {
      lappend level_syncs {*}[get_pins -quiet -of_objects $cell -filter "name == D"]
    }
  }
  if {[llength $level_syncs]} {
    set_false_path -to $level_syncs
  }

  # The register file refuses configuration writes while a hart is
  # enabled, and the encoder samples its configuration after its enable
  # has crossed, so configuration needs no delay requirement. Only the
  # registers behind the cfg_* outputs are cut. Every other register
  # reaches clk_core through a synchronizer or keeps the crossing bound.
  set config_regs {}
  foreach name {hart_cfg hart_dcfg cmp_addr cmp_ctrl ctx_value ctx_mask sync_per stall_limit
      ovf_space} {
    lappend config_regs {*}[get_cells -hierarchical -quiet *u_regs*sbt_reg_${name}*]
  }
  if {[llength $config_regs]} {
    set_false_path -from $config_regs -to [get_clocks clk_core]
  }
}

# Configuration ports of a layout unit, for the same reason. They still
# get the boundary delays, so that every port has a minimum and a maximum
# delay, but no path through them is timed.
if {[llength $ports(config_in)]} {
  port_delay input clk_core -max [expr {$boundary_share * $core_period}] $ports(config_in)
  port_delay input clk_core -min 0 $ports(config_in)
  set_false_path -from $ports(config_in)
}
if {[llength $ports(config_out)]} {
  port_delay output clk_core -max [expr {$boundary_share * $core_period}] $ports(config_out)
  port_delay output clk_core -min 0 $ports(config_out)
  set_false_path -to $ports(config_out)
}

# Gray ports of a layout unit split the gray bound. Each side gets 40%, and
# the rest is left for top-level wire. Like the whole bound, each share
# ignores clock latency on both sides.
set gray_port_bound [expr {0.40 * $gray_bound}]
if {[llength $ports(gray_in)]} {
  port_delay input clk_core -max 0 $ports(gray_in)
  port_delay input clk_core -min 0 $ports(gray_in)
  set_max_delay $gray_port_bound -ignore_clock_latency -from $ports(gray_in)
  set_false_path -hold -from $ports(gray_in)
}
if {[llength $ports(gray_out)]} {
  port_delay output clk_core -max 0 $ports(gray_out)
  port_delay output clk_core -min 0 $ports(gray_out)
  set_max_delay $gray_port_bound -ignore_clock_latency -to $ports(gray_out)
  set_false_path -hold -to $ports(gray_out)
}

# RESETS
# A raw reset is asserted asynchronously and released through its reset
# synchronizer, so only its paths into that synchronizer's flops are cut.
# The synchronizer's output flop then drives the domain's reset, and its
# recovery and removal checks into every flop it clears stay timed.
set reset_syncs [get_cells -hierarchical -quiet *reset_stages*]
if {[llength $raw_resets] && [llength $reset_syncs]} {
  set_false_path -from [get_ports $raw_resets] -to $reset_syncs
}
