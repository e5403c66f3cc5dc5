// Four-tuple check of session commits, where a copy of another session's tuple is
// refused, and the FW2_TICKS register
module tb_regs_dup;

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  localparam int SESSIONS = 64;
  localparam int TEMPLATES = 256;
  localparam int SID_W = $clog2(SESSIONS);
  localparam int TPL_W = $clog2(TEMPLATES);

  localparam logic [15:0] A_FW2_TICKS = 16'h004C;
  localparam logic [15:0] A_IRQ_CAUSE = 16'h0050;
  localparam logic [15:0] A_SESS_SEL = 16'h0100;
  localparam logic [15:0] A_SESS_CMD = 16'h0104;
  localparam logic [15:0] A_SESS_LOCAL_PORT = 16'h0108;
  localparam logic [15:0] A_SESS_REMOTE_PORT = 16'h010C;
  localparam logic [15:0] A_SESS_REMOTE_IP = 16'h0110;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic init_done = '0;
  logic s_axil_awvalid = '0;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = '0;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = '0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = '0;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = '0;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [47:0] cfg_port_mac;
  logic [31:0] cfg_port_ip;
  logic cfg_vlan_en;
  logic [11:0] cfg_vlan_id;
  logic [2:0] cfg_vlan_pcp;
  logic [31:0] cfg_rcv_wnd;
  logic [3:0] cfg_rcv_wscale;
  logic [31:0] cfg_ts_tick;
  logic ts_preset_valid;
  logic [TS_W-1:0] ts_preset_value;
  logic [TS_W-1:0] ts_now = '0;
  logic [23:0] cfg_rto_min;
  logic [23:0] cfg_rto_max;
  logic [23:0] cfg_rto_init;
  logic [15:0] cfg_dack_ticks;
  logic [31:0] cfg_keep_ticks;
  logic [31:0] cfg_tw_ticks;
  logic [3:0] cfg_syn_retries;
  logic [3:0] cfg_keep_probes;
  logic [3:0] cfg_rto_limit;
  logic [29:0] cfg_fw2_ticks;
  logic [63:0] cfg_sq_base;
  logic [3:0] cfg_sq_size_log2;
  logic [15:0] cfg_sq_pi;
  logic sq_doorbell;
  logic [63:0] cfg_rq_base;
  logic [4:0] cfg_rq_size_log2;
  logic [31:0] cfg_rq_ci;
  logic [1:0] cfg_dma_en;
  logic [15:0] cfg_irq_mod_count;
  logic [31:0] cfg_irq_mod_time;
  logic [15:0] dma_sq_ci = '0;
  logic [31:0] dma_rq_pi = '0;
  logic [7:0] dma_status = '0;
  logic [IRQ_W-1:0] irq_event = '0;
  logic irq;
  logic preg_valid;
  logic preg_ready;
  logic [SID_W-1:0] preg_session;
  logic [ROP_W-1:0] preg_op;
  logic [SCFG_W-1:0] preg_cfg;
  logic presp_valid = '0;
  logic presp_ok = '0;
  logic [REC_W-1:0] presp_rec = '0;
  logic scfg_valid;
  logic [SID_W-1:0] scfg_session;
  logic [SCFG_W-1:0] scfg_data;
  logic tw_valid;
  logic [TPL_W-1:0] tw_template;
  logic [1:0] tw_word;
  logic [WORD256_W-1:0] tw_data;
  logic td_valid;
  logic [TPL_W-1:0] td_template;
  logic [TDESC_W-1:0] td_data;
  logic tpl_busy = '0;
  logic [CNT_RXP_W-1:0] cnt_rxp = '0;
  logic [CNT_RXD_W-1:0] cnt_rxd = '0;
  logic [CNT_FP_W-1:0] cnt_fp = '0;
  logic [CNT_DMA_W-1:0] cnt_dma = '0;
  logic cnt_evq_drop = 1'b0;
  logic [CNT_LR_W-1:0] cnt_lr = '0;

  otoe_regs #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES)
  ) dut (.*);

  // Pipeline stand-in: every session is CLOSED, so every request is answered OK
  int requests = 0;
  int answer_in = 0;
  assign preg_ready = 1'b1;
  always @(posedge clk) begin
    presp_valid <= 1'b0;
    if (preg_valid && preg_ready) begin
      requests++;
      answer_in = 4;
    end else if (answer_in > 0) begin
      answer_in--;
      if (answer_in == 0) begin
        presp_valid <= 1'b1;
        presp_ok <= 1'b1;
      end
    end
  end

  task automatic reg_wr(logic [15:0] addr, logic [31:0] data);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic reg_rd(logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    s_axil_rready = 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    @(negedge clk);
  endtask

  int errors = 0;
  int checks = 0;

  task automatic commit(int session, logic [15:0] lport, logic [15:0] rport, logic [31:0] rip,
                        bit want_refused, bit want_dup, string what);
    logic [31:0] v;
    int earlier = requests;
    reg_wr(A_SESS_SEL, 32'(session));
    reg_wr(A_SESS_LOCAL_PORT, {16'd0, lport});
    reg_wr(A_SESS_REMOTE_PORT, {16'd0, rport});
    reg_wr(A_SESS_REMOTE_IP, rip);
    reg_wr(A_SESS_CMD, 32'd1);
    do reg_rd(A_SESS_CMD, v); while (v[0]);
    checks++;
    if (v[1] !== want_refused || v[2] !== want_dup) begin
      errors++;
      $display("ERROR %s: SESS_CMD %h, expected refused %0d duplicate %0d", what, v, want_refused,
               want_dup);
    end
    checks++;
    if ((requests - earlier) != (want_dup ? 0 : 1)) begin
      errors++;
      $display("ERROR %s: %0d pipeline requests", what, requests - earlier);
    end
  endtask

  initial begin
    logic [31:0] v;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    init_done = 1'b1;
    repeat (4) @(negedge clk);

    commit(0, 16'd1000, 16'd2000, 32'h0A00_0001, 0, 0, "first session");
    commit(1, 16'd1000, 16'd2000, 32'h0A00_0001, 1, 1, "same tuple on session 1");
    reg_rd(A_IRQ_CAUSE, v);
    checks++;
    if (!v[IRQ_CFG_ERROR]) begin
      errors++;
      $display("ERROR CFG_ERROR cause not set by a duplicate: %h", v);
    end
    commit(1, 16'd1000, 16'd2001, 32'h0A00_0001, 0, 0, "other remote port");
    commit(2, 16'd1001, 16'd2000, 32'h0A00_0001, 0, 0, "other local port");
    commit(3, 16'd1000, 16'd2000, 32'h0A00_0002, 0, 0, "other remote address");
    commit(0, 16'd1000, 16'd2000, 32'h0A00_0001, 0, 0, "own tuple again");
    commit(4, 16'd1000, 16'd2001, 32'h0A00_0001, 1, 1, "tuple of session 1");
    commit(1, 16'd3000, 16'd4000, 32'h0A00_0001, 0, 0, "session 1 moves");
    commit(4, 16'd1000, 16'd2001, 32'h0A00_0001, 0, 0, "old tuple of session 1 is free");

    // Sessions never committed have no four-tuple, so zeros are free
    commit(5, 16'd0, 16'd0, 32'h0000_0000, 0, 0, "zero tuple");
    commit(6, 16'd0, 16'd0, 32'h0000_0000, 1, 1, "zero tuple of session 5");

    // FW2_TICKS: reset value 0, 30 bits, straight to the pipeline
    reg_rd(A_FW2_TICKS, v);
    checks++;
    if (v !== 32'd0 || cfg_fw2_ticks !== 30'd0) begin
      errors++;
      $display("ERROR FW2_TICKS after reset: %h, output %h", v, cfg_fw2_ticks);
    end
    reg_wr(A_FW2_TICKS, 32'hFFFF_FFFF);
    reg_rd(A_FW2_TICKS, v);
    checks++;
    if (v !== 32'h3FFF_FFFF || cfg_fw2_ticks !== 30'h3FFF_FFFF) begin
      errors++;
      $display("ERROR FW2_TICKS after writing all ones: %h, output %h", v, cfg_fw2_ticks);
    end

    if (errors == 0) $display("PASS regs_dup: %0d checks", checks);
    else $display("FAIL regs_dup: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
