// Session staging and commands of otoe_regs
//
// The session fields are staged here and a command captures them into the
// pipeline request. A commit first looks up its four-tuple in our own copy of
// the receive CAM for CHECK_CYCLES cycles and is refused on a hit of another
// session. An accepted commit is broadcast on scfg_*, and a read fills the
// status words from the record the pipeline answers with.
module otoe_regs_sess (
    clk,
    rst,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
    preg_valid,
    preg_ready,
    preg_session,
    preg_op,
    preg_cfg,
    presp_valid,
    presp_ok,
    presp_rec,
    scfg_valid,
    scfg_session,
    scfg_data,
    dup_refused,
    commit_refused
);

  parameter SESSIONS = 64;

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);

  // Register addresses
  localparam A_SESS_SEL = 16'h0100;
  localparam A_SESS_CMD = 16'h0104;
  localparam A_SESS_LOCAL_PORT = 16'h0108;
  localparam A_SESS_REMOTE_PORT = 16'h010C;
  localparam A_SESS_REMOTE_IP = 16'h0110;
  localparam A_SESS_NH_MAC_LO = 16'h0114;
  localparam A_SESS_NH_MAC_HI = 16'h0118;
  localparam A_SESS_MSS = 16'h011C;
  localparam A_SESS_OPT = 16'h0120;
  localparam A_SESS_FRAMING = 16'h0124;
  localparam A_SESS_TBUCKET = 16'h0128;
  localparam A_SESS_QUOTA = 16'h012C;
  localparam A_SESS_ST_BASE = 16'h0140;
  localparam A_SESS_ST_DUP_ACKS = 16'h0168;

  // Command codes
  localparam SESS_CMD_COMMIT = 32'd1;
  localparam SESS_CMD_READ = 32'd2;

  localparam CHECK_CYCLES = 2'd3;

  input wire clk;
  input wire rst;
  input wire write_en;
  input wire [AXIL_ADDR_W-1:0] write_addr;
  input wire [31:0] write_data;
  input wire [AXIL_ADDR_W-1:0] read_addr;
  output reg [31:0] read_data;

  output wire preg_valid;
  input wire preg_ready;
  output wire [SID_W-1:0] preg_session;
  output wire [ROP_W-1:0] preg_op;
  output wire [SCFG_W-1:0] preg_cfg;
  input wire presp_valid;
  input wire presp_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the status fields of the record are shown
  input wire [REC_W-1:0] presp_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire scfg_valid;
  output wire [SID_W-1:0] scfg_session;
  output wire [SCFG_W-1:0] scfg_data;
  output wire dup_refused;
  output wire commit_refused;

  integer i;

  // Staged fields
  reg [SID_W-1:0] sess_sel_reg;
  reg [SID_W-1:0] sess_sel_next;
  reg [15:0] sess_local_port_reg;
  reg [15:0] sess_local_port_next;
  reg [15:0] sess_remote_port_reg;
  reg [15:0] sess_remote_port_next;
  reg [31:0] sess_remote_ip_reg;
  reg [31:0] sess_remote_ip_next;
  reg [47:0] sess_nh_mac_reg;
  reg [47:0] sess_nh_mac_next;
  reg [15:0] sess_mss_reg;
  reg [15:0] sess_mss_next;
  reg [6:0] sess_opt_reg;
  reg [6:0] sess_opt_next;
  reg [8:0] sess_framing_reg;
  reg [8:0] sess_framing_next;
  reg [23:0] sess_tbucket_reg;
  reg [23:0] sess_tbucket_next;
  reg [11:0] sess_quota_reg;
  reg [11:0] sess_quota_next;

  // Command state and pipeline request
  reg sess_busy_reg;
  reg sess_busy_next;
  reg sess_refused_reg;
  reg sess_refused_next;
  reg preg_valid_reg;
  reg preg_valid_next;
  reg [SID_W-1:0] preg_session_reg;
  reg [SID_W-1:0] preg_session_next;
  reg [ROP_W-1:0] preg_op_reg;
  reg [ROP_W-1:0] preg_op_next;
  reg [SCFG_W-1:0] preg_cfg_reg;
  reg [SCFG_W-1:0] preg_cfg_next;
  reg scfg_valid_reg;
  reg scfg_valid_next;

  // Four-tuple check
  reg [1:0] check_reg;
  reg [1:0] check_next;
  reg sess_dup_reg;
  reg sess_dup_next;
  wire dup_hit;
  wire [SID_W-1:0] dup_sid;

  // Status words
  reg [31:0] sess_status_reg[0:9];
  reg [31:0] sess_status_next[0:9];
  reg [31:0] st_dup_acks_reg;
  reg [31:0] st_dup_acks_next;

  assign dup_refused = (check_reg == 2'd1) && dup_hit && (dup_sid != preg_session_reg);
  assign commit_refused = presp_valid && sess_busy_reg && (preg_op_reg == ROP_CONFIG) && !presp_ok;

  // Staged configuration
  reg [SCFG_W-1:0] sess_cfg;

  always @* begin
    sess_cfg = {SCFG_W{1'b0}};
    sess_cfg[SCFG_LOCAL_PORT+:16] = sess_local_port_reg;
    sess_cfg[SCFG_REMOTE_PORT+:16] = sess_remote_port_reg;
    sess_cfg[SCFG_REMOTE_IP+:32] = sess_remote_ip_reg;
    sess_cfg[SCFG_NH_MAC+:48] = sess_nh_mac_reg;
    sess_cfg[SCFG_MSS+:16] = sess_mss_reg;
    sess_cfg[SCFG_OPT_TS] = sess_opt_reg[4];
    sess_cfg[SCFG_OPT_SACK] = sess_opt_reg[5];
    sess_cfg[SCFG_OPT_WS] = sess_opt_reg[6];
    sess_cfg[SCFG_FRAME_EN] = sess_framing_reg[8];
    sess_cfg[SCFG_FRAME_TPL+:TID_W] = sess_framing_reg[7:0];
    sess_cfg[SCFG_TB_PERIOD+:16] = sess_tbucket_reg[15:0];
    sess_cfg[SCFG_TB_BURST+:8] = sess_tbucket_reg[23:16];
    sess_cfg[SCFG_QUOTA+:12] = sess_quota_reg;
    sess_cfg[SCFG_VALID] = 1'b1;
  end

  // Commands, answers and staging writes
  always @* begin
    sess_sel_next = sess_sel_reg;
    sess_local_port_next = sess_local_port_reg;
    sess_remote_port_next = sess_remote_port_reg;
    sess_remote_ip_next = sess_remote_ip_reg;
    sess_nh_mac_next = sess_nh_mac_reg;
    sess_mss_next = sess_mss_reg;
    sess_opt_next = sess_opt_reg;
    sess_framing_next = sess_framing_reg;
    sess_tbucket_next = sess_tbucket_reg;
    sess_quota_next = sess_quota_reg;
    sess_busy_next = sess_busy_reg;
    sess_refused_next = sess_refused_reg;
    preg_valid_next = preg_valid_reg && !preg_ready;
    check_next = check_reg;
    sess_dup_next = sess_dup_reg;
    preg_session_next = preg_session_reg;
    preg_op_next = preg_op_reg;
    preg_cfg_next = preg_cfg_reg;
    scfg_valid_next = 1'b0;
    for (i = 0; i < 10; i = i + 1) begin
      sess_status_next[i] = sess_status_reg[i];
    end
    st_dup_acks_next = st_dup_acks_reg;

    // End of the four-tuple check: refuse here or send the commit on
    if (check_reg != 2'd0) begin
      check_next = check_reg - 2'd1;
      if (check_reg == 2'd1) begin
        sess_dup_next = dup_refused;
        if (dup_refused) begin
          sess_busy_next = 1'b0;
          sess_refused_next = 1'b1;
        end else begin
          preg_valid_next = 1'b1;
        end
      end
    end

    // Pipeline answer
    if (presp_valid && sess_busy_reg) begin
      sess_busy_next = 1'b0;
      if (preg_op_reg == ROP_CONFIG) begin
        sess_refused_next = !presp_ok;
        scfg_valid_next = presp_ok;
      end else begin
        sess_status_next[0] = {{(32 - ST_W) {1'b0}}, presp_rec[REC_STATE+:ST_W]};
        sess_status_next[1] = presp_rec[REC_SND_UNA+:32];
        sess_status_next[2] = presp_rec[REC_SND_NXT+:32];
        sess_status_next[3] = presp_rec[REC_RCV_NXT+:32];
        sess_status_next[4] = presp_rec[REC_SND_WND+:32];
        sess_status_next[5] = presp_rec[REC_CWND+:32];
        sess_status_next[6] = presp_rec[REC_CNT_TX_SEG+:32];
        sess_status_next[7] = presp_rec[REC_CNT_RX_SEG+:32];
        sess_status_next[8] = presp_rec[REC_CNT_RTX+:32];
        sess_status_next[9] = presp_rec[REC_CNT_DROP+:32];
        st_dup_acks_next = presp_rec[REC_CNT_DUPACK+:32];
      end
    end

    if (write_en) begin
      case (write_addr)
        A_SESS_SEL: sess_sel_next = write_data[SID_W-1:0];
        A_SESS_CMD: begin
          if (!sess_busy_reg && (write_data == SESS_CMD_COMMIT || write_data == SESS_CMD_READ)) begin
            sess_busy_next = 1'b1;
            preg_valid_next = (write_data == SESS_CMD_READ);
            check_next = (write_data == SESS_CMD_COMMIT) ? CHECK_CYCLES : 2'd0;
            preg_session_next = sess_sel_reg;
            preg_op_next = (write_data == SESS_CMD_COMMIT) ? ROP_CONFIG : ROP_READ;
            preg_cfg_next = sess_cfg;
          end
        end
        A_SESS_LOCAL_PORT: sess_local_port_next = write_data[15:0];
        A_SESS_REMOTE_PORT: sess_remote_port_next = write_data[15:0];
        A_SESS_REMOTE_IP: sess_remote_ip_next = write_data;
        A_SESS_NH_MAC_LO: sess_nh_mac_next[31:0] = write_data;
        A_SESS_NH_MAC_HI: sess_nh_mac_next[47:32] = write_data[15:0];
        A_SESS_MSS: sess_mss_next = write_data[15:0];
        A_SESS_OPT: sess_opt_next = {write_data[6:4], 4'd0};
        A_SESS_FRAMING: sess_framing_next = write_data[8:0];
        A_SESS_TBUCKET: sess_tbucket_next = write_data[23:0];
        A_SESS_QUOTA: sess_quota_next = write_data[11:0];
        default: begin
        end
      endcase
    end
  end

  // Read mux
  always @* begin
    read_data = 32'd0;
    case (read_addr)
      A_SESS_SEL: read_data = {{(32 - SID_W) {1'b0}}, sess_sel_reg};
      A_SESS_CMD: read_data = {29'd0, sess_dup_reg, sess_refused_reg, sess_busy_reg};
      A_SESS_LOCAL_PORT: read_data = {16'd0, sess_local_port_reg};
      A_SESS_REMOTE_PORT: read_data = {16'd0, sess_remote_port_reg};
      A_SESS_REMOTE_IP: read_data = sess_remote_ip_reg;
      A_SESS_NH_MAC_LO: read_data = sess_nh_mac_reg[31:0];
      A_SESS_NH_MAC_HI: read_data = {16'd0, sess_nh_mac_reg[47:32]};
      A_SESS_MSS: read_data = {16'd0, sess_mss_reg};
      A_SESS_OPT: read_data = {25'd0, sess_opt_reg};
      A_SESS_FRAMING: read_data = {23'd0, sess_framing_reg};
      A_SESS_TBUCKET: read_data = {8'd0, sess_tbucket_reg};
      A_SESS_QUOTA: read_data = {20'd0, sess_quota_reg};
      A_SESS_ST_DUP_ACKS: read_data = st_dup_acks_reg;
      default: begin
        if (read_addr >= A_SESS_ST_BASE && read_addr < A_SESS_ST_BASE + 16'd40) begin
          read_data = sess_status_reg[read_addr[5:2]-4'd0];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      sess_sel_reg <= {SID_W{1'b0}};
      sess_local_port_reg <= 16'd0;
      sess_remote_port_reg <= 16'd0;
      sess_remote_ip_reg <= 32'd0;
      sess_nh_mac_reg <= 48'd0;
      sess_mss_reg <= 16'd1460;
      sess_opt_reg <= 7'h70;
      sess_framing_reg <= 9'd0;
      sess_tbucket_reg <= 24'd0;
      sess_quota_reg <= 12'd2048;
      sess_busy_reg <= 1'b0;
      sess_refused_reg <= 1'b0;
      check_reg <= 2'd0;
      sess_dup_reg <= 1'b0;
      preg_valid_reg <= 1'b0;
      preg_session_reg <= {SID_W{1'b0}};
      preg_op_reg <= {ROP_W{1'b0}};
      preg_cfg_reg <= {SCFG_W{1'b0}};
      scfg_valid_reg <= 1'b0;
      for (i = 0; i < 10; i = i + 1) begin
        sess_status_reg[i] <= 32'd0;
      end
      st_dup_acks_reg <= 32'd0;
    end else begin
      sess_sel_reg <= sess_sel_next;
      sess_local_port_reg <= sess_local_port_next;
      sess_remote_port_reg <= sess_remote_port_next;
      sess_remote_ip_reg <= sess_remote_ip_next;
      sess_nh_mac_reg <= sess_nh_mac_next;
      sess_mss_reg <= sess_mss_next;
      sess_opt_reg <= sess_opt_next;
      sess_framing_reg <= sess_framing_next;
      sess_tbucket_reg <= sess_tbucket_next;
      sess_quota_reg <= sess_quota_next;
      sess_busy_reg <= sess_busy_next;
      sess_refused_reg <= sess_refused_next;
      check_reg <= check_next;
      sess_dup_reg <= sess_dup_next;
      preg_valid_reg <= preg_valid_next;
      preg_session_reg <= preg_session_next;
      preg_op_reg <= preg_op_next;
      preg_cfg_reg <= preg_cfg_next;
      scfg_valid_reg <= scfg_valid_next;
      for (i = 0; i < 10; i = i + 1) begin
        sess_status_reg[i] <= sess_status_next[i];
      end
      st_dup_acks_reg <= st_dup_acks_next;
    end
  end

  // Copy of the receive CAM, loaded from our own broadcast
  otoe_rx_cam #(
      .SESSIONS(SESSIONS)
  ) u_dup_cam (
      .clk         (clk),
      .rst         (rst),
      .scfg_valid  (scfg_valid_reg),
      .scfg_session(preg_session_reg),
      .scfg_data   (preg_cfg_reg),
      .src_ip      (preg_cfg_reg[SCFG_REMOTE_IP+:32]),
      .lookup      (1'b1),
      .remote_port (preg_cfg_reg[SCFG_REMOTE_PORT+:16]),
      .local_port  (preg_cfg_reg[SCFG_LOCAL_PORT+:16]),
      .cam_hit     (dup_hit),
      .cam_sid     (dup_sid),
      /* verilator lint_off PINCONNECTEMPTY */
      .look_hit    (),
      .look_sid    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign preg_valid = preg_valid_reg;
  assign preg_session = preg_session_reg;
  assign preg_op = preg_op_reg;
  assign preg_cfg = preg_cfg_reg;
  assign scfg_valid = scfg_valid_reg;
  assign scfg_session = preg_session_reg;
  assign scfg_data = preg_cfg_reg;

endmodule
