// Session table read-modify-write pipeline
// A takes at most one event a cycle from five requesters by fixed priority, holding back
// any requester whose session was admitted in the three cycles before, so two events of
// one session enter at least four cycles apart and nothing stalls behind A. R reads the
// record and F forwards the record that W writes now or wrote while the event was in R.
// W registers the execute result, writes the record and drives every side effect in the
// same cycle. The mirrors load from W and show the result one cycle after it.
module otoe_sess_table #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    init_done,
    txo_valid,
    txo_ready,
    txo_session,
    txo_data,
    rxe_valid,
    rxe_ready,
    rxe_session,
    rxe_data,
    rxd_valid,
    rxd_session,
    tme_valid,
    tme_ready,
    tme_session,
    tme_data,
    hce_valid,
    hce_ready,
    hce_session,
    hce_data,
    preg_valid,
    preg_ready,
    preg_session,
    preg_op,
    preg_cfg,
    presp_valid,
    presp_ok,
    presp_rec,
    ex_in_valid,
    ex_in_session,
    ex_in_event,
    ex_in_rec,
    ex_out_valid,
    ex_out_session,
    ex_out_rec_wr,
    ex_out_rec,
    ex_out_fx,
    mir_est,
    mir_closed,
    mir_credit,
    mir_ack_now,
    mir_ctl,
    mir_mss,
    mir_cwnd_lim,
    wb_valid,
    wb_session,
    wb_src,
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    tmw_valid,
    tmw_session,
    tmw_data,
    rbu_valid,
    rbu_session,
    rbu_op,
    rbu_seq,
    rxv_valid,
    rxv_session,
    rxv_data,
    hev_valid,
    hev_session,
    hev_data,
    rel_valid,
    rel_session,
    rel_len,
    nsw_valid,
    nsw_session,
    nsw_seq
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam integer LAST_INDEX = SESSIONS - 1;
  localparam [SID_W-1:0] LAST_SESSION = LAST_INDEX[SID_W-1:0];

  input wire clk;
  input wire rst;
  output wire init_done;

  // Requesters
  input wire txo_valid;
  output wire txo_ready;
  input wire [SID_W-1:0] txo_session;
  input wire [TXE_W-1:0] txo_data;
  input wire rxe_valid;
  output wire rxe_ready;
  input wire [SID_W-1:0] rxe_session;
  input wire [RXE_W-1:0] rxe_data;
  input wire rxd_valid;
  input wire [SID_W-1:0] rxd_session;
  input wire tme_valid;
  output wire tme_ready;
  input wire [SID_W-1:0] tme_session;
  input wire [TME_W-1:0] tme_data;
  input wire hce_valid;
  output wire hce_ready;
  input wire [SID_W-1:0] hce_session;
  input wire [HCE_W-1:0] hce_data;
  input wire preg_valid;
  output wire preg_ready;
  input wire [SID_W-1:0] preg_session;
  input wire [ROP_W-1:0] preg_op;
  input wire [SCFG_W-1:0] preg_cfg;
  output wire presp_valid;
  output wire presp_ok;
  output wire [REC_W-1:0] presp_rec;

  // Execute stages
  output wire ex_in_valid;
  output wire [SID_W-1:0] ex_in_session;
  output wire [EV_W-1:0] ex_in_event;
  output wire [REC_W-1:0] ex_in_rec;
  input wire ex_out_valid;
  input wire [SID_W-1:0] ex_out_session;
  input wire ex_out_rec_wr;
  input wire [REC_W-1:0] ex_out_rec;
  input wire [FX_W-1:0] ex_out_fx;

  // Mirrors
  output wire [SESSIONS-1:0] mir_est;
  output wire [SESSIONS-1:0] mir_closed;
  output wire [SESSIONS*CREDIT_W-1:0] mir_credit;
  output wire [SESSIONS-1:0] mir_ack_now;
  output wire [SESSIONS*CTL_W-1:0] mir_ctl;
  output wire [SESSIONS*16-1:0] mir_mss;
  output wire [SESSIONS-1:0] mir_cwnd_lim;

  // Write-back side effects
  output wire wb_valid;
  output wire [SID_W-1:0] wb_session;
  output wire [EVS_W-1:0] wb_src;
  output wire hs_wr_valid;
  output wire [SID_W-1:0] hs_wr_session;
  output wire [HS_W-1:0] hs_wr_data;
  output wire tmw_valid;
  output wire [SID_W-1:0] tmw_session;
  output wire [TMW_W-1:0] tmw_data;
  output wire rbu_valid;
  output wire [SID_W-1:0] rbu_session;
  output wire [RBU_W-1:0] rbu_op;
  output wire [SEQ_W-1:0] rbu_seq;
  output wire rxv_valid;
  output wire [SID_W-1:0] rxv_session;
  output wire [RXV_W-1:0] rxv_data;
  output wire hev_valid;
  output wire [SID_W-1:0] hev_session;
  output wire [HEVB_W-1:0] hev_data;
  output wire rel_valid;
  output wire [SID_W-1:0] rel_session;
  output wire [LEN_W-1:0] rel_len;
  output wire nsw_valid;
  output wire [SID_W-1:0] nsw_session;
  output wire [SEQ_W-1:0] nsw_seq;

  // Init sequence
  reg init_busy_reg;
  reg init_busy_next;
  reg [SID_W-1:0] init_count_reg;
  reg [SID_W-1:0] init_count_next;
  reg init_done_reg;
  reg init_done_next;

  // Stage R
  reg r_valid_reg;
  reg r_valid_next;
  reg [SID_W-1:0] r_session_reg;
  reg [SID_W-1:0] r_session_next;
  reg [EV_W-1:0] r_event_reg;
  reg [EV_W-1:0] r_event_next;

  // Stage F
  reg f_valid_reg;
  reg f_valid_next;
  reg [SID_W-1:0] f_session_reg;
  reg [SID_W-1:0] f_session_next;
  reg [EV_W-1:0] f_event_reg;
  reg [EV_W-1:0] f_event_next;
  reg f_use_hold_reg;
  reg f_use_hold_next;
  reg w_hit_reg;
  reg w_hit_next;
  reg [REC_W-1:0] hold_rec_reg;
  reg [REC_W-1:0] hold_rec_next;

  // Session in E2, admitted three cycles ago
  reg e2_valid_reg;
  reg e2_valid_next;
  reg [SID_W-1:0] e2_session_reg;
  reg [SID_W-1:0] e2_session_next;

  // Sources of the events in E1..E3, index 0 is E1
  reg [EXEC_LAT*EVS_W-1:0] ex_src_reg;
  reg [EXEC_LAT*EVS_W-1:0] ex_src_next;

  // Stage W
  reg w_valid_reg;
  reg w_valid_next;
  reg w_wen_reg;
  reg w_wen_next;
  reg [SID_W-1:0] w_session_reg;
  reg [SID_W-1:0] w_session_next;
  reg [EVS_W-1:0] w_src_reg;
  reg [EVS_W-1:0] w_src_next;
  reg [REC_W-1:0] w_rec_reg;
  reg [REC_W-1:0] w_rec_next;
  reg [FX_W-1:0] w_fx_reg;
  reg [FX_W-1:0] w_fx_next;
  reg hs_wr_valid_reg;
  reg hs_wr_valid_next;
  reg tmw_valid_reg;
  reg tmw_valid_next;
  reg rbu_valid_reg;
  reg rbu_valid_next;
  reg rxv_valid_reg;
  reg rxv_valid_next;
  reg hev_valid_reg;
  reg hev_valid_next;
  reg rel_valid_reg;
  reg rel_valid_next;
  reg nsw_valid_reg;
  reg nsw_valid_next;
  reg presp_valid_reg;
  reg presp_valid_next;

  // Mirrors
  reg [SESSIONS-1:0] mir_est_reg;
  reg [SESSIONS-1:0] mir_est_next;
  reg [SESSIONS-1:0] mir_closed_reg;
  reg [SESSIONS-1:0] mir_closed_next;
  reg [SESSIONS*CREDIT_W-1:0] mir_credit_reg;
  reg [SESSIONS*CREDIT_W-1:0] mir_credit_next;
  reg [SESSIONS-1:0] mir_ack_now_reg;
  reg [SESSIONS-1:0] mir_ack_now_next;
  reg [SESSIONS*CTL_W-1:0] mir_ctl_reg;
  reg [SESSIONS*CTL_W-1:0] mir_ctl_next;
  reg [SESSIONS*16-1:0] mir_mss_reg;
  reg [SESSIONS*16-1:0] mir_mss_next;
  reg [SESSIONS-1:0] mir_cwnd_lim_reg;
  reg [SESSIONS-1:0] mir_cwnd_lim_next;

  // Arbitration
  wire rxe_held;
  wire txo_held;
  wire tme_held;
  wire hce_held;
  wire preg_held;
  wire rxe_go;
  wire txo_go;
  wire tme_go;
  wire hce_go;
  wire preg_go;
  reg a_valid;
  reg [SID_W-1:0] a_session;
  reg [EVS_W-1:0] a_src;
  reg [EV_BODY_W-1:0] a_body;

  wire r_hit;
  wire [REC_W-1:0] rec_rdata;
  reg [REC_W-1:0] f_rec;
  wire w_event;
  wire mir_write;
  wire [SESSIONS-1:0] mir_select;
  integer s;

  // Record memory
  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(REC_W)
  ) u_rec_ram (
      .clk  (clk),
      .wen  (w_wen_reg),
      .waddr(w_session_reg),
      .wdata(w_rec_reg),
      .ren  (r_valid_reg),
      .raddr(r_session_reg),
      .rdata(rec_rdata)
  );

  // Init sequence
  always @* begin
    init_busy_next  = init_busy_reg && (init_count_reg != LAST_SESSION);
    init_count_next = init_count_reg;
    if (init_busy_reg) begin
      init_count_next = init_count_reg + 1'b1;
    end
    init_done_next = init_done_reg || !init_busy_reg;
  end

  // Hold rule
  // Sessions admitted in the last three cycles sit in R, F and E2. Timer, host and
  // register events of the session that rx parse has matched also wait, so that a
  // receive event only ever waits behind a transmit outcome.
  function automatic recent;
    input [SID_W-1:0] session;
    begin
      recent = (r_valid_reg && (r_session_reg == session)) ||
          (f_valid_reg && (f_session_reg == session)) ||
          (e2_valid_reg && (e2_session_reg == session));
    end
  endfunction

  // A transmit outcome of the session that rx parse names gives way for up to two cycles.
  // The named frame's receive event can come two cycles after its last beat and would
  // otherwise wait three cycles behind the outcome, which the resend budget cannot take.
  localparam [1:0] TXO_YIELD = 2'd2;
  reg [1:0] txo_yield_reg;
  reg [1:0] txo_yield_next;
  wire txo_yield = rxd_valid && (rxd_session == txo_session) && (txo_yield_reg != TXO_YIELD);

  always @* begin
    txo_yield_next = txo_yield_reg;
    if (!init_done_reg || !txo_valid || txo_ready) begin
      txo_yield_next = 2'd0;
    end else if (txo_yield) begin
      txo_yield_next = txo_yield_reg + 1'b1;
    end
  end

  assign rxe_held  = recent(rxe_session);
  assign txo_held  = recent(txo_session) || txo_yield;
  assign tme_held  = recent(tme_session) || (rxd_valid && (rxd_session == tme_session));
  assign hce_held  = recent(hce_session) || (rxd_valid && (rxd_session == hce_session));
  assign preg_held = recent(preg_session) || (rxd_valid && (rxd_session == preg_session));

  // Stage A
  assign rxe_ready  = init_done_reg && !rxe_held;
  assign txo_ready  = init_done_reg && !txo_held && !rxe_go;
  assign tme_ready  = init_done_reg && !tme_held && !rxe_go && !txo_go;
  assign hce_ready  = init_done_reg && !hce_held && !rxe_go && !txo_go && !tme_go;
  assign preg_ready = init_done_reg && !preg_held && !rxe_go && !txo_go && !tme_go && !hce_go;

  assign rxe_go     = rxe_valid && rxe_ready;
  assign txo_go     = txo_valid && !txo_held;
  assign tme_go     = tme_valid && !tme_held;
  assign hce_go     = hce_valid && !hce_held;
  assign preg_go    = preg_valid && !preg_held;

  always @* begin
    a_valid   = init_done_reg;
    a_session = rxe_session;
    a_src     = EVS_RX;
    a_body    = {EV_BODY_W{1'b0}};
    if (rxe_go) begin
      a_body[RXE_W-1:0] = rxe_data;
    end else if (txo_go) begin
      a_session = txo_session;
      a_src = EVS_TX;
      a_body[TXE_W-1:0] = txo_data;
    end else if (tme_go) begin
      a_session = tme_session;
      a_src = EVS_TIMER;
      a_body[TME_W-1:0] = tme_data;
    end else if (hce_go) begin
      a_session = hce_session;
      a_src = EVS_HOST;
      a_body[HCE_W-1:0] = hce_data;
    end else if (preg_go) begin
      a_session = preg_session;
      a_src = EVS_REG;
      a_body[ROP_W+SCFG_W-1:0] = {preg_cfg, preg_op};
    end else begin
      a_valid = 1'b0;
    end
  end

  // Forwarding into F
  // The 1R1W returns old data for a row written in the read cycle, so a write seen
  // while the event sat in R is captured in hold_rec and replaces the RAM data. The
  // match of F against W is found a cycle early so that the record mux has flop
  // selects only.
  assign r_hit = w_wen_reg && (w_session_reg == r_session_reg);

  always @* begin
    if (w_hit_reg) begin
      f_rec = w_rec_reg;
    end else if (f_use_hold_reg) begin
      f_rec = hold_rec_reg;
    end else begin
      f_rec = rec_rdata;
    end
  end

  assign ex_in_valid   = f_valid_reg;
  assign ex_in_session = f_session_reg;
  assign ex_in_event   = f_event_reg;
  assign ex_in_rec     = f_rec;

  // Front stages
  always @* begin
    r_valid_next    = a_valid;
    r_session_next  = a_session;
    r_event_next    = {a_body, a_src};
    f_valid_next    = r_valid_reg;
    f_session_next  = r_session_reg;
    f_event_next    = r_event_reg;
    f_use_hold_next = r_hit;
    hold_rec_next   = w_rec_reg;
  end

  always @* begin
    w_hit_next = w_wen_next && (w_session_next == f_session_next);
  end

  // Execute shadow
  always @* begin
    e2_valid_next   = f_valid_reg;
    e2_session_next = f_session_reg;
    ex_src_next     = {ex_src_reg[(EXEC_LAT-1)*EVS_W-1:0], f_event_reg[EV_SRC+:EVS_W]};
  end

  // Stage W
  assign w_event = ex_out_valid && init_done_reg;

  always @* begin
    w_valid_next     = w_event;
    w_wen_next       = init_busy_reg || (w_event && ex_out_rec_wr);
    w_session_next   = ex_out_session;
    w_src_next       = ex_src_reg[(EXEC_LAT-1)*EVS_W+:EVS_W];
    w_rec_next       = ex_out_rec;
    w_fx_next        = ex_out_fx;
    hs_wr_valid_next = init_busy_reg || (w_event && ex_out_fx[FX_HS_WR]);
    tmw_valid_next   = init_busy_reg || (w_event && ex_out_fx[FX_TMW_WR]);
    rbu_valid_next   = w_event && (ex_out_fx[FX_RBU_OP+:RBU_W] != {RBU_W{1'b0}});
    rxv_valid_next   = w_event && ex_out_fx[FX_RXV_VALID];
    hev_valid_next   = w_event && (ex_out_fx[FX_HEV_TYPE+:HEV_W] != HEV_NONE);
    rel_valid_next   = w_event && ex_out_fx[FX_REL_VALID];
    nsw_valid_next   = w_event && ex_out_fx[FX_NSW_VALID];
    presp_valid_next = w_event && ex_out_fx[FX_RS_VALID];
    if (init_busy_reg) begin
      w_session_next = init_count_reg;
      w_rec_next     = {REC_W{1'b0}};
      w_fx_next      = {FX_W{1'b0}};
    end
  end

  // Mirrors
  // They load from W's registers rather than from the execute output, which keeps the
  // per-session write off the end of E3. A reservation release leaves W in the same
  // cycle and reaches the fast path's counters one cycle later, together with the
  // credit it belongs to.
  assign mir_write  = w_valid_reg && w_wen_reg;
  assign mir_select = {{(SESSIONS - 1) {1'b0}}, 1'b1} << w_session_reg;

  always @* begin
    mir_est_next      = mir_est_reg;
    mir_closed_next   = mir_closed_reg;
    mir_credit_next   = mir_credit_reg;
    mir_ack_now_next  = mir_ack_now_reg;
    mir_ctl_next      = mir_ctl_reg;
    mir_mss_next      = mir_mss_reg;
    mir_cwnd_lim_next = mir_cwnd_lim_reg;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (mir_write && mir_select[s]) begin
        mir_est_next[s]                       = w_fx_reg[FX_MIR_EST];
        mir_closed_next[s]                    = w_fx_reg[FX_MIR_CLOSED];
        mir_credit_next[s*CREDIT_W+:CREDIT_W] = w_fx_reg[FX_MIR_CREDIT+:CREDIT_W];
        mir_ack_now_next[s]                   = w_fx_reg[FX_MIR_ACK_NOW];
        mir_ctl_next[s*CTL_W+:CTL_W]          = w_fx_reg[FX_MIR_CTL+:CTL_W];
        mir_mss_next[s*16+:16]                = w_fx_reg[FX_MIR_MSS+:16];
        mir_cwnd_lim_next[s]                  = w_fx_reg[FX_MIR_CWND_LIM];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg    <= 1'b1;
      init_count_reg   <= {SID_W{1'b0}};
      init_done_reg    <= 1'b0;
      txo_yield_reg    <= 2'd0;
      r_valid_reg      <= 1'b0;
      f_valid_reg      <= 1'b0;
      f_use_hold_reg   <= 1'b0;
      w_hit_reg        <= 1'b0;
      e2_valid_reg     <= 1'b0;
      w_valid_reg      <= 1'b0;
      w_wen_reg        <= 1'b0;
      hs_wr_valid_reg  <= 1'b0;
      tmw_valid_reg    <= 1'b0;
      rbu_valid_reg    <= 1'b0;
      rxv_valid_reg    <= 1'b0;
      hev_valid_reg    <= 1'b0;
      rel_valid_reg    <= 1'b0;
      nsw_valid_reg    <= 1'b0;
      presp_valid_reg  <= 1'b0;
      mir_est_reg      <= {SESSIONS{1'b0}};
      mir_closed_reg   <= {SESSIONS{1'b1}};
      mir_credit_reg   <= {(SESSIONS * CREDIT_W) {1'b0}};
      mir_ack_now_reg  <= {SESSIONS{1'b0}};
      mir_ctl_reg      <= {(SESSIONS * CTL_W) {1'b0}};
      mir_mss_reg      <= {(SESSIONS * 16) {1'b0}};
      mir_cwnd_lim_reg <= {SESSIONS{1'b0}};
    end else begin
      init_busy_reg    <= init_busy_next;
      init_count_reg   <= init_count_next;
      init_done_reg    <= init_done_next;
      txo_yield_reg    <= txo_yield_next;
      r_valid_reg      <= r_valid_next;
      f_valid_reg      <= f_valid_next;
      f_use_hold_reg   <= f_use_hold_next;
      w_hit_reg        <= w_hit_next;
      e2_valid_reg     <= e2_valid_next;
      w_valid_reg      <= w_valid_next;
      w_wen_reg        <= w_wen_next;
      hs_wr_valid_reg  <= hs_wr_valid_next;
      tmw_valid_reg    <= tmw_valid_next;
      rbu_valid_reg    <= rbu_valid_next;
      rxv_valid_reg    <= rxv_valid_next;
      hev_valid_reg    <= hev_valid_next;
      rel_valid_reg    <= rel_valid_next;
      nsw_valid_reg    <= nsw_valid_next;
      presp_valid_reg  <= presp_valid_next;
      mir_est_reg      <= mir_est_next;
      mir_closed_reg   <= mir_closed_next;
      mir_credit_reg   <= mir_credit_next;
      mir_ack_now_reg  <= mir_ack_now_next;
      mir_ctl_reg      <= mir_ctl_next;
      mir_mss_reg      <= mir_mss_next;
      mir_cwnd_lim_reg <= mir_cwnd_lim_next;
    end
    r_session_reg  <= r_session_next;
    r_event_reg    <= r_event_next;
    f_session_reg  <= f_session_next;
    f_event_reg    <= f_event_next;
    hold_rec_reg   <= hold_rec_next;
    e2_session_reg <= e2_session_next;
    ex_src_reg     <= ex_src_next;
    w_session_reg  <= w_session_next;
    w_src_reg      <= w_src_next;
    w_rec_reg      <= w_rec_next;
    w_fx_reg       <= w_fx_next;
  end

  // Outputs
  assign init_done                       = init_done_reg;
  assign mir_est                         = mir_est_reg;
  assign mir_closed                      = mir_closed_reg;
  assign mir_credit                      = mir_credit_reg;
  assign mir_ack_now                     = mir_ack_now_reg;
  assign mir_ctl                         = mir_ctl_reg;
  assign mir_mss                         = mir_mss_reg;
  assign mir_cwnd_lim                    = mir_cwnd_lim_reg;

  assign wb_valid                        = w_valid_reg;
  assign wb_session                      = w_session_reg;
  assign wb_src                          = w_src_reg;

  assign hs_wr_valid                     = hs_wr_valid_reg;
  assign hs_wr_session                   = w_session_reg;
  assign hs_wr_data                      = w_fx_reg[FX_HS+:HS_W];

  assign tmw_valid                       = tmw_valid_reg;
  assign tmw_session                     = w_session_reg;
  assign tmw_data                        = w_fx_reg[FX_TMW+:TMW_W];

  assign rbu_valid                       = rbu_valid_reg;
  assign rbu_session                     = w_session_reg;
  assign rbu_op                          = w_fx_reg[FX_RBU_OP+:RBU_W];
  assign rbu_seq                         = w_fx_reg[FX_RBU_SEQ+:SEQ_W];

  assign rxv_valid                       = rxv_valid_reg;
  assign rxv_session                     = w_session_reg;
  assign rxv_data[RXV_DELIVER]           = w_fx_reg[FX_RXV_DELIVER];
  assign rxv_data[RXV_TRIM+:LEN_W]       = w_fx_reg[FX_RXV_TRIM+:LEN_W];
  assign rxv_data[RXV_LEN+:LEN_W]        = w_fx_reg[FX_RXV_LEN+:LEN_W];
  assign rxv_data[RXV_TAG+:RX_TAG_W]     = w_fx_reg[FX_RXV_TAG+:RX_TAG_W];
  assign rxv_data[RXV_FIN]               = w_fx_reg[FX_RXV_FIN];

  assign hev_valid                       = hev_valid_reg;
  assign hev_session                     = w_session_reg;
  assign hev_data[HEVB_TYPE+:HEV_W]      = w_fx_reg[FX_HEV_TYPE+:HEV_W];
  assign hev_data[HEVB_STATUS+:STATUS_W] = w_fx_reg[FX_HEV_STATUS+:STATUS_W];
  assign hev_data[HEVB_TAG+:16]          = w_fx_reg[FX_HEV_TAG+:16];

  assign rel_valid                       = rel_valid_reg;
  assign rel_session                     = w_session_reg;
  assign rel_len                         = w_fx_reg[FX_REL_LEN+:LEN_W];

  assign nsw_valid                       = nsw_valid_reg;
  assign nsw_session                     = w_session_reg;
  assign nsw_seq                         = w_fx_reg[FX_NSW_SEQ+:SEQ_W];

  assign presp_valid                     = presp_valid_reg;
  assign presp_ok                        = w_fx_reg[FX_RS_OK];
  assign presp_rec                       = w_rec_reg;

endmodule
