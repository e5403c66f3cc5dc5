// Cell and index entry accounting of the retransmission buffer
//
// We count free cells, reserved cells and each session's load and index entries, and publish
// cells_avail and cells_room for the trigger decision. A reservation arrives late in its cycle,
// so it is registered first and enters the counters a cycle later. The published values subtract
// the reservation registered in the last cycle, so they are exactly what they would be without
// the register.
module otoe_rtx_room #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    scfg_valid,
    scfg_session,
    scfg_quota,
    rsv_valid,
    rsv_session,
    rsv_cells,
    rel_valid,
    rel_session,
    rel_cells,
    hrel_valid,
    hrel_session,
    hrel_cells,
    end_valid,
    end_session,
    end_cells,
    alloc_valid,
    splice_valid,
    splice_session,
    splice_cells,
    drop_valid,
    drop_session,
    commit_done,
    commit_session,
    commit_gen,
    commit_slots,
    slot_rel_valid,
    slot_rel_session,
    slot_rel_count,
    release_valid,
    release_session,
    gen,
    cells_avail,
    cells_room,
    avail_reg,
    rsv_total_reg,
    avail_sum,
    rsv_sum,
    load_reg,
    slots_reg,
    frames_reg,
    sess_drained
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  `include "otoe_rtx_meta.vh"
  localparam CCNT_W = CID_W + 1;
  localparam QUOTA_W = 12;
  localparam FC_W = LEN_W - 5;
  localparam ACC_W = (CCNT_W > FC_W ? CCNT_W : FC_W) + 2;
  localparam ROOM_W = (CCNT_W > QUOTA_W ? CCNT_W : QUOTA_W) + 1;
  localparam [ROOM_W-1:0] ROOM_MAX = (1 << CCNT_W) - 1;
  localparam ENT_W = 10;
  localparam [ENT_W-1:0] ENTRIES = 256;

  input wire clk;
  input wire rst;

  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [QUOTA_W-1:0] scfg_quota;

  input wire rsv_valid;
  input wire [SID_W-1:0] rsv_session;
  input wire [FC_W-1:0] rsv_cells;
  input wire rel_valid;
  input wire [SID_W-1:0] rel_session;
  input wire [FC_W-1:0] rel_cells;
  input wire hrel_valid;
  input wire [SID_W-1:0] hrel_session;
  input wire [FC_W-1:0] hrel_cells;
  input wire end_valid;
  input wire [SID_W-1:0] end_session;
  input wire [FC_W-1:0] end_cells;
  input wire alloc_valid;
  input wire splice_valid;
  input wire [SID_W-1:0] splice_session;
  input wire [FC_W-1:0] splice_cells;
  input wire drop_valid;
  input wire [SID_W-1:0] drop_session;

  input wire commit_done;
  input wire [SID_W-1:0] commit_session;
  input wire [GEN_W-1:0] commit_gen;
  input wire [4:0] commit_slots;
  input wire slot_rel_valid;
  input wire [SID_W-1:0] slot_rel_session;
  input wire [4:0] slot_rel_count;
  input wire release_valid;
  input wire [SID_W-1:0] release_session;
  input wire [SESSIONS*GEN_W-1:0] gen;

  output wire [CCNT_W-1:0] cells_avail;
  output reg [SESSIONS*CCNT_W-1:0] cells_room;

  // Counters the bound checker of the buffer watches
  output reg [CCNT_W-1:0] avail_reg;
  output reg [CCNT_W-1:0] rsv_total_reg;
  output reg [ACC_W-1:0] avail_sum;
  output reg [ACC_W-1:0] rsv_sum;
  output reg [SESSIONS*CCNT_W-1:0] load_reg;
  output reg [SESSIONS*ENT_W-1:0] slots_reg;
  output reg [SESSIONS*ENT_W-1:0] frames_reg;
  output wire [SESSIONS-1:0] sess_drained;

  function automatic [ACC_W-1:0] widen_count;
    input [CCNT_W-1:0] count;
    begin
      widen_count = {{(ACC_W - CCNT_W) {1'b0}}, count};
    end
  endfunction

  function automatic [ACC_W-1:0] widen_frame;
    input [FC_W-1:0] count;
    begin
      widen_frame = {{(ACC_W - FC_W) {1'b0}}, count};
    end
  endfunction

  reg  [          CCNT_W-1:0] avail_next;
  reg  [          CCNT_W-1:0] rsv_total_next;
  reg  [ SESSIONS*CCNT_W-1:0] load_next;
  reg  [SESSIONS*QUOTA_W-1:0] quota_reg;
  reg  [SESSIONS*QUOTA_W-1:0] quota_next;
  reg  [ SESSIONS*ROOM_W-1:0] room_reg;
  reg  [ SESSIONS*ROOM_W-1:0] room_next;
  reg  [        SESSIONS-1:0] full_reg;
  reg  [        SESSIONS-1:0] full_next;
  reg  [        SESSIONS-1:0] last_reg;
  reg  [        SESSIONS-1:0] last_next;
  reg  [  SESSIONS*ENT_W-1:0] slots_next;
  reg  [  SESSIONS*ENT_W-1:0] frames_next;
  reg  [        SESSIONS-1:0] split_reg;
  reg  [        SESSIONS-1:0] drained_reg;
  reg  [        SESSIONS-1:0] drained_next;
  reg  [        SESSIONS-1:0] split_next;

  // Reservation of the last cycle
  reg  [        SESSIONS-1:0] held_hit_reg;
  reg  [        SESSIONS-1:0] held_hit_next;
  reg                         held_valid_reg;
  reg  [           SID_W-1:0] held_session_reg;
  reg  [            FC_W-1:0] held_cells_reg;

  reg  [           ACC_W-1:0] load_sum;
  reg  [          ROOM_W-1:0] room_sum;
  reg  [           ENT_W-1:0] slots_sum;
  reg  [           ENT_W-1:0] frames_sum;
  reg  [           ENT_W:0]   entry_sum;
  reg  [          ROOM_W-1:0] out_sum;
  reg                         out_frame;
  integer                     sess_index;

  wire [            FC_W-1:0] held_cells = held_cells_reg & {FC_W{held_valid_reg}};

  always @* begin
    held_hit_next = {SESSIONS{1'b0}};
    if (rsv_valid) begin
      held_hit_next[rsv_session] = 1'b1;
    end
  end

  // Quotas from the configuration
  always @* begin
    quota_next = quota_reg;
    if (scfg_valid) begin
      quota_next[scfg_session*QUOTA_W+:QUOTA_W] = scfg_quota;
    end
  end

  // Counters
  always @* begin
    avail_sum = widen_count(avail_reg) + widen_frame(rel_cells & {FC_W{rel_valid}}) +
        widen_frame(hrel_cells & {FC_W{hrel_valid}}) + widen_frame(end_cells & {FC_W{end_valid}}) +
        widen_frame(splice_cells & {FC_W{splice_valid}}) - widen_frame(held_cells);
    avail_next = avail_sum[CCNT_W-1:0];

    rsv_sum = widen_count(rsv_total_reg) + widen_frame(held_cells) -
        widen_frame(rel_cells & {FC_W{rel_valid}}) - widen_frame(hrel_cells & {FC_W{hrel_valid}}) -
        widen_frame(end_cells & {FC_W{end_valid}}) - {{(ACC_W - 1) {1'b0}}, alloc_valid};
    rsv_total_next = rsv_sum[CCNT_W-1:0];

    load_next   = load_reg;
    room_next   = room_reg;
    full_next   = full_reg;
    last_next   = last_reg;
    split_next  = split_reg;
    drained_next = drained_reg;
    slots_next  = slots_reg;
    frames_next = frames_reg;
    load_sum    = {ACC_W{1'b0}};
    room_sum    = {ROOM_W{1'b0}};
    slots_sum   = {ENT_W{1'b0}};
    frames_sum  = {ENT_W{1'b0}};
    entry_sum   = {(ENT_W + 1) {1'b0}};
    for (sess_index = 0; sess_index < SESSIONS; sess_index = sess_index + 1) begin
      load_sum = widen_count(load_reg[sess_index*CCNT_W+:CCNT_W]);
      if (held_valid_reg && held_session_reg == sess_index[SID_W-1:0]) begin
        load_sum = load_sum + widen_frame(held_cells_reg);
      end
      if (rel_valid && rel_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(rel_cells);
      end
      if (hrel_valid && hrel_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(hrel_cells);
      end
      if (end_valid && end_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(end_cells);
      end
      if (splice_valid && splice_session == sess_index[SID_W-1:0]) begin
        load_sum = load_sum - widen_frame(splice_cells);
      end
      load_next[sess_index*CCNT_W+:CCNT_W] = load_sum[CCNT_W-1:0];

      slots_sum = slots_reg[sess_index*ENT_W+:ENT_W];
      if (commit_done && commit_session == sess_index[SID_W-1:0]) begin
        slots_sum = slots_sum + {{(ENT_W - 5) {1'b0}}, commit_slots};
      end
      if (slot_rel_valid && slot_rel_session == sess_index[SID_W-1:0]) begin
        slots_sum = slots_sum - {{(ENT_W - 5) {1'b0}}, slot_rel_count};
      end
      slots_next[sess_index*ENT_W+:ENT_W] = slots_sum;

      // A frame holds an index entry from its reservation until its commit enters the index,
      // rather than until its end, because the entry lands some cycles later.
      frames_sum = frames_reg[sess_index*ENT_W+:ENT_W];
      if (held_valid_reg && held_cells_reg != {FC_W{1'b0}} &&
          held_session_reg == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum + 1'b1;
      end
      if (rel_valid && rel_cells != {FC_W{1'b0}} && rel_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      if (hrel_valid && hrel_cells != {FC_W{1'b0}} && hrel_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      if (drop_valid && drop_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      if (commit_done && commit_session == sess_index[SID_W-1:0]) begin
        frames_sum = frames_sum - 1'b1;
      end
      frames_next[sess_index*ENT_W+:ENT_W] = frames_sum;

      // No cell, index entry or reservation of the session left, whatever its generation
      drained_next[sess_index] = (load_sum[CCNT_W-1:0] == {CCNT_W{1'b0}}) &&
          (slots_sum == {ENT_W{1'b0}}) && (frames_sum == {ENT_W{1'b0}}) && !held_hit_next[sess_index];

      // After a release the next frame opens a group row, so the newest row counts as full
      split_next[sess_index] = split_reg[sess_index];
      if (commit_done && commit_session == sess_index[SID_W-1:0] &&
          commit_gen == gen[sess_index*GEN_W+:GEN_W]) begin
        split_next[sess_index] = 1'b0;
      end
      if (release_valid && release_session == sess_index[SID_W-1:0]) begin
        split_next[sess_index] = 1'b1;
      end
      if (split_next[sess_index] && slots_sum[3:0] != 4'd0) begin
        slots_sum = {slots_sum[ENT_W-1:4], 4'd0} + {{(ENT_W - 5) {1'b0}}, 5'd16};
      end

      // Room before saturation, and whether one more frame would use the last index entry
      room_sum = {{(ROOM_W - QUOTA_W) {1'b0}}, quota_next[sess_index*QUOTA_W+:QUOTA_W]} -
          {{(ROOM_W - CCNT_W) {1'b0}}, load_sum[CCNT_W-1:0]};
      room_next[sess_index*ROOM_W+:ROOM_W] = room_sum;
      entry_sum = {1'b0, slots_sum} + {1'b0, frames_sum};
      full_next[sess_index] = entry_sum >= {1'b0, ENTRIES};
      last_next[sess_index] = entry_sum >= {1'b0, ENTRIES} - 1'b1;
    end
  end

  // Published room, with the held reservation taken off, then saturated
  // The held reservation never exceeds the free cells, so the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] avail_out = widen_count(avail_reg) - widen_frame(held_cells);
  /* verilator lint_on UNUSEDSIGNAL */
  assign cells_avail = avail_out[CCNT_W-1:0];
  assign sess_drained = drained_reg;

  always @* begin
    out_sum   = {ROOM_W{1'b0}};
    out_frame = 1'b0;
    for (sess_index = 0; sess_index < SESSIONS; sess_index = sess_index + 1) begin
      out_frame = held_hit_reg[sess_index] && held_cells_reg != {FC_W{1'b0}};
      out_sum = room_reg[sess_index*ROOM_W+:ROOM_W];
      if (held_hit_reg[sess_index]) begin
        out_sum = out_sum - {{(ROOM_W - FC_W) {1'b0}}, held_cells_reg};
      end
      if (out_sum[ROOM_W-1] || full_reg[sess_index] || (out_frame && last_reg[sess_index])) begin
        cells_room[sess_index*CCNT_W+:CCNT_W] = {CCNT_W{1'b0}};
      end else if (out_sum > ROOM_MAX) begin
        cells_room[sess_index*CCNT_W+:CCNT_W] = {CCNT_W{1'b1}};
      end else begin
        cells_room[sess_index*CCNT_W+:CCNT_W] = out_sum[CCNT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    held_session_reg <= rsv_session;
    held_cells_reg   <= rsv_cells;

    if (rst) begin
      avail_reg      <= CELLS[CCNT_W-1:0];
      rsv_total_reg  <= {CCNT_W{1'b0}};
      load_reg       <= {SESSIONS * CCNT_W{1'b0}};
      quota_reg      <= {SESSIONS * QUOTA_W{1'b0}};
      room_reg       <= {SESSIONS * ROOM_W{1'b0}};
      full_reg       <= {SESSIONS{1'b0}};
      last_reg       <= {SESSIONS{1'b0}};
      slots_reg      <= {SESSIONS * ENT_W{1'b0}};
      frames_reg     <= {SESSIONS * ENT_W{1'b0}};
      split_reg      <= {SESSIONS{1'b0}};
      drained_reg    <= {SESSIONS{1'b1}};
      held_hit_reg   <= {SESSIONS{1'b0}};
      held_valid_reg <= 1'b0;
    end else begin
      avail_reg      <= avail_next;
      rsv_total_reg  <= rsv_total_next;
      load_reg       <= load_next;
      quota_reg      <= quota_next;
      room_reg       <= room_next;
      full_reg       <= full_next;
      last_reg       <= last_next;
      slots_reg      <= slots_next;
      frames_reg     <= frames_next;
      split_reg      <= split_next;
      drained_reg    <= drained_next;
      held_hit_reg   <= held_hit_next;
      held_valid_reg <= rsv_valid;
    end
  end

endmodule
