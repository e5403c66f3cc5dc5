// Template chunk read assertions
module otoe_fp_reader_chk #(
    parameter TEMPLATES = 256
) (
    input wire                         clk,
    input wire                         rst,
    input wire [                  1:0] occ,
    input wire [2*$clog2(TEMPLATES)-1:0] slot_template,
    input wire                         act_valid,
    input wire                         act_slot,
    input wire                         rd_en,
    input wire [$clog2(TEMPLATES)+1:0] rd_addr,
    input wire                         tpl_we,
    input wire [$clog2(TEMPLATES)+1:0] tpl_waddr,
    input wire                         eng_read
);

  localparam TPL_W = $clog2(TEMPLATES);

  wire [TPL_W-1:0] act_template = slot_template[act_slot*TPL_W+:TPL_W];
  wire [TPL_W-1:0] write_template = tpl_waddr[TPL_W+1:2];
  wire hold_0 = occ[0] && slot_template[0+:TPL_W] == write_template;
  wire hold_1 = occ[1] && slot_template[TPL_W+:TPL_W] == write_template;

  // Beat reads come from the frame being loaded
  a_read_act :
  assert property (@(posedge clk) disable iff (rst)
      rd_en |-> act_valid && occ[act_slot] && rd_addr[TPL_W+1:2] == act_template);

  // A template that a slot holds is never written
  a_write_held :
  assert property (@(posedge clk) disable iff (rst) tpl_we |-> !hold_0 && !hold_1);

  // Beat reads are never delayed by the engine
  a_read_first :
  assert property (@(posedge clk) disable iff (rst) !(rd_en && eng_read));

endmodule
