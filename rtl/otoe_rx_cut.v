// Payload cut of rx parse
// The raw beats run RAW_DELAY cycles behind the parser, so the four-tuple match
// and the payload offset of a frame are known before its payload gets here. Until
// then beats go out whole, and a matched segment then restarts its frame at the
// first payload word, rotated so that payload byte 0 is in lane 0.
module otoe_rx_cut #(
    parameter FTAG_W    = 3,
    parameter RAW_DELAY = 6
) (
    clk,
    rst,
    beat_valid,
    beat_data,
    beat_keep,
    beat_last,
    beat_index,
    beat_tag,
    cut_valid,
    cut_poff,
    cut_plen,
    pb_frame_start,
    pbw_valid,
    pbw_data,
    pbw_keep
);

  localparam FTAGS = 1 << FTAG_W;

  input wire clk;
  input wire rst;
  input wire beat_valid;
  input wire [63:0] beat_data;
  input wire [7:0] beat_keep;
  input wire beat_last;
  input wire [7:0] beat_index;
  input wire [FTAG_W-1:0] beat_tag;
  input wire [FTAGS-1:0] cut_valid;
  input wire [FTAGS*8-1:0] cut_poff;
  input wire [FTAGS*16-1:0] cut_plen;
  output wire pb_frame_start;
  output wire pbw_valid;
  output wire [63:0] pbw_data;
  output wire [7:0] pbw_keep;

  function [7:0] lane_mask;
    input [16:0] remaining;
    begin
      if (remaining[16]) begin
        lane_mask = 8'h00;
      end else if (remaining[15:0] >= 16'd8) begin
        lane_mask = 8'hFF;
      end else begin
        lane_mask = 8'hFF >> (4'd8 - remaining[3:0]);
      end
    end
  endfunction

  localparam DL_W = 64 + 8 + 1 + 8 + FTAG_W;

  reg [RAW_DELAY-1:0] dl_valid_reg;
  reg [RAW_DELAY*DL_W-1:0] dl_reg;
  wire rd_valid = dl_valid_reg[RAW_DELAY-1];
  wire [DL_W-1:0] rd_bundle = dl_reg[(RAW_DELAY-1)*DL_W+:DL_W];
  wire [63:0] rd_data = rd_bundle[63:0];
  wire [7:0] rd_keep = rd_bundle[71:64];
  wire rd_last = rd_bundle[72];
  wire [7:0] rd_beat = rd_bundle[80:73];
  wire [FTAG_W-1:0] rd_tag = rd_bundle[81+:FTAG_W];

  always @(posedge clk) begin
    if (rst) begin
      dl_valid_reg <= {RAW_DELAY{1'b0}};
    end else begin
      dl_valid_reg <= {dl_valid_reg[RAW_DELAY-2:0], beat_valid};
    end
    dl_reg <= {
      dl_reg[(RAW_DELAY-1)*DL_W-1:0], beat_tag, beat_index, beat_last, beat_keep, beat_data
    };
  end

  reg pv_fresh_reg;
  reg [63:0] pv_data_reg;
  reg pv_last_reg;
  reg [7:0] pv_beat_reg;
  reg [FTAG_W-1:0] pv_tag_reg;
  reg [7:0] pv_keep_reg;

  always @(posedge clk) begin
    if (rst) begin
      pv_fresh_reg <= 1'b0;
    end else begin
      pv_fresh_reg <= rd_valid;
    end
    if (rd_valid) begin
      pv_data_reg <= rd_data;
      pv_keep_reg <= rd_keep;
      pv_last_reg <= rd_last;
      pv_beat_reg <= rd_beat;
      pv_tag_reg  <= rd_tag;
    end
  end

  wire rd_cut = cut_valid[rd_tag];
  wire pv_cut = cut_valid[pv_tag_reg];
  wire [7:0] rd_poff = cut_poff[rd_tag*8+:8];
  wire [7:0] pv_poff = cut_poff[pv_tag_reg*8+:8];
  wire pv_in_pay = pv_cut && (pv_beat_reg >= {3'd0, pv_poff[7:3]});
  wire [7:0] rd_word = rd_beat - {3'd0, rd_poff[7:3]} - 8'd1;
  wire [7:0] pv_word = pv_beat_reg - {3'd0, pv_poff[7:3]};
  wire [16:0] rd_left = {1'b0, cut_plen[rd_tag*16+:16]} - {6'd0, rd_word, 3'b000};
  wire [16:0] pv_left = {1'b0, cut_plen[pv_tag_reg*16+:16]} - {6'd0, pv_word, 3'b000};

  // One rotator for both cuts
  // A payload beat in rd is never the first of its frame, so the beat before it in pv is not
  // a last beat and the cut from pv cannot be wanted in the same cycle.
  wire rd_try = rd_valid && rd_cut && (rd_beat > {3'd0, rd_poff[7:3]});
  wire [2:0] rot_lane = rd_try ? rd_poff[2:0] : pv_poff[2:0];
  wire [127:0] rot_pair = {rd_try ? rd_data : 64'd0, pv_data_reg};
  wire [63:0] rot_data = rot_pair[{1'b0, rot_lane, 3'b000}+:64];

  reg out_valid_reg;
  reg out_valid_next;
  reg out_start_reg;
  reg out_start_next;
  reg [63:0] out_data_reg;
  reg [63:0] out_data_next;
  reg [7:0] out_keep_reg;
  reg [7:0] out_keep_next;

  always @* begin
    out_valid_next = 1'b0;
    out_start_next = 1'b0;
    out_data_next  = out_data_reg;
    out_keep_next  = out_keep_reg;
    if (rd_try && !rd_left[16] && (rd_left != 17'd0)) begin
      out_valid_next = 1'b1;
      out_start_next = (rd_word == 8'd0);
      out_data_next  = rot_data;
      out_keep_next  = lane_mask(rd_left);
    end else if (pv_fresh_reg && pv_last_reg && pv_in_pay) begin
      if (!pv_left[16] && (pv_left != 17'd0)) begin
        out_valid_next = 1'b1;
        out_start_next = (pv_word == 8'd0);
        out_data_next  = rot_data;
        out_keep_next  = lane_mask(pv_left);
      end
    end else if (pv_fresh_reg && !pv_in_pay) begin
      out_valid_next = 1'b1;
      out_start_next = (pv_beat_reg == 8'd0);
      out_data_next  = pv_data_reg;
      out_keep_next  = pv_keep_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_start_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
      out_start_reg <= out_start_next;
    end
    out_data_reg <= out_data_next;
    out_keep_reg <= out_keep_next;
  end

  assign pbw_valid = out_valid_reg;
  assign pb_frame_start = out_start_reg;
  assign pbw_data = out_data_reg;
  assign pbw_keep = out_keep_reg;

endmodule
