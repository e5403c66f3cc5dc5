// Interrupt cause assertions, bound into otoe_regs_irq
module otoe_regs_irq_chk (
    clk,
    rst,
    write_en,
    write_addr,
    irq_event,
    dup_refused,
    commit_refused,
    irq_cause_reg
);

  `include "otoe_defs.vh"

  localparam logic [AXIL_ADDR_W-1:0] A_IRQ_CAUSE = 16'h0050;

  input logic clk;
  input logic rst;
  input logic write_en;
  input logic [AXIL_ADDR_W-1:0] write_addr;
  input logic [IRQ_W-1:0] irq_event;
  input logic dup_refused;
  input logic commit_refused;
  input logic [IRQ_W-1:0] irq_cause_reg;

  // Causes are sticky until the host clears them
  a_cause_sticky :
  assert property (@(posedge clk) disable iff (rst)
      !(write_en && write_addr == A_IRQ_CAUSE) |=>
      (irq_cause_reg & $past(irq_cause_reg)) == $past(irq_cause_reg));

  // An event or refusal is never lost, also when a clear arrives with it
  a_event_kept :
  assert property (@(posedge clk) disable iff (rst)
      irq_event != '0 |=> (irq_cause_reg & $past(irq_event)) == $past(irq_event));

  a_refusal_kept :
  assert property (@(posedge clk) disable iff (rst) commit_refused |=> irq_cause_reg[IRQ_CFG_ERROR]);

  a_duplicate_kept :
  assert property (@(posedge clk) disable iff (rst) dup_refused |=> irq_cause_reg[IRQ_CFG_ERROR]);

endmodule
