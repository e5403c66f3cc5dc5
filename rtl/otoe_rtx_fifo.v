// Small register FIFO for the retransmission buffer
module otoe_rtx_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       flush,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam PTR_W = $clog2(DEPTH);
  localparam LVL_W = $clog2(DEPTH + 1);

  reg  [DEPTH*WIDTH-1:0] slots_reg;
  reg  [DEPTH*WIDTH-1:0] slots_next;
  reg  [      PTR_W-1:0] rd_ptr_reg;
  reg  [      PTR_W-1:0] rd_ptr_next;
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] wr_ptr_next;
  reg  [      LVL_W-1:0] level_reg;
  reg  [      LVL_W-1:0] level_next;

  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;

  assign s_ready = level_reg != DEPTH[LVL_W-1:0];
  assign m_valid = level_reg != {LVL_W{1'b0}};
  assign m_data  = slots_reg[rd_ptr_reg*WIDTH+:WIDTH];
  assign level   = level_reg;

  always @* begin
    slots_next  = slots_reg;
    rd_ptr_next = rd_ptr_reg;
    wr_ptr_next = wr_ptr_reg;
    level_next  = level_reg;

    if (push) begin
      slots_next[wr_ptr_reg*WIDTH+:WIDTH] = s_data;
      wr_ptr_next = wr_ptr_reg + 1'b1;
    end

    if (pop) begin
      rd_ptr_next = rd_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    slots_reg <= slots_next;
    if (rst || flush) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LVL_W{1'b0}};
    end else begin
      rd_ptr_reg <= rd_ptr_next;
      wr_ptr_reg <= wr_ptr_next;
      level_reg  <= level_next;
    end
  end

endmodule
