# Synthesis of a full build with its timing report in the same run. A netlist read back with
# link_design -as_written lacks the buffers that synthesis leaves to the layout (FLOW-045), so only
# the run itself times the synthesis estimate.
# Words: top, file list, SDC, output folder, unit table (Tcl), threads, dont-use patterns, parameters
# of the top as NAME=VALUE (a list, may be empty), slack bound in ps, then the Liberty files.
lassign $argv top file_list sdc out_dir unit_table threads dont_use parameters bound
foreach lib [lrange $argv 9 end] {
  read_liberty $lib
}
set_dont_use $dont_use
set_design_rules -same_polarity
set_thread_count $threads

# SOURCES
# A file list may name another with -f (the test-chip list names the stream list).
proc read_file_list {file_list} {
  global files options
  set channel [open $file_list]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
      lappend options -include $folder
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      error "file list $file_list: unknown line $line"
    } else {
      lappend files $line
    }
  }
}

set files {}
set options [list -top $top]
read_file_list $file_list
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options $files
read_sdc $sdc

# SYNTHESIS
synthesize
report_results
write_netlist $out_dir/$top.v
report_estimate > $out_dir/estimate.txt

# ENDPOINTS
# Every endpoint at or below the bound, with its worst path.
set endpoint_file $out_dir/endpoints.txt
report_checks -group_path_count 10000000 -slack_max $bound -format end > $endpoint_file

# UNITS
# A cell belongs to the deepest laid-out unit above it. The unit table gives the instances of each
# module and the list of units. Generate scopes are not in it and are passed over.
source $unit_table

proc unit_of {point} {
  global unit_top unit_children unit_list
  set slash [string last "/" $point]
  if {$slash < 0} {
    return "(ports)"
  }
  set cell [lindex [split [string trimleft [string range $point 0 [expr {$slash - 1}]] "\\"] "\$"] 0]
  set scopes [lrange [split $cell "."] 0 end-1]
  set module $unit_top
  set unit "(top)"
  set depth 0
  foreach scope $scopes {
    incr depth
    regsub {\[.*$} $scope "" instance
    if {![dict exists $unit_children $module $instance]} {
      continue
    }
    set module [dict get $unit_children $module $instance]
    if {[lsearch -exact $unit_list $module] >= 0} {
      set unit [join [lrange $scopes 0 [expr {$depth - 1}]] "."]
    }
  }
  return $unit
}

proc crossing {start_unit end_unit} {
  return [expr {$start_unit ne $end_unit || $start_unit eq "(top)" || $start_unit eq "(ports)"}]
}

# HIDDEN CROSSING PATHS
# An endpoint whose worst path stays inside its unit can still be reached from outside with less
# slack than the worst crossing path seen. Those endpoints are asked again, per unit, from the
# starts of their fan-in that lie outside the unit.
set channel [open $endpoint_file]
set rows {}
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start]} {
    lappend rows [list $end $slack $start]
  }
}
close $channel

set worst_crossing ""
set inside {}
foreach row $rows {
  lassign $row end slack start
  set end_unit [unit_of $end]
  if {[crossing [unit_of $start] $end_unit]} {
    if {$worst_crossing eq "" || $slack < $worst_crossing} {
      set worst_crossing $slack
    }
  } else {
    lappend inside [list $end $slack $end_unit]
  }
}
set limit [expr {$worst_crossing eq "" ? $bound : max(0.0, $worst_crossing)}]

set hidden [dict create]
foreach row $inside {
  lassign $row end slack end_unit
  if {$slack < $limit} {
    dict lappend hidden $end_unit $end
  }
}

# Each answer is kept in its own file and copied line by line. The report says "no path is found"
# where no path is at or below the limit. Any other line that is not an endpoint is copied as
# unparsed, so that the check fails on it.
proc copy_answer {answer_file query_file} {
  set channel [open $answer_file]
  set lines [split [read $channel] "\n"]
  close $channel
  set channel [open $query_file a]
  foreach line $lines {
    if {[regexp {^Endpoint \S+, slack -?[0-9.]+, from \S+$} $line]} {
      puts $channel $line
    } elseif {[string trim $line] ne "" && $line ne "no path is found"} {
      puts $channel "unparsed $line"
    }
  }
  close $channel
}

set query_file $out_dir/queries.txt
set answer_dir $out_dir/answers
file mkdir $answer_dir
set channel [open $query_file w]
puts $channel "limit $limit"
close $channel
set index 0
dict for {unit ends} $hidden {
  incr index
  set outside [dict create]
  set pins {}
  foreach end $ends {
    set pin [get_pins $end]
    lappend pins {*}$pin
    foreach start [get_fanin -to $pin -startpoints_only] {
      set name [get_full_name $start]
      if {![dict exists $outside $name] && [unit_of $name] ne $unit} {
        dict set outside $name $start
      }
    }
  }
  set starts [dict keys $outside]
  set channel [open $query_file a]
  puts $channel "== query $unit [llength $ends] endpoints [llength $starts] starts"
  close $channel
  if {[llength $starts] > 0} {
    report_checks -from [dict values $outside] -to $pins -group_path_count [expr {[llength $pins] + 1}] \
      -slack_max $limit -format end > $answer_dir/$index.txt
    copy_answer $answer_dir/$index.txt $query_file
  }
}
set channel [open $query_file a]
puts $channel "== end"
close $channel

# WORST PATHS
# The worst path of each class of crossing paths in the endpoint list, in full. A class is the pair
# of start and end units without the indices of generate scopes and instance arrays.
proc point_object {point} {
  if {[string first "/" $point] < 0} {
    return [get_ports $point]
  }
  return [get_pins $point]
}

set classes [dict create]
foreach row $rows {
  lassign $row end slack start
  set start_unit [unit_of $start]
  set end_unit [unit_of $end]
  if {![crossing $start_unit $end_unit]} {
    continue
  }
  regsub -all {\[[0-9]+\]} "$start_unit -> $end_unit" "" class
  if {![dict exists $classes $class] || $slack < [lindex [dict get $classes $class] 0]} {
    dict set classes $class [list $slack $start $end]
  }
}
set path_file $out_dir/paths.txt
set channel [open $path_file w]
close $channel
dict for {class worst} $classes {
  lassign $worst slack start end
  set channel [open $path_file a]
  puts $channel "== class $class, slack $slack"
  close $channel
  report_checks -from [point_object $start] -to [point_object $end] -format full >> $path_file
}

