// Builder beat stream checker, bound into otoe_tx_stream
module otoe_tx_stream_chk (
    input logic        clk,
    input logic        rst,
    input logic        take,
    input logic        take_lead,
    input logic        abort,
    input logic        take_drain,
    input logic        st_drain,
    input logic        beat_xfer,
    input logic        beat_last,
    input logic        drain_end,
    input logic        take_raw,
    input logic        take_rtx,
    input logic [15:0] take_frame_len,
    input logic [15:0] take_pay_len,
    input logic        rr_open,
    input logic        drop,
    input logic [ 3:0] drop_words,
    input logic        stream_active,
    input logic        last_fire,
    input logic        rr_data_valid,
    input logic        rr_data_ready,
    input logic        hd_valid,
    input logic        hd_ready,
    input logic        bf_beat_valid,
    input logic        bf_beat_ready,
    input logic [63:0] bf_beat_data,
    input logic [ 7:0] bf_beat_keep,
    input logic        bf_beat_last,
    input logic [ 3:0] fifo_cnt,
    input logic        fifo_pop
);

  localparam int FIFO_DEPTH = 8;

  // The frame as it was taken
  logic in_frame;
  logic frame_rtx;
  int frame_beats;
  int source_beats;
  int source_words;
  logic [7:0] last_keep;

  // Beats sent and payload taken so far
  int beats_sent;
  int host_taken;
  int words_taken;

  wire out_xfer = bf_beat_valid && bf_beat_ready;
  wire host_take = hd_valid && hd_ready;
  wire [15:0] source_len = take_raw ? take_frame_len : take_pay_len;
  wire [2:0] last_lanes = 3'(take_frame_len - 16'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame    <= 1'b0;
      beats_sent  <= 0;
      host_taken  <= 0;
      words_taken <= 0;
    end else begin
      if (beat_xfer) beats_sent <= beats_sent + 1;
      if (host_take) host_taken <= host_taken + 1;
      if (fifo_pop) words_taken <= words_taken + 1;
      if (beat_xfer && beat_last) in_frame <= 1'b0;
      if (take) begin
        in_frame     <= 1'b1;
        frame_rtx    <= take_rtx;
        frame_beats  <= (int'(take_frame_len) + 7) / 8;
        source_beats <= (int'(source_len) + 7) / 8;
        source_words <= (int'(take_pay_len) + 31) / 32;
        last_keep    <= 8'((9'd1 << (int'(last_lanes) + 1)) - 9'd1);
        beats_sent   <= int'(take_lead);
        host_taken   <= 0;
        words_taken  <= 0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Takes only when the stream is free
  a_take_free: assert property (take |-> !stream_active || last_fire || drain_end);

  // A drained message is never offered, and it is taken as a raw frame of its payload
  a_drain_quiet: assert property (st_drain |-> !bf_beat_valid);
  a_drain_raw: assert property (take_drain |-> take && take_raw && !take_rtx);
  a_drain_no_fire: assert property (st_drain |-> !last_fire);
  a_beat_offered: assert property (out_xfer |-> beat_xfer && !st_drain);

  // Beat count and last keep from the frame length
  a_beat_in_frame: assert property (beat_xfer |-> in_frame);
  a_last_at_length: assert property (beat_xfer |-> beat_last == (beats_sent + 1 == frame_beats));
  a_last_keep: assert property (out_xfer && bf_beat_last |-> bf_beat_keep == last_keep);

  // Every payload beat or word of the frame taken, and no more
  a_host_beats: assert property (host_take |-> in_frame && !frame_rtx);
  a_host_count: assert property (beat_xfer && beat_last && !frame_rtx |->
                                 host_taken + int'(host_take) == source_beats);
  a_word_count: assert property (beat_xfer && beat_last && frame_rtx |->
                                 words_taken + int'(fifo_pop) == source_words);

  // A waiting beat holds, unless its frame is withdrawn before its first beat
  a_beat_hold: assert property (bf_beat_valid && !bf_beat_ready && !abort |=>
                                bf_beat_valid && $stable(bf_beat_data) && $stable(bf_beat_keep) &&
                                $stable(bf_beat_last));

  // Word FIFO
  a_word_open: assert property (rr_data_ready |-> rr_open);
  a_fifo_bound: assert property (int'(fifo_cnt) <= FIFO_DEPTH);
  a_fifo_room: assert property (rr_data_valid && rr_data_ready |-> int'(fifo_cnt) < FIFO_DEPTH);
  a_fifo_pop: assert property (fifo_pop |-> fifo_cnt != 4'd0);
  a_drop_held: assert property (drop |-> int'(drop_words) + int'(fifo_pop) <= int'(fifo_cnt));

endmodule
