// Retirement walker of the retransmission buffer
//
// The walker serves sessions with work in turn. For each it peeks at the oldest live segment in
// the index, reads the segment's descriptor, and frees it when it lies wholly below snd_una or
// belongs to an old generation: the cell chain is spliced onto the free list and the index entry
// is retired. It stops at a live segment, and leaves a pinned one for a later turn.
module otoe_rtx_walker #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    work,
    work_set,
    work_clear,
    work_clear_session,
    gen,
    ack,
    acked,
    op_valid,
    op_ready,
    op_kind,
    op_session,
    op_done,
    op_empty,
    op_head,
    desc_req,
    desc_grant,
    desc_addr,
    meta_rdata,
    splice_req,
    splice_grant,
    splice_first,
    splice_last,
    splice_cells,
    pin_valid,
    pin_cell
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  `include "otoe_rtx_meta.vh"
  localparam FC_W = LEN_W - 5;

  localparam OP_PEEK = 2'd1;
  localparam OP_RETIRE = 2'd2;

  localparam W_PICK = 4'd0;
  localparam W_PEEK = 4'd1;
  localparam W_PWAIT = 4'd2;
  localparam W_DREAD = 4'd3;
  localparam W_DCAP = 4'd4;
  localparam W_DEC = 4'd5;
  localparam W_SPLICE = 4'd6;
  localparam W_RETIRE = 4'd7;
  localparam W_RWAIT = 4'd8;

  input wire clk;
  input wire rst;
  input wire [SESSIONS-1:0] work;
  input wire [SESSIONS-1:0] work_set;
  output reg work_clear;
  output wire [SID_W-1:0] work_clear_session;
  input wire [SESSIONS*GEN_W-1:0] gen;
  input wire [SESSIONS*SEQ_W-1:0] ack;
  input wire [SESSIONS-1:0] acked;

  output reg op_valid;
  input wire op_ready;
  output reg [1:0] op_kind;
  output wire [SID_W-1:0] op_session;
  input wire op_done;
  input wire op_empty;
  input wire [CID_W-1:0] op_head;

  output reg desc_req;
  input wire desc_grant;
  output wire [CID_W-1:0] desc_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [META_W-1:0] meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg splice_req;
  input wire splice_grant;
  output wire [CID_W-1:0] splice_first;
  output wire [CID_W-1:0] splice_last;
  output wire [FC_W-1:0] splice_cells;

  input wire pin_valid;
  input wire [CID_W-1:0] pin_cell;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [SID_W-1:0] sess_reg;
  reg [SID_W-1:0] sess_next;
  reg dirty_reg;
  reg dirty_next;
  reg [CID_W-1:0] head_reg;
  reg [CID_W-1:0] head_next;
  reg [CID_W-1:0] last_reg;
  reg [CID_W-1:0] last_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;
  reg [LEN_W-1:0] len_reg;
  reg [LEN_W-1:0] len_next;
  reg [GEN_W-1:0] dgen_reg;
  reg [GEN_W-1:0] dgen_next;
  reg [SID_W-1:0] pick_reg;
  reg [SID_W-1:0] pick_next;
  reg pick_valid_reg;
  reg pick_valid_next;
  reg [SID_W-1:0] pick_last_reg;
  reg [SID_W-1:0] pick_last_next;

  assign work_clear_session = sess_reg;
  assign op_session = sess_reg;
  assign desc_addr = head_reg;
  assign splice_first = head_reg;
  assign splice_last = last_reg;
  assign splice_cells = {1'b0, len_reg[LEN_W-1:6]} + {{(FC_W - 1) {1'b0}}, |len_reg[5:0]};

  // Freeable: old generation, or wholly below snd_una
  wire [SEQ_W-1:0] below_gap = ack[sess_reg*SEQ_W+:SEQ_W] - seq_reg;
  wire below = acked[sess_reg] && !below_gap[SEQ_W-1] &&
      below_gap >= {{(SEQ_W - LEN_W) {1'b0}}, len_reg};
  wire old_gen = dgen_reg != gen[sess_reg*GEN_W+:GEN_W];
  wire pinned = pin_valid && pin_cell == head_reg;
  wire set_here = work_set[sess_reg];

  always @* begin
    state_next  = state_reg;
    sess_next   = sess_reg;
    dirty_next  = dirty_reg || set_here;
    head_next   = head_reg;
    last_next   = last_reg;
    seq_next    = seq_reg;
    len_next    = len_reg;
    dgen_next   = dgen_reg;
    op_valid    = 1'b0;
    op_kind     = OP_PEEK;
    desc_req    = 1'b0;
    splice_req  = 1'b0;
    work_clear  = 1'b0;

    case (state_reg)
      W_PICK: begin
        if (pick_valid_reg && work[pick_reg]) begin
          sess_next  = pick_reg;
          state_next = W_PEEK;
        end
      end

      // A work bit set after the peek means the answer may be out of date
      W_PEEK: begin
        op_valid = 1'b1;
        if (op_ready) begin
          dirty_next = set_here;
          state_next = W_PWAIT;
        end
      end

      W_PWAIT: begin
        if (op_done) begin
          if (op_empty) begin
            work_clear = !dirty_next;
            state_next = W_PICK;
          end else begin
            head_next  = op_head;
            state_next = W_DREAD;
          end
        end
      end

      W_DREAD: begin
        desc_req = 1'b1;
        if (desc_grant) begin
          state_next = W_DCAP;
        end
      end

      W_DCAP: begin
        last_next  = meta_rdata[M_LAST+:CID_W];
        seq_next   = meta_rdata[M_SEQ+:SEQ_W];
        len_next   = meta_rdata[M_LEN+:LEN_W];
        dgen_next  = meta_rdata[M_GEN+:GEN_W];
        state_next = W_DEC;
      end

      W_DEC: begin
        if (old_gen || below) begin
          state_next = W_SPLICE;
        end else begin
          work_clear = !dirty_next;
          state_next = W_PICK;
        end
      end

      // A pinned segment waits for a later turn, leaving the work bit set
      W_SPLICE: begin
        if (pinned) begin
          state_next = W_PICK;
        end else begin
          splice_req = 1'b1;
          if (splice_grant) begin
            state_next = W_RETIRE;
          end
        end
      end

      W_RETIRE: begin
        op_valid = 1'b1;
        op_kind  = OP_RETIRE;
        if (op_ready) begin
          state_next = W_RWAIT;
        end
      end

      // After a retire the walk goes on with the same session
      W_RWAIT: begin
        if (op_done) begin
          state_next = W_PEEK;
        end
      end

      default: begin
        state_next = W_PICK;
      end
    endcase
  end

  // Sessions with work in turn, the lowest above the last one picked first
  // The choice is a one-hot vector from a prefix OR, which keeps the logic depth logarithmic in the
  // session count.
  reg [SESSIONS-1:0] pick_upper;
  reg [SESSIONS-1:0] pick_from;
  reg [SESSIONS-1:0] pick_below;
  reg [SESSIONS-1:0] pick_grant;
  reg [SID_W-1:0] pick_found;
  integer pick_index;
  integer pick_span;

  always @* begin
    for (pick_index = 0; pick_index < SESSIONS; pick_index = pick_index + 1) begin
      pick_upper[pick_index] = work[pick_index] && pick_index[SID_W-1:0] > pick_last_reg;
    end
    pick_from  = (|pick_upper) ? pick_upper : work;

    pick_below = pick_from << 1;
    for (pick_span = 1; pick_span < SESSIONS; pick_span = pick_span * 2) begin
      pick_below = pick_below | (pick_below << pick_span);
    end
    pick_grant = pick_from & ~pick_below;

    pick_found = {SID_W{1'b0}};
    for (pick_index = 0; pick_index < SESSIONS; pick_index = pick_index + 1) begin
      pick_found = pick_found | ({SID_W{pick_grant[pick_index]}} & pick_index[SID_W-1:0]);
    end

    pick_valid_next = |work;
    pick_next       = pick_valid_next ? pick_found : pick_reg;
    pick_last_next  = pick_last_reg;
    if (state_reg == W_PICK && pick_valid_reg && work[pick_reg]) begin
      pick_last_next = pick_reg;
    end
  end

  always @(posedge clk) begin
    sess_reg <= sess_next;
    head_reg <= head_next;
    last_reg <= last_next;
    seq_reg  <= seq_next;
    len_reg  <= len_next;
    dgen_reg <= dgen_next;
    pick_reg <= pick_next;

    if (rst) begin
      state_reg      <= W_PICK;
      dirty_reg      <= 1'b0;
      pick_valid_reg <= 1'b0;
      pick_last_reg  <= {SID_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      dirty_reg      <= dirty_next;
      pick_valid_reg <= pick_valid_next;
      pick_last_reg  <= pick_last_next;
    end
  end

endmodule
