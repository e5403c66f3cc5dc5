// Receive payload staging, frame queue and verdict pairing
// Kept bytes from rx parse are packed two words to a 128-bit row so that the one-port
// buffer has a free cycle for reads between any two writes. Every frame starts on a
// fresh row and is queued in arrival order. Verdicts come back in any order and are
// paired with their frames by the receive tag, so a TCP frame at the head of the queue
// carries its own verdict when the delivery engine takes it. A peer FIN that finds no
// room waits in a late-FIN queue, which goes into the frame queue ahead of any later
// frame, so the frame queue always holds entries in the order they arrived. The
// pipeline stops taking peer FINs while SESSIONS late FINs wait (fin_hold_reg).
module otoe_rx_payload #(
    parameter SESSIONS = 64,
    parameter BUF_ROWS = 1024
) (
    clk,
    rst,
    pb_frame_start,
    pbw_valid,
    pbw_data,
    pfd_valid,
    pfd_kind,
    pfd_session,
    pfd_len,
    pfd_stored,
    rxv_valid,
    rxv_session,
    rxv_data,
    free_reg,
    fq_pop,
    vq_pop,
    wr_en,
    wr_addr,
    wr_data,
    drop_raw,
    fq_head,
    fq_empty,
    vq_head,
    fq_head_reg,
    fq_tail_reg,
    fq_count_reg,
    vq_valid_reg,
    vq_count_reg,
    oq_count_reg,
    wp_reg,
    rx_tag_reg,
    vq_set,
    vq_set_slot,
    vq_put,
    entries_in,
    fin_hold_reg
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam ROW_AW = $clog2(BUF_ROWS);
  `include "otoe_rx_deliver.vh"

  localparam PFD_TCP = 2'd1;
  localparam PFD_RAW = 2'd2;

  localparam RX_TAGS = 8;

  // Verdict matching state per receive tag
  localparam VT_IDLE = 2'd0;
  localparam VT_FRAME = 2'd1;
  localparam VT_EARLY = 2'd2;
  localparam VT_DISCARD = 2'd3;

  input wire clk;
  input wire rst;
  input wire pb_frame_start;
  input wire pbw_valid;
  input wire [63:0] pbw_data;
  input wire pfd_valid;
  input wire [1:0] pfd_kind;
  input wire [SID_W-1:0] pfd_session;
  input wire [LEN_W-1:0] pfd_len;
  output wire pfd_stored;
  input wire rxv_valid;
  input wire [SID_W-1:0] rxv_session;
  input wire [RXV_W-1:0] rxv_data;

  // Delivery engine
  input wire [ROW_AW:0] free_reg;
  input wire fq_pop;
  input wire vq_pop;

  // Buffer writes
  output reg wr_en;
  output reg [ROW_AW-1:0] wr_addr;
  output reg [127:0] wr_data;
  output reg drop_raw;

  // Frame and verdict at the head
  output wire [FQ_W-1:0] fq_head;
  output wire fq_empty;
  output wire [RXV_W-1:0] vq_head;
  output reg [FQ_AW-1:0] fq_head_reg;
  output reg [FQ_AW-1:0] fq_tail_reg;
  output reg [FQ_AW:0] fq_count_reg;
  output reg [VQ_DEPTH-1:0] vq_valid_reg;
  output reg [VQ_AW:0] vq_count_reg;
  output reg [4:0] oq_count_reg;
  output reg [ROW_AW:0] wp_reg;
  output reg [RX_TAG_W-1:0] rx_tag_reg;
  output reg vq_set;
  output reg [VQ_AW-1:0] vq_set_slot;
  output reg vq_put;
  output reg [ORD_W-1:0] entries_in;
  output reg fin_hold_reg;

  // Buffer write side
  reg [ROW_AW:0] wp_next;
  reg [ROW_AW:0] base_reg;
  reg [ROW_AW:0] base_next;
  reg half_reg;
  reg half_next;
  reg [63:0] lo_reg;
  reg [63:0] lo_next;
  reg ovf_reg;
  reg ovf_next;
  reg stored;
  reg frame_fit;
  reg keep_frame;
  reg half_now;
  reg [ROW_AW:0] used;

  // Frame queue, verdicts per frame and per tag
  reg [FQ_DEPTH*FQ_W-1:0] fq_reg;
  reg [FQ_DEPTH*FQ_W-1:0] fq_next;
  reg [FQ_AW-1:0] fq_head_next;
  reg [FQ_AW-1:0] fq_tail_next;
  reg [FQ_AW:0] fq_count_next;
  reg [VQ_DEPTH*RXV_W-1:0] vq_reg;
  reg [VQ_DEPTH*RXV_W-1:0] vq_next;
  reg [VQ_DEPTH-1:0] vq_valid_next;
  reg [VQ_AW:0] vq_count_next;
  reg [RX_TAGS*2-1:0] vt_state_reg;
  reg [RX_TAGS*2-1:0] vt_state_next;
  reg [RX_TAGS*FQ_AW-1:0] vt_slot_reg;
  reg [RX_TAGS*FQ_AW-1:0] vt_slot_next;
  reg [RX_TAGS*RXV_W-1:0] vt_data_reg;
  reg [RX_TAGS*RXV_W-1:0] vt_data_next;
  reg [RX_TAG_W-1:0] rx_tag_next;
  reg [4:0] oq_count_next;
  reg [RXV_W-1:0] vq_put_data;
  reg late_put;
  // Verdict of a late FIN, which is the FIN flag alone
  wire [RXV_W-1:0] late_verdict = {1'b1, {(RXV_W - 1) {1'b0}}};
  // Late FINs waiting for a frame queue entry
  // The pipeline takes a peer FIN only while fewer than SESSIONS late FINs wait, and
  // it may have taken one more FIN for every receive tag that has not yet reached the
  // queue, so SESSIONS + RX_TAGS entries never overflow.
  localparam FP_DEPTH = SESSIONS + RX_TAGS;
  localparam FP_AW = $clog2(FP_DEPTH);
  reg [FP_DEPTH*SID_W-1:0] fin_sid_reg;
  reg [FP_DEPTH*SID_W-1:0] fin_sid_next;
  reg [FP_AW-1:0] fin_wr_reg;
  reg [FP_AW-1:0] fin_wr_next;
  reg [FP_AW-1:0] fin_rd_reg;
  reg [FP_AW-1:0] fin_rd_next;
  reg [FP_AW:0] fin_count_reg;
  reg [FP_AW:0] fin_count_next;
  reg fin_push;
  reg fin_push_now;
  reg [FP_AW-1:0] fin_wr_now;
  reg fin_pop;
  reg [FQ_AW-1:0] frame_slot;
  reg [FQ_AW:0] fq_room_count;
  reg [ORD_W-1:0] entries_in_next;

  // Late-FIN pointer step, with the wrap of a depth that need not be a power of two
  function automatic [FP_AW-1:0] fin_step;
    input [FP_AW-1:0] ptr;
    input [1:0] inc;
    reg [FP_AW:0] sum;
    begin
      sum = {1'b0, ptr} + {{(FP_AW - 1) {1'b0}}, inc};
      if (sum >= FP_DEPTH[FP_AW:0]) begin
        sum = sum - FP_DEPTH[FP_AW:0];
      end
      fin_step = sum[FP_AW-1:0];
    end
  endfunction

  wire pfd_tcp = pfd_valid && (pfd_kind == PFD_TCP);
  wire [RX_TAG_W-1:0] rxv_tag = rxv_data[RXV_TAG+:RX_TAG_W];

  // A FIN without payload still needs a queue entry for its peer-closed record. With
  // its verdict already here the frame is kept with no rows, or queued as a late entry
  // when the frame queue has no room for it. A verdict that comes after the frame was
  // discarded also queues a late entry.
  wire fin_now = rxv_valid && (rxv_tag == rx_tag_reg) && rxv_data[RXV_FIN];
  wire fin_early = (vt_state_reg[rx_tag_reg*2+:2] == VT_EARLY) &&
      vt_data_reg[rx_tag_reg*RXV_W+RXV_FIN];
  wire pfd_keeps = pfd_valid && ((pfd_kind == PFD_RAW) ||
      (pfd_tcp && ((pfd_len != {LEN_W{1'b0}}) || fin_now || fin_early)));
  integer v;

  always @* begin
    wp_next = wp_reg;
    base_next = base_reg;
    half_next = half_reg;
    lo_next = lo_reg;
    ovf_next = ovf_reg;
    wr_en = 1'b0;
    wr_addr = wp_reg[ROW_AW-1:0];
    wr_data = {64'd0, lo_reg};
    fq_next = fq_reg;
    fq_tail_next = fq_tail_reg;
    vt_state_next = vt_state_reg;
    vt_slot_next = vt_slot_reg;
    vt_data_next = vt_data_reg;
    rx_tag_next = rx_tag_reg;
    fin_sid_next = fin_sid_reg;
    fin_push = 1'b0;
    fin_push_now = 1'b0;
    vq_set = 1'b0;
    vq_set_slot = vt_slot_reg[rxv_tag*FQ_AW+:FQ_AW];
    vq_put = 1'b0;
    vq_put_data = rxv_data;
    late_put = 1'b0;
    stored = 1'b0;
    keep_frame = 1'b0;
    drop_raw = 1'b0;
    used = wp_reg - free_reg;
    frame_fit = !ovf_reg && (!half_reg || (used < BUF_ROWS[ROW_AW:0]));

    // Oldest late FIN into the frame queue
    fin_pop = (fin_count_reg != {(FP_AW + 1) {1'b0}}) && (fq_count_reg < FQ_DEPTH[FQ_AW:0]);
    if (fin_pop) begin
      fq_next[fq_tail_reg*FQ_W+:FQ_W] = {
        fin_sid_reg[fin_rd_reg*SID_W+:SID_W], {LEN_W{1'b0}}, base_reg, 1'b0
      };
      fq_tail_next = fq_tail_reg + 1'b1;
    end
    frame_slot = fq_tail_next;
    fq_room_count = fq_count_reg + {{FQ_AW{1'b0}}, fin_pop};

    // Frame end: keep the frame or give its rows back. A frame may not pass a late FIN
    // that is still waiting.
    if (pfd_valid) begin
      keep_frame = pfd_keeps && frame_fit && (fq_room_count < FQ_DEPTH[FQ_AW:0]) &&
          ((fin_count_reg == {(FP_AW + 1) {1'b0}}) ||
           (fin_pop && (fin_count_reg == {{FP_AW{1'b0}}, 1'b1})));
      stored = keep_frame || (pfd_tcp && (pfd_len == {LEN_W{1'b0}}));
      drop_raw = (pfd_kind == PFD_RAW) && !keep_frame;
      if (keep_frame) begin
        if (half_reg) begin
          wr_en   = 1'b1;
          wp_next = wp_reg + 1'b1;
        end
        fq_next[frame_slot*FQ_W+:FQ_W] = {pfd_session, pfd_len, base_reg, pfd_kind == PFD_RAW};
        fq_tail_next = frame_slot + 1'b1;
        base_next = wp_next;
      end else begin
        wp_next = base_reg;
      end
      half_next = 1'b0;
      ovf_next  = 1'b0;
    end

    // Frame start, or restart at the TCP payload
    if (pb_frame_start) begin
      wp_next   = base_next;
      half_next = 1'b0;
      ovf_next  = 1'b0;
    end

    // Pack two words to a row
    half_now = half_next;
    if (pbw_valid) begin
      if (!half_now) begin
        lo_next   = pbw_data;
        half_next = 1'b1;
      end else begin
        half_next = 1'b0;
        if (!ovf_next && ((wp_next - free_reg) < BUF_ROWS[ROW_AW:0])) begin
          wr_en   = 1'b1;
          wr_addr = wp_next[ROW_AW-1:0];
          wr_data = {pbw_data, lo_reg};
          wp_next = wp_next + 1'b1;
        end else begin
          ovf_next = 1'b1;
        end
      end
    end

    // Verdicts by tag
    // Verdicts come in any order and a pure ACK's can come before its descriptor, so each
    // tag remembers whichever half came first. The verdict of a kept frame moves to the
    // frame's own slot, and that of a frame without kept payload is thrown away unless it
    // carries a FIN.
    if (rxv_valid) begin
      case (vt_state_reg[rxv_tag*2+:2])
        VT_FRAME: begin
          vq_set = 1'b1;
          vt_state_next[rxv_tag*2+:2] = VT_IDLE;
        end
        VT_DISCARD: begin
          vt_state_next[rxv_tag*2+:2] = VT_IDLE;
          if (rxv_data[RXV_FIN]) begin
            fin_push = 1'b1;
            fin_sid_next[fin_wr_reg*SID_W+:SID_W] = rxv_session;
          end
        end
        default: begin
          vt_state_next[rxv_tag*2+:2] = VT_EARLY;
          vt_data_next[rxv_tag*RXV_W+:RXV_W] = rxv_data;
        end
      endcase
    end

    // The descriptor carries no tag, so we count descriptors from reset. rx parse tags
    // every frame in the same way and sends exactly one descriptor for each.
    if (pfd_valid) begin
      rx_tag_next = rx_tag_reg + 1'b1;
    end
    // A FIN without payload that is not kept joins the late FINs, behind one pushed
    // above in the same cycle
    if (pfd_tcp) begin
      if (rxv_valid && (rxv_tag == rx_tag_reg)) begin
        vq_put = keep_frame;
        fin_push_now = !keep_frame && fin_now && (pfd_len == {LEN_W{1'b0}});
        vt_state_next[rx_tag_reg*2+:2] = VT_IDLE;
      end else if (vt_state_reg[rx_tag_reg*2+:2] == VT_EARLY) begin
        vq_put = keep_frame;
        vq_put_data = vt_data_reg[rx_tag_reg*RXV_W+:RXV_W];
        fin_push_now = !keep_frame && fin_early && (pfd_len == {LEN_W{1'b0}});
        vt_state_next[rx_tag_reg*2+:2] = VT_IDLE;
      end else begin
        vt_state_next[rx_tag_reg*2+:2] = keep_frame ? VT_FRAME : VT_DISCARD;
        vt_slot_next[rx_tag_reg*FQ_AW+:FQ_AW] = frame_slot;
      end
    end
    fin_wr_now = fin_step(fin_wr_reg, {1'b0, fin_push});
    if (fin_push_now) begin
      fin_sid_next[fin_wr_now*SID_W+:SID_W] = pfd_session;
    end

    // The late FIN taken above carries a verdict of its own
    late_put = fin_pop;

    fin_wr_next = fin_step(fin_wr_reg, {1'b0, fin_push} + {1'b0, fin_push_now});
    fin_rd_next = fin_step(fin_rd_reg, {1'b0, fin_pop});
    fin_count_next = fin_count_reg + {{FP_AW{1'b0}}, fin_push} +
        {{FP_AW{1'b0}}, fin_push_now} - {{FP_AW{1'b0}}, fin_pop};

    // Entries that joined the delivery path, for the ring writer's ordering marks
    entries_in_next = entries_in + {{(ORD_W - 1) {1'b0}}, keep_frame} +
        {{(ORD_W - 1) {1'b0}}, fin_push} + {{(ORD_W - 1) {1'b0}}, fin_push_now};

    oq_count_next = 5'd0;
    for (v = 0; v < RX_TAGS; v = v + 1) begin
      oq_count_next = oq_count_next + {4'd0, vt_state_next[v*2+:2] != VT_IDLE};
    end
  end

  assign pfd_stored = stored;

  assign fq_head  = fq_reg[fq_head_reg*FQ_W+:FQ_W];
  assign fq_empty = (fq_count_reg == {(FQ_AW + 1) {1'b0}});
  assign vq_head  = vq_reg[fq_head_reg*RXV_W+:RXV_W];

  // Queue counts
  always @* begin
    fq_head_next = fq_head_reg + {{(FQ_AW - 1) {1'b0}}, fq_pop};
    fq_count_next = fq_count_reg + {{FQ_AW{1'b0}}, fq_tail_next != fq_tail_reg} -
                    {{FQ_AW{1'b0}}, fq_pop};
    vq_next = vq_reg;
    vq_valid_next = vq_valid_reg;
    if (vq_pop) begin
      vq_valid_next[fq_head_reg] = 1'b0;
    end
    if (vq_set) begin
      vq_valid_next[vq_set_slot] = 1'b1;
      vq_next[vq_set_slot*RXV_W+:RXV_W] = rxv_data;
    end
    if (late_put) begin
      vq_valid_next[fq_tail_reg] = 1'b1;
      vq_next[fq_tail_reg*RXV_W+:RXV_W] = late_verdict;
    end
    if (vq_put) begin
      vq_valid_next[frame_slot] = 1'b1;
      vq_next[frame_slot*RXV_W+:RXV_W] = vq_put_data;
    end
    vq_count_next = vq_count_reg + {{VQ_AW{1'b0}}, vq_set} + {{VQ_AW{1'b0}}, vq_put} +
                    {{VQ_AW{1'b0}}, late_put} - {{VQ_AW{1'b0}}, vq_pop};
  end

  always @(posedge clk) begin
    if (rst) begin
      wp_reg <= {(ROW_AW + 1) {1'b0}};
      base_reg <= {(ROW_AW + 1) {1'b0}};
      half_reg <= 1'b0;
      ovf_reg <= 1'b0;
      fq_head_reg <= {FQ_AW{1'b0}};
      fq_tail_reg <= {FQ_AW{1'b0}};
      fq_count_reg <= {(FQ_AW + 1) {1'b0}};
      oq_count_reg <= 5'd0;
      vq_valid_reg <= {VQ_DEPTH{1'b0}};
      vq_count_reg <= {(VQ_AW + 1) {1'b0}};
      vt_state_reg <= {(RX_TAGS * 2) {1'b0}};
      rx_tag_reg <= {RX_TAG_W{1'b0}};
      fin_wr_reg <= {FP_AW{1'b0}};
      fin_rd_reg <= {FP_AW{1'b0}};
      fin_count_reg <= {(FP_AW + 1) {1'b0}};
      fin_hold_reg <= 1'b0;
      entries_in <= {ORD_W{1'b0}};
    end else begin
      wp_reg <= wp_next;
      base_reg <= base_next;
      half_reg <= half_next;
      ovf_reg <= ovf_next;
      fq_head_reg <= fq_head_next;
      fq_tail_reg <= fq_tail_next;
      fq_count_reg <= fq_count_next;
      oq_count_reg <= oq_count_next;
      vq_valid_reg <= vq_valid_next;
      vq_count_reg <= vq_count_next;
      vt_state_reg <= vt_state_next;
      rx_tag_reg <= rx_tag_next;
      fin_wr_reg <= fin_wr_next;
      fin_rd_reg <= fin_rd_next;
      fin_count_reg <= fin_count_next;
      fin_hold_reg <= (fin_count_next >= SESSIONS[FP_AW:0]);
      entries_in <= entries_in_next;
    end
    lo_reg <= lo_next;
    fq_reg <= fq_next;
    vq_reg <= vq_next;
    vt_slot_reg <= vt_slot_next;
    vt_data_reg <= vt_data_next;
    fin_sid_reg <= fin_sid_next;
  end

endmodule
