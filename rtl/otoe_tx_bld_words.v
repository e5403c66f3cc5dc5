// Retransmission read state of the prepared builder frame: open read, words in, offer gate
module otoe_tx_bld_words #(
    parameter RTX_PREFETCH = 1
) (
    clk,
    rst,
    req_fire,
    rsp_take,
    rsp_found,
    rsp_len,
    word_push,
    word_last,
    drop,
    rr_open,
    words,
    words_ok,
    words_near
);

  `include "otoe_defs.vh"

  localparam WORDS_W = LEN_W - 5;

  input wire clk;
  input wire rst;
  input wire req_fire;
  input wire rsp_take;
  input wire rsp_found;
  input wire [LEN_W-1:0] rsp_len;
  input wire word_push;
  input wire word_last;
  input wire drop;
  output wire rr_open;
  output wire [WORDS_W-1:0] words;
  output wire words_ok;
  output wire words_near;

  reg rr_open_reg;
  reg rr_open_next;
  reg [WORDS_W-1:0] words_reg;
  reg [WORDS_W-1:0] words_next;
  reg [WORDS_W-1:0] need_reg;
  reg [WORDS_W-1:0] need_next;
  reg words_ok_reg;
  reg words_ok_next;
  reg words_near_reg;
  reg words_near_next;

  wire [WORDS_W-1:0] rsp_words = rsp_len[LEN_W-1:5] + {{(WORDS_W - 1) {1'b0}}, rsp_len[4:0] != 5'd0};

  always @* begin
    rr_open_next = rr_open_reg;
    words_next   = words_reg;
    need_next    = need_reg;

    // The read is open from the request until its last word, a not-found
    // response or an abort. The first word may come with the response.
    if (req_fire) begin
      rr_open_next = 1'b1;
    end
    if (rsp_take) begin
      words_next = {{(WORDS_W - 1) {1'b0}}, word_push};
    end else if (word_push && words_reg != {WORDS_W{1'b1}}) begin
      words_next = words_reg + 1'b1;
    end
    if ((rsp_take && !rsp_found) || (word_push && word_last) || drop) begin
      rr_open_next = 1'b0;
    end

    // Words needed before the offer
    if (rsp_take) begin
      need_next = (rsp_words < RTX_PREFETCH[WORDS_W-1:0]) ? rsp_words : RTX_PREFETCH[WORDS_W-1:0];
    end
    words_ok_next   = words_next >= need_next;
    words_near_next = words_next + 1'b1 >= need_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      rr_open_reg    <= 1'b0;
      words_reg      <= {WORDS_W{1'b0}};
      need_reg       <= {WORDS_W{1'b0}};
      words_ok_reg   <= 1'b0;
      words_near_reg <= 1'b0;
    end else begin
      rr_open_reg    <= rr_open_next;
      words_reg      <= words_next;
      need_reg       <= need_next;
      words_ok_reg   <= words_ok_next;
      words_near_reg <= words_near_next;
    end
  end

  assign rr_open = rr_open_reg;
  assign words = words_reg;
  assign words_ok = words_ok_reg;
  assign words_near = words_near_reg;

endmodule
