// Retransmission buffer
//
// Payload sits in 64-byte cells of two 256-bit words, and a metadata row per cell holds its next
// cell and, on a segment's head cell, the segment descriptor, its last cell and the next segment.
// Output-stage writes are queued and stored as they come, a commit appends the frame as one
// segment at its session's tail, and a walker retires acknowledged or released segments onto the
// free list behind the head pointer. One sequencer owns the metadata port, so that a pop, an append
// and a retire are each atomic, and the reader walks a segment at a time from the session's head.
module otoe_rtx_buf #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    init_done,
    scfg_valid,
    scfg_session,
    scfg_data,
    cells_avail,
    cells_room,
    rsv_valid,
    rsv_session,
    rsv_len,
    rsv_rel_valid,
    rsv_rel_session,
    rsv_rel_len,
    cw_start_valid,
    cw_start_session,
    cw_start_seq,
    cw_start_len,
    cw_word_valid,
    cw_word_data,
    cw_end_valid,
    cw_end_commit,
    cw_end_sum,
    rbu_valid,
    rbu_session,
    rbu_op,
    rbu_seq,
    lk_valid,
    lk_session,
    lk_seq,
    rr_req_valid,
    rr_req_ready,
    rr_req_session,
    rr_req_seq,
    rr_rsp_valid,
    rr_rsp_found,
    rr_rsp_seq,
    rr_rsp_len,
    rr_rsp_sum,
    rr_data_valid,
    rr_data_ready,
    rr_data,
    rr_data_last,
    rr_stale,
    rr_abort
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  localparam CCNT_W = CID_W + 1;
  localparam GEN_W = 4;
  localparam QUOTA_W = 12;
  localparam FC_W = LEN_W - 5;
  localparam WCNT_W = LEN_W - 4;
  localparam ACC_W = (CCNT_W > FC_W ? CCNT_W : FC_W) + 2;
  localparam ROOM_W = (CCNT_W > QUOTA_W ? CCNT_W : QUOTA_W) + 1;
  localparam [ROOM_W-1:0] ROOM_MAX = (1 << CCNT_W) - 1;

  // Metadata row
  localparam M_NEXT = 0;
  localparam M_SEGN = M_NEXT + CID_W;
  localparam M_LAST = M_SEGN + CID_W;
  localparam M_SEQ = M_LAST + CID_W;
  localparam M_LEN = M_SEQ + SEQ_W;
  localparam M_SUM = M_LEN + LEN_W;
  localparam M_GEN = M_SUM + 16;
  localparam META_W = M_GEN + GEN_W;

  // Frame control queue entry, a start or an end
  localparam C_END = 0;
  localparam C_SESSION = C_END + 1;
  localparam C_SEQ = C_SESSION + SID_W;
  localparam C_LEN = C_SEQ + SEQ_W;
  localparam C_GEN = C_LEN + LEN_W;
  localparam C_COMMIT = C_GEN + GEN_W;
  localparam C_SUM = C_COMMIT + 1;
  localparam C_WORDS = C_SUM + 16;
  localparam FCQ_W = C_WORDS + WCNT_W;

  // Commit queue entry
  localparam Q_SESSION = 0;
  localparam Q_SEQ = Q_SESSION + SID_W;
  localparam Q_LEN = Q_SEQ + SEQ_W;
  localparam Q_SUM = Q_LEN + LEN_W;
  localparam Q_GEN = Q_SUM + 16;
  localparam Q_FIRST = Q_GEN + GEN_W;
  localparam Q_SECOND = Q_FIRST + CID_W;
  localparam Q_LAST = Q_SECOND + CID_W;
  localparam Q_CELLS = Q_LAST + CID_W;
  localparam Q_COMMIT = Q_CELLS + FC_W;
  localparam CQ_W = Q_COMMIT + 1;

  // Sequencer states
  localparam EN_IDLE = 3'd0;
  localparam EN_POP = 3'd1;
  localparam EN_CMT_CAP = 3'd2;
  localparam EN_CMT_WR = 3'd3;
  localparam EN_WALK_CAP = 3'd4;
  localparam EN_WALK_DEC = 3'd5;

  // Reader states
  localparam RD_IDLE = 3'd0;
  localparam RD_LOOK = 3'd1;
  localparam RD_CAP = 3'd2;
  localparam RD_DEC = 3'd3;
  localparam RD_DATA = 3'd4;

  input wire clk;
  input wire rst;
  // The buffer needs no init walk, and takes only the quota of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  input wire init_done;

  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [CCNT_W-1:0] cells_avail;
  output wire [SESSIONS*CCNT_W-1:0] cells_room;
  input wire rsv_valid;
  input wire [SID_W-1:0] rsv_session;
  input wire [LEN_W-1:0] rsv_len;
  input wire rsv_rel_valid;
  input wire [SID_W-1:0] rsv_rel_session;
  input wire [LEN_W-1:0] rsv_rel_len;

  input wire cw_start_valid;
  input wire [SID_W-1:0] cw_start_session;
  input wire [SEQ_W-1:0] cw_start_seq;
  input wire [LEN_W-1:0] cw_start_len;
  input wire cw_word_valid;
  input wire [WORD256_W-1:0] cw_word_data;
  input wire cw_end_valid;
  input wire cw_end_commit;
  input wire [15:0] cw_end_sum;

  input wire rbu_valid;
  input wire [SID_W-1:0] rbu_session;
  input wire [RBU_W-1:0] rbu_op;
  input wire [SEQ_W-1:0] rbu_seq;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire lk_valid;
  input wire [SID_W-1:0] lk_session;
  input wire [SEQ_W-1:0] lk_seq;
  input wire rr_abort;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rr_stale;
  input wire rr_req_valid;
  output wire rr_req_ready;
  input wire [SID_W-1:0] rr_req_session;
  input wire [SEQ_W-1:0] rr_req_seq;
  output wire rr_rsp_valid;
  output wire rr_rsp_found;
  output wire [SEQ_W-1:0] rr_rsp_seq;
  output wire [LEN_W-1:0] rr_rsp_len;
  output wire [15:0] rr_rsp_sum;
  output wire rr_data_valid;
  input wire rr_data_ready;
  output wire [WORD256_W-1:0] rr_data;
  output wire rr_data_last;

  // Cells of a byte count, rounded up
  function automatic [FC_W-1:0] cells_of;
    input [LEN_W-1:0] len;
    begin
      cells_of = {1'b0, len[LEN_W-1:6]} + {{(FC_W - 1) {1'b0}}, |len[5:0]};
    end
  endfunction

  function automatic [ACC_W-1:0] widen_count;
    input [CCNT_W-1:0] count;
    begin
      widen_count = {{(ACC_W - CCNT_W) {1'b0}}, count};
    end
  endfunction

  function automatic [ACC_W-1:0] widen_frame;
    input [FC_W-1:0] count;
    begin
      widen_frame = {{(ACC_W - FC_W) {1'b0}}, count};
    end
  endfunction

  // Per-session state
  reg  [  SESSIONS*CID_W-1:0] head_reg;
  reg  [  SESSIONS*CID_W-1:0] head_next;
  reg  [  SESSIONS*CID_W-1:0] tail_reg;
  reg  [  SESSIONS*CID_W-1:0] tail_next;
  reg  [        SESSIONS-1:0] chain_reg;
  reg  [        SESSIONS-1:0] chain_next;
  reg  [  SESSIONS*GEN_W-1:0] gen_reg;
  reg  [  SESSIONS*GEN_W-1:0] gen_next;
  reg  [  SESSIONS*SEQ_W-1:0] ack_reg;
  reg  [  SESSIONS*SEQ_W-1:0] ack_next;
  reg  [        SESSIONS-1:0] acked_reg;
  reg  [        SESSIONS-1:0] acked_next;
  reg  [        SESSIONS-1:0] work_reg;
  reg  [        SESSIONS-1:0] work_next;
  reg  [ SESSIONS*CCNT_W-1:0] load_reg;
  reg  [ SESSIONS*CCNT_W-1:0] load_next;
  reg  [SESSIONS*QUOTA_W-1:0] quota_reg;
  reg  [SESSIONS*QUOTA_W-1:0] quota_next;
  reg  [ SESSIONS*CCNT_W-1:0] room_reg;
  reg  [ SESSIONS*CCNT_W-1:0] room_next;

  // Free cells
  reg  [          CCNT_W-1:0] avail_reg;
  reg  [          CCNT_W-1:0] avail_next;
  reg  [          CCNT_W-1:0] rsv_total_reg;
  reg  [          CCNT_W-1:0] rsv_total_next;
  reg  [          CCNT_W-1:0] never_used_reg;
  reg  [          CCNT_W-1:0] never_used_next;
  reg  [           CID_W-1:0] free_head_reg;
  reg  [           CID_W-1:0] free_head_next;
  reg  [          CCNT_W-1:0] free_cnt_reg;
  reg  [          CCNT_W-1:0] free_cnt_next;
  reg  [           CID_W-1:0] spare_reg;
  reg  [           CID_W-1:0] spare_next;
  reg                         spare_valid_reg;
  reg                         spare_valid_next;

  // Frame being written
  reg  [          WCNT_W-1:0] in_words_reg;
  reg  [          WCNT_W-1:0] in_words_next;
  reg                         wf_active_reg;
  reg                         wf_active_next;
  reg  [           SID_W-1:0] wf_session_reg;
  reg  [           SID_W-1:0] wf_session_next;
  reg  [           SEQ_W-1:0] wf_seq_reg;
  reg  [           SEQ_W-1:0] wf_seq_next;
  reg  [           LEN_W-1:0] wf_len_reg;
  reg  [           LEN_W-1:0] wf_len_next;
  reg  [           GEN_W-1:0] wf_gen_reg;
  reg  [           GEN_W-1:0] wf_gen_next;
  reg  [            FC_W-1:0] wf_rsv_reg;
  reg  [            FC_W-1:0] wf_rsv_next;
  reg  [            FC_W-1:0] wf_alloc_reg;
  reg  [            FC_W-1:0] wf_alloc_next;
  reg  [          WCNT_W-1:0] wf_words_reg;
  reg  [          WCNT_W-1:0] wf_words_next;
  reg  [           CID_W-1:0] wf_first_reg;
  reg  [           CID_W-1:0] wf_first_next;
  reg  [           CID_W-1:0] wf_second_reg;
  reg  [           CID_W-1:0] wf_second_next;
  reg  [           CID_W-1:0] wf_prev_reg;
  reg  [           CID_W-1:0] wf_prev_next;
  reg                         link_valid_reg;
  reg                         link_valid_next;
  reg  [           CID_W-1:0] link_from_reg;
  reg  [           CID_W-1:0] link_from_next;
  reg  [           CID_W-1:0] link_to_reg;
  reg  [           CID_W-1:0] link_to_next;

  // Sequencer
  reg  [                 2:0] en_state_reg;
  reg  [                 2:0] en_state_next;
  reg  [          META_W-1:0] cmt_row_reg;
  reg  [          META_W-1:0] cmt_row_next;
  reg  [           CID_W-1:0] cmt_tail_reg;
  reg  [           CID_W-1:0] cmt_tail_next;
  reg  [           SID_W-1:0] walk_sess_reg;
  reg  [           SID_W-1:0] walk_sess_next;
  reg  [           SEQ_W-1:0] walk_end_reg;
  reg  [           SEQ_W-1:0] walk_end_next;
  reg  [           CID_W-1:0] walk_last_reg;
  reg  [           CID_W-1:0] walk_last_next;
  reg  [           CID_W-1:0] walk_segn_reg;
  reg  [           CID_W-1:0] walk_segn_next;
  reg  [           GEN_W-1:0] walk_gen_reg;
  reg  [           GEN_W-1:0] walk_gen_next;
  reg  [            FC_W-1:0] walk_cells_reg;
  reg  [            FC_W-1:0] walk_cells_next;
  reg  [           SID_W-1:0] pick_reg;
  reg  [           SID_W-1:0] pick_next;
  reg                         pick_valid_reg;
  reg                         pick_valid_next;
  reg  [           SID_W-1:0] pick_last_reg;
  reg  [           SID_W-1:0] pick_last_next;

  // Reader
  reg  [                 2:0] rd_state_reg;
  reg  [                 2:0] rd_state_next;
  reg  [           SID_W-1:0] rd_session_reg;
  reg  [           SID_W-1:0] rd_session_next;
  reg  [           SEQ_W-1:0] rd_seq_reg;
  reg  [           SEQ_W-1:0] rd_seq_next;
  reg                         rd_first_reg;
  reg                         rd_first_next;
  reg  [           CID_W-1:0] rd_seg_reg;
  reg  [           CID_W-1:0] rd_seg_next;
  reg  [           SEQ_W-1:0] rd_off_reg;
  reg  [           SEQ_W-1:0] rd_off_next;
  reg  [           SEQ_W-1:0] rd_end_reg;
  reg  [           SEQ_W-1:0] rd_end_next;
  reg  [           SEQ_W-1:0] rd_dseq_reg;
  reg  [           SEQ_W-1:0] rd_dseq_next;
  reg  [           LEN_W-1:0] rd_dlen_reg;
  reg  [           LEN_W-1:0] rd_dlen_next;
  reg  [                15:0] rd_dsum_reg;
  reg  [                15:0] rd_dsum_next;
  reg  [           GEN_W-1:0] rd_dgen_reg;
  reg  [           GEN_W-1:0] rd_dgen_next;
  reg  [           CID_W-1:0] rd_dsegn_reg;
  reg  [           CID_W-1:0] rd_dsegn_next;
  reg  [           CID_W-1:0] rd_cell_reg;
  reg  [           CID_W-1:0] rd_cell_next;
  reg                         rd_wsel_reg;
  reg                         rd_wsel_next;
  reg  [          WCNT_W-1:0] rd_left_reg;
  reg  [          WCNT_W-1:0] rd_left_next;
  reg  [           CID_W-1:0] rd_nxt_reg;
  reg  [           CID_W-1:0] rd_nxt_next;
  reg                         rd_nxt_ok_reg;
  reg                         rd_nxt_ok_next;
  reg                         rd_nxt_wait_reg;
  reg                         rd_nxt_wait_next;
  reg                         issue_d1_reg;
  reg                         issue_d1_next;
  reg                         issue_last_d1_reg;
  reg                         issue_last_d1_next;
  reg                         rsp_valid_reg;
  reg                         rsp_valid_next;
  reg                         rsp_found_reg;
  reg                         rsp_found_next;
  reg  [           SEQ_W-1:0] rsp_seq_reg;
  reg  [           SEQ_W-1:0] rsp_seq_next;
  reg  [           LEN_W-1:0] rsp_len_reg;
  reg  [           LEN_W-1:0] rsp_len_next;
  reg  [                15:0] rsp_sum_reg;
  reg  [                15:0] rsp_sum_next;

  // Queue levels, handshakes and events that only the checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 2:0] ctl_level;
  wire [                 2:0] word_level;
  wire [                 1:0] cq_level;
  wire                        ctl_in_ready;
  wire                        word_in_ready;
  wire                        out_in_ready;
  reg                         do_start;
  reg                         append_valid;
  reg                         retire_valid;
  reg  [           ACC_W-1:0] avail_sum;
  reg  [           ACC_W-1:0] rsv_sum;
  wire [           ACC_W-1:0] splice_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queues
  wire                        ctl_in_valid;
  wire [           FCQ_W-1:0] ctl_in_data;
  wire                        ctl_valid;
  wire [           FCQ_W-1:0] ctl_data;
  reg                         ctl_pop;
  wire                        word_valid;
  wire [       WORD256_W-1:0] word_data;
  reg                         word_pop;
  reg                         cq_push;
  reg  [            CQ_W-1:0] cq_in_data;
  wire                        cq_in_ready;
  wire                        cq_valid;
  wire [            CQ_W-1:0] cq_data;
  reg                         cq_pop;
  wire [                 1:0] out_level;
  wire [         WORD256_W:0] out_data;

  // RAM ports
  reg                         meta_en;
  reg                         meta_we;
  reg  [           CID_W-1:0] meta_addr;
  reg  [          META_W-1:0] meta_wdata;
  wire [          META_W-1:0] meta_rdata;
  reg                         cell_en;
  reg                         cell_we;
  reg  [             CID_W:0] cell_addr;
  reg  [       WORD256_W-1:0] cell_wdata;
  wire [       WORD256_W-1:0] cell_rdata;

  // Events shared between the writer, sequencer and counters
  reg                         do_word;
  reg                         do_alloc;
  reg                         do_end;
  reg  [            FC_W-1:0] end_rem;
  reg                         splice_valid;
  reg  [           SID_W-1:0] splice_session;
  reg  [           CID_W-1:0] splice_first;
  reg  [           CID_W-1:0] splice_last;
  reg  [            FC_W-1:0] splice_cells;
  reg                         work_clear;
  reg  [           SID_W-1:0] work_clear_session;
  reg                         rd_meta_req;
  reg  [           CID_W-1:0] rd_meta_addr;
  reg                         rd_meta_grant;
  reg                         pop_grant;
  reg                         rd_issue;

  wire [            FC_W-1:0] rsv_cells = cells_of(rsv_len);
  wire [            FC_W-1:0] rel_cells = cells_of(rsv_rel_len);
  wire                        rd_busy = rd_state_reg != RD_IDLE;

  // Frame control and word queues
  assign ctl_in_valid = cw_start_valid || cw_end_valid;
  assign ctl_in_data = cw_start_valid ?
      {{WCNT_W{1'b0}}, 16'd0, 1'b0, gen_reg[cw_start_session*GEN_W+:GEN_W], cw_start_len,
       cw_start_seq, cw_start_session, 1'b0} :
      {in_words_reg + {{(WCNT_W - 1) {1'b0}}, cw_word_valid}, cw_end_sum, cw_end_commit,
       {GEN_W{1'b0}}, {LEN_W{1'b0}}, {SEQ_W{1'b0}}, {SID_W{1'b0}}, 1'b1};

  always @* begin
    in_words_next = in_words_reg;
    if (cw_start_valid) begin
      in_words_next = {{(WCNT_W - 1) {1'b0}}, cw_word_valid};
    end else if (cw_word_valid) begin
      in_words_next = in_words_reg + 1'b1;
    end
  end

  otoe_rtx_fifo #(
      .WIDTH(FCQ_W),
      .DEPTH(4)
  ) u_ctl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ctl_in_valid),
      .s_ready(ctl_in_ready),
      .s_data (ctl_in_data),
      .m_valid(ctl_valid),
      .m_ready(ctl_pop),
      .m_data (ctl_data),
      .level  (ctl_level)
  );

  otoe_rtx_fifo #(
      .WIDTH(WORD256_W),
      .DEPTH(4)
  ) u_word_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cw_word_valid),
      .s_ready(word_in_ready),
      .s_data (cw_word_data),
      .m_valid(word_valid),
      .m_ready(word_pop),
      .m_data (word_data),
      .level  (word_level)
  );

  otoe_rtx_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(2)
  ) u_commit_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cq_push),
      .s_ready(cq_in_ready),
      .s_data (cq_in_data),
      .m_valid(cq_valid),
      .m_ready(cq_pop),
      .m_data (cq_data),
      .level  (cq_level)
  );

  // Memories
  otoe_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH(META_W)
  ) u_meta_ram (
      .clk  (clk),
      .en   (meta_en),
      .we   (meta_we),
      .addr (meta_addr),
      .wdata(meta_wdata),
      .rdata(meta_rdata)
  );

  otoe_ram_sp #(
      .DEPTH(2 * CELLS),
      .WIDTH(WORD256_W)
  ) u_cell_ram (
      .clk  (clk),
      .en   (cell_en),
      .we   (cell_we),
      .addr (cell_addr),
      .wdata(cell_wdata),
      .rdata(cell_rdata)
  );

  // Writer
  wire ctl_is_end = ctl_data[C_END];
  wire [WCNT_W-1:0] ctl_words = ctl_data[C_WORDS+:WCNT_W];
  wire end_ready = wf_active_reg && ctl_valid && ctl_is_end && ctl_words == wf_words_reg;

  always @* begin
    wf_active_next  = wf_active_reg;
    wf_session_next = wf_session_reg;
    wf_seq_next     = wf_seq_reg;
    wf_len_next     = wf_len_reg;
    wf_gen_next     = wf_gen_reg;
    wf_rsv_next     = wf_rsv_reg;
    wf_alloc_next   = wf_alloc_reg;
    wf_words_next   = wf_words_reg;
    wf_first_next   = wf_first_reg;
    wf_second_next  = wf_second_reg;
    wf_prev_next    = wf_prev_reg;
    do_start        = 1'b0;
    do_word         = 1'b0;
    do_alloc        = 1'b0;
    do_end          = 1'b0;
    end_rem         = wf_rsv_reg - wf_alloc_reg;
    ctl_pop         = 1'b0;
    word_pop        = 1'b0;
    cq_push         = 1'b0;
    cq_in_data      = {CQ_W{1'b0}};
    cell_en         = 1'b0;
    cell_we         = 1'b0;
    cell_addr       = {wf_prev_reg, 1'b1};
    cell_wdata      = word_data;

    if (!wf_active_reg) begin
      if (ctl_valid && !ctl_is_end) begin
        do_start        = 1'b1;
        ctl_pop         = 1'b1;
        wf_active_next  = 1'b1;
        wf_session_next = ctl_data[C_SESSION+:SID_W];
        wf_seq_next     = ctl_data[C_SEQ+:SEQ_W];
        wf_len_next     = ctl_data[C_LEN+:LEN_W];
        wf_gen_next     = ctl_data[C_GEN+:GEN_W];
        wf_rsv_next     = cells_of(ctl_data[C_LEN+:LEN_W]);
        wf_alloc_next   = {FC_W{1'b0}};
        wf_words_next   = {WCNT_W{1'b0}};
      end
    end else if (end_ready) begin
      if (cq_in_ready) begin
        do_end                       = 1'b1;
        ctl_pop                      = 1'b1;
        cq_push                      = 1'b1;
        wf_active_next               = 1'b0;
        cq_in_data[Q_SESSION+:SID_W] = wf_session_reg;
        cq_in_data[Q_SEQ+:SEQ_W]     = wf_seq_reg;
        cq_in_data[Q_LEN+:LEN_W]     = wf_len_reg;
        cq_in_data[Q_SUM+:16]        = ctl_data[C_SUM+:16];
        cq_in_data[Q_GEN+:GEN_W]     = wf_gen_reg;
        cq_in_data[Q_FIRST+:CID_W]   = wf_first_reg;
        cq_in_data[Q_SECOND+:CID_W]  = wf_second_reg;
        cq_in_data[Q_LAST+:CID_W]    = wf_prev_reg;
        cq_in_data[Q_CELLS+:FC_W]    = wf_alloc_reg;
        cq_in_data[Q_COMMIT]         = ctl_data[C_COMMIT];
      end
    end else if (word_valid) begin
      if (wf_words_reg[0]) begin
        do_word = 1'b1;
      end else if (spare_valid_reg && !link_valid_reg) begin
        do_word  = 1'b1;
        do_alloc = 1'b1;
      end
    end

    // Store the word, taking a new cell on every even word
    if (do_word) begin
      word_pop      = 1'b1;
      cell_en       = 1'b1;
      cell_we       = 1'b1;
      wf_words_next = wf_words_reg + 1'b1;
      if (do_alloc) begin
        cell_addr     = {spare_reg, 1'b0};
        wf_alloc_next = wf_alloc_reg + 1'b1;
        wf_prev_next  = spare_reg;
        if (wf_alloc_reg == {FC_W{1'b0}}) begin
          wf_first_next = spare_reg;
        end
        if (wf_alloc_reg == {{(FC_W - 1) {1'b0}}, 1'b1}) begin
          wf_second_next = spare_reg;
        end
      end
    end

    // Reader takes the cell port when the writer leaves it
    if (!do_word && rd_issue) begin
      cell_en   = 1'b1;
      cell_addr = {rd_cell_reg, rd_wsel_reg};
    end
  end

  // Metadata sequencer
  wire [SID_W-1:0] cq_session = cq_data[Q_SESSION+:SID_W];
  wire [CID_W-1:0] cq_first = cq_data[Q_FIRST+:CID_W];
  wire [FC_W-1:0] cq_cells = cq_data[Q_CELLS+:FC_W];
  wire cq_stale = cq_data[Q_GEN+:GEN_W] != gen_reg[cq_session*GEN_W+:GEN_W];
  wire pop_req = !spare_valid_reg && never_used_reg == CELLS[CCNT_W-1:0] &&
      free_cnt_reg != {CCNT_W{1'b0}};
  wire walk_ok = pick_valid_reg && work_reg[pick_reg] && !(rd_busy && rd_session_reg == pick_reg);
  wire [SEQ_W-1:0] walk_ack = ack_reg[walk_sess_reg*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] walk_gap = walk_ack - walk_end_reg;
  wire walk_retire = walk_gen_reg != gen_reg[walk_sess_reg*GEN_W+:GEN_W] ||
      (acked_reg[walk_sess_reg] && !walk_gap[SEQ_W-1]);
  wire [CID_W-1:0] walk_head = head_reg[walk_sess_reg*CID_W+:CID_W];

  reg [META_W-1:0] desc_row;

  always @* begin
    desc_row = {META_W{1'b0}};
    desc_row[M_NEXT+:CID_W] = cq_data[Q_SECOND+:CID_W];
    desc_row[M_LAST+:CID_W] = cq_data[Q_LAST+:CID_W];
    desc_row[M_SEQ+:SEQ_W] = cq_data[Q_SEQ+:SEQ_W];
    desc_row[M_LEN+:LEN_W] = cq_data[Q_LEN+:LEN_W];
    desc_row[M_SUM+:16] = cq_data[Q_SUM+:16];
    desc_row[M_GEN+:GEN_W] = cq_data[Q_GEN+:GEN_W];
  end

  always @* begin
    en_state_next      = en_state_reg;
    cmt_row_next       = cmt_row_reg;
    cmt_tail_next      = cmt_tail_reg;
    walk_sess_next     = walk_sess_reg;
    walk_end_next      = walk_end_reg;
    walk_last_next     = walk_last_reg;
    walk_segn_next     = walk_segn_reg;
    walk_gen_next      = walk_gen_reg;
    walk_cells_next    = walk_cells_reg;
    head_next          = head_reg;
    tail_next          = tail_reg;
    chain_next         = chain_reg;
    free_head_next     = free_head_reg;
    spare_next         = spare_reg;
    spare_valid_next   = spare_valid_reg;
    never_used_next    = never_used_reg;
    link_valid_next    = link_valid_reg;
    link_from_next     = link_from_reg;
    link_to_next       = link_to_reg;
    meta_en            = 1'b0;
    meta_we            = 1'b0;
    meta_addr          = free_head_reg;
    meta_wdata         = desc_row;
    cq_pop             = 1'b0;
    splice_valid       = 1'b0;
    splice_session     = cq_session;
    splice_first       = cq_first;
    splice_last        = cq_data[Q_LAST+:CID_W];
    splice_cells       = cq_cells;
    append_valid       = 1'b0;
    retire_valid       = 1'b0;
    work_clear         = 1'b0;
    work_clear_session = pick_reg;
    rd_meta_grant      = 1'b0;
    pop_grant          = 1'b0;

    // Spare cell from the never-used range
    if (do_alloc) begin
      spare_valid_next = 1'b0;
    end else if (!spare_valid_reg && never_used_reg != CELLS[CCNT_W-1:0]) begin
      spare_next       = never_used_reg[CID_W-1:0];
      spare_valid_next = 1'b1;
      never_used_next  = never_used_reg + 1'b1;
    end

    // Link the previous cell of the frame to the new one
    if (do_alloc && wf_alloc_reg != {FC_W{1'b0}}) begin
      link_valid_next = 1'b1;
      link_from_next  = wf_prev_reg;
      link_to_next    = spare_reg;
    end

    case (en_state_reg)
      // Reads first, since a retransmission waits on them
      EN_IDLE: begin
        if (rd_meta_req) begin
          meta_en       = 1'b1;
          meta_addr     = rd_meta_addr;
          rd_meta_grant = 1'b1;
        end else if (pop_req) begin
          pop_grant        = 1'b1;
          meta_en          = 1'b1;
          meta_addr        = free_head_reg;
          spare_next       = free_head_reg;
          spare_valid_next = 1'b1;
          en_state_next    = EN_POP;
        end else if (link_valid_reg) begin
          meta_en                   = 1'b1;
          meta_we                   = 1'b1;
          meta_addr                 = link_from_reg;
          meta_wdata                = {META_W{1'b0}};
          meta_wdata[M_NEXT+:CID_W] = link_to_reg;
          link_valid_next           = 1'b0;
        end else if (cq_valid) begin
          if (cq_cells == {FC_W{1'b0}}) begin
            cq_pop = 1'b1;
          end else if (!cq_data[Q_COMMIT] || cq_stale) begin
            cq_pop       = 1'b1;
            splice_valid = 1'b1;
          end else if (!chain_reg[cq_session]) begin
            meta_en                            = 1'b1;
            meta_we                            = 1'b1;
            meta_addr                          = cq_first;
            meta_wdata                         = desc_row;
            cq_pop                             = 1'b1;
            append_valid                       = 1'b1;
            head_next[cq_session*CID_W+:CID_W] = cq_first;
            tail_next[cq_session*CID_W+:CID_W] = cq_first;
            chain_next[cq_session]             = 1'b1;
          end else begin
            meta_en       = 1'b1;
            meta_addr     = tail_reg[cq_session*CID_W+:CID_W];
            cmt_tail_next = tail_reg[cq_session*CID_W+:CID_W];
            en_state_next = EN_CMT_CAP;
          end
        end else if (walk_ok) begin
          if (!chain_reg[pick_reg]) begin
            work_clear = 1'b1;
          end else begin
            meta_en        = 1'b1;
            meta_addr      = head_reg[pick_reg*CID_W+:CID_W];
            walk_sess_next = pick_reg;
            en_state_next  = EN_WALK_CAP;
          end
        end
      end

      EN_POP: begin
        free_head_next = meta_rdata[M_NEXT+:CID_W];
        en_state_next  = EN_IDLE;
      end

      EN_CMT_CAP: begin
        cmt_row_next  = meta_rdata;
        meta_en       = 1'b1;
        meta_we       = 1'b1;
        meta_addr     = cq_first;
        meta_wdata    = desc_row;
        en_state_next = EN_CMT_WR;
      end

      EN_CMT_WR: begin
        meta_en                            = 1'b1;
        meta_we                            = 1'b1;
        meta_addr                          = cmt_tail_reg;
        meta_wdata                         = cmt_row_reg;
        meta_wdata[M_SEGN+:CID_W]          = cq_first;
        cq_pop                             = 1'b1;
        append_valid                       = 1'b1;
        tail_next[cq_session*CID_W+:CID_W] = cq_first;
        en_state_next                      = EN_IDLE;
      end

      EN_WALK_CAP: begin
        walk_end_next   = meta_rdata[M_SEQ+:SEQ_W] + {{(SEQ_W - LEN_W) {1'b0}}, meta_rdata[M_LEN+:LEN_W]};
        walk_last_next = meta_rdata[M_LAST+:CID_W];
        walk_segn_next = meta_rdata[M_SEGN+:CID_W];
        walk_gen_next = meta_rdata[M_GEN+:GEN_W];
        walk_cells_next = cells_of(meta_rdata[M_LEN+:LEN_W]);
        en_state_next = EN_WALK_DEC;
      end

      EN_WALK_DEC: begin
        en_state_next = EN_IDLE;
        if (walk_retire) begin
          splice_valid   = 1'b1;
          retire_valid   = 1'b1;
          splice_session = walk_sess_reg;
          splice_first   = walk_head;
          splice_last    = walk_last_reg;
          splice_cells   = walk_cells_reg;
          if (walk_head == tail_reg[walk_sess_reg*CID_W+:CID_W]) begin
            chain_next[walk_sess_reg] = 1'b0;
          end else begin
            head_next[walk_sess_reg*CID_W+:CID_W] = walk_segn_reg;
          end
        end else begin
          work_clear         = 1'b1;
          work_clear_session = walk_sess_reg;
        end
      end

      default: begin
        en_state_next = EN_IDLE;
      end
    endcase

    // Splice a chain of cells onto the free list with one write
    if (splice_valid) begin
      meta_en                   = 1'b1;
      meta_we                   = 1'b1;
      meta_addr                 = splice_last;
      meta_wdata                = {META_W{1'b0}};
      meta_wdata[M_NEXT+:CID_W] = free_head_reg;
      free_head_next            = splice_first;
    end
  end

  // Free list count, kept apart from the spare
  assign splice_count = widen_frame(splice_cells);

  always @* begin
    free_cnt_next = free_cnt_reg;
    if (splice_valid) begin
      free_cnt_next = free_cnt_next + splice_count[CCNT_W-1:0];
    end
    if (pop_grant) begin
      free_cnt_next = free_cnt_next - 1'b1;
    end
  end

  // Walker picks sessions with work in turn
  reg [SESSIONS-1:0] pick_upper;
  reg [SESSIONS-1:0] pick_cand;
  integer pick_index;

  always @* begin
    pick_next       = pick_reg;
    pick_valid_next = 1'b0;
    pick_last_next  = pick_last_reg;
    pick_cand       = work_reg;
    if (rd_busy) begin
      pick_cand[rd_session_reg] = 1'b0;
    end
    for (pick_index = 0; pick_index < SESSIONS; pick_index = pick_index + 1) begin
      pick_upper[pick_index] = pick_cand[pick_index] && pick_index[SID_W-1:0] > pick_last_reg;
    end
    for (pick_index = SESSIONS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pick_cand[pick_index]) begin
        pick_next       = pick_index[SID_W-1:0];
        pick_valid_next = 1'b1;
      end
    end
    for (pick_index = SESSIONS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pick_upper[pick_index]) begin
        pick_next = pick_index[SID_W-1:0];
      end
    end
    if (en_state_reg == EN_IDLE && walk_ok && chain_reg[pick_reg]) begin
      pick_last_next = pick_reg;
    end
  end

  // Updates from the pipeline
  always @* begin
    gen_next   = gen_reg;
    ack_next   = ack_reg;
    acked_next = acked_reg;
    work_next  = work_reg;
    quota_next = quota_reg;

    if (work_clear) begin
      work_next[work_clear_session] = 1'b0;
    end

    if (rbu_valid && rbu_op == RBU_ACK) begin
      ack_next[rbu_session*SEQ_W+:SEQ_W] = rbu_seq;
      acked_next[rbu_session]            = 1'b1;
      work_next[rbu_session]             = 1'b1;
    end

    if (rbu_valid && rbu_op == RBU_RELEASE) begin
      gen_next[rbu_session*GEN_W+:GEN_W] = gen_reg[rbu_session*GEN_W+:GEN_W] + 1'b1;
      acked_next[rbu_session]            = 1'b0;
      work_next[rbu_session]             = 1'b1;
    end

    if (scfg_valid) begin
      quota_next[scfg_session*QUOTA_W+:QUOTA_W] = scfg_data[SCFG_QUOTA+:QUOTA_W];
    end
  end

  // Cell accounting
  reg [ACC_W-1:0] load_sum;
  reg [ROOM_W-1:0] room_sum;
  integer sess_index;

  always @* begin
    avail_sum = widen_count(avail_reg) + widen_frame(rel_cells & {FC_W{rsv_rel_valid}}) +
        widen_frame(end_rem & {FC_W{do_end}}) + widen_frame(splice_cells & {FC_W{splice_valid}}) -
        widen_frame(rsv_cells & {FC_W{rsv_valid}});
    avail_next = avail_sum[CCNT_W-1:0];

    rsv_sum = widen_count(rsv_total_reg) + widen_frame(rsv_cells & {FC_W{rsv_valid}}) -
        widen_frame(rel_cells & {FC_W{rsv_rel_valid}}) - widen_frame(end_rem & {FC_W{do_end}}) -
        {{(ACC_W - 1) {1'b0}}, do_alloc};
    rsv_total_next = rsv_sum[CCNT_W-1:0];

    load_next = load_reg;
    room_next = room_reg;
    load_sum = {ACC_W{1'b0}};
    room_sum = {ROOM_W{1'b0}};
    for (sess_index = 0; sess_index < SESSIONS; sess_index = sess_index + 1) begin
      load_sum = widen_count(load_reg[sess_index*CCNT_W+:CCNT_W]);
      if (rsv_valid && rsv_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum + widen_frame(rsv_cells);
      end
      if (rsv_rel_valid && rsv_rel_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(rel_cells);
      end
      if (do_end && wf_session_reg == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(end_rem);
      end
      if (splice_valid && splice_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(splice_cells);
      end
      load_next[sess_index*CCNT_W+:CCNT_W] = load_sum[CCNT_W-1:0];

      room_sum = {{(ROOM_W - QUOTA_W) {1'b0}}, quota_next[sess_index*QUOTA_W+:QUOTA_W]} -
          {{(ROOM_W - CCNT_W) {1'b0}}, load_sum[CCNT_W-1:0]};
      if (room_sum[ROOM_W-1]) begin
        room_next[sess_index*CCNT_W+:CCNT_W] = {CCNT_W{1'b0}};
      end else if (room_sum > ROOM_MAX) begin
        room_next[sess_index*CCNT_W+:CCNT_W] = {CCNT_W{1'b1}};
      end else begin
        room_next[sess_index*CCNT_W+:CCNT_W] = room_sum[CCNT_W-1:0];
      end
    end
  end

  assign cells_avail = avail_reg;
  assign cells_room  = room_reg;

  // Reader
  wire [SID_W-1:0] rd_s = rd_session_reg;
  wire rd_gen_ok = rd_dgen_reg == gen_reg[rd_s*GEN_W+:GEN_W];
  wire [SEQ_W-1:0] rd_ack_gap = ack_reg[rd_s*SEQ_W+:SEQ_W] - rd_end_reg;
  wire rd_acked = acked_reg[rd_s] && !rd_ack_gap[SEQ_W-1];
  wire rd_within = !rd_off_reg[SEQ_W-1] && rd_off_reg[SEQ_W-2:LEN_W] == {(SEQ_W - 1 - LEN_W) {1'b0}} &&
      rd_off_reg[LEN_W-1:0] < rd_dlen_reg;
  wire rd_at_tail = rd_seg_reg == tail_reg[rd_s*CID_W+:CID_W];
  wire rd_more = rd_wsel_reg ? rd_left_reg > {{(WCNT_W - 1) {1'b0}}, 1'b1} :
      rd_left_reg > {{(WCNT_W - 2) {1'b0}}, 2'd2};
  wire rd_last_word = rd_left_reg == {{(WCNT_W - 1) {1'b0}}, 1'b1};

  assign rr_req_ready = rd_state_reg == RD_IDLE;

  always @* begin
    rd_state_next      = rd_state_reg;
    rd_session_next    = rd_session_reg;
    rd_seq_next        = rd_seq_reg;
    rd_first_next      = rd_first_reg;
    rd_seg_next        = rd_seg_reg;
    rd_off_next        = rd_off_reg;
    rd_end_next        = rd_end_reg;
    rd_dseq_next       = rd_dseq_reg;
    rd_dlen_next       = rd_dlen_reg;
    rd_dsum_next       = rd_dsum_reg;
    rd_dgen_next       = rd_dgen_reg;
    rd_dsegn_next      = rd_dsegn_reg;
    rd_cell_next       = rd_cell_reg;
    rd_wsel_next       = rd_wsel_reg;
    rd_left_next       = rd_left_reg;
    rd_nxt_next        = rd_nxt_reg;
    rd_nxt_ok_next     = rd_nxt_ok_reg;
    rd_nxt_wait_next   = 1'b0;
    rsp_valid_next     = 1'b0;
    rsp_found_next     = rsp_found_reg;
    rsp_seq_next       = rsp_seq_reg;
    rsp_len_next       = rsp_len_reg;
    rsp_sum_next       = rsp_sum_reg;
    rd_meta_req        = 1'b0;
    rd_meta_addr       = rd_seg_reg;
    rd_issue           = 1'b0;
    issue_d1_next      = 1'b0;
    issue_last_d1_next = 1'b0;

    case (rd_state_reg)
      RD_IDLE: begin
        if (rr_req_valid) begin
          rd_session_next = rr_req_session;
          rd_seq_next     = rr_req_seq;
          rd_first_next   = 1'b1;
          rd_state_next   = RD_LOOK;
        end
      end

      // The head is sampled when the port is granted, after any retire in flight
      RD_LOOK: begin
        if (rd_first_reg && !chain_reg[rd_s]) begin
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b0;
          rd_state_next  = RD_IDLE;
        end else begin
          rd_meta_req  = 1'b1;
          rd_meta_addr = rd_first_reg ? head_reg[rd_s*CID_W+:CID_W] : rd_seg_reg;
          if (rd_meta_grant) begin
            rd_seg_next   = rd_meta_addr;
            rd_first_next = 1'b0;
            rd_state_next = RD_CAP;
          end
        end
      end

      RD_CAP: begin
        rd_off_next = rd_seq_reg - meta_rdata[M_SEQ+:SEQ_W];
        rd_end_next   = meta_rdata[M_SEQ+:SEQ_W] + {{(SEQ_W - LEN_W) {1'b0}}, meta_rdata[M_LEN+:LEN_W]};
        rd_dseq_next = meta_rdata[M_SEQ+:SEQ_W];
        rd_dlen_next = meta_rdata[M_LEN+:LEN_W];
        rd_dsum_next = meta_rdata[M_SUM+:16];
        rd_dgen_next = meta_rdata[M_GEN+:GEN_W];
        rd_dsegn_next = meta_rdata[M_SEGN+:CID_W];
        rd_nxt_next = meta_rdata[M_NEXT+:CID_W];
        rd_state_next = RD_DEC;
      end

      RD_DEC: begin
        if (rd_gen_ok && !rd_acked && rd_within) begin
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b1;
          rsp_seq_next = rd_dseq_reg;
          rsp_len_next = rd_dlen_reg;
          rsp_sum_next = rd_dsum_reg;
          rd_cell_next = rd_seg_reg;
          rd_wsel_next = 1'b0;
          rd_left_next   = {1'b0, rd_dlen_reg[LEN_W-1:5]} + {{(WCNT_W - 1) {1'b0}}, |rd_dlen_reg[4:0]};
          rd_nxt_ok_next = 1'b1;
          rd_state_next = RD_DATA;
        end else if ((!rd_gen_ok || rd_acked || !rd_off_reg[SEQ_W-1]) && !rd_at_tail) begin
          rd_seg_next   = rd_dsegn_reg;
          rd_state_next = RD_LOOK;
        end else begin
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b0;
          rd_state_next  = RD_IDLE;
        end
      end

      RD_DATA: begin
        // Fetch the next cell pointer while the current cell streams
        if (rd_nxt_wait_reg) begin
          rd_nxt_next    = meta_rdata[M_NEXT+:CID_W];
          rd_nxt_ok_next = 1'b1;
        end else if (!rd_nxt_ok_reg && rd_more) begin
          rd_meta_req  = 1'b1;
          rd_meta_addr = rd_cell_reg;
          if (rd_meta_grant) begin
            rd_nxt_wait_next = 1'b1;
          end
        end

        if (rd_left_reg != {WCNT_W{1'b0}} && !do_word &&
            ({1'b0, out_level} + {2'b00, issue_d1_reg}) < 3'd2 &&
            (!rd_wsel_reg || rd_last_word || rd_nxt_ok_reg)) begin
          rd_issue           = 1'b1;
          issue_d1_next      = 1'b1;
          issue_last_d1_next = rd_last_word;
          rd_left_next       = rd_left_reg - 1'b1;
          if (!rd_wsel_reg) begin
            rd_wsel_next = 1'b1;
          end else begin
            rd_wsel_next   = 1'b0;
            rd_cell_next   = rd_nxt_reg;
            rd_nxt_ok_next = 1'b0;
          end
        end

        if (rd_left_reg == {WCNT_W{1'b0}} && !issue_d1_reg && out_level == 2'd0) begin
          rd_state_next = RD_IDLE;
        end
      end

      default: begin
        rd_state_next = RD_IDLE;
      end
    endcase
  end

  otoe_rtx_fifo #(
      .WIDTH(WORD256_W + 1),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue_d1_reg),
      .s_ready(out_in_ready),
      .s_data ({issue_last_d1_reg, cell_rdata}),
      .m_valid(rr_data_valid),
      .m_ready(rr_data_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign rr_data      = out_data[WORD256_W-1:0];
  assign rr_data_last = out_data[WORD256_W];

  assign rr_rsp_valid = rsp_valid_reg;
  assign rr_rsp_found = rsp_found_reg;
  assign rr_rsp_seq   = rsp_seq_reg;
  assign rr_rsp_len   = rsp_len_reg;
  assign rr_rsp_sum   = rsp_sum_reg;

  // State
  always @(posedge clk) begin
    head_reg          <= head_next;
    tail_reg          <= tail_next;
    ack_reg           <= ack_next;
    free_head_reg     <= free_head_next;
    spare_reg         <= spare_next;
    wf_session_reg    <= wf_session_next;
    wf_seq_reg        <= wf_seq_next;
    wf_len_reg        <= wf_len_next;
    wf_gen_reg        <= wf_gen_next;
    wf_rsv_reg        <= wf_rsv_next;
    wf_alloc_reg      <= wf_alloc_next;
    wf_words_reg      <= wf_words_next;
    wf_first_reg      <= wf_first_next;
    wf_second_reg     <= wf_second_next;
    wf_prev_reg       <= wf_prev_next;
    link_from_reg     <= link_from_next;
    link_to_reg       <= link_to_next;
    cmt_row_reg       <= cmt_row_next;
    cmt_tail_reg      <= cmt_tail_next;
    walk_sess_reg     <= walk_sess_next;
    walk_end_reg      <= walk_end_next;
    walk_last_reg     <= walk_last_next;
    walk_segn_reg     <= walk_segn_next;
    walk_gen_reg      <= walk_gen_next;
    walk_cells_reg    <= walk_cells_next;
    pick_reg          <= pick_next;
    rd_session_reg    <= rd_session_next;
    rd_seq_reg        <= rd_seq_next;
    rd_first_reg      <= rd_first_next;
    rd_seg_reg        <= rd_seg_next;
    rd_off_reg        <= rd_off_next;
    rd_end_reg        <= rd_end_next;
    rd_dseq_reg       <= rd_dseq_next;
    rd_dlen_reg       <= rd_dlen_next;
    rd_dsum_reg       <= rd_dsum_next;
    rd_dgen_reg       <= rd_dgen_next;
    rd_dsegn_reg      <= rd_dsegn_next;
    rd_cell_reg       <= rd_cell_next;
    rd_wsel_reg       <= rd_wsel_next;
    rd_left_reg       <= rd_left_next;
    rd_nxt_reg        <= rd_nxt_next;
    rd_nxt_ok_reg     <= rd_nxt_ok_next;
    rsp_found_reg     <= rsp_found_next;
    rsp_seq_reg       <= rsp_seq_next;
    rsp_len_reg       <= rsp_len_next;
    rsp_sum_reg       <= rsp_sum_next;
    issue_last_d1_reg <= issue_last_d1_next;

    if (rst) begin
      chain_reg       <= {SESSIONS{1'b0}};
      gen_reg         <= {SESSIONS * GEN_W{1'b0}};
      acked_reg       <= {SESSIONS{1'b0}};
      work_reg        <= {SESSIONS{1'b0}};
      load_reg        <= {SESSIONS * CCNT_W{1'b0}};
      quota_reg       <= {SESSIONS * QUOTA_W{1'b0}};
      room_reg        <= {SESSIONS * CCNT_W{1'b0}};
      avail_reg       <= CELLS[CCNT_W-1:0];
      rsv_total_reg   <= {CCNT_W{1'b0}};
      never_used_reg  <= {CCNT_W{1'b0}};
      free_cnt_reg    <= {CCNT_W{1'b0}};
      spare_valid_reg <= 1'b0;
      in_words_reg    <= {WCNT_W{1'b0}};
      wf_active_reg   <= 1'b0;
      link_valid_reg  <= 1'b0;
      en_state_reg    <= EN_IDLE;
      pick_valid_reg  <= 1'b0;
      pick_last_reg   <= {SID_W{1'b0}};
      rd_state_reg    <= RD_IDLE;
      rd_nxt_wait_reg <= 1'b0;
      issue_d1_reg    <= 1'b0;
      rsp_valid_reg   <= 1'b0;
    end else begin
      chain_reg       <= chain_next;
      gen_reg         <= gen_next;
      acked_reg       <= acked_next;
      work_reg        <= work_next;
      load_reg        <= load_next;
      quota_reg       <= quota_next;
      room_reg        <= room_next;
      avail_reg       <= avail_next;
      rsv_total_reg   <= rsv_total_next;
      never_used_reg  <= never_used_next;
      free_cnt_reg    <= free_cnt_next;
      spare_valid_reg <= spare_valid_next;
      in_words_reg    <= in_words_next;
      wf_active_reg   <= wf_active_next;
      link_valid_reg  <= link_valid_next;
      en_state_reg    <= en_state_next;
      pick_valid_reg  <= pick_valid_next;
      pick_last_reg   <= pick_last_next;
      rd_state_reg    <= rd_state_next;
      rd_nxt_wait_reg <= rd_nxt_wait_next;
      issue_d1_reg    <= issue_d1_next;
      rsp_valid_reg   <= rsp_valid_next;
    end
  end

  assign rr_stale = 1'b0;

endmodule
