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

# Nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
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
