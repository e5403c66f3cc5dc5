// Beat stream of the frame builder.
// A taken frame is played out from its prepared header, and its payload is
// merged in from host beats or from retransmission words with a 2- or 6-byte
// rotate. Retransmission words wait in a small FIFO, four beats to a word.
// The words of a prepared frame that is dropped before it is taken are taken
// back off the FIFO. A raw host frame passes through unchanged. A dropped host
// message is drained: its payload beats are pulled and thrown away without
// being offered.
module otoe_tx_stream #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    take,
    take_lead,
    take_drain,
    take_session,
    take_raw,
    take_rtx,
    take_frame_len,
    take_pay_len,
    take_pay_off,
    take_hdr,
    abort,
    rr_open,
    drop,
    drop_words,
    stream_free,
    stream_active,
    stream_first,
    stream_session,
    stream_raw,
    last_fire,
    drain_end,
    rr_data_valid,
    rr_data_ready,
    rr_data,
    hd_valid,
    hd_ready,
    hd_data,
    bf_beat_valid,
    bf_beat_ready,
    bf_beat_data,
    bf_beat_keep,
    bf_beat_last
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);
  localparam HDR_BYTES = 80;
  localparam HDR_W = HDR_BYTES * 8;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam FIFO_CNT_W = 4;
  localparam BEAT_W = LEN_W - 3;

  input wire clk;
  input wire rst;

  // Frame taken by the output stage, with its first beat already loaded when take_lead is set
  input wire take;
  input wire take_lead;
  input wire take_drain;
  input wire [SID_W-1:0] take_session;
  input wire take_raw;
  input wire take_rtx;
  input wire [LEN_W-1:0] take_frame_len;
  input wire [LEN_W-1:0] take_pay_len;
  input wire [6:0] take_pay_off;
  input wire [HDR_W-1:0] take_hdr;

  // Frame withdrawn before its first beat, which has taken nothing from its sources
  input wire abort;

  // Read of the prepared frame
  input wire rr_open;
  input wire drop;
  input wire [FIFO_CNT_W-1:0] drop_words;
  output wire stream_free;
  output wire stream_active;
  output wire stream_first;
  output wire [SID_W-1:0] stream_session;
  output wire stream_raw;
  output wire last_fire;
  output wire drain_end;

  // Payload sources
  input wire rr_data_valid;
  output wire rr_data_ready;
  input wire [WORD256_W-1:0] rr_data;
  input wire hd_valid;
  output wire hd_ready;
  input wire [63:0] hd_data;

  // Beats
  output wire bf_beat_valid;
  input wire bf_beat_ready;
  output wire [63:0] bf_beat_data;
  output wire [7:0] bf_beat_keep;
  output wire bf_beat_last;

  // Retransmission words
  reg [WORD256_W-1:0] fifo_mem_reg[0:FIFO_DEPTH-1];
  reg [WORD256_W-1:0] fifo_mem_next[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr_reg;
  reg [FIFO_PTR_W-1:0] fifo_wr_next;
  reg [FIFO_PTR_W-1:0] fifo_rd_reg;
  reg [FIFO_PTR_W-1:0] fifo_rd_next;
  reg [FIFO_CNT_W-1:0] fifo_cnt_reg;
  reg [FIFO_CNT_W-1:0] fifo_cnt_next;

  // Stream state
  reg st_active_reg;
  reg st_active_next;
  reg [BEAT_W-1:0] st_beat_reg;
  reg [BEAT_W-1:0] st_beat_next;
  reg [BEAT_W-1:0] st_last_reg;
  reg [BEAT_W-1:0] st_last_next;
  reg [7:0] st_keep_reg;
  reg [7:0] st_keep_next;
  reg [3:0] st_mix_reg;
  reg [3:0] st_mix_next;
  reg st_rot6_reg;
  reg st_rot6_next;
  reg [BEAT_W-1:0] st_left_reg;
  reg [BEAT_W-1:0] st_left_next;
  reg st_raw_reg;
  reg st_raw_next;
  reg st_drain_reg;
  reg st_drain_next;
  reg st_rtx_reg;
  reg st_rtx_next;
  reg st_pay_reg;
  reg st_pay_next;
  reg [SID_W-1:0] st_session_reg;
  reg [SID_W-1:0] st_session_next;
  reg [HDR_W-1:0] st_hdr_reg;
  reg [HDR_W-1:0] st_hdr_next;
  reg [63:0] st_prev_reg;
  reg [63:0] st_prev_next;
  reg [1:0] st_idx_reg;
  reg [1:0] st_idx_next;

  // Current beat
  reg need_src;
  reg src_valid;
  reg [63:0] src_data;
  reg [63:0] hdr_beat;
  reg [63:0] beat_raw;
  reg [63:0] keep_mask;
  reg beat_valid;
  reg beat_last;
  reg [7:0] beat_keep;
  wire beat_xfer = beat_valid && (bf_beat_ready || st_drain_reg);
  wire fifo_push = rr_data_valid && rr_data_ready && !drop;
  wire fifo_pop = beat_xfer && st_rtx_reg && need_src &&
      (st_idx_reg == 2'd3 || st_left_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});

  integer i;

  always @* begin
    need_src = 1'b0;
    if (st_raw_reg) begin
      need_src = 1'b1;
    end else if (st_pay_reg && st_beat_reg >= {{(BEAT_W - 4) {1'b0}}, st_mix_reg} &&
                 st_left_reg != {BEAT_W{1'b0}}) begin
      need_src = 1'b1;
    end

    if (st_rtx_reg) begin
      src_valid = fifo_cnt_reg != {FIFO_CNT_W{1'b0}};
      src_data  = fifo_mem_reg[fifo_rd_reg][64*st_idx_reg+:64];
    end else begin
      src_valid = hd_valid;
      src_data  = hd_data;
    end
    if (!need_src) begin
      src_data = 64'd0;
    end

    hdr_beat = 64'd0;
    for (i = 0; i < HDR_BYTES / 8; i = i + 1) begin
      if (st_beat_reg == i[BEAT_W-1:0]) begin
        hdr_beat = st_hdr_reg[64*i+:64];
      end
    end

    // Payload rotate
    if (st_raw_reg) begin
      beat_raw = src_data;
    end else if (!st_pay_reg || st_beat_reg < {{(BEAT_W - 4) {1'b0}}, st_mix_reg}) begin
      beat_raw = hdr_beat;
    end else if (st_beat_reg == {{(BEAT_W - 4) {1'b0}}, st_mix_reg}) begin
      beat_raw = st_rot6_reg ? {src_data[15:0], hdr_beat[47:0]} : {src_data[47:0], hdr_beat[15:0]};
    end else begin
      beat_raw = st_rot6_reg ? {src_data[15:0], st_prev_reg[63:16]} : {src_data[47:0], st_prev_reg[63:48]};
    end

    beat_last = st_beat_reg == st_last_reg;
    beat_keep = beat_last ? st_keep_reg : 8'hff;
    for (i = 0; i < 8; i = i + 1) begin
      keep_mask[8*i+:8] = {8{beat_keep[i]}};
    end
    beat_valid = st_active_reg && (!need_src || src_valid);
  end

  // Word FIFO
  always @* begin
    fifo_wr_next  = fifo_wr_reg;
    fifo_rd_next  = fifo_rd_reg;
    fifo_cnt_next = fifo_cnt_reg;
    for (i = 0; i < FIFO_DEPTH; i = i + 1) begin
      fifo_mem_next[i] = fifo_mem_reg[i];
    end

    if (fifo_push) begin
      fifo_mem_next[fifo_wr_reg] = rr_data;
      fifo_wr_next               = fifo_wr_reg + 1'b1;
    end
    if (fifo_pop) begin
      fifo_rd_next = fifo_rd_reg + 1'b1;
    end
    if (fifo_push && !fifo_pop) begin
      fifo_cnt_next = fifo_cnt_reg + 1'b1;
    end else if (!fifo_push && fifo_pop) begin
      fifo_cnt_next = fifo_cnt_reg - 1'b1;
    end

    // Dropped words are the newest in the FIFO, behind those of the frame
    // that may still stream
    if (drop) begin
      fifo_wr_next  = fifo_wr_reg - drop_words[FIFO_PTR_W-1:0];
      fifo_cnt_next = fifo_cnt_reg - drop_words - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // Stream
  // The lane bits of these byte counts are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEN_W-1:0] take_frame_end;
  reg [LEN_W-1:0] take_src_len;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    st_active_next  = st_active_reg;
    st_beat_next    = st_beat_reg;
    st_last_next    = st_last_reg;
    st_keep_next    = st_keep_reg;
    st_mix_next     = st_mix_reg;
    st_rot6_next    = st_rot6_reg;
    st_left_next    = st_left_reg;
    st_raw_next     = st_raw_reg;
    st_drain_next   = st_drain_reg;
    st_rtx_next     = st_rtx_reg;
    st_pay_next     = st_pay_reg;
    st_session_next = st_session_reg;
    st_hdr_next     = st_hdr_reg;
    st_prev_next    = st_prev_reg;
    st_idx_next     = st_idx_reg;

    take_frame_end  = take_frame_len - 16'd1;
    take_src_len    = (take_raw ? take_frame_len : take_pay_len) + 16'd7;

    if (beat_xfer) begin
      st_beat_next = st_beat_reg + 1'b1;
      if (need_src) begin
        st_prev_next = src_data;
        st_left_next = st_left_reg - 1'b1;
        if (st_rtx_reg) begin
          st_idx_next = fifo_pop ? 2'd0 : st_idx_reg + 1'b1;
        end
      end
      if (beat_last) begin
        st_active_next = 1'b0;
      end
    end

    if (abort) begin
      st_active_next = 1'b0;
    end

    if (take) begin
      st_active_next  = 1'b1;
      st_beat_next    = {{(BEAT_W - 1) {1'b0}}, take_lead};
      st_last_next    = take_frame_end[LEN_W-1:3];
      st_keep_next    = (take_frame_len[2:0] == 3'd0) ? 8'hff : ~(8'hff << take_frame_len[2:0]);
      st_mix_next     = take_pay_off[6:3];
      st_rot6_next    = take_pay_off[2:0] == 3'd6;
      st_left_next    = take_src_len[LEN_W-1:3];
      st_raw_next     = take_raw;
      st_drain_next   = take_drain;
      st_rtx_next     = take_rtx;
      st_pay_next     = take_pay_len != {LEN_W{1'b0}};
      st_session_next = take_session;
      st_hdr_next     = take_hdr;
      st_idx_next     = 2'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fifo_wr_reg   <= {FIFO_PTR_W{1'b0}};
      fifo_rd_reg   <= {FIFO_PTR_W{1'b0}};
      fifo_cnt_reg  <= {FIFO_CNT_W{1'b0}};
      st_active_reg <= 1'b0;
      st_drain_reg  <= 1'b0;
    end else begin
      fifo_wr_reg   <= fifo_wr_next;
      fifo_rd_reg   <= fifo_rd_next;
      fifo_cnt_reg  <= fifo_cnt_next;
      st_active_reg <= st_active_next;
      st_drain_reg  <= st_drain_next;
    end
  end

  // Datapath registers, qualified by the control state above
  always @(posedge clk) begin
    for (i = 0; i < FIFO_DEPTH; i = i + 1) begin
      fifo_mem_reg[i] <= fifo_mem_next[i];
    end
    st_beat_reg    <= st_beat_next;
    st_last_reg    <= st_last_next;
    st_keep_reg    <= st_keep_next;
    st_mix_reg     <= st_mix_next;
    st_rot6_reg    <= st_rot6_next;
    st_left_reg    <= st_left_next;
    st_raw_reg     <= st_raw_next;
    st_rtx_reg     <= st_rtx_next;
    st_pay_reg     <= st_pay_next;
    st_session_reg <= st_session_next;
    st_hdr_reg     <= st_hdr_next;
    st_prev_reg    <= st_prev_next;
    st_idx_reg     <= st_idx_next;
  end

  // The next frame can be taken in the cycle the last beat of this one transfers
  assign stream_free = !st_active_reg || (beat_xfer && beat_last);
  assign stream_active = st_active_reg;
  assign stream_first = st_active_reg && !st_drain_reg && st_beat_reg == {BEAT_W{1'b0}};
  assign stream_session = st_session_reg;
  assign stream_raw = st_raw_reg;
  assign last_fire = beat_xfer && beat_last && !st_drain_reg;
  assign drain_end = beat_xfer && beat_last && st_drain_reg;

  assign rr_data_ready = rr_open && (fifo_cnt_reg != FIFO_DEPTH[FIFO_CNT_W-1:0]);
  assign hd_ready = st_active_reg && !st_rtx_reg && need_src && (bf_beat_ready || st_drain_reg);

  assign bf_beat_valid = beat_valid && !st_drain_reg;
  assign bf_beat_data = beat_raw & keep_mask;
  assign bf_beat_keep = beat_keep;
  assign bf_beat_last = beat_last;

endmodule
