// Writer of the retransmission buffer
//
// Output-stage writes are queued as they come. We store each word into the cell RAM,
// taking the spare cell on every even word, and queue a commit at the frame's end. The
// commit path writes the descriptor into the head cell's row and asks the index for an
// entry, or returns a dropped frame's chain to the free list.
module otoe_rtx_writer #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    cw_start_valid,
    cw_start_session,
    cw_start_seq,
    cw_start_len,
    cw_word_valid,
    cw_word_data,
    cw_end_valid,
    cw_end_commit,
    cw_end_sum,
    gen_reg,
    spare_reg,
    spare_valid_reg,
    link_valid_reg,
    rd_issue,
    rd_cell_addr,
    desc_wr_grant,
    drop_grant,
    op_ready,
    ctl_in_valid,
    ctl_in_ready,
    word_in_ready,
    cell_en,
    cell_we,
    cell_addr,
    cell_wdata,
    do_word,
    do_alloc,
    do_end,
    end_rem,
    wf_session_reg,
    wf_alloc_reg,
    wf_rsv_reg,
    wf_first_reg,
    wf_prev_reg,
    cq_session,
    cq_cells,
    cq_first,
    cq_last,
    cq_key,
    cq_gen,
    desc_row,
    desc_wr_req,
    drop_req,
    cm_op_valid,
    cm_seq_reg,
    cm_len_reg,
    frame_drop
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  `include "otoe_rtx_meta.vh"
  localparam FC_W = LEN_W - 5;
  localparam WCNT_W = LEN_W - 4;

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

  input wire clk;
  input wire rst;

  input wire cw_start_valid;
  input wire [SID_W-1:0] cw_start_session;
  input wire [SEQ_W-1:0] cw_start_seq;
  input wire [LEN_W-1:0] cw_start_len;
  input wire cw_word_valid;
  input wire [WORD256_W-1:0] cw_word_data;
  input wire cw_end_valid;
  input wire cw_end_commit;
  input wire [15:0] cw_end_sum;

  input wire [SESSIONS*GEN_W-1:0] gen_reg;
  input wire [CID_W-1:0] spare_reg;
  input wire spare_valid_reg;
  input wire link_valid_reg;
  input wire rd_issue;
  input wire [CID_W:0] rd_cell_addr;
  input wire desc_wr_grant;
  input wire drop_grant;
  input wire op_ready;

  output wire ctl_in_valid;
  output wire ctl_in_ready;
  output wire word_in_ready;
  output reg cell_en;
  output reg cell_we;
  output reg [CID_W:0] cell_addr;
  output reg [WORD256_W-1:0] cell_wdata;
  output reg do_word;
  output reg do_alloc;
  output reg do_end;
  output reg [FC_W-1:0] end_rem;
  output reg [SID_W-1:0] wf_session_reg;
  output reg [FC_W-1:0] wf_alloc_reg;
  output reg [FC_W-1:0] wf_rsv_reg;
  output reg [CID_W-1:0] wf_first_reg;
  output reg [CID_W-1:0] wf_prev_reg;
  output wire [SID_W-1:0] cq_session;
  output wire [FC_W-1:0] cq_cells;
  output wire [CID_W-1:0] cq_first;
  output wire [CID_W-1:0] cq_last;
  output wire [KEY_W-1:0] cq_key;
  output wire [GEN_W-1:0] cq_gen;
  output reg [META_W-1:0] desc_row;
  output reg desc_wr_req;
  output reg drop_req;
  output reg cm_op_valid;
  output reg [SEQ_W-1:0] cm_seq_reg;
  output reg [LEN_W-1:0] cm_len_reg;
  output wire frame_drop;

  // Cells of a byte count, rounded up
  function automatic [FC_W-1:0] cells_of;
    input [LEN_W-1:0] len;
    begin
      cells_of = {1'b0, len[LEN_W-1:6]} + {{(FC_W - 1) {1'b0}}, |len[5:0]};
    end
  endfunction

  // Frame being written
  reg  [          WCNT_W-1:0] in_words_reg;
  reg  [          WCNT_W-1:0] in_words_next;
  reg                         wf_active_reg;
  reg                         wf_active_next;
  reg  [           SID_W-1:0] wf_session_next;
  reg  [           SEQ_W-1:0] wf_seq_reg;
  reg  [           SEQ_W-1:0] wf_seq_next;
  reg  [           LEN_W-1:0] wf_len_reg;
  reg  [           LEN_W-1:0] wf_len_next;
  reg  [           GEN_W-1:0] wf_gen_reg;
  reg  [           GEN_W-1:0] wf_gen_next;
  reg  [            FC_W-1:0] wf_rsv_next;
  reg  [            FC_W-1:0] wf_alloc_next;
  reg  [          WCNT_W-1:0] wf_words_reg;
  reg  [          WCNT_W-1:0] wf_words_next;
  reg  [           CID_W-1:0] wf_first_next;
  reg  [           CID_W-1:0] wf_second_reg;
  reg  [           CID_W-1:0] wf_second_next;
  reg  [           CID_W-1:0] wf_prev_next;

  // Commit path
  reg                         cm_desc_done_reg;
  reg                         cm_desc_done_next;
  reg  [           SEQ_W-1:0] cm_seq_next;
  reg  [           LEN_W-1:0] cm_len_next;

  // Queue levels and the start event, not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 2:0] ctl_level;
  wire [                 2:0] word_level;
  wire [                 1:0] cq_level;
  reg                         do_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queues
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
  assign cq_session = cq_data[Q_SESSION+:SID_W];
  assign cq_cells = cq_data[Q_CELLS+:FC_W];
  assign cq_first = cq_data[Q_FIRST+:CID_W];
  assign cq_last = cq_data[Q_LAST+:CID_W];
  assign cq_key = cq_data[Q_SEQ+:KEY_W];
  assign cq_gen = cq_data[Q_GEN+:GEN_W];
  wire cq_stale = cq_data[Q_GEN+:GEN_W] != gen_reg[cq_session*GEN_W+:GEN_W];
  wire cq_empty = cq_cells == {FC_W{1'b0}};
  wire cq_drop = !cq_data[Q_COMMIT] || cq_stale;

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

  assign frame_drop = cq_pop && !cm_desc_done_reg && cq_data[Q_FRAME];

  // State
  always @(posedge clk) begin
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
    cm_seq_reg     <= cm_seq_next;
    cm_len_reg     <= cm_len_next;

    if (rst) begin
      in_words_reg     <= {WCNT_W{1'b0}};
      wf_active_reg    <= 1'b0;
      cm_desc_done_reg <= 1'b0;
    end else begin
      in_words_reg     <= in_words_next;
      wf_active_reg    <= wf_active_next;
      cm_desc_done_reg <= cm_desc_done_next;
    end
  end

endmodule
