// Cover points of the fast path: slots, aborts, late fields, decisions and refusals

module otoe_fast_path_cover #(
    parameter SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire s_trig_valid,
    input wire s_trig_accept,
    input wire [3:0] s_trig_reason,
    input wire [3:0] s_trig_tag,
    input wire [1:0] occ,
    input wire [2:0] phase0,
    input wire [2:0] phase1,
    input wire [1:0] strat_abort,
    input wire [1:0] late_hit,
    input wire [1:0] late_miss,
    input wire [1:0] late_take,
    input wire [1:0] late_index,
    input wire [47:0] late_desc0,
    input wire [47:0] late_desc1,
    input wire [3:0] late_got0,
    input wire [3:0] late_got1,
    input wire late_stale,
    input wire dec_stale,
    input wire [1:0] dec_live,
    input wire [1:0] dec_hit,
    input wire wire_slot,
    input wire [7:0] wire_len,
    input wire out_fresh,
    input wire out_fp,
    input wire out_last,
    input wire tx_valid,
    input wire tx_ready,
    input wire tx_last,
    input wire outcome_valid,
    input wire [3:0] outcome_status,
    input wire [$clog2(SESSIONS)-1:0] outcome_session
);
  localparam PH_QUEUED = 3'd0;
  localparam PH_TAKEN = 3'd1;
  localparam PH_LOAD = 3'd2;
  localparam LATE_W = 12;

  // Beat of the frame on the wire, counted as beats are first shown
  logic mid_frame_reg;
  logic [5:0] beat_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      mid_frame_reg <= 1'b0;
      beat_reg      <= 6'd0;
    end else begin
      if (tx_valid && tx_ready) mid_frame_reg <= !tx_last;
      if (tx_valid && tx_ready && tx_last) beat_reg <= 6'd0;
      else if (out_fresh && tx_valid && beat_reg != 6'h3f) beat_reg <= beat_reg + 6'd1;
    end
  end

  wire [2:0] phase[2] = '{phase0, phase1};
  wire wire_abort = out_fp && tx_valid && strat_abort[wire_slot];
  wire fresh_fp = out_fresh && out_fp && tx_valid;

  // Enabled late fields of each slot, and whether this field completes them
  function automatic logic [3:0] enabled(input logic [47:0] desc);
    for (int i = 0; i < 4; i++) enabled[i] = desc[i*LATE_W];
  endfunction
  wire [3:0] got_after[2] = '{late_got0 | (4'd1 << late_index), late_got1 | (4'd1 << late_index)};
  wire [3:0] enabled_mask[2] = '{enabled(late_desc0), enabled(late_desc1)};
  wire [1:0] last_late = {
    late_hit[1] && enabled_mask[1][late_index] && got_after[1] == enabled_mask[1],
    late_hit[0] && enabled_mask[0][late_index] && got_after[0] == enabled_mask[0]
  };

  // Slots
  c_trig_slot0: cover property (@(posedge clk) disable iff (rst) s_trig_accept && !s_trig_tag[0]);
  c_trig_slot1: cover property (@(posedge clk) disable iff (rst) s_trig_accept && s_trig_tag[0]);
  c_trig_behind_slot0:
  cover property (@(posedge clk) disable iff (rst) s_trig_accept && s_trig_tag[0] && occ[0]);
  c_trig_behind_slot1:
  cover property (@(posedge clk) disable iff (rst) s_trig_accept && !s_trig_tag[0] && occ[1]);
  c_tag_reuse:
  cover property (@(posedge clk) disable iff (rst) s_trig_accept && s_trig_tag[3:1] == 3'd0);

  // Aborts by where the frame is
  c_abort_queued:
  cover property (@(posedge clk) disable iff (rst)
    (strat_abort[0] && phase0 == PH_QUEUED) || (strat_abort[1] && phase1 == PH_QUEUED));
  c_abort_before_first_beat:
  cover property (@(posedge clk) disable iff (rst)
    (strat_abort[0] && phase0 == PH_TAKEN) || (strat_abort[1] && phase1 == PH_TAKEN));
  c_abort_first_beat:
  cover property (@(posedge clk) disable iff (rst) wire_abort && fresh_fp && !mid_frame_reg);
  c_abort_inner_beat:
  cover property (@(posedge clk) disable iff (rst)
    wire_abort && fresh_fp && mid_frame_reg && !out_last);
  c_abort_last_beat:
  cover property (@(posedge clk) disable iff (rst) wire_abort && fresh_fp && out_last);
  c_abort_waiting_beat:
  cover property (@(posedge clk) disable iff (rst) wire_abort && !out_fresh && !tx_ready);

  // Late fields
  c_late_taken_streaming:
  cover property (@(posedge clk) disable iff (rst)
    (late_take[0] && phase0 == PH_LOAD) || (late_take[1] && phase1 == PH_LOAD));
  c_late_missed: cover property (@(posedge clk) disable iff (rst) late_miss != 2'b00);
  c_late_with_abort: cover property (@(posedge clk) disable iff (rst) (late_hit & strat_abort) != 2'b00);
  c_last_late_with_abort:
  cover property (@(posedge clk) disable iff (rst) (last_late & strat_abort) != 2'b00);
  c_late_stale: cover property (@(posedge clk) disable iff (rst) late_stale);

  // Decisions that find no open frame
  c_decide_stale: cover property (@(posedge clk) disable iff (rst) dec_stale);
  c_decide_closed: cover property (@(posedge clk) disable iff (rst) dec_live != 2'b00 && dec_hit == 2'b00);

  // Refusal reasons of a trigger
  covergroup cg_trig_refusal with function sample (logic [3:0] reason);
    option.per_instance = 0;
    cp_reason: coverpoint reason {
      bins not_ready = {4'd1};
      bins not_established = {4'd2};
      bins no_window = {4'd3};
      bins no_cwnd = {4'd4};
      bins rate_limited = {4'd5};
      bins busy = {4'd6};
      bins template_invalid = {4'd7};
      bins buffer_full = {4'd8};
    }
  endgroup
  cg_trig_refusal u_refusal = new;

  // The covergroups below are sampled from clocked blocks with their values as
  // arguments. With a clocking event Verilator tests the iff condition before
  // the edge but reads the coverpoints after it.
  always_ff @(posedge clk) if (!rst && s_trig_valid && !s_trig_accept) u_refusal.sample(s_trig_reason);

  // A strategy abort at every beat of a 128-byte order (25 beats). It is
  // sampled with the beat as the argument, because with a clocking event the
  // simulator reads beat_reg after the edge, when the aborted beat has
  // already cleared or advanced it.
  covergroup cg_abort_beat_128 with function sample (logic [5:0] index);
    option.per_instance = 0;
    cp_beat: coverpoint index {bins beat[] = {[0:24]};}
  endgroup
  cg_abort_beat_128 u_abort_beat = new;

  always_ff @(posedge clk)
    if (!rst && wire_abort && fresh_fp && wire_len == 8'd128) u_abort_beat.sample(beat_reg);

  // Aborts, late misses and missing decisions on every session
  covergroup cg_outcome_abort_session with function sample (logic [$clog2(SESSIONS)-1:0] session);
    option.per_instance = 0;
    cp_session: coverpoint session {bins session[] = {[0:SESSIONS-1]};}
  endgroup
  covergroup cg_outcome_late_session with function sample (logic [$clog2(SESSIONS)-1:0] session);
    option.per_instance = 0;
    cp_session: coverpoint session {bins session[] = {[0:SESSIONS-1]};}
  endgroup
  covergroup cg_outcome_nodec_session with function sample (logic [$clog2(SESSIONS)-1:0] session);
    option.per_instance = 0;
    cp_session: coverpoint session {bins session[] = {[0:SESSIONS-1]};}
  endgroup
  cg_outcome_abort_session u_abort_session = new;
  cg_outcome_late_session u_late_session = new;
  cg_outcome_nodec_session u_nodec_session = new;

  always_ff @(posedge clk) begin
    if (!rst && outcome_valid && outcome_status == 4'd1) u_abort_session.sample(outcome_session);
    if (!rst && outcome_valid && outcome_status == 4'd2) u_late_session.sample(outcome_session);
    if (!rst && outcome_valid && outcome_status == 4'd3) u_nodec_session.sample(outcome_session);
  end
endmodule
