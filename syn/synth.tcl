# Yosys mapping of one unit or the top to ASAP7 with the RAM wrappers kept as black boxes
yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set seq_lib $::env(SYNTH_SEQ_LIB)
set libs $::env(SYNTH_LIBS)
set period $::env(SYNTH_PERIOD_PS)

# File list
set files {}
set fh [open rtl/otoe.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend files $line
}
close $fh

set param_args {}
foreach param $::env(SYNTH_PARAMS) {
  lappend param_args -G $param
}

# Cell definitions for the checks
foreach lib $libs {
  read_liberty -lib $lib
}

read_slang -Irtl --best-effort-hierarchy --top $top {*}$param_args {*}$files
hierarchy -check -top $top

# RAM wrappers
# Every wrapper instance is its own module after elaboration. We rename them to
# plain names, empty them and hand their pins to the timing run as a generated
# liberty cell, so no RAM is built from flops and its pins are path ends.
set ram_mods [lsearch -all -inline [tee -q -s result.string select -list-mod *] otoe_ram_*]
set ram_index 0
set ram_names {}
foreach mod $ram_mods {
  set name [format "otoe_rambb_%d" $ram_index]
  incr ram_index
  chtype -map $mod $name
  yosys rename $mod $name
  lappend ram_names $name
}
if {[llength $ram_names] > 0} {
  blackbox {*}$ram_names
  select {*}[lmap name $ram_names {string cat = $name}]
  write_verilog -noattr -blackboxes -selected $out/rams_bb.v
  select -clear
}

# Timing model of the RAM pins
# The figures come from the ASAP7 fakeram macros, 218 ps from clk to rdata and
# 50 ps of setup on every input.
proc write_ram_liberty {verilog_file liberty_file} {
  set modules {}
  set widths {}
  if {[file exists $verilog_file]} {
    set fh [open $verilog_file r]
    set text [read $fh]
    close $fh
    foreach line [split $text "\n"] {
      if {[regexp {^module\s+(\w+)} $line -> name]} {
        set module $name
        lappend modules $module
        dict set pins $module {}
      } elseif {[regexp {^\s*(input|output)\s+(\[(\d+):0\]\s+)?(\w+);} $line -> dir - msb pin]} {
        set width [expr {$msb eq "" ? 0 : $msb + 1}]
        dict lappend pins $module [list $dir $width $pin]
        if {$width > 0 && [lsearch $widths $width] < 0} {
          lappend widths $width
        }
      }
    }
  }

  set fh [open $liberty_file w]
  puts $fh "library (otoe_rambb) \{"
  puts $fh "  delay_model : table_lookup;"
  puts $fh "  time_unit : \"1ps\";"
  puts $fh "  voltage_unit : \"1V\";"
  puts $fh "  current_unit : \"1mA\";"
  puts $fh "  pulling_resistance_unit : \"1kohm\";"
  puts $fh "  capacitive_load_unit (1, ff);"
  puts $fh "  nom_voltage : 0.63;"
  puts $fh "  nom_temperature : 100;"
  puts $fh "  nom_process : 1;"
  foreach width $widths {
    set msb [expr {$width - 1}]
    puts $fh "  type (bus_$width) \{"
    puts $fh "    base_type : array;"
    puts $fh "    data_type : bit;"
    puts $fh "    bit_width : $width;"
    puts $fh "    bit_from : $msb;"
    puts $fh "    bit_to : 0;"
    puts $fh "    downto : true;"
    puts $fh "  \}"
  }
  foreach module $modules {
    puts $fh "  cell ($module) \{"
    puts $fh "    area : 0;"
    puts $fh "    dont_use : true;"
    foreach pin [dict get $pins $module] {
      lassign $pin dir width name
      if {$width > 0} {
        puts $fh "    bus ($name) \{"
        puts $fh "      bus_type : bus_$width;"
      } else {
        puts $fh "    pin ($name) \{"
      }
      puts $fh "      direction : $dir;"
      if {$name eq "clk"} {
        puts $fh "      clock : true;"
        puts $fh "      capacitance : 5;"
      } elseif {$dir eq "input"} {
        puts $fh "      capacitance : 5;"
        puts $fh "      timing () \{"
        puts $fh "        related_pin : \"clk\";"
        puts $fh "        timing_type : setup_rising;"
        puts $fh "        rise_constraint (scalar) \{ values (\"50\"); \}"
        puts $fh "        fall_constraint (scalar) \{ values (\"50\"); \}"
        puts $fh "      \}"
      } else {
        puts $fh "      timing () \{"
        puts $fh "        related_pin : \"clk\";"
        puts $fh "        timing_type : rising_edge;"
        puts $fh "        cell_rise (scalar) \{ values (\"218\"); \}"
        puts $fh "        cell_fall (scalar) \{ values (\"218\"); \}"
        puts $fh "        rise_transition (scalar) \{ values (\"9\"); \}"
        puts $fh "        fall_transition (scalar) \{ values (\"9\"); \}"
        puts $fh "      \}"
      }
      puts $fh "    \}"
    }
    puts $fh "  \}"
  }
  puts $fh "\}"
  close $fh
}

write_ram_liberty $out/rams_bb.v $out/rams.lib

# Units kept as modules, for the gate-level simulation only
# Verilator then builds one unit at a time instead of the flat top, whose build
# passed 6.5 GB. The units are renamed to their plain module names.
if {[info exists ::env(SYNTH_KEEP_UNITS)] && $::env(SYNTH_KEEP_UNITS) eq "1"} {
  foreach mod [tee -q -s result.string select -list-mod *] {
    if {[regexp "^(otoe_\\w+)\\\$${top}\\.u_\\w+\$" $mod -> name]} {
      chtype -map $mod $name
      yosys rename $mod $name
      setattr -mod -set keep_hierarchy 1 $name
    }
  }
}

# Generic synthesis
# Carry chains are mapped as Kogge-Stone prefix trees, as in the layout flow.
synth -top $top -flatten -extra-map +/choices/kogge-stone.v
opt -purge

# Technology mapping
set dont_use {}
foreach cell $::env(SYNTH_DONT_USE) {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

set fh [open $out/abc.constr w]
puts $fh "set_driving_cell $::env(SYNTH_DRIVER_CELL)"
puts $fh "set_load $::env(SYNTH_LOAD)"
close $fh

dfflibmap -liberty $seq_lib {*}$dont_use
opt
abc -D $period -constr $out/abc.constr {*}$lib_args {*}$dont_use
opt_clean -purge

# Ties and names
setundef -zero
hilomap -singleton -hicell {*}$::env(SYNTH_TIEHI) -locell {*}$::env(SYNTH_TIELO)
insbuf -buf {*}$::env(SYNTH_BUF)

# Flops take the name of the register they hold, for the path reports
autoname t:DFF* t:ASYNC_DFF*
opt_clean -purge
check -assert

tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
