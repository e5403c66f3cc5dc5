# Table of the synthesis and timing runs, written to summary.txt
set dir [lindex $argv 0]
set runs [lrange $argv 1 end]

set table {}
set paths {}
set families {}
set port_paths {}
set missing {}
set failing_runs {}

foreach run $runs {
  set result [file join $dir $run timing.txt]
  set error_file [file join $dir $run error.txt]
  set values [dict create]
  set run_paths {}
  set run_families {}
  set run_port_paths {}
  set complete 0
  if {[file exists $result]} {
    set fh [open $result r]
    foreach line [split [read $fh] "\n"] {
      if {$line eq "end"} {
        set complete 1
      } elseif {[string match "path *" $line]} {
        lappend run_paths $line
      } elseif {[string match "family *" $line]} {
        lappend run_families $line
      } elseif {[string match "port_path *" $line]} {
        lappend run_port_paths $line
      } elseif {[regexp {^(\w+) (\S+)$} $line -> key value]} {
        dict set values $key $value
      } elseif {$line ne ""} {
        set complete 0
        break
      }
    }
    close $fh
  }
  foreach key {cells flops rams wns_ps worst_slack_ps tns_ps failing_endpoints tight_endpoints} {
    if {![dict exists $values $key]} {
      set complete 0
    }
  }

  if {!$complete} {
    set reason "no result"
    if {[file exists $error_file]} {
      set fh [open $error_file r]
      set reason [string trim [read $fh]]
      close $fh
    }
    lappend missing "$run ($reason)"
    lappend table [format "%-18s %8s %7s %5s %10s %12s %8s %8s  %s" \
      $run - - - - - - - "did not complete: $reason"]
    continue
  }

  set failing [dict get $values failing_endpoints]
  if {$failing > 0} {
    lappend failing_runs $run
  }
  lappend table [format "%-18s %8d %7d %5d %10.1f %12.1f %8d %8d" $run \
    [dict get $values cells] [dict get $values flops] [dict get $values rams] \
    [dict get $values wns_ps] [dict get $values tns_ps] $failing \
    [dict get $values tight_endpoints]]
  foreach line $run_paths {
    if {[regexp {^path (\d+) slack_ps (\S+) delay_ps (\S+) depth (\d+) start (\S+) end (\S+)$} \
      $line -> index slack delay depth start end]} {
      lappend paths [format "%-18s %d %9.1f %9.1f %5d  %s -> %s" \
        $run $index $slack $delay $depth $start $end]
    } else {
      lappend missing "$run (unparsed path line)"
    }
  }
  if {$run eq "otoe_top" && [llength $run_port_paths] != 2} {
    lappend missing "$run (no port-to-port paths)"
  }
  foreach line $run_port_paths {
    if {[regexp {^port_path (\w+) slack_ps (\S+) delay_ps (\S+) budget_ps (\d+) start (\S+) end (\S+)$} \
      $line -> name slack delay budget start end]} {
      lappend port_paths [format "%-18s %-6s %9.1f %9.1f %9d  %s -> %s" \
        $run $name $slack $delay $budget $start $end]
      if {$slack < 0 && [lsearch -exact $failing_runs $run] < 0} {
        lappend failing_runs $run
      }
    } else {
      lappend missing "$run (unparsed port path line)"
    }
  }
  foreach line $run_families {
    if {[regexp {^family (\d+) slack_ps (\S+) endpoints (\d+) start (\S+) end (\S+)$} \
      $line -> index slack count start end]} {
      lappend families [format "%-18s %d %9.1f %9d  %s -> %s" \
        $run $index $slack $count $start $end]
    } else {
      lappend missing "$run (unparsed family line)"
    }
  }
}

set out {}
lappend out "Clock clk 2560 ps, input and output delays 0 ps, ASAP7 RVT slow corner (SS, 0.63 V, 100 C)."
lappend out "No wire load and an ideal clock. RAM wrappers are black boxes timed as the fakeram macros."
set size "SESSIONS=8 CELLS=256 TEMPLATES=256"
if {[info exists ::env(SYNTH_SIZE)]} {
  set size $::env(SYNTH_SIZE)
}
lappend out "Units and top at $size. Cells exclude the RAM black boxes."
lappend out "Failing endpoints have negative slack, tight ones less than 512 ps (a fifth of the period)."
lappend out ""
lappend out [format "%-18s %8s %7s %5s %10s %12s %8s %8s" run cells flops rams wns_ps tns_ps failing tight]
lappend out {*}$table
lappend out ""
lappend out "Worst paths, one per endpoint (delay is the data arrival time, depth the cells between the ends)"
lappend out [format "%-18s %s %9s %9s %5s  %s" run "#" slack_ps delay_ps depth "start -> end"]
lappend out {*}$paths
lappend out ""
lappend out "Worst path families among the tight endpoints (registers without bit indices)"
lappend out [format "%-18s %s %9s %9s  %s" run "#" slack_ps endpoints "start -> end"]
lappend out {*}$families
if {[llength $port_paths] > 0} {
  lappend out ""
  lappend out "Port-to-port paths, 512 ps outside on each side (the budget is what is left of the period)"
  lappend out [format "%-18s %-6s %9s %9s %9s  %s" run path slack_ps delay_ps budget_ps "start -> end"]
  lappend out {*}$port_paths
}

set fh [open [file join $dir summary.txt] w]
puts $fh [join $out "\n"]
close $fh
puts [join $out "\n"]
puts ""

if {[llength $missing] > 0} {
  puts "FAIL synth: [join $missing {, }]"
  exit 1
}
if {[llength $failing_runs] > 0} {
  puts "FAIL synth: timing not met in [join $failing_runs {, }]"
  exit 1
}
puts "PASS synth"
