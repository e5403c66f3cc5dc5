// Reservation count proof harness for otoe_rtx_room
// The room's counts are compared, modulo the width of each count, with ledgers that the harness
// keeps from the same events in the order the upstream units see them. Only the writer's own
// order is assumed, so the proof does not show that the counts stay within their totals.
`include "otoe_defs.vh"

module rtx_room_counts (
    input logic clk,
    input logic rst,
    input logic scfg_valid,
    input logic [1:0] scfg_session,
    input logic [11:0] scfg_quota,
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
    input logic [1:0] end_session,
    input logic alloc_valid,
    input logic splice_valid,
    input logic [1:0] splice_session,
    input logic [4:0] splice_cells_in,
    input logic drop_valid,
    input logic [1:0] drop_session,
    input logic commit_done,
    input logic [1:0] commit_session,
    input logic [3:0] commit_gen,
    input logic [4:0] commit_slots,
    input logic slot_rel_valid,
    input logic [1:0] slot_rel_session,
    input logic [4:0] slot_rel_count,
    input logic release_valid,
    input logic [1:0] release_session,
    input logic [15:0] gen
);

  localparam int SESSIONS = 4;
  localparam int CELLS = 16;
  localparam int SID_W = 2;
  localparam int CCNT_W = 5;
  localparam int FC_W = 11;
  localparam int QUOTA_W = 12;
  localparam int ROOM_W = 13;
  localparam int ENT_W = 10;
  localparam int M_W = CCNT_W;

  logic first_cycle = 1'b1;
  logic [FC_W-1:0] end_cells;
  logic [FC_W-1:0] rsv_cells;
  logic [FC_W-1:0] rel_cells;
  logic [FC_W-1:0] hrel_cells;
  logic [FC_W-1:0] splice_cells;

  // A grant never exceeds the free cells and a hand-back returns a grant, so cell counts carry
  // five bits
  assign rsv_cells = FC_W'(rsv_cells_in);
  assign rel_cells = FC_W'(rel_cells_in);
  assign hrel_cells = FC_W'(hrel_cells_in);
  assign splice_cells = FC_W'(splice_cells_in);

  logic [CCNT_W-1:0] cells_avail;
  logic [SESSIONS*CCNT_W-1:0] cells_room;
  logic [CCNT_W-1:0] avail_reg;
  logic [CCNT_W-1:0] rsv_total_reg;
  logic [SESSIONS*CCNT_W-1:0] load_reg;
  logic [SESSIONS*ENT_W-1:0] slots_reg;
  logic [SESSIONS*ENT_W-1:0] frames_reg;
  logic [SESSIONS-1:0] sess_drained;

  otoe_rtx_room #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_quota      (scfg_quota),
      .rsv_valid       (rsv_valid),
      .rsv_session     (rsv_session),
      .rsv_cells       (rsv_cells),
      .rel_valid       (rel_valid),
      .rel_session     (rel_session),
      .rel_cells       (rel_cells),
      .hrel_valid      (hrel_valid),
      .hrel_session    (hrel_session),
      .hrel_cells      (hrel_cells),
      .end_valid       (end_valid),
      .end_session     (end_session),
      .end_cells       (end_cells),
      .alloc_valid     (alloc_valid),
      .splice_valid    (splice_valid),
      .splice_session  (splice_session),
      .splice_cells    (splice_cells),
      .drop_valid      (drop_valid),
      .drop_session    (drop_session),
      .commit_done     (commit_done),
      .commit_session  (commit_session),
      .commit_gen      (commit_gen),
      .commit_slots    (commit_slots),
      .slot_rel_valid  (slot_rel_valid),
      .slot_rel_session(slot_rel_session),
      .slot_rel_count  (slot_rel_count),
      .release_valid   (release_valid),
      .release_session (release_session),
      .gen             (gen),
      .cells_avail     (cells_avail),
      .cells_room      (cells_room),
      .avail_reg       (avail_reg),
      .rsv_total_reg   (rsv_total_reg),
      .avail_sum       (),
      .rsv_sum         (),
      .load_reg        (load_reg),
      .slots_reg       (slots_reg),
      .frames_reg      (frames_reg),
      .sess_drained    (sess_drained)
  );

  // Room internals
  logic held_valid;
  logic [SID_W-1:0] held_session;
  logic [FC_W-1:0] held_cells;
  logic [SESSIONS-1:0] held_hit;
  logic [SESSIONS*QUOTA_W-1:0] quota_reg;
  logic [SESSIONS*ROOM_W-1:0] room_reg;

  assign held_valid = dut.held_valid_reg;
  assign held_session = dut.held_session_reg;
  assign held_cells = held_valid ? dut.held_cells_reg : '0;
  assign held_hit = dut.held_hit_reg;
  assign quota_reg = dut.quota_reg;
  assign room_reg = dut.room_reg;

  // Model of the upstream units. A reservation is held until it is handed back or its frame
  // starts at the writer. The writer's frame takes cells from it and returns the rest at its end,
  // and then waits for its commit or drop. Taken cells are stored until a splice returns them.
  // Every count takes a grant in its own cycle, as the upstream units see it. The ledger is a
  // session's grants less its hand-backs, end returns and splices, and the flight count stops at
  // the cells taken instead of the splices.
  logic [M_W-1:0] free_cells;
  logic [M_W-1:0] hold_total;
  logic [M_W-1:0] reserved;
  logic [M_W-1:0] ledger[SESSIONS];
  logic [M_W-1:0] flight[SESSIONS];
  logic [M_W-1:0] hold[SESSIONS];
  logic [ENT_W-1:0] hold_frames[SESSIONS];
  logic [ENT_W-1:0] ended[SESSIONS];
  logic [ENT_W-1:0] slots_model[SESSIONS];
  logic [QUOTA_W-1:0] quota_model[SESSIONS];
  logic w_active;
  logic [SID_W-1:0] w_session;
  logic [M_W-1:0] w_left;
  logic w_frame;

  function automatic logic [M_W-1:0] narrow(input logic [FC_W-1:0] count);
    return count[M_W-1:0];
  endfunction

  function automatic logic [M_W-1:0] cells_at(input logic valid, input logic [SID_W-1:0] of,
                                               input int s, input logic [CCNT_W-1:0] count);
    return valid && of == SID_W'(s) ? M_W'(count) : '0;
  endfunction

  function automatic logic [ENT_W-1:0] frame_at(input logic valid, input logic [SID_W-1:0] of,
                                                input int s, input logic [CCNT_W-1:0] count);
    return valid && of == SID_W'(s) && count != '0 ? ENT_W'(1) : '0;
  endfunction

  function automatic logic [ENT_W-1:0] one_at(input logic valid, input logic [SID_W-1:0] of,
                                              input int s);
    return valid && of == SID_W'(s) ? ENT_W'(1) : '0;
  endfunction

  assign end_cells = FC_W'(w_left);

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      free_cells <= M_W'(CELLS);
      hold_total <= '0;
      reserved <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        hold[s] <= '0;
        ledger[s] <= '0;
        flight[s] <= '0;
        hold_frames[s] <= '0;
        ended[s] <= '0;
        slots_model[s] <= '0;
        quota_model[s] <= '0;
      end
      w_active <= 1'b0;
    end else begin
      free_cells <= free_cells + (rel_valid ? M_W'(rel_cells_in) : '0) +
          (hrel_valid ? M_W'(hrel_cells_in) : '0) + (end_valid ? w_left : '0) +
          (splice_valid ? M_W'(splice_cells_in) : '0) - (rsv_valid ? M_W'(rsv_cells_in) : '0);
      hold_total <= hold_total + (rsv_valid ? M_W'(rsv_cells_in) : '0) -
          (rel_valid ? M_W'(rel_cells_in) : '0) - (hrel_valid ? M_W'(hrel_cells_in) : '0) -
          (start_valid ? M_W'(start_cells_in) : '0);
      reserved <= reserved + (rsv_valid ? M_W'(rsv_cells_in) : '0) -
          (rel_valid ? M_W'(rel_cells_in) : '0) - (hrel_valid ? M_W'(hrel_cells_in) : '0) -
          (end_valid ? w_left : '0) - (alloc_valid ? M_W'(1) : '0);
      for (int s = 0; s < SESSIONS; s++) begin
        ledger[s] <= ledger[s] + cells_at(rsv_valid, rsv_session, s, rsv_cells_in) -
            cells_at(rel_valid, rel_session, s, rel_cells_in) -
            cells_at(hrel_valid, hrel_session, s, hrel_cells_in) -
            (end_valid && end_session == SID_W'(s) ? w_left : '0) -
            cells_at(splice_valid, splice_session, s, splice_cells_in);
        flight[s] <= flight[s] + cells_at(rsv_valid, rsv_session, s, rsv_cells_in) -
            cells_at(rel_valid, rel_session, s, rel_cells_in) -
            cells_at(hrel_valid, hrel_session, s, hrel_cells_in) -
            (end_valid && end_session == SID_W'(s) ? w_left : '0) -
            (alloc_valid && end_session == SID_W'(s) ? M_W'(1) : '0);
        hold[s] <= hold[s] + cells_at(rsv_valid, rsv_session, s, rsv_cells_in) -
            cells_at(rel_valid, rel_session, s, rel_cells_in) -
            cells_at(hrel_valid, hrel_session, s, hrel_cells_in) -
            cells_at(start_valid, start_session, s, start_cells_in);
        hold_frames[s] <= hold_frames[s] + frame_at(rsv_valid, rsv_session, s, rsv_cells_in) -
            frame_at(rel_valid, rel_session, s, rel_cells_in) -
            frame_at(hrel_valid, hrel_session, s, hrel_cells_in) -
            frame_at(start_valid, start_session, s, start_cells_in);
        ended[s] <= ended[s] + (end_valid && w_session == SID_W'(s) && w_frame ? ENT_W'(1) : '0) -
            one_at(drop_valid, drop_session, s) - one_at(commit_done, commit_session, s);
        slots_model[s] <= slots_model[s] +
            (commit_done && commit_session == SID_W'(s) ? ENT_W'(commit_slots) : '0) -
            (slot_rel_valid && slot_rel_session == SID_W'(s) ? ENT_W'(slot_rel_count) : '0);
        if (scfg_valid && scfg_session == SID_W'(s)) quota_model[s] <= scfg_quota;
      end
      if (start_valid) begin
        w_active  <= 1'b1;
        w_session <= start_session;
        w_left    <= M_W'(start_cells_in);
        w_frame   <= start_cells_in != '0;
      end
      if (alloc_valid) w_left <= w_left - 1'b1;
      if (end_valid) w_active <= 1'b0;
    end
  end

  // The writer's order
  always_comb begin
    if (first_cycle) assume (rst);
    if (!rst) begin
      assume (!(start_valid && (w_active || alloc_valid || end_valid)));
      assume (!(alloc_valid && end_valid));
      if (alloc_valid) assume (w_active && w_left != '0);
      if (end_valid) assume (w_active);
      if (w_active) assume (end_session == w_session);
    end
  end

  // Design counts against the model, session by session
  logic [SESSIONS-1:0] load_ok;
  logic [SESSIONS-1:0] flight_ok;
  logic [SESSIONS-1:0] entries_ok;
  logic [SESSIONS-1:0] room_ok;
  logic [SESSIONS-1:0] drained_ok;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      automatic logic here = held_valid && held_session == SID_W'(s);
      automatic logic [M_W-1:0] held_here = here ? narrow(held_cells) : '0;
      automatic logic writing = w_active && w_session == SID_W'(s);
      automatic logic [M_W-1:0] load = load_reg[s*CCNT_W+:CCNT_W];
      automatic logic [ENT_W-1:0] frames = frames_reg[s*ENT_W+:ENT_W];
      automatic logic [ENT_W-1:0] slots = slots_reg[s*ENT_W+:ENT_W];
      automatic logic [ENT_W-1:0] frames_model = hold_frames[s] + (writing && w_frame ? ENT_W'(1) : '0) +
          ended[s];
      automatic logic [ROOM_W-1:0] room = room_reg[s*ROOM_W+:ROOM_W];
      automatic logic [ROOM_W-1:0] room_left = room - ROOM_W'(held_here);
      automatic logic [CCNT_W-1:0] room_out = cells_room[s*CCNT_W+:CCNT_W];

      // Every reservation, stored cell and frame entry counted exactly once
      load_ok[s] = load + held_here == ledger[s];
      flight_ok[s] = flight[s] == hold[s] + (writing ? w_left : '0);
      entries_ok[s] = frames + (held_here != '0 ? ENT_W'(1) : '0) == frames_model &&
          slots == slots_model[s];

      // Published room
      room_ok[s] = quota_reg[s*QUOTA_W+:QUOTA_W] == quota_model[s] &&
          room == ROOM_W'(quota_model[s]) - ROOM_W'(load) &&
          (room_left[ROOM_W-1] ? room_out == '0 : ROOM_W'(room_out) <= room_left);

      // Drained flag
      drained_ok[s] = dut.drained_reg[s] == (load == '0 && slots == '0 && frames == '0 && !held_hit[s]) &&
          (!sess_drained[s] || ledger[s] == '0 && frames_model == '0 && slots_model[s] == '0);
    end
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // Registered reservation
      assert (held_hit == (held_valid ? SESSIONS'(1) << held_session : '0));
      assert (!held_valid || FC_W'(narrow(dut.held_cells_reg)) == dut.held_cells_reg);

      // Free cells less the grant in flight, and reservations not yet taken
      assert (avail_reg == free_cells + narrow(held_cells));
      assert (cells_avail == free_cells);
      assert (rsv_total_reg + narrow(held_cells) == reserved);
      assert (reserved == hold_total + (w_active ? w_left : '0));

      // Every session's counts
      assert (load_ok == '1);
      assert (flight_ok == '1);
      assert (entries_ok == '1);
      assert (room_ok == '1);
      assert (drained_ok == '1);
    end
  end

  always_comb begin
    if (!rst) begin
      cover (end_valid && w_frame && w_left == '0 && ledger[w_session] - flight[w_session] == 5'd2 &&
             hold[w_session] == '0 && reserved == '0);
      cover (splice_valid && splice_cells_in == 5'd2 && ledger[splice_session] == 5'd2 &&
             flight[splice_session] == '0 && cells_avail == 5'd14);
    end
  end

endmodule
