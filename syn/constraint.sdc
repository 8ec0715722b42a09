# Timing constraints of ptr_top and its units, ASAP7 (times in ps)

set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]
set clk_uncertainty 50
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# Budgets of the ports between units
#
# A net between two units is given 200 ps of top-level wire and repeaters.
# The sending unit gets a share of the cycle that depends on what drives the
# net and what receives it, and the receiving unit gets the rest. A port's
# input -max is the sender's share plus the wire, and its output -max is the
# period less the sender's share, so the two ends of every net add up to one
# cycle plus the wire.
set wire_delay 200
set share_registered 400
set share_late 2060
set share_split 1180

# Every unit output changes no earlier than a flop's clock-to-Q at BC (32 ps)
# after the clock edge, and every unit input is held against that. The
# neighbour's own clock tree is not credited, because it is not known here.
set unit_input_min 30
set unit_output_min -30

# Chip-level ports: the session engines and the host bridge launch from and
# capture into flops near the edge of the gate. Their outputs change no
# earlier than 50 ps after the edge, and the gate's outputs must hold as long
# for their flops.
set chip_input_max 800
set chip_input_min 50
set chip_output_max 800
set chip_output_min -50
set reset_input_max 600
set reset_input_min 50

# Count every port budget from the clock at this unit's own flops. One
# balanced tree clocks every unit, so a neighbour launches and captures at the
# same insertion delay as this unit, and the clock pin of one flop stands for
# it. Before clock tree synthesis the arrival there is zero. The flop with the
# first name is taken, so that reading this file again after clock tree
# synthesis keeps the same reference.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    if {$reference_pin eq "" || [string compare [get_full_name $pin] [get_full_name $reference_pin]] < 0} {
      set reference_pin $pin
    }
  }
}
if {$reference_pin eq ""} {
  error "constraint.sdc: no flop to reference the port budgets to"
}

# Hold guard bands, applied only while the flow repairs hold after global
# routing (syn/grt_guard.tcl sets PTR_HOLD_GUARD and reads this file again).
# That repair times clock wires estimated from the global route, and at BC
# the routed tree came out faster than the estimate and unevenly so: on
# ptr_fb the flops' clock arrived 37 ps earlier and the SRAM macros' 12 ps
# earlier, so a write-data pin repaired to +10.0 ps ended at -20.5 ps, and on
# ptr_chk an output repaired to +10 ps ended at -0.1 ps. The estimate also
# overstates the wire from an output buffer to its port: on ptr_ref an output
# repaired to +21.3 ps ended at -1.4 ps, 16.7 ps of it in that buffer and
# wire. The repair therefore aims 30 ps higher at macro clock pins and at
# outputs. Every other step, and the final timing, uses the budgets as they
# stand.
set hold_guard_macro 0
set hold_guard_output 0
if {[info exists ::env(PTR_HOLD_GUARD)] && $::env(PTR_HOLD_GUARD)} {
  set hold_guard_macro 30
  set hold_guard_output 30
}

set budget_rules {}
proc budget {patterns input_max input_min output_max output_min} {
  lappend ::budget_rules [list $patterns $input_max $input_min $output_max $output_min]
}

# Apply one share to the ports of a group of nets
proc unit_budget {patterns share} {
  budget $patterns [expr {$share + $::wire_delay}] $::unit_input_min \
    [expr {$::clk_period - $share}] $::unit_output_min
}

# Nets launched by a flop in the sending unit: 400 ps covers the sender's
# clock tree, clock-to-Q at WC (110 ps) and an output buffer
unit_budget {
  acc_* ses_* ins_* lim_valid active_bank fbs_*
  fld_* fmt_* slot_* pay_* buf_free buf_free_slot exch_backlog client_backlog
  op_* out_* gc_push_* mres_* mc_* inc_valid rel_valid
  now phase age_timeout fb_rx fault fault_units gate_ready gc_pending
  host_req_valid host_req_table host_req_op host_req_index host_req_key
  kq_session kq_account kq_global_kill kq_global_reject_new
} $share_registered

# Table checks at c15 leave logic in the owning unit (merged exposure and
# position compares, order key match, kill array read) and are registered by
# ptr_chk or ptr_ord as soon as they arrive, so the sender gets 2,060 ps
unit_budget {
  exp_* ord_status ord_error kq_session_kill kq_account_kill
  match_kind match_quantity
} $share_late

# Nets that leave logic in one unit and enter logic in the other (commit,
# admission handshakes, queue heads read through a FIFO mux, host data and
# responses gathered by ptr_ctl) split what the wire leaves evenly
unit_budget {
  commit_valid commit_accept buf_alloc gc_claim gc_room
  host_req_data host_rsp_* init_done init_done_units
  inc_account inc_instrument inc_notional inc_quantity inc_side inc_ready
  rel_account rel_instrument rel_notional rel_quantity rel_side rel_ready
  match_clord match_session match_valid match_ready kq_account_reject_new
} $share_split

# Chip-level streams, APB and interrupt
budget {s_ord_* s_fb_* m_exch_* m_client_* s_apb_* irq} \
  $chip_input_max $chip_input_min $chip_output_max $chip_output_min

# Reset comes from the chip's reset synchronizer through a buffer tree
budget {rst_n} $reset_input_max $reset_input_min 0 0

# Apply the rules, and stop on a port that no rule or two rules match
set clock_ports [get_ports clk]
set budget_of [dict create]
foreach rule $budget_rules {
  lassign $rule patterns input_max input_min output_max output_min
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      set name [get_full_name $port]
      if {[dict exists $budget_of $name]} {
        error "constraint.sdc: port $name matches two budget rules"
      }
      dict set budget_of $name 1
    }
    set inputs [get_ports -quiet $pattern -filter "direction == input"]
    set outputs [get_ports -quiet $pattern -filter "direction == output"]
    if {[llength $inputs]} {
      set_input_delay -max $input_max -clock clk -reference_pin $reference_pin $inputs
      set_input_delay -min $input_min -clock clk -reference_pin $reference_pin $inputs
    }
    if {[llength $outputs]} {
      set_output_delay -max $output_max -clock clk -reference_pin $reference_pin $outputs
      set_output_delay -min [expr {$output_min - $::hold_guard_output}] -clock clk -reference_pin $reference_pin $outputs
    }
  }
}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if {![dict exists $budget_of $name]} {
    error "constraint.sdc: no budget rule for port $name"
  }
}

# Take every clock pin of the macros. all_registers gives only the read
# clock of a register file, and its write pins are checked against wclk.
set macro_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
set macro_clock_pins {}
if {[llength $macro_cells]} {
  set macro_clock_pins [get_pins -quiet -of_objects $macro_cells -filter "is_clock == 1"]
}
# Set the macro pins' hold uncertainty every time, so that reading this file
# without the guard removes it
if {[llength $macro_clock_pins]} {
  set_clock_uncertainty -hold [expr {$clk_uncertainty + $hold_guard_macro}] $macro_clock_pins
}

# Drive and load of every port
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
