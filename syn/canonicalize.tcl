# KEPT UNITS
# slang names every module after its instance path. Each kept unit is
# elaborated once per design, so it takes back its RTL name, which the
# keep list and the size table use.
if {[env_var_exists_and_non_empty SYNTH_KEEP_MODULES]} {
  set sbt_modules [tee -q -s result.string select -list-mod =*]
  foreach unit $::env(SYNTH_KEEP_MODULES) {
    set matches {}
    foreach module $sbt_modules {
      if {$module eq $unit || [string first "$unit\$" $module] == 0} {
        lappend matches $module
      }
    }
    if {[llength $matches] != 1} {
      error "kept unit $unit matches [llength $matches] modules"
    }
    set module [lindex $matches 0]
    if {$module ne $unit} {
      yosys rename $module $unit
      yosys chtype -map $module $unit
    }
  }
}

# BLACKBOX PARAMETERS
# slang gives a blackbox the localparams of its include files as
# parameters, which the OpenROAD netlist reader does not accept. They are
# dropped, after a check that every copy carries the same values, because
# one netlist of the module stands in for all of them.
if {[env_var_exists_and_non_empty SYNTH_BLACKBOXES]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    set copies [dict create]
    set cell ""
    foreach line [split [tee -q -s result.string dump t:$box] "\n"] {
      if {[regexp {^\s*cell \S+ (\S+)} $line -> cell]} {
        dict set copies $cell {}
      } elseif {$cell ne "" && [regexp {^\s*parameter (\S+) (.*)$} $line -> name value]} {
        dict lappend copies $cell [string trimleft $name \\] $value
      }
    }
    set values [lsort -unique [dict values $copies]]
    if {[llength $values] > 1} {
      error "copies of $box differ in their parameters"
    }
    foreach {name value} [lindex $values 0] {
      yosys setparam -unset $name t:$box
    }
  }
}
