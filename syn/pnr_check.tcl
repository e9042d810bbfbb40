# figures of a finished layout, one per line, for syn/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out [open $::env(CRO_CHECK_OUT) w]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  puts $out "error no parasitics at $spef"
}
set_propagated_clock [all_clocks]

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts $out "drc $violations"
} else {
  puts $out "error no router DRC report at $drc_report"
}

foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup -max hold -min} {
    puts $out [format "%s_wns %s %.1f" $kind $corner [sta::worst_slack $min_max -scene $corner]]
    puts $out [format "%s_tns %s %.1f" $kind $corner [sta::total_negative_slack $min_max -scene $corner]]
  }
}

# physical-only cells are left out of the count
set instances 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER $type] || [string match CORE_WELLTAP $type] || [string match ENDCAP* $type]} {
    continue
  }
  incr instances
  if {[$master isBlock]} {
    incr macros
  }
}
puts $out "instances $instances"
puts $out "macros $macros"

set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
puts $out [format "die_um %.3f %.3f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
close $out
