# Static timing of a synthesized coc_top netlist at one corner

foreach name {COC_NETLIST COC_LIBS COC_SDC COC_REPORT COC_CHECK} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}
set report $::env(COC_REPORT)
set check $::env(COC_CHECK)
if {$check ni {max min}} {
  puts stderr "sta.tcl: COC_CHECK must be max or min"
  exit 1
}

# Unit of a pin or instance, from the first level of its name. Cells that
# synthesis named itself in a flat netlist fall under top.
proc unit_of {name} {
  if {![regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return top
  }
  return $unit
}

# Combinational cells between launch and capture
proc logic_depth {path_end} {
  set outputs 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr outputs
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr outputs -1
  }
  return $outputs
}

# Data arrival from the launching clock edge, less the external input delay
proc path_delay {path_end} {
  set points [get_property $path_end points]
  set delay [get_property [lindex $points end] arrival]
  if {[get_property [get_property $path_end startpoint] is_port]} {
    set delay [expr {$delay - [get_property [lindex $points 0] arrival]}]
  }
  return $delay
}

proc write_kind {summary kind paths} {
  if {[llength $paths] == 0} {
    puts $summary "kind $kind none"
    return
  }
  set path_end [lindex $paths 0]
  puts $summary [format "kind %s slack_ps %.1f delay_ps %.1f depth %d start %s end %s" \
    $kind [get_property $path_end slack] [path_delay $path_end] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc write_paths {summary label paths} {
  set rank 0
  foreach path_end [lrange $paths 0 9] {
    incr rank
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $summary [format \
      "%s %d slack_ps %.1f delay_ps %.1f depth %d from %s to %s start %s end %s" \
      $label $rank [get_property $path_end slack] [path_delay $path_end] \
      [logic_depth $path_end] [unit_of $start] [unit_of $end] $start $end]
  }
}

proc to_file {file script} {
  sta::redirect_file_begin $file
  set failed [catch {uplevel 1 $script} message]
  sta::redirect_file_end
  if {$failed} {
    error $message
  }
}

proc run {} {
  global report check

  foreach lib $::env(COC_LIBS) {
    read_liberty $lib
  }
  read_verilog $::env(COC_NETLIST)
  link_design coc_top
  read_sdc $::env(COC_SDC)

  # Data pins only
  # Before placement the synchronized reset is one unbuffered net to every
  # flop, so recovery and removal checks are left to the layout run.
  set ::sta_recovery_removal_checks_enabled 0

  # Paths from an input or to an output leave the clock group, so what stays
  # in it starts and ends at a flop or a macro
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  group_path -name from_inputs -from $inputs
  group_path -name to_outputs -to $outputs

  # Constraint coverage
  to_file $report.check_setup.rpt {
    check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops \
      -generated_clocks
  }

  # Paths
  to_file $report.paths.rpt {
    report_checks -path_delay $check -group_path_count 10 -endpoint_path_count 1 \
      -sort_by_slack -fields {fanout cap slew} -digits 1
  }

  set summary [open $report.summary w]
  puts $summary [format "worst_slack_ps %.1f" [worst_slack -$check]]
  puts $summary [format "total_negative_slack_ps %.1f" [total_negative_slack -$check]]
  set failing [find_timing_paths -path_delay $check -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  puts $summary "violating_endpoints [llength $failing]"

  # Worst path of each kind
  # Every search frees the paths of the one before, so each result is
  # written out before the next search.
  write_kind $summary internal \
    [find_timing_paths -path_delay $check -path_group clk -sort_by_slack]
  write_kind $summary from_inputs \
    [find_timing_paths -path_delay $check -from $inputs -sort_by_slack]
  write_kind $summary to_outputs \
    [find_timing_paths -path_delay $check -to $outputs -sort_by_slack]

  # Ten worst paths, overall and between flops and macros
  write_paths $summary path [find_timing_paths -path_delay $check -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack]
  write_paths $summary internal [find_timing_paths -path_delay $check -path_group clk \
    -group_path_count 10 -endpoint_path_count 1]

  # Cells, area and macros by unit
  array set cells {}
  array set area {}
  set macros {}
  foreach inst [get_cells -hierarchical *] {
    if {[get_property $inst is_hierarchical]} {
      continue
    }
    set lib_cell [get_property $inst liberty_cell]
    set unit [unit_of [get_full_name $inst]]
    if {![info exists cells($unit)]} {
      set cells($unit) 0
      set area($unit) 0.0
    }
    incr cells($unit)
    set area($unit) [expr {$area($unit) + [get_property $lib_cell area]}]
    if {[string match fake* [get_name $lib_cell]]} {
      lappend macros "[get_name $lib_cell] [get_full_name $inst]"
    }
  }
  set total_cells 0
  set total_area 0.0
  foreach unit [lsort [array names cells]] {
    puts $summary [format "unit %s cells %d area_um2 %.1f" $unit $cells($unit) $area($unit)]
    incr total_cells $cells($unit)
    set total_area [expr {$total_area + $area($unit)}]
  }
  puts $summary [format "total cells %d area_um2 %.1f" $total_cells $total_area]
  foreach macro [lsort $macros] {
    puts $summary "macro $macro"
  }
  puts $summary "end"
  close $summary
}

if {[catch run message]} {
  puts stderr "sta.tcl: $message"
  exit 1
}
