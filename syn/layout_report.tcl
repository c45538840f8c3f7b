# ============================================================================
# layout_report.tcl
# Slack per corner, routing and area of the finished layout
# ============================================================================

set report_dir $::env(REPORTS_DIR)

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------
# One line per path group and corner, the worst endpoint of each
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 1 \
    -format end -no_line_splits > $report_dir/6_layout_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 1 \
    -format end -no_line_splits > $report_dir/6_layout_hold_$corner.rpt
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -fields {slew cap fanout} > $report_dir/6_layout_setup_paths_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 10 \
    -fields {slew cap fanout} > $report_dir/6_layout_hold_paths_$corner.rpt
}

# ----------------------------------------------------------------------------
# Cells, macros and wires
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set area_unit [expr {double($dbu) * $dbu}]
set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}

set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $area_unit}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [lsearch -exact $physical_types [$master getType]] >= 0} {
    continue
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $area_unit}]

# Signal nets with two or more pins must carry a drawn wire
set wire_length 0
set unrouted_count 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 || [$net isSpecial]} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  set wire [$net getWire]
  if {$wire eq "NULL" || $wire eq ""} {
    if {$pin_count >= 2} {
      incr unrouted_count
    }
    continue
  }
  incr wire_length [$wire getLength]
}

# ----------------------------------------------------------------------------
# Design rules on the finished layout
# ----------------------------------------------------------------------------
drt::check_drc -output_file $report_dir/6_layout_drc.rpt

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set summary [open $report_dir/6_layout_summary.rpt w]
puts $summary [format "%-20s %s" design [$block getName]]
puts $summary [format "%-20s %d" cells $cell_count]
puts $summary [format "%-20s %.1f" cell_area_um2 $cell_area]
puts $summary [format "%-20s %d" macros $macro_count]
puts $summary [format "%-20s %.1f" macro_area_um2 $macro_area]
puts $summary [format "%-20s %.1f" core_area_um2 $core_area]
puts $summary [format "%-20s %.4f" core_utilization [expr {($cell_area + $macro_area) / $core_area}]]
puts $summary [format "%-20s %.1f" wire_length_um [expr {double($wire_length) / $dbu}]]
puts $summary [format "%-20s %d" unrouted_nets $unrouted_count]
puts $summary [format "%-20s %d" design_is_routed [design_is_routed]]
close $summary
