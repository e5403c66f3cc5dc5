// Global event counters of otoe_regs
module otoe_regs_cnt (
    clk,
    rst,
    read_addr,
    read_data,
    cnt_rxp,
    cnt_rxd,
    cnt_fp,
    cnt_dma,
    cnt_evq_drop,
    cnt_lr
);

`include "otoe_defs.vh"

  localparam COUNTERS = 26;

  // Register addresses
  localparam A_CNT_BASE = 16'h0300;
  localparam A_RX_EVQ_DROP = 16'h0368;

  input wire clk;
  input wire rst;
  input wire [AXIL_ADDR_W-1:0] read_addr;
  output reg [31:0] read_data;

  input wire [CNT_RXP_W-1:0] cnt_rxp;
  input wire [CNT_RXD_W-1:0] cnt_rxd;
  input wire [CNT_FP_W-1:0] cnt_fp;
  input wire [CNT_DMA_W-1:0] cnt_dma;
  input wire cnt_evq_drop;
  input wire [CNT_LR_W-1:0] cnt_lr;

  integer i;

  reg [31:0] counter_reg[0:COUNTERS-1];
  reg [2*COUNTERS-1:0] counter_inc;
  reg [31:0] evq_drop_count_reg;

  // Increments, two bits each because a stale late field and a stale
  // decision can arrive in the same cycle
  always @* begin
    counter_inc = {2 * COUNTERS{1'b0}};
    counter_inc[0*2+:2] = {1'b0, cnt_rxp[CNT_RXP_FRAMES]};
    counter_inc[1*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_FCS]};
    counter_inc[2*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_IPCSUM]};
    counter_inc[3*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_TCPCSUM]};
    counter_inc[4*2+:2] = {1'b0, cnt_rxp[CNT_RXP_MALFORMED]};
    counter_inc[5*2+:2] = {1'b0, cnt_rxp[CNT_RXP_TO_HOST]};
    counter_inc[6*2+:2] = {1'b0, cnt_rxp[CNT_RXP_PAY_FULL]};
    counter_inc[7*2+:2] = {1'b0, cnt_rxp[CNT_RXP_SEGMENTS]};
    counter_inc[8*2+:2] = {1'b0, cnt_rxd[CNT_RXD_RING_DROP]};
    counter_inc[9*2+:2] = {1'b0, cnt_rxd[CNT_RXD_MESSAGES]};
    counter_inc[10*2+:2] = {1'b0, cnt_fp[CNT_FP_ACCEPT]};
    counter_inc[11*2+:2] = {1'b0, cnt_fp[CNT_FP_REFUSE]};
    counter_inc[12*2+:2] = {1'b0, cnt_fp[CNT_FP_COMMIT]};
    counter_inc[13*2+:2] = {1'b0, cnt_fp[CNT_FP_ABORT]};
    counter_inc[14*2+:2] = {1'b0, cnt_fp[CNT_FP_LATE_MISS]};
    counter_inc[15*2+:2] = {1'b0, cnt_fp[CNT_FP_NO_DECISION]};
    counter_inc[16*2+:2] = {1'b0, cnt_fp[CNT_FP_STALE_TAG]} + {1'b0, cnt_fp[CNT_FP_STALE_TAG2]};
    counter_inc[17*2+:2] = {1'b0, cnt_fp[CNT_FP_TX_FRAMES]};
    counter_inc[18*2+:2] = {1'b0, cnt_dma[CNT_DMA_SQ_ENTRIES]};
    counter_inc[19*2+:2] = {1'b0, cnt_dma[CNT_DMA_RQ_RECORDS]};
    counter_inc[20*2+:2] = {1'b0, cnt_dma[CNT_DMA_AXI_ERROR]};
    counter_inc[21*2+:2] = {1'b0, cnt_dma[CNT_DMA_RQ_DROP]};
    counter_inc[22*2+:2] = {1'b0, cnt_lr[CNT_LR_FAST]};
    counter_inc[23*2+:2] = {1'b0, cnt_lr[CNT_LR_RTO]};
    counter_inc[24*2+:2] = {1'b0, cnt_lr[CNT_LR_EPISODE]};
    counter_inc[25*2+:2] = {1'b0, cnt_lr[CNT_LR_RTX]};
  end

  // Read mux
  always @* begin
    read_data = 32'd0;
    if (read_addr == A_RX_EVQ_DROP) begin
      read_data = evq_drop_count_reg;
    end
    if (read_addr >= A_CNT_BASE && read_addr < A_CNT_BASE + COUNTERS * 4) begin
      read_data = counter_reg[read_addr[6:2]];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        counter_reg[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        counter_reg[i] <= counter_reg[i] + {30'd0, counter_inc[i*2+:2]};
      end
    end
  end

  // Segments refused by a full receive event queue
  always @(posedge clk) begin
    if (rst) begin
      evq_drop_count_reg <= 32'd0;
    end else if (cnt_evq_drop) begin
      evq_drop_count_reg <= evq_drop_count_reg + 32'd1;
    end
  end

endmodule
