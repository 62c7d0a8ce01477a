# SIGN-OFF FIGURES
# Written once the final design is loaded, in sections that syn/pnr_check.py reads line by line.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set signoff_block [ord::get_db_block]

# SLACK PER CORNER
foreach signoff_corner $::env(CORNERS) {
  foreach {signoff_kind signoff_delay} {setup max hold min} {
    set signoff_paths [find_timing_paths -path_delay $signoff_delay -corner $signoff_corner \
      -group_path_count 1 -sort_by_slack]
    if { [llength $signoff_paths] == 0 } {
      puts $signoff_file "slack $signoff_kind $signoff_corner none"
    } else {
      set signoff_slack [get_property [lindex $signoff_paths 0] slack]
      puts $signoff_file "slack $signoff_kind $signoff_corner $signoff_slack"
    }
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set signoff_unrouted 0
foreach signoff_net [$signoff_block getNets] {
  if { [$signoff_net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$signoff_net getITermCount] + [$signoff_net getBTermCount] < 2 } {
    continue
  }
  if { [$signoff_net getWire] == "NULL" } {
    incr signoff_unrouted
  }
}
puts $signoff_file "unrouted_nets $signoff_unrouted"

# CELLS
set signoff_cells 0
set signoff_area 0.0
set signoff_macros 0
set signoff_dbu [$signoff_block getDefUnits]
foreach signoff_inst [$signoff_block getInsts] {
  set signoff_master [$signoff_inst getMaster]
  if { [$signoff_master isFiller] || [$signoff_master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP} } {
    continue
  }
  incr signoff_cells
  if { [$signoff_master isBlock] } {
    incr signoff_macros
  }
  set signoff_area [expr { $signoff_area + double([$signoff_master getWidth]) * [$signoff_master getHeight]
    / $signoff_dbu / $signoff_dbu }]
}
puts $signoff_file "cells $signoff_cells"
puts $signoff_file "macros $signoff_macros"
puts $signoff_file [format "area_um2 %.3f" $signoff_area]
set signoff_die [$signoff_block getDieArea]
puts $signoff_file [format "die_um2 %.3f" [expr { double([$signoff_die dx]) * [$signoff_die dy]
  / $signoff_dbu / $signoff_dbu }]]
puts $signoff_file "end"
close $signoff_file
