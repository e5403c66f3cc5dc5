// One-port RAM as in the wrapper's behavioural model, with its rows in one vector so that a
// proof harness can state lemmas over them
module otoe_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  logic [DEPTH*WIDTH-1:0] mem_flat;
  logic [WIDTH-1:0] row_read;

  always_comb begin
    row_read = '0;
    for (int r = 0; r < DEPTH; r++) begin
      if (addr == r) row_read = mem_flat[r*WIDTH+:WIDTH];
    end
  end

  // A write leaves the read register as it was
  always_ff @(posedge clk) begin
    if (en && !we) rdata <= row_read;
    for (int r = 0; r < DEPTH; r++) begin
      if (en && we && addr == r) mem_flat[r*WIDTH+:WIDTH] <= wdata;
    end
  end

endmodule
