// Template store: payload RAM, descriptors and the payload-sum engine
//
// Template words live in one 256-bit RAM with a read and a write port. A
// template write is held in one register until no frame slot holds that
// template, so an accepted frame keeps the old bytes. Beat reads have the read
// port first, and the sum engine takes the cycles they leave. The engine walks
// a newly valid template one 16-bit word a cycle and sums the payload, each
// late field's template bytes and the compensation field.
module otoe_tpl_store #(
    parameter TEMPLATES = 256
) (
    clk,
    rst,
    tw_valid,
    tw_template,
    tw_word,
    tw_data,
    td_valid,
    td_template,
    td_data,
    tpl_busy,
    tpl_valid,
    tpl_len,
    desc_rd_en,
    desc_rd_template,
    desc_late,
    desc_comp_en,
    desc_comp_off,
    desc_pay_sum,
    desc_orig_sum,
    desc_comp_sum,
    slot_occ,
    slot_template,
    br_en,
    br_addr,
    br_data
);

  `include "otoe_defs.vh"

  input wire clk;
  input wire rst;

  // Template writes and descriptors from the registers
  input wire tw_valid;
  input wire [$clog2(TEMPLATES)-1:0] tw_template;
  input wire [1:0] tw_word;
  input wire [255:0] tw_data;
  input wire td_valid;
  input wire [$clog2(TEMPLATES)-1:0] td_template;
  input wire [TDESC_W-1:0] td_data;
  output wire tpl_busy;

  // Flops for the trigger decision
  output wire [TEMPLATES-1:0] tpl_valid;
  output wire [TEMPLATES*8-1:0] tpl_len;

  // Descriptor read, data the next cycle
  input wire desc_rd_en;
  input wire [$clog2(TEMPLATES)-1:0] desc_rd_template;
  output wire [47:0] desc_late;
  output wire desc_comp_en;
  output wire [6:0] desc_comp_off;
  output wire [15:0] desc_pay_sum;
  output wire [63:0] desc_orig_sum;
  output wire [15:0] desc_comp_sum;

  // Templates held by the frame slots
  input wire [1:0] slot_occ;
  input wire [2*$clog2(TEMPLATES)-1:0] slot_template;

  // Beat reads, data the next cycle
  input wire br_en;
  input wire [$clog2(TEMPLATES)+1:0] br_addr;
  output wire [255:0] br_data;

  localparam TPL_W = $clog2(TEMPLATES);
  localparam ADDR_W = TPL_W + 2;
  localparam SUM_W = 24;
  localparam DS_W = 48 + 1 + 7 + 16 + 64 + 16;

  localparam ENG_IDLE = 2'd0;
  localparam ENG_READ = 2'd1;
  localparam ENG_SUM = 2'd2;
  localparam ENG_DONE = 2'd3;

  // Ones'-complement fold of a wide sum
  function automatic [15:0] fold16;
    input [SUM_W-1:0] value;
    reg [16:0] partial;
    begin
      partial = {1'b0, value[15:0]} + {9'd0, value[SUM_W-1:16]};
      fold16  = partial[15:0] + {15'd0, partial[16]};
    end
  endfunction

  // Valid bits and lengths
  reg     [  TEMPLATES-1:0] valid_reg;
  reg     [  TEMPLATES-1:0] valid_next;
  reg     [TEMPLATES*8-1:0] len_reg;
  reg     [TEMPLATES*8-1:0] len_next;

  // Pending template write
  reg                       pend_valid_reg;
  reg                       pend_valid_next;
  reg     [     ADDR_W-1:0] pend_addr_reg;
  reg     [     ADDR_W-1:0] pend_addr_next;
  reg     [          255:0] pend_data_reg;
  reg     [          255:0] pend_data_next;

  // Sum engine
  reg     [            1:0] eng_state_reg;
  reg     [            1:0] eng_state_next;
  reg     [      TPL_W-1:0] eng_tpl_reg;
  reg     [      TPL_W-1:0] eng_tpl_next;
  reg     [    TDESC_W-1:0] eng_desc_reg;
  reg     [    TDESC_W-1:0] eng_desc_next;
  reg     [            1:0] eng_word_reg;
  reg     [            1:0] eng_word_next;
  reg     [            3:0] eng_pair_reg;
  reg     [            3:0] eng_pair_next;
  reg                       eng_wait_reg;
  reg                       eng_wait_next;
  reg     [          255:0] eng_buf_reg;
  reg     [          255:0] eng_buf_next;
  reg     [      SUM_W-1:0] pay_acc_reg;
  reg     [      SUM_W-1:0] pay_acc_next;
  reg     [    4*SUM_W-1:0] orig_acc_reg;
  reg     [    4*SUM_W-1:0] orig_acc_next;
  reg     [      SUM_W-1:0] comp_acc_reg;
  reg     [      SUM_W-1:0] comp_acc_next;

  // RAM ports
  reg                       ram_we;
  reg                       ram_ren;
  reg     [     ADDR_W-1:0] ram_raddr;
  wire    [          255:0] ram_rdata;
  reg                       eng_read_go;
  wire                      write_blocked;

  // Descriptor RAM
  reg                       ds_wen;
  reg     [       DS_W-1:0] ds_wdata;
  wire    [       DS_W-1:0] ds_rdata;

  // Byte masks of the current pair
  reg     [            7:0] pair_index;
  reg     [            7:0] byte_hi;
  reg     [            7:0] byte_lo;
  reg     [            7:0] tpl_length;
  reg                       hi_in;
  reg                       lo_in;
  reg     [            6:0] field_off;
  reg     [            3:0] field_width;
  reg     [            7:0] field_end;
  reg     [           15:0] masked_word;
  integer                   field;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {TEMPLATES{1'b0}};
      pend_valid_reg <= 1'b0;
      eng_state_reg  <= ENG_IDLE;
    end else begin
      valid_reg      <= valid_next;
      pend_valid_reg <= pend_valid_next;
      eng_state_reg  <= eng_state_next;
    end
    len_reg       <= len_next;
    pend_addr_reg <= pend_addr_next;
    pend_data_reg <= pend_data_next;
    eng_tpl_reg   <= eng_tpl_next;
    eng_desc_reg  <= eng_desc_next;
    eng_word_reg  <= eng_word_next;
    eng_pair_reg  <= eng_pair_next;
    eng_wait_reg  <= eng_wait_next;
    eng_buf_reg   <= eng_buf_next;
    pay_acc_reg   <= pay_acc_next;
    orig_acc_reg  <= orig_acc_next;
    comp_acc_reg  <= comp_acc_next;
  end

  // A write waits while a slot holds the template, because that frame was
  // accepted before the template was invalidated and must keep the old bytes
  assign write_blocked = (slot_occ[0] && slot_template[0+:TPL_W] == pend_addr_reg[ADDR_W-1:2]) ||
                         (slot_occ[1] && slot_template[TPL_W+:TPL_W] == pend_addr_reg[ADDR_W-1:2]);

  // Write port
  always @* begin
    ram_we          = 1'b0;
    pend_valid_next = pend_valid_reg;
    pend_addr_next  = pend_addr_reg;
    pend_data_next  = pend_data_reg;

    if (pend_valid_reg && !write_blocked) begin
      ram_we          = 1'b1;
      pend_valid_next = 1'b0;
    end

    if (tw_valid) begin
      pend_valid_next = 1'b1;
      pend_addr_next  = {tw_template, tw_word};
      pend_data_next  = tw_data;
    end
  end

  // Read port: beats, then the engine
  always @* begin
    ram_ren     = 1'b0;
    ram_raddr   = br_addr;
    eng_read_go = 1'b0;

    if (br_en) begin
      ram_ren = 1'b1;
    end else if (eng_state_reg == ENG_READ && !eng_wait_reg) begin
      ram_ren     = 1'b1;
      ram_raddr   = {eng_tpl_reg, eng_word_reg};
      eng_read_go = 1'b1;
    end
  end

  otoe_ram_1r1w #(
      .DEPTH(TEMPLATES * 4),
      .WIDTH(256)
  ) u_tpl_ram (
      .clk  (clk),
      .wen  (ram_we),
      .waddr(pend_addr_reg),
      .wdata(pend_data_reg),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign br_data = ram_rdata;

  // Masks of the pair being summed
  always @* begin
    pair_index  = {1'b0, eng_word_reg, eng_pair_reg, 1'b0};
    byte_hi     = eng_buf_reg[{eng_pair_reg, 4'd0}+:8];
    byte_lo     = eng_buf_reg[{eng_pair_reg, 4'd8}+:8];
    tpl_length  = eng_desc_reg[TD_LEN+:8];
    hi_in       = pair_index < tpl_length;
    lo_in       = (pair_index + 8'd1) < tpl_length;
    masked_word = {hi_in ? byte_hi : 8'd0, lo_in ? byte_lo : 8'd0};
  end

  // Sum engine
  always @* begin
    eng_state_next = eng_state_reg;
    eng_tpl_next   = eng_tpl_reg;
    eng_desc_next  = eng_desc_reg;
    eng_word_next  = eng_word_reg;
    eng_pair_next  = eng_pair_reg;
    eng_wait_next  = 1'b0;
    eng_buf_next   = eng_buf_reg;
    pay_acc_next   = pay_acc_reg;
    orig_acc_next  = orig_acc_reg;
    comp_acc_next  = comp_acc_reg;
    valid_next     = valid_reg;
    len_next       = len_reg;
    ds_wen         = 1'b0;
    ds_wdata       = {DS_W{1'b0}};
    field_off      = 7'd0;
    field_width    = 4'd0;
    field_end      = 8'd0;

    case (eng_state_reg)
      ENG_READ: begin
        if (eng_wait_reg) begin
          eng_buf_next   = ram_rdata;
          eng_pair_next  = 4'd0;
          eng_state_next = ENG_SUM;
        end else if (eng_read_go) begin
          eng_wait_next = 1'b1;
        end
      end
      ENG_SUM: begin
        pay_acc_next = pay_acc_reg + {{(SUM_W - 16) {1'b0}}, masked_word};
        for (field = 0; field < LATE_FIELDS; field = field + 1) begin
          field_off   = eng_desc_reg[TD_LATE+field*TD_LATE_W+TD_LATE_OFF+:7];
          field_width = eng_desc_reg[TD_LATE+field*TD_LATE_W+TD_LATE_WIDTH+:4];
          field_end   = {1'b0, field_off} + {4'd0, field_width};
          if (eng_desc_reg[TD_LATE+field*TD_LATE_W+TD_LATE_EN]) begin
            orig_acc_next[field*SUM_W+:SUM_W] = orig_acc_reg[field*SUM_W+:SUM_W] +
                {{(SUM_W - 16) {1'b0}},
                 (pair_index >= {1'b0, field_off} && pair_index < field_end) ? byte_hi : 8'd0,
                 (pair_index + 8'd1 >= {1'b0, field_off} && pair_index + 8'd1 < field_end) ?
                     byte_lo : 8'd0};
          end
        end
        field_off = eng_desc_reg[TD_COMP_OFF+:7];
        if (eng_desc_reg[TD_COMP_EN]) begin
          comp_acc_next = comp_acc_reg + {{(SUM_W - 16) {1'b0}},
                                          (pair_index == {1'b0, field_off} ||
                                           pair_index == {1'b0, field_off} + 8'd1) ? byte_hi : 8'd0,
                                          (pair_index + 8'd1 == {1'b0, field_off} ||
                                           pair_index + 8'd1 == {1'b0, field_off} + 8'd1) ?
                                              byte_lo : 8'd0};
        end
        eng_pair_next = eng_pair_reg + 4'd1;
        if (eng_pair_reg == 4'd15) begin
          eng_word_next  = eng_word_reg + 2'd1;
          eng_state_next = (eng_word_reg == 2'd3) ? ENG_DONE : ENG_READ;
        end
      end
      ENG_DONE: begin
        ds_wen = 1'b1;
        ds_wdata = {
          fold16(comp_acc_reg),
          fold16(orig_acc_reg[3*SUM_W+:SUM_W]),
          fold16(orig_acc_reg[2*SUM_W+:SUM_W]),
          fold16(orig_acc_reg[1*SUM_W+:SUM_W]),
          fold16(orig_acc_reg[0*SUM_W+:SUM_W]),
          fold16(pay_acc_reg),
          eng_desc_reg[TD_COMP_OFF+:7],
          eng_desc_reg[TD_COMP_EN],
          eng_desc_reg[TD_LATE+:LATE_FIELDS*TD_LATE_W]
        };
        valid_next[eng_tpl_reg] = 1'b1;
        len_next[eng_tpl_reg*8+:8] = eng_desc_reg[TD_LEN+:8];
        eng_state_next = ENG_IDLE;
      end
      default: begin
      end
    endcase

    // Descriptor commands
    if (td_valid) begin
      if (td_data[TD_VALID]) begin
        if (eng_state_reg == ENG_IDLE) begin
          eng_state_next = ENG_READ;
          eng_tpl_next   = td_template;
          eng_desc_next  = td_data;
          eng_word_next  = 2'd0;
          pay_acc_next   = {SUM_W{1'b0}};
          orig_acc_next  = {4 * SUM_W{1'b0}};
          comp_acc_next  = {SUM_W{1'b0}};
        end
      end else begin
        valid_next[td_template] = 1'b0;
        if (eng_state_reg != ENG_IDLE && td_template == eng_tpl_reg) begin
          eng_state_next          = ENG_IDLE;
          ds_wen                  = 1'b0;
          valid_next[eng_tpl_reg] = 1'b0;
        end
      end
    end
  end

  otoe_ram_1r1w #(
      .DEPTH(TEMPLATES),
      .WIDTH(DS_W)
  ) u_desc_ram (
      .clk  (clk),
      .wen  (ds_wen),
      .waddr(eng_tpl_reg),
      .wdata(ds_wdata),
      .ren  (desc_rd_en),
      .raddr(desc_rd_template),
      .rdata(ds_rdata)
  );

  assign desc_late     = ds_rdata[0+:48];
  assign desc_comp_en  = ds_rdata[48];
  assign desc_comp_off = ds_rdata[49+:7];
  assign desc_pay_sum  = ds_rdata[56+:16];
  assign desc_orig_sum = ds_rdata[72+:64];
  assign desc_comp_sum = ds_rdata[136+:16];

  assign tpl_busy      = eng_state_reg != ENG_IDLE || pend_valid_reg;
  assign tpl_valid     = valid_reg;
  assign tpl_len       = len_reg;

endmodule
