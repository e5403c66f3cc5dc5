// Interrupt cause, mask and moderation registers of otoe_regs
module otoe_regs_irq (
    clk,
    rst,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
    irq_event,
    dup_refused,
    commit_refused,
    cfg_irq_mod_count,
    cfg_irq_mod_time,
    irq
);

`include "otoe_defs.vh"

  // Register addresses
  localparam A_IRQ_CAUSE = 16'h0050;
  localparam A_IRQ_MASK = 16'h0054;
  localparam A_IRQ_MOD_COUNT = 16'h0058;
  localparam A_IRQ_MOD_TIME = 16'h005C;

  input wire clk;
  input wire rst;
  input wire write_en;
  input wire [AXIL_ADDR_W-1:0] write_addr;
  input wire [31:0] write_data;
  input wire [AXIL_ADDR_W-1:0] read_addr;
  output reg [31:0] read_data;
  input wire [IRQ_W-1:0] irq_event;
  input wire dup_refused;
  input wire commit_refused;
  output wire [15:0] cfg_irq_mod_count;
  output wire [31:0] cfg_irq_mod_time;
  output wire irq;

  reg [IRQ_W-1:0] irq_cause_reg;
  reg [IRQ_W-1:0] irq_cause_next;
  reg [IRQ_W-1:0] irq_mask_reg;
  reg [IRQ_W-1:0] irq_mask_next;
  reg irq_reg;
  reg [15:0] irq_mod_count_reg;
  reg [15:0] irq_mod_count_next;
  reg [31:0] irq_mod_time_reg;
  reg [31:0] irq_mod_time_next;

  // Causes and register writes
  always @* begin
    irq_cause_next = irq_cause_reg | irq_event;
    irq_mask_next = irq_mask_reg;
    irq_mod_count_next = irq_mod_count_reg;
    irq_mod_time_next = irq_mod_time_reg;

    if (write_en) begin
      case (write_addr)
        A_IRQ_CAUSE: irq_cause_next = (irq_cause_reg & ~write_data[IRQ_W-1:0]) | irq_event;
        A_IRQ_MASK: irq_mask_next = write_data[IRQ_W-1:0];
        A_IRQ_MOD_COUNT: irq_mod_count_next = write_data[15:0];
        A_IRQ_MOD_TIME: irq_mod_time_next = write_data;
        default: begin
        end
      endcase
    end

    // Refusals are set after the write, so that a clear in the same cycle never loses one
    if (dup_refused || commit_refused) begin
      irq_cause_next[IRQ_CFG_ERROR] = 1'b1;
    end
  end

  // Read mux
  always @* begin
    read_data = 32'd0;
    case (read_addr)
      A_IRQ_CAUSE: read_data = {{(32 - IRQ_W) {1'b0}}, irq_cause_reg};
      A_IRQ_MASK: read_data = {{(32 - IRQ_W) {1'b0}}, irq_mask_reg};
      A_IRQ_MOD_COUNT: read_data = {16'd0, irq_mod_count_reg};
      A_IRQ_MOD_TIME: read_data = irq_mod_time_reg;
      default: read_data = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_cause_reg <= {IRQ_W{1'b0}};
      irq_mask_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
      irq_mod_count_reg <= 16'd1;
      irq_mod_time_reg <= 32'd0;
    end else begin
      irq_cause_reg <= irq_cause_next;
      irq_mask_reg <= irq_mask_next;
      irq_reg <= |(irq_cause_reg & irq_mask_reg);
      irq_mod_count_reg <= irq_mod_count_next;
      irq_mod_time_reg <= irq_mod_time_next;
    end
  end

  assign cfg_irq_mod_count = irq_mod_count_reg;
  assign cfg_irq_mod_time = irq_mod_time_reg;
  assign irq = irq_reg;

endmodule
