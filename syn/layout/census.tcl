# Standard-cell census of a flow step

# Sort a cell by the step that made it, from its master and the name that the
# flow gives new cells. Every other name is one of the synthesized netlist.
proc census_kind { inst } {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    return {}
  }
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    return {}
  }
  if { [string match TIE* [$master getName]] } {
    return tie
  }
  set name [lindex [split [$inst getName] /] end]
  foreach {kind pattern} {
    port {^(input|output)[0-9]+$}
    clock {^clk(buf|load|inv)_.*}
    hold {^hold[0-9]+$}
    repair {^(rebuffer|load_slew|max_cap|max_length|split|wire|gate_clone)[0-9]+$}
    logic {^(remap|clone)[0-9]+$}
    diode {^ANTENNA}
    new {^[A-Za-z][A-Za-z_]*[0-9]+$}
  } {
    if { [regexp $pattern $name] } {
      return $kind
    }
  }
  return synthesis
}

# Write the count of each kind to a report of the running flow step
proc census_write { } {
  # Name the step from the log that the flow writes while it runs
  set logs [glob -nocomplain $::env(LOG_DIR)/*.tmp.log]
  if { [llength $logs] != 1 } {
    error "census: cannot tell the flow step from [llength $logs] running logs"
  }
  set step [file rootname [file rootname [file tail [lindex $logs 0]]]]

  # Count and write the kinds
  set kinds {tie port clock hold repair logic diode new synthesis}
  foreach kind $kinds {
    set count($kind) 0
  }
  foreach inst [[ord::get_db_block] getInsts] {
    set kind [census_kind $inst]
    if { $kind ne {} } {
      incr count($kind)
    }
  }
  set report [open $::env(REPORTS_DIR)/census_$step.rpt w]
  foreach kind $kinds {
    puts $report "$kind $count($kind)"
  }
  close $report
}

census_write
