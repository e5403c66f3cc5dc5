# Hold repair with the platform's hold cells and a larger buffer allowance
#
# Sourced by the flow before clock tree synthesis and before global routing
# (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL) for the units that syn/pnr.mk names.
# Every repair_timing call of the stage then
#   - may use the delay cells HB1xp67 to HB4xp67, which the platform's
#     dont-use list hides with every other "xp" cell; HB4xp67 gives about
#     70 ps at the slow corner for 0.10 um2 where BUFx2 gives about 25 ps for
#     0.07 um2, and
#   - may insert hold buffers up to PNR_HOLD_BUFFER_PERCENT of the instances,
#     where the flow stops at 20% with an error.
# The hold cells are dont-use again once the call returns, so no other step
# (synthesis, repair_design, the clock tree) uses them. Setup and hold margins,
# the clock, the constraints and the corners are those of the flow.

if {![info exists ::env(PNR_HOLD_BUFFER_PERCENT)]} {
  error "hold_repair.tcl: PNR_HOLD_BUFFER_PERCENT is not set"
}

if {[info procs otoe_flow_repair_timing] eq ""} {
  rename repair_timing otoe_flow_repair_timing

  proc repair_timing {args} {
    set cells [get_lib_cells {*/HB1xp67_ASAP7_75t_R */HB2xp67_ASAP7_75t_R
                              */HB3xp67_ASAP7_75t_R */HB4xp67_ASAP7_75t_R}]
    if {[llength $cells] == 0} {
      error "hold_repair.tcl: no hold cell HB*xp67 in the libraries"
    }
    unset_dont_use $cells
    set status [catch {
      otoe_flow_repair_timing {*}$args \
        -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)
    } result options]
    set_dont_use $cells
    return -options $options $result
  }
}
