// Host DMA FIFO checker, bound into otoe_dma_fifo
module otoe_dma_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Entries in order
  logic [WIDTH-1:0] held[$];

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      held.delete();
    end else begin
      if (pop && held.size() != 0) void'(held.pop_front());
      if (push) held.push_back(s_data);
    end
  end

  int held_count;
  logic head_match;

  always_comb begin
    held_count = held.size();
    head_match = held_count != 0 && m_data == held[0];
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Every instance pushes on an event and pops on a command without waiting
  // for the other side, so a push into a full FIFO would lose an entry and a
  // pop of an empty one would invent one.
  a_no_overflow: assert property (s_valid |-> s_ready);
  a_no_underflow: assert property (m_ready |-> m_valid);
  a_count_bound: assert property (int'(count) <= DEPTH);

  // Occupancy and head entry
  a_count_held: assert property (int'(count) == held_count);
  a_head_oldest: assert property (m_valid |-> head_match);

endmodule
