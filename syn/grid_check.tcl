# Power-grid check of a floorplan

read_lef $::env(TECH_LEF)
foreach lef $::env(SC_LEF) {
  read_lef $lef
}
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_db $::env(GRID_DB)
set block [ord::get_db_block]

# Count the M4 to M5 via columns of each supply net on each macro
foreach net_name {VDD VSS} {
  set vias($net_name) {}
  foreach swire [[$block findNet $net_name] getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia]} {
        continue
      }
      set via [$box getBlockVia]
      if {$via eq "NULL"} {
        set via [$box getTechVia]
      }
      if {[[$via getBottomLayer] getName] eq "M4"} {
        lappend vias($net_name) [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}
set fewest {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set bbox [$inst getBBox]
  set line "grid: [$master getName] [$inst getName] [$inst getLocation] [$inst getOrient]"
  foreach net_name {VDD VSS} {
    set columns {}
    foreach box $vias($net_name) {
      lassign $box x0 y0 x1 y1
      if {$x0 >= [$bbox xMin] && $x1 <= [$bbox xMax] && $y0 >= [$bbox yMin] && $y1 <= [$bbox yMax]} {
        lappend columns $x0
      }
    }
    set count [llength [lsort -unique $columns]]
    append line " $net_name $count"
    if {$fewest eq "" || $count < $fewest} {
      set fewest $count
    }
  }
  puts $line
}
puts "grid: fewest via columns of one net on a macro: $fewest"

# Remove the logic cells before the check
# Until global placement they sit at the macro placer's cluster centres, off
# the rails, and the check would report every one of them unconnected.
set removed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] && ![string match TAPCELL* [$master getName]]} {
    odb::dbInst_destroy $inst
    incr removed
  }
}
puts "grid: $removed logic cells removed, [llength [$block getInsts]] macros and tap cells left"

# Check every supply net
set failed 0
foreach net_name {VDD VSS} {
  set report $::env(GRID_REPORTS)/grid_$net_name.rpt
  file delete -force $report
  if {[catch {check_power_grid -net $net_name -error_file $report} message]} {
    puts "grid: $net_name failed ($message), see $report"
    set failed 1
  } else {
    puts "grid: $net_name passed"
  }
}
if {$failed} {
  exit 1
}
