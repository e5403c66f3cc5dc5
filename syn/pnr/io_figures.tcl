# Boundary figures of one unit from its synthesis netlist
# Inputs and outputs are timed at zero delay, so an input's figure is the
# time it needs before the capturing edge and an output's figure is the time
# after the launching edge. Setup is read at the slow corner, hold at the fast.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

define_corners ss ff
foreach lib $::env(SYNTH_LIBS) {
  read_liberty -corner ss $lib
}
foreach lib $::env(FAST_LIBS) {
  read_liberty -corner ff $lib
}
read_liberty -corner ss $out/rams.lib
read_liberty -corner ff $out/rams.lib
read_verilog $out/netlist.v
link_design $top

set period $::env(SYNTH_PERIOD_PS)
create_clock -name clk -period $period [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]

# One line a bus: direction, name, setup figure and hold figure in ps
# An input's setup figure is the period less its worst setup slack and its
# hold figure is its worst hold slack. An output's figures are its latest
# arrival at the slow corner and its earliest at the fast one. A port with no
# timed path (unused or constant) gets a dash.
set figures [dict create]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  regsub {\[\d+\]$} $name {} bus
  set dir [get_property $port direction]
  set setup_slack [get_property $port slack_max]
  set hold_slack [get_property $port slack_min]

  # An input that drives nothing reads as zero slack, so it is marked unused
  if {$dir eq "input" && [llength [get_pins -quiet -of_objects [get_nets -quiet $name]]] == 0} {
    set setup_slack INF
    set hold_slack INF
  }
  if {![string is double -strict $setup_slack] || abs($setup_slack) > 1e6} {
    set setup_fig ""
  } else {
    set setup_fig [expr {$period - $setup_slack}]
  }
  if {![string is double -strict $hold_slack] || abs($hold_slack) > 1e6} {
    set hold_fig ""
  } else {
    set hold_fig $hold_slack
  }
  if {![dict exists $figures $bus]} {
    dict set figures $bus [list $dir $setup_fig $hold_fig]
    continue
  }
  lassign [dict get $figures $bus] - old_setup old_hold
  if {$setup_fig ne "" && ($old_setup eq "" || $setup_fig > $old_setup)} {
    set old_setup $setup_fig
  }
  if {$hold_fig ne "" && ($old_hold eq "" || $hold_fig < $old_hold)} {
    set old_hold $hold_fig
  }
  dict set figures $bus [list $dir $old_setup $old_hold]
}

set fh [open $out/io_figures.txt.tmp w]
dict for {bus fig} $figures {
  lassign $fig dir setup_fig hold_fig
  puts $fh [format "%s %s %s %s" $dir $bus \
    [expr {$setup_fig eq "" ? "-" : [format %.1f $setup_fig]}] \
    [expr {$hold_fig eq "" ? "-" : [format %.1f $hold_fig]}]]
}
puts $fh "end"
close $fh
file rename -force $out/io_figures.txt.tmp $out/io_figures.txt
exit
