# ============================================================================
# synth.tcl
# gatesyn script for one build on ASAP7
# ============================================================================

if {[llength $argv] != 10} {
  puts stderr "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS DEFINES\
 CELL_LIBS MACRO_LIBS LEFS DONT_USE"
  exit 1
}
lassign $argv top file_list sdc out_dir threads defines cell_libs macro_libs \
  lefs dont_use

file mkdir $out_dir
set_thread_count $threads

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The cell libraries come first because the first one sets the time unit (ps)
read_liberty {*}$cell_libs {*}$macro_libs
read_lef {*}$lefs
set_dont_use $dont_use

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# File list entries are source paths and +incdir+ folders with ${AKS_ROOT}
set includes {}
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  set line [string map [list "\${AKS_ROOT}" $::env(AKS_ROOT) "\$AKS_ROOT" $::env(AKS_ROOT)] $line]
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes $dir
      }
    }
  } else {
    lappend sources $line
  }
}
close $list_file

set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach name $defines {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options {*}$sources

# ----------------------------------------------------------------------------
# Rules and constraints
# ----------------------------------------------------------------------------
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and report
# ----------------------------------------------------------------------------
synthesize -stages $out_dir/stages

report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns > $out_dir/tns.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_check_types -violators > $out_dir/drv.rpt

# Macro instances, one per line: instance and library cell
set macro_file [open $out_dir/macros.rpt w]
foreach cell [get_cells -hierarchical -filter "is_macro == true" *] {
  puts $macro_file "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macro_file

write_netlist $out_dir/$top.v
