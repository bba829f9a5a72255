# Sign-off figures of a routed coc_top at the slow and fast corners

foreach name {COC_ROOT COC_RESULTS COC_WC_LIBS COC_BC_LIBS COC_SUMMARY} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "pnr_check.tcl: $name is not set"
    exit 1
  }
}
set results $::env(COC_RESULTS)
foreach file {6_final.odb 6_final.spef} {
  if {![file exists $results/$file]} {
    puts stderr "pnr_check.tcl: $results/$file is missing"
    exit 1
  }
}

define_corners WC BC
foreach lib $::env(COC_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(COC_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
# The project's own constraints, so that the check follows them after the flow
read_sdc $::env(COC_ROOT)/syn/coc_top.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Reset release is timed at the flops, so recovery and removal count
set ::sta_recovery_removal_checks_enabled 1

set summary [open $::env(COC_SUMMARY) w]

# Cells, area and utilization of the core, fillers, taps and decaps left out
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $area]
puts $summary [format "core_um2 %.1f" $core_area]
puts $summary [format "utilization_percent %.1f" [expr {100.0 * $area / $core_area}]]

# Nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $summary "unrouted_nets $unrouted"

# Worst slack and total negative slack, setup and hold at both corners
foreach corner {WC BC} {
  foreach {check kind} {-max setup -min hold} {
    set slack [sta::worst_slack $check -corner $corner]
    set total [sta::total_negative_slack $check -corner $corner]
    set label [string tolower $corner]
    puts $summary [format "%s_%s_slack_ps %.1f" $kind $label $slack]
    puts $summary [format "%s_%s_tns_ps %.1f" $kind $label $total]
  }
}

# Reset entry at the outputs
# The block enters reset just after a clock edge, and its outputs follow
# through the clears of their flops, which the figures above leave out. The
# clear arcs are turned on for the paths to the outputs alone, because an
# internal path through a clear ends at a flop that is still in reset when it
# samples.
set ::sta_preset_clear_arcs_enabled 1
foreach corner {WC BC} {
  foreach {check kind} {max setup min hold} {
    set paths [find_timing_paths -path_delay $check -scenes $corner -to [all_outputs] \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts stderr "pnr_check.tcl: no path to an output at $corner"
      exit 1
    }
    set label [string tolower $corner]
    puts $summary [format "output_%s_%s_slack_ps %.1f" $kind $label \
      [get_property [lindex $paths 0] slack]]
  }
}
close $summary

# Worst paths for the log
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded -digits 1
  report_checks -path_delay min -scenes $corner -format full_clock_expanded -digits 1
}
report_check_types -max_slew -max_capacitance -max_fanout -violators
