# gatesyn tools/synth.tcl TOP FILE_LIST SDC GROUPS OUT_DIR, with the libraries and
# settings in the SYNTH_* variables of flow.mk

lassign $argv top file_list sdc groups_file out_dir

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

proc read_words {path} {
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend words {*}$line
  }
  close $channel
  return $words
}

file mkdir $out_dir
file mkdir $out_dir/paths
set start [clock seconds]

# libraries: the first gives the units, the macros come last
foreach lib [env_or SYNTH_LIBS ""] {
  read_liberty $lib
}
foreach lef [env_or SYNTH_LEFS ""] {
  read_lef $lef
}
set_dont_use -quiet [env_or SYNTH_DONT_USE ""]
set_thread_count [env_or SYNTH_THREADS 8]

# sources; registers keep their polarity so that a later equivalence check pairs them
set defines {}
foreach define [env_or SYNTH_DEFINES ""] {
  lappend defines -define $define
}
set parameters {}
foreach parameter [env_or SYNTH_PARAMETERS ""] {
  lappend parameters -parameter $parameter
}
read_rtl -top $top {*}$defines {*}$parameters [read_words $file_list]

# Every module stays as a level, so that the name of each cell tells its unit. Logic is
# still optimised across the levels, as in a flat build.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
read_sdc $sdc

# The netlist is the same for the same text, seed and options at any thread count. The
# seed sets the order in which gates are taken, and so does an edit anywhere in the
# design, which can move the slack of an unchanged path by a few hundred ps.
synthesize -effort [env_or SYNTH_EFFORT medium] -seed [env_or SYNTH_SEED 0]
puts "synthesis: [expr {[clock seconds] - $start}] s"

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_check_types > $out_dir/design_rules.txt
write_netlist -flat -paths $out_dir/$top.v

# report groups
source $groups_file

proc group_of {name} {
  # kept levels are joined by / and flattened ones by a dot
  set name [string map {/ .} $name]
  foreach group $::report_groups {
    lassign $group label patterns
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        return $label
      }
    }
  }
  return other
}

# area by group, from the level of each cell
array set level_group {}
array set group_area {}
array set group_cells {}
set total_area 0.0
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  regsub {[^./]*$} $name "" level
  if {![info exists level_group($level)]} {
    set level_group($level) [group_of $name]
  }
  set label $level_group($level)
  set area [get_property $cell area]
  if {![info exists group_area($label)]} {
    set group_area($label) 0.0
    set group_cells($label) 0
  }
  set group_area($label) [expr {$group_area($label) + $area}]
  incr group_cells($label)
  set total_area [expr {$total_area + $area}]
}

set channel [open $out_dir/area.txt w]
puts $channel [format "%-20s %10s %12s %7s" group cells "area (um2)" share]
foreach group [concat $report_groups {{other}}] {
  set label [lindex $group 0]
  if {[info exists group_area($label)]} {
    puts $channel [format "%-20s %10d %12.1f %6.1f%%" $label $group_cells($label) \
      $group_area($label) [expr {100.0 * $group_area($label) / $total_area}]]
  }
}
puts $channel [format "%-20s %10s %12.1f" total "" $total_area]
close $channel

# setup slack at the data pins of every register, by group
proc level_of {name} {
  regsub {[^./]*$} $name "" level
  return $level
}

array set starts_too {}
foreach group $report_groups {
  set starts_too([lindex $group 0]) [lindex $group 2]
}

array set group_ends {}
array set group_starts {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set register [string range $name 0 [expr {[string last / $name] - 1}]]
  set level [level_of $register]
  if {![info exists level_group($level)]} {
    set level_group($level) [group_of $level]
  }
  set label $level_group($level)
  set slack [get_property $pin slack_max]
  if {$slack < 1e29} {
    lappend group_ends($label) [list $slack $name]
  }
  if {[info exists starts_too($label)] && $starts_too($label)} {
    lappend group_starts($label) $register
  }
}

proc worst_path {file} {
  # slack, logic depth, start and end of the first path of a full report
  set channel [open $file r]
  set slack ""
  set depth 0
  set from ""
  set to ""
  foreach line [split [read $channel] "\n"] {
    if {$slack eq "" && [regexp {^Endpoint (\S+), slack (\S+)} $line -> to slack]} {
      continue
    }
    if {$slack ne "" && $from eq "" && [regexp {^Startpoint (\S+),} $line -> from]} {
      continue
    }
    if {$slack ne "" && [string match "*slack (*" $line]} {
      break
    }
    if {$slack ne "" && [string match "* -> *" $line]} {
      incr depth
    }
  }
  close $channel
  # a launching register is no logic level
  if {[string first / $from] >= 0} {
    incr depth -1
  }
  return [list $slack [expr {max(0, $depth)}] $from $to]
}

set summary {}
proc report_group {label args} {
  set file $::out_dir/paths/$label.txt
  report_checks {*}$args -path_count 5 > $file
  lappend ::summary [list $label {*}[worst_path $file]]
}

# the worst path of each group in full, and its five worst ends
foreach group [concat $report_groups {{other}}] {
  set label [lindex $group 0]
  if {![info exists group_ends($label)]} {
    continue
  }
  set ends [lrange [lsort -real -index 0 $group_ends($label)] 0 4]
  report_group $label -to [get_pins [lindex $ends 0 1]]
  set channel [open $out_dir/paths/$label.txt a]
  puts $channel "\nworst ends of the group"
  foreach end $ends {
    puts $channel [format "%10.1f  %s" {*}$end]
  }
  close $channel
}
foreach label [array names group_starts] {
  report_group ${label}_out -from [get_cells [lsort -unique $group_starts($label)]]
}
set macros [get_cells -quiet -filter "is_macro == true" *]
if {[llength $macros] > 0} {
  report_group macro_inputs -to [get_pins -of_objects $macros -filter "direction == input"]
}
report_group inputs -from [all_inputs -no_clocks]
report_group outputs -to [all_outputs]
report_group tck_to_clk -from [all_registers -clock tck] -to [all_registers -clock clk]
report_group clk_to_tck -from [all_registers -clock clk] -to [all_registers -clock tck]
report_checks -path_count 50 -format end > $out_dir/worst.txt

set channel [open $out_dir/timing.txt w]
puts $channel [format "%-20s %10s %6s  %s" group "slack (ps)" depth "start -> end"]
foreach row $summary {
  lassign $row label slack depth from to
  if {$slack eq ""} {
    puts $channel [format "%-20s %10s" $label "untimed"]
  } else {
    puts $channel [format "%-20s %10.1f %6d  %s -> %s" $label $slack $depth $from $to]
  }
}
close $channel

puts "reports: [expr {[clock seconds] - $start}] s"
