// Session command assertions, bound into otoe_regs_sess
module otoe_regs_sess_chk (
    clk,
    rst,
    preg_valid,
    preg_ready,
    preg_op,
    presp_valid,
    presp_ok,
    scfg_valid,
    sess_busy_reg,
    check_reg,
    dup_refused
);

  `include "otoe_defs.vh"

  input logic clk;
  input logic rst;
  input logic preg_valid;
  input logic preg_ready;
  input logic [ROP_W-1:0] preg_op;
  input logic presp_valid;
  input logic presp_ok;
  input logic scfg_valid;
  input logic sess_busy_reg;
  input logic [1:0] check_reg;
  input logic dup_refused;

  // Pipeline request held until taken, and answered only while busy
  a_preg_hold :
  assert property (@(posedge clk) disable iff (rst) preg_valid && !preg_ready |=> preg_valid);

  a_preg_busy :
  assert property (@(posedge clk) disable iff (rst) preg_valid |-> sess_busy_reg);

  a_presp_busy :
  assert property (@(posedge clk) disable iff (rst) presp_valid |-> sess_busy_reg);

  a_presp_done :
  assert property (@(posedge clk) disable iff (rst) presp_valid |=> !sess_busy_reg);

  // No request leaves during the four-tuple check, nor after a duplicate
  a_check_quiet :
  assert property (@(posedge clk) disable iff (rst) check_reg != 2'd0 |-> sess_busy_reg && !preg_valid);

  a_dup_dropped :
  assert property (@(posedge clk) disable iff (rst) dup_refused |=> !preg_valid && !sess_busy_reg);

  // Only an accepted commit is broadcast
  a_scfg_accepted :
  assert property (@(posedge clk) disable iff (rst)
      scfg_valid |-> $past(presp_valid && presp_ok && preg_op == ROP_CONFIG));

endmodule
