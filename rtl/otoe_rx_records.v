// Receive-ring record writer of rx deliver
// The delivery engine takes the frame at the head of the queue once its verdict is
// there, trims it to the verdict's in-order span and walks it one record at a time.
// With framing on it reads the message-length field ahead of a record when it has to,
// and every record is streamed through a byte aligner to the host DMA behind its header.
// We count a frame as done once the host DMA has taken the last word of its records, and
// a frame without records once every frame ahead of it is done, so the count follows
// the frame queue's order.
module otoe_rx_records #(
    parameter SESSIONS  = 64,
    parameter TEMPLATES = 256,
    parameter BUF_ROWS  = 1024
) (
    clk,
    rst,
    init_done,
    scfg_valid,
    scfg_session,
    fq_head,
    fq_empty,
    vq_head,
    fq_head_reg,
    vq_valid_reg,
    fq_pop,
    vq_pop,
    free_reg,
    drop_raw,
    wr_en,
    ram_rdata,
    data_issue,
    peek_issue,
    rd_addr_full,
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
    peek_lane_reg,
    peek_pos_reg,
    end_reg,
    facc_new,
    fcnt_new,
    mlen,
    state_reg,
    rows_init_reg,
    pref_reg,
    skip_reg,
    rec_len_reg,
    rxr_valid,
    rxr_ready,
    rxr_data,
    rxr_last,
    entries_done,
    cnt_rxd
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam ROW_AW = $clog2(BUF_ROWS);
  `include "otoe_rx_deliver.vh"

  localparam ROWQ_DEPTH = 4;
  localparam RAW_SESSION = 8'hFF;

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
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;

  // Frame queue and payload buffer
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the trim, length, delivery and FIN fields of the verdict are used here
  input wire [RXV_W-1:0] vq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FQ_W-1:0] fq_head;
  input wire fq_empty;
  input wire [FQ_AW-1:0] fq_head_reg;
  input wire [VQ_DEPTH-1:0] vq_valid_reg;
  output reg fq_pop;
  output reg vq_pop;
  output reg [ROW_AW:0] free_reg;
  input wire drop_raw;
  input wire wr_en;
  input wire [127:0] ram_rdata;
  output reg data_issue;
  output reg peek_issue;
  output reg [ROW_AW-1:0] rd_addr_full;

  // Framing tables
  output reg te_ren;
  output reg [TPL_W-1:0] te_raddr;
  input wire [TE_W-1:0] te_rdata;
  output reg fs_ren;
  output reg [SID_W-1:0] fs_raddr;
  input wire [FS_W-1:0] fs_rdata;
  output reg fs_wen;
  output reg [SID_W-1:0] fs_waddr;
  output reg [FS_W-1:0] fs_wdata;
  input wire [SESSIONS-1:0] sess_fen_reg;
  input wire [SESSIONS*TPL_W-1:0] sess_tpl_reg;
  input wire [SESSIONS-1:0] fs_valid_reg;
  input wire [TEMPLATES-1:0] te_written_reg;
  output reg [TE_W-1:0] te_reg;
  output reg [FS_W-1:0] fs_reg;
  output reg [3:0] peek_lane_reg;
  output reg [16:0] peek_pos_reg;
  output reg [16:0] end_reg;
  input wire [31:0] facc_new;
  input wire [2:0] fcnt_new;
  input wire [32:0] mlen;

  // Record state, read by the checker
  output reg [2:0] state_reg;
  output reg rows_init_reg;
  output reg pref_reg;
  output reg [3:0] skip_reg;
  output reg [15:0] rec_len_reg;

  // Receive ring
  output wire rxr_valid;
  input wire rxr_ready;
  output wire [63:0] rxr_data;
  output wire rxr_last;
  output reg [ORD_W-1:0] entries_done;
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

  reg [ROW_AW:0] free_next;
  reg cfg_hit_reg;
  reg cfg_hit_next;
  reg [TPL_W-1:0] te_raddr_reg;

  // Delivery engine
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
  reg [16:0] end_next;
  reg [15:0] rec_len_next;
  reg [1:0] rec_flags_reg;
  reg [1:0] rec_flags_next;
  reg fen_reg;
  reg fen_next;
  reg [TE_W-1:0] te_next;
  reg [FS_W-1:0] fs_next;
  reg peek_rd_reg;
  reg peek_rd_next;
  reg [3:0] peek_lane_next;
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
  reg out_end_reg;
  reg out_end_next;
  reg quiet_done;
  reg [CNT_RXD_W-1:0] cnt_reg;
  reg [CNT_RXD_W-1:0] cnt_next;

  wire [15:0] v_trim = vq_head[RXV_TRIM+:LEN_W];
  wire [15:0] v_len = vq_head[RXV_LEN+:LEN_W];
  wire [16:0] v_end = {1'b0, v_trim} + {1'b0, v_len};
  wire [15:0] head_len = fq_head[FQ_LEN+:16];
  wire [SID_W-1:0] head_sid = fq_head[FQ_SID+:SID_W];
  wire out_free = !out_valid_reg || rxr_ready;
  wire head_delivers = vq_head[RXV_DELIVER] && (v_len != 16'd0) && (v_end <= {1'b0, head_len});
  wire ram_free = !wr_en;

  // Template fields of the current session
  wire [6:0] t_off = te_reg[TE_OFF+:7];
  wire [2:0] t_width = te_reg[TE_WIDTH+:3];

  // Framing state of the current session
  wire f_known = fs_reg[FS_KNOWN];
  wire f_started = fs_reg[FS_STARTED];
  wire [32:0] f_rem = fs_reg[FS_REM+:33];
  wire [7:0] f_seen = fs_reg[FS_SEEN+:8];
  wire [2:0] f_fcnt = fs_reg[FS_FCNT+:3];

  wire [16:0] avail = end_reg - pos_reg;
  wire [7:0] field_idx = {1'b0, t_off} + {5'd0, f_fcnt};
  wire [16:0] peek_pos = pos_reg + {9'd0, field_idx} - {9'd0, f_seen};

  reg [ROW_AW:0] rows_left;
  wire spans_two = ({12'd0, skip_reg} + rec_len_reg) > 16'd16;
  reg rows_init_next;
  reg pref_next;
  reg row_push;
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
    out_end_next = out_end_reg;
    quiet_done = 1'b0;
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
        end else if (!fq_empty && vq_valid_reg[fq_head_reg] &&
                     (head_delivers || vq_head[RXV_FIN] || out_free)) begin
          vq_pop = 1'b1;
          cur_base_next = fq_head[FQ_BASE+:ROW_AW+1];
          cur_len_next = head_len;
          cur_sid_next = head_sid;
          cur_raw_next = 1'b0;
          cur_fin_next = vq_head[RXV_FIN];
          if (head_delivers) begin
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
            if (vq_head[RXV_FIN]) begin
              state_next = D_FIN;
            end else begin
              quiet_done = 1'b1;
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
          out_end_next = 1'b0;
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
          out_end_next = 1'b0;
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
            out_end_next = cur_raw_reg || !cur_fin_reg;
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

      // Peer closed, behind the data of the FIN segment
      D_FIN: begin
        if (out_free) begin
          out_valid_next = 1'b1;
          out_data_next = {
            16'd0, 16'd0, PEER_CLOSED_CODE, {{(8 - SID_W) {1'b0}}, cur_sid_reg}, 8'd0, RQ_REC_EVENT
          };
          out_last_next = 1'b1;
          out_end_next = 1'b1;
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

    cnt_next[CNT_RXD_RING_DROP] = drop_raw;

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

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {(ROW_AW + 1) {1'b0}};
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
      cfg_hit_reg <= 1'b0;
      entries_done <= {ORD_W{1'b0}};
    end else begin
      free_reg <= free_next;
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
      cfg_hit_reg <= cfg_hit_next;
      entries_done <= entries_done + {{(ORD_W - 1) {1'b0}}, out_valid_reg && rxr_ready && out_end_reg}
          + {{(ORD_W - 1) {1'b0}}, quiet_done};
    end
    cur_base_reg <= cur_base_next;
    cur_len_reg <= cur_len_next;
    cur_sid_reg <= cur_sid_next;
    cur_raw_reg <= cur_raw_next;
    cur_fin_reg <= cur_fin_next;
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
    out_end_reg <= out_end_next;
  end

  assign rxr_valid = out_valid_reg;
  assign rxr_data  = out_data_reg;
  assign rxr_last  = out_last_reg;
  assign cnt_rxd   = cnt_reg;

endmodule
