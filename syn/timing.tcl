foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design cro_tre
read_sdc $::env(SDC)
set out [open $::env(TIMING) w]

# the synchronized reset fans out to every flop and is only buffered at
# placement, so it is left out of timing on the synthesized netlist
set_false_path -from [get_cells u_rst_sync*]

set units {
  parse0 g_port[0].u_parse/
  parse1 g_port[1].u_parse/
  flow u_flow/
  fcache u_fcache/
  tcpst u_tcpst/
  emit u_emit/
  mem u_mem/
  csr u_csr/
  age u_age/
  sweep u_sweep/
  track u_track/
  seg u_seg/
  buf u_buf/
  frag u_frag/
}

proc unit_of {name} {
  foreach {unit prefix} $::units {
    if {[string first $prefix $name] == 0} {
      return $unit
    }
  }
  return top
}

# endpoint slack per unit
array set slacks {}
array set failing {}
array set count {}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || $slack > 1e20} {
    continue
  }
  set unit [unit_of [get_full_name $pin]]
  lappend slacks($unit) [list $slack $pin]
  incr count($unit)
  if {$slack < 0} {
    incr failing($unit)
  }
}

# worst paths of each unit, one for each of its five worst endpoint groups
# (an endpoint name without bit indices), with the logic depth in cells
foreach unit [lsort [array names slacks]] {
  set worst [lsort -real -index 0 $slacks($unit)]
  set failed [expr {[info exists failing($unit)] ? $failing($unit) : 0}]
  puts $out [format "unit %s %.1f %d %d" $unit [lindex $worst 0 0] $failed $count($unit)]
  set chosen {}
  array unset seen
  foreach entry $worst {
    set group [regsub -all {\[[0-9]+\]} [get_full_name [lindex $entry 1]] {[]}]
    set group [regsub {/[A-Za-z_]+(\[\])?$} $group {}]
    if {![info exists seen($group)]} {
      set seen($group) 1
      lappend chosen $entry
      if {[llength $chosen] == 5} {
        break
      }
    }
  }
  foreach entry $chosen {
    set path [find_timing_paths -path_delay max -to [lindex $entry 1] -group_path_count 1]
    set start [get_property $path startpoint]
    set depth 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[string first / [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
        incr depth
      }
    }
    if {[string first / [get_full_name $start]] >= 0} {
      incr depth -1
    }
    puts $out [format "path %s %.1f %d %s %s" $unit [get_property $path slack] $depth \
      [get_full_name $start] [get_full_name [get_property $path endpoint]]]
  }
}
puts $out "end"
close $out
