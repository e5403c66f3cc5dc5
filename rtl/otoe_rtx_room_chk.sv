// Cell and index entry accounting checker, bound into otoe_rtx_room
module otoe_rtx_room_chk #(
    parameter int SESSIONS = 64,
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
    input logic                       end_valid,
    input logic [          SID_W-1:0] end_session,
    input logic [           FC_W-1:0] end_cells,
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
    input logic [SESSIONS*CCNT_W-1:0] load_reg,
    input logic [    SESSIONS*10-1:0] slots_reg,
    input logic [    SESSIONS*10-1:0] frames_reg,
    input logic [       SESSIONS-1:0] sess_drained
);

  // Quotas as written, and the reservation of the last cycle
  int quota[SESSIONS];
  logic held_valid;
  logic [SID_W-1:0] held_session;
  int held_cells;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
      for (int s = 0; s < SESSIONS; s++) quota[s] <= 0;
    end else begin
      held_valid   <= rsv_valid;
      held_session <= rsv_session;
      held_cells   <= int'(rsv_cells);
      if (scfg_valid) quota[scfg_session] <= int'(scfg_quota);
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

endmodule
