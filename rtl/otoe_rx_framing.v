// Message framing tables and length-field gather of rx deliver
// Each session's framing switch and template id sit in flops, and the template's
// length-field entry and the session's framing state sit in RAMs read by the delivery
// engine. The length-field bytes of one buffer row are gathered here, up to the field's
// width, and the message length is taken from them with the template's adjustment.
module otoe_rx_framing #(
    parameter SESSIONS  = 64,
    parameter TEMPLATES = 256,
    parameter BUF_ROWS  = 1024
) (
    clk,
    rst,
    scfg_valid,
    scfg_session,
    scfg_data,
    td_valid,
    td_template,
    td_data,
    te_ren,
    te_raddr,
    te_rdata,
    fs_ren,
    fs_raddr,
    fs_rdata,
    fs_wen,
    fs_waddr,
    fs_wdata,
    sess_fen_reg,
    sess_tpl_reg,
    fs_valid_reg,
    te_written_reg,
    te_reg,
    fs_reg,
    ram_rdata,
    peek_lane_reg,
    peek_pos_reg,
    end_reg,
    facc_new,
    fcnt_new,
    mlen
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam ROW_AW = $clog2(BUF_ROWS);
  `include "otoe_rx_deliver.vh"

  input wire clk;
  input wire rst;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the framing fields of the session configuration are used here
  input wire [SCFG_W-1:0] scfg_data;
  // Only the message-length field of the template descriptor is used here
  input wire [TDESC_W-1:0] td_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire td_valid;
  input wire [TPL_W-1:0] td_template;

  // Table reads and framing state write-back
  input wire te_ren;
  input wire [TPL_W-1:0] te_raddr;
  output wire [TE_W-1:0] te_rdata;
  input wire fs_ren;
  input wire [SID_W-1:0] fs_raddr;
  output wire [FS_W-1:0] fs_rdata;
  input wire fs_wen;
  input wire [SID_W-1:0] fs_waddr;
  input wire [FS_W-1:0] fs_wdata;
  output reg [SESSIONS-1:0] sess_fen_reg;
  output reg [SESSIONS*TPL_W-1:0] sess_tpl_reg;
  output reg [SESSIONS-1:0] fs_valid_reg;
  output reg [TEMPLATES-1:0] te_written_reg;

  // Length-field gather
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the length-field entry and the gather state of the current session are used here
  input wire [TE_W-1:0] te_reg;
  input wire [FS_W-1:0] fs_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [127:0] ram_rdata;
  input wire [3:0] peek_lane_reg;
  input wire [16:0] peek_pos_reg;
  input wire [16:0] end_reg;
  output reg [31:0] facc_new;
  output reg [2:0] fcnt_new;
  output wire [32:0] mlen;

  // Session and template tables
  reg [SESSIONS-1:0] sess_fen_next;
  reg [SESSIONS*TPL_W-1:0] sess_tpl_next;
  reg [SESSIONS-1:0] fs_valid_next;
  reg [TEMPLATES-1:0] te_written_next;

  wire [TE_W-1:0] te_wdata = {
    td_data[TD_MLEN_ADJ+:16],
    td_data[TD_MLEN_BE],
    td_data[TD_MLEN_WIDTH+:3],
    td_data[TD_MLEN_OFF+:7],
    td_data[TD_MLEN_EN],
    td_data[TD_VALID]
  };

  otoe_ram_1r1w #(
      .DEPTH(TEMPLATES),
      .WIDTH(TE_W)
  ) u_tpl_ram (
      .clk  (clk),
      .wen  (td_valid),
      .waddr(td_template),
      .wdata(te_wdata),
      .ren  (te_ren),
      .raddr(te_raddr),
      .rdata(te_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(FS_W)
  ) u_frame_ram (
      .clk  (clk),
      .wen  (fs_wen),
      .waddr(fs_waddr),
      .wdata(fs_wdata),
      .ren  (fs_ren),
      .raddr(fs_raddr),
      .rdata(fs_rdata)
  );

  always @* begin
    sess_fen_next = sess_fen_reg;
    sess_tpl_next = sess_tpl_reg;
    fs_valid_next = fs_valid_reg;
    te_written_next = te_written_reg;
    if (fs_wen) begin
      fs_valid_next[fs_waddr] = 1'b1;
    end
    if (scfg_valid) begin
      sess_fen_next[scfg_session] = scfg_data[SCFG_FRAME_EN];
      sess_tpl_next[scfg_session*TPL_W+:TPL_W] = scfg_data[SCFG_FRAME_TPL+:TPL_W];
      fs_valid_next[scfg_session] = 1'b0;
    end
    if (td_valid) begin
      te_written_next[td_template] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sess_fen_reg <= {SESSIONS{1'b0}};
      fs_valid_reg <= {SESSIONS{1'b0}};
      te_written_reg <= {TEMPLATES{1'b0}};
    end else begin
      sess_fen_reg <= sess_fen_next;
      fs_valid_reg <= fs_valid_next;
      te_written_reg <= te_written_next;
    end
    sess_tpl_reg <= sess_tpl_next;
  end

  // Template fields of the current session
  wire [6:0] t_off = te_reg[TE_OFF+:7];
  wire [2:0] t_width = te_reg[TE_WIDTH+:3];
  wire t_be = te_reg[TE_BE];
  wire [15:0] t_adj = te_reg[TE_ADJ+:16];
  wire [7:0] t_min = {1'b0, t_off} + {5'd0, t_width};

  // Gather state of the current session
  wire [31:0] f_facc = fs_reg[FS_FACC+:32];
  wire [2:0] f_fcnt = fs_reg[FS_FCNT+:3];

  // Length-field bytes of one row, up to the field's width
  reg peek_more;
  reg [4:0] peek_lane_k;
  reg [16:0] peek_pos_k;
  reg [7:0] peek_byte;
  integer k;

  always @* begin
    facc_new  = f_facc;
    fcnt_new  = f_fcnt;
    peek_more = 1'b1;
    peek_byte = 8'd0;
    for (k = 0; k < 4; k = k + 1) begin
      peek_lane_k = {1'b0, peek_lane_reg} + k[4:0];
      peek_pos_k  = peek_pos_reg + k[16:0];
      if (peek_more && !peek_lane_k[4] && (peek_pos_k < end_reg) && (fcnt_new < t_width)) begin
        peek_byte = ram_rdata[{peek_lane_k[3:0], 3'b000}+:8];
        facc_new = t_be ? {facc_new[23:0], peek_byte} :
                          (facc_new | ({24'd0, peek_byte} << {fcnt_new[1:0], 3'b000}));
        fcnt_new = fcnt_new + 3'd1;
      end else begin
        peek_more = 1'b0;
      end
    end
  end

  wire [33:0] mlen_raw = {2'b00, f_facc} + {{18{t_adj[15]}}, t_adj};
  wire mlen_small = mlen_raw[33] || (mlen_raw < {26'd0, t_min});
  assign mlen = mlen_small ? {25'd0, t_min} : mlen_raw[32:0];

endmodule
