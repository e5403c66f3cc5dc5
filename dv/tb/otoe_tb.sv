// Top-level testbench
`timescale 1ps / 1ps

module otoe_tb;
  import otoe_tb_pkg::*;

  parameter SESSIONS = 64;
  parameter CELLS = 2048;
  parameter TEMPLATES = 256;
  localparam SW = $clog2(SESSIONS);
  localparam TW = $clog2(TEMPLATES);

  logic clk = 0;
  always #1280 clk = ~clk;

  otoe_tb_if tbif (.clk(clk));

  assign tbif.m_outcome_session[7:SW] = '0;

  otoe_top #(
      .SESSIONS (SESSIONS),
      .CELLS    (CELLS),
      .TEMPLATES(TEMPLATES)
  ) dut (
      .clk              (clk),
      .rst              (tbif.rst),
      .m_axis_tx_tdata  (tbif.m_axis_tx_tdata),
      .m_axis_tx_tkeep  (tbif.m_axis_tx_tkeep),
      .m_axis_tx_tvalid (tbif.m_axis_tx_tvalid),
      .m_axis_tx_tready (tbif.m_axis_tx_tready),
      .m_axis_tx_tlast  (tbif.m_axis_tx_tlast),
      .m_axis_tx_tuser  (tbif.m_axis_tx_tuser),
      .s_axis_rx_tdata  (tbif.s_axis_rx_tdata),
      .s_axis_rx_tkeep  (tbif.s_axis_rx_tkeep),
      .s_axis_rx_tvalid (tbif.s_axis_rx_tvalid),
      .s_axis_rx_tready (tbif.s_axis_rx_tready),
      .s_axis_rx_tlast  (tbif.s_axis_rx_tlast),
      .s_axis_rx_tuser  (tbif.s_axis_rx_tuser),
      .s_trig_valid     (tbif.s_trig_valid),
      .s_trig_session   (tbif.s_trig_session[SW-1:0]),
      .s_trig_template  (tbif.s_trig_template[TW-1:0]),
      .s_trig_accept    (tbif.s_trig_accept),
      .s_trig_reason    (tbif.s_trig_reason),
      .s_trig_tag       (tbif.s_trig_tag),
      .s_late_valid     (tbif.s_late_valid),
      .s_late_tag       (tbif.s_late_tag),
      .s_late_index     (tbif.s_late_index),
      .s_late_data      (tbif.s_late_data),
      .s_decide_valid   (tbif.s_decide_valid),
      .s_decide_tag     (tbif.s_decide_tag),
      .s_decide_commit  (tbif.s_decide_commit),
      .m_outcome_valid  (tbif.m_outcome_valid),
      .m_outcome_tag    (tbif.m_outcome_tag),
      .m_outcome_status (tbif.m_outcome_status),
      .m_outcome_seq    (tbif.m_outcome_seq),
      .m_outcome_session(tbif.m_outcome_session[SW-1:0]),
      .s_axil_awvalid   (tbif.s_axil_awvalid),
      .s_axil_awready   (tbif.s_axil_awready),
      .s_axil_awaddr    (tbif.s_axil_awaddr),
      .s_axil_awprot    (tbif.s_axil_awprot),
      .s_axil_wvalid    (tbif.s_axil_wvalid),
      .s_axil_wready    (tbif.s_axil_wready),
      .s_axil_wdata     (tbif.s_axil_wdata),
      .s_axil_wstrb     (tbif.s_axil_wstrb),
      .s_axil_bvalid    (tbif.s_axil_bvalid),
      .s_axil_bready    (tbif.s_axil_bready),
      .s_axil_bresp     (tbif.s_axil_bresp),
      .s_axil_arvalid   (tbif.s_axil_arvalid),
      .s_axil_arready   (tbif.s_axil_arready),
      .s_axil_araddr    (tbif.s_axil_araddr),
      .s_axil_arprot    (tbif.s_axil_arprot),
      .s_axil_rvalid    (tbif.s_axil_rvalid),
      .s_axil_rready    (tbif.s_axil_rready),
      .s_axil_rdata     (tbif.s_axil_rdata),
      .s_axil_rresp     (tbif.s_axil_rresp),
      .m_axi_awvalid    (tbif.m_axi_awvalid),
      .m_axi_awready    (tbif.m_axi_awready),
      .m_axi_awid       (tbif.m_axi_awid),
      .m_axi_awaddr     (tbif.m_axi_awaddr),
      .m_axi_awlen      (tbif.m_axi_awlen),
      .m_axi_awsize     (tbif.m_axi_awsize),
      .m_axi_awburst    (tbif.m_axi_awburst),
      .m_axi_awlock     (tbif.m_axi_awlock),
      .m_axi_awcache    (tbif.m_axi_awcache),
      .m_axi_awprot     (tbif.m_axi_awprot),
      .m_axi_wvalid     (tbif.m_axi_wvalid),
      .m_axi_wready     (tbif.m_axi_wready),
      .m_axi_wdata      (tbif.m_axi_wdata),
      .m_axi_wstrb      (tbif.m_axi_wstrb),
      .m_axi_wlast      (tbif.m_axi_wlast),
      .m_axi_bvalid     (tbif.m_axi_bvalid),
      .m_axi_bready     (tbif.m_axi_bready),
      .m_axi_bid        (tbif.m_axi_bid),
      .m_axi_bresp      (tbif.m_axi_bresp),
      .m_axi_arvalid    (tbif.m_axi_arvalid),
      .m_axi_arready    (tbif.m_axi_arready),
      .m_axi_arid       (tbif.m_axi_arid),
      .m_axi_araddr     (tbif.m_axi_araddr),
      .m_axi_arlen      (tbif.m_axi_arlen),
      .m_axi_arsize     (tbif.m_axi_arsize),
      .m_axi_arburst    (tbif.m_axi_arburst),
      .m_axi_arlock     (tbif.m_axi_arlock),
      .m_axi_arcache    (tbif.m_axi_arcache),
      .m_axi_arprot     (tbif.m_axi_arprot),
      .m_axi_rvalid     (tbif.m_axi_rvalid),
      .m_axi_rready     (tbif.m_axi_rready),
      .m_axi_rid        (tbif.m_axi_rid),
      .m_axi_rdata      (tbif.m_axi_rdata),
      .m_axi_rresp      (tbif.m_axi_rresp),
      .m_axi_rlast      (tbif.m_axi_rlast),
      .irq              (tbif.irq)
  );

  otoe_env env;
  string   test_name = "e2e_basic";
  longint  seed = 1;
  longint  max_cycles = 200000;
  string   pcap_name = "";
  bit      finished = 0;
  bit      test_go = 0;
  bit      test_known = 0;

  always @(posedge clk) if (env != null) env.step();

  // watchdog
  always @(posedge clk)
    if (env != null && env.cycle > max_cycles && !finished) begin
      finished = 1;
      $display("FAIL %s: watchdog at cycle %0d (%s)", test_name, env.cycle,
               otoe_log::errors ? otoe_log::first_error : "no error before");
      $fatal(1);
    end

  `include "otoe_tb_tasks.svh"
  `include "otoe_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAXCYC=%d", max_cycles));
    void'($value$plusargs("PCAP=%s", pcap_name));
    if ($test$plusargs("VERBOSE")) otoe_log::verbose = 1;
    env = new(tbif, 64'(seed) * 64'd1000003);
    if (pcap_name != "") env.pcap.open(pcap_name);
    idle_inputs();
    tbif.rst = 1'b1;
    test_go = 1;
    #1;
    if (!test_known) begin
      fail_now($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end
endmodule
