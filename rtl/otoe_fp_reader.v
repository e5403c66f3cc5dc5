// Template copies of the two frame slots
//
// Each accepted slot copies its template's four 32-byte words from the
// template store, the oldest slot first, so that a later rewrite of the
// template cannot reach a frame that was already accepted. The frame being
// loaded reads its copy one 8-byte chunk per beat, in order.
module otoe_fp_reader #(
    parameter TEMPLATES = 256
) (
    clk,
    rst,
    occ,
    order,
    slot_template,
    accept,
    accept_slot,
    fill_valid,
    fill_grant,
    fill_template,
    fill_word,
    fill_data,
    copy_busy,
    rd_slot,
    rd_chunk,
    rd_data
);

  localparam TPL_W = $clog2(TEMPLATES);
  localparam CHUNKS = 16;

  input wire clk;
  input wire rst;

  // Slots
  input wire [1:0] occ;
  input wire order;
  input wire [2*TPL_W-1:0] slot_template;
  input wire accept;
  input wire accept_slot;

  // Template store port
  output reg fill_valid;
  input wire fill_grant;
  output reg [TPL_W-1:0] fill_template;
  output reg [1:0] fill_word;
  input wire [255:0] fill_data;
  output wire [1:0] copy_busy;

  // Chunk of the frame being loaded, zero past the end of the copy
  input wire rd_slot;
  input wire [5:0] rd_chunk;
  output wire [63:0] rd_data;

  reg [2:0] fill_word_reg[0:1];
  reg [2:0] fill_word_next[0:1];
  reg [1023:0] copy_reg[0:1];
  reg fr_valid_reg;
  reg fr_slot_reg;
  reg [1:0] fr_word_reg;
  reg fill_slot;
  wire [1023:0] rd_copy;

  integer k;

  // Oldest slot first
  always @* begin
    fill_slot = (fill_word_reg[order] != 3'd4 && occ[order]) ? order : !order;
    fill_valid = occ[fill_slot] && fill_word_reg[fill_slot] != 3'd4;
    fill_template = slot_template[fill_slot*TPL_W+:TPL_W];
    fill_word = fill_word_reg[fill_slot][1:0];
  end

  always @* begin
    for (k = 0; k < 2; k = k + 1) begin
      fill_word_next[k] = fill_word_reg[k];
    end
    if (fill_grant) begin
      fill_word_next[fill_slot] = fill_word_reg[fill_slot] + 3'd1;
    end
    if (accept) begin
      fill_word_next[accept_slot] = 3'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fr_valid_reg <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        fill_word_reg[k] <= 3'd4;
      end
    end else begin
      fr_valid_reg <= fill_grant;
      for (k = 0; k < 2; k = k + 1) begin
        fill_word_reg[k] <= fill_word_next[k];
      end
    end
    fr_slot_reg <= fill_slot;
    fr_word_reg <= fill_word;
    if (fr_valid_reg) begin
      copy_reg[fr_slot_reg][fr_word_reg*256+:256] <= fill_data;
    end
  end

  assign copy_busy = {occ[1] && fill_word_reg[1] != 3'd4, occ[0] && fill_word_reg[0] != 3'd4};

  assign rd_copy = copy_reg[rd_slot];
  assign rd_data = rd_chunk < CHUNKS ? rd_copy[rd_chunk[3:0]*64+:64] : 64'd0;

endmodule
