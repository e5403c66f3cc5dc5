// Cell and index entry accounting checker, bound into otoe_rtx_room
module otoe_rtx_room_chk #(
    parameter int SESSIONS = 64,
    parameter int CELLS = 2048,
    parameter int SID_W = 6,
    parameter int CCNT_W = 12,
    parameter int FC_W = 11
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       scfg_valid,
    input logic [          SID_W-1:0] scfg_session,
    input logic [               11:0] scfg_quota,
    input logic                       rsv_valid,
    input logic [          SID_W-1:0] rsv_session,
    input logic [           FC_W-1:0] rsv_cells,
    input logic                       rel_valid,
    input logic [          SID_W-1:0] rel_session,
    input logic [           FC_W-1:0] rel_cells,
    input logic                       hrel_valid,
    input logic [          SID_W-1:0] hrel_session,
    input logic [           FC_W-1:0] hrel_cells,
    input logic                       end_valid,
    input logic [          SID_W-1:0] end_session,
    input logic [           FC_W-1:0] end_cells,
    input logic                       alloc_valid,
    input logic                       splice_valid,
    input logic [          SID_W-1:0] splice_session,
    input logic [           FC_W-1:0] splice_cells,
    input logic                       drop_valid,
    input logic [          SID_W-1:0] drop_session,
    input logic                       commit_done,
    input logic [          SID_W-1:0] commit_session,
    input logic [                4:0] commit_slots,
    input logic                       slot_rel_valid,
    input logic [          SID_W-1:0] slot_rel_session,
    input logic [                4:0] slot_rel_count,
    input logic [         CCNT_W-1:0] cells_avail,
    input logic [SESSIONS*CCNT_W-1:0] cells_room,
    input logic [         CCNT_W-1:0] avail_reg,
    input logic [         CCNT_W-1:0] rsv_total_reg,
    input logic                       held_valid_reg,
    input logic [          SID_W-1:0] held_session_reg,
    input logic [           FC_W-1:0] held_cells_reg,
    input logic [       SESSIONS-1:0] held_hit_reg,
    input logic [ SESSIONS*(CCNT_W > 12 ? CCNT_W + 1 : 13)-1:0] room_reg,
    input logic [       SESSIONS-1:0] drained_reg,
    input logic [SESSIONS*CCNT_W-1:0] load_reg,
    input logic [    SESSIONS*10-1:0] slots_reg,
    input logic [    SESSIONS*10-1:0] frames_reg,
    input logic [       SESSIONS-1:0] sess_drained
);

  localparam int ROOM_W = CCNT_W > 12 ? CCNT_W + 1 : 13;

  // Quotas as written, and the reservation of the last cycle
  int quota[SESSIONS];
  logic held_valid;
  logic [SID_W-1:0] held_session;
  int held_cells;

  // Each session's cells, reserved and not yet taken, and taken and not yet spliced back. The
  // buffer drives end_session from its writer's frame for every cycle, so a cell taken belongs to
  // that session.
  int reserved[SESSIONS];
  int stored[SESSIONS];
  int reserved_total;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
      reserved_total <= 0;
      for (int s = 0; s < SESSIONS; s++) begin
        quota[s] <= 0;
        reserved[s] <= 0;
        stored[s] <= 0;
      end
    end else begin
      automatic int total_delta = 0;
      held_valid   <= rsv_valid;
      held_session <= rsv_session;
      held_cells   <= int'(rsv_cells);
      if (scfg_valid) quota[scfg_session] <= int'(scfg_quota);
      for (int s = 0; s < SESSIONS; s++) begin
        automatic int rsv_delta = 0;
        automatic int store_delta = 0;
        if (rsv_valid && int'(rsv_session) == s) rsv_delta += int'(rsv_cells);
        if (rel_valid && int'(rel_session) == s) rsv_delta -= int'(rel_cells);
        if (hrel_valid && int'(hrel_session) == s) rsv_delta -= int'(hrel_cells);
        if (end_valid && int'(end_session) == s) rsv_delta -= int'(end_cells);
        if (alloc_valid && int'(end_session) == s) begin
          rsv_delta -= 1;
          store_delta += 1;
        end
        if (splice_valid && int'(splice_session) == s) store_delta -= int'(splice_cells);
        reserved[s] <= reserved[s] + rsv_delta;
        stored[s] <= stored[s] + store_delta;
        total_delta += rsv_delta;
      end
      reserved_total <= reserved_total + total_delta;
    end
  end

  // Per-session counts after this cycle's changes, and the room each may publish
  logic load_under;
  logic entries_under;
  logic room_over;
  logic drained_wrong;

  always_comb begin
    load_under    = 1'b0;
    entries_under = 1'b0;
    room_over     = 1'b0;
    drained_wrong = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      automatic logic held_here = held_valid && int'(held_session) == s;
      automatic int load = int'(load_reg[s*CCNT_W+:CCNT_W]);
      automatic int slots = int'(slots_reg[s*10+:10]);
      automatic int frames = int'(frames_reg[s*10+:10]);
      automatic int load_after = load;
      automatic int slots_after = slots;
      automatic int frames_after = frames;
      automatic int room = quota[s] - load;

      if (held_here) begin
        load_after += held_cells;
        room -= held_cells;
        if (held_cells != 0) frames_after += 1;
      end
      if (rel_valid && int'(rel_session) == s) begin
        load_after -= int'(rel_cells);
        if (rel_cells != '0) frames_after -= 1;
      end
      if (hrel_valid && int'(hrel_session) == s) begin
        load_after -= int'(hrel_cells);
        if (hrel_cells != '0) frames_after -= 1;
      end
      if (end_valid && int'(end_session) == s) load_after -= int'(end_cells);
      if (splice_valid && int'(splice_session) == s) load_after -= int'(splice_cells);
      if (drop_valid && int'(drop_session) == s) frames_after -= 1;
      if (commit_done && int'(commit_session) == s) begin
        slots_after += int'(commit_slots);
        frames_after -= 1;
      end
      if (slot_rel_valid && int'(slot_rel_session) == s) slots_after -= int'(slot_rel_count);

      if (load_after < 0) load_under = 1'b1;
      if (slots_after < 0 || frames_after < 0) entries_under = 1'b1;
      if (int'(cells_room[s*CCNT_W+:CCNT_W]) > (room > 0 ? room : 0)) room_over = 1'b1;
      if (sess_drained[s] && (load != 0 || slots != 0 || frames != 0 || held_here)) drained_wrong = 1'b1;
    end
  end

  // Each session's load is its reservations and its stored cells, both never below zero
  logic split_wrong;
  logic room_wrong;
  logic held_wrong;
  logic [31:0] load_total;

  always_comb begin
    split_wrong = 1'b0;
    room_wrong = 1'b0;
    held_wrong = held_hit_reg != (held_valid_reg ? SESSIONS'(1) << held_session_reg : '0);
    load_total = 32'(avail_reg);
    for (int s = 0; s < SESSIONS; s++) begin
      automatic int held_here = held_valid_reg && int'(held_session_reg) == s ? int'(held_cells_reg) : 0;
      automatic int load = int'(load_reg[s*CCNT_W+:CCNT_W]);
      automatic logic drained = load == 0 && slots_reg[s*10+:10] == '0 && frames_reg[s*10+:10] == '0 &&
          !held_hit_reg[s];
      if (load + held_here != reserved[s] + stored[s] || reserved[s] < 0 || stored[s] < 0) begin
        split_wrong = 1'b1;
      end
      if (room_reg[s*ROOM_W+:ROOM_W] != ROOM_W'(quota[s]) - ROOM_W'(load)) room_wrong = 1'b1;
      if (drained_reg[s] != drained) room_wrong = 1'b1;
      load_total += 32'(load);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Nothing is released that was not taken
  a_load_no_underflow: assert property (!load_under);
  a_entries_no_underflow: assert property (!entries_under);

  // Published counts never promise more than is left
  a_avail_exact: assert property (int'(cells_avail) == int'(avail_reg) - (held_valid ? held_cells : 0));
  a_room_bound: assert property (!room_over);
  a_rsv_fits: assert property (rsv_valid |-> int'(rsv_cells) <= int'(cells_avail) &&
                               int'(rsv_cells) <= int'(cells_room[rsv_session*CCNT_W+:CCNT_W]));
  a_drained_empty: assert property (!drained_wrong);

  // Every reservation and stored cell counted once, and the totals add up
  a_held_one: assert property (!held_wrong);
  a_held_fits: assert property (held_valid_reg |-> 32'(held_cells_reg) <= 32'(avail_reg));
  a_load_split: assert property (!split_wrong);
  a_splice_stored: assert property (splice_valid |-> int'(splice_cells) <= stored[splice_session]);
  a_rsv_total: assert property (int'(rsv_total_reg) + (held_valid_reg ? int'(held_cells_reg) : 0) ==
                                reserved_total);
  a_load_total: assert property (load_total == 32'(CELLS));
  a_room_exact: assert property (!room_wrong);

endmodule
