// Receive payload buffer, in-order delivery and message framing
// Payload staging and the frame queue (otoe_rx_payload) write the one-port buffer
// and pair each frame with its verdict. The record writer (otoe_rx_records) reads
// the frame at the head back out as receive-ring records, and the framing tables
// (otoe_rx_framing) give it each session's message-length field. Buffer reads
// take the cycles that carry no write.
module otoe_rx_deliver #(
    parameter SESSIONS  = 64,
    parameter TEMPLATES = 256,
    parameter BUF_ROWS  = 1024
) (
    clk,
    rst,
    init_done,
    pb_frame_start,
    pbw_valid,
    pbw_data,
    pbw_keep,
    pfd_valid,
    pfd_kind,
    pfd_session,
    pfd_len,
    pfd_stored,
    rxv_valid,
    rxv_session,
    rxv_data,
    scfg_valid,
    scfg_session,
    scfg_data,
    td_valid,
    td_template,
    td_data,
    rxr_valid,
    rxr_ready,
    rxr_data,
    rxr_last,
    entries_in,
    entries_done,
    cnt_rxd,
    fin_hold
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam ROW_AW = $clog2(BUF_ROWS);
  `include "otoe_rx_deliver.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire pb_frame_start;
  input wire pbw_valid;
  input wire [63:0] pbw_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte counts come from pfd_len, so the lane mask is left to the checker
  input wire [7:0] pbw_keep;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pfd_valid;
  input wire [1:0] pfd_kind;
  input wire [SID_W-1:0] pfd_session;
  input wire [LEN_W-1:0] pfd_len;
  output wire pfd_stored;
  input wire rxv_valid;
  input wire [SID_W-1:0] rxv_session;
  input wire [RXV_W-1:0] rxv_data;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  input wire td_valid;
  input wire [TPL_W-1:0] td_template;
  input wire [TDESC_W-1:0] td_data;
  output wire rxr_valid;
  input wire rxr_ready;
  output wire [63:0] rxr_data;
  output wire rxr_last;
  output wire [ORD_W-1:0] entries_in;
  output wire [ORD_W-1:0] entries_done;
  output wire [CNT_RXD_W-1:0] cnt_rxd;
  output wire fin_hold;


  // Frame queue and buffer writes
  wire wr_en;
  wire [ROW_AW-1:0] wr_addr;
  wire [127:0] wr_data;
  wire drop_raw;
  wire [FQ_W-1:0] fq_head;
  wire fq_empty;
  wire [RXV_W-1:0] vq_head;
  wire [FQ_AW-1:0] fq_head_reg;
  wire [VQ_DEPTH-1:0] vq_valid_reg;
  wire fq_pop;
  wire vq_pop;
  wire [ROW_AW:0] free_reg;

  // Read only by the checker and the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FQ_AW-1:0] fq_tail_reg;
  wire [FQ_AW:0] fq_count_reg;
  wire [VQ_AW:0] vq_count_reg;
  wire [4:0] oq_count_reg;
  wire [ROW_AW:0] wp_reg;
  wire [RX_TAG_W-1:0] rx_tag_reg;
  wire vq_set;
  wire [VQ_AW-1:0] vq_set_slot;
  wire vq_put;
  wire [2:0] state_reg;
  wire rows_init_reg;
  wire pref_reg;
  wire [3:0] skip_reg;
  wire [15:0] rec_len_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Framing tables
  wire te_ren;
  wire [TPL_W-1:0] te_raddr;
  wire [TE_W-1:0] te_rdata;
  wire fs_ren;
  wire [SID_W-1:0] fs_raddr;
  wire [FS_W-1:0] fs_rdata;
  wire fs_wen;
  wire [SID_W-1:0] fs_waddr;
  wire [FS_W-1:0] fs_wdata;
  wire [SESSIONS-1:0] sess_fen_reg;
  wire [SESSIONS*TPL_W-1:0] sess_tpl_reg;
  wire [SESSIONS-1:0] fs_valid_reg;
  wire [TEMPLATES-1:0] te_written_reg;
  wire [TE_W-1:0] te_reg;
  wire [FS_W-1:0] fs_reg;
  wire [3:0] peek_lane_reg;
  wire [16:0] peek_pos_reg;
  wire [16:0] end_reg;
  wire [31:0] facc_new;
  wire [2:0] fcnt_new;
  wire [32:0] mlen;

  // Buffer reads
  wire data_issue;
  wire peek_issue;
  wire [ROW_AW-1:0] rd_addr_full;
  wire [127:0] ram_rdata;

  otoe_rx_payload #(
      .SESSIONS(SESSIONS),
      .BUF_ROWS(BUF_ROWS)
  ) u_payload (
      .clk           (clk),
      .rst           (rst),
      .pb_frame_start(pb_frame_start),
      .pbw_valid     (pbw_valid),
      .pbw_data      (pbw_data),
      .pfd_valid     (pfd_valid),
      .pfd_kind      (pfd_kind),
      .pfd_session   (pfd_session),
      .pfd_len       (pfd_len),
      .pfd_stored    (pfd_stored),
      .rxv_valid     (rxv_valid),
      .rxv_session   (rxv_session),
      .rxv_data      (rxv_data),
      .free_reg      (free_reg),
      .fq_pop        (fq_pop),
      .vq_pop        (vq_pop),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .drop_raw      (drop_raw),
      .fq_head       (fq_head),
      .fq_empty      (fq_empty),
      .vq_head       (vq_head),
      .fq_head_reg   (fq_head_reg),
      .fq_tail_reg   (fq_tail_reg),
      .fq_count_reg  (fq_count_reg),
      .vq_valid_reg  (vq_valid_reg),
      .vq_count_reg  (vq_count_reg),
      .oq_count_reg  (oq_count_reg),
      .wp_reg        (wp_reg),
      .rx_tag_reg    (rx_tag_reg),
      .vq_set        (vq_set),
      .vq_set_slot   (vq_set_slot),
      .vq_put        (vq_put),
      .entries_in    (entries_in),
      .fin_hold_reg  (fin_hold)
  );

  otoe_rx_framing #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES),
      .BUF_ROWS (BUF_ROWS)
  ) u_framing (
      .clk           (clk),
      .rst           (rst),
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .scfg_data     (scfg_data),
      .td_valid      (td_valid),
      .td_template   (td_template),
      .td_data       (td_data),
      .te_ren        (te_ren),
      .te_raddr      (te_raddr),
      .te_rdata      (te_rdata),
      .fs_ren        (fs_ren),
      .fs_raddr      (fs_raddr),
      .fs_rdata      (fs_rdata),
      .fs_wen        (fs_wen),
      .fs_waddr      (fs_waddr),
      .fs_wdata      (fs_wdata),
      .sess_fen_reg  (sess_fen_reg),
      .sess_tpl_reg  (sess_tpl_reg),
      .fs_valid_reg  (fs_valid_reg),
      .te_written_reg(te_written_reg),
      .te_reg        (te_reg),
      .fs_reg        (fs_reg),
      .ram_rdata     (ram_rdata),
      .peek_lane_reg (peek_lane_reg),
      .peek_pos_reg  (peek_pos_reg),
      .end_reg       (end_reg),
      .facc_new      (facc_new),
      .fcnt_new      (fcnt_new),
      .mlen          (mlen)
  );

  otoe_rx_records #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES),
      .BUF_ROWS (BUF_ROWS)
  ) u_records (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .fq_head       (fq_head),
      .fq_empty      (fq_empty),
      .vq_head       (vq_head),
      .fq_head_reg   (fq_head_reg),
      .vq_valid_reg  (vq_valid_reg),
      .fq_pop        (fq_pop),
      .vq_pop        (vq_pop),
      .free_reg      (free_reg),
      .drop_raw      (drop_raw),
      .wr_en         (wr_en),
      .ram_rdata     (ram_rdata),
      .data_issue    (data_issue),
      .peek_issue    (peek_issue),
      .rd_addr_full  (rd_addr_full),
      .te_ren        (te_ren),
      .te_raddr      (te_raddr),
      .te_rdata      (te_rdata),
      .fs_ren        (fs_ren),
      .fs_raddr      (fs_raddr),
      .fs_rdata      (fs_rdata),
      .fs_wen        (fs_wen),
      .fs_waddr      (fs_waddr),
      .fs_wdata      (fs_wdata),
      .sess_fen_reg  (sess_fen_reg),
      .sess_tpl_reg  (sess_tpl_reg),
      .fs_valid_reg  (fs_valid_reg),
      .te_written_reg(te_written_reg),
      .te_reg        (te_reg),
      .fs_reg        (fs_reg),
      .peek_lane_reg (peek_lane_reg),
      .peek_pos_reg  (peek_pos_reg),
      .end_reg       (end_reg),
      .facc_new      (facc_new),
      .fcnt_new      (fcnt_new),
      .mlen          (mlen),
      .state_reg     (state_reg),
      .rows_init_reg (rows_init_reg),
      .pref_reg      (pref_reg),
      .skip_reg      (skip_reg),
      .rec_len_reg   (rec_len_reg),
      .rxr_valid     (rxr_valid),
      .rxr_ready     (rxr_ready),
      .rxr_data      (rxr_data),
      .rxr_last      (rxr_last),
      .entries_done  (entries_done),
      .cnt_rxd       (cnt_rxd)
  );

  // Buffer
  wire ram_en = wr_en || data_issue || peek_issue;
  wire [ROW_AW-1:0] ram_addr = wr_en ? wr_addr : rd_addr_full;

  otoe_ram_sp #(
      .DEPTH(BUF_ROWS),
      .WIDTH(128)
  ) u_buf (
      .clk  (clk),
      .en   (ram_en),
      .we   (wr_en),
      .addr (ram_addr),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

endmodule
