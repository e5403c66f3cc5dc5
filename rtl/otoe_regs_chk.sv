// Register unit assertions, bound into otoe_regs
module otoe_regs_chk (
    input logic        clk,
    input logic        rst,
    input logic        init_done,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [31:0] cfg_rdata,
    input logic [31:0] irq_rdata,
    input logic [31:0] sess_rdata,
    input logic [31:0] tpl_rdata,
    input logic [31:0] cnt_rdata
);

  // Nothing is taken before the init sequence ends
  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_axil_awready && !s_axil_wready);

  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_axil_arready);

  // Address and data of a write are taken together
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (rst) s_axil_awready == s_axil_wready);

  // Responses held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));

  // One transaction of each kind outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> !s_axil_awready);

  a_one_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> !s_axil_arready);

  // The read words of the groups are ORed, so at most one may answer an address
  a_one_group :
  assert property (@(posedge clk) disable iff (rst)
      $onehot0({|cfg_rdata, |irq_rdata, |sess_rdata, |tpl_rdata, |cnt_rdata}));

endmodule
