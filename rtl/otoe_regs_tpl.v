// Template staging and commands of otoe_regs
//
// TPL_DATA is staged as one 32-byte word and sent to the template store on
// tw_*. The descriptor fields are checked as they stand, and a valid command
// broadcasts the checked descriptor on td_*. We keep a valid bit per template
// only to refuse writes to a valid template.
module otoe_regs_tpl (
    clk,
    rst,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
    tw_valid,
    tw_template,
    tw_word,
    tw_data,
    td_valid,
    td_template,
    td_data,
    tpl_busy
);

  parameter TEMPLATES = 256;

`include "otoe_defs.vh"

  localparam TPL_W = $clog2(TEMPLATES);

  // Register addresses
  localparam A_TPL_SEL = 16'h0200;
  localparam A_TPL_CMD = 16'h0204;
  localparam A_TPL_WORD = 16'h0208;
  localparam A_TPL_DATA_BASE = 16'h0220;
  localparam A_TPL_LEN = 16'h0240;
  localparam A_TPL_LATE_BASE = 16'h0244;
  localparam A_TPL_COMP = 16'h0254;
  localparam A_TPL_MLEN = 16'h0258;

  // Command codes
  localparam TPL_CMD_WRITE = 32'd1;
  localparam TPL_CMD_VALIDATE = 32'd2;
  localparam TPL_CMD_INVALIDATE = 32'd3;

  input wire clk;
  input wire rst;
  input wire write_en;
  input wire [AXIL_ADDR_W-1:0] write_addr;
  input wire [31:0] write_data;
  input wire [AXIL_ADDR_W-1:0] read_addr;
  output reg [31:0] read_data;

  output wire tw_valid;
  output wire [TPL_W-1:0] tw_template;
  output wire [1:0] tw_word;
  output wire [WORD256_W-1:0] tw_data;
  output wire td_valid;
  output wire [TPL_W-1:0] td_template;
  output wire [TDESC_W-1:0] td_data;
  input wire tpl_busy;

  integer i;

  reg [TPL_W-1:0] tpl_sel_reg;
  reg [TPL_W-1:0] tpl_sel_next;
  reg [1:0] tpl_word_reg;
  reg [1:0] tpl_word_next;
  reg [WORD256_W-1:0] tpl_data_reg;
  reg [WORD256_W-1:0] tpl_data_next;
  reg [7:0] tpl_len_reg;
  reg [7:0] tpl_len_next;
  reg [11:0] tpl_late_reg[0:LATE_FIELDS-1];
  reg [11:0] tpl_late_next[0:LATE_FIELDS-1];
  reg [7:0] tpl_comp_reg;
  reg [7:0] tpl_comp_next;
  reg [31:0] tpl_mlen_reg;
  reg [31:0] tpl_mlen_next;
  reg tpl_refused_reg;
  reg tpl_refused_next;
  reg [TEMPLATES-1:0] tpl_valid_reg;
  reg [TEMPLATES-1:0] tpl_valid_next;
  reg tw_valid_reg;
  reg tw_valid_next;
  reg td_valid_reg;
  reg td_valid_next;
  reg [TDESC_W-1:0] td_data_reg;
  reg [TDESC_W-1:0] td_data_next;

  // Descriptor checks
  reg tpl_desc_ok;
  reg [7:0] late_end;
  reg [7:0] late_last_byte;
  reg [7:0] comp_first_beat_a2;
  reg [7:0] comp_first_beat_a6;
  reg [7:0] late_last_beat_a2;
  reg [7:0] late_last_beat_a6;
  reg [TDESC_W-1:0] tpl_desc;

  always @* begin
    tpl_desc_ok = (tpl_len_reg != 8'd0) && (tpl_len_reg <= TPL_BYTES[7:0]);
    comp_first_beat_a2 = ({1'b0, tpl_comp_reg[7:1]} + 8'd2) >> 3;
    comp_first_beat_a6 = ({1'b0, tpl_comp_reg[7:1]} + 8'd6) >> 3;
    tpl_desc = {TDESC_W{1'b0}};
    tpl_desc[TD_VALID] = 1'b1;
    tpl_desc[TD_LEN+:8] = tpl_len_reg;

    for (i = 0; i < LATE_FIELDS; i = i + 1) begin
      late_end = {1'b0, tpl_late_reg[i][7:1]} + {4'd0, tpl_late_reg[i][11:8]};
      late_last_byte = late_end - 8'd1;
      late_last_beat_a2 = (late_last_byte + 8'd2) >> 3;
      late_last_beat_a6 = (late_last_byte + 8'd6) >> 3;
      if (tpl_late_reg[i][0]) begin
        if (tpl_late_reg[i][11:8] == 4'd0 || tpl_late_reg[i][11:8] > 4'd8) begin
          tpl_desc_ok = 1'b0;
        end
        if (late_end > tpl_len_reg) begin
          tpl_desc_ok = 1'b0;
        end
        // A late field without a compensation field would break the checksum in beat 6
        if (!tpl_comp_reg[0] ||
            comp_first_beat_a2 <= late_last_beat_a2 || comp_first_beat_a6 <= late_last_beat_a6) begin
          tpl_desc_ok = 1'b0;
        end
      end
      tpl_desc[TD_LATE+i*TD_LATE_W+:TD_LATE_W] = tpl_late_reg[i];
    end

    if (tpl_comp_reg[0] && ({1'b0, tpl_comp_reg[7:1]} + 8'd2 > tpl_len_reg)) begin
      tpl_desc_ok = 1'b0;
    end
    if (tpl_mlen_reg[0] && (tpl_mlen_reg[10:8] == 3'd0 || tpl_mlen_reg[10:8] > 3'd4)) begin
      tpl_desc_ok = 1'b0;
    end

    tpl_desc[TD_COMP_EN] = tpl_comp_reg[0];
    tpl_desc[TD_COMP_OFF+:7] = tpl_comp_reg[7:1];
    tpl_desc[TD_MLEN_EN] = tpl_mlen_reg[0];
    tpl_desc[TD_MLEN_OFF+:7] = tpl_mlen_reg[7:1];
    tpl_desc[TD_MLEN_WIDTH+:3] = tpl_mlen_reg[10:8];
    tpl_desc[TD_MLEN_BE] = tpl_mlen_reg[11];
    tpl_desc[TD_MLEN_ADJ+:16] = tpl_mlen_reg[31:16];
  end

  // Register writes and commands
  always @* begin
    tpl_sel_next = tpl_sel_reg;
    tpl_word_next = tpl_word_reg;
    tpl_data_next = tpl_data_reg;
    tpl_len_next = tpl_len_reg;
    for (i = 0; i < LATE_FIELDS; i = i + 1) begin
      tpl_late_next[i] = tpl_late_reg[i];
    end
    tpl_comp_next = tpl_comp_reg;
    tpl_mlen_next = tpl_mlen_reg;
    tpl_refused_next = tpl_refused_reg;
    tpl_valid_next = tpl_valid_reg;
    tw_valid_next = 1'b0;
    td_valid_next = 1'b0;
    td_data_next = td_data_reg;

    if (write_en) begin
      case (write_addr)
        A_TPL_SEL: tpl_sel_next = write_data[TPL_W-1:0];
        A_TPL_WORD: tpl_word_next = write_data[1:0];
        A_TPL_LEN: tpl_len_next = write_data[7:0];
        A_TPL_COMP: tpl_comp_next = write_data[7:0];
        A_TPL_MLEN: tpl_mlen_next = {write_data[31:16], 4'd0, write_data[11:0]};
        A_TPL_CMD: begin
          tpl_refused_next = 1'b1;
          if (write_data == TPL_CMD_WRITE && !tpl_valid_reg[tpl_sel_reg] && !tpl_busy) begin
            tpl_refused_next = 1'b0;
            tw_valid_next = 1'b1;
          end
          if (write_data == TPL_CMD_VALIDATE && !tpl_valid_reg[tpl_sel_reg] && !tpl_busy &&
              tpl_desc_ok) begin
            tpl_refused_next = 1'b0;
            td_valid_next = 1'b1;
            td_data_next = tpl_desc;
            tpl_valid_next[tpl_sel_reg] = 1'b1;
          end
          if (write_data == TPL_CMD_INVALIDATE && !tpl_busy) begin
            tpl_refused_next = 1'b0;
            td_valid_next = 1'b1;
            td_data_next = {TDESC_W{1'b0}};
            tpl_valid_next[tpl_sel_reg] = 1'b0;
          end
        end
        default: begin
          if (write_addr >= A_TPL_DATA_BASE && write_addr < A_TPL_LEN) begin
            tpl_data_next[(write_addr[4:2])*32+:32] = write_data;
          end
          if (write_addr >= A_TPL_LATE_BASE && write_addr < A_TPL_COMP) begin
            tpl_late_next[write_addr[3:2]-2'd1] = write_data[11:0];
          end
        end
      endcase
    end
  end

  // Read mux
  always @* begin
    read_data = 32'd0;
    case (read_addr)
      A_TPL_SEL: read_data = {{(32 - TPL_W) {1'b0}}, tpl_sel_reg};
      A_TPL_CMD: read_data = {30'd0, tpl_refused_reg, 1'b0};
      A_TPL_WORD: read_data = {30'd0, tpl_word_reg};
      A_TPL_LEN: read_data = {24'd0, tpl_len_reg};
      A_TPL_COMP: read_data = {24'd0, tpl_comp_reg};
      A_TPL_MLEN: read_data = tpl_mlen_reg;
      default: begin
        if (read_addr >= A_TPL_DATA_BASE && read_addr < A_TPL_LEN) begin
          read_data = tpl_data_reg[(read_addr[4:2])*32+:32];
        end
        if (read_addr >= A_TPL_LATE_BASE && read_addr < A_TPL_COMP) begin
          read_data = {20'd0, tpl_late_reg[read_addr[3:2]-2'd1]};
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      tpl_sel_reg <= {TPL_W{1'b0}};
      tpl_word_reg <= 2'd0;
      tpl_data_reg <= {WORD256_W{1'b0}};
      tpl_len_reg <= 8'd0;
      for (i = 0; i < LATE_FIELDS; i = i + 1) begin
        tpl_late_reg[i] <= 12'd0;
      end
      tpl_comp_reg <= 8'd0;
      tpl_mlen_reg <= 32'd0;
      tpl_refused_reg <= 1'b0;
      tpl_valid_reg <= {TEMPLATES{1'b0}};
      tw_valid_reg <= 1'b0;
      td_valid_reg <= 1'b0;
      td_data_reg <= {TDESC_W{1'b0}};
    end else begin
      tpl_sel_reg <= tpl_sel_next;
      tpl_word_reg <= tpl_word_next;
      tpl_data_reg <= tpl_data_next;
      tpl_len_reg <= tpl_len_next;
      for (i = 0; i < LATE_FIELDS; i = i + 1) begin
        tpl_late_reg[i] <= tpl_late_next[i];
      end
      tpl_comp_reg <= tpl_comp_next;
      tpl_mlen_reg <= tpl_mlen_next;
      tpl_refused_reg <= tpl_refused_next;
      tpl_valid_reg <= tpl_valid_next;
      tw_valid_reg <= tw_valid_next;
      td_valid_reg <= td_valid_next;
      td_data_reg <= td_data_next;
    end
  end

  assign tw_valid = tw_valid_reg;
  assign tw_template = tpl_sel_reg;
  assign tw_word = tpl_word_reg;
  assign tw_data = tpl_data_reg;
  assign td_valid = td_valid_reg;
  assign td_template = tpl_sel_reg;
  assign td_data = td_data_reg;

endmodule
