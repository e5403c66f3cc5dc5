// Host payload beats pulled ahead of the beat stream
module otoe_tx_bld_hbuf #(
    parameter DEPTH = 16
) (
    clk,
    rst,
    msg_take,
    msg_len,
    hd_valid,
    hd_ready,
    hd_data,
    buf_valid,
    buf_ready,
    buf_data
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;

  input wire clk;
  input wire rst;

  input wire msg_take;
  input wire [15:0] msg_len;

  input wire hd_valid;
  output wire hd_ready;
  input wire [63:0] hd_data;

  output wire buf_valid;
  input wire buf_ready;
  output wire [63:0] buf_data;

  reg [63:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_reg;
  reg [PTR_W-1:0] rd_reg;
  reg [CNT_W-1:0] count_reg;

  // Beats of taken messages not yet pulled
  reg [13:0] owed_reg;
  wire [13:0] msg_beats = {1'b0, msg_len[15:3]} + {13'd0, msg_len[2:0] != 3'd0};

  wire push = hd_valid && hd_ready;
  wire pop = buf_valid && buf_ready;

  always @(posedge clk) begin
    if (rst) begin
      wr_reg    <= {PTR_W{1'b0}};
      rd_reg    <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      owed_reg  <= 14'd0;
    end else begin
      owed_reg <= owed_reg + (msg_take ? msg_beats : 14'd0) - {13'd0, push};
      if (push) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (pop) begin
        rd_reg <= rd_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (!push && pop) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_reg] <= hd_data;
    end
  end

  assign hd_ready  = count_reg != DEPTH[CNT_W-1:0] && owed_reg != 14'd0;
  assign buf_valid = count_reg != {CNT_W{1'b0}};
  assign buf_data  = mem_reg[rd_reg];

endmodule
