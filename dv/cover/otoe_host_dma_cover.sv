// Cover points of the host DMA: ring wraps, PAD records, completion statuses, interrupts

module otoe_host_dma_cover (
    input wire clk,
    input wire rst,
    input wire [15:0] sq_ci,
    input wire [3:0] sq_size_log2,
    input wire [31:0] rq_pi,
    input wire [4:0] rq_size_log2,
    input wire pad_write,
    input wire header_write,
    input wire [63:0] header,
    input wire irq_fire,
    input wire timer_fire
);
  localparam REC_CPL = 8'd4;

  logic [15:0] sq_ci_prev;
  logic [31:0] rq_pi_prev;
  always_ff @(posedge clk) begin
    sq_ci_prev <= sq_ci;
    rq_pi_prev <= rq_pi;
  end

  // Ring indices taken within the ring, bytes for the receive ring
  wire [15:0] sq_mask = (16'd1 << sq_size_log2) - 16'd1;
  wire [4:0] rq_log2 = rq_size_log2 < 5'd6 ? 5'd6 : (rq_size_log2 > 5'd20 ? 5'd20 : rq_size_log2);
  wire [31:0] rq_mask = (32'd1 << rq_log2) - 32'd1;

  c_sq_wrap:
  cover property (@(posedge clk) disable iff (rst)
    sq_ci != sq_ci_prev && (sq_ci & sq_mask) < (sq_ci_prev & sq_mask));
  c_rq_wrap:
  cover property (@(posedge clk) disable iff (rst)
    rq_pi != rq_pi_prev && (rq_pi & rq_mask) <= (rq_pi_prev & rq_mask));
  c_rq_pad: cover property (@(posedge clk) disable iff (rst) pad_write);

  // Interrupt from the record count and from the moderation timer
  c_irq_count: cover property (@(posedge clk) disable iff (rst) irq_fire && !timer_fire);
  c_irq_timer: cover property (@(posedge clk) disable iff (rst) irq_fire && timer_fire);

  // Sampled from a clocked block with the status as the argument
  covergroup cg_completion_status with function sample (logic [3:0] status);
    option.per_instance = 0;
    cp_status: coverpoint status {
      bins ok = {4'd0};
      bins bad_state = {4'd1};
      bins too_long = {4'd2};
      bins not_supported = {4'd3};
      bins dma_error = {4'd4};
      bins bad_opcode = {4'd5};
    }
  endgroup
  cg_completion_status u_status = new;

  always_ff @(posedge clk) if (!rst && header_write && header[7:0] == REC_CPL) u_status.sample(header[27:24]);
endmodule
