# Table of the layout runs: tclsh report.tcl PNR_DIR UNIT...
# A run whose report is missing, incomplete or unreadable fails the table.
package require json

lassign $argv pnr_dir
set units [lrange $argv 1 end]
set failed 0

proc read_file {path} {
  set fh [open $path r]
  set text [read $fh]
  close $fh
  return $text
}

proc metric {metrics key path} {
  if {![dict exists $metrics $key]} {
    error "no $key in $path"
  }
  return [dict get $metrics $key]
}

proc unit_row {pnr_dir unit} {
  set logs $pnr_dir/$unit/logs/asap7/$unit/base
  set reports $pnr_dir/$unit/reports/asap7/$unit/base

  set path $logs/5_2_route.json
  set route [json::json2dict [read_file $path]]
  set drc [metric $route detailedroute__route__drc_errors $path]

  # Slack at each corner and unrouted nets
  set path $reports/otoe_signoff.txt
  set complete 0
  foreach line [split [read_file $path] "\n"] {
    if {[regexp {^slack (\w+) (setup|hold) (-?[\d.]+)$} $line -> corner check value]} {
      set slack($corner,$check) $value
    } elseif {[regexp {^(cells|macros|unrouted_nets|unconstrained) (\d+)$} $line -> key value]} {
      set figure($key) $value
    } elseif {[regexp {^(cell_area_um2|macro_area_um2|core_area_um2) ([\d.]+)$} $line -> key value]} {
      set figure($key) $value
    } elseif {$line eq "end"} {
      set complete 1
    } elseif {![regexp {^(path|unconstrained_pin) } $line] && $line ne ""} {
      error "cannot parse '$line' in $path"
    }
  }
  foreach key {cells macros unrouted_nets unconstrained cell_area_um2 macro_area_um2 core_area_um2} {
    if {!$complete || ![info exists figure($key)]} {
      error "$path is incomplete"
    }
  }
  set area [expr {$figure(cell_area_um2) + $figure(macro_area_um2)}]
  set util [expr {100.0 * $area / $figure(core_area_um2)}]
  set unrouted $figure(unrouted_nets)
  set row [list $unit [format %.0f $area] $figure(cells) $figure(macros) [format %.1f $util]]
  foreach corner {WC BC} {
    foreach check {setup hold} {
      if {![info exists slack($corner,$check)]} {
        error "no $check slack at $corner in $path"
      }
      lappend row [format %.0f $slack($corner,$check)]
    }
  }
  lappend row $drc $unrouted $figure(unconstrained)
  set pass [expr {$drc == 0 && $unrouted == 0 && $figure(unconstrained) == 0 &&
                  $slack(WC,setup) >= 0 && $slack(WC,hold) >= 0 &&
                  $slack(BC,setup) >= 0 && $slack(BC,hold) >= 0}]
  lappend row [expr {$pass ? "pass" : "FAIL"}]
  return $row
}

set format "%-18s %10s %8s %6s %6s %9s %8s %9s %8s %5s %8s %8s %s"
puts [format $format unit area_um2 cells macros util% wc_setup wc_hold bc_setup bc_hold drc unrouted no_delay result]
foreach unit $units {
  if {[catch {unit_row $pnr_dir $unit} row]} {
    puts [format "%-18s error: %s" $unit $row]
    set failed 1
    continue
  }
  puts [format $format {*}$row]
  if {[lindex $row end] ne "pass"} {
    set failed 1
  }
}
puts "area of logic cells and macros in um2, utilisation of the core, slack in ps after detailed routing,"
puts "no_delay counts the ports without an input or output delay and other unconstrained endpoints"
exit $failed
