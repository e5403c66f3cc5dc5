// Payload fetch, send staging and message output of the host DMA
//
// A granted SEND or a RAW entry reserves its words in the staging ring, its
// payload is read with bursts of up to 32 beats, shifted to byte 0, summed and
// packed into 256-bit words. Messages are offered to the builder in the order
// they were fetched, and only once fully staged, so a taken message never
// underruns. Fill and drain share the one-port staging RAM at one access each
// per four beats, with the drain read first.
module otoe_dma_send #(
    parameter SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    input  wire        fj_valid,
    output wire        fj_ready,
    input  wire        fj_raw,
    input  wire [ 7:0] fj_session,
    input  wire [15:0] fj_len,
    input  wire [15:0] fj_tag,
    input  wire [63:0] fj_addr,

    output wire        ar_valid,
    input  wire        ar_ready,
    output wire [63:0] ar_addr,
    output wire [ 7:0] ar_len,
    output wire        ar_busy,
    output wire        ar_start,
    output wire        ar_burst,

    input  wire        r_valid,
    input  wire [63:0] r_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 only tells DECERR from SLVERR
    input  wire [ 1:0] r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        r_last,
    output wire        r_stall,

    output wire        fc_valid,
    input  wire        fc_ready,
    output wire [63:0] fc_data,

    output wire                        hm_valid,
    input  wire                        hm_ready,
    output wire [$clog2(SESSIONS)-1:0] hm_session,
    output wire [                15:0] hm_len,
    output wire [                15:0] hm_sum,
    output wire                        hm_raw,
    output wire                        hd_valid,
    input  wire                        hd_ready,
    output wire [                63:0] hd_data,
    output wire [                 7:0] hd_keep,
    output wire                        hd_last,

    output wire payload_error,
    output wire axi_error_event,

    output wire                        hrel_valid,
    output wire [$clog2(SESSIONS)-1:0] hrel_session,
    output wire [                15:0] hrel_len,

    input wire [SESSIONS-1:0] sends_dead,

    output wire                        msg_done_valid,
    output wire [$clog2(SESSIONS)-1:0] msg_done_session
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);
  localparam WORDS = 512;
  localparam WORD_W = 9;
  localparam BEATS_W = 12;
  localparam MSGS = 8;
  localparam MAX_BURST = 32;
  localparam MAX_BURSTS = 8;
  // start word, length, in beats, shift, session, raw, tag
  localparam FILL_W = WORD_W + 16 + BEATS_W + 3 + 8 + 1 + 16;
  // start word, length, sum, session, raw, error
  localparam MSG_W = WORD_W + 16 + 16 + 8 + 1 + 1;

  // Fetch start
  wire [11:0] fj_words = {1'b0, fj_len[15:5]} + {11'd0, fj_len[4:0] != 5'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] fj_span = {1'b0, fj_len} + {14'd0, fj_addr[2:0]} + 17'd7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_W-1:0] fj_beats = fj_span[14:3];

  reg [WORD_W:0] used_reg;
  reg [WORD_W:0] used_next;
  reg [WORD_W-1:0] alloc_reg;
  reg [WORD_W-1:0] alloc_next;
  reg [3:0] msg_credit_reg;
  reg [3:0] msg_credit_next;
  reg [3:0] cpl_credit_reg;
  reg [3:0] cpl_credit_next;
  reg gen_active_reg;
  reg gen_active_next;
  reg [63:0] gen_addr_reg;
  reg [63:0] gen_addr_next;
  reg [BEATS_W-1:0] gen_left_reg;
  reg [BEATS_W-1:0] gen_left_next;
  reg ar_valid_reg;
  reg ar_valid_next;
  reg [63:0] ar_addr_reg;
  reg [63:0] ar_addr_next;
  reg [7:0] ar_len_reg;
  reg [7:0] ar_len_next;
  reg [3:0] bursts_reg;
  reg [3:0] bursts_next;

  wire fill_room;
  wire msg_pop;
  wire [WORD_W:0] msg_pop_words;
  wire fc_push;

  wire fetch_start = fj_valid && !gen_active_reg && fill_room
      && ({2'd0, used_reg} + fj_words <= WORDS)
      && (msg_credit_reg != 4'd0) && (cpl_credit_reg != 4'd0);

  wire [9:0] gen_to_4k = 10'd512 - {1'b0, gen_addr_reg[11:3]};
  reg [BEATS_W-1:0] gen_beats;
  always @* begin
    gen_beats = MAX_BURST;
    if (gen_left_reg < gen_beats) begin
      gen_beats = gen_left_reg;
    end
    if ({2'd0, gen_to_4k} < gen_beats) begin
      gen_beats = {2'd0, gen_to_4k};
    end
  end
  wire gen_issue = gen_active_reg && !ar_valid_reg && (bursts_reg != MAX_BURSTS);

  // Payload reads under way, fetch starts and bursts, for the ring reader's share
  reg busy_reg;
  reg start_reg;
  reg burst_reg;
  wire busy_next = ar_valid_next || gen_active_next || (bursts_next != 4'd0);

  always @* begin
    used_next = used_reg;
    alloc_next = alloc_reg;
    msg_credit_next = msg_credit_reg;
    cpl_credit_next = cpl_credit_reg;
    gen_active_next = gen_active_reg;
    gen_addr_next = gen_addr_reg;
    gen_left_next = gen_left_reg;
    ar_valid_next = ar_valid_reg;
    ar_addr_next = ar_addr_reg;
    ar_len_next = ar_len_reg;

    if (ar_valid_reg && ar_ready) begin
      ar_valid_next = 1'b0;
    end
    if (gen_issue) begin
      ar_valid_next = 1'b1;
      ar_addr_next  = gen_addr_reg;
      ar_len_next   = gen_beats[7:0] - 8'd1;
      gen_addr_next = gen_addr_reg + {49'd0, gen_beats, 3'd0};
      gen_left_next = gen_left_reg - gen_beats;
      if (gen_left_reg == gen_beats) begin
        gen_active_next = 1'b0;
      end
    end
    if (fetch_start) begin
      gen_active_next = 1'b1;
      gen_addr_next = {fj_addr[63:3], 3'd0};
      gen_left_next = fj_beats;
      alloc_next = alloc_reg + fj_words[WORD_W-1:0];
    end

    used_next = used_reg + (fetch_start ? fj_words[WORD_W:0] : 10'd0)
        - (msg_pop ? msg_pop_words : 10'd0);
    msg_credit_next = msg_credit_reg - {3'd0, fetch_start} + {3'd0, msg_pop};
    cpl_credit_next = cpl_credit_reg - {3'd0, fetch_start} + {3'd0, fc_valid && fc_ready};
    bursts_next = bursts_reg + {3'd0, gen_issue} - {3'd0, r_valid && r_last};
  end

  always @(posedge clk) begin
    gen_addr_reg <= gen_addr_next;
    gen_left_reg <= gen_left_next;
    ar_addr_reg  <= ar_addr_next;
    ar_len_reg   <= ar_len_next;
    if (rst) begin
      used_reg       <= {(WORD_W + 1) {1'b0}};
      alloc_reg      <= {WORD_W{1'b0}};
      msg_credit_reg <= MSGS[3:0];
      cpl_credit_reg <= MSGS[3:0];
      gen_active_reg <= 1'b0;
      ar_valid_reg   <= 1'b0;
      bursts_reg     <= 4'd0;
      busy_reg       <= 1'b0;
      start_reg      <= 1'b0;
      burst_reg      <= 1'b0;
    end else begin
      used_reg       <= used_next;
      alloc_reg      <= alloc_next;
      msg_credit_reg <= msg_credit_next;
      cpl_credit_reg <= cpl_credit_next;
      gen_active_reg <= gen_active_next;
      ar_valid_reg   <= ar_valid_next;
      bursts_reg     <= bursts_next;
      busy_reg       <= busy_next;
      start_reg      <= fetch_start;
      burst_reg      <= gen_issue;
    end
  end

  assign fj_ready = fetch_start;
  assign ar_busy  = busy_reg;
  assign ar_start = start_reg;
  assign ar_burst = burst_reg;
  assign ar_valid = ar_valid_reg;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = ar_len_reg;

  // Fill jobs in fetch order
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the unit checker, every payload beat has a fill job
  wire              fill_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              fill_pop;
  wire [FILL_W-1:0] fill_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       3:0] fill_count;
  /* verilator lint_on UNUSEDSIGNAL */

  otoe_dma_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(MSGS)
  ) u_fill_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fetch_start),
      .s_ready(fill_room),
      .s_data ({alloc_reg, fj_len, fj_beats, fj_addr[2:0], fj_session, fj_raw, fj_tag}),
      .m_valid(fill_valid),
      .m_ready(fill_pop),
      .m_data (fill_data),
      .count  (fill_count)
  );

  wire [WORD_W-1:0] fill_start = fill_data[FILL_W-1-:WORD_W];
  wire [15:0] fill_len = fill_data[FILL_W-WORD_W-1-:16];
  wire [BEATS_W-1:0] fill_beats = fill_data[FILL_W-WORD_W-17-:BEATS_W];
  wire [2:0] fill_shift = fill_data[25+:3];
  wire [7:0] fill_session = fill_data[17+:8];
  wire fill_raw = fill_data[16];
  wire [15:0] fill_tag = fill_data[15:0];
  wire [BEATS_W-1:0] fill_out_beats = fill_len[14:3] + {11'd0, fill_len[2:0] != 3'd0};

  // Shift to byte 0
  reg [BEATS_W-1:0] in_beat_reg;
  reg [BEATS_W-1:0] in_beat_next;
  reg [BEATS_W-1:0] out_beat_reg;
  reg [BEATS_W-1:0] out_beat_next;
  reg [63:0] prev_reg;
  reg flush_reg;
  reg flush_next;
  reg fill_error_reg;
  reg fill_error_next;
  wire wq_busy;

  wire beat_in = r_valid;
  wire beat_error = r_valid && r_resp[1];
  wire first_in = in_beat_reg == {BEATS_W{1'b0}};
  wire last_in = in_beat_reg == fill_beats - 1'b1;
  wire [5:0] shift_bits = {fill_shift, 3'd0};
  wire [63:0] joined = (r_data << (7'd64 - {1'b0, shift_bits})) | (prev_reg >> shift_bits);
  wire emit = (beat_in && ((fill_shift == 3'd0) || !first_in)) || flush_reg;
  wire [63:0] emit_raw = flush_reg ? (prev_reg >> shift_bits)
      : ((fill_shift == 3'd0) ? r_data : joined);
  wire emit_last = emit && (out_beat_reg == fill_out_beats - 1'b1);
  wire [3:0] last_bytes = {1'b0, fill_len[2:0]};
  reg [63:0] emit_mask;
  integer b;
  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      emit_mask[b*8+:8] = (emit_last && (last_bytes != 4'd0) && (b >= last_bytes)) ? 8'h00 : 8'hFF;
    end
  end
  wire [63:0] emit_data = emit_raw & emit_mask;

  assign fill_pop = emit_last;

  always @* begin
    in_beat_next = in_beat_reg;
    out_beat_next = out_beat_reg;
    flush_next = 1'b0;
    fill_error_next = fill_error_reg || beat_error;
    if (beat_in) begin
      in_beat_next = in_beat_reg + 1'b1;
      if (last_in && (fill_shift != 3'd0) && (fill_out_beats == fill_beats)) begin
        flush_next = 1'b1;
      end
    end
    if (emit) begin
      out_beat_next = out_beat_reg + 1'b1;
    end
    if (emit_last) begin
      in_beat_next = {BEATS_W{1'b0}};
      out_beat_next = {BEATS_W{1'b0}};
      fill_error_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_in) begin
      prev_reg <= r_data;
    end
    if (rst) begin
      in_beat_reg    <= {BEATS_W{1'b0}};
      out_beat_reg   <= {BEATS_W{1'b0}};
      flush_reg      <= 1'b0;
      fill_error_reg <= 1'b0;
    end else begin
      in_beat_reg    <= in_beat_next;
      out_beat_reg   <= out_beat_next;
      flush_reg      <= flush_next;
      fill_error_reg <= fill_error_next;
    end
  end

  assign r_stall = flush_reg || wq_busy;

  // Pack and sum
  reg              e1_valid_reg;
  reg              e1_last_reg;
  reg [      63:0] e1_data_reg;
  reg [       1:0] e1_lane_reg;
  reg [WORD_W-1:0] e1_word_reg;
  reg [ MSG_W-1:0] e1_msg_reg;
  reg [      15:0] e1_tag_reg;
  reg [     191:0] pack_reg;

  always @(posedge clk) begin
    e1_data_reg <= emit_data;
    e1_lane_reg <= out_beat_reg[1:0];
    e1_word_reg <= fill_start + out_beat_reg[WORD_W+1:2];
    e1_last_reg <= emit_last;
    if (emit_last) begin
      e1_msg_reg <= {
        fill_start, fill_len, 16'd0, fill_session, fill_raw, fill_error_reg || beat_error
      };
      e1_tag_reg <= fill_tag;
    end
    if (e1_valid_reg) begin
      case (e1_lane_reg)
        2'd0: pack_reg[63:0] <= e1_data_reg;
        2'd1: pack_reg[127:64] <= e1_data_reg;
        2'd2: pack_reg[191:128] <= e1_data_reg;
        default: ;
      endcase
    end
    if (rst) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= emit;
    end
  end

  reg [255:0] e1_word_data;
  always @* begin
    e1_word_data = {64'd0, pack_reg};
    case (e1_lane_reg)
      2'd0: e1_word_data = {192'd0, e1_data_reg};
      2'd1: e1_word_data = {128'd0, e1_data_reg, pack_reg[63:0]};
      2'd2: e1_word_data = {64'd0, e1_data_reg, pack_reg[127:0]};
      default: e1_word_data = {e1_data_reg, pack_reg};
    endcase
  end
  wire e1_word_done = e1_valid_reg && ((e1_lane_reg == 2'd3) || e1_last_reg);

  // Ones' complement sum of big-endian 16-bit words
  wire [17:0] e1_sum4 = {2'd0, e1_data_reg[7:0], e1_data_reg[15:8]}
      + {2'd0, e1_data_reg[23:16], e1_data_reg[31:24]}
      + {2'd0, e1_data_reg[39:32], e1_data_reg[47:40]}
      + {2'd0, e1_data_reg[55:48], e1_data_reg[63:56]};

  reg e2_valid_reg;
  reg e2_last_reg;
  reg [17:0] e2_sum4_reg;
  reg [MSG_W-1:0] e2_msg_reg;
  reg [15:0] e2_tag_reg;
  reg [31:0] acc_reg;
  reg [31:0] acc_next;
  wire [31:0] e2_total = acc_reg + {14'd0, e2_sum4_reg};

  always @* begin
    acc_next = acc_reg;
    if (e2_valid_reg) begin
      acc_next = e2_last_reg ? 32'd0 : e2_total;
    end
  end

  always @(posedge clk) begin
    e2_sum4_reg <= e1_sum4;
    e2_last_reg <= e1_last_reg;
    if (e1_valid_reg && e1_last_reg) begin
      e2_msg_reg <= e1_msg_reg;
      e2_tag_reg <= e1_tag_reg;
    end
    if (rst) begin
      e2_valid_reg <= 1'b0;
      acc_reg      <= 32'd0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
      acc_reg      <= acc_next;
    end
  end

  reg              e3_valid_reg;
  reg  [     31:0] e3_total_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Its sum field is filled in only at the output
  reg  [MSG_W-1:0] e3_msg_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     15:0] e3_tag_reg;
  wire [     16:0] e3_fold1 = {1'b0, e3_total_reg[15:0]} + {1'b0, e3_total_reg[31:16]};
  wire [     15:0] e3_sum = e3_fold1[15:0] + {15'd0, e3_fold1[16]};

  always @(posedge clk) begin
    if (e2_valid_reg && e2_last_reg) begin
      e3_total_reg <= e2_total;
      e3_msg_reg   <= e2_msg_reg;
      e3_tag_reg   <= e2_tag_reg;
    end
    if (rst) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg && e2_last_reg;
    end
  end

  wire [MSG_W-1:0] done_msg = {e3_msg_reg[MSG_W-1-:WORD_W+16], e3_sum, e3_msg_reg[9:0]};
  wire             done_error = e3_msg_reg[0];
  wire [      7:0] done_session = e3_msg_reg[9:2];
  wire             done_dead = !e3_msg_reg[1] && sends_dead[done_session[SID_W-1:0]];
  wire [      3:0] done_status = done_error ? CPL_DMA_ERROR : done_dead ? CPL_BAD_STATE : CPL_OK;

  assign fc_push = e3_valid_reg;
  assign payload_error = e3_valid_reg && done_error;
  assign axi_error_event = beat_error;

  /* verilator lint_off UNUSEDSIGNAL */
  wire       fc_push_ready;
  wire [3:0] fc_count;
  wire       msg_push_ready;
  wire [3:0] msg_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completion records, room reserved at fetch start
  otoe_dma_fifo #(
      .WIDTH(64),
      .DEPTH(MSGS)
  ) u_cpl (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fc_push),
      .s_ready(fc_push_ready),
      .s_data ({e3_tag_reg, 16'd0, 4'd0, done_status, done_session, 8'd0, RQ_REC_CPL}),
      .m_valid(fc_valid),
      .m_ready(fc_ready),
      .m_data (fc_data),
      .count  (fc_count)
  );

  // Staged messages, room reserved at fetch start
  wire             msg_valid;
  wire [MSG_W-1:0] msg_data;

  otoe_dma_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(MSGS)
  ) u_msgs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(e3_valid_reg),
      .s_ready(msg_push_ready),
      .s_data (done_msg),
      .m_valid(msg_valid),
      .m_ready(msg_pop),
      .m_data (msg_data),
      .count  (msg_count)
  );

  wire [  WORD_W-1:0] msg_start = msg_data[MSG_W-1-:WORD_W];
  wire [        15:0] msg_len = msg_data[MSG_W-WORD_W-1-:16];
  wire [        15:0] msg_sum = msg_data[25:10];
  /* verilator lint_off UNUSEDSIGNAL */
  // A raw entry may name any session byte, and the builder takes the low bits
  wire [         7:0] msg_session = msg_data[9:2];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                msg_raw = msg_data[1];
  wire                msg_error = msg_data[0];
  wire [    WORD_W:0] msg_words = msg_len[14:5] + {9'd0, msg_len[4:0] != 5'd0};
  wire [ BEATS_W-1:0] msg_beats = msg_len[14:3] + {11'd0, msg_len[2:0] != 3'd0};

  // Staging word writes, waiting while the drain reads
  wire                wq_valid;
  wire                wq_pop;
  wire [WORD_W+255:0] wq_data;
  wire [         2:0] wq_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                wq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  otoe_dma_fifo #(
      .WIDTH(WORD_W + 256),
      .DEPTH(4)
  ) u_word_writes (
      .clk    (clk),
      .rst    (rst),
      .s_valid(e1_word_done),
      .s_ready(wq_push_ready),
      .s_data ({e1_word_reg, e1_word_data}),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_data),
      .count  (wq_count)
  );

  // Two beats can still be emitted after the stall is raised
  assign wq_busy = wq_count >= 3'd2;

  // Drain
  reg d_active_reg;
  reg d_active_next;
  reg d_taken_reg;
  reg d_taken_next;
  reg [WORD_W-1:0] d_rd_word_reg;
  reg [WORD_W-1:0] d_rd_word_next;
  reg [WORD_W:0] d_rd_left_reg;
  reg [WORD_W:0] d_rd_left_next;
  reg d_inflight_reg;
  reg [BEATS_W-1:0] d_beat_reg;
  reg [BEATS_W-1:0] d_beat_next;
  reg cur_valid_reg;
  reg cur_valid_next;
  reg [255:0] cur_word_reg;
  reg [255:0] cur_word_next;
  reg nxt_valid_reg;
  reg nxt_valid_next;
  reg [255:0] nxt_word_reg;
  reg [255:0] nxt_word_next;
  wire [255:0] stage_rdata;

  wire d_start = msg_valid && !msg_error && !d_active_reg;
  wire d_skip = msg_valid && msg_error && !d_active_reg;
  wire d_read = d_active_reg && (d_rd_left_reg != {(WORD_W + 1) {1'b0}}) && !nxt_valid_reg
      && !d_inflight_reg;
  wire beat_out = d_taken_reg && cur_valid_reg && hd_ready;
  wire beat_last = d_beat_reg == msg_beats - 1'b1;
  wire cur_done = beat_out && ((d_beat_reg[1:0] == 2'd3) || beat_last);
  wire d_end = beat_out && beat_last;

  assign msg_pop = d_end || d_skip;
  assign msg_pop_words = msg_words;
  assign wq_pop = wq_valid && !d_read;

  always @* begin
    d_active_next = d_active_reg;
    d_taken_next = d_taken_reg;
    d_rd_word_next = d_rd_word_reg;
    d_rd_left_next = d_rd_left_reg;
    d_beat_next = d_beat_reg;
    cur_valid_next = cur_valid_reg;
    cur_word_next = cur_word_reg;
    nxt_valid_next = nxt_valid_reg;
    nxt_word_next = nxt_word_reg;

    if (d_start) begin
      d_active_next = 1'b1;
      d_taken_next = 1'b0;
      d_rd_word_next = msg_start;
      d_rd_left_next = msg_words;
      d_beat_next = {BEATS_W{1'b0}};
    end
    if (hm_valid && hm_ready) begin
      d_taken_next = 1'b1;
    end
    if (d_read) begin
      d_rd_word_next = d_rd_word_reg + 1'b1;
      d_rd_left_next = d_rd_left_reg - 1'b1;
    end
    if (beat_out) begin
      d_beat_next = d_beat_reg + 1'b1;
    end
    if (cur_done) begin
      cur_valid_next = nxt_valid_reg;
      cur_word_next  = nxt_word_reg;
      nxt_valid_next = 1'b0;
    end
    if (d_inflight_reg) begin
      if (!cur_valid_reg || cur_done) begin
        cur_valid_next = 1'b1;
        cur_word_next  = stage_rdata;
      end else begin
        nxt_valid_next = 1'b1;
        nxt_word_next  = stage_rdata;
      end
    end
    if (d_end) begin
      d_active_next = 1'b0;
      d_taken_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    d_rd_word_reg <= d_rd_word_next;
    d_rd_left_reg <= d_rd_left_next;
    d_beat_reg    <= d_beat_next;
    cur_word_reg  <= cur_word_next;
    nxt_word_reg  <= nxt_word_next;
    if (rst) begin
      d_active_reg   <= 1'b0;
      d_taken_reg    <= 1'b0;
      d_inflight_reg <= 1'b0;
      cur_valid_reg  <= 1'b0;
      nxt_valid_reg  <= 1'b0;
    end else begin
      d_active_reg   <= d_active_next;
      d_taken_reg    <= d_taken_next;
      d_inflight_reg <= d_read;
      cur_valid_reg  <= cur_valid_next;
      nxt_valid_reg  <= nxt_valid_next;
    end
  end

  otoe_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(256)
  ) u_staging (
      .clk  (clk),
      .en   (d_read || wq_pop),
      .we   (!d_read),
      .addr (d_read ? d_rd_word_reg : wq_data[256+:WORD_W]),
      .wdata(wq_data[255:0]),
      .rdata(stage_rdata)
  );

  // Message output
  reg [7:0] last_keep;
  always @* begin
    case (msg_len[2:0])
      3'd1: last_keep = 8'h01;
      3'd2: last_keep = 8'h03;
      3'd3: last_keep = 8'h07;
      3'd4: last_keep = 8'h0F;
      3'd5: last_keep = 8'h1F;
      3'd6: last_keep = 8'h3F;
      3'd7: last_keep = 8'h7F;
      default: last_keep = 8'hFF;
    endcase
  end

  assign hm_valid   = d_active_reg && !d_taken_reg && cur_valid_reg;
  assign hm_session = msg_session[SID_W-1:0];
  assign hm_len     = msg_len;
  assign hm_sum     = msg_sum;
  assign hm_raw     = msg_raw;
  assign hd_valid   = d_taken_reg && cur_valid_reg;
  assign hd_data    = cur_word_reg[d_beat_reg[1:0]*64+:64];
  assign hd_keep    = beat_last ? last_keep : 8'hFF;
  assign hd_last    = beat_last;

  // A SEND message has left staging, taken by the builder or dropped on a read error
  assign msg_done_valid = ((hm_valid && hm_ready) || d_skip) && !msg_raw;
  assign msg_done_session = msg_session[SID_W-1:0];

  // Grant of a failed SEND, handed back a cycle after it leaves staging
  reg             hrel_valid_reg;
  reg [SID_W-1:0] hrel_session_reg;
  reg [     15:0] hrel_len_reg;

  always @(posedge clk) begin
    hrel_session_reg <= msg_session[SID_W-1:0];
    hrel_len_reg     <= msg_len;
    if (rst) begin
      hrel_valid_reg <= 1'b0;
    end else begin
      hrel_valid_reg <= d_skip && !msg_raw;
    end
  end

  assign hrel_valid   = hrel_valid_reg;
  assign hrel_session = hrel_session_reg;
  assign hrel_len     = hrel_len_reg;

endmodule
