// Retransmission buffer
//
// Payload sits in 64-byte cells of two 256-bit words, and a metadata row per cell holds its next
// cell and, on a segment's head cell, the descriptor. Output-stage writes are queued and stored as
// they come, and a commit writes the descriptor and enters the segment in the index, where reads
// find it with a fixed number of RAM reads. This module holds the cell free list and the metadata
// port. The writer, the index, the reader and the walker are their own modules, the walker alone
// retires committed segments, and otoe_rtx_room keeps the counts.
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
    hrel_valid,
    hrel_session,
    hrel_len,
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
    lk_maybe,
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
    rr_rsp_skip,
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
  localparam ACC_W = (CCNT_W > FC_W ? CCNT_W : FC_W) + 2;
  localparam LTAG_W = 4;
  localparam GROUPS = CELLS / 16 + 2 * SESSIONS;
  localparam GID_W = $clog2(GROUPS);
  localparam ENT_W = 10;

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
  input wire hrel_valid;
  input wire [SID_W-1:0] hrel_session;
  input wire [LEN_W-1:0] hrel_len;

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
  input wire lk_maybe;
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
  output wire rr_rsp_skip;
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

  // Free cells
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
  wire [           SID_W-1:0] wf_session_reg;
  wire [            FC_W-1:0] wf_alloc_reg;
  wire [           CID_W-1:0] wf_prev_reg;
  reg                         link_valid_reg;
  reg                         link_valid_next;
  reg  [           CID_W-1:0] link_from_reg;
  reg  [           CID_W-1:0] link_from_next;
  reg  [           CID_W-1:0] link_to_reg;
  reg  [           CID_W-1:0] link_to_next;

  // Commit path
  wire [           SEQ_W-1:0] cm_seq_reg;
  wire [           LEN_W-1:0] cm_len_reg;
  wire [           SID_W-1:0] cq_session;
  wire [            FC_W-1:0] cq_cells;
  wire [           CID_W-1:0] cq_first;
  wire [           CID_W-1:0] cq_last;
  wire [           KEY_W-1:0] cq_key;
  wire [           GEN_W-1:0] cq_gen;
  wire [          META_W-1:0] desc_row;
  wire                        cm_op_valid;
  wire                        frame_drop;

  // Handshakes and events that only the checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        ctl_in_valid;
  wire                        ctl_in_ready;
  wire                        word_in_ready;
  wire [            FC_W-1:0] wf_rsv_reg;
  wire [           CID_W-1:0] wf_first_reg;
  wire [          CCNT_W-1:0] avail_reg;
  wire [          CCNT_W-1:0] rsv_total_reg;
  wire [           ACC_W-1:0] avail_sum;
  wire [           ACC_W-1:0] rsv_sum;
  wire [ SESSIONS*CCNT_W-1:0] load_reg;
  wire [  SESSIONS*ENT_W-1:0] slots_reg;
  wire [  SESSIONS*ENT_W-1:0] frames_reg;
  wire                        grp_alloc_valid;
  wire [           GID_W-1:0] grp_alloc_id;
  wire                        grp_free_valid;
  wire [           GID_W-1:0] grp_free_id;
  wire                        grp_starved;
  wire                        ring_full;
  wire                        op_empty;
  wire [           ACC_W-1:0] splice_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM ports
  reg                         meta_en;
  reg                         meta_we;
  reg  [           CID_W-1:0] meta_addr;
  reg  [          META_W-1:0] meta_wdata;
  wire [          META_W-1:0] meta_rdata;
  wire                        cell_en;
  wire                        cell_we;
  wire [             CID_W:0] cell_addr;
  wire [       WORD256_W-1:0] cell_wdata;
  wire [       WORD256_W-1:0] cell_rdata;

  // Writer events
  wire                        do_word;
  wire                        do_alloc;
  wire                        do_end;
  wire [            FC_W-1:0] end_rem;

  // Metadata port requests and grants
  reg                         pop_req;
  reg                         pop_grant;
  wire                        desc_wr_req;
  reg                         desc_wr_grant;
  wire                        drop_req;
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
  wire                        lk_busy;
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
  wire                        commit_hold;
  wire                        cm_op_offer;
  wire                        cm_op_ready;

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
  wire [            FC_W-1:0] hrel_cells = cells_of(hrel_len);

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

  otoe_rtx_writer #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_writer (
      .clk             (clk),
      .rst             (rst),
      .cw_start_valid  (cw_start_valid),
      .cw_start_session(cw_start_session),
      .cw_start_seq    (cw_start_seq),
      .cw_start_len    (cw_start_len),
      .cw_word_valid   (cw_word_valid),
      .cw_word_data    (cw_word_data),
      .cw_end_valid    (cw_end_valid),
      .cw_end_commit   (cw_end_commit),
      .cw_end_sum      (cw_end_sum),
      .gen_reg         (gen_reg),
      .spare_reg       (spare_reg),
      .spare_valid_reg (spare_valid_reg),
      .link_valid_reg  (link_valid_reg),
      .rd_issue        (rd_issue),
      .rd_cell_addr    (rd_cell_addr),
      .desc_wr_grant   (desc_wr_grant),
      .drop_grant      (drop_grant),
      .op_ready        (cm_op_ready),
      .ctl_in_valid    (ctl_in_valid),
      .ctl_in_ready    (ctl_in_ready),
      .word_in_ready   (word_in_ready),
      .cell_en         (cell_en),
      .cell_we         (cell_we),
      .cell_addr       (cell_addr),
      .cell_wdata      (cell_wdata),
      .do_word         (do_word),
      .do_alloc        (do_alloc),
      .do_end          (do_end),
      .end_rem         (end_rem),
      .wf_session_reg  (wf_session_reg),
      .wf_alloc_reg    (wf_alloc_reg),
      .wf_rsv_reg      (wf_rsv_reg),
      .wf_first_reg    (wf_first_reg),
      .wf_prev_reg     (wf_prev_reg),
      .cq_session      (cq_session),
      .cq_cells        (cq_cells),
      .cq_first        (cq_first),
      .cq_last         (cq_last),
      .cq_key          (cq_key),
      .cq_gen          (cq_gen),
      .desc_row        (desc_row),
      .desc_wr_req     (desc_wr_req),
      .drop_req        (drop_req),
      .cm_op_valid     (cm_op_valid),
      .cm_seq_reg      (cm_seq_reg),
      .cm_len_reg      (cm_len_reg),
      .frame_drop      (frame_drop)
  );

  // Index operations, commits first unless one is parked in the index on a full ring
  assign cm_op_offer = cm_op_valid && !commit_hold;

  always @* begin
    op_valid   = cm_op_offer || walk_op_valid;
    op_kind    = cm_op_offer ? OP_COMMIT : walk_op_kind;
    op_session = cm_op_offer ? cq_session : walk_op_session;
  end

  wire walk_op_ready = op_ready && !cm_op_offer;
  assign cm_op_ready = op_ready && cm_op_offer;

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
    splice_first     = cq_first;
    splice_last      = cq_last;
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
      meta_addr     = cq_first;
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

  // Commit already freeable, judged a cycle ahead
  // The index holds the commit's session and the writer its sequence for at least one cycle before
  // commit_done, so the check is registered. An ACK or release that lands in the cycle between sets
  // the session's work bit itself.
  reg cm_free_reg;
  wire [SEQ_W-1:0] cm_gap = ack_reg[commit_session*SEQ_W+:SEQ_W] - cm_seq_reg;
  wire cm_below = acked_reg[commit_session] && !cm_gap[SEQ_W-1] &&
      cm_gap >= {{(SEQ_W - LEN_W) {1'b0}}, cm_len_reg};
  wire cm_free = commit_gen != gen_reg[commit_session*GEN_W+:GEN_W] || cm_below;

  // Updates from the pipeline, and work for the walker
  always @* begin
    gen_next   = gen_reg;
    ack_next   = ack_reg;
    acked_next = acked_reg;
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
    if (commit_done && cm_free_reg) begin
      work_set[commit_session] = 1'b1;
    end
  end

  always @* begin
    work_next = work_reg;
    if (work_clear) begin
      work_next[work_clear_session] = 1'b0;
    end
    work_next = work_next | work_set;
  end

  // Cell and index entry accounting
  otoe_rtx_room #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_room (
      .clk             (clk),
      .rst             (rst),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_quota      (scfg_data[SCFG_QUOTA+:QUOTA_W]),
      .rsv_valid       (rsv_valid),
      .rsv_session     (rsv_session),
      .rsv_cells       (rsv_cells),
      .rel_valid       (rsv_rel_valid),
      .rel_session     (rsv_rel_session),
      .rel_cells       (rel_cells),
      .hrel_valid      (hrel_valid),
      .hrel_session    (hrel_session),
      .hrel_cells      (hrel_cells),
      .end_valid       (do_end),
      .end_session     (wf_session_reg),
      .end_cells       (end_rem),
      .alloc_valid     (do_alloc),
      .splice_valid    (splice_valid),
      .splice_session  (splice_session),
      .splice_cells    (splice_cells),
      .drop_valid      (frame_drop),
      .drop_session    (cq_session),
      .commit_done     (commit_done),
      .commit_session  (commit_session),
      .commit_gen      (commit_gen),
      .commit_slots    (commit_slots),
      .slot_rel_valid  (slot_rel_valid),
      .slot_rel_session(slot_rel_session),
      .slot_rel_count  (slot_rel_count),
      .release_valid   (rbu_valid && rbu_op == RBU_RELEASE),
      .release_session (rbu_session),
      .gen             (gen_reg),
      .cells_avail     (cells_avail),
      .cells_room      (cells_room),
      .avail_reg       (avail_reg),
      .rsv_total_reg   (rsv_total_reg),
      .avail_sum       (avail_sum),
      .rsv_sum         (rsv_sum),
      .load_reg        (load_reg),
      .slots_reg       (slots_reg),
      .frames_reg      (frames_reg),
      .sess_drained    (sess_drained)
  );

  // Units
  otoe_rtx_index #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_index (
      .clk             (clk),
      .rst             (rst),
      .lk_req_valid    (lk_req_valid),
      .lk_busy         (lk_busy),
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
      .op_key          (cq_key),
      .op_cell         (cq_first),
      .op_gen          (cq_gen),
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
      .ring_full       (ring_full),
      .commit_hold     (commit_hold)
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
  wire hint_maybe = lk_maybe || ah_valid;
  wire [SID_W-1:0] hint_session = lk_valid ? lk_session : ah_session;
  wire [SEQ_W-1:0] hint_seq = lk_valid ? lk_seq : ah_seq;

  otoe_rtx_reader #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_reader (
      .clk           (clk),
      .rst           (rst),
      .lk_valid      (hint_valid),
      .lk_maybe      (hint_maybe),
      .lk_session    (hint_session),
      .lk_seq        (hint_seq),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (rr_req_ready),
      .rr_req_session(rr_req_session),
      .rr_req_seq    (rr_req_seq),
      .rr_rsp_valid  (rr_rsp_valid),
      .rr_rsp_found  (rr_rsp_found),
      .rr_rsp_skip   (rr_rsp_skip),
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
      .lk_busy       (lk_busy),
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
    cm_free_reg    <= cm_free;
    free_head_reg  <= free_head_next;
    spare_reg      <= spare_next;
    link_from_reg  <= link_from_next;
    link_to_reg    <= link_to_next;

    if (rst) begin
      gen_reg          <= {SESSIONS * GEN_W{1'b0}};
      acked_reg        <= {SESSIONS{1'b0}};
      work_reg         <= {SESSIONS{1'b0}};
      never_used_reg   <= {CCNT_W{1'b0}};
      free_cnt_reg     <= {CCNT_W{1'b0}};
      spare_valid_reg  <= 1'b0;
      pop_d1_reg       <= 1'b0;
      link_valid_reg   <= 1'b0;
    end else begin
      gen_reg          <= gen_next;
      acked_reg        <= acked_next;
      work_reg         <= work_next;
      never_used_reg   <= never_used_next;
      free_cnt_reg     <= free_cnt_next;
      spare_valid_reg  <= spare_valid_next;
      pop_d1_reg       <= pop_grant;
      link_valid_reg   <= link_valid_next;
    end
  end

endmodule
