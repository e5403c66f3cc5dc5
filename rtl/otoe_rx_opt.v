// TCP option parser of rx parse
// Takes the TCP header as aligned words (TCP byte 0 in lane 0 of word 0) and
// walks the option area eight bytes a cycle, one word behind the stream so that
// the length byte of an option starting in lane 7 is at hand. Each lane's kind,
// length and next start are worked out as its word is taken, so the walk itself
// only follows one-hot hops from lane to lane. The option bytes are kept, and the
// values are cut out of them as soon as the walk ends.
module otoe_rx_opt (
    clk,
    rst,
    word_valid,
    word_data,
    word_idx,
    word_last,
    walk_done,
    walk_bad,
    walk_mss_valid,
    walk_mss,
    walk_ws_valid,
    walk_ws,
    walk_sackp,
    walk_ts_valid,
    walk_tsval,
    walk_tsecr,
    walk_sack_count,
    walk_sack,
    walk_words_next
);

  localparam OPT_EOL = 8'd0;
  localparam OPT_NOP = 8'd1;
  localparam OPT_MSS = 8'd2;
  localparam OPT_WS = 8'd3;
  localparam OPT_SACKP = 8'd4;
  localparam OPT_SACK = 8'd5;
  localparam OPT_TS = 8'd8;
  localparam OPT_FIRST = 7'd20;
  localparam CAP_FIRST = 16;
  localparam CAP_BYTES = 48;
  localparam WS_MAX = 8'd14;

  input wire clk;
  input wire rst;
  input wire word_valid;
  input wire [63:0] word_data;
  input wire [7:0] word_idx;
  input wire word_last;
  output wire walk_done;
  output wire walk_bad;
  output wire walk_mss_valid;
  output wire [15:0] walk_mss;
  output wire walk_ws_valid;
  output wire [3:0] walk_ws;
  output wire walk_sackp;
  output wire walk_ts_valid;
  output wire [31:0] walk_tsval;
  output wire [31:0] walk_tsecr;
  output wire [2:0] walk_sack_count;
  output wire [255:0] walk_sack;
  output wire [8*CAP_BYTES-1:0] walk_words_next;

  reg [8*CAP_BYTES-1:0] cap_reg;
  reg [8*CAP_BYTES-1:0] cap_next;
  reg [6:0] hdr_end_reg;
  reg [6:0] hdr_end_next;
  reg pend_reg;
  reg pend_next;
  reg [2:0] pend_idx_reg;
  reg [2:0] pend_idx_next;
  reg pend_final_reg;
  reg pend_final_next;
  reg [63:0] pend_word_reg;
  reg [63:0] pend_word_next;
  reg [8:0] nsp_reg;
  reg [8:0] nsp_next;
  reg stop_reg;
  reg stop_next;
  reg walk_done_reg;
  reg walk_done_next;
  reg bad_reg;
  reg bad_next;
  reg mss_seen_reg;
  reg mss_seen_next;
  reg [5:0] mss_at_reg;
  reg [5:0] mss_at_next;
  reg ws_seen_reg;
  reg ws_seen_next;
  reg [5:0] ws_at_reg;
  reg [5:0] ws_at_next;
  reg sackp_reg;
  reg sackp_next;
  reg ts_seen_reg;
  reg ts_seen_next;
  reg [5:0] ts_at_reg;
  reg [5:0] ts_at_next;
  reg sack_seen_reg;
  reg sack_seen_next;
  reg [5:0] sack_at_reg;
  reg [5:0] sack_at_next;
  reg [2:0] sack_count_reg;
  reg [2:0] sack_count_next;

  // Lane summary: next start, stop, bad, then the kinds we keep
  localparam L_NEXT = 0;
  localparam L_STOP = 9;
  localparam L_BAD = 10;
  localparam L_MSS = 11;
  localparam L_WS = 12;
  localparam L_SACKP = 13;
  localparam L_TS = 14;
  localparam L_SACK = 15;
  localparam L_SACK_N = 16;
  localparam LANE_W = 19;

  function automatic [LANE_W-1:0] lane_info;
    input [6:0] pos;
    input [7:0] kind;
    input [7:0] len;
    input len_ok;
    input [6:0] hdr_end;
    reg [8:0] next;
    reg eol;
    reg nop;
    reg len_err;
    begin
      eol = kind == OPT_EOL;
      nop = kind == OPT_NOP;
      next = nop ? {2'b00, pos} + 9'd1 : {2'b00, pos} + {1'b0, len};
      len_err = !eol && !nop &&
          (!len_ok || (len < 8'd2) || (({2'b00, pos} + {1'b0, len}) > {2'b00, hdr_end}));
      lane_info = {LANE_W{1'b0}};
      lane_info[L_NEXT+:9] = next;
      lane_info[L_STOP] = eol || len_err;
      lane_info[L_BAD] = len_err;
      if (!len_err) begin
        case (kind)
          OPT_MSS: begin
            lane_info[L_BAD] = len != 8'd4;
            lane_info[L_MSS] = len == 8'd4;
          end
          OPT_WS: begin
            lane_info[L_BAD] = len != 8'd3;
            lane_info[L_WS]  = len == 8'd3;
          end
          OPT_SACKP: begin
            lane_info[L_BAD]   = len != 8'd2;
            lane_info[L_SACKP] = len == 8'd2;
          end
          OPT_TS: begin
            lane_info[L_BAD] = len != 8'd10;
            lane_info[L_TS]  = len == 8'd10;
          end
          OPT_SACK: begin
            if ((len[2:0] != 3'd2) || (len < 8'd10) || (len > 8'd34)) begin
              lane_info[L_BAD] = 1'b1;
            end else begin
              lane_info[L_SACK] = 1'b1;
              lane_info[L_SACK_N+:3] = len[5:3];
            end
          end
          default: begin
          end
        endcase
      end
    end
  endfunction

  // Lanes of the word being taken
  reg [7*LANE_W-1:0] pre_info_reg;
  reg [7*LANE_W-1:0] pre_info_next;
  reg [7:0] pre_valid_reg;
  reg [7:0] pre_valid_next;
  reg [7*8-1:0] pre_hop_reg;
  reg [7*8-1:0] pre_hop_next;
  reg [6:0] pre_exit_reg;
  reg [6:0] pre_exit_next;
  reg [6:0] take_pos;
  reg [LANE_W-1:0] take_info;
  reg take_word;

  // Walk of the pending word
  reg step;
  reg [7:0] look;
  reg look_ok;
  reg [6:0] last_pos;
  reg [8*LANE_W-1:0] step_info;
  reg [7:0] start_hot;
  reg [7:0] visit;
  reg [7:0] leave;
  reg hit;
  integer lane;
  integer from;
  integer take_lane;
  integer take_to;

  wire word_first = word_valid && (word_idx == 8'd0);
  wire [3:0] doff = word_data[39:36];
  wire [6:0] word_end = {word_idx[3:0], 3'b000} + 7'd8;

  // Kind, length and next start of each lane but the last, whose length byte comes
  // with the next word
  always @* begin
    take_word = word_valid && (word_idx >= 8'd2) && ({1'b0, word_idx} < 9'd8) &&
        ({word_idx[3:0], 3'b000} < hdr_end_reg);
    pre_info_next = pre_info_reg;
    pre_valid_next = pre_valid_reg;
    pre_hop_next = pre_hop_reg;
    pre_exit_next = pre_exit_reg;
    take_pos = 7'd0;
    take_info = {LANE_W{1'b0}};
    if (take_word) begin
      for (take_lane = 0; take_lane < 8; take_lane = take_lane + 1) begin
        take_pos = {1'b0, word_idx[2:0], take_lane[2:0]};
        pre_valid_next[take_lane] = (take_pos >= OPT_FIRST) && (take_pos < hdr_end_reg);
      end
      for (take_lane = 0; take_lane < 7; take_lane = take_lane + 1) begin
        take_pos = {1'b0, word_idx[2:0], take_lane[2:0]};
        take_info = lane_info(take_pos, word_data[8*take_lane+:8], word_data[8*(take_lane+1)+:8],
                              (take_pos + 7'd1) < hdr_end_reg, hdr_end_reg);
        pre_info_next[LANE_W*take_lane+:LANE_W] = take_info;
        for (take_to = 0; take_to < 8; take_to = take_to + 1) begin
          pre_hop_next[8*take_lane+take_to] = (take_to > take_lane) && !take_info[L_STOP] &&
              (take_info[L_NEXT+:9] == {3'b000, word_idx[2:0], take_to[2:0]}) &&
              pre_valid_next[take_to];
        end
        pre_exit_next[take_lane] = !take_info[L_STOP] && !(|pre_hop_next[8*take_lane+:8]);
      end
    end
  end

  always @* begin
    cap_next = cap_reg;
    hdr_end_next = hdr_end_reg;
    pend_next = pend_reg;
    pend_idx_next = pend_idx_reg;
    pend_final_next = pend_final_reg;
    pend_word_next = pend_word_reg;
    nsp_next = nsp_reg;
    stop_next = stop_reg;
    walk_done_next = walk_done_reg;
    bad_next = bad_reg;
    mss_seen_next = mss_seen_reg;
    mss_at_next = mss_at_reg;
    ws_seen_next = ws_seen_reg;
    ws_at_next = ws_at_reg;
    sackp_next = sackp_reg;
    ts_seen_next = ts_seen_reg;
    ts_at_next = ts_at_reg;
    sack_seen_next = sack_seen_reg;
    sack_at_next = sack_at_reg;
    sack_count_next = sack_count_reg;

    look = word_data[7:0];
    look_ok = word_valid && !pend_final_reg;
    last_pos = {1'b0, pend_idx_reg, 3'd7};
    step_info = {lane_info(last_pos, pend_word_reg[63:56], look,
                           look_ok && ((last_pos + 7'd1) < hdr_end_reg), hdr_end_reg),
                 pre_info_reg};

    // The walk enters the word at most once, where the next start points
    start_hot = 8'd0;
    if (!stop_reg && (nsp_reg[8:3] == {3'b000, pend_idx_reg})) begin
      start_hot[nsp_reg[2:0]] = 1'b1;
    end

    // Lanes reached from the entry through the hops
    visit = 8'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      hit = start_hot[lane];
      for (from = 0; from < lane; from = from + 1) begin
        hit = hit || (visit[from] && pre_hop_reg[8*from+lane]);
      end
      visit[lane] = hit && pre_valid_reg[lane];
    end
    leave = {!step_info[LANE_W*7+L_STOP], pre_exit_reg} & visit;

    // Walk the pending word when its successor arrives or when it is the last
    step = pend_reg && (word_valid || pend_final_reg);
    if (step) begin
      for (lane = 7; lane >= 0; lane = lane - 1) begin
        if (visit[lane]) begin
          if (step_info[LANE_W*lane+L_STOP]) begin
            stop_next = 1'b1;
          end
          if (step_info[LANE_W*lane+L_BAD]) begin
            bad_next = 1'b1;
          end
          if (leave[lane]) begin
            nsp_next = step_info[LANE_W*lane+L_NEXT+:9];
          end
          if (step_info[LANE_W*lane+L_SACKP]) begin
            sackp_next = 1'b1;
          end
          if (step_info[LANE_W*lane+L_MSS] && !mss_seen_reg) begin
            mss_seen_next = 1'b1;
            mss_at_next   = {pend_idx_reg, lane[2:0]};
          end
          if (step_info[LANE_W*lane+L_WS] && !ws_seen_reg) begin
            ws_seen_next = 1'b1;
            ws_at_next   = {pend_idx_reg, lane[2:0]};
          end
          if (step_info[LANE_W*lane+L_TS] && !ts_seen_reg) begin
            ts_seen_next = 1'b1;
            ts_at_next   = {pend_idx_reg, lane[2:0]};
          end
          if (step_info[LANE_W*lane+L_SACK] && !sack_seen_reg) begin
            sack_seen_next  = 1'b1;
            sack_at_next    = {pend_idx_reg, lane[2:0]};
            sack_count_next = step_info[LANE_W*lane+L_SACK_N+:3];
          end
        end
      end
      pend_next = 1'b0;
      if (pend_final_reg) begin
        walk_done_next = 1'b1;
      end
    end

    // Keep option words and queue each for the walk
    if (word_valid && (word_idx >= 8'd2) && (word_idx <= 8'd7)) begin
      cap_next[64*({4'd0, word_idx[2:0]}-7'd2)+:64] = word_data;
    end
    if (take_word && !walk_done_next) begin
      pend_next = 1'b1;
      pend_idx_next = word_idx[2:0];
      pend_word_next = word_data;
      pend_final_next = (word_end >= hdr_end_reg) || word_last;
    end

    // Header too short for its options
    if (word_valid && word_last && !walk_done_next && !pend_next &&
        (word_idx >= 8'd1) && (word_end < hdr_end_reg)) begin
      bad_next = 1'b1;
      walk_done_next = 1'b1;
    end
    if (pend_next && word_last && (word_end < hdr_end_reg) && (word_idx >= 8'd2)) begin
      bad_next = 1'b1;
    end

    // A new header, and the data offset from its second word
    if (word_first) begin
      hdr_end_next = 7'd127;
      pend_next = 1'b0;
      pend_final_next = 1'b0;
      nsp_next = {2'b00, OPT_FIRST};
      stop_next = 1'b0;
      walk_done_next = 1'b0;
      bad_next = 1'b0;
      mss_seen_next = 1'b0;
      ws_seen_next = 1'b0;
      sackp_next = 1'b0;
      ts_seen_next = 1'b0;
      sack_seen_next = 1'b0;
      sack_count_next = 3'd0;
      if (word_last) begin
        bad_next = 1'b1;
        walk_done_next = 1'b1;
      end
    end
    if (word_valid && (word_idx == 8'd1)) begin
      hdr_end_next = {1'b0, doff, 2'b00};
      if (doff <= 4'd5) begin
        walk_done_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hdr_end_reg <= 7'd127;
      pend_reg <= 1'b0;
      pend_final_reg <= 1'b0;
      nsp_reg <= {2'b00, OPT_FIRST};
      stop_reg <= 1'b0;
      walk_done_reg <= 1'b0;
      bad_reg <= 1'b0;
      mss_seen_reg <= 1'b0;
      ws_seen_reg <= 1'b0;
      sackp_reg <= 1'b0;
      ts_seen_reg <= 1'b0;
      sack_seen_reg <= 1'b0;
      sack_count_reg <= 3'd0;
    end else begin
      hdr_end_reg <= hdr_end_next;
      pend_reg <= pend_next;
      pend_final_reg <= pend_final_next;
      nsp_reg <= nsp_next;
      stop_reg <= stop_next;
      walk_done_reg <= walk_done_next;
      bad_reg <= bad_next;
      mss_seen_reg <= mss_seen_next;
      ws_seen_reg <= ws_seen_next;
      sackp_reg <= sackp_next;
      ts_seen_reg <= ts_seen_next;
      sack_seen_reg <= sack_seen_next;
      sack_count_reg <= sack_count_next;
    end
    cap_reg <= cap_next;
    pre_info_reg <= pre_info_next;
    pre_valid_reg <= pre_valid_next;
    pre_hop_reg <= pre_hop_next;
    pre_exit_reg <= pre_exit_next;
    pend_idx_reg <= pend_idx_next;
    pend_word_reg <= pend_word_next;
    mss_at_reg <= mss_at_next;
    ws_at_reg <= ws_at_next;
    ts_at_reg <= ts_at_next;
    sack_at_reg <= sack_at_next;
  end

  // Values cut out of the kept bytes
  wire [15:0] mss_bytes = cap_reg[{mss_at_reg-6'd14, 3'b000}+:16];
  wire [7:0] ws_byte = cap_reg[{ws_at_reg-6'd14, 3'b000}+:8];
  wire [8*CAP_BYTES-1:0] ts_bytes = cap_reg >> {ts_at_reg - CAP_FIRST[5:0], 3'b000};
  wire [8*CAP_BYTES-1:0] sack_bytes = cap_reg >> {sack_at_reg - CAP_FIRST[5:0], 3'b000};

  function automatic [31:0] be32;
    input [8*CAP_BYTES-1:0] bytes;
    input integer first;
    begin
      be32 = {
        bytes[8*first+:8], bytes[8*(first+1)+:8], bytes[8*(first+2)+:8], bytes[8*(first+3)+:8]
      };
    end
  endfunction

  reg [255:0] sack_blocks;
  integer block;
  always @* begin
    for (block = 0; block < 4; block = block + 1) begin
      sack_blocks[64*block+:32] = be32(sack_bytes, 2 + 8 * block);
      sack_blocks[64*block+32+:32] = be32(sack_bytes, 6 + 8 * block);
    end
  end

  assign walk_done = walk_done_reg;
  assign walk_bad = bad_reg;
  assign walk_mss_valid = mss_seen_reg;
  assign walk_mss = {mss_bytes[7:0], mss_bytes[15:8]};
  assign walk_ws_valid = ws_seen_reg;
  assign walk_ws = (ws_byte > WS_MAX) ? WS_MAX[3:0] : ws_byte[3:0];
  assign walk_sackp = sackp_reg;
  assign walk_ts_valid = ts_seen_reg;
  assign walk_tsval = be32(ts_bytes, 2);
  assign walk_tsecr = be32(ts_bytes, 6);
  assign walk_sack_count = sack_seen_reg ? sack_count_reg : 3'd0;
  assign walk_sack = sack_blocks;
  assign walk_words_next = cap_next;

endmodule
