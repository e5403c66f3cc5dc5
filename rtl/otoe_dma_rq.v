// Receive ring writer of the host DMA
//
// Records come from rx deliver as a stream and from three header-only sources:
// host events of the pipeline, completions decided here, and completions of
// fetched payloads. We take one record at a time, wait until it fits behind
// the consumer index (writing a PAD record first when it would run past the
// ring's end), and stream it on the write channel in bursts that never cross
// 4 KiB. The producer index moves only when the last response of a record is
// back, and several records can be waiting for responses. A host event is
// written only after every entry that rx deliver had taken in before it, and
// ahead of every entry taken in after it, so a session's records and events
// reach the ring in the order they arose.
module otoe_dma_rq #(
    parameter SESSIONS  = 64,
    parameter HEV_DEPTH = 128
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire [63:0] cfg_rq_base,
    input wire [ 4:0] cfg_rq_size_log2,
    input wire [31:0] cfg_rq_ci,
    input wire        cfg_enable,
    input wire [15:0] cfg_irq_mod_count,
    input wire [31:0] cfg_irq_mod_time,

    output wire        aw_valid,
    input  wire        aw_ready,
    output wire [63:0] aw_addr,
    output wire [ 7:0] aw_len,
    output wire        w_valid,
    input  wire        w_ready,
    output wire [63:0] w_data,
    output wire        w_last,
    input  wire        b_valid,
    output wire        b_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 only tells DECERR from SLVERR
    input  wire [ 1:0] b_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                        hev_valid,
    input wire [$clog2(SESSIONS)-1:0] hev_session,
    input wire [                23:0] hev_data,

    input  wire        lc_valid,
    output wire        lc_ready,
    input  wire [63:0] lc_data,
    input  wire        fc_valid,
    output wire        fc_ready,
    input  wire [63:0] fc_data,

    input  wire        rxr_valid,
    output wire        rxr_ready,
    input  wire [63:0] rxr_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // The header length decides the record's end, and the checker compares it
    input  wire        rxr_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [11:0] rxd_entries_in,
    input  wire [11:0] rxd_entries_done,

    input  wire        cmd_issued,
    output wire        cmd_allow,
    output wire [31:0] rq_pi,
    output wire        rq_halted,
    output wire        rq_error,
    output wire        error_event,
    output wire        irq_rq_event,
    output wire        record_event,
    output wire        axi_error_event,
    output wire        drop_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);
  localparam HEV_ENTRY_W = SID_W + HEVB_W;
  localparam HEV_CNT_W = $clog2(HEV_DEPTH + 1);
  localparam CMD_SLACK = 4;
  localparam BURSTS = 8;
  localparam BEATS_W = 14;

  localparam ST_IDLE = 3'd0;
  localparam ST_CHECK = 3'd1;
  localparam ST_PAD = 3'd2;
  localparam ST_HEAD = 3'd3;
  localparam ST_DATA = 3'd4;
  localparam ST_SKIP = 3'd5;

  localparam SRC_SHORT = 1'b0;
  localparam SRC_STREAM = 1'b1;

  // Host events, which cannot be held back
  wire                   hev_fifo_valid;
  wire                   hev_fifo_pop;
  wire [HEV_ENTRY_W-1:0] hev_fifo_data;
  wire                   hev_room;
  wire                   hev_keep = hev_valid && (hev_data[HEVB_TYPE+:HEV_W] != HEV_NONE);

  // Event queue in a 1R1W RAM whose read register is the queue's output
  localparam HEV_PTR_W = $clog2(HEV_DEPTH);

  reg [HEV_PTR_W-1:0] hev_wr_reg;
  reg [HEV_PTR_W-1:0] hev_rd_reg;
  reg [HEV_CNT_W-1:0] hev_stored_reg;
  reg [HEV_CNT_W-1:0] hev_count_reg;
  reg hev_pending_reg;
  reg hev_out_reg;
  reg hev_out_next;

  wire hev_push = hev_keep && hev_room;
  wire [HEV_CNT_W-1:0] hev_count_next = hev_count_reg + {{(HEV_CNT_W - 1) {1'b0}}, hev_push}
      - {{(HEV_CNT_W - 1) {1'b0}}, hev_fifo_pop};
  wire hev_read = (hev_stored_reg != {HEV_CNT_W{1'b0}}) && !hev_pending_reg
      && (!hev_out_reg || hev_fifo_pop);

  always @* begin
    hev_out_next = hev_out_reg;
    if (hev_fifo_pop) begin
      hev_out_next = 1'b0;
    end
    if (hev_pending_reg) begin
      hev_out_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hev_wr_reg      <= {HEV_PTR_W{1'b0}};
      hev_rd_reg      <= {HEV_PTR_W{1'b0}};
      hev_stored_reg  <= {HEV_CNT_W{1'b0}};
      hev_count_reg   <= {HEV_CNT_W{1'b0}};
      hev_pending_reg <= 1'b0;
      hev_out_reg     <= 1'b0;
    end else begin
      hev_wr_reg <= hev_wr_reg + {{(HEV_PTR_W - 1) {1'b0}}, hev_push};
      hev_rd_reg <= hev_rd_reg + {{(HEV_PTR_W - 1) {1'b0}}, hev_read};
      hev_stored_reg  <= hev_stored_reg + {{(HEV_CNT_W - 1) {1'b0}}, hev_push}
          - {{(HEV_CNT_W - 1) {1'b0}}, hev_read};
      hev_count_reg <= hev_count_next;
      hev_pending_reg <= hev_read;
      hev_out_reg <= hev_out_next;
    end
  end

  otoe_ram_1r1w #(
      .DEPTH(HEV_DEPTH),
      .WIDTH(HEV_ENTRY_W)
  ) u_events (
      .clk  (clk),
      .wen  (hev_push),
      .waddr(hev_wr_reg),
      .wdata({hev_session, hev_data}),
      .ren  (hev_read),
      .raddr(hev_rd_reg),
      .rdata(hev_fifo_data)
  );

  assign hev_room = hev_count_reg != HEV_DEPTH[HEV_CNT_W-1:0];

  // Ordering marks
  // Each queued event gets the count of entries rx deliver had taken in by the end of its
  // push cycle, so the mark is written one cycle later. A walker passes the events in
  // queue order once rx deliver's done count reaches their marks, and only a passed event
  // is written. The walker compares every mark from the cycle it reaches it, so the free
  // running counts are never compared more than half their range apart.
  reg                 mark_push_reg;
  reg [HEV_PTR_W-1:0] mark_addr_reg;
  reg [HEV_PTR_W-1:0] walk_ptr_reg;
  reg [HEV_CNT_W-1:0] unpassed_reg;
  reg [HEV_CNT_W-1:0] passed_reg;
  reg                 walk_read_reg;
  reg                 walk_have_reg;
  reg [    ORD_W-1:0] walk_mark_reg;
  wire [    ORD_W-1:0] mark_rdata;
  wire [    ORD_W-1:0] walk_gap = walk_mark_reg - rxd_entries_done;
  wire walk_pass = walk_have_reg && ((walk_gap == {ORD_W{1'b0}}) || walk_gap[ORD_W-1]);
  wire walk_read = !walk_have_reg && !walk_read_reg && (unpassed_reg != {HEV_CNT_W{1'b0}});

  always @(posedge clk) begin
    mark_addr_reg <= hev_wr_reg;
    if (walk_read_reg) begin
      walk_mark_reg <= mark_rdata;
    end
    if (rst) begin
      mark_push_reg <= 1'b0;
      walk_ptr_reg  <= {HEV_PTR_W{1'b0}};
      unpassed_reg  <= {HEV_CNT_W{1'b0}};
      passed_reg    <= {HEV_CNT_W{1'b0}};
      walk_read_reg <= 1'b0;
      walk_have_reg <= 1'b0;
    end else begin
      mark_push_reg <= hev_push;
      walk_ptr_reg  <= walk_ptr_reg + {{(HEV_PTR_W - 1) {1'b0}}, walk_pass};
      unpassed_reg  <= unpassed_reg + {{(HEV_CNT_W - 1) {1'b0}}, mark_push_reg}
          - {{(HEV_CNT_W - 1) {1'b0}}, walk_pass};
      passed_reg    <= passed_reg + {{(HEV_CNT_W - 1) {1'b0}}, walk_pass}
          - {{(HEV_CNT_W - 1) {1'b0}}, hev_fifo_pop};
      walk_read_reg <= walk_read;
      walk_have_reg <= (walk_have_reg && !walk_pass) || walk_read_reg;
    end
  end

  otoe_ram_1r1w #(
      .DEPTH(HEV_DEPTH),
      .WIDTH(ORD_W)
  ) u_marks (
      .clk  (clk),
      .wen  (mark_push_reg),
      .waddr(mark_addr_reg),
      .wdata(rxd_entries_in),
      .ren  (walk_read),
      .raddr(walk_ptr_reg),
      .rdata(mark_rdata)
  );

  // The oldest event is at the output, so it is passed whenever any event is
  assign hev_fifo_valid = hev_out_reg && (passed_reg != {HEV_CNT_W{1'b0}});

  // Received data waits while the oldest queued event is due or its mark is still being
  // read. rx deliver offers its next record in the cycle after the done count moves, which
  // is before the event it released shows as passed, and that record entered after the event.
  wire stream_hold = (passed_reg != {HEV_CNT_W{1'b0}}) || walk_pass
      || ((unpassed_reg != {HEV_CNT_W{1'b0}}) && !walk_have_reg);

  // Commands wait while events queue, so that at most CMD_SLACK completions and
  // the sessions' own state events can arrive while the ring is stalled
  reg  [4:0] cmd_inflight_reg;
  reg  [4:0] cmd_inflight_next;
  wire       cmd_done = hev_valid && (hev_data[HEVB_TYPE+:HEV_W] == HEV_COMPLETION);

  always @* begin
    cmd_inflight_next = cmd_inflight_reg + {4'd0, cmd_issued};
    if (cmd_done && (cmd_inflight_next != 5'd0)) begin
      cmd_inflight_next = cmd_inflight_next - 5'd1;
    end
  end

  // The allowance is registered from the next counts, so it equals the sum of the current ones.
  // It feeds the dispatch pick in the descriptor store, which has no time left for the add.
  reg cmd_allow_reg;
  wire cmd_allow_next = ({{(HEV_CNT_W > 5 ? HEV_CNT_W - 5 : 0) {1'b0}}, cmd_inflight_next}
      + hev_count_next) < CMD_SLACK;

  always @(posedge clk) begin
    if (rst) begin
      cmd_inflight_reg <= 5'd0;
      cmd_allow_reg    <= 1'b1;
    end else begin
      cmd_inflight_reg <= cmd_inflight_next;
      cmd_allow_reg    <= cmd_allow_next;
    end
  end

  assign cmd_allow = cmd_allow_reg;

  wire [HEV_W-1:0] ev_type = hev_fifo_data[HEVB_TYPE+:HEV_W];
  wire [STATUS_W-1:0] ev_status = hev_fifo_data[HEVB_STATUS+:STATUS_W];
  wire [15:0] ev_tag = hev_fifo_data[HEVB_TAG+:16];
  wire [7:0] ev_session = {{(8 - SID_W) {1'b0}}, hev_fifo_data[HEVB_W+:SID_W]};
  wire [63:0] ev_header = (ev_type == HEV_COMPLETION)
      ? {ev_tag, 16'd0, 4'd0, ev_status, ev_session, 8'd0, RQ_REC_CPL}
      : {16'd0, 16'd0, 4'd0, ev_type, ev_session, 8'd0, RQ_REC_EVENT};

  // Ring geometry and space, one cycle behind the indices
  wire [ 4:0] size_log2 = (cfg_rq_size_log2 < 5'd6) ? 5'd6
      : ((cfg_rq_size_log2 > 5'd20) ? 5'd20 : cfg_rq_size_log2);
  wire [20:0] ring_bytes = 21'd1 << size_log2;
  wire [20:0] ring_mask = ring_bytes - 21'd1;

  reg [31:0] wr_pi_reg;
  reg [31:0] wr_pi_next;
  reg [31:0] used_reg;
  reg [20:0] offset_reg;
  reg [20:0] space_reg;
  reg [20:0] to_end_reg;
  reg [1:0] settle_reg;
  reg [1:0] settle_next;

  // Two stages behind the write index, so a check waits two cycles after it moves
  always @(posedge clk) begin
    used_reg   <= wr_pi_reg - cfg_rq_ci;
    offset_reg <= wr_pi_reg[20:0] & ring_mask;
    space_reg  <= (used_reg > {11'd0, ring_bytes}) ? 21'd0 : ring_bytes - used_reg[20:0];
    to_end_reg <= ring_bytes - offset_reg;
  end

  // Record front end
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg src_reg;
  reg src_next;
  reg [63:0] header_reg;
  reg [63:0] header_next;
  reg [16:0] size_reg;
  reg [16:0] size_next;
  reg [15:0] pad_len_reg;
  reg [15:0] pad_len_next;
  reg halted_reg;
  reg halted_next;
  reg error_reg;
  reg error_next;
  reg enable_prev_reg;
  reg failed_reg;
  reg failed_next;
  reg [3:0] bursts_reg;
  reg [3:0] bursts_next;

  // Record handed to the burst generator
  reg rec_valid;
  reg [63:0] rec_addr;
  reg [BEATS_W-1:0] rec_beats;
  reg [31:0] rec_end;
  reg rec_pad;

  wire gen_idle;
  wire word_take;
  wire running = init_done && cfg_enable && !halted_reg && !failed_reg;

  wire [15:0] stream_len = rxr_data[47:32];
  wire [16:0] stream_size = {1'b0, stream_len[15:3], 3'd0}
      + ((stream_len[2:0] != 3'd0) ? 17'd16 : 17'd8);
  wire need_pad = {4'd0, size_reg} > to_end_reg;
  wire pad_fits = to_end_reg <= space_reg;
  wire rec_fits = {4'd0, size_reg} <= space_reg;

  reg [BEATS_W-1:0] beat_reg;
  reg [BEATS_W-1:0] beat_next;
  wire [BEATS_W-1:0] size_beats = size_reg[16:3];

  reg word_valid;
  reg [63:0] word_data;
  reg pick_event;
  reg pick_local;
  reg pick_fetch;

  always @* begin
    state_next = state_reg;
    src_next = src_reg;
    header_next = header_reg;
    size_next = size_reg;
    pad_len_next = pad_len_reg;
    wr_pi_next = wr_pi_reg;
    beat_next = beat_reg;
    pick_event = 1'b0;
    pick_local = 1'b0;
    pick_fetch = 1'b0;
    rec_valid = 1'b0;
    rec_addr = cfg_rq_base + {43'd0, offset_reg};
    rec_beats = size_beats;
    rec_end = wr_pi_reg + {15'd0, size_reg};
    rec_pad = 1'b0;
    word_valid = 1'b0;
    word_data = header_reg;

    case (state_reg)
      ST_IDLE: begin
        if (running) begin
          src_next  = SRC_SHORT;
          size_next = 17'd8;
          if (hev_fifo_valid) begin
            pick_event  = 1'b1;
            header_next = ev_header;
            state_next  = ST_CHECK;
          end else if (lc_valid) begin
            pick_local  = 1'b1;
            header_next = lc_data;
            state_next  = ST_CHECK;
          end else if (fc_valid) begin
            pick_fetch  = 1'b1;
            header_next = fc_data;
            state_next  = ST_CHECK;
          end else if (rxr_valid && !stream_hold) begin
            src_next = SRC_STREAM;
            header_next = rxr_data;
            size_next = stream_size;
            state_next = ST_CHECK;
          end
        end
      end
      ST_CHECK: begin
        if (gen_idle && running && (settle_reg == 2'd0)) begin
          if ({4'd0, size_reg} > ring_bytes) begin
            beat_next  = {BEATS_W{1'b0}};
            state_next = ST_SKIP;
          end else if (need_pad && pad_fits && (to_end_reg != ring_bytes)) begin
            rec_valid = 1'b1;
            rec_beats = {{(BEATS_W - 1) {1'b0}}, 1'b1};
            rec_end = wr_pi_reg + {11'd0, to_end_reg};
            rec_pad = 1'b1;
            pad_len_next = to_end_reg[15:0] - 16'd8;
            wr_pi_next = rec_end;
            state_next = ST_PAD;
          end else if (!need_pad && rec_fits) begin
            rec_valid  = 1'b1;
            wr_pi_next = rec_end;
            beat_next  = {BEATS_W{1'b0}};
            state_next = (src_reg == SRC_STREAM) ? ST_DATA : ST_HEAD;
          end
        end
      end
      ST_PAD: begin
        word_valid = 1'b1;
        word_data  = {16'd0, pad_len_reg, 24'd0, RQ_REC_PAD};
        if (word_take) begin
          state_next = ST_CHECK;
        end
      end
      ST_HEAD: begin
        word_valid = 1'b1;
        if (word_take) begin
          state_next = ST_IDLE;
        end
      end
      ST_DATA: begin
        word_valid = rxr_valid;
        word_data  = rxr_data;
        if (word_take) begin
          beat_next = beat_reg + 1'b1;
          if (beat_reg == size_beats - 1'b1) begin
            state_next = ST_IDLE;
          end
        end
      end
      ST_SKIP: begin
        if (rxr_valid) begin
          beat_next = beat_reg + 1'b1;
          if (beat_reg == size_beats - 1'b1) begin
            state_next = ST_IDLE;
          end
        end
      end
      default: state_next = ST_IDLE;
    endcase

    if (failed_reg && !halted_reg && !cfg_enable && ((state_reg == ST_IDLE) || (state_reg == ST_CHECK))
        && gen_idle && (bursts_reg == 4'd0)) begin
      wr_pi_next = rq_pi;
    end

    settle_next = (settle_reg == 2'd0) ? 2'd0 : settle_reg - 2'd1;
    if (wr_pi_next != wr_pi_reg) begin
      settle_next = 2'd2;
    end
  end

  // A record that can never fit in the ring is read from rx deliver and dropped
  wire skip_start = (state_reg == ST_CHECK) && (state_next == ST_SKIP);
  assign drop_event = (hev_keep && !hev_room) || skip_start;

  assign hev_fifo_pop = pick_event;
  assign lc_ready = pick_local;
  assign fc_ready = pick_fetch;
  assign rxr_ready = ((state_reg == ST_DATA) && word_take) || ((state_reg == ST_SKIP) && rxr_valid);

  // Burst generator
  reg                gen_active_reg;
  reg                gen_active_next;
  reg  [       63:0] gen_addr_reg;
  reg  [       63:0] gen_addr_next;
  reg  [BEATS_W-1:0] gen_left_reg;
  reg  [BEATS_W-1:0] gen_left_next;
  reg  [       31:0] gen_end_reg;
  reg  [       31:0] gen_end_next;
  reg                gen_pad_reg;
  reg                gen_pad_next;
  reg  [BEATS_W-1:0] gen_beats_reg;
  reg  [BEATS_W-1:0] gen_beats_next;
  reg                aw_valid_reg;
  reg                aw_valid_next;
  reg  [       63:0] aw_addr_reg;
  reg  [       63:0] aw_addr_next;
  reg  [        7:0] aw_len_reg;
  reg  [        7:0] aw_len_next;
  wire               wlen_room;
  wire               resp_room;

  // Each burst's length is registered with its address. It needs only the low address
  // bits, so the next length never waits for the 64-bit address adder.
  function automatic [BEATS_W-1:0] burst_beats;
    input [BEATS_W-1:0] left;
    input [8:0] low;
    reg [9:0] to_4k;
    begin
      to_4k = 10'd512 - {1'b0, low};
      burst_beats = 256;
      if (left < burst_beats) begin
        burst_beats = left;
      end
      if ({4'd0, to_4k} < burst_beats) begin
        burst_beats = {4'd0, to_4k};
      end
    end
  endfunction

  wire [8:0] next_low = gen_addr_reg[11:3] + gen_beats_reg[8:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] rec_low = cfg_rq_base[11:0] + offset_reg[11:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire gen_issue = gen_active_reg && (!aw_valid_reg || aw_ready) && wlen_room && resp_room;
  wire gen_last = gen_left_reg == gen_beats_reg;
  assign gen_idle = !gen_active_reg;

  always @* begin
    gen_active_next = gen_active_reg;
    gen_addr_next = gen_addr_reg;
    gen_left_next = gen_left_reg;
    gen_end_next = gen_end_reg;
    gen_pad_next = gen_pad_reg;
    gen_beats_next = gen_beats_reg;
    aw_valid_next = aw_valid_reg;
    aw_addr_next = aw_addr_reg;
    aw_len_next = aw_len_reg;
    if (aw_valid_reg && aw_ready) begin
      aw_valid_next = 1'b0;
    end
    if (gen_issue) begin
      aw_valid_next = 1'b1;
      aw_addr_next  = gen_addr_reg;
      aw_len_next   = gen_beats_reg[7:0] - 8'd1;
      gen_addr_next = gen_addr_reg + {47'd0, gen_beats_reg, 3'd0};
      gen_left_next = gen_left_reg - gen_beats_reg;
      gen_beats_next = burst_beats(gen_left_next, next_low);
      if (gen_last) begin
        gen_active_next = 1'b0;
      end
    end
    if (rec_valid) begin
      gen_active_next = 1'b1;
      gen_addr_next = rec_addr;
      gen_left_next = rec_beats;
      gen_end_next = rec_end;
      gen_pad_next = rec_pad;
      gen_beats_next = burst_beats(rec_beats, rec_low[11:3]);
    end
  end

  always @(posedge clk) begin
    gen_addr_reg <= gen_addr_next;
    gen_left_reg <= gen_left_next;
    gen_end_reg  <= gen_end_next;
    gen_pad_reg  <= gen_pad_next;
    gen_beats_reg <= gen_beats_next;
    aw_addr_reg  <= aw_addr_next;
    aw_len_reg   <= aw_len_next;
    header_reg   <= header_next;
    size_reg     <= size_next;
    pad_len_reg  <= pad_len_next;
    src_reg      <= src_next;
    beat_reg     <= beat_next;
    if (rst) begin
      gen_active_reg <= 1'b0;
      aw_valid_reg   <= 1'b0;
      state_reg      <= ST_IDLE;
      wr_pi_reg      <= 32'd0;
      settle_reg     <= 2'd2;
    end else begin
      gen_active_reg <= gen_active_next;
      aw_valid_reg   <= aw_valid_next;
      state_reg      <= state_next;
      wr_pi_reg      <= wr_pi_next;
      settle_reg     <= settle_next;
    end
  end

  assign aw_valid = aw_valid_reg;
  assign aw_addr  = aw_addr_reg;
  assign aw_len   = aw_len_reg;

  // Burst lengths for the write channel
  wire       wlen_valid;
  wire       wlen_pop;
  wire [7:0] wlen_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] wlen_count;
  /* verilator lint_on UNUSEDSIGNAL */

  otoe_dma_fifo #(
      .WIDTH(8),
      .DEPTH(BURSTS)
  ) u_wlen (
      .clk    (clk),
      .rst    (rst),
      .s_valid(gen_issue),
      .s_ready(wlen_room),
      .s_data (gen_beats_reg[7:0] - 8'd1),
      .m_valid(wlen_valid),
      .m_ready(wlen_pop),
      .m_data (wlen_data),
      .count  (wlen_count)
  );

  // Write beats
  reg         w_valid_reg;
  reg         w_valid_next;
  reg  [63:0] w_data_reg;
  reg         w_last_reg;
  reg  [ 7:0] w_beat_reg;
  reg  [ 7:0] w_beat_next;
  wire        w_load = word_valid && wlen_valid && (!w_valid_reg || w_ready);
  wire        w_load_last = w_beat_reg == wlen_data;

  assign word_take = w_load;
  assign wlen_pop  = w_load && w_load_last;

  always @* begin
    w_valid_next = w_valid_reg;
    w_beat_next  = w_beat_reg;
    if (w_valid_reg && w_ready) begin
      w_valid_next = 1'b0;
    end
    if (w_load) begin
      w_valid_next = 1'b1;
      w_beat_next  = w_load_last ? 8'd0 : w_beat_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= word_data;
    end
    if (rst) begin
      w_valid_reg <= 1'b0;
      w_last_reg  <= 1'b0;
      w_beat_reg  <= 8'd0;
    end else begin
      w_valid_reg <= w_valid_next;
      w_beat_reg  <= w_beat_next;
      if (w_load) begin
        w_last_reg <= w_load_last;
      end
    end
  end

  assign w_valid = w_valid_reg;
  assign w_data  = w_data_reg;
  assign w_last  = w_last_reg;

  // Responses in burst order
  wire        resp_valid;
  wire [33:0] resp_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 3:0] resp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        b_error = b_valid && b_resp[1];

  otoe_dma_fifo #(
      .WIDTH(34),
      .DEPTH(BURSTS)
  ) u_resp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(gen_issue),
      .s_ready(resp_room),
      .s_data ({gen_last, gen_pad_reg, gen_end_reg}),
      .m_valid(resp_valid),
      .m_ready(b_valid),
      .m_data (resp_data),
      .count  (resp_count)
  );

  reg [31:0] pi_reg;
  reg [31:0] pi_next;
  reg        rec_done;

  always @* begin
    pi_next = pi_reg;
    rec_done = 1'b0;
    halted_next = halted_reg;
    error_next = error_reg;
    failed_next = failed_reg;
    bursts_next = bursts_reg + {3'd0, gen_issue} - {3'd0, b_valid};
    if (b_valid && resp_valid && resp_data[33] && !b_error && !failed_reg) begin
      pi_next  = resp_data[31:0];
      rec_done = !resp_data[32];
    end
    if (b_error) begin
      failed_next = 1'b1;
      halted_next = 1'b1;
      error_next  = 1'b1;
    end
    if (!cfg_enable) begin
      halted_next = 1'b0;
    end
    if (cfg_enable && !enable_prev_reg) begin
      error_next = 1'b0;
    end
    if (failed_reg && !halted_reg && !cfg_enable && ((state_reg == ST_IDLE) || (state_reg == ST_CHECK))
        && gen_idle && (bursts_reg == 4'd0)) begin
      failed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pi_reg          <= 32'd0;
      halted_reg      <= 1'b0;
      error_reg       <= 1'b0;
      failed_reg      <= 1'b0;
      bursts_reg      <= 4'd0;
      enable_prev_reg <= 1'b0;
    end else begin
      pi_reg          <= pi_next;
      halted_reg      <= halted_next;
      error_reg       <= error_next;
      failed_reg      <= failed_next;
      bursts_reg      <= bursts_next;
      enable_prev_reg <= cfg_enable;
    end
  end

  assign b_ready         = 1'b1;
  assign rq_pi           = pi_reg;
  assign rq_halted       = halted_reg;
  assign rq_error        = error_reg;
  assign error_event     = b_error && !halted_reg;
  assign axi_error_event = b_error;
  assign record_event    = rec_done;

  // Interrupt moderation
  reg [15:0] pending_reg;
  reg [15:0] pending_next;
  reg [31:0] timer_reg;
  reg [31:0] timer_next;
  reg timer_on_reg;
  reg timer_on_next;
  reg irq_fire;
  wire [15:0] threshold = (cfg_irq_mod_count == 16'd0) ? 16'd1 : cfg_irq_mod_count;
  wire timer_fire = timer_on_reg && (cfg_irq_mod_time != 32'd0) && (timer_reg >= cfg_irq_mod_time);

  always @* begin
    pending_next = pending_reg;
    timer_next = timer_reg;
    timer_on_next = timer_on_reg;
    irq_fire = 1'b0;
    if (timer_on_reg) begin
      timer_next = timer_reg + 32'd1;
    end
    if (rec_done) begin
      pending_next = pending_reg + 16'd1;
      if (!timer_on_reg) begin
        timer_on_next = 1'b1;
        timer_next = 32'd1;
      end
    end
    if ((rec_done && (pending_reg + 16'd1 >= threshold)) || timer_fire) begin
      irq_fire = 1'b1;
      pending_next = 16'd0;
      timer_on_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    timer_reg <= timer_next;
    if (rst) begin
      pending_reg  <= 16'd0;
      timer_on_reg <= 1'b0;
    end else begin
      pending_reg  <= pending_next;
      timer_on_reg <= timer_on_next;
    end
  end

  assign irq_rq_event = irq_fire;

endmodule
