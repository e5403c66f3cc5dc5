// Transmit scheduler for every frame that is not a template frame.
// Retransmission ranges are queued and served in request order, segment by
// segment. Other requests are registered per class each cycle and one session
// is picked by round robin within the highest class that has one: probes and
// keepalives, control frames, pure ACKs and host messages. The
// pick goes to the builder, and the session's request stays masked until the
// pipeline has written back the outcome of the frame that served it. Outcomes
// are counted per session from the frame's end on the wire to its write-back,
// so a session waits exactly as long as its last outcome takes. At a session's
// release, the frames of the old connection that are still requested, picked or
// prepared are dropped, and its granted host messages are drained and handed back.
// While an ACK that may reveal a loss is processed, only retransmissions are offered.
module otoe_tx_sched #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    init_done,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    scfg_valid,
    scfg_session,
    scfg_data,
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    ts_now,
    mir_est,
    mir_closed,
    mir_ack_now,
    mir_ctl,
    mir_mss,
    wb_valid,
    wb_session,
    wb_src,
    srel_valid,
    srel_session,
    una_valid,
    una_session,
    una_seq,
    tx_end,
    bf_drop,
    bf_withdraw,
    fo_valid,
    fo_session,
    rtq_valid,
    rtq_session,
    rtq_seq,
    rtq_end,
    rtq_afull,
    lk_valid,
    lk_maybe,
    lk_session,
    lk_seq,
    rxa_look,
    rxa_look_session,
    rxa_valid,
    rxa_ack,
    rxa_doff,
    rxa_pure,
    rxa_ended,
    rxa_end,
    rx_port_last,
    ex_out_valid,
    ex_out_session,
    ex_out_rec_wr,
    ex_out_rec,
    sess_busy,
    tb_ok,
    tb_take_valid,
    tb_take_session,
    tb_give_valid,
    tb_give_session,
    hb_valid,
    hb_ready,
    hb_session,
    hb_len,
    nsw_valid,
    nsw_session,
    nsw_seq,
    nsq_rd_session,
    nsq_rd_seq,
    nsq_adv_valid,
    nsq_adv_session,
    nsq_adv_len,
    nsq_adv_fp,
    proj_adj_valid,
    proj_adj_sub,
    proj_adj_session,
    proj_adj_len,
    rr_req_valid,
    rr_req_ready,
    rr_req_session,
    rr_req_seq,
    rr_rsp_valid,
    rr_rsp_found,
    rr_rsp_skip,
    rr_rsp_seq,
    rr_rsp_len,
    rr_rsp_sum,
    rr_data_valid,
    rr_data_ready,
    rr_data,
    rr_data_last,
    rr_stale,
    rr_abort,
    hm_valid,
    hm_ready,
    hm_session,
    hm_len,
    hm_sum,
    hm_raw,
    hd_valid,
    hd_ready,
    hd_data,
    hd_keep,
    hd_last,
    bf_valid,
    bf_take,
    bf_kind,
    bf_raw,
    bf_session,
    bf_seq,
    bf_len,
    bf_rel,
    bf_ack,
    bf_win,
    bf_pure,
    bf_tsval,
    bf_tsecr,
    bf_fin,
    bf_store,
    bf_pay_off,
    bf_lead_ok,
    bf_lead_data,
    bf_lead,
    bf_beat_valid,
    bf_beat_ready,
    bf_beat_data,
    bf_beat_keep,
    bf_beat_last
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  `include "otoe_rec.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);
  localparam OWED_W = 4;
  localparam [OWED_W-1:0] HOST_CNT_LIMIT = 4'd5;

  // Frame types, shared with otoe_tx_builder
  localparam FT_RTX = 3'd0;
  localparam FT_PROBE = 3'd1;
  localparam FT_KEEP = 3'd2;
  localparam FT_RST = 3'd3;
  localparam FT_SYN = 3'd4;
  localparam FT_FIN = 3'd5;
  localparam FT_ACK = 3'd6;
  localparam FT_HOST = 3'd7;

  input wire clk;
  input wire rst;
  input wire init_done;

  // Port configuration
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire [2:0] cfg_vlan_pcp;

  // Session configuration and header shadow
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  // Framing, quota and the valid bit belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SCFG_W-1:0] scfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hs_wr_valid;
  input wire [SID_W-1:0] hs_wr_session;
  input wire [HS_W-1:0] hs_wr_data;
  input wire [TS_W-1:0] ts_now;

  // Mirrors and write-back
  // Establishment and MSS are enforced upstream, by the pipeline and the host DMA
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SESSIONS-1:0] mir_est;
  input wire [SESSIONS*16-1:0] mir_mss;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SESSIONS-1:0] mir_closed;
  input wire [SESSIONS-1:0] mir_ack_now;
  input wire [SESSIONS*CTL_W-1:0] mir_ctl;
  input wire wb_valid;
  input wire [SID_W-1:0] wb_session;
  input wire [EVS_W-1:0] wb_src;

  // Session release, the entry into CLOSED
  input wire srel_valid;
  input wire [SID_W-1:0] srel_session;

  // snd_una of a session moved by an ACK
  input wire una_valid;
  input wire [SID_W-1:0] una_session;
  input wire [SEQ_W-1:0] una_seq;

  // Frame ends at the MAC and fast-path outcomes
  input wire tx_end;
  input wire bf_drop;
  output wire bf_withdraw;
  // Only the checker looks at the valid, because every fast-path frame end carries one
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fo_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SID_W-1:0] fo_session;

  input wire rtq_valid;
  input wire [SID_W-1:0] rtq_session;
  input wire [SEQ_W-1:0] rtq_seq;
  input wire [SEQ_W-1:0] rtq_end;
  output wire rtq_afull;
  output wire lk_valid;
  output wire lk_maybe;
  output wire [SID_W-1:0] lk_session;
  output wire [SEQ_W-1:0] lk_seq;

  // ACK preview from rx parse and the execute output, for the builder hold
  input wire rxa_look;
  input wire [SID_W-1:0] rxa_look_session;
  input wire rxa_valid;
  input wire [SEQ_W-1:0] rxa_ack;
  input wire [3:0] rxa_doff;
  input wire rxa_pure;
  input wire rxa_ended;
  input wire rxa_end;
  input wire rx_port_last;
  input wire ex_out_valid;
  input wire [SID_W-1:0] ex_out_session;
  input wire ex_out_rec_wr;
  input wire [REC_W-1:0] ex_out_rec;

  // Fast path
  input wire [SESSIONS-1:0] sess_busy;
  output wire [SESSIONS-1:0] tb_ok;
  input wire tb_take_valid;
  input wire [SID_W-1:0] tb_take_session;
  input wire tb_give_valid;
  input wire [SID_W-1:0] tb_give_session;

  // Hand-back of a dropped host message
  output wire hb_valid;
  input wire hb_ready;
  output wire [SID_W-1:0] hb_session;
  output wire [LEN_W-1:0] hb_len;

  // Next-sequence table
  input wire nsw_valid;
  input wire [SID_W-1:0] nsw_session;
  input wire [SEQ_W-1:0] nsw_seq;
  input wire [SID_W-1:0] nsq_rd_session;
  output wire [SEQ_W-1:0] nsq_rd_seq;
  input wire nsq_adv_valid;
  input wire [SID_W-1:0] nsq_adv_session;
  input wire [LEN_W-1:0] nsq_adv_len;
  input wire nsq_adv_fp;
  input wire proj_adj_valid;
  input wire proj_adj_sub;
  input wire [SID_W-1:0] proj_adj_session;
  input wire [LEN_W-1:0] proj_adj_len;

  // Retransmission buffer reads
  output wire rr_req_valid;
  input wire rr_req_ready;
  output wire [SID_W-1:0] rr_req_session;
  output wire [SEQ_W-1:0] rr_req_seq;
  input wire rr_rsp_valid;
  input wire rr_rsp_found;
  input wire rr_rsp_skip;
  input wire [SEQ_W-1:0] rr_rsp_seq;
  input wire [LEN_W-1:0] rr_rsp_len;
  input wire [15:0] rr_rsp_sum;
  input wire rr_data_valid;
  output wire rr_data_ready;
  input wire [WORD256_W-1:0] rr_data;
  input wire rr_data_last;
  input wire rr_stale;
  output wire rr_abort;

  // Host messages
  input wire hm_valid;
  output wire hm_ready;
  input wire [SID_W-1:0] hm_session;
  input wire [LEN_W-1:0] hm_len;
  input wire [15:0] hm_sum;
  input wire hm_raw;
  input wire hd_valid;
  output wire hd_ready;
  input wire [63:0] hd_data;
  // The beat count follows from hm_len, so keep and last are only checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [7:0] hd_keep;
  input wire hd_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Builder frames
  output wire bf_valid;
  input wire bf_take;
  output wire [TXK_W-1:0] bf_kind;
  output wire bf_raw;
  output wire [SID_W-1:0] bf_session;
  output wire [SEQ_W-1:0] bf_seq;
  output wire [LEN_W-1:0] bf_len;
  output wire [LEN_W-1:0] bf_rel;
  output wire [SEQ_W-1:0] bf_ack;
  output wire [15:0] bf_win;
  output wire bf_pure;
  output wire [TS_W-1:0] bf_tsval;
  output wire [TS_W-1:0] bf_tsecr;
  output wire bf_fin;
  output wire bf_store;
  output wire [6:0] bf_pay_off;
  output wire bf_lead_ok;
  output wire [63:0] bf_lead_data;
  input wire bf_lead;
  output wire bf_beat_valid;
  input wire bf_beat_ready;
  output wire [63:0] bf_beat_data;
  output wire [7:0] bf_beat_keep;
  output wire bf_beat_last;

  // Lowest set bit, found per group of eight and then across the groups so
  // that the priority chain stays short at 64 sessions
  localparam GROUP = (SESSIONS < 8) ? SESSIONS : 8;
  localparam GROUPS = SESSIONS / GROUP;

  function automatic [SID_W:0] first_set;
    input [SESSIONS-1:0] vec;
    reg [GROUPS-1:0] any;
    reg [SID_W-1:0] index[0:GROUPS-1];
    integer g;
    integer k;
    // Only the session bits of the position are kept
    /* verilator lint_off UNUSEDSIGNAL */
    integer pos;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        any[g]   = |vec[g*GROUP+:GROUP];
        index[g] = {SID_W{1'b0}};
        for (k = GROUP - 1; k >= 0; k = k - 1) begin
          if (vec[g*GROUP+k]) begin
            pos      = g * GROUP + k;
            index[g] = pos[SID_W-1:0];
          end
        end
      end
      first_set = {(SID_W + 1) {1'b0}};
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        if (any[g]) begin
          first_set = {1'b1, index[g]};
        end
      end
    end
  endfunction

  // Round robin within a class, starting after the last session served
  function automatic [SID_W:0] rr_pick;
    input [SESSIONS-1:0] req;
    input [SID_W-1:0] last;
    reg [SESSIONS-1:0] upper;
    integer k;
    begin
      for (k = 0; k < SESSIONS; k = k + 1) begin
        upper[k] = req[k] && (k > last);
      end
      rr_pick = (|upper) ? first_set(upper) : first_set(req);
    end
  endfunction

  // Next-sequence table
  reg [SEQ_W-1:0] nsq_reg  [0:SESSIONS-1];
  reg [SEQ_W-1:0] nsq_next [0:SESSIONS-1];

  // Sequence after the builder frame in flight, which a trigger must follow
  reg [SEQ_W-1:0] proj_reg [0:SESSIONS-1];
  reg [SEQ_W-1:0] proj_next[0:SESSIONS-1];

  // Retransmission request queue, served in request order across sessions.
  // The head's sequence moves on segment by segment through its range.
  localparam RTXQ_AW = $clog2(RTQ_DEPTH);
  localparam [RTXQ_AW:0] RTXQ_SIZE = RTQ_DEPTH;
  localparam [RTXQ_AW:0] RTXQ_AHEAD = RTQ_AHEAD;
  reg [SID_W-1:0] rtxq_session_mem[0:RTQ_DEPTH-1];
  reg [SEQ_W-1:0] rtxq_seq_mem[0:RTQ_DEPTH-1];
  reg [SEQ_W-1:0] rtxq_end_mem[0:RTQ_DEPTH-1];
  reg [RTXQ_AW-1:0] rtxq_head_reg;
  reg [RTXQ_AW-1:0] rtxq_head_next;
  reg [RTXQ_AW-1:0] rtxq_tail_reg;
  reg [RTXQ_AW-1:0] rtxq_tail_next;
  reg [RTXQ_AW:0] rtxq_count_reg;
  reg [RTXQ_AW:0] rtxq_count_next;
  reg [RTQ_DEPTH-1:0] rtxq_dead_reg;
  reg [RTQ_DEPTH-1:0] rtxq_dead_next;
  reg rtxq_busy_reg;
  reg rtxq_busy_next;
  reg rtxq_hint_reg;
  reg rtxq_hint_next;
  reg rtxq_afull_reg;
  reg rtxq_afull_next;
  reg rtxq_pop;
  reg rtxq_more;
  reg [SEQ_W-1:0] rtxq_more_seq;

  // Outcome tracking
  reg [OWED_W-1:0] owed_reg[0:SESSIONS-1];
  reg [OWED_W-1:0] owed_next[0:SESSIONS-1];
  reg [OWED_W-1:0] fp_mark_reg[0:SESSIONS-1];
  reg [OWED_W-1:0] fp_mark_next[0:SESSIONS-1];
  reg [SESSIONS-1:0] fp_wait;
  reg [SESSIONS-1:0] adv_wait_reg;
  reg [SESSIONS-1:0] adv_wait_next;

  // Builder frame whose last beat has left the stream but not the MAC port
  reg tail_reg;
  reg tail_next;
  reg tail_count_reg;
  reg tail_count_next;
  reg [SID_W-1:0] tail_session_reg;
  reg [SID_W-1:0] tail_session_next;

  // Registered requests
  reg [SESSIONS-1:0] rq_probe_reg;
  reg [SESSIONS-1:0] rq_probe_next;
  reg [SESSIONS-1:0] rq_keep_reg;
  reg [SESSIONS-1:0] rq_keep_next;
  reg [SESSIONS-1:0] rq_rst_reg;
  reg [SESSIONS-1:0] rq_rst_next;
  reg [SESSIONS-1:0] rq_syn_reg;
  reg [SESSIONS-1:0] rq_syn_next;
  reg [SESSIONS-1:0] rq_fin_reg;
  reg [SESSIONS-1:0] rq_fin_next;
  reg [SESSIONS-1:0] rq_ack_reg;
  reg [SESSIONS-1:0] rq_ack_next;

  // Round robin pointers
  // Yosys mistakes these pointers for state machines and fails to extract them
  (* fsm_encoding = "none" *) reg [SID_W-1:0] last_rtx_reg;
  reg [SID_W-1:0] last_rtx_next;
  (* fsm_encoding = "none" *) reg [SID_W-1:0] last_ctl_reg;
  reg [SID_W-1:0] last_ctl_next;
  (* fsm_encoding = "none" *) reg [SID_W-1:0] last_ack_reg;
  reg [SID_W-1:0] last_ack_next;

  // Pick handed to the builder
  reg pick_valid_reg;
  reg pick_valid_next;
  reg [2:0] pick_type_reg;
  reg [2:0] pick_type_next;
  reg [SID_W-1:0] pick_session_reg;
  reg [SID_W-1:0] pick_session_next;
  reg [SEQ_W-1:0] pick_seq_reg;
  reg [SEQ_W-1:0] pick_seq_next;
  reg pick_dead_reg;
  reg pick_dead_next;

  // Builder status
  wire pick_accept;
  wire slot_valid;
  wire park_valid;
  wire [SID_W-1:0] park_session;
  wire rtx_wait;
  wire slot_yield;
  wire [SID_W-1:0] slot_session;
  wire take_fire;
  wire [SID_W-1:0] take_session;
  wire take_adv;
  wire [LEN_W-1:0] take_adv_len;
  wire last_fire;
  wire stream_active;
  wire [SID_W-1:0] stream_session;
  wire stream_count;
  wire first_wait;
  wire first_fire;
  wire withdraw;
  wire withdraw_adv;

  integer s;
  integer q;

  // Next-sequence table
  // A held frame's change can meet an advance of its session, typically the end of the
  // fast-path frame that passed it, so the advance carries it along
  wire [SEQ_W-1:0] adj_delta = proj_adj_sub ? ~{{(SEQ_W - LEN_W) {1'b0}}, proj_adj_len} + 1'b1 :
      {{(SEQ_W - LEN_W) {1'b0}}, proj_adj_len};
  wire adj_meets_adv = proj_adj_valid && nsq_adv_valid && proj_adj_session == nsq_adv_session &&
      (!adv_wait_reg[nsq_adv_session] || nsq_adv_fp);
  wire [SEQ_W-1:0] adj_also = adj_meets_adv ? adj_delta : {SEQ_W{1'b0}};
  wire [SEQ_W-1:0] adv_sum = nsq_reg[nsq_adv_session] + {{(SEQ_W - LEN_W) {1'b0}}, nsq_adv_len};
  wire [SEQ_W-1:0] adv_proj_sum = proj_reg[nsq_adv_session] + {{(SEQ_W - LEN_W) {1'b0}}, nsq_adv_len} +
      adj_also;
  wire [SEQ_W-1:0] take_proj_sum = proj_reg[take_session] + {{(SEQ_W - LEN_W) {1'b0}}, take_adv_len};
  wire [SEQ_W-1:0] adj_proj_sum = proj_reg[proj_adj_session] + adj_delta;

  // The first builder advance after a builder frame is taken is that frame's own, so it is
  // already in the projection. A fast-path frame that passes the frame while the output
  // stage holds it advances the projection, and the held frame's bytes leave the projection
  // until it resumes.
  always @* begin
    for (s = 0; s < SESSIONS; s = s + 1) begin
      nsq_next[s]  = nsq_reg[s];
      proj_next[s] = proj_reg[s];
      if (nsw_valid && nsw_session == s[SID_W-1:0]) begin
        nsq_next[s]  = nsw_seq;
        proj_next[s] = nsw_seq;
      end else begin
        if (nsq_adv_valid && nsq_adv_session == s[SID_W-1:0]) begin
          nsq_next[s] = adv_sum;
          if (!adv_wait_reg[s] || nsq_adv_fp) begin
            proj_next[s] = adv_proj_sum;
          end
        end
        if (take_fire && take_adv && take_session == s[SID_W-1:0]) begin
          proj_next[s] = take_proj_sum;
        end
        if (proj_adj_valid && !adj_meets_adv && proj_adj_session == s[SID_W-1:0]) begin
          proj_next[s] = adj_proj_sum;
        end
      end
    end
  end

  assign nsq_rd_seq = proj_reg[nsq_rd_session];

  // Released session. Requests registered before the release are masked in its cycle, and
  // those registered in it are blocked, so every later pick comes from the new mirrors.
  wire [SESSIONS-1:0] rel_mask = srel_valid ? ({{(SESSIONS - 1) {1'b0}}, 1'b1} << srel_session) :
      {SESSIONS{1'b0}};

  // Blocked sessions
  reg [SESSIONS-1:0] blocked;

  always @* begin
    for (s = 0; s < SESSIONS; s = s + 1) begin
      fp_wait[s] = fp_mark_reg[s] != {OWED_W{1'b0}};

      blocked[s] = sess_busy[s] || (owed_reg[s] != {OWED_W{1'b0}}) || adv_wait_reg[s] || rel_mask[s] ||
          (tail_reg && tail_count_reg && tail_session_reg == s[SID_W-1:0]) ||
          (pick_valid_reg && pick_session_reg == s[SID_W-1:0]) ||
          (slot_valid && slot_session == s[SID_W-1:0]) ||
          (park_valid && park_session == s[SID_W-1:0]) ||
          (stream_active && stream_count && stream_session == s[SID_W-1:0]);

      rq_probe_next[s] = mir_ctl[s*CTL_W+CTL_PROBE] && !blocked[s];
      rq_keep_next[s] = mir_ctl[s*CTL_W+CTL_KEEP] && !blocked[s];
      rq_rst_next[s] = mir_ctl[s*CTL_W+CTL_RST] && !blocked[s];
      rq_syn_next[s] = mir_ctl[s*CTL_W+CTL_SYN] && !blocked[s];
      rq_fin_next[s] = mir_ctl[s*CTL_W+CTL_FIN] && !blocked[s];
      rq_ack_next[s] = mir_ack_now[s] && !blocked[s];
    end
  end

  // Class and session pick
  wire [SESSIONS-1:0] class_rtx = (rq_probe_reg | rq_keep_reg) & ~rel_mask;
  wire [SESSIONS-1:0] class_ctl = (rq_rst_reg | rq_syn_reg | rq_fin_reg) & ~rel_mask;
  wire [SID_W:0] pick_rtx = rr_pick(class_rtx, last_rtx_reg);
  wire [SID_W:0] pick_ctl = rr_pick(class_ctl, last_ctl_reg);
  wire [SID_W:0] pick_ack = rr_pick(rq_ack_reg & ~rel_mask, last_ack_reg);
  wire [SID_W-1:0] sel_rtx = pick_rtx[SID_W-1:0];
  wire [SID_W-1:0] sel_ctl = pick_ctl[SID_W-1:0];
  wire host_tail = tail_reg && tail_count_reg && tail_session_reg == hm_session;
  wire [OWED_W-1:0] host_owed = owed_reg[hm_session] + {{(OWED_W - 1) {1'b0}}, host_tail};
  // A granted message of a closed session belongs to the old connection and is drained
  wire host_dead = !hm_raw && (mir_closed[hm_session] || rel_mask[hm_session]);
  wire host_ok = hm_valid && (hm_raw || host_dead ||
                              (!sess_busy[hm_session] && !fp_wait[hm_session] && !adv_wait_reg[hm_session] &&
                               host_owed < HOST_CNT_LIMIT));
  wire pick_free = init_done && !pick_valid_reg && (!slot_valid || slot_yield);

  // Queue head
  wire rtxq_empty = rtxq_count_reg == {(RTXQ_AW + 1) {1'b0}};
  wire [SID_W-1:0] head_session = rtxq_session_mem[rtxq_head_reg];
  wire [SEQ_W-1:0] head_seq = rtxq_seq_mem[rtxq_head_reg];
  wire [SEQ_W-1:0] head_end = rtxq_end_mem[rtxq_head_reg];
  wire rtxq_ready = !rtxq_empty && !rtxq_busy_reg;

  // Requests of a released session are dropped when they reach the head
  wire head_dead = rtxq_dead_reg[rtxq_head_reg] || rel_mask[head_session];
  wire rtxq_skip = rtxq_ready && head_dead;

  // A request that finds the queue empty is picked as it arrives, ahead of probes and
  // keepalives as the queue is. With the builder free it goes straight in, which starts
  // the shadow read and the buffer read in the request's own cycle.
  wire rtq_direct = rtq_valid && rtxq_empty && !rel_mask[rtq_session];
  assign rtx_wait = !rtxq_empty || rtq_valid;

  // A pick of another frame that the builder has not taken gives way to such a request.
  // Taken, it would only be displaced a cycle later, and the request would wait for the
  // queue. Its request comes back from the mirror, and a host message is picked again.
  wire pick_give = init_done && pick_valid_reg && !pick_dead_reg && pick_type_reg != FT_RTX &&
      rtq_direct && (!slot_valid || slot_yield);
  wire direct_now = (pick_free || pick_give) && rtq_direct;

  // A pick of the released session that the builder has not taken is cancelled, unless it
  // is a raw frame or already a drain. A host pick is also cancelled while a taken frame
  // waits for its first beat or a message is set aside, because either may go back to the
  // builder, and it is made again later.
  wire host_wait = first_wait || park_valid;
  wire pick_cancel = (pick_valid_reg && rel_mask[pick_session_reg] && !pick_dead_reg &&
                      !(pick_type_reg == FT_HOST && hm_raw)) ||
      (pick_valid_reg && pick_type_reg == FT_HOST && host_wait) || pick_give;
  wire bpick_valid = (pick_valid_reg && !pick_cancel) || direct_now;
  wire bpick_dead = pick_valid_reg && pick_dead_reg;
  wire pick_held = pick_valid_reg && !pick_give;
  wire [2:0] bpick_type = pick_held ? pick_type_reg : FT_RTX;
  wire [SID_W-1:0] bpick_session = pick_held ? pick_session_reg : rtq_session;
  wire [SEQ_W-1:0] bpick_seq = pick_held ? pick_seq_reg : rtq_seq;

  // The head's read answers while the builder holds its frame. The next
  // segment of the range starts where the found one ends. A read that finds
  // nothing names where the range resumes (past a segment already resent, or
  // at snd_una past acknowledged ones), and the range goes on from there if
  // that is above the head. A head whose frame the builder dropped before the
  // answer is served as well.
  wire rtxq_rsp = rtxq_busy_reg && rr_rsp_valid && slot_valid;
  wire rtxq_lost = rtxq_busy_reg && !rr_rsp_valid && !slot_valid && !pick_valid_reg;
  wire [SEQ_W-1:0] rsp_next = rr_rsp_seq + {{(SEQ_W - LEN_W) {1'b0}}, rr_rsp_len};
  wire [SEQ_W-1:0] rsp_left = head_end - rsp_next;
  wire rsp_on = rr_rsp_found ? (rr_rsp_len != {LEN_W{1'b0}}) : (rr_rsp_seq != head_seq);
  wire rsp_more = rsp_on && !rsp_left[SEQ_W-1] && (rsp_left != {SEQ_W{1'b0}});

  // A range that starts inside a segment follows a range that ended inside it and sent it
  // whole. The buffer marks such a segment, and the builder drops it the next cycle as it
  // drops a stale read, while the range goes on from the segment's end.
  wire seg_skip_next = rtxq_rsp && rr_rsp_found && rr_rsp_skip;
  reg seg_skip_reg;

  always @(posedge clk) begin
    if (rst) begin
      seg_skip_reg <= 1'b0;
    end else begin
      seg_skip_reg <= seg_skip_next;
    end
  end

  // A head dropped while its read was out is served by the answer
  always @* begin
    rtxq_pop = (rtxq_rsp && (!rsp_more || rtxq_dead_reg[rtxq_head_reg])) || rtxq_lost || rtxq_skip;
    rtxq_more = rtxq_rsp && rsp_more && !rtxq_dead_reg[rtxq_head_reg];
    rtxq_more_seq = rsp_next;
  end

  // ACK trim. An ACK that moves snd_una drops the session's waiting requests that lie wholly
  // below it and starts those that begin below it at snd_una, so that the queue spends no
  // lookup on acknowledged data and go-back-N goes on from snd_una in one step. The head
  // whose read is out (or picked in this cycle) keeps its sequence, because its answer
  // already resumes at snd_una once the buffer has the ACK.
  wire head_lock = rtxq_busy_reg || (pick_free && rtxq_ready && !head_dead) || direct_now;
  reg [RTQ_DEPTH-1:0] una_gone;
  reg [RTQ_DEPTH-1:0] una_trim;
  reg [SEQ_W-1:0] una_end_gap;
  reg [SEQ_W-1:0] una_start_gap;
  reg una_hit;

  always @* begin
    for (q = 0; q < RTQ_DEPTH; q = q + 1) begin
      una_hit = una_valid && rtxq_session_mem[q] == una_session;
      una_end_gap = una_seq - rtxq_end_mem[q];
      una_start_gap = rtxq_seq_mem[q] - una_seq;
      una_gone[q] = una_hit && !una_end_gap[SEQ_W-1];
      una_trim[q] = una_hit && una_start_gap[SEQ_W-1] && una_end_gap[SEQ_W-1] &&
          !(head_lock && q[RTXQ_AW-1:0] == rtxq_head_reg);
    end
  end

  // A request that meets the ACK as it is queued is trimmed the same way
  wire [SEQ_W-1:0] in_end_gap = una_seq - rtq_end;
  wire [SEQ_W-1:0] in_start_gap = rtq_seq - una_seq;
  wire in_hit = una_valid && rtq_session == una_session;
  wire in_gone = in_hit && !in_end_gap[SEQ_W-1];
  wire in_below = in_hit && in_start_gap[SEQ_W-1] && in_end_gap[SEQ_W-1];
  wire in_trim = in_below && !direct_now;
  wire [SEQ_W-1:0] in_seq = in_trim ? una_seq : rtq_seq;

  // Index hints go to the request the builder will make next: a request that
  // finds the queue empty, in its own cycle, and a new head or the next
  // segment of the head's range, one cycle after it is known
  wire lk_from_rtq = rtq_valid && rtxq_empty && !in_below;
  assign lk_valid = lk_from_rtq || (rtxq_hint_reg && rtxq_ready && !head_dead);
  assign lk_session = lk_from_rtq ? rtq_session : head_session;

  // A hint may come in this cycle, known without its seq compares, for the index's op port
  assign lk_maybe = (rtq_valid && rtxq_empty) || (rtxq_hint_reg && rtxq_ready && !head_dead);
  assign lk_seq = lk_from_rtq ? rtq_seq : head_seq;
  assign rtq_afull = rtxq_afull_reg;

  always @* begin
    pick_valid_next   = pick_valid_reg;
    pick_type_next    = pick_type_reg;
    pick_session_next = pick_session_reg;
    pick_seq_next     = pick_seq_reg;
    pick_dead_next    = pick_dead_reg;
    last_rtx_next     = last_rtx_reg;
    last_ctl_next     = last_ctl_reg;
    last_ack_next     = last_ack_reg;
    rtxq_busy_next    = rtxq_busy_reg;

    if (pick_accept || pick_cancel) begin
      pick_valid_next = 1'b0;
    end

    if (pick_free) begin
      pick_dead_next = 1'b0;
      if (rtxq_ready && !head_dead) begin
        pick_valid_next   = 1'b1;
        pick_session_next = head_session;
        pick_seq_next     = head_seq;
        pick_type_next    = FT_RTX;
        rtxq_busy_next    = 1'b1;
      end else if (rtq_direct) begin
        rtxq_busy_next = 1'b1;
      end else if (pick_rtx[SID_W]) begin
        pick_valid_next   = 1'b1;
        pick_session_next = sel_rtx;
        last_rtx_next     = sel_rtx;
        if (rq_probe_reg[sel_rtx]) begin
          pick_type_next = FT_PROBE;
        end else begin
          pick_type_next = FT_KEEP;
        end
      end else if (park_valid) begin
        // The builder's displaced host message goes next
      end else if (pick_ctl[SID_W]) begin
        pick_valid_next   = 1'b1;
        pick_session_next = sel_ctl;
        last_ctl_next     = sel_ctl;
        if (rq_rst_reg[sel_ctl]) begin
          pick_type_next = FT_RST;
        end else if (rq_syn_reg[sel_ctl]) begin
          pick_type_next = FT_SYN;
        end else begin
          pick_type_next = FT_FIN;
        end
      end else if (pick_ack[SID_W]) begin
        pick_valid_next   = 1'b1;
        pick_session_next = pick_ack[SID_W-1:0];
        pick_type_next    = FT_ACK;
        last_ack_next     = pick_ack[SID_W-1:0];
      end else if (host_ok && !host_wait) begin
        pick_valid_next   = 1'b1;
        pick_session_next = hm_session;
        pick_type_next    = FT_HOST;
        pick_dead_next    = host_dead;
      end
    end

    if (pick_give) begin
      rtxq_busy_next = 1'b1;
    end

    if (rtxq_pop || rtxq_more) begin
      rtxq_busy_next = 1'b0;
    end
  end

  // Queue pointers
  always @* begin
    rtxq_head_next  = rtxq_head_reg;
    rtxq_tail_next  = rtxq_tail_reg;
    rtxq_count_next = rtxq_count_reg;
    rtxq_hint_next  = rtxq_hint_reg && !lk_valid;
    for (q = 0; q < RTQ_DEPTH; q = q + 1) begin
      rtxq_dead_next[q] = rtxq_dead_reg[q] || (srel_valid && rtxq_session_mem[q] == srel_session) ||
          una_gone[q];
    end
    // A trimmed head or a trimmed request that arrives at an empty queue is hinted afresh
    if ((una_trim[rtxq_head_reg] && !rtxq_empty) || (rtq_valid && in_trim && rtxq_empty)) begin
      rtxq_hint_next = 1'b1;
    end
    if (rtq_valid) begin
      rtxq_dead_next[rtxq_tail_reg] = rel_mask[rtq_session] || in_gone;
      rtxq_tail_next  = rtxq_tail_reg + 1'b1;
      rtxq_count_next = rtxq_count_next + 1'b1;
    end
    if (rtxq_pop) begin
      rtxq_head_next  = rtxq_head_reg + 1'b1;
      rtxq_count_next = rtxq_count_next - 1'b1;
    end
    if ((rtxq_pop && rtxq_count_next != {(RTXQ_AW + 1) {1'b0}}) || rtxq_more) begin
      rtxq_hint_next = 1'b1;
    end
    rtxq_afull_next = (RTXQ_SIZE - rtxq_count_next) < RTXQ_AHEAD;
  end

  always @(posedge clk) begin
    for (q = 0; q < RTQ_DEPTH; q = q + 1) begin
      if (una_trim[q]) begin
        rtxq_seq_mem[q] <= una_seq;
      end
    end
    if (rtq_valid) begin
      rtxq_session_mem[rtxq_tail_reg] <= rtq_session;
      rtxq_seq_mem[rtxq_tail_reg]     <= in_seq;
      rtxq_end_mem[rtxq_tail_reg]     <= rtq_end;
    end
    if (rtxq_more) begin
      rtxq_seq_mem[rtxq_head_reg] <= rtxq_more_seq;
    end
  end

  // Outcome tracking
  // Frames leave the MAC in the order they were loaded, so the first frame end
  // after the builder's last beat is that frame's own, and any other frame end
  // is a fast-path frame's. A session's outcomes are written back in wire order,
  // so fp_mark counts down to the write-back of its last fast-path outcome.
  wire tail_end = tx_end && tail_reg;
  wire fp_end = tx_end && !tail_reg;
  wire tx_wb = wb_valid && wb_src == EVS_TX;

  always @* begin
    tail_next         = tail_reg;
    tail_count_next   = tail_count_reg;
    tail_session_next = tail_session_reg;
    if (tail_end) begin
      tail_next = 1'b0;
    end
    // A pure ACK that the output stage drops never reaches the MAC
    if (last_fire && !bf_drop) begin
      tail_next         = 1'b1;
      tail_count_next   = stream_count;
      tail_session_next = stream_session;
    end
  end

  always @* begin
    for (s = 0; s < SESSIONS; s = s + 1) begin
      owed_next[s] = owed_reg[s];
      fp_mark_next[s] = fp_mark_reg[s];
      adv_wait_next[s] = adv_wait_reg[s];

      if ((tail_end && tail_count_reg && tail_session_reg == s[SID_W-1:0]) ||
          (fp_end && fo_session == s[SID_W-1:0])) begin
        owed_next[s] = owed_next[s] + 1'b1;
      end
      if (tx_wb && wb_session == s[SID_W-1:0]) begin
        owed_next[s] = owed_next[s] - 1'b1;
        if (fp_wait[s]) begin
          fp_mark_next[s] = fp_mark_reg[s] - 1'b1;
        end
      end
      if (fp_end && fo_session == s[SID_W-1:0]) begin
        fp_mark_next[s] = owed_next[s];
      end

      // A builder frame is aborted at the output only at its session's release, which clears
      // the wait below, so otherwise the advance always comes
      if (nsq_adv_valid && !nsq_adv_fp && nsq_adv_session == s[SID_W-1:0]) begin
        adv_wait_next[s] = 1'b0;
      end
      // A taken frame of a released session is dropped at its first beat or cut on the wire,
      // and then its advance never comes. Nor does that of a withdrawn frame.
      if (rel_mask[s] || (withdraw_adv && stream_session == s[SID_W-1:0])) begin
        adv_wait_next[s] = 1'b0;
      end
      if (take_fire && take_adv && take_session == s[SID_W-1:0]) begin
        adv_wait_next[s] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rtxq_head_reg  <= {RTXQ_AW{1'b0}};
      rtxq_tail_reg  <= {RTXQ_AW{1'b0}};
      rtxq_count_reg <= {(RTXQ_AW + 1) {1'b0}};
      rtxq_busy_reg  <= 1'b0;
      rtxq_dead_reg  <= {RTQ_DEPTH{1'b0}};
      rtxq_hint_reg  <= 1'b0;
      rtxq_afull_reg <= 1'b0;
      adv_wait_reg   <= {SESSIONS{1'b0}};
      rq_probe_reg   <= {SESSIONS{1'b0}};
      rq_keep_reg    <= {SESSIONS{1'b0}};
      rq_rst_reg     <= {SESSIONS{1'b0}};
      rq_syn_reg     <= {SESSIONS{1'b0}};
      rq_fin_reg     <= {SESSIONS{1'b0}};
      rq_ack_reg     <= {SESSIONS{1'b0}};
      last_rtx_reg   <= {SID_W{1'b0}};
      last_ctl_reg   <= {SID_W{1'b0}};
      last_ack_reg   <= {SID_W{1'b0}};
      pick_valid_reg <= 1'b0;
      pick_dead_reg  <= 1'b0;
      tail_reg       <= 1'b0;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        nsq_reg[s]     <= {SEQ_W{1'b0}};
        proj_reg[s]    <= {SEQ_W{1'b0}};
        owed_reg[s]    <= {OWED_W{1'b0}};
        fp_mark_reg[s] <= {OWED_W{1'b0}};
      end
    end else begin
      rtxq_head_reg  <= rtxq_head_next;
      rtxq_tail_reg  <= rtxq_tail_next;
      rtxq_count_reg <= rtxq_count_next;
      rtxq_busy_reg  <= rtxq_busy_next;
      rtxq_dead_reg  <= rtxq_dead_next;
      rtxq_hint_reg  <= rtxq_hint_next;
      rtxq_afull_reg <= rtxq_afull_next;
      adv_wait_reg   <= adv_wait_next;
      rq_probe_reg   <= rq_probe_next;
      rq_keep_reg    <= rq_keep_next;
      rq_rst_reg     <= rq_rst_next;
      rq_syn_reg     <= rq_syn_next;
      rq_fin_reg     <= rq_fin_next;
      rq_ack_reg     <= rq_ack_next;
      last_rtx_reg   <= last_rtx_next;
      last_ctl_reg   <= last_ctl_next;
      last_ack_reg   <= last_ack_next;
      pick_valid_reg <= pick_valid_next;
      pick_dead_reg  <= pick_dead_next;
      tail_reg       <= tail_next;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        nsq_reg[s]     <= nsq_next[s];
        proj_reg[s]    <= proj_next[s];
        owed_reg[s]    <= owed_next[s];
        fp_mark_reg[s] <= fp_mark_next[s];
      end
    end
  end

  // Datapath registers, qualified by the control state above
  always @(posedge clk) begin
    pick_type_reg    <= pick_type_next;
    pick_session_reg <= pick_session_next;
    pick_seq_reg     <= pick_seq_next;
    tail_count_reg   <= tail_count_next;
    tail_session_reg <= tail_session_next;
  end

  // Builder hold
  // While an ACK that may reveal a loss is on its way to the execute output, no builder
  // frame but a retransmission is offered, and a taken one keeps its first beat, so that
  // its resend finds the frame unstarted and displaces it.
  wire bhold;
  wire bld_valid;
  wire bld_held = bhold && bf_kind != TXK_RTX;
  wire bld_lead_ok;

  assign bf_valid = bld_valid && !bld_held;

  // A first beat that leads is presented in the cycle after the take, and an ACK preview then
  // may start the hold, so no frame that the hold stops leads in the cycle before a preview
  assign bf_lead_ok = bld_lead_ok && !(rxa_look && bf_kind != TXK_RTX);
  assign bf_withdraw = withdraw;

  otoe_tx_hold #(
      .SESSIONS(SESSIONS)
  ) u_hold (
      .clk             (clk),
      .rst             (rst),
      .rxa_look        (rxa_look),
      .rxa_look_session(rxa_look_session),
      .rxa_valid       (rxa_valid),
      .rxa_ack         (rxa_ack),
      .rxa_doff        (rxa_doff),
      .rxa_pure        (rxa_pure),
      .rxa_ended       (rxa_ended),
      .rxa_end         (rxa_end),
      .rx_port_last    (rx_port_last),
      .ex_out_valid    (ex_out_valid),
      .ex_out_session  (ex_out_session),
      .ex_out_rec_wr   (ex_out_rec_wr),
      .ex_out_rec      (ex_out_rec),
      .bld_offer       ((bld_valid && bf_kind != TXK_RTX) || first_wait),
      .bld_start       (first_fire),
      .bhold           (bhold)
  );

  otoe_tx_tbucket #(
      .SESSIONS(SESSIONS)
  ) u_tbucket (
      .clk            (clk),
      .rst            (rst),
      .scfg_valid     (scfg_valid),
      .scfg_session   (scfg_session),
      .scfg_period    (scfg_data[SCFG_TB_PERIOD+:16]),
      .scfg_burst     (scfg_data[SCFG_TB_BURST+:8]),
      .tb_take_valid  (tb_take_valid),
      .tb_take_session(tb_take_session),
      .tb_give_valid  (tb_give_valid),
      .tb_give_session(tb_give_session),
      .tb_ok          (tb_ok)
  );

  otoe_tx_builder #(
      .SESSIONS(SESSIONS)
  ) u_builder (
      .clk           (clk),
      .rst           (rst),
      .cfg_port_mac  (cfg_port_mac),
      .cfg_port_ip   (cfg_port_ip),
      .cfg_vlan_en   (cfg_vlan_en),
      .cfg_vlan_id   (cfg_vlan_id),
      .cfg_vlan_pcp  (cfg_vlan_pcp),
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .scfg_data     (scfg_data[SCFG_FRAME_EN-1:0]),
      .hs_wr_valid   (hs_wr_valid),
      .hs_wr_session (hs_wr_session),
      .hs_wr_data    (hs_wr_data),
      .ts_now        (ts_now),
      .sess_busy     (sess_busy),
      .srel_valid    (srel_valid),
      .srel_session  (srel_session),
      .pick_valid    (bpick_valid),
      .pick_type     (bpick_type),
      .pick_session  (bpick_session),
      .pick_seq      (bpick_seq),
      .pick_dead     (bpick_dead),
      .pick_accept   (pick_accept),
      .rtx_wait      (rtx_wait),
      .hold          (bhold),
      .slot_yield    (slot_yield),
      .park_valid    (park_valid),
      .park_session  (park_session),
      .slot_valid    (slot_valid),
      .slot_session  (slot_session),
      .slot_nsq      (nsq_reg[slot_session]),
      .slot_quiet    (fp_wait[slot_session]),
      .take_fire     (take_fire),
      .take_session  (take_session),
      .take_adv      (take_adv),
      .take_adv_len  (take_adv_len),
      .last_fire     (last_fire),
      .bf_drop       (bf_drop),
      .hb_valid      (hb_valid),
      .hb_ready      (hb_ready),
      .hb_session    (hb_session),
      .hb_len        (hb_len),
      .stream_active (stream_active),
      .stream_session(stream_session),
      .stream_count  (stream_count),
      .first_wait    (first_wait),
      .first_fire    (first_fire),
      .withdraw      (withdraw),
      .withdraw_adv  (withdraw_adv),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (rr_req_ready),
      .rr_req_session(rr_req_session),
      .rr_req_seq    (rr_req_seq),
      .rr_rsp_valid  (rr_rsp_valid),
      .rr_rsp_found  (rr_rsp_found),
      .rr_rsp_seq    (rr_rsp_seq),
      .rr_rsp_len    (rr_rsp_len),
      .rr_rsp_sum    (rr_rsp_sum),
      .rr_data_valid (rr_data_valid),
      .rr_data_ready (rr_data_ready),
      .rr_data       (rr_data),
      .rr_data_last  (rr_data_last),
      .rr_stale      (rr_stale || seg_skip_reg),
      .rr_abort      (rr_abort),
      .hm_ready      (hm_ready),
      .hm_len        (hm_len),
      .hm_sum        (hm_sum),
      .hm_raw        (hm_raw),
      .hd_valid      (hd_valid),
      .hd_ready      (hd_ready),
      .hd_data       (hd_data),
      .bf_valid      (bld_valid),
      .bf_take       (bf_take),
      .bf_kind       (bf_kind),
      .bf_raw        (bf_raw),
      .bf_session    (bf_session),
      .bf_seq        (bf_seq),
      .bf_len        (bf_len),
      .bf_rel        (bf_rel),
      .bf_ack        (bf_ack),
      .bf_win        (bf_win),
      .bf_pure       (bf_pure),
      .bf_tsval      (bf_tsval),
      .bf_tsecr      (bf_tsecr),
      .bf_fin        (bf_fin),
      .bf_store      (bf_store),
      .bf_pay_off    (bf_pay_off),
      .bf_lead_ok    (bld_lead_ok),
      .bf_lead_data  (bf_lead_data),
      .bf_lead       (bf_lead),
      .bf_beat_valid (bf_beat_valid),
      .bf_beat_ready (bf_beat_ready),
      .bf_beat_data  (bf_beat_data),
      .bf_beat_keep  (bf_beat_keep),
      .bf_beat_last  (bf_beat_last)
  );

endmodule
