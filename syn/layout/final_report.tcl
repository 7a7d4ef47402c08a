# Writes the figures that the layout report reads, one "name corner value" line each, to
# $REPORTS_DIR/6_layout_figures.rpt. A figure that cannot be taken is written as "none".

proc layout_async_pins {} {
  set pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set pins [get_full_name $pin] 1
  }
  return $pins
}

# worst slack and total negative slack of the data ends or of the asynchronous ends
proc layout_slack {corner delay async_ends want_async} {
  set worst none
  set total 0.0
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    if {[dict exists $async_ends $end] != $want_async} {
      continue
    }
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  if {$worst eq "none"} {
    return {none none}
  }
  return [list [format %.1f $worst] [format %.1f $total]]
}

set async_ends [layout_async_pins]
set figures {}

foreach corner {WC BC} {
  lassign [layout_slack $corner max $async_ends 0] worst total
  lappend figures "setup_worst $corner $worst" "setup_total $corner $total"
  lassign [layout_slack $corner min $async_ends 0] worst total
  lappend figures "hold_worst $corner $worst" "hold_total $corner $total"
  lassign [layout_slack $corner max $async_ends 1] worst total
  lappend figures "recovery_worst $corner $worst"
  lassign [layout_slack $corner min $async_ends 1] worst total
  lappend figures "removal_worst $corner $worst"
}
lappend figures "async_ends all [dict size $async_ends]"

# The fast-corner Liberty has an unconditional arc from each input of XOR2 and XNOR2
# that the slow one lacks, and the timer drops it, so hold through those cells is timed
# on their conditional arcs alone and is given apart.
set xor_inputs [get_pins -of_objects [get_cells -hierarchical \
  -filter "ref_name =~ XOR2* || ref_name =~ XNOR2*"] -filter "direction == input"]
lappend figures "xor_inputs all [llength $xor_inputs]"
if {[llength $xor_inputs] > 0} {
  set paths [find_timing_paths -path_delay min -corner BC -through $xor_inputs \
    -group_path_count 1 -sort_by_slack]
  set worst none
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst ne "none"} {
    set worst [format %.1f $worst]
  }
  lappend figures "hold_worst_xor BC $worst"
}

# area and cells
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / pow([$block getDbUnitsPerMicron], 2)}]
set cell_area 0.0
set std_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight] / pow([$block getDbUnitsPerMicron], 2)}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}
lappend figures "core_area all [format %.1f $core_area]"
lappend figures "cell_area all [format %.1f $cell_area]"
lappend figures "std_cell_area all [format %.1f $std_area]"
lappend figures "utilization all [format %.1f [expr {100.0 * $cell_area / $core_area}]]"
lappend figures "std_cells all $cells"
lappend figures "macros all $macros"

# signal nets of two or more pins that the router left without a wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
lappend figures "signal_nets all $signal_nets"
lappend figures "unrouted_nets all $unrouted_nets"

# supply nets of the placed and routed cells, 1 where every shape is joined
foreach net {VDD VSS} {
  set joined [expr {![catch {
    check_power_grid -net $net -error_file $::env(REPORTS_DIR)/6_power_grid_$net.rpt
  }]}]
  lappend figures "power_grid_joined $net $joined"
}

set channel [open $::env(REPORTS_DIR)/6_layout_figures.rpt w]
foreach line $figures {
  puts $channel $line
}
close $channel

# every path into a synchronizer, cut or timed
proc layout_path_slack {pin delay corner} {
  set paths [find_timing_paths -to $pin -path_delay $delay -corner $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    return {cut -}
  }
  set path [lindex $paths 0]
  return [list [format %.1f [get_property $path slack]] [get_full_name [get_property $path startpoint]]]
}

set channel [open $::env(REPORTS_DIR)/6_layout_synchronizers.rpt w]
puts $channel [format "%-9s %-9s %s" "setup WC" "hold BC" "data pin, start of the setup path"]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {![string match *sync_q* $name] || [dict exists $async_ends $name]} {
    continue
  }
  lassign [layout_path_slack $pin max WC] setup start
  lassign [layout_path_slack $pin min BC] hold
  puts $channel [format "%-9s %-9s %s, %s" $setup $hold $name $start]
}
close $channel

# the worst paths behind the figures
report_checks -path_delay max -corner WC -group_path_count 5 > $::env(REPORTS_DIR)/6_layout_setup.rpt
report_checks -path_delay min -corner BC -group_path_count 5 > $::env(REPORTS_DIR)/6_layout_hold.rpt
report_checks -path_delay max -corner WC -to [all_registers -async_pins] -group_path_count 5 \
  > $::env(REPORTS_DIR)/6_layout_recovery.rpt
report_checks -path_delay min -corner BC -to [all_registers -async_pins] -group_path_count 5 \
  > $::env(REPORTS_DIR)/6_layout_removal.rpt
