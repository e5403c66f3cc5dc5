// Template command assertions, bound into otoe_regs_tpl
module otoe_regs_tpl_chk #(
    parameter int TEMPLATES = 256
) (
    clk,
    rst,
    tpl_busy,
    tw_valid,
    td_valid,
    td_data,
    tpl_sel_reg,
    tpl_valid_reg,
    tpl_desc_ok
);

  `include "otoe_defs.vh"

  localparam int TPL_W = $clog2(TEMPLATES);

  input logic clk;
  input logic rst;
  input logic tpl_busy;
  input logic tw_valid;
  input logic td_valid;
  input logic [TDESC_W-1:0] td_data;
  input logic [TPL_W-1:0] tpl_sel_reg;
  input logic [TEMPLATES-1:0] tpl_valid_reg;
  input logic tpl_desc_ok;

  logic sel_valid;
  assign sel_valid = tpl_valid_reg[tpl_sel_reg];

  // One command at a time, and none while the store sums a template
  a_tw_td_apart :
  assert property (@(posedge clk) disable iff (rst) !(tw_valid && td_valid));

  a_tw_idle :
  assert property (@(posedge clk) disable iff (rst) tw_valid |-> $past(!tpl_busy));

  a_td_idle :
  assert property (@(posedge clk) disable iff (rst) td_valid |-> $past(!tpl_busy));

  // A valid template is never written, and only a checked descriptor is sent
  a_tw_free :
  assert property (@(posedge clk) disable iff (rst) tw_valid |-> !$past(sel_valid));

  a_td_checked :
  assert property (@(posedge clk) disable iff (rst)
      td_valid && td_data[TD_VALID] |-> $past(tpl_desc_ok) && sel_valid);

endmodule
