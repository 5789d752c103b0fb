# ============================================================================
# report_pnr.tcl : cells, slack and routing of a layout stage
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(GK_STAGE_DB) $::env(GK_STAGE_SDC)

set report_file $::env(GK_REPORT)
set stage $::env(GK_STAGE)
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
# Parasitics for the stage
# ----------------------------------------------------------------------------
set spef $::env(RESULTS_DIR)/6_final.spef
if {$stage == "finish" && [file exists $spef]} {
  set_propagated_clock [all_clocks]
  read_spef $spef
  set parasitics "extracted"
} elseif {$stage in {synth floorplan}} {
  set parasitics "none, cells unplaced"
} else {
  if {$stage != "place"} {
    set_propagated_clock [all_clocks]
  }
  estimate_parasitics -placement
  set parasitics "estimated from placement"
}

# ----------------------------------------------------------------------------
# Clock arrival at the port delay reference
# ----------------------------------------------------------------------------
# The port delays are taken from the clock arrival at one register clock
# pin. Its arrival and the spread over every register clock pin are the
# figures that top-level timing checks against the neighbouring units.
set sdc_file $::env(RESULTS_DIR)/$::env(GK_STAGE_SDC)
set channel [open $sdc_file r]
set sdc_text [read $channel]
close $channel
if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference_name]} {
  puts "report_pnr: no port delay reference pin in $sdc_file"
  exit 1
}
set reference_pin [get_pins $reference_name]

set clock_early 1e30
set clock_late -1e30
foreach pin [all_registers -edge_triggered -clock_pins] {
  set clock_early [expr {min($clock_early, [get_property $pin arrival_min_rise])}]
  set clock_late [expr {max($clock_late, [get_property $pin arrival_max_rise])}]
}

emit "== stage"
emit [format "%-24s %s" "stage" $stage]
emit [format "%-24s %s" "parasitics" $parasitics]
emit [format "%-24s %s" "port reference" $reference_name]
emit [format "%-24s %.1f to %.1f" "reference clock (ps)" \
    [get_property $reference_pin arrival_min_rise] [get_property $reference_pin arrival_max_rise]]
emit [format "%-24s %.1f to %.1f" "register clocks (ps)" $clock_early $clock_late]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Standard cells exclude the tap and fill cells that the flow inserts,
# so the count compares with the synthesis budget.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
set physical_area 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}
            || [string match "TAPCELL*" [$master getName]]
            || [string match "FILLER*" [$master getName]]
            || [string match "DECAP*" [$master getName]]} {
    set physical_area [expr {$physical_area + $area}]
  } else {
    incr std_count
    set std_area [expr {$std_area + $area}]
  }
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

section "cells"
emit [format "%-24s %12d" "standard cells" $std_count]
emit [format "%-24s %12.1f" "standard cell area (um2)" $std_area]
emit [format "%-24s %12d" "macros" $macro_count]
emit [format "%-24s %12.1f" "macro area (um2)" $macro_area]
if {$core_area > 0} {
  emit [format "%-24s %12.1f" "core area (um2)" $core_area]
  emit [format "%-24s %12.1f" "utilization (%)" \
      [expr {100.0 * ($std_area + $macro_area) / $core_area}]]
} else {
  emit [format "%-24s %12s" "core area (um2)" "none"]
  emit [format "%-24s %12s" "utilization (%)" "none"]
}

# ----------------------------------------------------------------------------
# Worst paths per corner
# ----------------------------------------------------------------------------
foreach scene $::env(CORNERS) {
  section "setup, $scene corner"
  report_checks -path_delay max -scenes $scene -format summary \
      -group_path_count 5 -endpoint_path_count 1 -digits 1 >> $report_file
  section "hold, $scene corner"
  report_checks -path_delay min -scenes $scene -format summary \
      -group_path_count 5 -endpoint_path_count 1 -digits 1 >> $report_file
}

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
# Slack is in ps, the time unit of the ASAP7 libraries. TNS is the sum of
# negative endpoint slacks and is 0 when every endpoint meets timing.
section "slack (ps)"
emit [format "%-8s %-6s %12s %12s" "corner" "check" "wns" "tns"]
foreach scene $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -scene $scene $min_max]
    set tns [sta::total_negative_slack -scene $scene $min_max]
    emit [format "%-8s %-6s %12.1f %12.1f" $scene $check $wns $tns]
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with fewer than two pins needs no route. The router's own
# DRC report holds one "violation type" line per marker.
if {$stage in {route finish}} {
  set nets 0
  set routed 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    set wire [$net getWire]
    if {$wire != "" && $wire != "NULL"} {
      incr routed
    }
  }

  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_report]} {
    puts "report_pnr: no router DRC report $drc_report"
    exit 1
  }
  set channel [open $drc_report r]
  set violations [regexp -all -line {violation type} [read $channel]]
  close $channel

  section "routing"
  emit [format "%-24s %12d" "signal nets" $nets]
  emit [format "%-24s %12d" "routed nets" $routed]
  emit [format "%-24s %12d" "unrouted nets" [expr {$nets - $routed}]]
  emit [format "%-24s %12d" "router DRC violations" $violations]
}

section "end"
puts "report written to $report_file"
