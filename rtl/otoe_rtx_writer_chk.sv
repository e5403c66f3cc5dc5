// Retransmission buffer writer checker, bound into otoe_rtx_writer
module otoe_rtx_writer_chk #(
    parameter int FC_W = 11
) (
    input logic            clk,
    input logic            rst,
    input logic            cw_start_valid,
    input logic [    15:0] cw_start_len,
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

  // Stored frames with cells, in commit queue order
  int queued_cells[$];
  logic queued_commit[$];
  int cells_taken;
  int cells_handed;
  logic desc_written;

  wire commit_pop = cm_op_valid && op_ready;
  wire drop_pop = drop_req && drop_grant;
  wire handoff = commit_pop || drop_pop;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_len.delete();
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
      end
      if (do_end) begin
        frame_words <= 0;
        frame_cells <= 0;
        if (wf_alloc_reg != '0) begin
          queued_cells.push_back(int'(wf_alloc_reg));
          queued_commit.push_back(end_commit.size() != 0 ? end_commit[0] : 1'b0);
        end
        if (start_len.size() != 0) void'(start_len.pop_front());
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

  always_comb begin
    frame_known = start_len.size() != 0 && end_words.size() != 0;
    frame_len = frame_known ? start_len[0] : 0;
    frame_out_words = frame_known ? end_words[0] : 0;
    head_known = queued_cells.size() != 0;
    head_cells = head_known ? queued_cells[0] : 0;
    head_commit = head_known ? queued_commit[0] : 1'b0;
  end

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

endmodule
