// Cell free list proof harness for otoe_rtx_buf, with the writer, walker, index, reader and room
// cut out in the script
`include "otoe_defs.vh"

module rtx_cells_free #(
    parameter int CELLS = 16
) (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic scfg_valid,
    input logic [1:0] scfg_session,
    input logic [SCFG_W-1:0] scfg_data,
    input logic rsv_valid,
    input logic [1:0] rsv_session,
    input logic [LEN_W-1:0] rsv_len,
    input logic rsv_rel_valid,
    input logic [1:0] rsv_rel_session,
    input logic [LEN_W-1:0] rsv_rel_len,
    input logic hrel_valid,
    input logic [1:0] hrel_session,
    input logic [LEN_W-1:0] hrel_len,
    input logic cw_start_valid,
    input logic [1:0] cw_start_session,
    input logic [SEQ_W-1:0] cw_start_seq,
    input logic [LEN_W-1:0] cw_start_len,
    input logic cw_word_valid,
    input logic [WORD256_W-1:0] cw_word_data,
    input logic cw_end_valid,
    input logic cw_end_commit,
    input logic [15:0] cw_end_sum,
    input logic rbu_valid,
    input logic [1:0] rbu_session,
    input logic [RBU_W-1:0] rbu_op,
    input logic [SEQ_W-1:0] rbu_seq,
    input logic lk_valid,
    input logic lk_maybe_more,
    input logic [1:0] lk_session,
    input logic [SEQ_W-1:0] lk_seq,
    input logic ah_valid,
    input logic [1:0] ah_session,
    input logic [SEQ_W-1:0] ah_seq,
    input logic rr_req_valid,
    input logic [1:0] rr_req_session,
    input logic [SEQ_W-1:0] rr_req_seq,
    input logic rr_data_ready,
    input logic rr_abort
);

  localparam int SESSIONS = 4;
  localparam int CID_W = $clog2(CELLS);
  localparam int CCNT_W = CID_W + 1;
  localparam int FC_W = 11;
  localparam int SID_W = 2;
  localparam int PLACE_W = 6;
  `include "otoe_rtx_meta.vh"

  // Cell owners
  localparam logic [2:0] NEVER = 3'd0;
  localparam logic [2:0] SPARE = 3'd1;
  localparam logic [2:0] FREE = 3'd2;
  localparam logic [2:0] OPEN = 3'd3;
  localparam logic [2:0] CLOSED = 3'd4;

  otoe_rtx_buf #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_data       (scfg_data),
      .cells_avail     (),
      .cells_room      (),
      .sess_drained    (),
      .rsv_valid       (rsv_valid),
      .rsv_session     (rsv_session),
      .rsv_len         (rsv_len),
      .rsv_rel_valid   (rsv_rel_valid),
      .rsv_rel_session (rsv_rel_session),
      .rsv_rel_len     (rsv_rel_len),
      .hrel_valid      (hrel_valid),
      .hrel_session    (hrel_session),
      .hrel_len        (hrel_len),
      .cw_start_valid  (cw_start_valid),
      .cw_start_session(cw_start_session),
      .cw_start_seq    (cw_start_seq),
      .cw_start_len    (cw_start_len),
      .cw_word_valid   (cw_word_valid),
      .cw_word_data    (cw_word_data),
      .cw_end_valid    (cw_end_valid),
      .cw_end_commit   (cw_end_commit),
      .cw_end_sum      (cw_end_sum),
      .rbu_valid       (rbu_valid),
      .rbu_session     (rbu_session),
      .rbu_op          (rbu_op),
      .rbu_seq         (rbu_seq),
      .lk_valid        (lk_valid),
      .lk_maybe        (lk_valid || lk_maybe_more),
      .lk_session      (lk_session),
      .lk_seq          (lk_seq),
      .ah_valid        (ah_valid),
      .ah_session      (ah_session),
      .ah_seq          (ah_seq),
      .rr_req_valid    (rr_req_valid),
      .rr_req_ready    (),
      .rr_req_session  (rr_req_session),
      .rr_req_seq      (rr_req_seq),
      .rr_rsp_valid    (),
      .rr_rsp_found    (),
      .rr_rsp_seq      (),
      .rr_rsp_len      (),
      .rr_rsp_sum      (),
      .rr_data_valid   (),
      .rr_data_ready   (rr_data_ready),
      .rr_data         (),
      .rr_data_last    (),
      .rr_stale        (),
      .rr_abort        (rr_abort)
  );

  // Buffer state
  logic [CCNT_W-1:0] never_used;
  logic [CID_W-1:0] spare;
  logic spare_valid;
  logic [CID_W-1:0] free_head;
  logic [CCNT_W-1:0] free_cnt;
  logic pop_d1;
  logic pop_grant;
  logic link_valid;
  logic [CID_W-1:0] link_from;
  logic [CID_W-1:0] link_to;
  logic splice_valid;
  logic [CID_W-1:0] splice_first;
  logic [FC_W-1:0] splice_cells;
  logic [META_W-1:0] meta_rdata;
  logic [CELLS*META_W-1:0] meta_rows;
  logic [CID_W-1:0] next_of[CELLS];

  assign never_used = dut.never_used_reg;
  assign spare = dut.spare_reg;
  assign spare_valid = dut.spare_valid_reg;
  assign free_head = dut.free_head_reg;
  assign free_cnt = dut.free_cnt_reg;
  assign pop_d1 = dut.pop_d1_reg;
  assign pop_grant = dut.pop_grant;
  assign link_valid = dut.link_valid_reg;
  assign link_from = dut.link_from_reg;
  assign link_to = dut.link_to_reg;
  assign splice_valid = dut.splice_valid;
  assign splice_first = dut.splice_first;
  assign splice_cells = dut.splice_cells;
  assign meta_rdata = dut.meta_rdata;
  assign meta_rows = dut.u_meta_ram.mem_flat;

  for (genvar q = 0; q < CELLS; q++) begin : g_next
    assign next_of[q] = meta_rows[q*META_W+M_NEXT+:CID_W];
  end

  // Cut unit outputs
  logic do_alloc;
  logic do_end;
  logic [FC_W-1:0] wf_alloc;
  logic [CID_W-1:0] wf_prev;
  logic desc_wr_req;
  logic [META_W-1:0] desc_row;
  logic drop_req;
  logic [CID_W-1:0] cq_first;
  logic [CID_W-1:0] cq_last;
  logic [FC_W-1:0] cq_cells;
  logic walk_splice_req;
  logic [CID_W-1:0] walk_first;
  logic [CID_W-1:0] walk_last;
  logic [FC_W-1:0] walk_cells;

  assign do_alloc = dut.do_alloc;
  assign do_end = dut.do_end;
  assign wf_alloc = dut.wf_alloc_reg;
  assign wf_prev = dut.wf_prev_reg;
  assign desc_wr_req = dut.desc_wr_req;
  assign desc_row = dut.desc_row;
  assign drop_req = dut.drop_req;
  assign cq_first = dut.cq_first;
  assign cq_last = dut.cq_last;
  assign cq_cells = dut.cq_cells;
  assign walk_splice_req = dut.walk_splice_req;
  assign walk_first = dut.walk_splice_first;
  assign walk_last = dut.walk_splice_last;
  assign walk_cells = dut.walk_splice_cells;

  // Cell map: owner, place in its list, and for a chain its head cell and, on the head, its length.
  // A free cell's place is its distance from the free head.
  logic [2:0] owner[CELLS];
  logic [PLACE_W-1:0] place[CELLS];
  logic [CID_W-1:0] head[CELLS];
  logic [CCNT_W-1:0] length[CELLS];
  logic [CCNT_W-1:0] frame_len;
  logic [CID_W-1:0] frame_head;
  logic [CID_W-1:0] frame_last;
  logic first_cycle = 1'b1;

  wire fill = !do_alloc && !spare_valid && never_used != CCNT_W'(CELLS);

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      for (int q = 0; q < CELLS; q++) owner[q] <= NEVER;
      frame_len <= '0;
    end else begin
      for (int q = 0; q < CELLS; q++) begin
        if (fill && never_used == CCNT_W'(q)) owner[q] <= SPARE;

        if (do_alloc && spare == CID_W'(q)) begin
          owner[q] <= OPEN;
          place[q] <= PLACE_W'(frame_len);
          head[q]  <= frame_len == '0 ? spare : frame_head;
        end

        if (do_end && owner[q] == OPEN) owner[q] <= CLOSED;
        if (do_end && frame_len != '0 && frame_head == CID_W'(q)) length[q] <= frame_len;

        if (pop_grant && owner[q] == FREE) begin
          if (free_head == CID_W'(q)) owner[q] <= SPARE;
          place[q] <= place[q] - 1'b1;
        end

        if (splice_valid) begin
          if (owner[q] == CLOSED && head[q] == splice_first) owner[q] <= FREE;
          else if (owner[q] == FREE) place[q] <= place[q] + PLACE_W'(splice_cells[CCNT_W-1:0]);
        end
      end

      if (do_alloc) begin
        frame_len  <= frame_len + 1'b1;
        frame_last <= spare;
        if (frame_len == '0) frame_head <= spare;
      end
      if (do_end) frame_len <= '0;
    end
  end

  // A closed chain named by its head, last cell and length
  function automatic logic whole_chain(input logic [CID_W-1:0] first, input logic [CID_W-1:0] last,
                                       input logic [FC_W-1:0] cells);
    return owner[first] == CLOSED && head[first] == first && place[first] == '0 &&
        owner[last] == CLOSED && head[last] == first &&
        place[last] + 1'b1 == PLACE_W'(length[first]) && cells == FC_W'(length[first]);
  endfunction

  // Rules of the cut units: the writer takes the spare only with no link pending and names its
  // own frame, a descriptor goes to a closed chain's head with its second cell, and only whole
  // closed chains are dropped or retired
  always_comb begin
    if (first_cycle) assume (rst);
    if (!rst) begin
      if (do_alloc) begin
        assume (spare_valid && !link_valid && !do_end);
        assume (wf_alloc == FC_W'(frame_len));
        assume (frame_len == '0 || wf_prev == frame_last);
      end
      if (desc_wr_req) begin
        assume (owner[cq_first] == CLOSED && head[cq_first] == cq_first && place[cq_first] == '0);
        for (int q = 0; q < CELLS; q++) begin
          if (owner[q] == CLOSED && head[q] == cq_first && place[q] == PLACE_W'(1))
            assume (desc_row[M_NEXT+:CID_W] == CID_W'(q));
        end
      end
      if (drop_req) assume (whole_chain(cq_first, cq_last, cq_cells));
      if (walk_splice_req) assume (whole_chain(walk_first, walk_last, walk_cells));
    end
  end

  // Free head, which the popped cell's next pointer replaces a cycle after the pop
  logic [CID_W-1:0] head_now;
  assign head_now = pop_d1 ? meta_rdata[M_NEXT+:CID_W] : free_head;

  // Cells by owner, with the closed chains summed by their lengths
  logic [8:0] held_sum;
  logic [8:0] cell_sum;

  always_comb begin
    held_sum = '0;
    for (int q = 0; q < CELLS; q++) begin
      if (owner[q] == CLOSED && head[q] == CID_W'(q)) held_sum = held_sum + 9'(length[q]);
    end
    cell_sum = 9'(CELLS) - 9'(never_used) + 9'(spare_valid) + 9'(free_cnt) + 9'(frame_len) + held_sum;
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // Allocation takes a free cell, the head of the list
      if (pop_grant) assert (owner[free_head] == FREE && place[free_head] == '0);

      // Never-used range and spare
      assert (never_used <= CCNT_W'(CELLS));
      assert (!(pop_grant && splice_valid));
      for (int q = 0; q < CELLS; q++) begin
        assert ((owner[q] == NEVER) == (CCNT_W'(q) >= never_used));
        assert ((owner[q] == SPARE) == (spare_valid && spare == CID_W'(q)));
        assert (owner[q] <= CLOSED);
      end

      // Cells accounted for
      assert (cell_sum == 9'(CELLS));

      // Free list: the head and then each next pointer in place order, every free cell once
      if (free_cnt != '0) assert (owner[head_now] == FREE && place[head_now] == '0);
      for (int q = 0; q < CELLS; q++) begin
        if (owner[q] == FREE) begin
          assert (place[q] < PLACE_W'(free_cnt));
          if (place[q] + 1'b1 < PLACE_W'(free_cnt))
            assert (owner[next_of[q]] == FREE && place[next_of[q]] == place[q] + 1'b1);
          for (int r = q + 1; r < CELLS; r++) begin
            if (owner[r] == FREE) assert (place[r] != place[q]);
          end
        end
      end

      // Open frame
      assert (frame_len <= CCNT_W'(CELLS));
      if (frame_len != '0) begin
        assert (owner[frame_head] == OPEN && place[frame_head] == '0);
        assert (owner[frame_last] == OPEN && place[frame_last] + 1'b1 == PLACE_W'(frame_len));
      end
      for (int q = 0; q < CELLS; q++) begin
        if (owner[q] == OPEN) begin
          assert (head[q] == frame_head && place[q] < PLACE_W'(frame_len));
          if (place[q] + 1'b1 < PLACE_W'(frame_len) && !(link_valid && link_from == CID_W'(q)))
            assert (owner[next_of[q]] == OPEN && place[next_of[q]] == place[q] + 1'b1);
          for (int r = q + 1; r < CELLS; r++) begin
            if (owner[r] == OPEN) assert (place[r] != place[q]);
          end
        end
      end

      // Closed chains
      for (int q = 0; q < CELLS; q++) begin
        if (owner[q] == CLOSED) begin
          assert (owner[head[q]] == CLOSED && head[head[q]] == head[q] && place[head[q]] == '0);
          assert (place[q] < PLACE_W'(length[head[q]]));
          if (place[q] + 1'b1 < PLACE_W'(length[head[q]]) && !(link_valid && link_from == CID_W'(q)))
            assert (owner[next_of[q]] == CLOSED && head[next_of[q]] == head[q] &&
                    place[next_of[q]] == place[q] + 1'b1);
          for (int r = q + 1; r < CELLS; r++) begin
            if (owner[r] == CLOSED && head[r] == head[q]) assert (place[r] != place[q]);
          end
          if (head[q] == CID_W'(q)) assert (length[q] != '0);
        end
      end

      // Pending link, from the last cell but one of a frame to its last
      if (link_valid) begin
        assert (owner[link_from] == OPEN || owner[link_from] == CLOSED);
        assert (owner[link_to] == owner[link_from] && head[link_to] == head[link_from]);
        assert (place[link_to] == place[link_from] + 1'b1);
      end
    end
  end

endmodule
