# ============================================================================
# report_synth.tcl : cell count, area and setup timing after synthesis
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(GK_REPORT)
file delete -force $report_file

proc emit { text } {
  set channel [open $::report_file a]
  puts $channel $text
  close $channel
}

proc section { title } {
  emit ""
  emit "== $title"
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
array set macro_kinds {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
    set name [$master getName]
    if {[info exists macro_kinds($name)]} {
      incr macro_kinds($name)
    } else {
      set macro_kinds($name) 1
    }
  } else {
    incr std_count
    set std_area [expr {$std_area + $area}]
  }
}

section "cells"
emit [format "%-24s %10d" "standard cells" $std_count]
emit [format "%-24s %10d" "macros" $macro_count]
foreach name [lsort [array names macro_kinds]] {
  emit [format "  %-22s %10d" $name $macro_kinds($name)]
}

section "area (um^2)"
emit [format "%-24s %12.1f" "standard cells" $std_area]
emit [format "%-24s %12.1f" "macros" $macro_area]
emit [format "%-24s %12.1f" "total" [expr {$std_area + $macro_area}]]

# ----------------------------------------------------------------------------
# Setup timing at the slow corner
# ----------------------------------------------------------------------------
# rst_n reaches every control flop through one net, and that net gets its
# buffer tree only at placement. Its paths are listed apart so that they do
# not hide the data paths.
section "rst_n paths before buffering, WC corner"
report_checks -path_delay max -scenes WC -from [get_ports rst_n] -format end \
    -group_path_count 3 -endpoint_path_count 1 >> $report_file
set_false_path -from [get_ports rst_n]

section "worst setup slack, WC corner (ps)"
report_worst_slack -max -digits 1 >> $report_file
report_wns -max -digits 1 >> $report_file
report_tns -max -digits 1 >> $report_file

section "ten worst setup paths, WC corner"
report_checks -path_delay max -scenes WC -format summary -group_path_count 10 \
    -endpoint_path_count 1 -digits 1 -no_line_splits >> $report_file

section "worst setup path in full, WC corner"
report_checks -path_delay max -scenes WC -format full -group_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 -no_line_splits >> $report_file

section "setup slack by path group, WC corner (ps)"
set registers [all_registers]
foreach {label from to} [list \
    "input to register"    [all_inputs -no_clocks] $registers \
    "register to register" $registers              $registers \
    "register to output"   $registers              [all_outputs] \
    "input to output"      [all_inputs -no_clocks] [all_outputs]] {
  set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    emit [format "%-24s %12s" $label "none"]
  } else {
    emit [format "%-24s %12.1f" $label [expr {[[lindex $paths 0] slack] * 1e12}]]
  }
}

# ----------------------------------------------------------------------------
# Setup timing after sizing
# ----------------------------------------------------------------------------
# The synthesized netlist drives every net from the cell that ABC chose, so
# high-fanout nets show slews of a nanosecond or more. repair_design resizes
# drivers for slew and capacitance without placement or new buffers, which
# is the first step of the flow's floorplan, and the figures below follow it.
repair_design

section "worst setup slack after sizing, WC corner (ps)"
report_worst_slack -max -digits 1 >> $report_file
report_tns -max -digits 1 >> $report_file

section "setup slack by path group after sizing, WC corner (ps)"
foreach {label from to} [list \
    "input to register"    [all_inputs -no_clocks] $registers \
    "register to register" $registers              $registers \
    "register to output"   $registers              [all_outputs] \
    "input to output"      [all_inputs -no_clocks] [all_outputs]] {
  set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    emit [format "%-24s %12s" $label "none"]
  } else {
    emit [format "%-24s %12.1f" $label [expr {[[lindex $paths 0] slack] * 1e12}]]
  }
}

section "ten worst setup paths after sizing, WC corner"
report_checks -path_delay max -scenes WC -format summary -group_path_count 10 \
    -endpoint_path_count 1 -digits 1 -no_line_splits >> $report_file

section "worst setup path after sizing in full, WC corner"
report_checks -path_delay max -scenes WC -format full -group_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 -no_line_splits >> $report_file

section "end"
puts "report written to $report_file"
