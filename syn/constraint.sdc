set design [current_design]
set clk_name clk
set clk_period 1876

create_clock -name $clk_name -period $clk_period [get_ports clk]

# clock of the neighbours
# A unit's ports are launched and captured by flops of other units, which in the chip
# hang on the same balanced clock tree as the unit's own. Every port delay of a unit is
# therefore timed from the clock pin of one of its own flops, so the far side sees the
# insertion delay of this unit's tree at each corner and in every step (none while the
# clock is ideal). A virtual clock with a fixed source latency is not used, because one
# figure would serve both corners, and the tree is about a third faster at the fast one.
# An input path gets no credit for the part of the tree that it shares with the reference,
# so it carries that part's early and late spread as well as the skew.
set reference {}
if {$design ne "cpf_top"} {
  set sinks {}
  foreach pin [all_registers -edge_triggered -clock_pins] { lappend sinks [get_full_name $pin] }
  if {[llength $sinks] == 0} { error "$design has no flop to time its ports from" }
  set reference [list -reference_pin [get_pins [lindex [lsort $sinks] 0]]]
}

# top-level ports and a unit's resets
# A unit's rst_n and port_rst_n are the two outputs of the reset synchronizer and are
# timed to the reset pins of its flops with these delays, because the netlist before
# placement leaves them unbuffered and gives them no arrival.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.25}] -clock $clk_name {*}$reference $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock $clk_name {*}$reference $data_inputs
set_output_delay -max [expr {$clk_period * 0.25}] -clock $clk_name {*}$reference [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock $clk_name {*}$reference [all_outputs]

# Every unit's port buses take their delays from a table generated from the netlist
# of make synth. Each pair of buses that a net joins has one cut point at the slow
# corner, and the driver must deliver 94 ps before the cut while the receiver may start
# 94 ps after it, so the wire keeps a tenth of the period. The min delays share a cut
# point at the fast corner in the same way, without a wire, because wires only delay a
# signal.
if {$design ne "cpf_top"} {
  set table [file join $::env(CPF_ROOT) syn unit_boundary.tsv]
  set file [open $table]
  set covered [dict create]
  while {[gets $file line] >= 0} {
    if {[string match "#*" $line]} { continue }
    lassign [split $line "\t"] unit port direction delay_max delay_min
    if {$unit ne $design} { continue }
    set ports [get_ports -quiet $port]
    if {[llength $ports] == 0} { error "$table: $design has no port $port" }
    if {$direction eq "input"} {
      set_input_delay -max $delay_max -clock $clk_name {*}$reference $ports
      set_input_delay -min $delay_min -clock $clk_name {*}$reference $ports
    } else {
      set_output_delay -max $delay_max -clock $clk_name {*}$reference $ports
      set_output_delay -min $delay_min -clock $clk_name {*}$reference $ports
    }
    foreach bit $ports { dict set covered [get_full_name $bit] 1 }
  }
  close $file
  foreach bit [concat [all_inputs -no_clocks] [all_outputs]] {
    set name [get_full_name $bit]
    if {$name ni {rst_n port_rst_n} && ![dict exists $covered $name]} { error "$table has no delay for $design $name" }
  }
}

# The top's rst_n clears the two synchronizer flops asynchronously, and those clears are
# the only false paths. It also enters the data pin of the register that resets the
# flops behind the outputs at a clock edge, and that path keeps the input delay above.
if {$design eq "cpf_top"} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
