# Per-corner slack, routing and constraint completeness of the final layout

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]

# Report worst slack and total negative slack per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s worst_slack %.1f tns %.1f" $corner $check $worst $total]
  }
}

# Count nets without a wire and pins that their wire does not reach
# Extraction gives a pin a node only where its net's wire touches it, so a
# pin left open on a partly routed net has none. Without extraction no pin
# has a node, and every pin counts as open.
set unrouted 0
set open_pins 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    continue
  }
  set reached [dict create]
  foreach node [$net getCapNodes] {
    if {[$node isITerm]} {
      dict set reached iterm[$node getNode] 1
    } elseif {[$node isBTerm]} {
      dict set reached bterm[$node getNode] 1
    }
  }
  foreach iterm [$net getITerms] {
    if {![dict exists $reached iterm[$iterm getId]]} {
      puts "corners: net [$net getName] does not reach [[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
      incr open_pins
    }
  }
  foreach bterm [$net getBTerms] {
    if {![dict exists $reached bterm[$bterm getId]]} {
      puts "corners: net [$net getName] does not reach port [$bterm getName]"
      incr open_pins
    }
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "open_pins $open_pins"

# Record the max and min delays of each port
# OpenSTA has no command that returns a port's delays, so the constraints in
# force are written out and read back in a separate interpreter, in which
# set_input_delay and set_output_delay only note their flags and every other
# command but get_ports does nothing.
proc record_port_delay {direction args} {
  set min_max {min max}
  set rise_fall {rise fall}
  foreach flag {min max} {
    if {"-$flag" in $args} {
      set min_max $flag
    }
  }
  foreach flag {rise fall} {
    if {"-$flag" in $args} {
      set rise_fall $flag
    }
  }
  foreach port [lindex $args end] {
    foreach limit $min_max {
      foreach edge $rise_fall {
        dict set ::ptr_port_delays [get_full_name $port] $direction $edge $limit 1
      }
    }
  }
}
set ::ptr_port_delays [dict create]
set sdc_path $::env(REPORTS_DIR)/6_corners.sdc
write_sdc -no_timestamp $sdc_path
set reader [interp create]
$reader eval {proc unknown args {}}
$reader alias get_ports get_ports
$reader alias set_input_delay record_port_delay input
$reader alias set_output_delay record_port_delay output
$reader eval [list source $sdc_path]
interp delete $reader

# Count ports other than the clock without a max or a min delay
set unconstrained_ports 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    set missing {}
    foreach limit {max min} {
      foreach edge {rise fall} {
        if {![dict exists $::ptr_port_delays $name $direction $edge $limit]} {
          lappend missing $limit
          break
        }
      }
    }
    if {[llength $missing]} {
      puts "corners: $direction $name has no [join $missing { or }] delay"
      incr unconstrained_ports
    }
  }
}
puts $report "unconstrained_ports $unconstrained_ports"

# Count endpoints without a clocked check
# The arguments are the flags of check_setup in its order, with only
# -unconstrained_endpoints set, so the count is the one check_setup reports.
set unconstrained_endpoints 0
foreach error [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  foreach pin [lrange $error 1 end] {
    puts "corners: unconstrained endpoint $pin"
    incr unconstrained_endpoints
  }
}
puts $report "unconstrained_endpoints $unconstrained_endpoints"

# Report the period of every clock
foreach clock [all_clocks] {
  puts $report [format "clock_period_ps %.1f" [expr {[$clock period] * 1e12}]]
}

close $report
puts "corners: wrote $report_path"
