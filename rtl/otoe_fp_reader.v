// Template chunks of the frame being loaded
//
// A beat takes one new 8-byte chunk, so the chunk for the following beat is
// read from the template store in the cycle the current beat takes its own.
// The chunk is held while the beats stall, because the sum engine may use the
// read port in the meantime.
module otoe_fp_reader #(
    parameter TEMPLATES = 256
) (
    clk,
    rst,
    start,
    take,
    template,
    chunk,
    rd_en,
    rd_addr,
    rd_data,
    chunk_data
);

  localparam TPL_W = $clog2(TEMPLATES);
  localparam CHUNKS = 16;

  input wire clk;
  input wire rst;

  // Beat that takes a chunk, and the chunk it takes
  input wire start;
  input wire take;
  input wire [TPL_W-1:0] template;
  input wire [5:0] chunk;

  // Template store read
  output wire rd_en;
  output wire [TPL_W+1:0] rd_addr;
  input wire [255:0] rd_data;

  // Chunk for the beat, zero outside the template
  output wire [63:0] chunk_data;

  reg fresh_reg;
  reg inside_reg;
  reg [1:0] lane_reg;
  reg [63:0] hold_reg;
  wire [5:0] next_chunk;
  wire next_inside;

  assign next_chunk  = chunk + 6'd1;
  assign next_inside = next_chunk < CHUNKS;

  // The first beat of a frame takes no stored chunk, so its read is never needed
  assign rd_en       = take && !start && next_inside;
  assign rd_addr     = {template, next_chunk[3:2]};

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg  <= 1'b0;
      inside_reg <= 1'b0;
    end else begin
      fresh_reg <= rd_en;
      if (take) begin
        inside_reg <= rd_en;
      end
    end
    if (take) begin
      lane_reg <= next_chunk[1:0];
    end
    hold_reg <= chunk_data;
  end

  assign chunk_data = (start || !inside_reg) ? 64'd0 :
      fresh_reg ? rd_data[lane_reg*64+:64] : hold_reg;

endmodule
