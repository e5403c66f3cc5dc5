// Gate-level reset check: control outputs known after reset, from unknown flops
`timescale 1ns / 1ps
module otoe_gate_reset_tb;

  // The netlist is synthesized at SESSIONS=8 TEMPLATES=256
  localparam SID_W = 3;
  localparam TPL_W = 8;
  localparam RESET_CYCLES = 4;
  localparam CHECK_CYCLES = 2000;
  localparam CONTROLS = 18;

  reg clk;
  reg rst;

  wire [63:0] m_axis_tx_tdata;
  wire [7:0] m_axis_tx_tkeep;
  wire m_axis_tx_tvalid;
  wire m_axis_tx_tlast;
  wire m_axis_tx_tuser;
  wire s_axis_rx_tready;
  wire s_trig_accept;
  wire [3:0] s_trig_reason;
  wire [3:0] s_trig_tag;
  wire m_outcome_valid;
  wire [3:0] m_outcome_tag;
  wire [3:0] m_outcome_status;
  wire [31:0] m_outcome_seq;
  wire [SID_W-1:0] m_outcome_session;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_axi_awvalid;
  wire [3:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire [3:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire irq;

  // Idle inputs: no traffic, every sink ready
  otoe_top u_dut (
      .clk              (clk),
      .rst              (rst),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (1'b1),
      .m_axis_tx_tlast  (m_axis_tx_tlast),
      .m_axis_tx_tuser  (m_axis_tx_tuser),
      .s_axis_rx_tdata  (64'd0),
      .s_axis_rx_tkeep  (8'd0),
      .s_axis_rx_tvalid (1'b0),
      .s_axis_rx_tready (s_axis_rx_tready),
      .s_axis_rx_tlast  (1'b0),
      .s_axis_rx_tuser  (1'b0),
      .s_trig_valid     (1'b0),
      .s_trig_session   ({SID_W{1'b0}}),
      .s_trig_template  ({TPL_W{1'b0}}),
      .s_trig_accept    (s_trig_accept),
      .s_trig_reason    (s_trig_reason),
      .s_trig_tag       (s_trig_tag),
      .s_late_valid     (1'b0),
      .s_late_tag       (4'd0),
      .s_late_index     (2'd0),
      .s_late_data      (64'd0),
      .s_decide_valid   (1'b0),
      .s_decide_tag     (4'd0),
      .s_decide_commit  (1'b0),
      .m_outcome_valid  (m_outcome_valid),
      .m_outcome_tag    (m_outcome_tag),
      .m_outcome_status (m_outcome_status),
      .m_outcome_seq    (m_outcome_seq),
      .m_outcome_session(m_outcome_session),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (16'd0),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (16'd0),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b1),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b1),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (4'd0),
      .m_axi_bresp      (2'd0),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (1'b1),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (4'd0),
      .m_axi_rdata      (64'd0),
      .m_axi_rresp      (2'd0),
      .m_axi_rlast      (1'b0),
      .irq              (irq)
  );

  // Control outputs, in the order of the names below
  wire [CONTROLS-1:0] controls = {
    m_axis_tx_tvalid,
    m_axis_tx_tlast,
    m_axis_tx_tuser,
    s_axis_rx_tready,
    s_trig_accept,
    m_outcome_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  reg [8*CONTROLS*20-1:0] names;
  integer cycle;
  integer bit_index;
  integer unknown;

  initial begin
    names = {
      "m_axis_tx_tvalid    ",
      "m_axis_tx_tlast     ",
      "m_axis_tx_tuser     ",
      "s_axis_rx_tready    ",
      "s_trig_accept       ",
      "m_outcome_valid     ",
      "s_axil_awready      ",
      "s_axil_wready       ",
      "s_axil_bvalid       ",
      "s_axil_arready      ",
      "s_axil_rvalid       ",
      "m_axi_awvalid       ",
      "m_axi_wvalid        ",
      "m_axi_wlast         ",
      "m_axi_bready        ",
      "m_axi_arvalid       ",
      "m_axi_rready        ",
      "irq                 "
    };
  end

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // Reset as the testbench gives it, then every control output is sampled
  // before each rising edge
  initial begin
    unknown = 0;
    rst = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1 rst = 1'b0;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (bit_index = 0; bit_index < CONTROLS; bit_index = bit_index + 1) begin
        if (controls[bit_index] !== 1'b0 && controls[bit_index] !== 1'b1) begin
          if (unknown < 20) begin
            $display("cycle %0d: %0s is %b", cycle, names[8*20*(bit_index+1)-1-:8*20],
                     controls[bit_index]);
          end
          unknown = unknown + 1;
        end
      end
    end
    if (unknown == 0) begin
      $display("PASS gate_reset: %0d control outputs known on each of %0d cycles after reset",
               CONTROLS, CHECK_CYCLES);
    end else begin
      $display("FAIL gate_reset: %0d unknown control output samples after reset", unknown);
    end
    $finish;
  end

endmodule
