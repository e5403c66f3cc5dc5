// Segment reader of the retransmission buffer
//
// A read runs an index lookup (or takes the result of a lookup hint for the same session and
// sequence), checks the descriptor against the session's generation and snd_una, answers, and
// then streams the segment's words, fetching each next cell pointer while the current cell
// streams. The found segment stays pinned until its last cell has been read or the read is
// aborted, and rr_stale reports an ACK or release of it after the answer.
module otoe_rtx_reader #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    lk_valid,
    lk_maybe,
    lk_session,
    lk_seq,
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
    rr_abort,
    lk_req_valid,
    lk_busy,
    lk_req_tag,
    lk_req_session,
    lk_req_key,
    lk_out_valid,
    lk_out_tag,
    lk_out_hit,
    lk_out_cell,
    meta_rdata,
    commit_done,
    commit_session,
    gen,
    ack,
    acked,
    rbu_valid,
    rbu_session,
    rbu_op,
    rbu_seq,
    next_req,
    next_grant,
    next_addr,
    cell_busy,
    cell_issue,
    cell_addr,
    cell_rdata,
    pin_valid,
    pin_cell
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  `include "otoe_rtx_meta.vh"
  localparam EPOCH_W = 3;
  localparam LTAG_W = EPOCH_W + 1;
  localparam WCNT_W = LEN_W - 4;

  // Reader states
  localparam R_IDLE = 3'd0;
  localparam R_LOOK = 3'd1;
  localparam R_WAIT = 3'd2;
  localparam R_HINT = 3'd3;
  localparam R_DEC = 3'd4;
  localparam R_DATA = 3'd5;
  localparam R_DRAIN = 3'd6;

  // Hint states
  localparam H_NONE = 2'd0;
  localparam H_BUSY = 2'd1;
  localparam H_DONE = 2'd2;

  input wire clk;
  input wire rst;

  input wire lk_valid;
  input wire lk_maybe;
  input wire [SID_W-1:0] lk_session;
  input wire [SEQ_W-1:0] lk_seq;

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
  output wire rr_stale;
  input wire rr_abort;

  output wire lk_req_valid;
  output wire lk_busy;
  output wire [LTAG_W-1:0] lk_req_tag;
  output wire [SID_W-1:0] lk_req_session;
  output wire [KEY_W-1:0] lk_req_key;
  input wire lk_out_valid;
  input wire [LTAG_W-1:0] lk_out_tag;
  input wire lk_out_hit;
  input wire [CID_W-1:0] lk_out_cell;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [META_W-1:0] meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire commit_done;
  input wire [SID_W-1:0] commit_session;

  input wire [SESSIONS*GEN_W-1:0] gen;
  input wire [SESSIONS*SEQ_W-1:0] ack;
  input wire [SESSIONS-1:0] acked;
  input wire rbu_valid;
  input wire [SID_W-1:0] rbu_session;
  input wire [RBU_W-1:0] rbu_op;
  input wire [SEQ_W-1:0] rbu_seq;

  output reg next_req;
  input wire next_grant;
  output wire [CID_W-1:0] next_addr;
  input wire cell_busy;
  output reg cell_issue;
  output wire [CID_W:0] cell_addr;
  input wire [WORD256_W-1:0] cell_rdata;

  output wire pin_valid;
  output wire [CID_W-1:0] pin_cell;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [EPOCH_W-1:0] epoch_next;
  reg [SID_W-1:0] session_reg;
  reg [SID_W-1:0] session_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;

  // Lookup result under decision
  reg res_hit_reg;
  reg res_hit_next;
  reg [CID_W-1:0] res_cell_reg;
  reg [CID_W-1:0] res_cell_next;
  reg [META_W-1:0] res_desc_reg;
  reg [META_W-1:0] res_desc_next;

  // Hint
  reg [1:0] hint_state_reg;
  reg [1:0] hint_state_next;
  reg [EPOCH_W-1:0] hint_epoch_reg;
  reg [EPOCH_W-1:0] hint_epoch_next;
  reg [SID_W-1:0] hint_session_reg;
  reg [SID_W-1:0] hint_session_next;
  reg [SEQ_W-1:0] hint_seq_reg;
  reg [SEQ_W-1:0] hint_seq_next;
  reg hint_hit_reg;
  reg hint_hit_next;
  reg [CID_W-1:0] hint_cell_reg;
  reg [CID_W-1:0] hint_cell_next;
  reg [META_W-1:0] hint_desc_reg;
  reg [META_W-1:0] hint_desc_next;
  reg hint_dirty_reg;
  reg hint_dirty_next;

  // Found segment
  reg pin_reg;
  reg pin_next;
  reg stale_reg;
  reg stale_next;
  reg watch_reg;
  reg watch_next;
  reg [SEQ_W-1:0] seg_seq_reg;
  reg [SEQ_W-1:0] seg_seq_next;
  reg [LEN_W-1:0] seg_len_reg;
  reg [LEN_W-1:0] seg_len_next;
  reg [CID_W-1:0] seg_head_reg;
  reg [CID_W-1:0] seg_head_next;
  reg rsp_valid_reg;
  reg rsp_valid_next;
  reg rsp_found_reg;
  reg rsp_found_next;
  reg rsp_skip_reg;
  reg rsp_skip_next;
  reg [15:0] rsp_sum_reg;
  reg [15:0] rsp_sum_next;

  // Streaming
  reg [CID_W-1:0] cell_reg;
  reg [CID_W-1:0] cell_next;
  reg wsel_reg;
  reg wsel_next;
  reg [WCNT_W-1:0] left_reg;
  reg [WCNT_W-1:0] left_next;
  reg [CID_W-1:0] nxt_reg;
  reg [CID_W-1:0] nxt_next;
  reg nxt_ok_reg;
  reg nxt_ok_next;
  reg nxt_wait_reg;
  reg nxt_wait_next;
  reg issue_d1_reg;
  reg issue_d1_next;
  reg issue_last_d1_reg;
  reg issue_last_d1_next;

  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] out_level;
  wire [WORD256_W:0] out_data;
  wire out_valid;
  wire flush = state_reg == R_DRAIN;

  reg own_issue;

  wire take = rr_req_valid && rr_req_ready;
  // Results of abandoned lookups are told apart by a tag that outlasts the pipeline depth
  wire own_out = lk_out_valid && !lk_out_tag[EPOCH_W] && lk_out_tag[EPOCH_W-1:0] == epoch_reg;
  wire hint_out = lk_out_valid && lk_out_tag[EPOCH_W] && lk_out_tag[EPOCH_W-1:0] == hint_epoch_reg;
  wire hint_match = hint_state_reg != H_NONE && hint_session_reg == rr_req_session &&
      hint_seq_reg == rr_req_seq;

  assign rr_req_ready = state_reg == R_IDLE;
  assign pin_valid = pin_reg;
  assign pin_cell = seg_head_reg;
  assign next_addr = cell_reg;
  assign cell_addr = state_reg == R_DEC ? {res_cell_reg, 1'b0} : {cell_reg, wsel_reg};

  // Descriptor checks
  wire [SEQ_W-1:0] d_seq = res_desc_reg[M_SEQ+:SEQ_W];
  wire [LEN_W-1:0] d_len = res_desc_reg[M_LEN+:LEN_W];
  wire [SEQ_W-1:0] d_off = seq_reg - d_seq;
  wire [SEQ_W-1:0] d_gap = ack[session_reg*SEQ_W+:SEQ_W] - d_seq;
  wire d_within = d_off < {{(SEQ_W - LEN_W) {1'b0}}, d_len};
  wire d_below = acked[session_reg] && !d_gap[SEQ_W-1] && d_gap >= {{(SEQ_W - LEN_W) {1'b0}}, d_len};
  wire d_ours = res_desc_reg[M_SESSION+:SID_W] == session_reg &&
      res_desc_reg[M_GEN+:GEN_W] == gen[session_reg*GEN_W+:GEN_W];
  wire d_found = res_hit_reg && d_ours && d_within && !d_below;

  // Where a range goes on. A found segment that starts below the requested sequence is
  // marked unless the request is at snd_una, because the range before ended inside it and
  // sent it whole. A read that finds nothing answers at snd_una when an ACK has passed the
  // sequence, and at the sequence otherwise.
  wire [SEQ_W-1:0] d_ack = ack[session_reg*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] d_una_gap = d_ack - seq_reg;
  wire d_at_una = acked[session_reg] && (d_una_gap == {SEQ_W{1'b0}});
  wire d_una_above = acked[session_reg] && !d_una_gap[SEQ_W-1] && !d_at_una;
  wire d_skip = (d_off != {SEQ_W{1'b0}}) && !d_at_una;
  wire [SEQ_W-1:0] d_resume = d_una_above ? d_ack : seq_reg;

  // An ACK covering the segment or a release, from the decision on, makes the answer stale
  wire [SEQ_W-1:0] s_seq = state_reg == R_DEC ? d_seq : seg_seq_reg;
  wire [LEN_W-1:0] s_len = state_reg == R_DEC ? d_len : seg_len_reg;
  wire [SEQ_W-1:0] s_gap = rbu_seq - s_seq;
  wire s_event = rbu_valid && rbu_session == session_reg && (rbu_op == RBU_RELEASE ||
      (rbu_op == RBU_ACK && !s_gap[SEQ_W-1] && s_gap >= {{(SEQ_W - LEN_W) {1'b0}}, s_len}));

  // A segment that commits after the hint's first read starts above every sequence held by older
  // segments of its generation. So a commit only spoils a hint that did not find its sequence
  // inside a segment of the session's current generation.
  wire [SEQ_W-1:0] h_off = hint_seq_reg - hint_desc_reg[M_SEQ+:SEQ_W];
  wire hint_keep = hint_hit_reg && hint_desc_reg[M_SESSION+:SID_W] == hint_session_reg &&
      hint_desc_reg[M_GEN+:GEN_W] == gen[hint_session_reg*GEN_W+:GEN_W] &&
      h_off < {{(SEQ_W - LEN_W) {1'b0}}, hint_desc_reg[M_LEN+:LEN_W]};

  wire more = wsel_reg ? left_reg > {{(WCNT_W - 1) {1'b0}}, 1'b1} :
      left_reg > {{(WCNT_W - 2) {1'b0}}, 2'd2};
  wire last_word = left_reg == {{(WCNT_W - 1) {1'b0}}, 1'b1};
  wire [WCNT_W-1:0] d_words = {1'b0, d_len[LEN_W-1:5]} + {{(WCNT_W - 1) {1'b0}}, |d_len[4:0]};
  wire d_one_word = d_words == {{(WCNT_W - 1) {1'b0}}, 1'b1};
  wire d_first_now = d_found && !cell_busy && out_level == 2'd0 && !issue_d1_reg;

  always @* begin
    state_next         = state_reg;
    epoch_next         = epoch_reg;
    session_next       = session_reg;
    seq_next           = seq_reg;
    res_hit_next       = res_hit_reg;
    res_cell_next      = res_cell_reg;
    res_desc_next      = res_desc_reg;
    pin_next           = pin_reg;
    stale_next         = stale_reg;
    watch_next         = watch_reg;
    seg_seq_next       = seg_seq_reg;
    seg_len_next       = seg_len_reg;
    seg_head_next      = seg_head_reg;
    rsp_valid_next     = 1'b0;
    rsp_found_next     = rsp_found_reg;
    rsp_skip_next      = rsp_skip_reg;
    rsp_sum_next       = rsp_sum_reg;
    cell_next          = cell_reg;
    wsel_next          = wsel_reg;
    left_next          = left_reg;
    nxt_next           = nxt_reg;
    nxt_ok_next        = nxt_ok_reg;
    nxt_wait_next      = 1'b0;
    issue_d1_next      = 1'b0;
    issue_last_d1_next = 1'b0;
    next_req           = 1'b0;
    cell_issue         = 1'b0;
    own_issue          = 1'b0;

    case (state_reg)
      R_IDLE: begin
        if (take) begin
          epoch_next   = epoch_reg + 1'b1;
          session_next = rr_req_session;
          seq_next     = rr_req_seq;
          stale_next   = 1'b0;
          watch_next   = 1'b0;
          state_next   = R_HINT;
          // The lookup starts in the request's cycle unless a hint for it already runs
          if (!hint_match) begin
            own_issue  = 1'b1;
            state_next = R_WAIT;
          end
        end
      end

      R_LOOK: begin
        own_issue  = 1'b1;
        state_next   = R_WAIT;
      end

      R_WAIT: begin
        if (own_out) begin
          res_hit_next  = lk_out_hit;
          res_cell_next = lk_out_cell;
          res_desc_next = meta_rdata;
          state_next    = R_DEC;
        end
      end

      R_HINT: begin
        if (hint_state_reg == H_DONE && hint_dirty_reg && !hint_keep) begin
          state_next = R_LOOK;
        end else if (hint_state_reg == H_DONE) begin
          res_hit_next  = hint_hit_reg;
          res_cell_next = hint_cell_reg;
          res_desc_next = hint_desc_reg;
          state_next    = R_DEC;
        end else if (hint_state_reg == H_NONE) begin
          state_next = R_LOOK;
        end
      end

      R_DEC: begin
        rsp_valid_next = 1'b1;
        rsp_found_next = d_found;
        rsp_skip_next  = d_found && d_skip;
        seg_seq_next   = d_found ? d_seq : d_resume;
        seg_len_next   = d_found ? d_len : {LEN_W{1'b0}};
        rsp_sum_next   = res_desc_reg[M_SUM+:16];
        if (d_found) begin
          pin_next      = 1'b1;
          seg_head_next = res_cell_reg;
          stale_next    = s_event;
          watch_next    = 1'b1;
          cell_next     = res_cell_reg;
          wsel_next     = 1'b0;
          left_next     = d_words;
          nxt_next      = res_desc_reg[M_NEXT+:CID_W];
          nxt_ok_next   = 1'b1;
          state_next    = R_DATA;
          // First word read in the answer's cycle, so that the builder can offer a cycle sooner
          if (d_first_now) begin
            cell_issue         = 1'b1;
            issue_d1_next      = 1'b1;
            issue_last_d1_next = d_one_word;
            left_next          = d_words - 1'b1;
            wsel_next          = 1'b1;
            pin_next           = !d_one_word;
          end
        end else begin
          state_next = R_IDLE;
        end
      end

      R_DATA: begin
        // Fetch the next cell pointer while the current cell streams
        if (nxt_wait_reg) begin
          nxt_next    = meta_rdata[M_NEXT+:CID_W];
          nxt_ok_next = 1'b1;
        end else if (!nxt_ok_reg && more) begin
          next_req = 1'b1;
          if (next_grant) begin
            nxt_wait_next = 1'b1;
          end
        end

        if (left_reg != {WCNT_W{1'b0}} && !cell_busy &&
            ({1'b0, out_level} + {2'b00, issue_d1_reg}) < 3'd2 &&
            (!wsel_reg || last_word || nxt_ok_reg)) begin
          cell_issue         = 1'b1;
          issue_d1_next      = 1'b1;
          issue_last_d1_next = last_word;
          left_next          = left_reg - 1'b1;
          if (last_word) begin
            pin_next = 1'b0;
          end
          if (!wsel_reg) begin
            wsel_next = 1'b1;
          end else begin
            wsel_next   = 1'b0;
            cell_next   = nxt_reg;
            nxt_ok_next = 1'b0;
          end
        end

        if (left_reg == {WCNT_W{1'b0}} && !issue_d1_reg && out_level == 2'd0) begin
          state_next = R_IDLE;
        end
      end

      R_DRAIN: begin
        state_next = R_IDLE;
      end

      default: begin
        state_next = R_IDLE;
      end
    endcase

    // Stale watch goes on after the last word or an abort, until the next request
    if (watch_reg && s_event && state_reg != R_DEC && !take) begin
      stale_next = 1'b1;
    end

    // An abort drops the read, the words still queued and the pin
    if (rr_abort && state_reg != R_IDLE && state_reg != R_DRAIN) begin
      state_next     = R_DRAIN;
      pin_next       = 1'b0;
      cell_issue     = 1'b0;
      issue_d1_next  = 1'b0;
      next_req       = 1'b0;
      nxt_wait_next  = 1'b0;
      rsp_valid_next = 1'b0;
    end
  end

  // Lookup hint: taken when the reader leaves the index ports free and waits on no earlier hint.
  // A commit of its session from its first read on marks it, because it may miss that segment.
  // A hint for the session and sequence of the current unmarked one is dropped, because
  // starting it again would only delay the same answer (the ACK hint and the scheduler's
  // hint of a head that the ACK moved to snd_una name the same lookup).
  wire hint_held = state_reg == R_HINT || (take && hint_match);
  wire hint_same = hint_state_reg != H_NONE && !hint_dirty_reg && hint_session_reg == lk_session &&
      hint_seq_reg == lk_seq;
  wire hint_issue = lk_valid && !own_issue && !hint_held && !hint_same;

  assign lk_req_valid   = own_issue || hint_issue;

  // Every cycle that may issue a lookup, from state and valids alone, so that the index can
  // give its port to an operation without waiting for the hint's sequence compares
  assign lk_busy = (state_reg == R_IDLE && rr_req_valid) || state_reg == R_LOOK || lk_maybe;
  assign lk_req_tag     = own_issue ? {1'b0, epoch_next} : {1'b1, hint_epoch_reg + 1'b1};
  assign lk_req_session = own_issue ? session_next : lk_session;
  assign lk_req_key     = own_issue ? seq_next[KEY_W-1:0] : lk_seq[KEY_W-1:0];

  always @* begin
    hint_state_next   = hint_state_reg;
    hint_epoch_next   = hint_epoch_reg;
    hint_session_next = hint_session_reg;
    hint_seq_next     = hint_seq_reg;
    hint_hit_next     = hint_hit_reg;
    hint_cell_next    = hint_cell_reg;
    hint_desc_next    = hint_desc_reg;
    hint_dirty_next   = hint_dirty_reg;

    if (hint_state_reg == H_BUSY && hint_out) begin
      hint_state_next = H_DONE;
      hint_hit_next   = lk_out_hit;
      hint_cell_next  = lk_out_cell;
      hint_desc_next  = meta_rdata;
    end

    if (commit_done && commit_session == hint_session_reg) begin
      hint_dirty_next = 1'b1;
    end

    if (hint_issue) begin
      hint_state_next   = H_BUSY;
      hint_epoch_next   = hint_epoch_reg + 1'b1;
      hint_session_next = lk_session;
      hint_seq_next     = lk_seq;
      hint_dirty_next   = commit_done && commit_session == lk_session;
    end
  end

  // Data queue
  otoe_rtx_fifo #(
      .WIDTH(WORD256_W + 1),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(issue_d1_reg),
      .s_ready(out_in_ready),
      .s_data ({issue_last_d1_reg, cell_rdata}),
      .m_valid(out_valid),
      .m_ready(rr_data_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign rr_data_valid = out_valid && !flush;
  assign rr_data       = out_data[WORD256_W-1:0];
  assign rr_data_last  = out_data[WORD256_W];
  assign rr_rsp_valid  = rsp_valid_reg;
  assign rr_rsp_found  = rsp_found_reg;
  assign rr_rsp_skip   = rsp_skip_reg;
  assign rr_rsp_seq    = seg_seq_reg;
  assign rr_rsp_len    = seg_len_reg;
  assign rr_rsp_sum    = rsp_sum_reg;
  assign rr_stale      = stale_reg;

  always @(posedge clk) begin
    session_reg       <= session_next;
    seq_reg           <= seq_next;
    res_hit_reg       <= res_hit_next;
    res_cell_reg      <= res_cell_next;
    res_desc_reg      <= res_desc_next;
    hint_session_reg  <= hint_session_next;
    hint_seq_reg      <= hint_seq_next;
    hint_hit_reg      <= hint_hit_next;
    hint_cell_reg     <= hint_cell_next;
    hint_desc_reg     <= hint_desc_next;
    seg_seq_reg       <= seg_seq_next;
    seg_len_reg       <= seg_len_next;
    seg_head_reg      <= seg_head_next;
    rsp_sum_reg       <= rsp_sum_next;
    cell_reg          <= cell_next;
    wsel_reg          <= wsel_next;
    left_reg          <= left_next;
    nxt_reg           <= nxt_next;
    nxt_ok_reg        <= nxt_ok_next;
    issue_last_d1_reg <= issue_last_d1_next;

    if (rst) begin
      state_reg      <= R_IDLE;
      epoch_reg      <= {EPOCH_W{1'b0}};
      hint_state_reg <= H_NONE;
      hint_dirty_reg <= 1'b0;
      hint_epoch_reg <= {EPOCH_W{1'b0}};
      pin_reg        <= 1'b0;
      stale_reg      <= 1'b0;
      watch_reg      <= 1'b0;
      rsp_valid_reg  <= 1'b0;
      rsp_found_reg  <= 1'b0;
      rsp_skip_reg   <= 1'b0;
      nxt_wait_reg   <= 1'b0;
      issue_d1_reg   <= 1'b0;
    end else begin
      state_reg      <= state_next;
      epoch_reg      <= epoch_next;
      hint_state_reg <= hint_state_next;
      hint_dirty_reg <= hint_dirty_next;
      hint_epoch_reg <= hint_epoch_next;
      pin_reg        <= pin_next;
      stale_reg      <= stale_next;
      watch_reg      <= watch_next;
      rsp_valid_reg  <= rsp_valid_next;
      rsp_found_reg  <= rsp_found_next;
      rsp_skip_reg   <= rsp_skip_next;
      nxt_wait_reg   <= nxt_wait_next;
      issue_d1_reg   <= issue_d1_next;
    end
  end

endmodule
