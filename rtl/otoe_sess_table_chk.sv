// Session table assertions, bound into otoe_sess_table
module otoe_sess_table_chk #(
    parameter int SESSIONS = 64,
    parameter int WAIT_MAX = 64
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
    ex_in_valid,
    ex_in_session,
    ex_out_valid,
    ex_out_session,
    wb_valid,
    wb_session,
    wb_src,
    hs_wr_valid,
    tmw_valid,
    presp_valid,
    rbu_valid,
    rxv_valid,
    hev_valid,
    rel_valid,
    nsw_valid,
    rel_session,
    rel_len,
    mir_credit,
    ex_out_rec_wr,
    ex_out_fx
);

  `include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);
  localparam int ORDER_DEPTH = 8;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int HOLD = 3;
  localparam int A_TO_W = 6;

  input logic clk;
  input logic rst;
  input logic init_done;
  input logic txo_valid;
  input logic txo_ready;
  input logic [SID_W-1:0] txo_session;
  input logic [TXE_W-1:0] txo_data;
  input logic rxe_valid;
  input logic rxe_ready;
  input logic [SID_W-1:0] rxe_session;
  input logic [RXE_W-1:0] rxe_data;
  input logic rxd_valid;
  input logic [SID_W-1:0] rxd_session;
  input logic tme_valid;
  input logic tme_ready;
  input logic [SID_W-1:0] tme_session;
  input logic [TME_W-1:0] tme_data;
  input logic hce_valid;
  input logic hce_ready;
  input logic [SID_W-1:0] hce_session;
  input logic [HCE_W-1:0] hce_data;
  input logic preg_valid;
  input logic preg_ready;
  input logic [SID_W-1:0] preg_session;
  input logic [ROP_W-1:0] preg_op;
  input logic [SCFG_W-1:0] preg_cfg;
  input logic ex_in_valid;
  input logic [SID_W-1:0] ex_in_session;
  input logic ex_out_valid;
  input logic [SID_W-1:0] ex_out_session;
  input logic wb_valid;
  input logic [SID_W-1:0] wb_session;
  input logic [EVS_W-1:0] wb_src;
  input logic hs_wr_valid;
  input logic tmw_valid;
  input logic presp_valid;
  input logic rbu_valid;
  input logic rxv_valid;
  input logic hev_valid;
  input logic rel_valid;
  input logic nsw_valid;
  input logic [SID_W-1:0] rel_session;
  input logic [LEN_W-1:0] rel_len;
  input logic [SESSIONS*CREDIT_W-1:0] mir_credit;
  input logic ex_out_rec_wr;
  input logic [FX_W-1:0] ex_out_fx;

  // Failures are counted for the unit testbench's verdict and stop any other run
  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    if (fail_count <= 20) $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  wire txo_take = txo_valid && txo_ready;
  wire rxe_take = rxe_valid && rxe_ready;
  wire tme_take = tme_valid && tme_ready;
  wire hce_take = hce_valid && hce_ready;
  wire preg_take = preg_valid && preg_ready;
  wire any_take = txo_take || rxe_take || tme_take || hce_take || preg_take;

  // Requester handshakes, against last cycle's bundles
  logic [SID_W + TXE_W-1:0] txo_last;
  logic [SID_W + RXE_W-1:0] rxe_last;
  logic [SID_W + TME_W-1:0] tme_last;
  logic [SID_W + HCE_W-1:0] hce_last;
  logic [SID_W + ROP_W + SCFG_W-1:0] preg_last;

  always_ff @(posedge clk) begin
    txo_last  <= {txo_session, txo_data};
    rxe_last  <= {rxe_session, rxe_data};
    tme_last  <= {tme_session, tme_data};
    hce_last  <= {hce_session, hce_data};
    preg_last <= {preg_session, preg_op, preg_cfg};
  end

  a_txo_hold :
  assert property (@(posedge clk) disable iff (rst)
      txo_valid && !txo_ready |=> txo_valid && {txo_session, txo_data} == txo_last)
  else fail("txo valid dropped or data changed before ready");

  a_rxe_hold :
  assert property (@(posedge clk) disable iff (rst)
      rxe_valid && !rxe_ready |=> rxe_valid && {rxe_session, rxe_data} == rxe_last)
  else fail("rxe valid dropped or data changed before ready");

  a_tme_hold :
  assert property (@(posedge clk) disable iff (rst)
      tme_valid && !tme_ready |=> tme_valid && {tme_session, tme_data} == tme_last)
  else fail("tme valid dropped or data changed before ready");

  a_hce_hold :
  assert property (@(posedge clk) disable iff (rst)
      hce_valid && !hce_ready |=> hce_valid && {hce_session, hce_data} == hce_last)
  else fail("hce valid dropped or data changed before ready");

  a_preg_hold :
  assert property (@(posedge clk) disable iff (rst)
      preg_valid && !preg_ready |=> preg_valid && {preg_session, preg_op, preg_cfg} == preg_last)
  else fail("preg valid dropped or data changed before ready");

  // Sessions admitted in the last three cycles, index 0 is the last cycle
  logic [HOLD-1:0] adm_valid;
  logic [SID_W-1:0] adm_session[HOLD];
  logic [SID_W-1:0] take_session;
  logic [EVS_W-1:0] take_src;

  always_comb begin
    take_session = txo_session;
    take_src = EVS_TX;
    if (rxe_take) begin
      take_session = rxe_session;
      take_src = EVS_RX;
    end else if (tme_take) begin
      take_session = tme_session;
      take_src = EVS_TIMER;
    end else if (hce_take) begin
      take_session = hce_session;
      take_src = EVS_HOST;
    end else if (preg_take) begin
      take_session = preg_session;
      take_src = EVS_REG;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      adm_valid <= '0;
    end else begin
      adm_valid <= {adm_valid[HOLD-2:0], any_take};
    end
    adm_session[0] <= take_session;
    for (int i = 1; i < HOLD; i++) adm_session[i] <= adm_session[i-1];
  end

  function automatic logic recent(input logic [SID_W-1:0] session);
    for (int i = 0; i < HOLD; i++) if (adm_valid[i] && adm_session[i] == session) return 1'b1;
    return 1'b0;
  endfunction

  wire rxd_tme = rxd_valid && rxd_session == tme_session;
  wire rxd_hce = rxd_valid && rxd_session == hce_session;
  wire rxd_preg = rxd_valid && rxd_session == preg_session;
  wire rxd_txo = rxd_valid && rxd_session == txo_session;

  // Cycles of the current wait in which a transmit outcome gave way to rx parse naming its
  // session, at most two
  int unsigned txo_yielded;

  always_ff @(posedge clk) begin
    if (rst || !init_done || !txo_valid || txo_take) txo_yielded <= 0;
    else if (rxd_txo && txo_yielded < 2) txo_yielded <= txo_yielded + 1;
  end

  wire txo_yields = rxd_txo && txo_yielded < 2;

  // A requester that A may serve this cycle
  wire rxe_free = rxe_valid && !recent(rxe_session);
  wire txo_free = txo_valid && !recent(txo_session) && !txo_yields;
  wire tme_free = tme_valid && !recent(tme_session) && !rxd_tme;
  wire hce_free = hce_valid && !recent(hce_session) && !rxd_hce;
  wire preg_free = preg_valid && !recent(preg_session) && !rxd_preg;
  wire any_free = rxe_free || txo_free || tme_free || hce_free || preg_free;

  // Arbitration
  wire one_take = $onehot0({txo_take, rxe_take, tme_take, hce_take, preg_take});

  a_one_take :
  assert property (@(posedge clk) disable iff (rst) one_take)
  else fail("more than one requester taken in a cycle");

  a_hold :
  assert property (@(posedge clk) disable iff (rst)
      !(rxe_ready && recent(rxe_session)) && !(txo_ready && recent(txo_session)) &&
      !(tme_ready && recent(tme_session)) && !(hce_ready && recent(hce_session)) &&
      !(preg_ready && recent(preg_session)))
  else fail("ready given to a session admitted in the last three cycles");

  a_rxd_hold :
  assert property (@(posedge clk) disable iff (rst)
      !(tme_take && rxd_tme) && !(hce_take && rxd_hce) && !(preg_take && rxd_preg))
  else fail("timer, host or register event admitted while rx parse names its session");

  a_txo_yield :
  assert property (@(posedge clk) disable iff (rst) !(txo_take && txo_yields))
  else fail("transmit outcome admitted while it should give way to rx parse naming its session");

  a_priority :
  assert property (@(posedge clk) disable iff (rst)
      (!txo_ready || !rxe_free) && (!tme_ready || !(rxe_free || txo_free)) &&
      (!hce_ready || !(rxe_free || txo_free || tme_free)) &&
      (!preg_ready || !(rxe_free || txo_free || tme_free || hce_free)))
  else fail("lower-priority requester ready while a higher one may be served");

  a_take_when_free :
  assert property (@(posedge clk) disable iff (rst) init_done && any_free |-> any_take)
  else fail("no requester served while one may be");

  // Bounded wait. A receive event waits only while its own session is held. For the
  // others we count the cycles of one wait in which the requester could have been
  // served and another was, because fixed priority gives no bound on a wait behind
  // events of the requester's own session or behind rx parse naming it.
  int unsigned rxe_wait;
  int unsigned txo_wait;
  int unsigned tme_wait;
  int unsigned hce_wait;
  int unsigned preg_wait;

  always_ff @(posedge clk) begin
    if (rst || !init_done) begin
      rxe_wait  <= 0;
      txo_wait  <= 0;
      tme_wait  <= 0;
      hce_wait  <= 0;
      preg_wait <= 0;
    end else begin
      rxe_wait  <= rxe_valid && !rxe_ready ? rxe_wait + 1 : 0;
      txo_wait  <= txo_valid && !txo_ready ? txo_wait + (txo_free ? 1 : 0) : 0;
      tme_wait  <= tme_valid && !tme_ready ? tme_wait + (tme_free ? 1 : 0) : 0;
      hce_wait  <= hce_valid && !hce_ready ? hce_wait + (hce_free ? 1 : 0) : 0;
      preg_wait <= preg_valid && !preg_ready ? preg_wait + (preg_free ? 1 : 0) : 0;
    end
  end

  a_rxe_wait :
  assert property (@(posedge clk) disable iff (rst) rxe_wait <= HOLD)
  else fail("receive event waited more than three cycles");

  a_no_starve :
  assert property (@(posedge clk) disable iff (rst)
      txo_wait < WAIT_MAX && tme_wait < WAIT_MAX && hce_wait < WAIT_MAX &&
      preg_wait < WAIT_MAX)
  else fail($sformatf("requester passed over %0d times (txo %0d tme %0d hce %0d preg %0d)",
                      WAIT_MAX, txo_wait, tme_wait, hce_wait, preg_wait));

  // Init
  a_no_take_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> !(txo_ready || rxe_ready || tme_ready || hce_ready || preg_ready))
  else fail("requester ready before init_done");

  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done)
  else fail("init_done fell without reset");

  a_no_effect_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> !(ex_in_valid || wb_valid || presp_valid || rbu_valid || rxv_valid ||
      hev_valid || rel_valid || nsw_valid))
  else fail("side effect before init_done");

  // Last cycle's values for the checks below
  logic init_done_last;
  logic rows_written_last;
  logic ex_out_valid_last;
  logic [SID_W-1:0] ex_out_session_last;

  always_ff @(posedge clk) begin
    init_done_last <= init_done;
    rows_written_last <= hs_wr_valid && tmw_valid;
    ex_out_valid_last <= ex_out_valid;
    ex_out_session_last <= ex_out_session;
  end

  a_init_ends_after_rows :
  assert property (@(posedge clk) disable iff (rst)
      init_done && !init_done_last |-> rows_written_last)
  else fail("init sequence did not end with a row write");

  // Checker's own shadow of E1..E3, index 0 is E1
  logic [EXEC_LAT-1:0] exec_valid;
  logic [SID_W-1:0] exec_session[EXEC_LAT];

  always_ff @(posedge clk) begin
    if (rst) begin
      exec_valid <= '0;
    end else begin
      exec_valid <= {exec_valid[EXEC_LAT-2:0], ex_in_valid};
    end
    exec_session[0] <= ex_in_session;
    for (int i = 1; i < EXEC_LAT; i++) exec_session[i] <= exec_session[i-1];
  end

  // No hazard reaches F
  for (genvar i = 0; i < EXEC_LAT; i++) begin : g_pair
    a_new_vs_exec :
    assert property (@(posedge clk) disable iff (rst)
        ex_in_valid && exec_valid[i] |-> ex_in_session != exec_session[i])
    else fail("event in F while its session is in E1..E3");
  end

  // Execute stages keep exactly EXEC_LAT cycles
  a_exec_latency :
  assert property (@(posedge clk) disable iff (rst)
      (ex_out_valid == exec_valid[EXEC_LAT-1]) &&
      (!ex_out_valid || ex_out_session == exec_session[EXEC_LAT-1]))
  else fail("execute result out of step with the issued event");

  a_exec_to_wb :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && init_done |=> wb_valid && wb_session == ex_out_session_last)
  else fail("execute result did not reach write-back in the next cycle");

  a_wb_from_exec :
  assert property (@(posedge clk) disable iff (rst) wb_valid |-> ex_out_valid_last)
  else fail("write-back without an execute result");

  // Order of write-back against order of acceptance
  logic [SID_W-1:0] order_session[ORDER_DEPTH];
  logic [EVS_W-1:0] order_src[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_wr;
  logic [ORDER_W-1:0] order_rd;
  logic [ORDER_W:0] order_count;
  always_ff @(posedge clk) begin
    if (rst) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (any_take) begin
        order_session[order_wr] <= take_session;
        order_src[order_wr] <= take_src;
        order_wr <= order_wr + 1'b1;
      end
      if (wb_valid) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + {{ORDER_W{1'b0}}, any_take} - {{ORDER_W{1'b0}}, wb_valid};
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> order_count != 0 && wb_session == order_session[order_rd] &&
      wb_src == order_src[order_rd])
  else fail("write-back out of order, duplicated or unknown");

  // Every admitted event writes back exactly six cycles later
  logic [A_TO_W-1:0] take_hist;

  always_ff @(posedge clk) begin
    if (rst) begin
      take_hist <= '0;
    end else begin
      take_hist <= {take_hist[A_TO_W-2:0], any_take};
    end
  end

  a_a_to_w :
  assert property (@(posedge clk) disable iff (rst) wb_valid == take_hist[A_TO_W-1])
  else fail("write-back not six cycles after admission");

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst) order_count <= 6)
  else fail("more events in flight than the pipeline holds");

  // A release leaves one cycle before its write-back's credit reaches the session's mirror,
  // because the fast path takes the released bytes off its count a cycle after the pulse
  a_rel_credit :
  assert property (@(posedge clk) disable iff (rst)
      rel_valid && $past(ex_out_rec_wr) |=>
      mir_credit[$past(rel_session)*CREDIT_W+:CREDIT_W] == $past(ex_out_fx[FX_MIR_CREDIT+:CREDIT_W], 2))
  else fail("release without its credit in the mirror");
  a_rel_len :
  assert property (@(posedge clk) disable iff (rst)
      rel_valid |-> rel_len == $past(ex_out_fx[FX_REL_LEN+:LEN_W]))
  else fail("release length differs from its write-back");

  // A transmit outcome waits at most 9 cycles while receive events keep their spacing of 8 cycles
  // and the outcome keeps its session
  int txo_wait_cnt;
  int rxe_gap_cnt;
  logic rxe_crowded;
  logic [SID_W-1:0] txo_wait_session;

  always_ff @(posedge clk) begin
    if (rst || !init_done) begin
      txo_wait_cnt <= 0;
      rxe_gap_cnt  <= 0;
      rxe_crowded  <= 1'b0;
    end else begin
      txo_wait_cnt <= (txo_valid && !txo_ready) ? txo_wait_cnt + 1 : 0;
      if (rxe_valid && rxe_ready) rxe_gap_cnt <= 7;
      else if (rxe_gap_cnt != 0) rxe_gap_cnt <= rxe_gap_cnt - 1;
      txo_wait_session <= txo_session;
      if (!(txo_valid && !txo_ready)) rxe_crowded <= 1'b0;
      else if ((rxe_valid && rxe_gap_cnt != 0) || (txo_wait_cnt != 0 && txo_session != txo_wait_session))
        rxe_crowded <= 1'b1;
    end
  end

  a_txo_wait_bound :
  assert property (@(posedge clk) disable iff (rst) txo_wait_cnt <= 9 || rxe_crowded)
  else fail("transmit outcome waited more than 9 cycles");

endmodule
