# Post-synthesis timing at the slow corner
#
# Expects the environment: NETLIST, SDC, LEFS (technology, cells, macros),
# LIBS (Liberty files of the slow corner, macros included) and TOP

foreach lef $::env(LEFS) {
  read_lef $lef
}
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# Before placement the reset net is one unbuffered fan-out tree, so its
# timing means nothing yet; it is timed after clock tree and placement.
set_false_path -from [get_ports rst_n]

puts "== unbuffered netlist"
report_worst_slack -max -digits 1

# Buffer high-fanout nets as placement would, so that the report shows logic
# depth rather than one gate driving a hundred macro pins
repair_design -pre_placement -buffer_gain 4.0 -max_utilization 100

puts "== worst slack per path group"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== ten worst setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts "== failing endpoints"
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 -slack_max 0 -format end -digits 1
puts "== worst setup path"
report_checks -path_delay max -digits 1 -fields {fanout}
