// Commit order proof harness for otoe_rtx_writer, with one tracked frame
// The output stage keeps to its frame protocol and never pushes into a full queue. Cells, the
// generation, the metadata port grants and the index are free inputs.
`include "otoe_defs.vh"

module rtx_writer_commit (
    input logic clk,
    input logic rst,
    input logic pick,
    input logic cw_start_valid,
    input logic [1:0] cw_start_session,
    input logic [SEQ_W-1:0] cw_start_seq,
    input logic [LEN_W-1:0] cw_start_len,
    input logic cw_word_valid,
    input logic [WORD256_W-1:0] cw_word_data,
    input logic cw_end_valid,
    input logic cw_end_commit,
    input logic [15:0] cw_end_sum,
    input logic [15:0] gen_reg,
    input logic [3:0] spare_reg,
    input logic spare_valid_reg,
    input logic link_valid_reg,
    input logic rd_issue,
    input logic [4:0] rd_cell_addr,
    input logic desc_wr_grant,
    input logic drop_grant,
    input logic op_ready
);

  localparam int SESSIONS = 4;
  localparam int CELLS = 16;
  localparam int SID_W = 2;
  localparam int CID_W = 4;
  localparam int GEN_W = 4;
  localparam int KEY_W = 18;
  localparam int FC_W = LEN_W - 5;
  localparam int WCNT_W = LEN_W - 4;

  // Metadata row
  localparam int M_NEXT = 0;
  localparam int M_LAST = M_NEXT + CID_W;
  localparam int M_SEQ = M_LAST + CID_W;
  localparam int M_LEN = M_SEQ + SEQ_W;
  localparam int M_SUM = M_LEN + LEN_W;
  localparam int M_SESSION = M_SUM + 16;
  localparam int M_GEN = M_SESSION + SID_W;
  localparam int META_W = M_GEN + GEN_W;

  // Frame control queue entry
  localparam int C_END = 0;
  localparam int C_SESSION = C_END + 1;
  localparam int C_SEQ = C_SESSION + SID_W;
  localparam int C_LEN = C_SEQ + SEQ_W;
  localparam int C_GEN = C_LEN + LEN_W;
  localparam int C_COMMIT = C_GEN + GEN_W;
  localparam int C_SUM = C_COMMIT + 1;
  localparam int C_WORDS = C_SUM + 16;
  localparam int FCQ_W = C_WORDS + WCNT_W;

  // Commit queue entry
  localparam int Q_SESSION = 0;
  localparam int Q_SEQ = Q_SESSION + SID_W;
  localparam int Q_LEN = Q_SEQ + SEQ_W;
  localparam int Q_SUM = Q_LEN + LEN_W;
  localparam int Q_GEN = Q_SUM + 16;
  localparam int Q_FIRST = Q_GEN + GEN_W;
  localparam int Q_SECOND = Q_FIRST + CID_W;
  localparam int Q_LAST = Q_SECOND + CID_W;
  localparam int Q_CELLS = Q_LAST + CID_W;
  localparam int Q_COMMIT = Q_CELLS + FC_W;
  localparam int Q_FRAME = Q_COMMIT + 1;
  localparam int CQ_W = Q_FRAME + 1;

  logic first_cycle = 1'b1;

  logic ctl_in_valid;
  logic ctl_in_ready;
  logic word_in_ready;
  logic do_word;
  logic do_alloc;
  logic do_end;
  logic [FC_W-1:0] end_rem;
  logic [SID_W-1:0] wf_session_reg;
  logic [FC_W-1:0] wf_alloc_reg;
  logic [FC_W-1:0] wf_rsv_reg;
  logic [CID_W-1:0] wf_first_reg;
  logic [CID_W-1:0] wf_prev_reg;
  logic [SID_W-1:0] cq_session;
  logic [FC_W-1:0] cq_cells;
  logic [CID_W-1:0] cq_first;
  logic [CID_W-1:0] cq_last;
  logic [KEY_W-1:0] cq_key;
  logic [GEN_W-1:0] cq_gen;
  logic [META_W-1:0] desc_row;
  logic desc_wr_req;
  logic drop_req;
  logic cm_op_valid;
  logic [SEQ_W-1:0] cm_seq_reg;
  logic [LEN_W-1:0] cm_len_reg;
  logic frame_drop;

  otoe_rtx_writer #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) dut (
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
      .op_ready        (op_ready),
      .ctl_in_valid    (ctl_in_valid),
      .ctl_in_ready    (ctl_in_ready),
      .word_in_ready   (word_in_ready),
      .cell_en         (),
      .cell_we         (),
      .cell_addr       (),
      .cell_wdata      (),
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

  // Queue internals
  logic [2:0] ctl_level;
  logic [1:0] ctl_rd;
  logic [1:0] ctl_wr;
  logic [4*FCQ_W-1:0] ctl_slots;
  logic [2:0] word_level;
  logic [1:0] word_rd;
  logic [1:0] word_wr;
  logic [1:0] cq_level;
  logic cq_rd;
  logic cq_wr;
  logic [2*CQ_W-1:0] cq_slots;
  logic ctl_pop;
  logic cq_pop;
  logic wf_active;
  logic desc_done;

  assign ctl_level = dut.u_ctl_fifo.level_reg;
  assign ctl_rd = dut.u_ctl_fifo.rd_ptr_reg;
  assign ctl_wr = dut.u_ctl_fifo.wr_ptr_reg;
  assign ctl_slots = dut.u_ctl_fifo.slots_reg;
  assign word_level = dut.u_word_fifo.level_reg;
  assign word_rd = dut.u_word_fifo.rd_ptr_reg;
  assign word_wr = dut.u_word_fifo.wr_ptr_reg;
  assign cq_level = dut.u_commit_fifo.level_reg;
  assign cq_rd = dut.u_commit_fifo.rd_ptr_reg;
  assign cq_wr = dut.u_commit_fifo.wr_ptr_reg;
  assign cq_slots = dut.u_commit_fifo.slots_reg;
  assign ctl_pop = dut.ctl_pop;
  assign cq_pop = dut.cq_pop;
  assign wf_active = dut.wf_active_reg;
  assign desc_done = dut.cm_desc_done_reg;

  // Output stage protocol
  logic out_open;
  logic [WCNT_W-1:0] out_words;
  logic [WCNT_W-1:0] out_limit;
  logic [WCNT_W-1:0] word_limit;
  logic [WCNT_W-1:0] word_count;

  always_comb begin
    word_limit = cw_start_valid ? {1'b0, cw_start_len[LEN_W-1:5]} + {{(WCNT_W - 1) {1'b0}}, |cw_start_len[4:0]} :
        out_limit;
    word_count = cw_start_valid ? '0 : out_words;
  end

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      out_open <= 1'b0;
    end else if (cw_start_valid) begin
      out_open <= 1'b1;
    end else if (cw_end_valid) begin
      out_open <= 1'b0;
    end
    if (cw_start_valid) begin
      out_limit <= word_limit;
      out_words <= {{(WCNT_W - 1) {1'b0}}, cw_word_valid};
    end else if (cw_word_valid) begin
      out_words <= out_words + 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) assume (rst);
    if (!rst) begin
      assume (!(cw_start_valid && cw_end_valid));
      assume (!cw_start_valid || !out_open);
      assume (!cw_end_valid || out_open);
      assume (!cw_word_valid || out_open || cw_start_valid);
      assume (!cw_word_valid || word_count < word_limit);
      assume (!ctl_in_valid || ctl_in_ready);
      assume (!cw_word_valid || word_in_ready);
    end
  end

  // Tracked frame: the first start that comes with pick
  logic tracked;
  logic f_ended;
  logic f_served;
  logic f_queued;
  logic f_done;
  logic f_desc;
  logic [2:0] ahead_c;
  logic [1:0] ahead_q;
  logic [SID_W-1:0] f_session;
  logic [SEQ_W-1:0] f_seq;
  logic [LEN_W-1:0] f_len;
  logic [GEN_W-1:0] f_gen;
  logic f_commit;
  logic [FC_W-1:0] f_cells;
  logic [CID_W-1:0] f_first;
  logic [CID_W-1:0] f_second;
  logic [CID_W-1:0] f_last;
  logic [WCNT_W-1:0] f_words;
  logic [15:0] f_sum;

  logic take;
  logic f_start_in;
  logic f_end_in;
  logic f_writing;
  logic f_head;
  logic f_gen_now;

  always_comb begin
    take = pick && cw_start_valid && !tracked;
    f_start_in = tracked && !f_served;
    f_end_in = f_ended && !f_queued;
    f_writing = f_served && !f_queued;
    f_head = f_queued && !f_done && ahead_q == 2'd0;
    f_gen_now = gen_reg[f_session*GEN_W+:GEN_W] == f_gen;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked  <= 1'b0;
      f_ended  <= 1'b0;
      f_served <= 1'b0;
      f_queued <= 1'b0;
      f_done   <= 1'b0;
      f_desc   <= 1'b0;
    end else begin
      if (take) begin
        tracked   <= 1'b1;
        ahead_c   <= ctl_level - {2'b0, ctl_pop};
        f_session <= cw_start_session;
        f_seq     <= cw_start_seq;
        f_len     <= cw_start_len;
        f_gen     <= gen_reg[cw_start_session*GEN_W+:GEN_W];
        f_words   <= {{(WCNT_W - 1) {1'b0}}, cw_word_valid};
        f_cells   <= '0;
      end

      // Words and end on the output side
      if (tracked && !f_ended && cw_word_valid) f_words <= f_words + 1'b1;
      if (tracked && !f_ended && cw_end_valid) begin
        f_ended  <= 1'b1;
        f_commit <= cw_end_commit;
        f_sum    <= cw_end_sum;
      end

      // Place in the control queue
      if (f_start_in && ctl_pop) begin
        if (ahead_c == 3'd0) f_served <= 1'b1;
        else ahead_c <= ahead_c - 1'b1;
      end

      // Cells as the writer takes them
      if (f_writing && do_alloc) begin
        f_cells <= f_cells + 1'b1;
        f_last  <= spare_reg;
        if (f_cells == '0) f_first <= spare_reg;
        if (f_cells == {{(FC_W - 1) {1'b0}}, 1'b1}) f_second <= spare_reg;
      end

      // Place in the commit queue
      if (f_writing && do_end) begin
        f_queued <= 1'b1;
        ahead_q  <= cq_level - {1'b0, cq_pop};
      end
      if (f_queued && !f_done && cq_pop) begin
        if (ahead_q == 2'd0) f_done <= 1'b1;
        else ahead_q <= ahead_q - 1'b1;
      end
      if (f_head && desc_wr_req && desc_wr_grant) f_desc <= 1'b1;
    end
  end

  // Entries where the tracked frame sits
  logic [2:0] f_start_pos;
  logic [FCQ_W-1:0] f_start_entry;
  logic [FCQ_W-1:0] f_end_entry;
  logic [CQ_W-1:0] f_cq_entry;
  logic [FC_W-1:0] f_rsv;

  always_comb begin
    f_start_pos = f_served ? 3'd0 : ahead_c + 3'd1;
    f_start_entry = ctl_slots[2'(ctl_rd + ahead_c[1:0])*FCQ_W+:FCQ_W];
    f_end_entry = ctl_slots[2'(ctl_rd + f_start_pos[1:0])*FCQ_W+:FCQ_W];
    f_cq_entry = cq_slots[1'(cq_rd + ahead_q[0])*CQ_W+:CQ_W];
    f_rsv = {1'b0, f_len[LEN_W-1:6]} + {{(FC_W - 1) {1'b0}}, |f_len[5:0]};
  end

  // Queue shape: every queue's level matches its pointers, and the control queue alternates
  // between starts and ends in step with the writer and the output stage
  logic ctl_shape_ok;
  logic [WCNT_W+2:0] words_queued;
  logic [FCQ_W-1:0] entry;
  logic [LEN_W-1:0] entry_len;
  logic words_fit;
  logic [WCNT_W-1:0] f_limit;

  function automatic logic [WCNT_W-1:0] words_of(input logic [LEN_W-1:0] len);
    return {1'b0, len[LEN_W-1:5]} + {{(WCNT_W - 1) {1'b0}}, |len[4:0]};
  endfunction

  always_comb begin
    ctl_shape_ok = 1'b1;
    words_fit = 1'b1;
    words_queued = out_open ? {3'b0, dut.in_words_reg} : '0;
    entry_len = dut.wf_len_reg;
    for (int i = 0; i < 4; i++) begin
      entry = ctl_slots[2'(ctl_rd + 2'(i))*FCQ_W+:FCQ_W];
      if (i < ctl_level && entry[C_END] != (i[0] == !wf_active)) ctl_shape_ok = 1'b0;
      if (i < ctl_level && entry[C_END]) begin
        words_queued = words_queued + {3'b0, entry[C_WORDS+:WCNT_W]};
        if (entry[C_WORDS+:WCNT_W] > words_of(entry_len)) words_fit = 1'b0;
      end
      entry_len = entry[C_LEN+:LEN_W];
    end
    f_limit = words_of(f_len);
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // Queue lemmas
      assert (ctl_level <= 3'd4 && 2'(ctl_rd + ctl_level[1:0]) == ctl_wr);
      assert (word_level <= 3'd4 && 2'(word_rd + word_level[1:0]) == word_wr);
      assert (cq_level <= 2'd2 && 1'(cq_rd + cq_level[0]) == cq_wr);
      assert (ctl_shape_ok);
      assert (out_open == (wf_active ? !ctl_level[0] : ctl_level[0]));
      assert (!out_open || (dut.in_words_reg == out_words && out_words <= out_limit));
      assert (words_fit);
      assert (!wf_active || dut.wf_words_reg <= words_of(dut.wf_len_reg));
      assert (!wf_active || dut.wf_words_reg <= (ctl_level == 3'd0 ? dut.in_words_reg :
              ctl_slots[ctl_rd*FCQ_W+C_WORDS+:WCNT_W]));
      assert (!out_open || out_limit == words_of(ctl_level == 3'd0 ? dut.wf_len_reg :
              ctl_slots[2'(ctl_wr - 2'd1)*FCQ_W+C_LEN+:LEN_W]));

      // Words: every queued word belongs to a frame, and the writer takes a cell every second one
      assert ({3'b0, word_level} + (wf_active ? {3'b0, dut.wf_words_reg} : '0) == words_queued);
      assert (!wf_active || wf_alloc_reg == {1'b0, dut.wf_words_reg[WCNT_W-1:1]} +
              {{(FC_W - 1) {1'b0}}, dut.wf_words_reg[0]});
      if (tracked) assert (f_words <= f_limit);
      if (tracked && !f_ended) assert (out_open && out_limit == f_limit);
      if (f_writing) assert (dut.wf_words_reg <= f_words);
      assert (!desc_done || (cq_level != 2'd0 && cq_slots[cq_rd*CQ_W+Q_COMMIT] &&
                             cq_slots[cq_rd*CQ_W+Q_CELLS+:FC_W] != '0));

      // Shadow order
      assert (!f_ended || tracked);
      assert (!f_served || tracked);
      assert (!f_queued || (f_served && f_ended));
      assert (!f_done || f_queued);
      assert (!f_desc || (f_queued && (f_done || ahead_q == 2'd0)));
      if (tracked) assert (f_cells <= f_rsv);

      // Tracked frame's start still queued
      if (f_start_in) begin
        assert ({1'b0, ahead_c} < {1'b0, ctl_level});
        assert (f_ended || {1'b0, ahead_c} + 4'd1 == {1'b0, ctl_level});
        assert (!f_start_entry[C_END]);
        assert (f_cells == '0);
        assert (f_start_entry[C_SESSION+:SID_W] == f_session);
        assert (f_start_entry[C_SEQ+:SEQ_W] == f_seq);
        assert (f_start_entry[C_LEN+:LEN_W] == f_len);
        assert (f_start_entry[C_GEN+:GEN_W] == f_gen);
      end

      // Tracked frame's end still queued
      if (f_end_in) begin
        assert ({1'b0, f_start_pos} < {1'b0, ctl_level});
        assert (f_end_entry[C_END]);
        assert (f_end_entry[C_COMMIT] == f_commit);
        assert (f_end_entry[C_SUM+:16] == f_sum);
        assert (f_end_entry[C_WORDS+:WCNT_W] == f_words);
      end
      if (tracked && !f_ended) assert (dut.in_words_reg == f_words);
      if (f_served && !f_ended) assert (ctl_level == 3'd0);

      // Tracked frame at the writer
      if (f_writing) begin
        assert (wf_active);
        assert (wf_session_reg == f_session);
        assert (dut.wf_seq_reg == f_seq);
        assert (dut.wf_len_reg == f_len);
        assert (dut.wf_gen_reg == f_gen);
        assert (wf_rsv_reg == f_rsv);
        assert (wf_alloc_reg == f_cells);
        assert (f_cells == '0 || wf_first_reg == f_first);
        assert (f_cells <= {{(FC_W - 1) {1'b0}}, 1'b1} || dut.wf_second_reg == f_second);
        assert (f_cells == '0 || wf_prev_reg == f_last);
      end

      // Tracked frame in the commit queue
      if (f_queued && !f_done) begin
        assert ({1'b0, ahead_q} < cq_level);
        assert (f_cq_entry[Q_SESSION+:SID_W] == f_session);
        assert (f_cq_entry[Q_SEQ+:SEQ_W] == f_seq);
        assert (f_cq_entry[Q_LEN+:LEN_W] == f_len);
        assert (f_cq_entry[Q_SUM+:16] == f_sum);
        assert (f_cq_entry[Q_GEN+:GEN_W] == f_gen);
        assert (f_cq_entry[Q_CELLS+:FC_W] == f_cells);
        assert (f_cells == '0 || f_cq_entry[Q_FIRST+:CID_W] == f_first);
        assert (f_cells <= {{(FC_W - 1) {1'b0}}, 1'b1} || f_cq_entry[Q_SECOND+:CID_W] == f_second);
        assert (f_cells == '0 || f_cq_entry[Q_LAST+:CID_W] == f_last);
        assert (f_cq_entry[Q_COMMIT] == f_commit);
        assert (f_cq_entry[Q_FRAME] == (f_rsv != '0));
      end
      if (f_head) assert (desc_done == f_desc);

      // Descriptor: written only for a kept frame of the current generation, at its head cell
      if (f_head && desc_wr_req) begin
        assert (f_commit && f_cells != '0 && f_gen_now);
        assert (cq_first == f_first);
        assert (desc_row[M_SEQ+:SEQ_W] == f_seq);
        assert (desc_row[M_LEN+:LEN_W] == f_len);
        assert (desc_row[M_SUM+:16] == f_sum);
        assert (desc_row[M_SESSION+:SID_W] == f_session);
        assert (desc_row[M_GEN+:GEN_W] == f_gen);
        assert (desc_row[M_LAST+:CID_W] == f_last);
        assert (f_cells == {{(FC_W - 1) {1'b0}}, 1'b1} || desc_row[M_NEXT+:CID_W] == f_second);
      end

      // Index entry: once, in start order, at the frame's own sequence and head cell, and never
      // for an aborted frame
      if (cm_op_valid && op_ready) begin
        assert (desc_done);
      end
      if (f_head && cm_op_valid && op_ready) begin
        assert (f_commit && f_cells != '0 && f_desc);
        assert (cq_session == f_session);
        assert (cq_key == f_seq[KEY_W-1:0]);
        assert (cq_first == f_first);
        assert (cq_gen == f_gen);
      end

      // Chain back to the free list: an aborted or stale frame, whole
      if (f_head && drop_req) begin
        assert (!f_commit || !f_gen_now);
        assert (f_cells != '0);
        assert (cq_first == f_first && cq_last == f_last && cq_cells == f_cells);
      end
      if (f_head && cq_pop && !cm_op_valid && !drop_req) assert (f_cells == '0);

      // Reservation hand-back at the end
      if (f_writing && do_end) assert (end_rem == f_rsv - f_cells && f_cells <= f_rsv);
    end
  end

  // Reachability of the tracked outcomes
  logic f_behind;

  always_ff @(posedge clk) begin
    if (rst) f_behind <= 1'b0;
    else if (f_queued && ahead_q != 2'd0) f_behind <= 1'b1;
  end

  always_comb begin
    if (!rst) begin
      cover (f_head && cm_op_valid && op_ready && f_cells == 11'd2 && f_behind);
      cover (f_head && drop_req && drop_grant && !f_commit);
      cover (f_head && drop_req && drop_grant && f_commit);
    end
  end

endmodule
