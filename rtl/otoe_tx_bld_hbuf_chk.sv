// Host payload buffer checker, bound into otoe_tx_bld_hbuf
module otoe_tx_bld_hbuf_chk #(
    parameter int DEPTH = 16
) (
    input logic        clk,
    input logic        rst,
    input logic        msg_take,
    input logic [15:0] msg_len,
    input logic        hd_valid,
    input logic        hd_ready,
    input logic [63:0] hd_data,
    input logic        buf_valid,
    input logic        buf_ready,
    input logic [63:0] buf_data
);

  // Beats held, oldest first, and beats of taken messages not yet pulled
  logic [63:0] held[$];
  int owed;
  int held_count;
  logic head_match;

  wire push = hd_valid && hd_ready;
  wire pop = buf_valid && buf_ready;
  wire [15:0] msg_beats = {3'd0, msg_len[15:3]} + {15'd0, msg_len[2:0] != 3'd0};

  always_ff @(posedge clk) begin
    if (rst) begin
      held.delete();
      owed <= 0;
    end else begin
      if (pop && held.size() != 0) void'(held.pop_front());
      if (push) held.push_back(hd_data);
      owed <= owed + (msg_take ? int'(msg_beats) : 0) - (push ? 1 : 0);
    end
  end

  always_comb begin
    held_count = held.size();
    head_match = held_count != 0 && buf_data == held[0];
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Room and pulls
  a_no_overflow: assert property (push |-> held_count < DEPTH);
  a_pull_owed: assert property (push |-> owed > 0);

  // Reads only of held beats, oldest first
  a_no_empty_read: assert property (buf_valid |-> held_count != 0);
  a_read_oldest: assert property (buf_valid |-> head_match);
  a_offer_held: assert property (held_count != 0 |-> buf_valid);

  // Valid held and data stable until ready, on both sides
  a_hd_hold: assert property (hd_valid && !hd_ready |=> hd_valid && $stable(hd_data));
  a_buf_hold: assert property (buf_valid && !buf_ready |=> buf_valid && $stable(buf_data));

endmodule
