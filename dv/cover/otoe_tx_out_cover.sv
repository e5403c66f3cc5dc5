// Cover points of the output stage: triggers around the end of builder frames

module otoe_tx_out_cover #(
    parameter TXK_W = 3
) (
    input wire clk,
    input wire rst,
    input wire frame_end,
    input wire out_fp,
    input wire [TXK_W-1:0] kind,
    input wire raw,
    input wire trig_accept
);
  localparam KIND_DATA = 3'd1;
  localparam KIND_ACK = 3'd5;
  localparam AGE_MAX = 4'd15;

  // Cycles since the last accepted trigger and since the last host and ACK frame ends,
  // 0 in the cycle of the event itself
  logic [3:0] trig_age_reg;
  logic [3:0] host_age_reg;
  logic [3:0] ack_age_reg;
  wire host_end = frame_end && !out_fp && kind == KIND_DATA && !raw;
  wire ack_end = frame_end && !out_fp && kind == KIND_ACK;
  wire [3:0] trig_age = trig_accept ? 4'd0 : trig_age_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      trig_age_reg <= AGE_MAX;
      host_age_reg <= AGE_MAX;
      ack_age_reg  <= AGE_MAX;
    end else begin
      trig_age_reg <= trig_accept ? 4'd1 : (trig_age_reg == AGE_MAX ? AGE_MAX : trig_age_reg + 4'd1);
      host_age_reg <= host_end ? 4'd1 : (host_age_reg == AGE_MAX ? AGE_MAX : host_age_reg + 4'd1);
      ack_age_reg <= ack_end ? 4'd1 : (ack_age_reg == AGE_MAX ? AGE_MAX : ack_age_reg + 4'd1);
    end
  end

  // Trigger 0 to 8 cycles before, or 1 to 5 cycles after, the last beat of a host frame
  covergroup cg_trig_before_host_end with function sample (logic [3:0] age);
    option.per_instance = 0;
    cp_cycles: coverpoint age {
      bins ahead_0 = {4'd0};
      bins ahead_1 = {4'd1};
      bins ahead_2 = {4'd2};
      bins ahead_3 = {4'd3};
      bins ahead_4 = {4'd4};
      bins ahead_5 = {4'd5};
      bins ahead_6 = {4'd6};
      bins ahead_7 = {4'd7};
      bins ahead_8 = {4'd8};
    }
  endgroup

  covergroup cg_trig_after_host_end with function sample (logic [3:0] age);
    option.per_instance = 0;
    cp_cycles: coverpoint age {
      bins behind_1 = {4'd1};
      bins behind_2 = {4'd2};
      bins behind_3 = {4'd3};
      bins behind_4 = {4'd4};
      bins behind_5 = {4'd5};
    }
  endgroup

  // The same around the last beat of a pure ACK, 5 before to 5 after
  covergroup cg_trig_before_ack_end with function sample (logic [3:0] age);
    option.per_instance = 0;
    cp_cycles: coverpoint age {
      bins ahead_0 = {4'd0};
      bins ahead_1 = {4'd1};
      bins ahead_2 = {4'd2};
      bins ahead_3 = {4'd3};
      bins ahead_4 = {4'd4};
      bins ahead_5 = {4'd5};
    }
  endgroup

  covergroup cg_trig_after_ack_end with function sample (logic [3:0] age);
    option.per_instance = 0;
    cp_cycles: coverpoint age {
      bins behind_1 = {4'd1};
      bins behind_2 = {4'd2};
      bins behind_3 = {4'd3};
      bins behind_4 = {4'd4};
      bins behind_5 = {4'd5};
    }
  endgroup

  cg_trig_before_host_end u_before_host = new;
  cg_trig_after_host_end u_after_host = new;
  cg_trig_before_ack_end u_before_ack = new;
  cg_trig_after_ack_end u_after_ack = new;

  // Sampled with the ages as arguments, read before the edge's updates
  always_ff @(posedge clk) begin
    if (!rst && host_end) u_before_host.sample(trig_age);
    if (!rst && trig_accept) u_after_host.sample(host_age_reg);
    if (!rst && ack_end) u_before_ack.sample(trig_age);
    if (!rst && trig_accept) u_after_ack.sample(ack_age_reg);
  end
endmodule
