// Retransmission buffer checker, bound into otoe_rtx_buf
module otoe_rtx_buf_chk #(
    parameter int SESSIONS = 64,
    parameter int CELLS = 2048,
    parameter int SID_W = 6,
    parameter int CID_W = 11,
    parameter int CCNT_W = 12,
    parameter int FC_W = 11,
    parameter int ACC_W = 14,
    parameter int META_W = 78,
    // The buffer's own testbench reserves frames before a release and starts them after it,
    // which the scheduler's release rule keeps from happening in the engine
    parameter bit PARK_REACHABLE = 0
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            cw_start_valid,
    input logic                            cw_end_valid,
    input logic                            cw_word_valid,
    input logic                            ctl_in_valid,
    input logic                            ctl_in_ready,
    input logic                            word_in_ready,
    input logic                            rsv_valid,
    input logic [               SID_W-1:0] rsv_session,
    input logic [                FC_W-1:0] rsv_cells,
    input logic                            rsv_rel_valid,
    input logic [               SID_W-1:0] rsv_rel_session,
    input logic [                FC_W-1:0] rel_cells,
    input logic                            hrel_valid,
    input logic [               SID_W-1:0] hrel_session,
    input logic [                FC_W-1:0] hrel_cells,
    input logic                            do_alloc,
    input logic                            do_end,
    input logic [                FC_W-1:0] end_rem,
    input logic [               SID_W-1:0] wf_session_reg,
    input logic [                FC_W-1:0] wf_alloc_reg,
    input logic [                FC_W-1:0] wf_rsv_reg,
    input logic [               CID_W-1:0] wf_first_reg,
    input logic [               CID_W-1:0] spare_reg,
    input logic                            spare_valid_reg,
    input logic [               CID_W-1:0] free_head_reg,
    input logic                            pop_grant,
    input logic                            pop_d1_reg,
    input logic [              META_W-1:0] meta_rdata,
    input logic [              CCNT_W-1:0] avail_reg,
    input logic [              CCNT_W-1:0] cells_avail,
    input logic [              CCNT_W-1:0] rsv_total_reg,
    input logic [              CCNT_W-1:0] never_used_reg,
    input logic [              CCNT_W-1:0] free_cnt_reg,
    input logic [               ACC_W-1:0] avail_sum,
    input logic [               ACC_W-1:0] rsv_sum,
    input logic [     SESSIONS*CCNT_W-1:0] load_reg,
    input logic [       SESSIONS*10-1:0]   slots_reg,
    input logic [       SESSIONS*10-1:0]   frames_reg,
    input logic                            splice_valid,
    input logic [               SID_W-1:0] splice_session,
    input logic [               CID_W-1:0] splice_first,
    input logic [                FC_W-1:0] splice_cells,
    input logic                            pin_valid,
    input logic [               CID_W-1:0] pin_cell,
    input logic                            grp_alloc_valid,
    input logic [$clog2(CELLS/16+2*SESSIONS)-1:0] grp_alloc_id,
    input logic                            grp_free_valid,
    input logic [$clog2(CELLS/16+2*SESSIONS)-1:0] grp_free_id,
    input logic                            grp_starved,
    input logic                            ring_full,
    input logic                            commit_hold,
    input logic                            commit_done,
    input logic [               SID_W-1:0] commit_session,
    input logic                            slot_rel_valid,
    input logic [               SID_W-1:0] slot_rel_session,
    input logic                            rr_req_valid,
    input logic                            rr_req_ready,
    input logic [               SID_W-1:0] rr_req_session,
    input logic [                    31:0] rr_req_seq,
    input logic                            rr_rsp_valid,
    input logic                            rr_rsp_found,
    input logic                            rr_data_valid,
    input logic                            rr_data_ready,
    input logic [                   255:0] rr_data,
    input logic                            rr_data_last,
    input logic                            rr_abort
);

  localparam int GROUPS = CELLS / 16 + 2 * SESSIONS;

  // Owned cells, each tagged with its frame's head cell, and owned group rows
  logic [CELLS-1:0] cell_owned;
  logic [CID_W-1:0] cell_head[CELLS];
  int seg_cells[CELLS];
  int owned_total;
  logic [GROUPS-1:0] grp_owned;
  int groups[SESSIONS];
  int reserved[SESSIONS];
  logic [CID_W-1:0] alloc_head;

  assign alloc_head = wf_alloc_reg == '0 ? spare_reg : wf_first_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      cell_owned  <= '0;
      grp_owned   <= '0;
      owned_total <= 0;
      for (int c = 0; c < CELLS; c++) seg_cells[c] <= 0;
      for (int s = 0; s < SESSIONS; s++) begin
        reserved[s] <= 0;
        groups[s]   <= 0;
      end
    end else begin
      automatic int delta_owned = 0;
      if (splice_valid) begin
        for (int c = 0; c < CELLS; c++) begin
          if (cell_owned[c] && cell_head[c] == splice_first) cell_owned[c] <= 1'b0;
        end
        seg_cells[splice_first] <= 0;
        delta_owned -= int'(splice_cells);
      end
      if (do_alloc) begin
        cell_owned[spare_reg] <= 1'b1;
        cell_head[spare_reg]  <= alloc_head;
        seg_cells[alloc_head] <= seg_cells[alloc_head] + 1;
        delta_owned += 1;
      end
      owned_total <= owned_total + delta_owned;

      if (grp_alloc_valid) grp_owned[grp_alloc_id] <= 1'b1;
      if (grp_free_valid) grp_owned[grp_free_id] <= 1'b0;

      for (int s = 0; s < SESSIONS; s++) begin
        automatic int delta = 0;
        automatic int gdelta = 0;
        if (rsv_valid && rsv_session == SID_W'(s)) delta += int'(rsv_cells);
        if (rsv_rel_valid && rsv_rel_session == SID_W'(s)) delta -= int'(rel_cells);
        if (hrel_valid && hrel_session == SID_W'(s)) delta -= int'(hrel_cells);
        if (do_alloc && wf_session_reg == SID_W'(s)) delta -= 1;
        if (do_end && wf_session_reg == SID_W'(s)) delta -= int'(end_rem);
        reserved[s] <= reserved[s] + delta;
        if (grp_alloc_valid && commit_session == SID_W'(s)) gdelta += 1;
        if (grp_free_valid && slot_rel_session == SID_W'(s)) gdelta -= 1;
        groups[s] <= groups[s] + gdelta;
      end
    end
  end

  // Whole-state sums
  logic [31:0] load_total;
  logic reserve_bad;
  logic groups_bad;
  logic entries_bad;

  always_comb begin
    load_total  = 0;
    reserve_bad = 1'b0;
    groups_bad  = 1'b0;
    entries_bad = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      load_total += 32'(load_reg[s*CCNT_W+:CCNT_W]);
      if (reserved[s] < 0) reserve_bad = 1'b1;
      if (groups[s] < 0 || groups[s] > 16) groups_bad = 1'b1;
      if (slots_reg[s*10+:10] > 10'd256 || frames_reg[s*10+:10] > 10'd256) entries_bad = 1'b1;
    end
  end

  // Cells on the free list. A pop takes the head, and a splice puts a whole segment back.
  logic [CELLS-1:0] cell_free;
  logic [CID_W-1:0] free_head_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      cell_free <= '0;
    end else begin
      if (pop_grant) cell_free[free_head_reg] <= 1'b0;
      if (splice_valid) begin
        for (int c = 0; c < CELLS; c++) begin
          if (cell_owned[c] && cell_head[c] == splice_first) cell_free[c] <= 1'b1;
        end
      end
    end
  end

  // The popped cell's next pointer is the head in the cycle after a pop
  assign free_head_now = pop_d1_reg ? meta_rdata[CID_W-1:0] : free_head_reg;

  // Read bookkeeping: one answer per request, words only after a found answer
  logic rsp_owed;
  logic data_open;
  int abort_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_owed   <= 1'b0;
      data_open  <= 1'b0;
      abort_wait <= 0;
    end else begin
      if (rr_rsp_valid || rr_abort) rsp_owed <= 1'b0;
      if (rr_req_valid && rr_req_ready) rsp_owed <= 1'b1;
      if (rr_rsp_valid && rr_rsp_found) data_open <= 1'b1;
      if ((rr_data_valid && rr_data_ready && rr_data_last) || rr_abort) data_open <= 1'b0;
      if (rr_abort) abort_wait <= 1;
      else if (rr_req_ready) abort_wait <= 0;
      else if (abort_wait != 0) abort_wait <= abort_wait + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Queues never overflow, because the output stage cannot be stalled
  a_ctl_room: assert property (ctl_in_valid |-> ctl_in_ready);
  a_word_room: assert property (cw_word_valid |-> word_in_ready);
  a_start_end_apart: assert property (!(cw_start_valid && cw_end_valid));

  // Cell accounting
  a_avail_no_underflow: assert property (!avail_sum[ACC_W-1] && avail_sum <= ACC_W'(CELLS));
  a_rsv_no_underflow: assert property (!rsv_sum[ACC_W-1]);
  a_free_split: assert property (32'(avail_reg) + 32'(rsv_total_reg) ==
                                 CELLS - 32'(never_used_reg) + 32'(free_cnt_reg) + 32'(spare_valid_reg));
  a_owned_split: assert property (owned_total + int'(free_cnt_reg) + int'(spare_valid_reg) +
                                  CELLS - int'(never_used_reg) == CELLS);
  a_conservation: assert property (load_total + 32'(avail_reg) == CELLS);
  a_avail_published: assert property (cells_avail <= avail_reg);
  a_alloc_reserved: assert property (do_alloc |-> wf_alloc_reg < wf_rsv_reg);
  a_reserve_once: assert property (!reserve_bad);

  // A failed host message hands back a reservation that is still held, with its index entry
  a_hrel_held: assert property (hrel_valid |-> reserved[hrel_session] >= int'(hrel_cells));
  a_hrel_entry: assert property (hrel_valid && hrel_cells != '0 |->
                                 frames_reg[hrel_session*10+:10] != 10'd0);

  // Every cell is taken and freed exactly once, a whole segment at a time
  a_alloc_free_cell: assert property (do_alloc |-> !cell_owned[spare_reg]);
  a_splice_head: assert property (splice_valid |-> cell_owned[splice_first] &&
                                  cell_head[splice_first] == splice_first);
  a_splice_whole: assert property (splice_valid |-> seg_cells[splice_first] == int'(splice_cells));
  a_pop_free_cell: assert property (pop_grant |-> cell_free[free_head_reg] && !cell_owned[free_head_reg]);
  a_free_not_owned: assert property ((cell_free & cell_owned) == '0);
  a_free_count: assert property ($countones(cell_free) == int'(free_cnt_reg));
  a_free_head_listed: assert property (free_cnt_reg != '0 |-> cell_free[free_head_now]);
  a_splice_unpinned: assert property (splice_valid && pin_valid |-> splice_first != pin_cell);
  a_pin_owned: assert property (pin_valid |-> cell_owned[pin_cell] && cell_head[pin_cell] == pin_cell);

  // No pin outlives its resend. The pin rises with the found answer and must be gone once the
  // last word has been delivered or the requester has aborted the read.
  a_pin_in_read: assert property (pin_valid |-> data_open || (rr_rsp_valid && rr_rsp_found));
  a_pin_not_after_abort: assert property (rr_abort |=> !pin_valid);

  // Group rows: a commit always finds one, each is taken and returned once, 16 per session at most
  a_commit_finds_row: assert property (!grp_starved);
  a_ring_room: assert property (!ring_full);
  // A release drops every frame reserved under the old connection before it starts, so a
  // commit of the new generation never finds its ring full of old rows, and the park that
  // would wait for the walker to free one is never entered
  a_no_commit_park: assert property (!PARK_REACHABLE -> !commit_hold);
  a_grp_alloc_free: assert property (grp_alloc_valid |-> !grp_owned[grp_alloc_id]);
  a_grp_free_owned: assert property (grp_free_valid |-> grp_owned[grp_free_id]);
  a_grp_alloc_commit: assert property (grp_alloc_valid |-> commit_done);
  a_grp_free_release: assert property (grp_free_valid |-> slot_rel_valid);
  a_groups_bound: assert property (!groups_bad);
  a_entries_bound: assert property (!entries_bad);

  // Read handshakes
  a_req_hold: assume property (rr_req_valid && !rr_req_ready |=>
                               rr_req_valid && $stable(rr_req_session) && $stable(rr_req_seq));
  a_req_idle: assert property (rr_req_valid && rr_req_ready |-> (!rsp_owed || rr_rsp_valid) && !data_open);
  a_rsp_owed: assert property (rr_rsp_valid |-> rsp_owed);
  a_data_found: assert property (rr_data_valid |-> data_open);
  a_data_hold: assert property (rr_data_valid && !rr_data_ready && !rr_abort |=>
                                rr_data_valid && $stable(rr_data) && $stable(rr_data_last));
  a_abort_ready: assert property (abort_wait <= 3);

endmodule
