# Post-synthesis timing of ptr_top at the slow corner
#
# Expects the environment: NETLIST, SDC, and LIBS (space-separated Liberty
# files of the slow corner, macros included)

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design ptr_top
read_sdc $::env(SDC)

# Before placement the reset net is one unbuffered fan-out tree, so its
# timing means nothing yet; it is timed after clock tree and placement.
set_false_path -from [get_ports rst_n]

puts "== worst slack per path group"
report_worst_slack -max -digits 1
report_tns -digits 1
foreach group [list clk] {
  report_checks -path_delay max -group_path_count 1 -path_group $group -format end -digits 1
}
puts "== ten worst setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
puts "== worst setup path"
report_checks -path_delay max -digits 1 -fields {fanout}
