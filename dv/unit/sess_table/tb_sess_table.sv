// Session table unit testbench
`timescale 1ns / 1ps

module tb_sess_table;

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  parameter int SESSIONS = 8;
  parameter int EVENTS = 20000;

  localparam int SID_W = $clog2(SESSIONS);
  localparam int SOURCES = 5;
  localparam int MAX_CYCLES = 400000;
  localparam int STREAM_EVENTS = 64;
  localparam int SAME_EVENTS = 40;
  localparam int RXD_EVENTS = 400;
  localparam int HOLD = 3;
  localparam int RX_GAP = 8;

  typedef enum int {
    PH_IDLE,
    PH_TOUCH,
    PH_RANDOM,
    PH_SAME,
    PH_STREAM,
    PH_RXD
  } phase_t;

  // rx parse stand-in: the match is known some cycles before the event
  typedef enum int {
    RX_IDLE,
    RX_MATCH,
    RX_OFFER
  } rx_state_t;

  typedef struct {
    int id;
    int src;
    int session;
    logic [EV_BODY_W-1:0] body;
    longint offered;
  } accepted_t;

  typedef struct {
    logic valid;
    int id;
    int session;
    int src;
    logic rec_wr;
    logic [REC_W-1:0] rec;
    logic [FX_W-1:0] fx;
  } exec_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  // DUT ports
  logic init_done;
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_ready;
  logic rxd_valid;
  logic [SID_W-1:0] rxd_session;
  logic [SID_W-1:0] src_session[SOURCES];
  logic [EV_BODY_W-1:0] src_data[SOURCES];
  logic presp_valid;
  logic presp_ok;
  logic [REC_W-1:0] presp_rec;
  logic ex_in_valid;
  logic [SID_W-1:0] ex_in_session;
  logic [EV_W-1:0] ex_in_event;
  logic [REC_W-1:0] ex_in_rec;
  logic ex_out_valid;
  logic [SID_W-1:0] ex_out_session;
  logic ex_out_rec_wr;
  logic [REC_W-1:0] ex_out_rec;
  logic [FX_W-1:0] ex_out_fx;
  logic [SESSIONS-1:0] mir_est;
  logic [SESSIONS-1:0] mir_closed;
  logic [SESSIONS*CREDIT_W-1:0] mir_credit;
  logic [SESSIONS-1:0] mir_ack_now;
  logic [SESSIONS*CTL_W-1:0] mir_ctl;
  logic [SESSIONS*16-1:0] mir_mss;
  logic [SESSIONS-1:0] mir_cwnd_lim;
  logic wb_valid;
  logic [SID_W-1:0] wb_session;
  logic [EVS_W-1:0] wb_src;
  logic hs_wr_valid;
  logic [SID_W-1:0] hs_wr_session;
  logic [HS_W-1:0] hs_wr_data;
  logic tmw_valid;
  logic [SID_W-1:0] tmw_session;
  logic [TMW_W-1:0] tmw_data;
  logic rbu_valid;
  logic [SID_W-1:0] rbu_session;
  logic [RBU_W-1:0] rbu_op;
  logic [SEQ_W-1:0] rbu_seq;
  logic rxv_valid;
  logic [SID_W-1:0] rxv_session;
  logic [RXV_W-1:0] rxv_data;
  logic hev_valid;
  logic [SID_W-1:0] hev_session;
  logic [HEVB_W-1:0] hev_data;
  logic rel_valid;
  logic [SID_W-1:0] rel_session;
  logic [LEN_W-1:0] rel_len;
  logic nsw_valid;
  logic [SID_W-1:0] nsw_session;
  logic [SEQ_W-1:0] nsw_seq;

  otoe_sess_table #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .txo_valid     (src_valid[EVS_TX]),
      .txo_ready     (src_ready[EVS_TX]),
      .txo_session   (src_session[EVS_TX]),
      .txo_data      (src_data[EVS_TX][TXE_W-1:0]),
      .rxe_valid     (src_valid[EVS_RX]),
      .rxe_ready     (src_ready[EVS_RX]),
      .rxe_session   (src_session[EVS_RX]),
      .rxe_data      (src_data[EVS_RX][RXE_W-1:0]),
      .rxd_valid     (rxd_valid),
      .rxd_session   (rxd_session),
      .tme_valid     (src_valid[EVS_TIMER]),
      .tme_ready     (src_ready[EVS_TIMER]),
      .tme_session   (src_session[EVS_TIMER]),
      .tme_data      (src_data[EVS_TIMER][TME_W-1:0]),
      .hce_valid     (src_valid[EVS_HOST]),
      .hce_ready     (src_ready[EVS_HOST]),
      .hce_session   (src_session[EVS_HOST]),
      .hce_data      (src_data[EVS_HOST][HCE_W-1:0]),
      .preg_valid    (src_valid[EVS_REG]),
      .preg_ready    (src_ready[EVS_REG]),
      .preg_session  (src_session[EVS_REG]),
      .preg_op       (src_data[EVS_REG][ROP_W-1:0]),
      .preg_cfg      (src_data[EVS_REG][ROP_W+:SCFG_W]),
      .presp_valid   (presp_valid),
      .presp_ok      (presp_ok),
      .presp_rec     (presp_rec),
      .ex_in_valid   (ex_in_valid),
      .ex_in_session (ex_in_session),
      .ex_in_event   (ex_in_event),
      .ex_in_rec     (ex_in_rec),
      .ex_out_valid  (ex_out_valid),
      .ex_out_session(ex_out_session),
      .ex_out_rec_wr (ex_out_rec_wr),
      .ex_out_rec    (ex_out_rec),
      .ex_out_fx     (ex_out_fx),
      .mir_est       (mir_est),
      .mir_closed    (mir_closed),
      .mir_credit    (mir_credit),
      .mir_ack_now   (mir_ack_now),
      .mir_ctl       (mir_ctl),
      .mir_mss       (mir_mss),
      .mir_cwnd_lim  (mir_cwnd_lim),
      .wb_valid      (wb_valid),
      .wb_session    (wb_session),
      .wb_src        (wb_src),
      .hs_wr_valid   (hs_wr_valid),
      .hs_wr_session (hs_wr_session),
      .hs_wr_data    (hs_wr_data),
      .tmw_valid     (tmw_valid),
      .tmw_session   (tmw_session),
      .tmw_data      (tmw_data),
      .rbu_valid     (rbu_valid),
      .rbu_session   (rbu_session),
      .rbu_op        (rbu_op),
      .rbu_seq       (rbu_seq),
      .rxv_valid     (rxv_valid),
      .rxv_session   (rxv_session),
      .rxv_data      (rxv_data),
      .hev_valid     (hev_valid),
      .hev_session   (hev_session),
      .hev_data      (hev_data),
      .rel_valid     (rel_valid),
      .rel_session   (rel_session),
      .rel_len       (rel_len),
      .nsw_valid     (nsw_valid),
      .nsw_session   (nsw_session),
      .nsw_seq       (nsw_seq)
  );

  // Widths of each requester's bundle
  function automatic int src_width(input int src);
    case (src)
      EVS_TX: return TXE_W;
      EVS_RX: return RXE_W;
      EVS_TIMER: return TME_W;
      EVS_HOST: return HCE_W;
      default: return ROP_W + SCFG_W;
    endcase
  endfunction

  function automatic logic [EV_BODY_W-1:0] random_body(input int width);
    logic [EV_BODY_W-1:0] v;
    for (int i = 0; i < EV_BODY_W; i += 32) v[i+:32] = $urandom;
    for (int i = width; i < EV_BODY_W; i++) v[i] = 1'b0;
    return v;
  endfunction

  function automatic logic [REC_W-1:0] random_rec();
    logic [REC_W-1:0] v;
    for (int i = 0; i < REC_W; i += 32) v[i+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [FX_W-1:0] random_fx();
    logic [FX_W-1:0] v;
    for (int i = 0; i < FX_W; i += 32) v[i+:32] = $urandom;
    // Quiet most side effects so that single ones are also seen alone
    if ($urandom_range(3) == 0) v[FX_HEV_TYPE+:HEV_W] = HEV_NONE;
    if ($urandom_range(3) == 0) v[FX_RBU_OP+:RBU_W] = '0;
    return v;
  endfunction

  // Stimulus and model state
  phase_t phase = PH_IDLE;
  int rate[SOURCES];
  int hot_session;
  int stream_next;
  int touch_next;
  int next_id = 0;
  int accepted_count = 0;
  int executed_count = 0;
  int written_back = 0;
  int phase_accepts = 0;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  accepted_t acc_q[$];
  exec_t pipe[EXEC_LAT];
  exec_t wexp;
  logic [REC_W-1:0] model_rec[SESSIONS];
  logic [SESSIONS-1:0] model_est;
  logic [SESSIONS-1:0] model_closed;
  logic [SESSIONS*CREDIT_W-1:0] model_credit;
  logic [SESSIONS-1:0] model_ack_now;
  logic [SESSIONS*CTL_W-1:0] model_ctl;
  logic [SESSIONS*16-1:0] model_mss;
  logic [SESSIONS-1:0] model_cwnd_lim;
  longint last_exec_cycle[SESSIONS];
  int same_gap_bad = 0;
  longint last_write_cycle[SESSIONS];
  int forward_count[3];
  int stall_cycles = 0;
  int skip_write_count = 0;
  int resets = 0;
  int stream_stalls = 0;

  // Arbitration model and the hold rule
  int priority_order[SOURCES] = '{EVS_RX, EVS_TX, EVS_TIMER, EVS_HOST, EVS_REG};
  logic [HOLD-1:0] hist_valid;
  int hist_session[HOLD];
  longint offer_cycle[SOURCES];
  accepted_t wb_q[SESSIONS][$];
  longint last_wb_offer;
  rx_state_t rx_state;
  int rx_lead;
  int rx_wait;
  int rx_wait_max = 0;
  int rx_waits_behind = 0;
  int held_passed = 0;
  int rxd_held = 0;
  int offer_overtakes = 0;
  int rxd_drops = 0;
  int src_wait[SOURCES];
  int src_wait_max[SOURCES] = '{default: 0};

  // Init tracking
  int init_cycles;
  int init_hs_seen[SESSIONS];
  int init_tmw_seen[SESSIONS];
  logic init_checked;

  function automatic void error(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
    if (first_error == "") first_error = msg;
  endfunction

  function automatic int pick_session();
    case (phase)
      PH_SAME:   return hot_session;
      PH_STREAM: return stream_next % SESSIONS;
      PH_TOUCH:  return touch_next;
      PH_RXD:    return (hot_session + $urandom_range(1)) % SESSIONS;
      default: begin
        // Half the events go to two hot sessions to force same-session stalls
        if ($urandom_range(1) == 0) return (hot_session + $urandom_range(1)) % SESSIONS;
        return $urandom_range(SESSIONS - 1);
      end
    endcase
  endfunction

  function automatic bit src_enabled(input int src);
    case (phase)
      PH_RANDOM: return 1'b1;
      PH_SAME:   return (src == EVS_TX) || (src == EVS_RX);
      PH_STREAM: return src == EVS_TX;
      PH_TOUCH:  return src == EVS_REG;
      PH_RXD:    return src != EVS_TX;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic void model_reset();
    txo_yielded = 0;
    acc_q.delete();
    hist_valid = '0;
    for (int i = 0; i < SOURCES; i++) src_wait[i] = 0;
    last_wb_offer = 0;
    rx_state = RX_IDLE;
    rx_wait = 0;
    for (int s = 0; s < SESSIONS; s++) wb_q[s].delete();
    for (int i = 0; i < EXEC_LAT; i++) pipe[i].valid = 1'b0;
    wexp.valid = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      model_rec[s] = '0;
      last_exec_cycle[s] = -100;
      last_write_cycle[s] = -100;
      init_hs_seen[s] = 0;
      init_tmw_seen[s] = 0;
    end
    model_est = '0;
    model_closed = '1;
    model_credit = '0;
    model_ack_now = '0;
    model_ctl = '0;
    model_mss = '0;
    model_cwnd_lim = '0;
    init_cycles = 0;
    init_checked = 1'b0;
  endfunction

  // Execute stand-in outputs
  // The stand-in keeps its stages in variables and drives the DUT from out_stage, which
  // changes only by nonblocking assignment to avoid a race with the DUT's clock edge.
  exec_t out_stage;
  assign ex_out_valid   = out_stage.valid;
  assign ex_out_session = SID_W'(out_stage.session);
  assign ex_out_rec_wr  = out_stage.rec_wr;
  assign ex_out_rec     = out_stage.rec;
  assign ex_out_fx      = out_stage.fx;

  // Write-back checks for the cycle that just ended
  task automatic check_writeback();
    logic [FX_W-1:0] fx;
    fx = wexp.fx;
    if (wb_valid !== wexp.valid) begin
      error($sformatf("wb_valid %0b, expected %0b", wb_valid, wexp.valid));
      return;
    end
    if (!wexp.valid) begin
      if (presp_valid || rbu_valid || rxv_valid || hev_valid || rel_valid || nsw_valid)
        error("side effect without a write-back");
      if (init_done && (hs_wr_valid || tmw_valid)) error("row write without a write-back");
      return;
    end
    written_back++;
    check_session_order();
    if (wexp.rec_wr) last_write_cycle[wexp.session] = cycle;
    else skip_write_count++;
    if (wb_session != SID_W'(wexp.session) || wb_src != EVS_W'(wexp.src))
      error($sformatf("wb of event %0d: session %0d src %0d", wexp.id, wb_session, wb_src));
    if (hs_wr_valid !== fx[FX_HS_WR] ||
        (fx[FX_HS_WR] && (hs_wr_session != wb_session || hs_wr_data != fx[FX_HS+:HS_W])))
      error($sformatf("hs_wr of event %0d", wexp.id));
    if (tmw_valid !== fx[FX_TMW_WR] ||
        (fx[FX_TMW_WR] && (tmw_session != wb_session || tmw_data != fx[FX_TMW+:TMW_W])))
      error($sformatf("tmw of event %0d", wexp.id));
    if (rbu_valid !== (fx[FX_RBU_OP+:RBU_W] != 0) || (rbu_valid &&
        (rbu_session != wb_session || rbu_op != fx[FX_RBU_OP+:RBU_W] ||
         rbu_seq != fx[FX_RBU_SEQ+:SEQ_W])))
      error($sformatf("rbu of event %0d", wexp.id));
    if (rxv_valid !== fx[FX_RXV_VALID] || (rxv_valid &&
        (rxv_session != wb_session || rxv_data[RXV_DELIVER] != fx[FX_RXV_DELIVER] ||
         rxv_data[RXV_TRIM+:LEN_W] != fx[FX_RXV_TRIM+:LEN_W] ||
         rxv_data[RXV_LEN+:LEN_W] != fx[FX_RXV_LEN+:LEN_W] ||
         rxv_data[RXV_TAG+:RX_TAG_W] != fx[FX_RXV_TAG+:RX_TAG_W])))
      error($sformatf("rxv of event %0d", wexp.id));
    if (hev_valid !== (fx[FX_HEV_TYPE+:HEV_W] != HEV_NONE) || (hev_valid &&
        (hev_session != wb_session || hev_data[HEVB_TYPE+:HEV_W] != fx[FX_HEV_TYPE+:HEV_W] ||
         hev_data[HEVB_STATUS+:STATUS_W] != fx[FX_HEV_STATUS+:STATUS_W] ||
         hev_data[HEVB_TAG+:16] != fx[FX_HEV_TAG+:16])))
      error($sformatf("hev of event %0d", wexp.id));
    if (rel_valid !== fx[FX_REL_VALID] ||
        (rel_valid && (rel_session != wb_session || rel_len != fx[FX_REL_LEN+:LEN_W])))
      error($sformatf("rel of event %0d", wexp.id));
    if (nsw_valid !== fx[FX_NSW_VALID] ||
        (nsw_valid && (nsw_session != wb_session || nsw_seq != fx[FX_NSW_SEQ+:SEQ_W])))
      error($sformatf("nsw of event %0d", wexp.id));
    if (presp_valid !== fx[FX_RS_VALID] ||
        (presp_valid && (presp_ok != fx[FX_RS_OK] || presp_rec != wexp.rec)))
      error($sformatf("presp of event %0d", wexp.id));
  endtask

  // Write-backs of one session leave in the order the model admitted them, and a
  // verdict carries its own frame's tag. Across sessions the order may differ from
  // the order in which the requesters offered their events.
  task automatic check_session_order();
    accepted_t a;
    int s;
    s = int'(wb_session);
    if (wb_q[s].size() == 0) begin
      error($sformatf("write-back of session %0d that has no admitted event", s));
      return;
    end
    a = wb_q[s].pop_front();
    if (a.id != wexp.id || wb_src != EVS_W'(a.src))
      error($sformatf("session %0d wrote back event %0d, expected %0d", s, wexp.id, a.id));
    if (a.src == EVS_RX && (!rxv_valid ||
        rxv_data[RXV_TAG+:RX_TAG_W] != a.body[RXE_TAG+:RX_TAG_W]))
      error($sformatf("verdict of event %0d without its frame's tag", a.id));
    if (a.src != EVS_RX && rxv_valid) error($sformatf("verdict for event %0d", a.id));
    if (a.offered < last_wb_offer) offer_overtakes++;
    if (a.offered > last_wb_offer) last_wb_offer = a.offered;
  endtask

  task automatic check_mirrors();
    if (mir_est !== model_est || mir_closed !== model_closed || mir_credit !== model_credit ||
        mir_ack_now !== model_ack_now || mir_ctl !== model_ctl || mir_mss !== model_mss ||
        mir_cwnd_lim !== model_cwnd_lim)
      error("mirrors differ from the model");
  endtask

  task automatic update_mirrors();
    int s;
    logic [FX_W-1:0] fx;
    if (!(wexp.valid && wexp.rec_wr)) return;
    s = wexp.session;
    fx = wexp.fx;
    model_est[s] = fx[FX_MIR_EST];
    model_closed[s] = fx[FX_MIR_CLOSED];
    model_credit[s*CREDIT_W+:CREDIT_W] = fx[FX_MIR_CREDIT+:CREDIT_W];
    model_ack_now[s] = fx[FX_MIR_ACK_NOW];
    model_ctl[s*CTL_W+:CTL_W] = fx[FX_MIR_CTL+:CTL_W];
    model_mss[s*16+:16] = fx[FX_MIR_MSS+:16];
    model_cwnd_lim[s] = fx[FX_MIR_CWND_LIM];
  endtask

  // Execute stand-in: checks the record each event sees, then marks it
  task automatic execute();
    accepted_t a;
    exec_t e;
    int s;
    e.valid = 1'b0;
    if (ex_in_valid) begin
      executed_count++;
      if (acc_q.size() == 0) begin
        error("execute stage got an event that was never accepted");
      end else begin
        a = acc_q.pop_front();
        s = a.session;
        if (ex_in_session != SID_W'(s) || ex_in_event != {a.body, EVS_W'(a.src)})
          error($sformatf(
                "event %0d reached execute as session %0d event %h",
                a.id,
                ex_in_session,
                ex_in_event[EV_SRC+:EVS_W]
                ));
        if (ex_in_rec !== model_rec[s])
          error($sformatf(
                "event %0d session %0d saw count %0d last id %0d, expected %0d and %0d",
                a.id,
                s,
                ex_in_rec[REC_CNT_TX_SEG+:32],
                ex_in_rec[REC_CNT_RX_SEG+:32],
                model_rec[s][REC_CNT_TX_SEG+:32],
                model_rec[s][REC_CNT_RX_SEG+:32]
                ));
        // Where the record came from: W now, W last cycle, or the RAM just after a write
        if (cycle - last_write_cycle[s] <= 2) forward_count[cycle-last_write_cycle[s]]++;
        // A transmit outcome that gave way to a named frame since the last event may widen the gap
        if (phase == PH_SAME && cycle - last_exec_cycle[s] != 4 && cycle - last_exec_cycle[s] < 8 &&
            txo_yield_cycle < last_exec_cycle[s] - 2)
          same_gap_bad++;
        last_exec_cycle[s] = cycle;
        e.valid = 1'b1;
        e.id = a.id;
        e.session = s;
        e.src = a.src;
        e.rec_wr = ($urandom_range(7) != 0);
        e.rec = random_rec();
        e.rec[REC_CNT_TX_SEG+:32] = ex_in_rec[REC_CNT_TX_SEG+:32] + 1;
        e.rec[REC_CNT_RX_SEG+:32] = a.id;
        e.fx = random_fx();
        e.fx[FX_RXV_VALID] = (a.src == EVS_RX);
        e.fx[FX_RXV_TAG+:RX_TAG_W] = a.body[RXE_TAG+:RX_TAG_W];
        if (e.rec_wr) model_rec[s] = e.rec;
      end
    end
    for (int i = EXEC_LAT - 1; i > 0; i--) pipe[i] = pipe[i-1];
    pipe[0] = e;
    out_stage <= pipe[EXEC_LAT-1];
  endtask

  // Init sequence checks, while init_done is low
  task automatic check_init();
    if (init_done) begin
      if (!init_checked) begin
        init_checked = 1'b1;
        if (init_cycles > SESSIONS + 8) error($sformatf("init took %0d cycles", init_cycles));
        for (int s = 0; s < SESSIONS; s++)
        if (init_hs_seen[s] != 1 || init_tmw_seen[s] != 1)
          error(
              $sformatf(
              "init wrote session %0d rows %0d and %0d times", s, init_hs_seen[s], init_tmw_seen[s]
              ));
      end
      return;
    end
    init_cycles++;
    if (hs_wr_valid) begin
      if (hs_wr_data != '0) error("init header-shadow row not zero");
      init_hs_seen[hs_wr_session]++;
    end
    if (tmw_valid) begin
      if (tmw_data != '0) error("init timer row not zero");
      init_tmw_seen[tmw_session]++;
    end
    if (src_ready != '0) error("requester ready during init");
  endtask

  // Arbitration model
  function automatic bit recent(input int session);
    for (int i = 0; i < HOLD; i++) if (hist_valid[i] && hist_session[i] == session) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit rxd_names(input int src);
    return (src == EVS_TIMER || src == EVS_HOST || src == EVS_REG) && rxd_valid &&
        rxd_session == src_session[src];
  endfunction

  // A transmit outcome gives way to rx parse naming its session for up to two
  // cycles of one wait, so that the named frame's receive event goes first
  int txo_yielded = 0;

  function automatic bit txo_gives_way();
    return rxd_valid && rxd_session == src_session[EVS_TX] && txo_yielded < 2;
  endfunction

  // Expected ready of every requester, checked each cycle after init
  int txo_yields = 0;
  longint txo_yield_cycle = -100;

  task automatic check_arbiter();
    logic [SOURCES-1:0] expect_ready;
    bit served;
    int winner;
    served = 1'b0;
    winner = -1;
    expect_ready = '0;
    foreach (priority_order[k]) begin
      int i;
      i = priority_order[k];
      expect_ready[i] = !served && !recent(src_session[i]) && !rxd_names(i) &&
          !(i == EVS_TX && txo_gives_way());
      if (expect_ready[i] && src_valid[i]) begin
        served = 1'b1;
        winner = i;
      end
    end
    if (src_ready !== expect_ready)
      error($sformatf("ready %b, expected %b", src_ready, expect_ready));

    // Coverage of held requesters
    for (int i = 0; i < SOURCES; i++) begin
      if (src_valid[i] && !expect_ready[i] && winner >= 0 &&
          src_session[winner] != src_session[i]) begin
        if (recent(src_session[i])) held_passed++;
        else if (rxd_names(i)) rxd_held++;
      end
    end

    if (src_valid[EVS_TX] && !expect_ready[EVS_TX] && txo_gives_way() && !recent(src_session[EVS_TX]))
      txo_yields++;
    if (src_valid[EVS_TX] && txo_gives_way()) txo_yield_cycle = cycle;
    if (!src_valid[EVS_TX] || expect_ready[EVS_TX]) txo_yielded = 0;
    else if (txo_gives_way()) txo_yielded++;

    // Longest wait of each requester, reported only
    for (int i = 0; i < SOURCES; i++) begin
      src_wait[i] = src_valid[i] && !src_ready[i] ? src_wait[i] + 1 : 0;
      if (src_wait[i] > src_wait_max[i]) src_wait_max[i] = src_wait[i];
    end

    // A receive event waits behind at most one event of its session
    if (src_valid[EVS_RX] && !src_ready[EVS_RX]) begin
      rx_wait++;
      if (rx_wait > HOLD) error($sformatf("receive event waited %0d cycles", rx_wait));
    end else begin
      if (rx_wait > 0) rx_waits_behind++;
      if (rx_wait > rx_wait_max) rx_wait_max = rx_wait;
      rx_wait = 0;
    end

    // History of admitted sessions
    hist_valid = {hist_valid[HOLD-2:0], served};
    for (int i = HOLD - 1; i > 0; i--) hist_session[i] = hist_session[i-1];
    hist_session[0] = served ? int'(src_session[winner]) : -1;
  endtask

  // Requesters
  task automatic offer(input int i);
    if (src_enabled(i) && $urandom_range(99) < rate[i] &&
        !(phase == PH_TOUCH && touch_next >= SESSIONS)) begin
      src_valid[i] <= 1'b1;
      src_session[i] <= SID_W'(pick_session());
      src_data[i] <= random_body(src_width(i));
      offer_cycle[i] = cycle;
    end else begin
      src_valid[i] <= 1'b0;
    end
  endtask

  // rx parse names the session from the match until its event is taken, and some
  // frames turn out to be dropped after the match
  task automatic drive_rx();
    case (rx_state)
      RX_IDLE: begin
        if (src_enabled(EVS_RX) && $urandom_range(99) < rate[EVS_RX] &&
            cycle - offer_cycle[EVS_RX] >= RX_GAP) begin
          rxd_valid <= 1'b1;
          // Frames spread over every session: a steady stream to one session
          // would hold its timer, host and register events for as long as it lasts
          rxd_session <= SID_W'(phase == PH_RANDOM ? $urandom_range(SESSIONS - 1) : pick_session());
          rx_lead = phase == PH_RXD ? $urandom_range(24) : $urandom_range(6);
          rx_state = RX_MATCH;
        end
      end
      RX_MATCH: begin
        if (rx_lead > 0) begin
          rx_lead--;
        end else if ($urandom_range(15) == 0) begin
          rxd_valid <= 1'b0;
          rxd_drops++;
          rx_state = RX_IDLE;
        end else begin
          src_valid[EVS_RX] <= 1'b1;
          src_session[EVS_RX] <= rxd_session;
          src_data[EVS_RX] <= random_body(RXE_W);
          offer_cycle[EVS_RX] = cycle;
          rx_state = RX_OFFER;
        end
      end
      default: begin
        if (src_valid[EVS_RX] && src_ready[EVS_RX]) begin
          src_valid[EVS_RX] <= 1'b0;
          rxd_valid <= 1'b0;
          rx_state = RX_IDLE;
        end
      end
    endcase
  endtask

  task automatic drive_sources();
    for (int i = 0; i < SOURCES; i++) begin
      if (src_valid[i] && src_ready[i]) begin
        accepted_t a;
        a.id = next_id++;
        a.src = i;
        a.session = src_session[i];
        a.body = src_data[i];
        a.offered = offer_cycle[i];
        acc_q.push_back(a);
        wb_q[a.session].push_back(a);
        accepted_count++;
        phase_accepts++;
        if (phase == PH_STREAM) stream_next++;
        if (phase == PH_TOUCH) touch_next++;
      end
      if (i != EVS_RX && (!src_valid[i] || src_ready[i])) offer(i);
    end
    drive_rx();
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      src_valid <= '0;
      rxd_valid <= 1'b0;
      out_stage.valid <= 1'b0;
      model_reset();
    end else begin
      check_init();
      if (init_done) check_arbiter();
      check_writeback();
      check_mirrors();
      if (phase == PH_STREAM && src_valid[EVS_TX] && !src_ready[EVS_TX]) stream_stalls++;
      if (init_done && (src_valid & src_ready) == '0 && src_valid != '0) stall_cycles++;
      // The mirrors load from W and change one cycle after it
      update_mirrors();
      wexp = out_stage;
      execute();
      drive_sources();
    end
  end

  // Sequencing
  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while ((acc_q.size() != 0 || src_valid != '0 || rxd_valid || pipe[0].valid || pipe[1].valid ||
            pipe[2].valid || out_stage.valid || wexp.valid) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) error("pipeline did not drain");
    repeat (3) @(posedge clk);
  endtask

  task automatic do_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  task automatic run_phase(input phase_t p, input int count, input int percent);
    phase_accepts = 0;
    for (int i = 0; i < SOURCES; i++) rate[i] = percent;
    phase <= p;
    while (phase_accepts < count) @(posedge clk);
    phase <= PH_IDLE;
    wait_idle(200);
  endtask

  task automatic touch_all();
    touch_next = 0;
    run_phase(PH_TOUCH, SESSIONS, 100);
  endtask

  initial begin
    out_stage.valid = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      src_session[i] = '0;
      src_data[i] = '0;
    end
    src_valid = '0;
    rxd_valid = 1'b0;
    rxd_session = '0;
    hot_session = 0;
    stream_next = 0;
    touch_next = 0;
    forward_count = '{0, 0, 0};
    model_reset();
    do_reset(4);
    touch_all();

    // Random traffic from every requester, with random rates. The upper requesters
    // leave the lowest one free cycles, as rx parse and the output stage do.
    for (int round = 0; round < 8; round++) begin
      bit reset_done;
      int round_rate[SOURCES];
      reset_done = 1'b0;
      phase_accepts = 0;
      rate[EVS_RX] = $urandom_range(100, 5);
      rate[EVS_TX] = $urandom_range(25, 5);
      rate[EVS_TIMER] = $urandom_range(20, 5);
      rate[EVS_HOST] = $urandom_range(20, 5);
      rate[EVS_REG] = $urandom_range(100, 5);
      hot_session = $urandom_range(SESSIONS - 1);
      phase <= PH_RANDOM;
      while (phase_accepts < EVENTS / 8) begin
        @(posedge clk);
        // Reset in the middle of traffic, twice
        if ((round == 2 || round == 5) && !reset_done && phase_accepts >= EVENTS / 16) begin
          reset_done = 1'b1;
          resets++;
          phase <= PH_IDLE;
          do_reset(1 + $urandom_range(3));
          round_rate = rate;
          touch_all();
          rate = round_rate;
          phase_accepts = EVENTS / 16;
          phase <= PH_RANDOM;
        end
      end
      phase <= PH_IDLE;
      wait_idle(200);
    end

    // One session back to back: each event waits for its predecessor's write-back
    hot_session  = SESSIONS - 1;
    same_gap_bad = 0;
    run_phase(PH_SAME, SAME_EVENTS, 100);
    if (same_gap_bad != 0)
      error($sformatf("%0d same-session events not issued exactly 4 cycles apart", same_gap_bad));

    // rx parse names one of two sessions for long stretches while timer, host and
    // register events go to the same two sessions
    hot_session = 1;
    rxd_held = 0;
    phase_accepts = 0;
    rate[EVS_RX] = 100;
    rate[EVS_TIMER] = 20;
    rate[EVS_HOST] = 20;
    rate[EVS_REG] = 60;
    phase <= PH_RXD;
    while (phase_accepts < RXD_EVENTS) @(posedge clk);
    phase <= PH_IDLE;
    wait_idle(200);
    if (rxd_held == 0) error("no event was held by a matched frame");

    // Different sessions back to back: no stall at all
    stream_stalls = 0;
    stream_next   = 0;
    run_phase(PH_STREAM, STREAM_EVENTS, 100);
    if (SESSIONS > EXEC_LAT && stream_stalls != 0)
      error($sformatf("%0d stall cycles with rotating sessions", stream_stalls));

    wait_idle(200);
    if (written_back < EVENTS) error($sformatf("only %0d events written back", written_back));
    if (resets != 2) error("reset under traffic did not run");
    $display("records from W %0d, from W last cycle %0d, read after write %0d, idle holds %0d",
             forward_count[0], forward_count[1], forward_count[2], stall_cycles);
    $display("held with another session served %0d, held by rxd %0d, receive waits %0d (max %0d)",
             held_passed, rxd_held, rx_waits_behind, rx_wait_max);
    $display("write-backs ahead of an earlier offer %0d, frames dropped after the match %0d",
             offer_overtakes, rxd_drops);
    $display("longest wait in cycles: txo %0d rxe %0d tme %0d hce %0d preg %0d",
             src_wait_max[EVS_TX], src_wait_max[EVS_RX], src_wait_max[EVS_TIMER],
             src_wait_max[EVS_HOST], src_wait_max[EVS_REG]);
    if (forward_count[0] == 0 || forward_count[1] == 0 || forward_count[2] == 0 ||
        stall_cycles == 0 || skip_write_count == 0)
      error("a forwarding case was never exercised");
    $display("transmit outcomes that gave way to a named frame %0d", txo_yields);
    if (held_passed == 0 || rx_waits_behind == 0 || offer_overtakes == 0 || rxd_drops == 0 || txo_yields == 0)
      error("a hold case was never exercised");
    finish_test();
  end

  // Final verdict
  task automatic finish_test();
    int chk_fails;
    chk_fails = dut.u_chk.fail_count;
    $display("accepted %0d executed %0d written back %0d checker failures %0d", accepted_count,
             executed_count, written_back, chk_fails);
    if (errors == 0 && chk_fails == 0) begin
      $display("PASS sess_table_s%0d", SESSIONS);
      $finish;
    end else begin
      if (first_error == "") first_error = "assertion failed in the checker";
      $display("FAIL sess_table_s%0d: %s", SESSIONS, first_error);
      $fatal(1);
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      if (first_error == "") first_error = "watchdog expired";
      errors++;
      finish_test();
    end
  end

endmodule
