// Retransmission buffer writer checker, bound into otoe_rtx_writer
module otoe_rtx_writer_chk #(
    parameter int FC_W = 11,
    parameter int SESSIONS = 64,
    parameter int SID_W = 6,
    parameter int CID_W = 11,
    parameter int META_W = 103
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      cw_start_valid,
    input logic [         SID_W-1:0] cw_start_session,
    input logic [              31:0] cw_start_seq,
    input logic [              15:0] cw_start_len,
    input logic [    SESSIONS*4-1:0] gen_reg,
    input logic [         CID_W-1:0] spare_reg,
    input logic [         SID_W-1:0] cq_session,
    input logic [         CID_W-1:0] cq_first,
    input logic [         CID_W-1:0] cq_last,
    input logic [              17:0] cq_key,
    input logic [               3:0] cq_gen,
    input logic [        META_W-1:0] desc_row,
    input logic            cw_word_valid,
    input logic            cw_end_valid,
    input logic            cw_end_commit,
    input logic            spare_valid_reg,
    input logic            desc_wr_grant,
    input logic            drop_grant,
    input logic            op_ready,
    input logic            do_word,
    input logic            do_alloc,
    input logic            do_end,
    input logic [FC_W-1:0] end_rem,
    input logic [FC_W-1:0] wf_alloc_reg,
    input logic [FC_W-1:0] wf_rsv_reg,
    input logic [FC_W-1:0] cq_cells,
    input logic            desc_wr_req,
    input logic            drop_req,
    input logic            cm_op_valid
);

  // Frames as the output stage wrote them: length, words and commit flag
  int start_len[$];
  int end_words[$];
  logic end_commit[$];
  int out_words;

  // Frames as stored: words and cells since the last end
  int frame_words;
  int frame_cells;

  // Frames as started: session, sequence and the session's generation
  logic [SID_W-1:0] start_session[$];
  logic [31:0] start_seq[$];
  logic [3:0] start_gen[$];

  // Cells of the frame being stored
  logic [CID_W-1:0] frame_first;
  logic [CID_W-1:0] frame_second;
  logic [CID_W-1:0] frame_last;

  // Stored frames with cells, in commit queue order
  int queued_cells[$];
  logic queued_commit[$];
  logic [SID_W-1:0] queued_session[$];
  logic [31:0] queued_seq[$];
  logic [3:0] queued_gen[$];
  logic [CID_W-1:0] queued_first[$];
  logic [CID_W-1:0] queued_second[$];
  logic [CID_W-1:0] queued_last[$];
  int cells_taken;
  int cells_handed;
  logic desc_written;

  wire commit_pop = cm_op_valid && op_ready;
  wire drop_pop = drop_req && drop_grant;
  wire handoff = commit_pop || drop_pop;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_len.delete();
      start_session.delete();
      start_seq.delete();
      start_gen.delete();
      queued_session.delete();
      queued_seq.delete();
      queued_gen.delete();
      queued_first.delete();
      queued_second.delete();
      queued_last.delete();
      end_words.delete();
      end_commit.delete();
      queued_cells.delete();
      queued_commit.delete();
      out_words    <= 0;
      frame_words  <= 0;
      frame_cells  <= 0;
      cells_taken  <= 0;
      cells_handed <= 0;
      desc_written <= 1'b0;
    end else begin
      if (cw_start_valid) begin
        start_len.push_back(int'(cw_start_len));
        start_session.push_back(cw_start_session);
        start_seq.push_back(cw_start_seq);
        start_gen.push_back(gen_reg[cw_start_session*4+:4]);
        out_words <= int'(cw_word_valid);
      end else if (cw_end_valid) begin
        end_words.push_back(out_words + int'(cw_word_valid));
        end_commit.push_back(cw_end_commit);
      end else if (cw_word_valid) begin
        out_words <= out_words + 1;
      end

      if (do_word) frame_words <= frame_words + 1;
      if (do_alloc) begin
        frame_cells <= frame_cells + 1;
        cells_taken <= cells_taken + 1;
        frame_last  <= spare_reg;
        if (frame_cells == 0) frame_first <= spare_reg;
        if (frame_cells == 1) frame_second <= spare_reg;
      end
      if (do_end) begin
        frame_words <= 0;
        frame_cells <= 0;
        if (wf_alloc_reg != '0) begin
          queued_cells.push_back(int'(wf_alloc_reg));
          queued_commit.push_back(end_commit.size() != 0 ? end_commit[0] : 1'b0);
          queued_session.push_back(start_session.size() != 0 ? start_session[0] : '0);
          queued_seq.push_back(start_seq.size() != 0 ? start_seq[0] : '0);
          queued_gen.push_back(start_gen.size() != 0 ? start_gen[0] : '0);
          queued_first.push_back(frame_first);
          queued_second.push_back(frame_second);
          queued_last.push_back(frame_last);
        end
        if (start_len.size() != 0) void'(start_len.pop_front());
        if (start_session.size() != 0) void'(start_session.pop_front());
        if (start_seq.size() != 0) void'(start_seq.pop_front());
        if (start_gen.size() != 0) void'(start_gen.pop_front());
        if (end_words.size() != 0) void'(end_words.pop_front());
        if (end_commit.size() != 0) void'(end_commit.pop_front());
      end

      if (desc_wr_req && desc_wr_grant) desc_written <= 1'b1;
      if (handoff) begin
        desc_written <= 1'b0;
        cells_handed <= cells_handed + int'(cq_cells);
        if (queued_cells.size() != 0) begin
          void'(queued_cells.pop_front());
          void'(queued_commit.pop_front());
          void'(queued_session.pop_front());
          void'(queued_seq.pop_front());
          void'(queued_gen.pop_front());
          void'(queued_first.pop_front());
          void'(queued_second.pop_front());
          void'(queued_last.pop_front());
        end
      end
    end
  end

  // The frame at the writer's end and the entry at the head of the commit queue
  logic frame_known;
  int frame_len;
  int frame_out_words;
  logic head_known;
  int head_cells;
  logic head_commit;
  logic [SID_W-1:0] head_session;
  logic [31:0] head_seq;
  logic [3:0] head_gen;
  logic [CID_W-1:0] head_first;
  logic [CID_W-1:0] head_second;
  logic [CID_W-1:0] head_last;
  logic head_gen_now;

  always_comb begin
    frame_known = start_len.size() != 0 && end_words.size() != 0;
    frame_len = frame_known ? start_len[0] : 0;
    frame_out_words = frame_known ? end_words[0] : 0;
    head_known = queued_cells.size() != 0;
    head_cells = head_known ? queued_cells[0] : 0;
    head_commit = head_known ? queued_commit[0] : 1'b0;
    head_session = head_known ? queued_session[0] : '0;
    head_seq = head_known ? queued_seq[0] : '0;
    head_gen = head_known ? queued_gen[0] : '0;
    head_first = head_known ? queued_first[0] : '0;
    head_second = head_known ? queued_second[0] : '0;
    head_last = head_known ? queued_last[0] : '0;
    head_gen_now = gen_reg[head_session*4+:4] == head_gen;
  end

  // Descriptor row fields, laid out as in the metadata row
  localparam int M_LAST = CID_W;
  localparam int M_SEQ = M_LAST + CID_W;
  localparam int M_LEN = M_SEQ + 32;
  localparam int M_SUM = M_LEN + 16;
  localparam int M_SESSION = M_SUM + 16;
  localparam int M_GEN = M_SESSION + SID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Cells are taken from the spare, one for every two words
  a_alloc_spare: assert property (do_alloc |-> do_word && spare_valid_reg);
  a_end_known: assert property (do_end |-> frame_known);
  a_end_words: assert property (do_end |-> frame_words == frame_out_words);
  a_end_cells: assert property (do_end |-> frame_cells == (frame_words + 1) / 2 &&
                                int'(wf_alloc_reg) == frame_cells);

  // Reservation of the frame's length, never overdrawn
  a_end_reserved: assert property (do_end |-> int'(wf_rsv_reg) == (frame_len + 63) / 64);
  a_end_words_fit: assert property (do_end |-> frame_words <= (frame_len + 31) / 32);
  a_end_rem: assert property (do_end |-> wf_alloc_reg <= wf_rsv_reg &&
                              int'(end_rem) == int'(wf_rsv_reg) - int'(wf_alloc_reg));

  // Each stored chain is handed on once, whole, and an aborted one is never committed
  a_handoff_known: assert property (handoff |-> head_known && int'(cq_cells) == head_cells);
  a_commit_kept: assert property (commit_pop |-> head_commit);
  a_commit_described: assert property (cm_op_valid |-> desc_written);
  a_handed_taken: assert property (cells_handed <= cells_taken);

  // The index entry of a kept frame comes in start order, at its own start and head cell, and an
  // aborted or stale frame's chain goes back whole
  a_commit_session: assert property (commit_pop |-> cq_session == head_session);
  a_commit_key: assert property (commit_pop |-> cq_key == head_seq[17:0]);
  a_commit_head_cell: assert property (commit_pop |-> cq_first == head_first);
  a_commit_gen: assert property (commit_pop |-> cq_gen == head_gen);
  a_drop_dropped: assert property (drop_pop |-> !head_commit || !head_gen_now);
  a_drop_chain: assert property (drop_pop |-> cq_first == head_first && cq_last == head_last);
  a_desc_current: assert property (desc_wr_req |-> head_known && head_commit && head_gen_now);
  a_desc_fields: assert property (desc_wr_req |-> desc_row[M_SEQ+:32] == head_seq &&
                                  desc_row[M_SESSION+:SID_W] == head_session &&
                                  desc_row[M_GEN+:4] == head_gen &&
                                  desc_row[M_LAST+:CID_W] == head_last &&
                                  (head_cells == 1 || desc_row[0+:CID_W] == head_second));

endmodule
