lassign $argv netlist sdc top count bound queries
foreach lib [lrange $argv 6 end] {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

puts "== worst"
report_worst_slack -max
puts "== endpoints"
report_checks -group_path_count $count -slack_max $bound -format end
if {$queries ne "-"} {
  source $queries
}
puts "== end"
