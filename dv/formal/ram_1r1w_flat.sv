// One-read one-write RAM as in the wrapper's behavioural model, with its rows in one vector
// so that a proof harness can state lemmas over them
module otoe_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wen,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     ren,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  logic [DEPTH*WIDTH-1:0] mem_flat;
  logic [WIDTH-1:0] row_read;

  // Rows are picked by compare rather than by a shifted part-select, which keeps the solver's
  // problem small
  always_comb begin
    row_read = '0;
    for (int r = 0; r < DEPTH; r++) begin
      if (raddr == r) row_read = mem_flat[r*WIDTH+:WIDTH];
    end
  end

  // A read of the row written in the same cycle returns the old contents
  always_ff @(posedge clk) begin
    if (ren) rdata <= row_read;
    for (int r = 0; r < DEPTH; r++) begin
      if (wen && waddr == r) mem_flat[r*WIDTH+:WIDTH] <= wdata;
    end
  end

endmodule
