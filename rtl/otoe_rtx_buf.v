// Retransmission buffer
//
// Payload sits in 64-byte cells of two 256-bit words, and a metadata row per cell holds its next
// cell and, on a segment's head cell, the descriptor. Output-stage writes are queued and stored as
// they come, and a commit writes the descriptor and enters the segment in the index, where reads
// find it with a fixed number of RAM reads. This module holds the writer, the cell free list, the
// metadata port and the cell accounting, and the walker alone retires committed segments.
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
    sess_drained,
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
    ah_valid,
    ah_session,
    ah_seq,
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
  `include "otoe_rtx_meta.vh"
  localparam CCNT_W = CID_W + 1;
  localparam QUOTA_W = 12;
  localparam FC_W = LEN_W - 5;
  localparam WCNT_W = LEN_W - 4;
  localparam ACC_W = (CCNT_W > FC_W ? CCNT_W : FC_W) + 2;
  localparam ROOM_W = (CCNT_W > QUOTA_W ? CCNT_W : QUOTA_W) + 1;
  localparam [ROOM_W-1:0] ROOM_MAX = (1 << CCNT_W) - 1;
  localparam LTAG_W = 4;
  localparam GROUPS = CELLS / 16 + 2 * SESSIONS;
  localparam GID_W = $clog2(GROUPS);
  localparam ENT_W = 10;
  localparam [ENT_W-1:0] ENTRIES = 256;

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
  localparam Q_FRAME = Q_COMMIT + 1;
  localparam CQ_W = Q_FRAME + 1;

  localparam OP_COMMIT = 2'd0;

  input wire clk;
  input wire rst;
  // The index clears its own rows after reset, and only the quota of the configuration is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire init_done;

  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [CCNT_W-1:0] cells_avail;
  output wire [SESSIONS*CCNT_W-1:0] cells_room;
  output wire [SESSIONS-1:0] sess_drained;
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

  input wire lk_valid;
  input wire [SID_W-1:0] lk_session;
  input wire [SEQ_W-1:0] lk_seq;
  input wire ah_valid;
  input wire [SID_W-1:0] ah_session;
  input wire [SEQ_W-1:0] ah_seq;
  input wire rr_abort;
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

  // Per-session state. snd_una and the generation stay in flops because the reader, the walker
  // and the commit path each check them in the same cycle.
  reg  [  SESSIONS*GEN_W-1:0] gen_reg;
  reg  [  SESSIONS*GEN_W-1:0] gen_next;
  reg  [  SESSIONS*SEQ_W-1:0] ack_reg;
  reg  [  SESSIONS*SEQ_W-1:0] ack_next;
  reg  [        SESSIONS-1:0] acked_reg;
  reg  [        SESSIONS-1:0] acked_next;
  reg  [        SESSIONS-1:0] work_reg;
  reg  [        SESSIONS-1:0] work_next;
  reg  [        SESSIONS-1:0] work_set;
  reg  [ SESSIONS*CCNT_W-1:0] load_reg;
  reg  [ SESSIONS*CCNT_W-1:0] load_next;
  reg  [SESSIONS*QUOTA_W-1:0] quota_reg;
  reg  [SESSIONS*QUOTA_W-1:0] quota_next;
  reg  [ SESSIONS*CCNT_W-1:0] room_reg;
  reg  [ SESSIONS*CCNT_W-1:0] room_next;
  reg  [  SESSIONS*ENT_W-1:0] slots_reg;
  reg  [  SESSIONS*ENT_W-1:0] slots_next;
  reg  [  SESSIONS*ENT_W-1:0] frames_reg;
  reg  [        SESSIONS-1:0] drained_reg;
  reg  [        SESSIONS-1:0] drained_next;
  reg  [  SESSIONS*ENT_W-1:0] frames_next;
  reg  [        SESSIONS-1:0] split_reg;
  reg  [        SESSIONS-1:0] split_next;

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
  reg                         pop_d1_reg;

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

  // Commit path
  reg                         cm_desc_done_reg;
  reg                         cm_desc_done_next;
  reg  [           SEQ_W-1:0] cm_seq_reg;
  reg  [           SEQ_W-1:0] cm_seq_next;
  reg  [           LEN_W-1:0] cm_len_reg;
  reg  [           LEN_W-1:0] cm_len_next;

  // Queue levels, handshakes and events that only the checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 2:0] ctl_level;
  wire [                 2:0] word_level;
  wire [                 1:0] cq_level;
  wire                        ctl_in_ready;
  wire                        word_in_ready;
  reg                         do_start;
  reg  [           ACC_W-1:0] avail_sum;
  reg  [           ACC_W-1:0] rsv_sum;
  reg  [         ENT_W+1-1:0] entry_sum;
  wire                        grp_alloc_valid;
  wire [           GID_W-1:0] grp_alloc_id;
  wire                        grp_free_valid;
  wire [           GID_W-1:0] grp_free_id;
  wire                        grp_starved;
  wire                        ring_full;
  wire                        op_empty;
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

  // Writer events
  reg                         do_word;
  reg                         do_alloc;
  reg                         do_end;
  reg  [            FC_W-1:0] end_rem;

  // Metadata port requests and grants
  reg                         pop_req;
  reg                         pop_grant;
  reg                         desc_wr_req;
  reg                         desc_wr_grant;
  reg                         drop_req;
  reg                         drop_grant;
  reg                         next_grant;
  reg                         walk_desc_grant;
  reg                         walk_splice_grant;

  // Splice of a chain onto the free list
  reg                         splice_valid;
  reg  [           SID_W-1:0] splice_session;
  reg  [           CID_W-1:0] splice_first;
  reg  [           CID_W-1:0] splice_last;
  reg  [            FC_W-1:0] splice_cells;

  // Index
  wire                        lk_req_valid;
  wire [          LTAG_W-1:0] lk_req_tag;
  wire [           SID_W-1:0] lk_req_session;
  wire [           KEY_W-1:0] lk_req_key;
  wire                        lk_meta_valid;
  wire [           CID_W-1:0] lk_meta_cell;
  wire                        lk_out_valid;
  wire [          LTAG_W-1:0] lk_out_tag;
  wire                        lk_out_hit;
  wire [           CID_W-1:0] lk_out_cell;
  reg                         op_valid;
  wire                        op_ready;
  reg  [                 1:0] op_kind;
  reg  [           SID_W-1:0] op_session;
  wire                        op_done;
  wire [           CID_W-1:0] op_head;
  wire                        commit_done;
  wire [           SID_W-1:0] commit_session;
  wire [           GEN_W-1:0] commit_gen;
  wire [                 4:0] commit_slots;
  wire                        slot_rel_valid;
  wire [           SID_W-1:0] slot_rel_session;
  wire [                 4:0] slot_rel_count;
  reg                         cm_op_valid;

  // Walker
  wire                        walk_op_valid;
  wire [                 1:0] walk_op_kind;
  wire [           SID_W-1:0] walk_op_session;
  wire                        work_clear;
  wire [           SID_W-1:0] work_clear_session;
  wire                        walk_desc_req;
  wire [           CID_W-1:0] walk_desc_addr;
  wire                        walk_splice_req;
  wire [           CID_W-1:0] walk_splice_first;
  wire [           CID_W-1:0] walk_splice_last;
  wire [            FC_W-1:0] walk_splice_cells;

  // Reader
  wire                        next_req;
  wire [           CID_W-1:0] next_addr;
  wire                        rd_issue;
  wire [             CID_W:0] rd_cell_addr;
  wire                        pin_valid;
  wire [           CID_W-1:0] pin_cell;

  wire [            FC_W-1:0] rsv_cells = cells_of(rsv_len);
  wire [            FC_W-1:0] rel_cells = cells_of(rsv_rel_len);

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
      .flush  (1'b0),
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
      .flush  (1'b0),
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
      .flush  (1'b0),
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
        cq_in_data[Q_FRAME]          = wf_rsv_reg != {FC_W{1'b0}};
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
      cell_addr = rd_cell_addr;
    end
  end

  // Commit path: a dropped frame goes back to the free list, a committed one has its descriptor
  // written ahead of its index entry, so that a lookup never finds an entry without one
  wire [SID_W-1:0] cq_session = cq_data[Q_SESSION+:SID_W];
  wire [FC_W-1:0] cq_cells = cq_data[Q_CELLS+:FC_W];
  wire cq_stale = cq_data[Q_GEN+:GEN_W] != gen_reg[cq_session*GEN_W+:GEN_W];
  wire cq_empty = cq_cells == {FC_W{1'b0}};
  wire cq_drop = !cq_data[Q_COMMIT] || cq_stale;

  reg [META_W-1:0] desc_row;

  always @* begin
    desc_row = {META_W{1'b0}};
    desc_row[M_NEXT+:CID_W] = cq_data[Q_SECOND+:CID_W];
    desc_row[M_LAST+:CID_W] = cq_data[Q_LAST+:CID_W];
    desc_row[M_SEQ+:SEQ_W] = cq_data[Q_SEQ+:SEQ_W];
    desc_row[M_LEN+:LEN_W] = cq_data[Q_LEN+:LEN_W];
    desc_row[M_SUM+:16] = cq_data[Q_SUM+:16];
    desc_row[M_SESSION+:SID_W] = cq_session;
    desc_row[M_GEN+:GEN_W] = cq_data[Q_GEN+:GEN_W];
  end

  always @* begin
    cm_desc_done_next = cm_desc_done_reg;
    cm_seq_next       = cm_seq_reg;
    cm_len_next       = cm_len_reg;
    cq_pop            = 1'b0;
    desc_wr_req       = 1'b0;
    drop_req          = 1'b0;
    cm_op_valid       = 1'b0;

    if (cq_valid) begin
      if (cm_desc_done_reg) begin
        cm_op_valid = 1'b1;
        if (op_ready) begin
          cq_pop            = 1'b1;
          cm_desc_done_next = 1'b0;
          cm_seq_next       = cq_data[Q_SEQ+:SEQ_W];
          cm_len_next       = cq_data[Q_LEN+:LEN_W];
        end
      end else if (cq_empty) begin
        cq_pop = 1'b1;
      end else if (cq_drop) begin
        drop_req = 1'b1;
        cq_pop   = drop_grant;
      end else begin
        desc_wr_req       = 1'b1;
        cm_desc_done_next = desc_wr_grant;
      end
    end
  end

  // Index operations, commits first
  always @* begin
    op_valid   = cm_op_valid || walk_op_valid;
    op_kind    = cm_op_valid ? OP_COMMIT : walk_op_kind;
    op_session = cm_op_valid ? cq_session : walk_op_session;
  end

  wire walk_op_ready = op_ready && !cm_op_valid;

  // Metadata port: lookups first, then the reader's next-cell reads, the free list, the writer's
  // links, the commit path and the walker
  always @* begin
    spare_next       = spare_reg;
    spare_valid_next = spare_valid_reg;
    never_used_next  = never_used_reg;
    free_head_next   = free_head_reg;
    link_valid_next  = link_valid_reg;
    link_from_next   = link_from_reg;
    link_to_next     = link_to_reg;
    meta_en          = 1'b0;
    meta_we          = 1'b0;
    meta_addr        = free_head_reg;
    meta_wdata       = desc_row;
    pop_grant        = 1'b0;
    desc_wr_grant    = 1'b0;
    drop_grant       = 1'b0;
    next_grant       = 1'b0;
    walk_desc_grant  = 1'b0;
    walk_splice_grant = 1'b0;
    splice_valid     = 1'b0;
    splice_session   = cq_session;
    splice_first     = cq_data[Q_FIRST+:CID_W];
    splice_last      = cq_data[Q_LAST+:CID_W];
    splice_cells     = cq_cells;
    pop_req          = !spare_valid_reg && never_used_reg == CELLS[CCNT_W-1:0] &&
        free_cnt_reg != {CCNT_W{1'b0}} && !pop_d1_reg;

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

    // The popped cell's next pointer becomes the free head, so no splice may move it this cycle
    if (pop_d1_reg) begin
      free_head_next = meta_rdata[M_NEXT+:CID_W];
    end

    if (lk_meta_valid) begin
      meta_en   = 1'b1;
      meta_addr = lk_meta_cell;
    end else if (next_req) begin
      meta_en    = 1'b1;
      meta_addr  = next_addr;
      next_grant = 1'b1;
    end else if (pop_req) begin
      meta_en          = 1'b1;
      meta_addr        = free_head_reg;
      pop_grant        = 1'b1;
      spare_next       = free_head_reg;
      spare_valid_next = 1'b1;
    end else if (link_valid_reg) begin
      meta_en                   = 1'b1;
      meta_we                   = 1'b1;
      meta_addr                 = link_from_reg;
      meta_wdata                = {META_W{1'b0}};
      meta_wdata[M_NEXT+:CID_W] = link_to_reg;
      link_valid_next           = 1'b0;
    end else if (desc_wr_req) begin
      meta_en       = 1'b1;
      meta_we       = 1'b1;
      meta_addr     = cq_data[Q_FIRST+:CID_W];
      meta_wdata    = desc_row;
      desc_wr_grant = 1'b1;
    end else if (drop_req && !pop_d1_reg) begin
      drop_grant   = 1'b1;
      splice_valid = 1'b1;
    end else if (walk_splice_req && !pop_d1_reg) begin
      walk_splice_grant = 1'b1;
      splice_valid      = 1'b1;
      splice_session    = walk_op_session;
      splice_first      = walk_splice_first;
      splice_last       = walk_splice_last;
      splice_cells      = walk_splice_cells;
    end else if (walk_desc_req) begin
      meta_en         = 1'b1;
      meta_addr       = walk_desc_addr;
      walk_desc_grant = 1'b1;
    end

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

  // The segment entered by a commit already lies wholly below snd_una
  wire [SEQ_W-1:0] cm_gap = ack_reg[commit_session*SEQ_W+:SEQ_W] - cm_seq_reg;
  wire cm_below = acked_reg[commit_session] && !cm_gap[SEQ_W-1] &&
      cm_gap >= {{(SEQ_W - LEN_W) {1'b0}}, cm_len_reg};

  // Updates from the pipeline, and work for the walker
  always @* begin
    gen_next   = gen_reg;
    ack_next   = ack_reg;
    acked_next = acked_reg;
    quota_next = quota_reg;
    work_set   = {SESSIONS{1'b0}};

    if (rbu_valid && rbu_op == RBU_ACK) begin
      ack_next[rbu_session*SEQ_W+:SEQ_W] = rbu_seq;
      acked_next[rbu_session]            = 1'b1;
      work_set[rbu_session]              = 1'b1;
    end

    if (rbu_valid && rbu_op == RBU_RELEASE) begin
      gen_next[rbu_session*GEN_W+:GEN_W] = gen_reg[rbu_session*GEN_W+:GEN_W] + 1'b1;
      acked_next[rbu_session]            = 1'b0;
      work_set[rbu_session]              = 1'b1;
    end

    // A commit that lands after its session's release leaves an old-generation segment behind.
    // One that lands after an ACK covering it does too, because the walker may have found the
    // session empty and cleared its work before the entry was in the index.
    if (commit_done && (commit_gen != gen_reg[commit_session*GEN_W+:GEN_W] || cm_below)) begin
      work_set[commit_session] = 1'b1;
    end

    if (scfg_valid) begin
      quota_next[scfg_session*QUOTA_W+:QUOTA_W] = scfg_data[SCFG_QUOTA+:QUOTA_W];
    end
  end

  always @* begin
    work_next = work_reg;
    if (work_clear) begin
      work_next[work_clear_session] = 1'b0;
    end
    work_next = work_next | work_set;
  end

  // Cell and index entry accounting. A frame holds an index entry from its reservation until its
  // commit enters the index, rather than until its end, because the entry lands some cycles later.
  wire frame_drop = cq_pop && !cm_desc_done_reg && cq_data[Q_FRAME];
  reg [ACC_W-1:0] load_sum;
  reg [ROOM_W-1:0] room_sum;
  reg [ENT_W-1:0] slots_sum;
  reg [ENT_W-1:0] frames_sum;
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

    load_next   = load_reg;
    room_next   = room_reg;
    split_next  = split_reg;
    slots_next  = slots_reg;
    frames_next = frames_reg;
    load_sum    = {ACC_W{1'b0}};
    room_sum    = {ROOM_W{1'b0}};
    slots_sum   = {ENT_W{1'b0}};
    frames_sum  = {ENT_W{1'b0}};
    entry_sum   = {(ENT_W + 1) {1'b0}};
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

      slots_sum = slots_reg[sess_index*ENT_W+:ENT_W];
      if (commit_done && commit_session == sess_index[SID_W-1:0]) begin
        slots_sum = slots_sum + {{(ENT_W - 5) {1'b0}}, commit_slots};
      end
      if (slot_rel_valid && slot_rel_session == sess_index[SID_W-1:0]) begin
        slots_sum = slots_sum - {{(ENT_W - 5) {1'b0}}, slot_rel_count};
      end
      slots_next[sess_index*ENT_W+:ENT_W] = slots_sum;

      frames_sum = frames_reg[sess_index*ENT_W+:ENT_W];
      if (rsv_valid && rsv_cells != {FC_W{1'b0}} && rsv_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum + 1'b1;
      end
      if (rsv_rel_valid && rel_cells != {FC_W{1'b0}} &&
          rsv_rel_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      if (frame_drop && cq_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      if (commit_done && commit_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      frames_next[sess_index*ENT_W+:ENT_W] = frames_sum;

      // No cell, index entry or reservation of the session left, whatever its generation
      drained_next[sess_index] = (load_sum[CCNT_W-1:0] == {CCNT_W{1'b0}}) &&
          (slots_sum == {ENT_W{1'b0}}) && (frames_sum == {ENT_W{1'b0}});

      // After a release the next frame opens a group row, so the newest row counts as full
      split_next[sess_index] = split_reg[sess_index];
      if (commit_done && commit_session == sess_index[SID_W-1:0] &&
          commit_gen == gen_reg[sess_index*GEN_W+:GEN_W]) begin
        split_next[sess_index] = 1'b0;
      end
      if (rbu_valid && rbu_op == RBU_RELEASE && rbu_session == sess_index[SID_W-1:0]) begin
        split_next[sess_index] = 1'b1;
      end
      if (split_next[sess_index] && slots_sum[3:0] != 4'd0) begin
        slots_sum = {slots_sum[ENT_W-1:4], 4'd0} + {{(ENT_W - 5) {1'b0}}, 5'd16};
      end

      room_sum = {{(ROOM_W - QUOTA_W) {1'b0}}, quota_next[sess_index*QUOTA_W+:QUOTA_W]} -
          {{(ROOM_W - CCNT_W) {1'b0}}, load_sum[CCNT_W-1:0]};
      entry_sum = {1'b0, slots_sum} + {1'b0, frames_sum};
      if (room_sum[ROOM_W-1] || entry_sum >= {1'b0, ENTRIES}) begin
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
  assign sess_drained = drained_reg;

  // Units
  otoe_rtx_index #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_index (
      .clk             (clk),
      .rst             (rst),
      .lk_req_valid    (lk_req_valid),
      .lk_req_tag      (lk_req_tag),
      .lk_req_session  (lk_req_session),
      .lk_req_key      (lk_req_key),
      .lk_req_gen      (gen_reg[lk_req_session*GEN_W+:GEN_W]),
      .lk_meta_valid   (lk_meta_valid),
      .lk_meta_cell    (lk_meta_cell),
      .lk_out_valid    (lk_out_valid),
      .lk_out_tag      (lk_out_tag),
      .lk_out_hit      (lk_out_hit),
      .lk_out_cell     (lk_out_cell),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_kind         (op_kind),
      .op_session      (op_session),
      .op_key          (cq_data[Q_SEQ+:KEY_W]),
      .op_cell         (cq_data[Q_FIRST+:CID_W]),
      .op_gen          (cq_data[Q_GEN+:GEN_W]),
      .op_done         (op_done),
      .op_empty        (op_empty),
      .op_head         (op_head),
      .commit_done     (commit_done),
      .commit_session  (commit_session),
      .commit_gen      (commit_gen),
      .commit_slots    (commit_slots),
      .slot_rel_valid  (slot_rel_valid),
      .slot_rel_session(slot_rel_session),
      .slot_rel_count  (slot_rel_count),
      .grp_alloc_valid (grp_alloc_valid),
      .grp_alloc_id    (grp_alloc_id),
      .grp_free_valid  (grp_free_valid),
      .grp_free_id     (grp_free_id),
      .grp_starved     (grp_starved),
      .ring_full       (ring_full)
  );

  otoe_rtx_walker #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_walker (
      .clk               (clk),
      .rst               (rst),
      .work              (work_reg),
      .work_set          (work_set),
      .work_clear        (work_clear),
      .work_clear_session(work_clear_session),
      .gen               (gen_reg),
      .ack               (ack_reg),
      .acked             (acked_reg),
      .op_valid          (walk_op_valid),
      .op_ready          (walk_op_ready),
      .op_kind           (walk_op_kind),
      .op_session        (walk_op_session),
      .op_done           (op_done),
      .op_empty          (op_empty),
      .op_head           (op_head),
      .desc_req          (walk_desc_req),
      .desc_grant        (walk_desc_grant),
      .desc_addr         (walk_desc_addr),
      .meta_rdata        (meta_rdata),
      .splice_req        (walk_splice_req),
      .splice_grant      (walk_splice_grant),
      .splice_first      (walk_splice_first),
      .splice_last       (walk_splice_last),
      .splice_cells      (walk_splice_cells),
      .pin_valid         (pin_valid),
      .pin_cell          (pin_cell)
  );

  // Lookup hints: the loss report first, else the ACK number of a segment without payload
  wire hint_valid = lk_valid || ah_valid;
  wire [SID_W-1:0] hint_session = lk_valid ? lk_session : ah_session;
  wire [SEQ_W-1:0] hint_seq = lk_valid ? lk_seq : ah_seq;

  otoe_rtx_reader #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_reader (
      .clk           (clk),
      .rst           (rst),
      .lk_valid      (hint_valid),
      .lk_session    (hint_session),
      .lk_seq        (hint_seq),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (rr_req_ready),
      .rr_req_session(rr_req_session),
      .rr_req_seq    (rr_req_seq),
      .rr_rsp_valid  (rr_rsp_valid),
      .rr_rsp_found  (rr_rsp_found),
      .rr_rsp_seq    (rr_rsp_seq),
      .rr_rsp_len    (rr_rsp_len),
      .rr_rsp_sum    (rr_rsp_sum),
      .rr_data_valid (rr_data_valid),
      .rr_data_ready (rr_data_ready),
      .rr_data       (rr_data),
      .rr_data_last  (rr_data_last),
      .rr_stale      (rr_stale),
      .rr_abort      (rr_abort),
      .lk_req_valid  (lk_req_valid),
      .lk_req_tag    (lk_req_tag),
      .lk_req_session(lk_req_session),
      .lk_req_key    (lk_req_key),
      .lk_out_valid  (lk_out_valid),
      .lk_out_tag    (lk_out_tag),
      .lk_out_hit    (lk_out_hit),
      .lk_out_cell   (lk_out_cell),
      .meta_rdata    (meta_rdata),
      .commit_done   (commit_done),
      .commit_session(commit_session),
      .gen           (gen_reg),
      .ack           (ack_reg),
      .acked         (acked_reg),
      .rbu_valid     (rbu_valid),
      .rbu_session   (rbu_session),
      .rbu_op        (rbu_op),
      .rbu_seq       (rbu_seq),
      .next_req      (next_req),
      .next_grant    (next_grant),
      .next_addr     (next_addr),
      .cell_busy     (do_word),
      .cell_issue    (rd_issue),
      .cell_addr     (rd_cell_addr),
      .cell_rdata    (cell_rdata),
      .pin_valid     (pin_valid),
      .pin_cell      (pin_cell)
  );

  // State
  always @(posedge clk) begin
    ack_reg        <= ack_next;
    free_head_reg  <= free_head_next;
    spare_reg      <= spare_next;
    wf_session_reg <= wf_session_next;
    wf_seq_reg     <= wf_seq_next;
    wf_len_reg     <= wf_len_next;
    wf_gen_reg     <= wf_gen_next;
    wf_rsv_reg     <= wf_rsv_next;
    wf_alloc_reg   <= wf_alloc_next;
    wf_words_reg   <= wf_words_next;
    wf_first_reg   <= wf_first_next;
    wf_second_reg  <= wf_second_next;
    wf_prev_reg    <= wf_prev_next;
    link_from_reg  <= link_from_next;
    link_to_reg    <= link_to_next;
    cm_seq_reg     <= cm_seq_next;
    cm_len_reg     <= cm_len_next;

    if (rst) begin
      gen_reg          <= {SESSIONS * GEN_W{1'b0}};
      acked_reg        <= {SESSIONS{1'b0}};
      work_reg         <= {SESSIONS{1'b0}};
      load_reg         <= {SESSIONS * CCNT_W{1'b0}};
      quota_reg        <= {SESSIONS * QUOTA_W{1'b0}};
      room_reg         <= {SESSIONS * CCNT_W{1'b0}};
      slots_reg        <= {SESSIONS * ENT_W{1'b0}};
      frames_reg       <= {SESSIONS * ENT_W{1'b0}};
      drained_reg      <= {SESSIONS{1'b1}};
      split_reg        <= {SESSIONS{1'b0}};
      avail_reg        <= CELLS[CCNT_W-1:0];
      rsv_total_reg    <= {CCNT_W{1'b0}};
      never_used_reg   <= {CCNT_W{1'b0}};
      free_cnt_reg     <= {CCNT_W{1'b0}};
      spare_valid_reg  <= 1'b0;
      pop_d1_reg       <= 1'b0;
      in_words_reg     <= {WCNT_W{1'b0}};
      wf_active_reg    <= 1'b0;
      link_valid_reg   <= 1'b0;
      cm_desc_done_reg <= 1'b0;
    end else begin
      gen_reg          <= gen_next;
      acked_reg        <= acked_next;
      work_reg         <= work_next;
      load_reg         <= load_next;
      quota_reg        <= quota_next;
      room_reg         <= room_next;
      slots_reg        <= slots_next;
      frames_reg       <= frames_next;
      drained_reg      <= drained_next;
      split_reg        <= split_next;
      avail_reg        <= avail_next;
      rsv_total_reg    <= rsv_total_next;
      never_used_reg   <= never_used_next;
      free_cnt_reg     <= free_cnt_next;
      spare_valid_reg  <= spare_valid_next;
      pop_d1_reg       <= pop_grant;
      in_words_reg     <= in_words_next;
      wf_active_reg    <= wf_active_next;
      link_valid_reg   <= link_valid_next;
      cm_desc_done_reg <= cm_desc_done_next;
    end
  end

endmodule
