// Segment index checker, bound into otoe_rtx_index
module otoe_rtx_index_chk #(
    parameter int SESSIONS = 64,
    parameter int GROUPS = 256,
    parameter int SID_W = 6,
    parameter int GID_W = 8,
    parameter int GCNT_W = 9
) (
    input logic              clk,
    input logic              rst,
    input logic [       2:0] q_state_reg,
    input logic [       1:0] q_kind_reg,
    input logic [       4:0] q_count,
    input logic [ SID_W-1:0] q_session_reg,
    input logic              grp_alloc_valid,
    input logic [ GID_W-1:0] grp_alloc_id,
    input logic              grp_free_valid,
    input logic [ GID_W-1:0] grp_free_id,
    input logic              gspare_valid_reg,
    input logic [GCNT_W-1:0] gnever_reg,
    input logic [GCNT_W-1:0] gfl_count_reg
);

  localparam logic [2:0] Q_DEC = 3'd2;
  localparam logic [1:0] OP_RETIRE = 2'd2;

  // Owner of every row handed out, and the number owned
  logic [GROUPS-1:0] owned;
  logic [SID_W-1:0] owner[GROUPS];
  int owned_total;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned       <= '0;
      owned_total <= 0;
    end else begin
      if (grp_alloc_valid) begin
        owned[grp_alloc_id] <= 1'b1;
        owner[grp_alloc_id] <= q_session_reg;
      end
      if (grp_free_valid) owned[grp_free_id] <= 1'b0;
      owned_total <= owned_total + int'(grp_alloc_valid) - int'(grp_free_valid);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // The walker retires only what a peek found, so a retire never meets an empty ring
  a_retire_nonempty: assert property (q_state_reg == Q_DEC && q_kind_reg == OP_RETIRE |-> q_count != 5'd0);

  // A row is taken only as the spare, and returned once, by the ring that owns it
  a_row_alloc_spare: assert property (grp_alloc_valid |-> gspare_valid_reg);
  a_row_alloc_unowned: assert property (grp_alloc_valid |-> !owned[grp_alloc_id]);
  a_row_free_owner: assert property (grp_free_valid |-> owned[grp_free_id] &&
                                     owner[grp_free_id] == q_session_reg);

  // Every row handed out from the never-used range is owned, spare or in the free list
  a_row_count: assert property (owned_total + int'(gfl_count_reg) + int'(gspare_valid_reg) == int'(gnever_reg));

endmodule
