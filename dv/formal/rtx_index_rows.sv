// Group row ownership proof harness for otoe_rtx_index, with one tracked row
// Lookups and index operations are free inputs. The walker retires only after a peek that found
// the session's ring non-empty, and only the walker retires, so a retire never meets an empty ring.
`include "otoe_defs.vh"

module rtx_index_rows (
    input logic clk,
    input logic rst,
    input logic lk_req_valid,
    input logic lk_busy_more,
    input logic [3:0] lk_req_tag,
    input logic [1:0] lk_req_session,
    input logic [17:0] lk_req_key,
    input logic [3:0] lk_req_gen,
    input logic op_valid,
    input logic [1:0] op_kind,
    input logic [1:0] op_session,
    input logic [17:0] op_key,
    input logic [3:0] op_cell,
    input logic [3:0] op_gen,
    input logic [3:0] row
);

  localparam int SESSIONS = 4;
  localparam int CELLS = 16;
  localparam int SID_W = 2;
  localparam int KEY_W = 18;
  localparam int GEN_W = 4;
  localparam int GROUPS = CELLS / 16 + 2 * SESSIONS;
  localparam int GID_W = 4;
  localparam int GCNT_W = 4;

  // Summary row
  localparam int S_HEAD = 0;
  localparam int S_COUNT = S_HEAD + 4;
  localparam int S_FILL = S_COUNT + 5;
  localparam int S_RETIRE = S_FILL + 5;
  localparam int S_ENTRY = S_RETIRE + 4;
  localparam int E_GID = KEY_W;
  localparam int E_GEN = E_GID + GID_W;
  localparam int E_LAST = E_GEN + GEN_W;
  localparam int SE_W = E_LAST + 4;
  localparam int SUM_W = S_ENTRY + 16 * SE_W;

  localparam logic [1:0] OP_COMMIT = 2'd0;
  localparam logic [1:0] OP_RETIRE = 2'd2;

  localparam logic [2:0] Q_IDLE = 3'd0;
  localparam logic [2:0] Q_SUM = 3'd1;

  logic first_cycle = 1'b1;
  logic op_ready;
  logic grp_alloc_valid;
  logic [GID_W-1:0] grp_alloc_id;
  logic grp_free_valid;
  logic [GID_W-1:0] grp_free_id;
  logic [SID_W-1:0] commit_session;

  otoe_rtx_index #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .lk_req_valid    (lk_req_valid),
      .lk_busy         (lk_req_valid || lk_busy_more),
      .lk_req_tag      (lk_req_tag),
      .lk_req_session  (lk_req_session),
      .lk_req_key      (lk_req_key),
      .lk_req_gen      (lk_req_gen),
      .lk_meta_valid   (),
      .lk_meta_cell    (),
      .lk_out_valid    (),
      .lk_out_tag      (),
      .lk_out_hit      (),
      .lk_out_cell     (),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_kind         (op_kind),
      .op_session      (op_session),
      .op_key          (op_key),
      .op_cell         (op_cell),
      .op_gen          (op_gen),
      .op_done         (),
      .op_empty        (),
      .op_head         (),
      .commit_done     (),
      .commit_session  (commit_session),
      .commit_gen      (),
      .commit_slots    (),
      .slot_rel_valid  (),
      .slot_rel_session(),
      .slot_rel_count  (),
      .grp_alloc_valid (grp_alloc_valid),
      .grp_alloc_id    (grp_alloc_id),
      .grp_free_valid  (grp_free_valid),
      .grp_free_id     (grp_free_id),
      .grp_starved     (),
      .ring_full       (),
      .commit_hold     ()
  );

  // Index internals
  logic [SESSIONS*SUM_W-1:0] sum_rows;
  logic [GROUPS*GID_W-1:0] free_rows;
  logic [SUM_W-1:0] sum_rdata;
  logic [GID_W-1:0] gfl_rdata;
  logic [2:0] q_state;
  logic [SID_W-1:0] q_session;
  logic [SUM_W-1:0] q_sum;
  logic init_busy;
  logic [SID_W-1:0] init_row;
  logic [GCNT_W-1:0] gnever;
  logic [GCNT_W-1:0] gfl_count;
  logic [GID_W-1:0] gfl_rd;
  logic [GID_W-1:0] gfl_wr;
  logic gspare_valid;
  logic [GID_W-1:0] gspare_id;

  assign sum_rows = dut.u_sum_ram.mem_flat;
  assign free_rows = dut.u_gfl_ram.mem_flat;
  assign sum_rdata = dut.sum_rdata;
  assign gfl_rdata = dut.gfl_rdata;
  assign q_state = dut.q_state_reg;
  assign q_session = dut.q_session_reg;
  assign q_sum = dut.q_sum_reg;
  assign init_busy = dut.init_busy_reg;
  assign init_row = dut.init_row_reg;
  assign gnever = dut.gnever_reg;
  assign gfl_count = dut.gfl_count_reg;
  assign gfl_rd = dut.gfl_rd_reg;
  assign gfl_wr = dut.gfl_wr_reg;
  assign gspare_valid = dut.gspare_valid_reg;
  assign gspare_id = dut.gspare_id;

  function automatic logic [SUM_W-1:0] sum_of(input logic [SID_W-1:0] session);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (session == s) sum = sum_rows[s*SUM_W+:SUM_W];
    end
    return sum;
  endfunction

  function automatic logic [GID_W-1:0] free_at(input logic [GID_W-1:0] pos);
    logic [GID_W-1:0] id;
    id = '0;
    for (int p = 0; p < GROUPS; p++) begin
      if (pos == p) id = free_rows[p*GID_W+:GID_W];
    end
    return id;
  endfunction

  function automatic logic [4:0] count_of(input logic [SUM_W-1:0] sum);
    return sum[S_COUNT+:5];
  endfunction

  function automatic logic live_at(input logic [SUM_W-1:0] sum, input logic [3:0] entry);
    logic [3:0] age;
    age = entry - sum[S_HEAD+:4];
    return {1'b0, age} < sum[S_COUNT+:5];
  endfunction

  function automatic logic [GID_W-1:0] gid_at(input logic [SUM_W-1:0] sum, input logic [3:0] entry);
    logic [GID_W-1:0] id;
    id = '0;
    for (int i = 0; i < 16; i++) begin
      if (entry == i) id = sum[S_ENTRY+i*SE_W+E_GID+:GID_W];
    end
    return id;
  endfunction

  // Position in the free list ring, counted from its read pointer
  function automatic logic [GID_W-1:0] ring_age(input logic [GID_W-1:0] pos);
    return pos >= gfl_rd ? pos - gfl_rd : 4'(5'(pos) + 5'(GROUPS) - 5'(gfl_rd));
  endfunction

  // The tracked row is any row, the same in every cycle
  logic [GID_W-1:0] row_held;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    row_held <= row;
  end

  always_comb begin
    if (first_cycle) assume (rst);
    if (!first_cycle) assume (row == row_held);
    assume (row < GROUPS);
    assume (op_kind != 2'd3);
    if (!rst && op_valid && op_ready && op_kind == OP_RETIRE) begin
      assume (count_of(sum_of(op_session)) != 5'd0);
    end
  end

  // Tracked row: never used, spare, owned by a session's ring entry, or in the free list
  localparam logic [1:0] R_NEVER = 2'd0;
  localparam logic [1:0] R_SPARE = 2'd1;
  localparam logic [1:0] R_OWNED = 2'd2;
  localparam logic [1:0] R_FREE = 2'd3;

  logic [1:0] r_state;
  logic [SID_W-1:0] r_owner;
  logic [3:0] r_entry;
  logic [GID_W-1:0] r_pos;
  logic refill;

  assign refill = !gspare_valid || dut.gspare_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      r_state <= R_NEVER;
    end else begin
      case (r_state)
        R_NEVER: if (refill && gnever == row) r_state <= R_SPARE;
        R_SPARE: begin
          if (grp_alloc_valid && grp_alloc_id == row) begin
            r_state <= R_OWNED;
            r_owner <= q_session;
            r_entry <= dut.q_append;
          end
        end
        R_OWNED: begin
          if (grp_free_valid && grp_free_id == row) begin
            r_state <= R_FREE;
            r_pos   <= gfl_wr;
          end
        end
        default: if (dut.gfl_ren && gfl_rd == r_pos) r_state <= R_SPARE;
      endcase
    end
  end

  // Whole-state lemmas over the summary rows and the free list
  logic rows_ok;
  logic free_ok;
  logic [7:0] owned_total;
  logic [SUM_W-1:0] sum;

  always_comb begin
    rows_ok = 1'b1;
    owned_total = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      sum = sum_rows[s*SUM_W+:SUM_W];
      if (!init_busy || s < init_row) begin
        owned_total = owned_total + {3'b0, count_of(sum)};
        if (count_of(sum) > 5'd16) rows_ok = 1'b0;
        if (init_busy && count_of(sum) != 5'd0) rows_ok = 1'b0;
        for (int i = 0; i < 16; i++) begin
          if (live_at(sum, 4'(i)) && sum[S_ENTRY+i*SE_W+E_GID+:GID_W] == row &&
              !(r_state == R_OWNED && r_owner == SID_W'(s) && r_entry == 4'(i))) begin
            rows_ok = 1'b0;
          end
        end
      end
    end
    free_ok = 1'b1;
    for (int p = 0; p < GROUPS; p++) begin
      if (ring_age(GID_W'(p)) < gfl_count && free_rows[p*GID_W+:GID_W] == row &&
          !(r_state == R_FREE && r_pos == GID_W'(p))) begin
        free_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // Each row is taken only as the spare and returned only by the ring that owns it
      if (grp_alloc_valid) assert (gspare_valid);
      if (grp_alloc_valid && grp_alloc_id == row) assert (r_state == R_SPARE);
      if (grp_free_valid && grp_free_id == row) assert (r_state == R_OWNED && r_owner == q_session);

      // Free list shape and row conservation
      assert (gnever <= 4'(GROUPS) && gfl_count <= 4'(GROUPS));
      assert (gfl_rd < 4'(GROUPS) && gfl_wr < 4'(GROUPS));
      assert ({1'b0, gfl_wr} == ({1'b0, gfl_rd} + {1'b0, gfl_count} >= 5'(GROUPS) ?
                                 {1'b0, gfl_rd} + {1'b0, gfl_count} - 5'(GROUPS) :
                                 {1'b0, gfl_rd} + {1'b0, gfl_count}));
      assert (!init_busy || owned_total == '0 && gfl_count == '0);
      assert (owned_total + {4'b0, gfl_count} + {7'b0, gspare_valid} == {4'b0, gnever});
      assert (!init_busy || (q_state == Q_IDLE && !dut.hold_reg));
      assert (!gspare_valid || dut.gspare_ram_reg || gspare_id < gnever);

      // The sequencer's copy of the row it works on
      if (q_state == Q_SUM) assert (sum_rdata == sum_of(q_session));
      if (q_state != Q_IDLE && q_state != Q_SUM) assert (q_sum == sum_of(q_session));
      assert (q_state <= 3'd4);
      if (q_state != Q_IDLE) assert (dut.q_kind_reg != 2'd3);
      if (q_state != Q_IDLE && dut.q_kind_reg == OP_RETIRE) begin
        assert (count_of(sum_of(q_session)) != 5'd0);
      end

      // Tracked row
      assert (rows_ok);
      assert (free_ok);
      assert ((r_state == R_NEVER) == (gnever <= row));
      assert ((r_state == R_SPARE) == (gspare_valid && gspare_id == row));
      if (r_state == R_OWNED) begin
        assert (!init_busy);
        assert (live_at(sum_of(r_owner), r_entry));
        assert (gid_at(sum_of(r_owner), r_entry) == row);
      end
      if (r_state == R_FREE) begin
        assert (r_pos < 4'(GROUPS));
        assert (ring_age(r_pos) < gfl_count);
        assert (free_at(r_pos) == row);
      end
    end
  end

  always_comb begin
    if (!rst) begin
      cover (r_state == R_FREE && grp_alloc_valid && grp_alloc_id != row && gnever == 4'(GROUPS));
      cover (r_state == R_SPARE && dut.gspare_ram_reg && grp_alloc_valid);
    end
  end

endmodule
