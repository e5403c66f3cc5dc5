// Bound proof harness of the ledgers that rtx_room_counts compares with otoe_rtx_room
// The upstream units keep to their release rules: a grant fits the free cells, a hand-back or a
// frame start takes back reservations the session holds, the writer takes cells only from its
// frame's reservation, and a splice returns only cells the session has taken. The tracked
// session's ledgers are kept apart and the other sessions' are added up as one group.
module rtx_room_bound (
    input logic clk,
    input logic rst,
    input logic rsv_valid,
    input logic [1:0] rsv_session,
    input logic [4:0] rsv_cells_in,
    input logic rel_valid,
    input logic [1:0] rel_session,
    input logic [4:0] rel_cells_in,
    input logic hrel_valid,
    input logic [1:0] hrel_session,
    input logic [4:0] hrel_cells_in,
    input logic start_valid,
    input logic [1:0] start_session,
    input logic [4:0] start_cells_in,
    input logic end_valid,
    input logic alloc_valid,
    input logic splice_valid,
    input logic [1:0] splice_session,
    input logic [4:0] splice_cells_in,
    input logic [1:0] session
);

  localparam int CELLS = 16;
  localparam int SID_W = 2;
  localparam int M_W = 8;

  logic first_cycle = 1'b1;
  logic [SID_W-1:0] session_held;

  // Ledgers of the tracked session and of the others, as in rtx_room_counts but wide enough that
  // no update wraps
  logic [M_W-1:0] free_cells;
  logic [M_W-1:0] ledger_here;
  logic [M_W-1:0] flight_here;
  logic [M_W-1:0] hold_here;
  logic [M_W-1:0] ledger_other;
  logic [M_W-1:0] flight_other;
  logic [M_W-1:0] hold_other;
  logic w_active;
  logic [SID_W-1:0] w_session;
  logic [M_W-1:0] w_left;

  function automatic logic [M_W-1:0] cells_if(input logic valid, input logic [4:0] count);
    return valid ? M_W'(count) : '0;
  endfunction

  // This cycle's events, split into the tracked session and the others
  logic here_rsv;
  logic here_rel;
  logic here_hrel;
  logic here_start;
  logic here_splice;
  logic w_here;
  logic [M_W-1:0] grant_here;
  logic [M_W-1:0] grant_other;
  logic [M_W-1:0] back_here;
  logic [M_W-1:0] back_other;
  logic [M_W-1:0] end_here;
  logic [M_W-1:0] end_other;
  logic [M_W-1:0] splice_here;
  logic [M_W-1:0] splice_other;
  logic [M_W-1:0] alloc_here;
  logic [M_W-1:0] alloc_other;
  logic [M_W-1:0] start_here;
  logic [M_W-1:0] start_other;

  always_comb begin
    w_here = w_session == session;
    here_rsv = rsv_session == session;
    here_rel = rel_session == session;
    here_hrel = hrel_session == session;
    here_start = start_session == session;
    here_splice = splice_session == session;
    grant_here = cells_if(rsv_valid && here_rsv, rsv_cells_in);
    grant_other = cells_if(rsv_valid && !here_rsv, rsv_cells_in);
    back_here = cells_if(rel_valid && here_rel, rel_cells_in) +
        cells_if(hrel_valid && here_hrel, hrel_cells_in);
    back_other = cells_if(rel_valid && !here_rel, rel_cells_in) +
        cells_if(hrel_valid && !here_hrel, hrel_cells_in);
    start_here = cells_if(start_valid && here_start, start_cells_in);
    start_other = cells_if(start_valid && !here_start, start_cells_in);
    end_here = end_valid && w_here ? w_left : '0;
    end_other = end_valid && !w_here ? w_left : '0;
    alloc_here = alloc_valid && w_here ? M_W'(1) : '0;
    alloc_other = alloc_valid && !w_here ? M_W'(1) : '0;
    splice_here = cells_if(splice_valid && here_splice, splice_cells_in);
    splice_other = cells_if(splice_valid && !here_splice, splice_cells_in);
  end

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    session_held <= session;
    if (rst) begin
      free_cells <= M_W'(CELLS);
      ledger_here <= '0;
      flight_here <= '0;
      hold_here <= '0;
      ledger_other <= '0;
      flight_other <= '0;
      hold_other <= '0;
      w_active <= 1'b0;
    end else begin
      free_cells <= free_cells + back_here + back_other + end_here + end_other + splice_here +
          splice_other - grant_here - grant_other;
      ledger_here <= ledger_here + grant_here - back_here - end_here - splice_here;
      ledger_other <= ledger_other + grant_other - back_other - end_other - splice_other;
      flight_here <= flight_here + grant_here - back_here - end_here - alloc_here;
      flight_other <= flight_other + grant_other - back_other - end_other - alloc_other;
      hold_here <= hold_here + grant_here - back_here - start_here;
      hold_other <= hold_other + grant_other - back_other - start_other;
      if (start_valid) begin
        w_active  <= 1'b1;
        w_session <= start_session;
        w_left    <= M_W'(start_cells_in);
      end
      if (alloc_valid) w_left <= w_left - 1'b1;
      if (end_valid) w_active <= 1'b0;
    end
  end

  // Release rules, and the writer's order
  always_comb begin
    if (first_cycle) assume (rst);
    if (!first_cycle) assume (session == session_held);
    if (!rst) begin
      assume (grant_here + grant_other <= free_cells);
      assume (!(start_valid && (w_active || alloc_valid || end_valid)));
      assume (!(alloc_valid && end_valid));
      if (alloc_valid) assume (w_active && w_left != '0);
      if (end_valid) assume (w_active);
      assume (back_here + start_here <= hold_here);
      assume (back_other + start_other <= hold_other);
      assume (splice_here <= ledger_here - flight_here);
      assume (splice_other <= ledger_other - flight_other);
    end
  end

  // Every ledger within the buffer, and with the free cells adding up to it
  always_comb begin
    if (!first_cycle && !rst) begin
      assert (free_cells + ledger_here + ledger_other == M_W'(CELLS));
      assert (free_cells <= M_W'(CELLS) && ledger_here <= M_W'(CELLS) && ledger_other <= M_W'(CELLS));
      assert (flight_here <= ledger_here && flight_other <= ledger_other);
      assert (hold_here <= flight_here && hold_other <= flight_other);
      assert (!w_active || w_left <= M_W'(CELLS));
      assert (hold_here + (w_active && w_here ? w_left : '0) == flight_here);
      assert (hold_other + (w_active && !w_here ? w_left : '0) == flight_other);
    end
  end

  always_comb begin
    if (!rst) begin
      cover (end_valid && w_here && ledger_here - flight_here == 8'd2 && hold_here == '0 &&
             free_cells == 8'd14);
    end
  end

endmodule
