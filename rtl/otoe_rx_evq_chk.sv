// Receive event queue assertions, bound into otoe_rx_evq
module otoe_rx_evq_chk #(
    parameter int SESSIONS = 64
) (
    input logic       clk,
    input logic       rst,
    input logic       push,
    input logic [2:0] count,
    input logic       rxe_valid,
    input logic       rxe_ready
);

  localparam int DEPTH = 4;

  // Occupancy bound of the architecture, which holds while the pipeline takes
  // every offer within WAIT_MAX cycles
  localparam int BOUND = 2;
  localparam int WAIT_MAX = 3;

  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  // A longer wait voids the bound until the queue next runs empty
  int wait_cycles;
  logic long_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_cycles <= 0;
      long_wait <= 1'b0;
    end else begin
      wait_cycles <= (rxe_valid && !rxe_ready) ? wait_cycles + 1 : 0;
      if (rxe_valid && !rxe_ready && wait_cycles >= WAIT_MAX) long_wait <= 1'b1;
      else if (count == 3'd0 && !push) long_wait <= 1'b0;
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) push |-> count < 3'(DEPTH) || (rxe_valid && rxe_ready))
  else fail("push into a full receive event queue");

  a_bound :
  assert property (@(posedge clk) disable iff (rst) !long_wait |-> count <= 3'(BOUND))
  else fail($sformatf("receive event queue holds %0d events, above the bound of %0d", count, BOUND));

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (rst) count == 3'd0 |-> !rxe_valid)
  else fail("receive event offered from an empty queue");

endmodule
