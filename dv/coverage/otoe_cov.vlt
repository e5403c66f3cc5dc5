`verilator_config
// Coverage of the RTL only: testbench, cover modules and checkers are left out
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
