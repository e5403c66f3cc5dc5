// Descriptor store and dispatch of the host DMA
//
// Every absorbed entry takes a slot of a 256-entry store and is linked onto a
// queue: one per session, one for raw frames and one for entries that complete
// at once. The head of every queue is kept in flops, a round-robin pick sends
// one head a cycle to the dispatch stage, and only that stage pops, so one
// refill pipeline (link RAM, then meta RAM) suffices. A SEND head asks the fast
// path for a reservation and stays queued when refused for lack of credit, unless
// an ABORT of its session is queued behind it, in which case it completes at once.
module otoe_dma_desc #(
    parameter SESSIONS      = 64,
    parameter STAGING_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire        ap_valid,
    input wire [ 7:0] ap_op,
    input wire [ 7:0] ap_session,
    input wire [15:0] ap_len,
    input wire [15:0] ap_tag,
    input wire [63:0] ap_addr,
    input wire [31:0] ap_iss,

    output wire       credit_return,
    output wire [7:0] store_sessions,
    input  wire       cmd_allow,

    output wire                        hr_valid,
    output wire [$clog2(SESSIONS)-1:0] hr_session,
    output wire [                15:0] hr_len,
    input  wire                        hr_grant,
    input  wire [                 3:0] hr_reason,

    output wire                        hce_valid,
    input  wire                        hce_ready,
    output wire [$clog2(SESSIONS)-1:0] hce_session,
    output wire [                50:0] hce_data,

    output wire        fj_valid,
    input  wire        fj_ready,
    output wire        fj_raw,
    output wire [ 7:0] fj_session,
    output wire [15:0] fj_len,
    output wire [15:0] fj_tag,
    output wire [63:0] fj_addr,

    output wire        lc_valid,
    input  wire        lc_ready,
    output wire [63:0] lc_data,

    input wire                        msg_done_valid,
    input wire [$clog2(SESSIONS)-1:0] msg_done_session,
    input wire [        SESSIONS-1:0] sess_drained,

    input  wire                        srel_valid,
    input  wire [$clog2(SESSIONS)-1:0] srel_session,
    output wire [        SESSIONS-1:0] sends_dead,

    input wire                        hev_valid,
    input wire [$clog2(SESSIONS)-1:0] hev_session,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the record type is needed
    input wire [                23:0] hev_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);
  localparam LISTS = SESSIONS + 2;
  localparam LIST_W = $clog2(LISTS);
  localparam LIST_RAW = SESSIONS;
  localparam LIST_NOW = SESSIONS + 1;
  localparam SLOTS = 256;
  localparam SLOT_W = 8;
  localparam CNT_W = 9;
  localparam META_W = 18;
  localparam DESC_W = 144;
  localparam JOB_W = 2 + SLOT_W + STATUS_W;
  localparam JOB_DEPTH = 4;

  localparam KIND_SEND = 2'd0;
  localparam KIND_CMD = 2'd1;
  localparam KIND_RAW = 2'd2;
  localparam KIND_NOW = 2'd3;

  // OPEN and ABORT are marked in the slot metadata, whose length field a command does not use
  localparam CMD_OPEN_BIT = 15;
  localparam CMD_ABORT_BIT = 14;

  localparam JOB_FETCH = 2'd0;
  localparam JOB_CMD = 2'd1;
  localparam JOB_CPL = 2'd2;

  // Queue of an absorbed entry
  reg [LIST_W-1:0] ap_list;
  reg [       1:0] ap_kind;
  reg [      15:0] ap_meta_len;
  always @* begin
    ap_list = LIST_NOW[LIST_W-1:0];
    ap_kind = KIND_NOW;
    ap_meta_len = {12'd0, CPL_OK};
    if (ap_op == SQ_OP_NOP) begin
      ap_meta_len = {12'd0, CPL_OK};
    end else if (ap_op == SQ_OP_RAW) begin
      if (ap_len > STAGING_BYTES[15:0]) begin
        ap_meta_len = {12'd0, CPL_TOO_LONG};
      end else if (ap_len != 16'd0) begin
        ap_list = LIST_RAW[LIST_W-1:0];
        ap_kind = KIND_RAW;
        ap_meta_len = ap_len;
      end
    end else if (ap_op == SQ_OP_SEND || ap_op == SQ_OP_OPEN || ap_op == SQ_OP_CLOSE
                 || ap_op == SQ_OP_ABORT) begin
      if ({24'd0, ap_session} >= SESSIONS) begin
        ap_meta_len = {12'd0, CPL_BAD_STATE};
      end else if ((ap_op == SQ_OP_SEND) && (ap_len > STAGING_BYTES[15:0])) begin
        ap_meta_len = {12'd0, CPL_TOO_LONG};
      end else if (ap_op != SQ_OP_SEND) begin
        ap_list = ap_session[LIST_W-1:0];
        ap_kind = KIND_CMD;
        ap_meta_len[CMD_OPEN_BIT] = (ap_op == SQ_OP_OPEN);
        ap_meta_len[CMD_ABORT_BIT] = (ap_op == SQ_OP_ABORT);
      end else if (ap_len != 16'd0) begin
        ap_list = ap_session[LIST_W-1:0];
        ap_kind = KIND_SEND;
        ap_meta_len = ap_len;
      end
    end else begin
      ap_meta_len = {12'd0, CPL_BAD_OPCODE};
    end
  end

  // Free slots, handed out by a never-used counter first
  reg [8:0] fresh_reg;
  reg [8:0] fresh_next;
  reg spare_valid_reg;
  reg spare_valid_next;
  reg [SLOT_W-1:0] spare_slot_reg;
  reg [SLOT_W-1:0] spare_slot_next;
  reg spare_load_reg;
  reg [SLOT_W-1:0] free_wr_reg;
  reg [SLOT_W-1:0] free_wr_next;
  reg [SLOT_W-1:0] free_rd_reg;
  reg [SLOT_W-1:0] free_rd_next;
  reg [8:0] free_count_reg;
  reg [8:0] free_count_next;
  wire [SLOT_W-1:0] free_rdata;
  wire slot_free;
  wire [SLOT_W-1:0] slot_free_index;
  wire              free_read = !spare_valid_reg && !spare_load_reg && (fresh_reg == SLOTS[8:0])
      && (free_count_reg != 9'd0);

  always @* begin
    fresh_next = fresh_reg;
    spare_valid_next = spare_valid_reg;
    spare_slot_next = spare_slot_reg;
    free_wr_next = free_wr_reg;
    free_rd_next = free_rd_reg;
    free_count_next = free_count_reg;
    if (ap_valid) begin
      spare_valid_next = 1'b0;
    end else if (spare_load_reg) begin
      spare_valid_next = 1'b1;
      spare_slot_next  = free_rdata;
    end else if (!spare_valid_reg && (fresh_reg != SLOTS[8:0])) begin
      spare_valid_next = 1'b1;
      spare_slot_next = fresh_reg[SLOT_W-1:0];
      fresh_next = fresh_reg + 9'd1;
    end
    if (free_read) begin
      free_rd_next = free_rd_reg + 1'b1;
    end
    if (slot_free) begin
      free_wr_next = free_wr_reg + 1'b1;
    end
    free_count_next = free_count_reg + {8'd0, slot_free} - {8'd0, free_read};
  end

  always @(posedge clk) begin
    spare_slot_reg <= spare_slot_next;
    if (rst) begin
      fresh_reg       <= 9'd0;
      spare_valid_reg <= 1'b0;
      spare_load_reg  <= 1'b0;
      free_wr_reg     <= {SLOT_W{1'b0}};
      free_rd_reg     <= {SLOT_W{1'b0}};
      free_count_reg  <= 9'd0;
    end else begin
      fresh_reg       <= fresh_next;
      spare_valid_reg <= spare_valid_next;
      spare_load_reg  <= free_read;
      free_wr_reg     <= free_wr_next;
      free_rd_reg     <= free_rd_next;
      free_count_reg  <= free_count_next;
    end
  end

  otoe_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_free (
      .clk  (clk),
      .wen  (slot_free),
      .waddr(free_wr_reg),
      .wdata(slot_free_index),
      .ren  (free_read),
      .raddr(free_rd_reg),
      .rdata(free_rdata)
  );

  wire [SLOT_W-1:0] ap_slot = spare_slot_reg;

  // Queue state, one entry per queue
  reg [LISTS*CNT_W-1:0] count_reg;
  reg [LISTS*CNT_W-1:0] count_next;
  reg [LISTS*SLOT_W-1:0] head_reg;
  reg [LISTS*SLOT_W-1:0] head_next;
  reg [LISTS*SLOT_W-1:0] tail_reg;
  reg [LISTS*SLOT_W-1:0] tail_next;
  reg [LISTS*2-1:0] kind_reg;
  reg [LISTS*2-1:0] kind_next;
  reg [LISTS*16-1:0] len_reg;
  reg [LISTS*16-1:0] len_next;
  reg [LISTS-1:0] refill_reg;
  reg [LISTS-1:0] refill_next;

  // Dispatch stage
  reg q_valid_reg;
  reg [LIST_W-1:0] q_list_reg;
  reg [SLOT_W-1:0] q_slot_reg;
  reg [1:0] q_kind_reg;
  reg [15:0] q_len_reg;
  reg [LIST_W-1:0] rr_reg;
  reg [LIST_W-1:0] rr_next;

  // Refill pipeline
  reg r1_valid_reg;
  reg [LIST_W-1:0] r1_list_reg;
  reg r2_valid_reg;
  reg [LIST_W-1:0] r2_list_reg;
  reg [SLOT_W-1:0] r2_slot_reg;
  wire [SLOT_W-1:0] link_rdata;
  wire [META_W-1:0] meta_rdata;

  // ABORTs queued per session. A SEND ahead of one is not offered to the fast path but
  // completes with a bad state, because the session will be released before it could
  // go, and a SEND that waits for window or cwnd would otherwise hold the ABORT forever.
  reg [SESSIONS*CNT_W-1:0] aborts_reg;
  reg [SESSIONS*CNT_W-1:0] aborts_next;
  reg [SESSIONS-1:0] abort_queued_reg;
  reg [SESSIONS-1:0] abort_queued_next;
  wire ap_abort = ap_valid && (ap_kind == KIND_CMD) && (ap_op == SQ_OP_ABORT);
  wire q_abort = q_valid_reg && (q_kind_reg == KIND_CMD) && q_len_reg[CMD_ABORT_BIT];
  integer a;
  always @* begin
    for (a = 0; a < SESSIONS; a = a + 1) begin
      aborts_next[a*CNT_W+:CNT_W] = aborts_reg[a*CNT_W+:CNT_W]
          + {{(CNT_W - 1) {1'b0}}, ap_abort && (ap_list == a[LIST_W-1:0])}
          - {{(CNT_W - 1) {1'b0}}, q_abort && (q_list_reg == a[LIST_W-1:0])};
      abort_queued_next[a] = aborts_next[a*CNT_W+:CNT_W] != {CNT_W{1'b0}};
    end
  end
  always @(posedge clk) begin
    if (rst) begin
      aborts_reg       <= {(SESSIONS * CNT_W) {1'b0}};
      abort_queued_reg <= {SESSIONS{1'b0}};
    end else begin
      aborts_reg       <= aborts_next;
      abort_queued_reg <= abort_queued_next;
    end
  end

  // Dispatch outcome
  wire q_send_head = q_valid_reg && (q_kind_reg == KIND_SEND);
  wire q_cancel = q_send_head && abort_queued_reg[q_list_reg[SID_W-1:0]];
  wire q_send = q_send_head && !q_cancel;
  wire                      q_refused_final = (hr_reason == RSN_TOO_LONG)
      || (hr_reason == RSN_NOT_EST) || (hr_reason == RSN_NOT_READY);
  wire q_pop = q_valid_reg && (!q_send || hr_grant || q_refused_final);
  reg [1:0] q_job_kind;
  reg [STATUS_W-1:0] q_job_status;
  always @* begin
    q_job_kind   = JOB_CPL;
    q_job_status = q_len_reg[STATUS_W-1:0];
    case (q_kind_reg)
      KIND_SEND: begin
        if (q_cancel) begin
          q_job_status = CPL_BAD_STATE;
        end else if (hr_grant) begin
          q_job_kind = JOB_FETCH;
        end else if (hr_reason == RSN_TOO_LONG) begin
          q_job_status = CPL_TOO_LONG;
        end else begin
          q_job_status = CPL_BAD_STATE;
        end
      end
      KIND_CMD: q_job_kind = JOB_CMD;
      KIND_RAW: q_job_kind = JOB_FETCH;
      default:  ;
    endcase
  end

  // Granted SENDs per session that have not left staging. A command waits behind
  // them, so that a CLOSE puts its FIN after the session's earlier messages.
  localparam OPEN_W = 5;
  reg [SESSIONS*OPEN_W-1:0] sends_open_reg;
  reg [SESSIONS*OPEN_W-1:0] sends_open_next;
  integer o;
  always @* begin
    for (o = 0; o < SESSIONS; o = o + 1) begin
      sends_open_next[o*OPEN_W+:OPEN_W] = sends_open_reg[o*OPEN_W+:OPEN_W]
          + {{(OPEN_W - 1) {1'b0}}, q_send && hr_grant && (q_list_reg == o[LIST_W-1:0])}
          - {{(OPEN_W - 1) {1'b0}}, msg_done_valid && (msg_done_session == o[SID_W-1:0])};
    end
  end
  always @(posedge clk) begin
    if (rst) begin
      sends_open_reg <= {(SESSIONS * OPEN_W) {1'b0}};
    end else begin
      sends_open_reg <= sends_open_next;
    end
  end

  // Sessions released while granted SENDs were still open. Those SENDs complete with a bad
  // state, and the session's next SEND waits until they have left staging, so that no SEND of
  // a new connection is taken for one of the old.
  reg [SESSIONS-1:0] sends_dead_reg;
  reg [SESSIONS-1:0] sends_dead_next;
  integer d;
  always @* begin
    for (d = 0; d < SESSIONS; d = d + 1) begin
      sends_dead_next[d] = (sends_dead_reg[d] || (srel_valid && srel_session == d[SID_W-1:0])) &&
          (sends_open_next[d*OPEN_W+:OPEN_W] != {OPEN_W{1'b0}});
    end
  end
  always @(posedge clk) begin
    if (rst) begin
      sends_dead_reg <= {SESSIONS{1'b0}};
    end else begin
      sends_dead_reg <= sends_dead_next;
    end
  end
  assign sends_dead = sends_dead_reg;

  // Commands handed on and not yet completed, one per session. The session's next
  // entry waits for the completion, which leaves the pipeline in the cycle that
  // the established mirror changes, so a SEND behind a CLOSE or ABORT is refused
  // by the fast path rather than granted on the old state.
  reg  [SESSIONS-1:0] cmd_wait_reg;
  reg  [SESSIONS-1:0] cmd_wait_next;
  wire                hev_completion = hev_valid && (hev_data[HEVB_TYPE+:HEV_W] == HEV_COMPLETION);
  integer w;
  always @* begin
    for (w = 0; w < SESSIONS; w = w + 1) begin
      cmd_wait_next[w] = cmd_wait_reg[w];
      if (hev_completion && (hev_session == w[SID_W-1:0])) begin
        cmd_wait_next[w] = 1'b0;
      end
      if (q_pop && (q_kind_reg == KIND_CMD) && (q_list_reg == w[LIST_W-1:0])) begin
        cmd_wait_next[w] = 1'b1;
      end
    end
  end
  always @(posedge clk) begin
    if (rst) begin
      cmd_wait_reg <= {SESSIONS{1'b0}};
    end else begin
      cmd_wait_reg <= cmd_wait_next;
    end
  end

  // Pick, the lowest eligible queue at or above the round-robin pointer first
  // The winner is found as a one-hot vector and its fields are gathered with AND-OR trees, because
  // a priority chain over every queue does not fit the cycle at full size.
  wire    [ JOB_W-1:0] job_data;
  wire                 job_valid;
  wire                 job_take;
  wire    [       2:0] job_count;
  wire                 job_room = job_count <= JOB_DEPTH - 2;
  reg     [ LISTS-1:0] eligible;
  reg     [ LISTS-1:0] pick_upper;
  reg     [ LISTS-1:0] pick_from;
  reg     [ LISTS-1:0] pick_below;
  reg     [ LISTS-1:0] pick_grant;
  reg                  pick_valid;
  reg     [LIST_W-1:0] pick_list;
  reg     [SLOT_W-1:0] pick_slot;
  reg     [       1:0] pick_kind;
  reg     [      15:0] pick_len;
  integer              l;
  integer              span;
  always @* begin
    for (l = 0; l < LISTS; l = l + 1) begin
      eligible[l] = (count_reg[l*CNT_W+:CNT_W] != {CNT_W{1'b0}}) && !refill_reg[l]
          && !(q_valid_reg && (q_list_reg == l[LIST_W-1:0]))
          && ((kind_reg[l*2+:2] != KIND_CMD) || cmd_allow) && job_room
          && ((kind_reg[l*2+:2] != KIND_CMD) || (l >= SESSIONS)
              || (sends_open_reg[(l%SESSIONS)*OPEN_W+:OPEN_W] == {OPEN_W{1'b0}}))
          && ((kind_reg[l*2+:2] != KIND_CMD) || (l >= SESSIONS) || !len_reg[l*16+CMD_OPEN_BIT]
              || sess_drained[l%SESSIONS])
          && ((l >= SESSIONS) || !cmd_wait_reg[l%SESSIONS])
          && ((l >= SESSIONS) || !sends_dead_reg[l%SESSIONS]);
      pick_upper[l] = eligible[l] && (l[LIST_W-1:0] >= rr_reg);
    end
    pick_valid = |eligible;
    pick_from  = (|pick_upper) ? pick_upper : eligible;

    // Lowest set bit, from a prefix OR of the bits below it
    pick_below = pick_from << 1;
    for (span = 1; span < LISTS; span = span * 2) begin
      pick_below = pick_below | (pick_below << span);
    end
    pick_grant = pick_from & ~pick_below;

    // Winner's fields
    pick_list  = {LIST_W{1'b0}};
    pick_slot  = {SLOT_W{1'b0}};
    pick_kind  = 2'd0;
    pick_len   = 16'd0;
    for (l = 0; l < LISTS; l = l + 1) begin
      pick_list = pick_list | ({LIST_W{pick_grant[l]}} & l[LIST_W-1:0]);
      pick_slot = pick_slot | ({SLOT_W{pick_grant[l]}} & head_reg[l*SLOT_W+:SLOT_W]);
      pick_kind = pick_kind | ({2{pick_grant[l]}} & kind_reg[l*2+:2]);
      pick_len  = pick_len | ({16{pick_grant[l]}} & len_reg[l*16+:16]);
    end

    rr_next = rr_reg;
    if (pick_valid) begin
      rr_next = (pick_list == LISTS[LIST_W-1:0] - 1'b1) ? {LIST_W{1'b0}} : pick_list + 1'b1;
    end
  end

  // Queue updates
  integer k;
  always @* begin
    count_next  = count_reg;
    head_next   = head_reg;
    tail_next   = tail_reg;
    kind_next   = kind_reg;
    len_next    = len_reg;
    refill_next = refill_reg;
    for (k = 0; k < LISTS; k = k + 1) begin : list_update
      reg             add;
      reg             remove;
      reg [CNT_W-1:0] count_now;
      add = ap_valid && (ap_list == k[LIST_W-1:0]);
      remove = q_pop && (q_list_reg == k[LIST_W-1:0]);
      count_now = count_reg[k*CNT_W+:CNT_W];
      count_next[k*CNT_W+:CNT_W] = count_now + {{(CNT_W - 1) {1'b0}}, add}
          - {{(CNT_W - 1) {1'b0}}, remove};
      if (add) begin
        tail_next[k*SLOT_W+:SLOT_W] = ap_slot;
      end
      if (add && ((count_now == {CNT_W{1'b0}}) || (remove && (count_now == 9'd1)))) begin
        head_next[k*SLOT_W+:SLOT_W] = ap_slot;
        kind_next[k*2+:2] = ap_kind;
        len_next[k*16+:16] = ap_meta_len;
      end else if (remove && (count_now != 9'd1)) begin
        refill_next[k] = 1'b1;
      end
      if (r2_valid_reg && (r2_list_reg == k[LIST_W-1:0])) begin
        refill_next[k] = 1'b0;
        head_next[k*SLOT_W+:SLOT_W] = r2_slot_reg;
        kind_next[k*2+:2] = meta_rdata[17:16];
        len_next[k*16+:16] = meta_rdata[15:0];
      end
    end
  end

  wire [CNT_W-1:0] ap_count = count_reg[ap_list*CNT_W+:CNT_W];
  wire [CNT_W-1:0] q_count = count_reg[q_list_reg*CNT_W+:CNT_W];
  wire ap_link = ap_valid && (ap_count != {CNT_W{1'b0}});

  always @(posedge clk) begin
    head_reg    <= head_next;
    tail_reg    <= tail_next;
    kind_reg    <= kind_next;
    len_reg     <= len_next;
    q_list_reg  <= pick_list;
    q_slot_reg  <= pick_slot;
    q_kind_reg  <= pick_kind;
    q_len_reg   <= pick_len;
    r1_list_reg <= q_list_reg;
    r2_list_reg <= r1_list_reg;
    r2_slot_reg <= link_rdata;
    if (rst) begin
      count_reg    <= {(LISTS * CNT_W) {1'b0}};
      refill_reg   <= {LISTS{1'b0}};
      q_valid_reg  <= 1'b0;
      rr_reg       <= {LIST_W{1'b0}};
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      count_reg    <= count_next;
      refill_reg   <= refill_next;
      q_valid_reg  <= pick_valid;
      rr_reg       <= rr_next;
      r1_valid_reg <= q_pop && (q_count != 9'd1);
      r2_valid_reg <= r1_valid_reg;
    end
  end

  // Sessions with entries in the store
  wire held_add = ap_valid && (ap_list < SESSIONS[LIST_W-1:0]) && (ap_count == {CNT_W{1'b0}});
  wire held_drop = q_pop && (q_list_reg < SESSIONS[LIST_W-1:0]) && (q_count == 9'd1)
      && !(ap_valid && (ap_list == q_list_reg));
  reg [SID_W:0] held_reg;
  always @(posedge clk) begin
    if (rst) begin
      held_reg <= {(SID_W + 1) {1'b0}};
    end else begin
      held_reg <= held_reg + {{SID_W{1'b0}}, held_add} - {{SID_W{1'b0}}, held_drop};
    end
  end
  assign store_sessions = {{(7 - SID_W) {1'b0}}, held_reg};

  otoe_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_link (
      .clk  (clk),
      .wen  (ap_link),
      .waddr(tail_reg[ap_list*SLOT_W+:SLOT_W]),
      .wdata(ap_slot),
      .ren  (q_pop),
      .raddr(q_slot_reg),
      .rdata(link_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(META_W)
  ) u_meta (
      .clk  (clk),
      .wen  (ap_valid),
      .waddr(ap_slot),
      .wdata({ap_kind, ap_meta_len}),
      .ren  (r1_valid_reg),
      .raddr(link_rdata),
      .rdata(meta_rdata)
  );

  // Reservation request
  assign hr_valid   = q_send;
  assign hr_session = q_list_reg[SID_W-1:0];
  assign hr_len     = q_len_reg;

  // Jobs, whose room was checked at the pick
  /* verilator lint_off UNUSEDSIGNAL */
  wire       job_push_ready;
  wire [1:0] fetch_job_count;
  wire [1:0] local_cpl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  otoe_dma_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(q_pop),
      .s_ready(job_push_ready),
      .s_data ({q_job_kind, q_slot_reg, q_job_status}),
      .m_valid(job_valid),
      .m_ready(job_take),
      .m_data (job_data),
      .count  (job_count)
  );

  // Job reader, which reads the slot and frees it
  reg                 j1_valid_reg;
  reg                 j1_valid_next;
  reg  [         1:0] j1_kind_reg;
  reg  [  SLOT_W-1:0] j1_slot_reg;
  reg  [STATUS_W-1:0] j1_status_reg;
  wire [  DESC_W-1:0] desc_rdata;
  reg                 j1_done;
  wire                fj_room;
  wire                lc_room;
  reg                 hce_valid_reg;
  reg                 hce_valid_next;
  reg  [   SID_W-1:0] hce_session_reg;
  reg  [   HCE_W-1:0] hce_data_reg;

  wire [         7:0] desc_op = desc_rdata[7:0];
  wire [         7:0] desc_session = desc_rdata[15:8];
  wire [        15:0] desc_len = desc_rdata[31:16];
  wire [        15:0] desc_tag = desc_rdata[47:32];
  wire [        63:0] desc_addr = desc_rdata[111:48];
  wire [        31:0] desc_iss = desc_rdata[143:112];

  always @* begin
    case (j1_kind_reg)
      JOB_FETCH: j1_done = j1_valid_reg && fj_room;
      JOB_CMD:   j1_done = j1_valid_reg && (!hce_valid_reg || hce_ready);
      default:   j1_done = j1_valid_reg && lc_room;
    endcase
  end

  assign job_take = job_valid && !ap_valid && (!j1_valid_reg || j1_done);

  always @* begin
    j1_valid_next  = j1_valid_reg;
    hce_valid_next = hce_valid_reg;
    if (hce_valid_reg && hce_ready) begin
      hce_valid_next = 1'b0;
    end
    if (j1_done && (j1_kind_reg == JOB_CMD)) begin
      hce_valid_next = 1'b1;
    end
    if (j1_done) begin
      j1_valid_next = 1'b0;
    end
    if (job_take) begin
      j1_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      j1_kind_reg   <= job_data[JOB_W-1-:2];
      j1_slot_reg   <= job_data[STATUS_W+:SLOT_W];
      j1_status_reg <= job_data[STATUS_W-1:0];
    end
    if (j1_done && (j1_kind_reg == JOB_CMD)) begin
      hce_session_reg <= desc_session[SID_W-1:0];
      hce_data_reg    <= {desc_iss, desc_tag, desc_op[HOP_W-1:0]};
    end
    if (rst) begin
      j1_valid_reg  <= 1'b0;
      hce_valid_reg <= 1'b0;
    end else begin
      j1_valid_reg  <= j1_valid_next;
      hce_valid_reg <= hce_valid_next;
    end
  end

  otoe_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk  (clk),
      .en   (ap_valid || job_take),
      .we   (ap_valid),
      .addr (ap_valid ? ap_slot : job_data[STATUS_W+:SLOT_W]),
      .wdata({ap_iss, ap_addr, ap_tag, ap_len, ap_session, ap_op}),
      .rdata(desc_rdata)
  );

  assign slot_free       = j1_done;
  assign slot_free_index = j1_slot_reg;
  assign credit_return   = j1_done;

  // Outputs
  assign hce_valid       = hce_valid_reg;
  assign hce_session     = hce_session_reg;
  assign hce_data        = hce_data_reg;

  otoe_dma_fifo #(
      .WIDTH(1 + 8 + 16 + 16 + 64),
      .DEPTH(2)
  ) u_fetch_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(j1_done && (j1_kind_reg == JOB_FETCH)),
      .s_ready(fj_room),
      .s_data ({desc_op == SQ_OP_RAW, desc_session, desc_len, desc_tag, desc_addr}),
      .m_valid(fj_valid),
      .m_ready(fj_ready),
      .m_data ({fj_raw, fj_session, fj_len, fj_tag, fj_addr}),
      .count  (fetch_job_count)
  );

  otoe_dma_fifo #(
      .WIDTH(64),
      .DEPTH(2)
  ) u_local_cpl (
      .clk    (clk),
      .rst    (rst),
      .s_valid(j1_done && (j1_kind_reg == JOB_CPL)),
      .s_ready(lc_room),
      .s_data ({desc_tag, 16'd0, 4'd0, j1_status_reg, desc_session, 8'd0, RQ_REC_CPL}),
      .m_valid(lc_valid),
      .m_ready(lc_ready),
      .m_data (lc_data),
      .count  (local_cpl_count)
  );

endmodule
