# Hold guard bands for the repair after global routing

# Read the constraints again with the guard bands on before the repair, and
# without them afterwards, so that the written constraints are the budgets
set constraint_file [file join [file dirname [info script]] constraint.sdc]
if {[info exists ::ptr_guard_on]} {
  unset ::ptr_guard_on
  set ::env(PTR_HOLD_GUARD) 0
} else {
  source [file join [file dirname [info script]] repair_limit.tcl]
  set ::ptr_guard_on 1
  set ::env(PTR_HOLD_GUARD) 1
}
read_sdc $constraint_file
set_propagated_clock [all_clocks]
puts "grt_guard: hold guard bands [expr {$::env(PTR_HOLD_GUARD) ? "on" : "off"}]"
