# Power grid with the macros shifted

read_lef $::env(TECH_LEF)
foreach lef $::env(SC_LEF) {
  read_lef $lef
}
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_db $::env(GRID_DB)
set block [ord::get_db_block]

# Keep only the macros and note where they are
set origin {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend origin $inst [$inst getLocation]
  } else {
    odb::dbInst_destroy $inst
  }
}

# Move every macro right by each shift in turn, rebuild the grid and check it
set runs 0
set failures 0
foreach shift $::env(GRID_SHIFTS_NM) {
  foreach {inst location} $origin {
    lassign $location x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus FIRM
  }
  if {$runs > 0} {
    pdngen -ripup
    pdngen -reset
  }
  source $::env(PDN_TCL)
  pdngen

  set failed {}
  foreach net_name {VDD VSS} {
    set report $::env(GRID_REPORTS)/grid_shift_$net_name.rpt
    file delete -force $report
    if {[catch {check_power_grid -net $net_name -error_file $report}]} {
      set names {}
      if {[file exists $report]} {
        set file [open $report]
        foreach line [split [read $file] "\n"] {
          if {[regexp {srcs: inst:(\S+)} $line -> name]} {
            lappend names $name
          }
        }
        close $file
      }
      lappend failed "$net_name [llength $names] unconnected: [join $names {, }]"
    }
  }
  incr runs
  if {[llength $failed]} {
    incr failures
    puts "grid: shift $shift nm failed, [join $failed {; }]"
  } else {
    puts "grid: shift $shift nm passed"
  }
}
puts "grid: [expr {[llength $origin] / 2}] macros, $runs shifts, $failures failed"
