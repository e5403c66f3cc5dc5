// Receive payload buffer, in-order delivery and message framing
// Kept bytes from rx parse are packed two words to a 128-bit row so that the
// one-port buffer has a free cycle for reads between any two writes. Every frame
// starts on a fresh row and is queued in arrival order. Verdicts come back in any
// order and are paired with their frames by the receive tag, and a TCP frame at the
// head waits for its own. The delivery engine walks the head frame one record at a
// time, reads the message-length field ahead of a record when it has to, and streams
// the record through a byte aligner to the host DMA.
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
    cnt_rxd
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam ROW_AW = $clog2(BUF_ROWS);

  localparam PFD_TCP = 2'd1;
  localparam PFD_RAW = 2'd2;

  localparam FQ_DEPTH = 32;
  localparam FQ_AW = 5;
  localparam VQ_DEPTH = FQ_DEPTH;
  localparam VQ_AW = FQ_AW;
  localparam RX_TAGS = 8;
  localparam ROWQ_DEPTH = 4;
  localparam RAW_SESSION = 8'hFF;

  // Frame queue entry
  localparam FQ_RAW = 0;
  localparam FQ_BASE = 1;
  localparam FQ_LEN = FQ_BASE + ROW_AW + 1;
  localparam FQ_SID = FQ_LEN + 16;
  localparam FQ_W = FQ_SID + SID_W;

  // Template length-field entry
  localparam TE_VALID = 0;
  localparam TE_EN = 1;
  localparam TE_OFF = 2;
  localparam TE_WIDTH = TE_OFF + 7;
  localparam TE_BE = TE_WIDTH + 3;
  localparam TE_ADJ = TE_BE + 1;
  localparam TE_W = TE_ADJ + 16;

  // Per-session framing state
  localparam FS_KNOWN = 0;
  localparam FS_STARTED = 1;
  localparam FS_REM = 2;
  localparam FS_SEEN = FS_REM + 33;
  localparam FS_FACC = FS_SEEN + 8;
  localparam FS_FCNT = FS_FACC + 32;
  localparam FS_W = FS_FCNT + 3;

  // Verdict matching state per receive tag
  localparam VT_IDLE = 2'd0;
  localparam VT_FRAME = 2'd1;
  localparam VT_EARLY = 2'd2;
  localparam VT_DISCARD = 2'd3;

  localparam D_IDLE = 3'd0;
  localparam D_LOAD = 3'd1;
  localparam D_PEEK = 3'd2;
  localparam D_PEEK_WAIT = 3'd3;
  localparam D_LEN = 3'd4;
  localparam D_HDR = 3'd5;
  localparam D_DATA = 3'd6;
  localparam D_FIN = 3'd7;
  localparam PEER_CLOSED_CODE = 8'd6;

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
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the framing fields of the session configuration are used here
  input wire [SCFG_W-1:0] scfg_data;
  // Only the message-length field of the template descriptor is used here
  input wire [TDESC_W-1:0] td_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire td_valid;
  input wire [TPL_W-1:0] td_template;
  output wire rxr_valid;
  input wire rxr_ready;
  output wire [63:0] rxr_data;
  output wire rxr_last;
  output wire [CNT_RXD_W-1:0] cnt_rxd;

  /* verilator lint_off UNUSEDSIGNAL */
  // The sum is wider than any row count of the buffer
  function automatic [ROW_AW:0] rows_of;
    input [15:0] bytes;
    reg [16:0] rounded;
    begin
      rounded = {1'b0, bytes} + 17'd15;
      rows_of = rounded[ROW_AW+4:4];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Session and template tables
  reg [SESSIONS-1:0] sess_fen_reg;
  reg [SESSIONS-1:0] sess_fen_next;
  reg [SESSIONS*TPL_W-1:0] sess_tpl_reg;
  reg [SESSIONS*TPL_W-1:0] sess_tpl_next;
  reg [SESSIONS-1:0] fs_valid_reg;
  reg [SESSIONS-1:0] fs_valid_next;
  reg [TEMPLATES-1:0] te_written_reg;
  reg [TEMPLATES-1:0] te_written_next;

  wire [TE_W-1:0] te_wdata = {
    td_data[TD_MLEN_ADJ+:16],
    td_data[TD_MLEN_BE],
    td_data[TD_MLEN_WIDTH+:3],
    td_data[TD_MLEN_OFF+:7],
    td_data[TD_MLEN_EN],
    td_data[TD_VALID]
  };
  wire [TE_W-1:0] te_rdata;
  wire [FS_W-1:0] fs_rdata;
  reg te_ren;
  reg [TPL_W-1:0] te_raddr;
  reg [TPL_W-1:0] te_raddr_reg;
  reg fs_ren;
  reg [SID_W-1:0] fs_raddr;
  reg fs_wen;
  reg [SID_W-1:0] fs_waddr;
  reg [FS_W-1:0] fs_wdata;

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

  // ---------------------------------------------------------------------------
  // Buffer write side
  reg [ROW_AW:0] wp_reg;
  reg [ROW_AW:0] wp_next;
  reg [ROW_AW:0] base_reg;
  reg [ROW_AW:0] base_next;
  reg [ROW_AW:0] free_reg;
  reg [ROW_AW:0] free_next;
  reg half_reg;
  reg half_next;
  reg [63:0] lo_reg;
  reg [63:0] lo_next;
  reg ovf_reg;
  reg ovf_next;
  reg wr_en;
  reg [ROW_AW-1:0] wr_addr;
  reg [127:0] wr_data;
  reg stored;
  reg frame_fit;
  reg keep_frame;
  reg half_now;
  reg [ROW_AW:0] used;

  // Frame queue, verdicts per frame and per tag
  reg [FQ_DEPTH*FQ_W-1:0] fq_reg;
  reg [FQ_DEPTH*FQ_W-1:0] fq_next;
  reg [FQ_AW-1:0] fq_head_reg;
  reg [FQ_AW-1:0] fq_head_next;
  reg [FQ_AW-1:0] fq_tail_reg;
  reg [FQ_AW-1:0] fq_tail_next;
  reg [FQ_AW:0] fq_count_reg;
  reg [FQ_AW:0] fq_count_next;
  reg fq_pop;
  reg [VQ_DEPTH*RXV_W-1:0] vq_reg;
  reg [VQ_DEPTH*RXV_W-1:0] vq_next;
  reg [VQ_DEPTH-1:0] vq_valid_reg;
  reg [VQ_DEPTH-1:0] vq_valid_next;
  reg [VQ_AW:0] vq_count_reg;
  reg [VQ_AW:0] vq_count_next;
  reg [RX_TAGS*2-1:0] vt_state_reg;
  reg [RX_TAGS*2-1:0] vt_state_next;
  reg [RX_TAGS*FQ_AW-1:0] vt_slot_reg;
  reg [RX_TAGS*FQ_AW-1:0] vt_slot_next;
  reg [RX_TAGS*RXV_W-1:0] vt_data_reg;
  reg [RX_TAGS*RXV_W-1:0] vt_data_next;
  reg [RX_TAG_W-1:0] rx_tag_reg;
  reg [RX_TAG_W-1:0] rx_tag_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tags with a descriptor or a verdict still unpaired, read by the checker
  reg [4:0] oq_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] oq_count_next;
  reg vq_set;
  reg [VQ_AW-1:0] vq_set_slot;
  reg vq_put;
  reg [RXV_W-1:0] vq_put_data;
  reg vq_pop;
  reg drop_raw;
  reg engine_drop;
  reg drop_pend_reg;
  reg drop_pend_next;
  reg cfg_hit_reg;
  reg cfg_hit_next;

  wire pfd_tcp = pfd_valid && (pfd_kind == PFD_TCP);
  wire [RX_TAG_W-1:0] rxv_tag = rxv_data[RXV_TAG+:RX_TAG_W];

  // A FIN without payload still needs a queue entry for its peer-closed record. When
  // its verdict is already here the frame is kept with no rows, and when the verdict
  // comes after the frame was discarded, an entry is added at the tail.
  wire fin_now = rxv_valid && (rxv_tag == rx_tag_reg) && rxv_data[RXV_FIN];
  wire fin_early = (vt_state_reg[rx_tag_reg*2+:2] == VT_EARLY) &&
      vt_data_reg[rx_tag_reg*RXV_W+RXV_FIN];
  wire pfd_keeps = pfd_valid && ((pfd_kind == PFD_RAW) ||
      (pfd_tcp && ((pfd_len != {LEN_W{1'b0}}) || fin_now || fin_early)));
  reg fin_pend_reg;
  reg fin_pend_next;
  reg [SID_W-1:0] fin_sid_reg;
  reg [SID_W-1:0] fin_sid_next;
  integer v;

  always @* begin
    wp_next = wp_reg;
    base_next = base_reg;
    half_next = half_reg;
    lo_next = lo_reg;
    ovf_next = ovf_reg;
    wr_en = 1'b0;
    wr_addr = wp_reg[ROW_AW-1:0];
    wr_data = {64'd0, lo_reg};
    fq_next = fq_reg;
    fq_tail_next = fq_tail_reg;
    vt_state_next = vt_state_reg;
    vt_slot_next = vt_slot_reg;
    vt_data_next = vt_data_reg;
    rx_tag_next = rx_tag_reg;
    fin_pend_next = fin_pend_reg;
    fin_sid_next = fin_sid_reg;
    vq_set = 1'b0;
    vq_set_slot = vt_slot_reg[rxv_tag*FQ_AW+:FQ_AW];
    vq_put = 1'b0;
    vq_put_data = rxv_data;
    stored = 1'b0;
    keep_frame = 1'b0;
    drop_raw = 1'b0;
    used = wp_reg - free_reg;
    frame_fit = !ovf_reg && (!half_reg || (used < BUF_ROWS[ROW_AW:0]));

    // Frame end: keep the frame or give its rows back
    if (pfd_valid) begin
      keep_frame = pfd_keeps && frame_fit && (fq_count_reg < FQ_DEPTH[FQ_AW:0]);
      stored = keep_frame || (pfd_tcp && (pfd_len == {LEN_W{1'b0}}));
      drop_raw = (pfd_kind == PFD_RAW) && !keep_frame;
      if (keep_frame) begin
        if (half_reg) begin
          wr_en   = 1'b1;
          wp_next = wp_reg + 1'b1;
        end
        fq_next[fq_tail_reg*FQ_W+:FQ_W] = {pfd_session, pfd_len, base_reg, pfd_kind == PFD_RAW};
        fq_tail_next = fq_tail_reg + 1'b1;
        base_next = wp_next;
      end else begin
        wp_next = base_reg;
      end
      half_next = 1'b0;
      ovf_next  = 1'b0;
    end

    // Frame start, or restart at the TCP payload
    if (pb_frame_start) begin
      wp_next   = base_next;
      half_next = 1'b0;
      ovf_next  = 1'b0;
    end

    // Pack two words to a row
    half_now = half_next;
    if (pbw_valid) begin
      if (!half_now) begin
        lo_next   = pbw_data;
        half_next = 1'b1;
      end else begin
        half_next = 1'b0;
        if (!ovf_next && ((wp_next - free_reg) < BUF_ROWS[ROW_AW:0])) begin
          wr_en   = 1'b1;
          wr_addr = wp_next[ROW_AW-1:0];
          wr_data = {pbw_data, lo_reg};
          wp_next = wp_next + 1'b1;
        end else begin
          ovf_next = 1'b1;
        end
      end
    end

    // Verdicts by tag
    // Verdicts come in any order and a pure ACK's can come before its descriptor, so each
    // tag remembers whichever half came first. The verdict of a kept frame moves to the
    // frame's own slot, and that of a frame without kept payload is thrown away.
    if (rxv_valid) begin
      case (vt_state_reg[rxv_tag*2+:2])
        VT_FRAME: begin
          vq_set = 1'b1;
          vt_state_next[rxv_tag*2+:2] = VT_IDLE;
        end
        VT_DISCARD: begin
          vt_state_next[rxv_tag*2+:2] = VT_IDLE;
          if (rxv_data[RXV_FIN]) begin
            fin_pend_next = 1'b1;
            fin_sid_next = rxv_session;
          end
        end
        default: begin
          vt_state_next[rxv_tag*2+:2] = VT_EARLY;
          vt_data_next[rxv_tag*RXV_W+:RXV_W] = rxv_data;
        end
      endcase
    end

    // The descriptor carries no tag, so we count descriptors from reset. rx parse tags
    // every frame in the same way and sends exactly one descriptor for each.
    if (pfd_valid) begin
      rx_tag_next = rx_tag_reg + 1'b1;
    end
    if (pfd_tcp) begin
      if (rxv_valid && (rxv_tag == rx_tag_reg)) begin
        vq_put = keep_frame;
        vt_state_next[rx_tag_reg*2+:2] = VT_IDLE;
      end else if (vt_state_reg[rx_tag_reg*2+:2] == VT_EARLY) begin
        vq_put = keep_frame;
        vq_put_data = vt_data_reg[rx_tag_reg*RXV_W+:RXV_W];
        vt_state_next[rx_tag_reg*2+:2] = VT_IDLE;
      end else begin
        vt_state_next[rx_tag_reg*2+:2] = keep_frame ? VT_FRAME : VT_DISCARD;
        vt_slot_next[rx_tag_reg*FQ_AW+:FQ_AW] = fq_tail_reg;
      end
    end

    // Late FIN entry, in a cycle without a frame end
    if (fin_pend_reg && !pfd_valid && (fq_count_reg < FQ_DEPTH[FQ_AW:0])) begin
      fin_pend_next = 1'b0;
      fq_next[fq_tail_reg*FQ_W+:FQ_W] = {fin_sid_reg, {LEN_W{1'b0}}, base_reg, 1'b0};
      fq_tail_next = fq_tail_reg + 1'b1;
      vq_put = 1'b1;
      vq_put_data = {RXV_W{1'b0}};
      vq_put_data[RXV_FIN] = 1'b1;
    end

    oq_count_next = 5'd0;
    for (v = 0; v < RX_TAGS; v = v + 1) begin
      oq_count_next = oq_count_next + {4'd0, vt_state_next[v*2+:2] != VT_IDLE};
    end
  end

  assign pfd_stored = stored;

  // ---------------------------------------------------------------------------
  // Delivery engine
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [ROW_AW:0] cur_base_reg;
  reg [ROW_AW:0] cur_base_next;
  reg [15:0] cur_len_reg;
  reg [15:0] cur_len_next;
  reg [SID_W-1:0] cur_sid_reg;
  reg [SID_W-1:0] cur_sid_next;
  reg cur_raw_reg;
  reg cur_raw_next;
  reg cur_fin_reg;
  reg cur_fin_next;
  reg [16:0] pos_reg;
  reg [16:0] pos_next;
  reg [16:0] end_reg;
  reg [16:0] end_next;
  reg [15:0] rec_len_reg;
  reg [15:0] rec_len_next;
  reg [1:0] rec_flags_reg;
  reg [1:0] rec_flags_next;
  reg fen_reg;
  reg fen_next;
  reg [TE_W-1:0] te_reg;
  reg [TE_W-1:0] te_next;
  reg [FS_W-1:0] fs_reg;
  reg [FS_W-1:0] fs_next;
  reg peek_rd_reg;
  reg peek_rd_next;
  reg [3:0] peek_lane_reg;
  reg [3:0] peek_lane_next;
  reg [16:0] peek_pos_reg;
  reg [16:0] peek_pos_next;
  reg [16:0] avail_seen_reg;
  reg [16:0] avail_seen_next;

  // Data reader and aligner
  reg [15:0] rd_row_reg;
  reg [15:0] rd_row_next;
  reg [15:0] rd_rows_left_reg;
  reg [15:0] rd_rows_left_next;
  reg data_rd_reg;
  reg data_rd_next;
  reg [ROWQ_DEPTH*128-1:0] rowq_reg;
  reg [ROWQ_DEPTH*128-1:0] rowq_next;
  reg [1:0] rowq_head_reg;
  reg [1:0] rowq_head_next;
  reg [1:0] rowq_tail_reg;
  reg [1:0] rowq_tail_next;
  reg [2:0] rowq_count_reg;
  reg [2:0] rowq_count_next;
  reg [191:0] acc_reg;
  reg [191:0] acc_next;
  reg [4:0] acc_cnt_reg;
  reg [4:0] acc_cnt_next;
  reg [3:0] skip_reg;
  reg [3:0] skip_next;
  reg [15:0] out_left_reg;
  reg [15:0] out_left_next;

  // Output word
  reg out_valid_reg;
  reg out_valid_next;
  reg [63:0] out_data_reg;
  reg [63:0] out_data_next;
  reg out_last_reg;
  reg out_last_next;
  reg [CNT_RXD_W-1:0] cnt_reg;
  reg [CNT_RXD_W-1:0] cnt_next;

  wire [FQ_W-1:0] fq_head = fq_reg[fq_head_reg*FQ_W+:FQ_W];
  wire fq_empty = (fq_count_reg == {(FQ_AW + 1) {1'b0}});
  wire [RXV_W-1:0] vq_head = vq_reg[fq_head_reg*RXV_W+:RXV_W];
  wire [15:0] v_trim = vq_head[RXV_TRIM+:LEN_W];
  wire [15:0] v_len = vq_head[RXV_LEN+:LEN_W];
  wire [16:0] v_end = {1'b0, v_trim} + {1'b0, v_len};
  wire [15:0] head_len = fq_head[FQ_LEN+:16];
  wire [SID_W-1:0] head_sid = fq_head[FQ_SID+:SID_W];
  wire out_free = !out_valid_reg || rxr_ready;
  wire ram_free = !wr_en;
  wire [127:0] ram_rdata;

  // Template fields of the current session
  wire [6:0] t_off = te_reg[TE_OFF+:7];
  wire [2:0] t_width = te_reg[TE_WIDTH+:3];
  wire t_be = te_reg[TE_BE];
  wire [15:0] t_adj = te_reg[TE_ADJ+:16];
  wire [7:0] t_min = {1'b0, t_off} + {5'd0, t_width};

  // Framing state of the current session
  wire f_known = fs_reg[FS_KNOWN];
  wire f_started = fs_reg[FS_STARTED];
  wire [32:0] f_rem = fs_reg[FS_REM+:33];
  wire [7:0] f_seen = fs_reg[FS_SEEN+:8];
  wire [31:0] f_facc = fs_reg[FS_FACC+:32];
  wire [2:0] f_fcnt = fs_reg[FS_FCNT+:3];

  wire [16:0] avail = end_reg - pos_reg;
  wire [7:0] field_idx = {1'b0, t_off} + {5'd0, f_fcnt};
  wire [16:0] peek_pos = pos_reg + {9'd0, field_idx} - {9'd0, f_seen};
  // Length-field bytes of one row, up to the field's width
  reg [31:0] facc_new;
  reg [2:0] fcnt_new;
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
  wire [32:0] mlen = mlen_small ? {25'd0, t_min} : mlen_raw[32:0];

  reg data_issue;
  reg peek_issue;
  reg [ROW_AW:0] rows_left;
  wire spans_two = ({12'd0, skip_reg} + rec_len_reg) > 16'd16;
  reg rows_init_reg;
  reg rows_init_next;
  reg pref_reg;
  reg pref_next;
  reg row_push;
  reg [ROW_AW-1:0] rd_addr_full;
  reg [4:0] cnt_after;
  reg [191:0] acc_after;
  reg [15:0] emit_bytes;
  reg emit;
  reg [127:0] row_in;
  reg [127:0] row_bytes;
  reg [63:0] emit_mask;
  reg [32:0] rem_after;
  integer b;

  always @* begin
    state_next = state_reg;
    cur_base_next = cur_base_reg;
    cur_len_next = cur_len_reg;
    cur_sid_next = cur_sid_reg;
    cur_raw_next = cur_raw_reg;
    cur_fin_next = cur_fin_reg;
    pos_next = pos_reg;
    end_next = end_reg;
    rec_len_next = rec_len_reg;
    rec_flags_next = rec_flags_reg;
    fen_next = fen_reg;
    te_next = te_reg;
    fs_next = fs_reg;
    peek_rd_next = 1'b0;
    peek_lane_next = peek_lane_reg;
    peek_pos_next = peek_pos_reg;
    avail_seen_next = avail_seen_reg;
    rd_row_next = rd_row_reg;
    rd_rows_left_next = rd_rows_left_reg;
    rows_init_next = rows_init_reg;
    pref_next = pref_reg;
    data_rd_next = 1'b0;
    rowq_next = rowq_reg;
    rowq_head_next = rowq_head_reg;
    rowq_tail_next = rowq_tail_reg;
    rowq_count_next = rowq_count_reg;
    acc_next = acc_reg;
    acc_cnt_next = acc_cnt_reg;
    skip_next = skip_reg;
    out_left_next = out_left_reg;
    out_valid_next = out_valid_reg && !rxr_ready;
    out_data_next = out_data_reg;
    out_last_next = out_last_reg;
    cnt_next = {CNT_RXD_W{1'b0}};
    fq_pop = 1'b0;
    vq_pop = 1'b0;
    free_next = free_reg;
    te_ren = 1'b0;
    te_raddr = sess_tpl_reg[head_sid*TPL_W+:TPL_W];
    fs_ren = 1'b0;
    fs_raddr = head_sid;
    fs_wen = 1'b0;
    fs_waddr = cur_sid_reg;
    fs_wdata = fs_reg;
    data_issue = 1'b0;
    peek_issue = 1'b0;
    rd_addr_full = cur_base_reg[ROW_AW-1:0];
    emit = 1'b0;
    emit_bytes = (out_left_reg > 16'd8) ? 16'd8 : out_left_reg;
    for (b = 0; b < 8; b = b + 1) begin
      emit_mask[8*b+:8] = (b < emit_bytes) ? 8'hFF : 8'h00;
    end
    cnt_after = acc_cnt_reg;
    acc_after = acc_reg;
    row_in = rowq_reg[rowq_head_reg*128+:128];
    row_bytes = 128'd0;
    rem_after = f_rem;

    engine_drop = 1'b0;

    // Read data goes straight to the aligner when the row queue is empty
    row_push = data_rd_reg;

    case (state_reg)
      D_IDLE: begin
        if (!init_done) begin
          state_next = D_IDLE;
        end else if (!fq_empty && fq_head[FQ_RAW]) begin
          cur_base_next = fq_head[FQ_BASE+:ROW_AW+1];
          cur_len_next = head_len;
          cur_raw_next = 1'b1;
          pos_next = 17'd0;
          end_next = {1'b0, head_len};
          rec_len_next = head_len;
          rec_flags_next = 2'b11;
          fen_next = 1'b0;
          state_next = D_HDR;
        end else if (!fq_empty && vq_valid_reg[fq_head_reg]) begin
          vq_pop = 1'b1;
          cur_base_next = fq_head[FQ_BASE+:ROW_AW+1];
          cur_len_next = head_len;
          cur_sid_next = head_sid;
          cur_raw_next = 1'b0;
          cur_fin_next = vq_head[RXV_FIN];
          if (vq_head[RXV_DELIVER] && (v_len != 16'd0) && (v_end <= {1'b0, head_len})) begin
            pos_next = {1'b0, v_trim};
            end_next = v_end;
            if (sess_fen_reg[head_sid]) begin
              te_ren = 1'b1;
              fs_ren = 1'b1;
              state_next = D_LOAD;
            end else begin
              rec_len_next = v_len;
              rec_flags_next = 2'b11;
              fen_next = 1'b0;
              state_next = D_HDR;
            end
          end else begin
            fq_pop = 1'b1;
            free_next = fq_head[FQ_BASE+:ROW_AW+1] + rows_of(head_len);
            engine_drop = 1'b1;
            if (vq_head[RXV_FIN]) begin
              state_next = D_FIN;
            end
          end
        end
      end

      D_LOAD: begin
        te_next = te_rdata;
        fen_next = sess_fen_reg[cur_sid_reg] && te_written_reg[te_raddr_reg] &&
                   te_rdata[TE_VALID] && te_rdata[TE_EN] && (te_rdata[TE_WIDTH+:3] != 3'd0) &&
                   (te_rdata[TE_WIDTH+:3] <= 3'd4);
        fs_next = fs_valid_reg[cur_sid_reg] ? fs_rdata : {FS_W{1'b0}};
        if (!fen_next) begin
          rec_len_next = avail[15:0];
          rec_flags_next = 2'b11;
          state_next = D_HDR;
        end else if (!fs_next[FS_KNOWN]) begin
          state_next = D_PEEK;
        end else begin
          if (fs_next[FS_REM+:33] <= {16'd0, avail}) begin
            rec_len_next   = fs_next[FS_REM+:16];
            rec_flags_next = {1'b1, !fs_next[FS_STARTED]};
          end else begin
            rec_len_next   = avail[15:0];
            rec_flags_next = {1'b0, !fs_next[FS_STARTED]};
          end
          state_next = D_HDR;
        end
      end

      D_PEEK: begin
        if (peek_pos >= end_reg) begin
          rec_len_next = avail[15:0];
          rec_flags_next = {1'b0, !f_started};
          state_next = D_HDR;
        end else if (ram_free) begin
          peek_issue = 1'b1;
          rd_addr_full = cur_base_reg[ROW_AW-1:0] + peek_pos[ROW_AW+3:4];
          peek_lane_next = peek_pos[3:0];
          peek_pos_next = peek_pos;
          avail_seen_next = avail + {9'd0, f_seen};
          peek_rd_next = 1'b1;
          state_next = D_PEEK_WAIT;
        end
      end

      D_PEEK_WAIT: begin
        if (peek_rd_reg) begin
          fs_next[FS_FACC+:32] = facc_new;
          fs_next[FS_FCNT+:3] = fcnt_new;
          state_next = (fcnt_new == t_width) ? D_LEN : D_PEEK;
        end
      end

      // The message fits when mlen - seen <= avail, compared as mlen <= avail + seen
      D_LEN: begin
        fs_next[FS_KNOWN]   = 1'b1;
        fs_next[FS_REM+:33] = mlen - {25'd0, f_seen};
        if (mlen <= {16'd0, avail_seen_reg}) begin
          rec_len_next   = fs_next[FS_REM+:16];
          rec_flags_next = {1'b1, !f_started};
        end else begin
          rec_len_next   = avail[15:0];
          rec_flags_next = {1'b0, !f_started};
        end
        state_next = D_HDR;
      end

      D_HDR: begin
        if (out_free) begin
          out_valid_next = 1'b1;
          out_data_next = {
            16'd0,
            rec_len_reg,
            8'd0,
            cur_raw_reg ? RAW_SESSION : {{(8 - SID_W) {1'b0}}, cur_sid_reg},
            6'd0,
            rec_flags_reg,
            cur_raw_reg ? RQ_REC_RAW : RQ_REC_MSG
          };
          out_last_next = 1'b0;
          cnt_next[CNT_RXD_MESSAGES] = rec_flags_reg[1];
          out_left_next = rec_len_reg;
          state_next = D_DATA;
        end
      end

      D_DATA: begin
        // Emit a word once eight bytes or the rest of the record are aligned
        if (out_free && (out_left_reg != 16'd0) &&
            (({11'd0, acc_cnt_reg} >= 16'd8) || ({11'd0, acc_cnt_reg} >= out_left_reg))) begin
          emit = 1'b1;
          out_valid_next = 1'b1;
          out_data_next = acc_reg[63:0] & emit_mask;
          out_last_next = (out_left_reg <= 16'd8);
          out_left_next = out_left_reg - emit_bytes;
          acc_after = acc_reg >> 64;
          cnt_after = (acc_cnt_reg > 5'd8) ? acc_cnt_reg - 5'd8 : 5'd0;
        end

        if (emit && (out_left_reg <= 16'd8)) begin
          pos_next = pos_reg + {1'b0, rec_len_reg};
          if (fen_reg) begin
            if (f_known) begin
              rem_after = f_rem - {17'd0, rec_len_reg};
              fs_next[FS_REM+:33] = rem_after;
              fs_next[FS_STARTED] = 1'b1;
              if (rem_after == 33'd0) begin
                fs_next = {FS_W{1'b0}};
              end
            end else begin
              fs_next[FS_SEEN+:8] = f_seen + rec_len_reg[7:0];
              fs_next[FS_STARTED] = 1'b1;
            end
          end
          if ((pos_reg + {1'b0, rec_len_reg}) >= end_reg) begin
            fq_pop = 1'b1;
            free_next = cur_base_reg + rows_of(cur_len_reg);
            if (!cur_raw_reg && fen_reg) begin
              fs_wen   = 1'b1;
              fs_wdata = fs_next;
            end
            state_next = (!cur_raw_reg && cur_fin_reg) ? D_FIN : D_IDLE;
          end else begin
            state_next = D_PEEK;
          end
        end
      end

      // The peer's FIN, as a session event after the data before it
      D_FIN: begin
        if (out_free) begin
          out_valid_next = 1'b1;
          out_data_next = {
            16'd0, 16'd0, PEER_CLOSED_CODE, {{(8 - SID_W) {1'b0}}, cur_sid_reg}, 8'd0, RQ_REC_EVENT
          };
          out_last_next = 1'b1;
          state_next = D_IDLE;
        end
      end

      default: begin
        state_next = D_IDLE;
      end
    endcase

    // Row reads for the record, at most four ahead of the aligner
    rows_left = rows_init_reg ? rows_of({12'd0, skip_reg} + rec_len_reg) -
        {{ROW_AW{1'b0}}, pref_reg} : rd_rows_left_reg[ROW_AW:0];
    if ((state_reg == D_HDR) || (state_reg == D_DATA)) begin
      rd_rows_left_next = {{(15 - ROW_AW) {1'b0}}, rows_left};
      rows_init_next = 1'b0;
      // In the header cycle the row count is not settled yet, so the second row is judged
      // from the record's span alone
      if (((state_reg == D_DATA) ? (rows_left != {(ROW_AW + 1) {1'b0}}) :
           (rows_init_reg && (!pref_reg || spans_two))) && ram_free &&
          ((rowq_count_reg + {2'd0, data_rd_reg}) < ROWQ_DEPTH[2:0])) begin
        data_issue = 1'b1;
        rd_addr_full = cur_base_reg[ROW_AW-1:0] + rd_row_reg[ROW_AW-1:0];
        rd_row_next = rd_row_reg + 16'd1;
        rd_rows_left_next = {{(15 - ROW_AW) {1'b0}}, rows_left - 1'b1};
        data_rd_next = 1'b1;
      end

      // Append a row behind what is left
      acc_next = acc_after;
      acc_cnt_next = cnt_after;
      if (((rowq_count_reg != 3'd0) || data_rd_reg) && (cnt_after <= 5'd8)) begin
        if (rowq_count_reg == 3'd0) begin
          row_in   = ram_rdata;
          row_push = 1'b0;
        end else begin
          rowq_head_next  = rowq_head_reg + 1'b1;
          rowq_count_next = rowq_count_reg - 3'd1;
        end
        row_bytes = row_in >> {skip_reg, 3'b000};
        acc_next = acc_after | ({64'd0, row_bytes} << {cnt_after, 3'b000});
        acc_cnt_next = cnt_after + 5'd16 - {1'b0, skip_reg};
        skip_next = 4'd0;
      end
    end

    // A new record: clear the aligner and read its first row ahead of the header
    if ((state_next == D_HDR) && (state_reg != D_HDR)) begin
      acc_next = 192'd0;
      acc_cnt_next = 5'd0;
      skip_next = pos_next[3:0];
      rowq_head_next = 2'd0;
      rowq_tail_next = 2'd0;
      rowq_count_next = 3'd0;
      row_push = 1'b0;
      rows_init_next = 1'b1;
      pref_next = 1'b0;
      rd_row_next = {4'd0, pos_next[15:4]};
      if (ram_free && !peek_issue) begin
        data_issue = 1'b1;
        rd_addr_full = cur_base_next[ROW_AW-1:0] + pos_next[ROW_AW+3:4];
        rd_row_next = {4'd0, pos_next[15:4]} + 16'd1;
        data_rd_next = 1'b1;
        pref_next = 1'b1;
      end
    end

    // Two drops in one cycle: the second is counted a cycle later
    cnt_next[CNT_RXD_RING_DROP] = drop_raw || engine_drop || drop_pend_reg;
    drop_pend_next = (drop_raw && engine_drop) || (drop_pend_reg && (drop_raw || engine_drop));

    // A configuration change in the middle of a segment restarts the framing state
    cfg_hit_next = cfg_hit_reg;
    if (state_reg == D_IDLE) begin
      cfg_hit_next = 1'b0;
    end
    if (scfg_valid && (scfg_session == cur_sid_next)) begin
      cfg_hit_next = 1'b1;
    end
    if (cfg_hit_reg || (scfg_valid && (scfg_session == cur_sid_reg))) begin
      fs_wen = 1'b0;
    end

    if (row_push) begin
      rowq_next[rowq_tail_reg*128+:128] = ram_rdata;
      rowq_tail_next = rowq_tail_reg + 1'b1;
      rowq_count_next = rowq_count_next + 3'd1;
    end
    if (emit && (out_left_reg <= 16'd8)) begin
      rowq_count_next = 3'd0;
      rowq_head_next  = 2'd0;
      rowq_tail_next  = 2'd0;
    end
  end

  // Template id of the session at the head, kept for the load cycle
  always @(posedge clk) begin
    te_raddr_reg <= te_raddr;
  end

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

  // Queue counts and the session tables
  always @* begin
    fq_head_next = fq_head_reg + {{(FQ_AW - 1) {1'b0}}, fq_pop};
    fq_count_next = fq_count_reg + {{FQ_AW{1'b0}}, fq_tail_next != fq_tail_reg} -
                    {{FQ_AW{1'b0}}, fq_pop};
    vq_next = vq_reg;
    vq_valid_next = vq_valid_reg;
    if (vq_pop) begin
      vq_valid_next[fq_head_reg] = 1'b0;
    end
    if (vq_set) begin
      vq_valid_next[vq_set_slot] = 1'b1;
      vq_next[vq_set_slot*RXV_W+:RXV_W] = rxv_data;
    end
    if (vq_put) begin
      vq_valid_next[fq_tail_reg] = 1'b1;
      vq_next[fq_tail_reg*RXV_W+:RXV_W] = vq_put_data;
    end
    vq_count_next = vq_count_reg + {{VQ_AW{1'b0}}, vq_set} + {{VQ_AW{1'b0}}, vq_put} -
                    {{VQ_AW{1'b0}}, vq_pop};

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
      wp_reg <= {(ROW_AW + 1) {1'b0}};
      base_reg <= {(ROW_AW + 1) {1'b0}};
      free_reg <= {(ROW_AW + 1) {1'b0}};
      half_reg <= 1'b0;
      ovf_reg <= 1'b0;
      fq_head_reg <= {FQ_AW{1'b0}};
      fq_tail_reg <= {FQ_AW{1'b0}};
      fq_count_reg <= {(FQ_AW + 1) {1'b0}};
      oq_count_reg <= 5'd0;
      fin_pend_reg <= 1'b0;
      vq_valid_reg <= {VQ_DEPTH{1'b0}};
      vq_count_reg <= {(VQ_AW + 1) {1'b0}};
      vt_state_reg <= {(RX_TAGS * 2) {1'b0}};
      rx_tag_reg <= {RX_TAG_W{1'b0}};
      state_reg <= D_IDLE;
      peek_rd_reg <= 1'b0;
      data_rd_reg <= 1'b0;
      rd_rows_left_reg <= 16'd0;
      rows_init_reg <= 1'b0;
      pref_reg <= 1'b0;
      rowq_head_reg <= 2'd0;
      rowq_tail_reg <= 2'd0;
      rowq_count_reg <= 3'd0;
      acc_cnt_reg <= 5'd0;
      out_left_reg <= 16'd0;
      out_valid_reg <= 1'b0;
      cnt_reg <= {CNT_RXD_W{1'b0}};
      drop_pend_reg <= 1'b0;
      cfg_hit_reg <= 1'b0;
      sess_fen_reg <= {SESSIONS{1'b0}};
      fs_valid_reg <= {SESSIONS{1'b0}};
      te_written_reg <= {TEMPLATES{1'b0}};
    end else begin
      wp_reg <= wp_next;
      base_reg <= base_next;
      free_reg <= free_next;
      half_reg <= half_next;
      ovf_reg <= ovf_next;
      fq_head_reg <= fq_head_next;
      fq_tail_reg <= fq_tail_next;
      fq_count_reg <= fq_count_next;
      oq_count_reg <= oq_count_next;
      fin_pend_reg <= fin_pend_next;
      vq_valid_reg <= vq_valid_next;
      vq_count_reg <= vq_count_next;
      vt_state_reg <= vt_state_next;
      rx_tag_reg <= rx_tag_next;
      state_reg <= state_next;
      peek_rd_reg <= peek_rd_next;
      data_rd_reg <= data_rd_next;
      rd_rows_left_reg <= rd_rows_left_next;
      rows_init_reg <= rows_init_next;
      pref_reg <= pref_next;
      rowq_head_reg <= rowq_head_next;
      rowq_tail_reg <= rowq_tail_next;
      rowq_count_reg <= rowq_count_next;
      acc_cnt_reg <= acc_cnt_next;
      out_left_reg <= out_left_next;
      out_valid_reg <= out_valid_next;
      cnt_reg <= cnt_next;
      drop_pend_reg <= drop_pend_next;
      cfg_hit_reg <= cfg_hit_next;
      sess_fen_reg <= sess_fen_next;
      fs_valid_reg <= fs_valid_next;
      te_written_reg <= te_written_next;
    end
    lo_reg <= lo_next;
    fq_reg <= fq_next;
    vq_reg <= vq_next;
    vt_slot_reg <= vt_slot_next;
    vt_data_reg <= vt_data_next;
    cur_base_reg <= cur_base_next;
    cur_len_reg <= cur_len_next;
    cur_sid_reg <= cur_sid_next;
    cur_raw_reg <= cur_raw_next;
    cur_fin_reg <= cur_fin_next;
    fin_sid_reg <= fin_sid_next;
    pos_reg <= pos_next;
    end_reg <= end_next;
    rec_len_reg <= rec_len_next;
    rec_flags_reg <= rec_flags_next;
    fen_reg <= fen_next;
    te_reg <= te_next;
    fs_reg <= fs_next;
    peek_lane_reg <= peek_lane_next;
    peek_pos_reg <= peek_pos_next;
    avail_seen_reg <= avail_seen_next;
    rd_row_reg <= rd_row_next;
    rowq_reg <= rowq_next;
    acc_reg <= acc_next;
    skip_reg <= skip_next;
    out_data_reg <= out_data_next;
    out_last_reg <= out_last_next;
    sess_tpl_reg <= sess_tpl_next;
  end

  assign rxr_valid = out_valid_reg;
  assign rxr_data  = out_data_reg;
  assign rxr_last  = out_last_reg;
  assign cnt_rxd   = cnt_reg;

endmodule
