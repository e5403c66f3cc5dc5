// TCP option parser of rx parse
// Takes the TCP header as aligned words (TCP byte 0 in lane 0 of word 0) and
// walks the option area eight bytes a cycle, one word behind the stream so that
// the length byte of an option starting in lane 7 is at hand. The option bytes
// are kept, and the values are cut out of them as soon as the walk ends.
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
    walk_words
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
  output wire [8*CAP_BYTES-1:0] walk_words;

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

  // Walk state for the step below
  reg [8:0] walk_nsp;
  reg walk_stop;
  reg step_bad;
  reg [6:0] pos;
  reg [7:0] kind;
  reg [7:0] len;
  reg len_ok;
  reg opt_start;
  reg step;
  reg [7:0] look;
  reg look_ok;
  integer lane;

  wire word_first = word_valid && (word_idx == 8'd0);
  wire [3:0] doff = word_data[39:36];
  wire [6:0] word_end = {word_idx[3:0], 3'b000} + 7'd8;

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

    walk_nsp = nsp_reg;
    walk_stop = stop_reg;
    step_bad = 1'b0;
    pos = 7'd0;
    kind = 8'd0;
    len = 8'd0;
    len_ok = 1'b0;
    opt_start = 1'b0;
    look = word_data[7:0];
    look_ok = word_valid && !pend_final_reg;

    // Walk the pending word when its successor arrives or when it is the last
    step = pend_reg && (word_valid || pend_final_reg);
    if (step) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        pos  = {1'b0, pend_idx_reg, lane[2:0]};
        kind = pend_word_reg[8*lane+:8];
        if (lane == 7) begin
          len = look;
          len_ok = look_ok && ((pos + 7'd1) < hdr_end_reg);
        end else begin
          len = pend_word_reg[8*(lane+1)+:8];
          len_ok = (pos + 7'd1) < hdr_end_reg;
        end
        opt_start = !walk_stop && (pos >= OPT_FIRST) && (pos < hdr_end_reg) &&
                    (walk_nsp == {2'b00, pos});
        if (opt_start) begin
          if (kind == OPT_EOL) begin
            walk_stop = 1'b1;
          end else if (kind == OPT_NOP) begin
            walk_nsp = {2'b00, pos} + 9'd1;
          end else if (!len_ok || (len < 8'd2) ||
                       (({2'b00, pos} + {1'b0, len}) > {2'b00, hdr_end_reg})) begin
            step_bad  = 1'b1;
            walk_stop = 1'b1;
          end else begin
            walk_nsp = {2'b00, pos} + {1'b0, len};
            case (kind)
              OPT_MSS: begin
                if (len != 8'd4) begin
                  step_bad = 1'b1;
                end else if (!mss_seen_next) begin
                  mss_seen_next = 1'b1;
                  mss_at_next   = pos[5:0];
                end
              end
              OPT_WS: begin
                if (len != 8'd3) begin
                  step_bad = 1'b1;
                end else if (!ws_seen_next) begin
                  ws_seen_next = 1'b1;
                  ws_at_next   = pos[5:0];
                end
              end
              OPT_SACKP: begin
                if (len != 8'd2) begin
                  step_bad = 1'b1;
                end else begin
                  sackp_next = 1'b1;
                end
              end
              OPT_TS: begin
                if (len != 8'd10) begin
                  step_bad = 1'b1;
                end else if (!ts_seen_next) begin
                  ts_seen_next = 1'b1;
                  ts_at_next   = pos[5:0];
                end
              end
              OPT_SACK: begin
                if ((len[2:0] != 3'd2) || (len < 8'd10) || (len > 8'd34)) begin
                  step_bad = 1'b1;
                end else if (!sack_seen_next) begin
                  sack_seen_next = 1'b1;
                  sack_at_next = pos[5:0];
                  sack_count_next = len[5:3];
                end
              end
              default: begin
              end
            endcase
          end
        end
      end
      nsp_next  = walk_nsp;
      stop_next = walk_stop;
      bad_next  = bad_reg || step_bad;
      pend_next = 1'b0;
      if (pend_final_reg) begin
        walk_done_next = 1'b1;
      end
    end

    // Keep option words and queue each for the walk
    if (word_valid && (word_idx >= 8'd2) && (word_idx <= 8'd7)) begin
      cap_next[64*({4'd0, word_idx[2:0]}-7'd2)+:64] = word_data;
    end
    if (word_valid && (word_idx >= 8'd2) && !walk_done_next) begin
      if ({1'b0, word_idx} < 9'd8 && ({word_idx[3:0], 3'b000} < hdr_end_reg)) begin
        pend_next = 1'b1;
        pend_idx_next = word_idx[2:0];
        pend_word_next = word_data;
        pend_final_next = (word_end >= hdr_end_reg) || word_last;
      end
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
  assign walk_words = cap_reg;

endmodule
