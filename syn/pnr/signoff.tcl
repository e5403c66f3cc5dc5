# Sign-off figures of a routed unit, after the final report of the flow
set lines {}

# Slack at each corner, with the worst path of each check
foreach corner $::env(CORNERS) {
  foreach check {max min} name {setup hold} {
    set slack [worst_slack -$check -corner $corner]
    lappend lines [format "slack %s %s %.1f" $corner $name $slack]
    set paths [find_timing_paths -path_delay $check -corner $corner \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      set instances {}
      foreach point [get_property $path points] {
        set pin [get_property $point pin]
        if {![get_property $pin is_port]} {
          set instance [get_full_name [get_cells -of_objects $pin]]
          if {[lsearch -exact $instances $instance] < 0} {
            lappend instances $instance
          }
        }
      }
      lappend lines [format "path %s %s slack %.1f cells %d start %s end %s" \
        $corner $name [get_property $path slack] [llength $instances] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# Ports without a delay
# OpenSTA leaves a path from an input without an input delay, or to an output
# without an output delay, out of every slack figure, so such a port or any
# other unconstrained endpoint fails the unit.
set check_file $::env(REPORTS_DIR)/otoe_check_setup.txt
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $check_file
set fh [open $check_file r]
set text [string trim [read $fh]]
close $fh
set unconstrained {}
foreach line [split $text "\n"] {
  if {[regexp {^\s+(\S+)$} $line -> name]} {
    lappend unconstrained $name
  }
}
# Output in a form not listed above still fails
if {$text ne "" && [llength $unconstrained] == 0} {
  lappend unconstrained unparsed
}
lappend lines "unconstrained [llength $unconstrained]"
foreach name [lrange $unconstrained 0 19] {
  lappend lines "unconstrained_pin $name"
}

# Logic cells and macros, without fill, decap and tap cells
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $dbu / $dbu}]
lappend lines "cells $cells"
lappend lines [format "cell_area_um2 %.1f" $cell_area]
lappend lines "macros $macros"
lappend lines [format "macro_area_um2 %.1f" $macro_area]
lappend lines [format "core_area_um2 %.1f" $core_area]

# Nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines "unrouted_nets $unrouted"
lappend lines "end"

set fh [open $::env(REPORTS_DIR)/otoe_signoff.txt w]
puts $fh [join $lines "\n"]
close $fh

if {[llength $unconstrained] > 0} {
  error "[llength $unconstrained] unconstrained ports or endpoints, see $check_file"
}
