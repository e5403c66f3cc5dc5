# Setup timing of one mapped netlist at the slow corner
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_liberty $out/rams.lib
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(SYNTH_SDC)

# Counts
set rams [get_cells -hierarchical -filter "ref_name =~ otoe_rambb_*"]
set cells [expr {[llength [get_cells -hierarchical *]] - [llength $rams]}]
set flops [llength [all_registers -cells]]

set period $::env(SYNTH_PERIOD_PS)

# Slack
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing [sta::endpoint_violation_count max]

set lines {}
lappend lines "unit $top"
lappend lines "cells $cells"
lappend lines "flops $flops"
lappend lines "rams [llength $rams]"
lappend lines [format "wns_ps %.1f" [expr {$wns < 0 ? $wns : 0.0}]]
lappend lines [format "worst_slack_ps %.1f" $wns]
lappend lines [format "tns_ps %.1f" $tns]
lappend lines "failing_endpoints $failing"

# Register name of a path end
# A flop is named by the net on its output, which carries the RTL register
# name and bit. Ports and RAM pins keep their own names.
proc path_origin {pin} {
  if {[get_property $pin is_port]} {
    return "[get_full_name $pin](port)"
  }
  set cell [get_cells -of_objects $pin]
  if {[string match "otoe_rambb_*" [get_property $cell ref_name]]} {
    return "[get_full_name $pin](ram)"
  }
  set names {}
  foreach output [get_pins -of_objects $cell -filter "direction == output"] {
    set net [get_nets -of_objects $output]
    if {$net ne ""} {
      lappend names [get_full_name $net]
    }
  }
  if {[llength $names] == 0} {
    return [get_full_name $pin]
  }
  return [join $names ","]
}

# Endpoints with less than a fifth of the period left, room for wires and clock
set margin_ps 512
set tight_paths [find_timing_paths -path_delay max -slack_max $margin_ps \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
set tight [llength $tight_paths]

# Path families among the tight endpoints
# A family is a pair of register names with their bit and array indices
# removed, so the many bits of one wide register count once.
proc family_name {name} {
  regsub -all {\[[0-9]+\]} [lindex [split $name ","] 0] "" base
  return $base
}
set families [dict create]
foreach path_end $tight_paths {
  set key "[family_name [path_origin [get_property $path_end startpoint]]] -> [family_name [path_origin [get_property $path_end endpoint]]]"
  if {[dict exists $families $key]} {
    dict set families $key count [expr {[dict get $families $key count] + 1}]
  } else {
    dict set families $key [dict create slack [get_property $path_end slack] count 1]
  }
}
unset tight_paths
lappend lines "tight_endpoints $tight"

set family_index 0
dict for {key value} $families {
  incr family_index
  if {$family_index > 5} {
    break
  }
  lassign [split [string map {" -> " "\x01"} $key] "\x01"] start_family end_family
  lappend lines [format "family %d slack_ps %.1f endpoints %d start %s end %s" \
    $family_index [dict get $value slack] [dict get $value count] $start_family $end_family]
}

# Worst paths, one per endpoint
# Logic depth counts the cells between the launching and the capturing
# element, so neither end is counted.
set index 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -endpoint_path_count 1 -sort_by_slack] {
  incr index
  set start_pin [get_property $path_end startpoint]
  set end_pin [get_property $path_end endpoint]
  set start_name [path_origin $start_pin]
  set end_name [path_origin $end_pin]
  set instances {}
  set arrival 0.0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {[get_property $pin is_port]} {
      continue
    }
    set instance [get_full_name [get_cells -of_objects $pin]]
    if {[lsearch -exact $instances $instance] < 0} {
      lappend instances $instance
    }
  }
  set depth [llength $instances]
  if {![get_property $start_pin is_port]} {
    incr depth -1
  }
  if {![get_property $end_pin is_port]} {
    incr depth -1
  }
  lappend lines [format "path %d slack_ps %.1f delay_ps %.1f depth %d start %s end %s" \
    $index [get_property $path_end slack] $arrival $depth $start_name $end_name]
}

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths.txt

# Port-to-port paths of the top against the interface budget
# The strategy logic's inputs are valid 512 ps after the edge and the answers
# to it and to the MAC are due 512 ps before the next one. These paths have no
# register, so a missing path is an error rather than a pass.
if {[llength [get_ports -quiet s_trig_accept]] > 0} {
  set budget_ps 512
  set port_paths {
    trig {s_trig_valid s_trig_session* s_trig_template*}
         {s_trig_accept s_trig_reason* s_trig_tag*}
    abort {s_decide_* s_late_*}
          {m_axis_tx_tlast m_axis_tx_tuser}
  }
  foreach {name from to} $port_paths {
    set from_ports [get_ports $from]
    set to_ports [get_ports $to]
    set_input_delay $budget_ps -clock clk $from_ports
    set_output_delay $budget_ps -clock clk $to_ports
    set path_ends [find_timing_paths -path_delay max -from $from_ports -to $to_ports \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      error "no timed path from $from to $to"
    }
    set path_end [lindex $path_ends 0]
    set arrival [get_property [lindex [get_property $path_end points] end] arrival]
    lappend lines [format "port_path %s slack_ps %.1f delay_ps %.1f budget_ps %d start %s end %s" \
      $name [get_property $path_end slack] [expr {$arrival - $budget_ps}] \
      [expr {$period - 2 * $budget_ps}] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# The result appears only when complete
lappend lines "end"
set fh [open $out/timing.txt.tmp w]
puts $fh [join $lines "\n"]
close $fh
exit
