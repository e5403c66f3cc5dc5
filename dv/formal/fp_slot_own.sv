// Frame slot, outcome bound and dropped-frame bytes proof harness for otoe_fast_path
// The template store, its reader and the beat assembly are cut out, so template lengths, valid
// bits, descriptors, beats and the frame's last beat are free. Builder frames, mirrors,
// releases and the MAC are free inputs.
`include "otoe_defs.vh"

module fp_slot_own #(
    parameter int FOLLOW = 0,
    parameter int BOUND  = 255
) (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_trig_valid,
    input logic [1:0] s_trig_session,
    input logic [1:0] s_trig_template,
    input logic s_late_valid,
    input logic [3:0] s_late_tag,
    input logic [1:0] s_late_index,
    input logic [63:0] s_late_data,
    input logic s_decide_valid,
    input logic [3:0] s_decide_tag,
    input logic s_decide_commit,
    input logic m_axis_tx_tready,
    input logic cfg_vlan_en,
    input logic scfg_valid,
    input logic [1:0] scfg_session,
    input logic [SCFG_W-1:0] scfg_data,
    input logic hs_wr_valid,
    input logic [1:0] hs_wr_session,
    input logic [HS_W-1:0] hs_wr_data,
    input logic [TS_W-1:0] ts_now,
    input logic [3:0] mir_est,
    input logic [4*CREDIT_W-1:0] mir_credit,
    input logic [4*16-1:0] mir_mss,
    input logic [3:0] mir_cwnd_lim,
    input logic rel_valid,
    input logic [1:0] rel_session,
    input logic [LEN_W-1:0] rel_len,
    input logic srel_valid,
    input logic [1:0] srel_session,
    input logic [3:0] tb_ok,
    input logic [4:0] cells_avail,
    input logic [4*5-1:0] cells_room,
    input logic hr_valid,
    input logic [1:0] hr_session,
    input logic [LEN_W-1:0] hr_len,
    input logic hrel_valid,
    input logic [1:0] hrel_session,
    input logic [LEN_W-1:0] hrel_len,
    input logic [SEQ_W-1:0] nsq_rd_seq,
    input logic bf_valid,
    input logic [TXK_W-1:0] bf_kind,
    input logic bf_raw,
    input logic [1:0] bf_session,
    input logic [SEQ_W-1:0] bf_seq,
    input logic [LEN_W-1:0] bf_len,
    input logic [LEN_W-1:0] bf_rel,
    input logic [SEQ_W-1:0] bf_ack,
    input logic bf_pure,
    input logic [TS_W-1:0] bf_tsval,
    input logic bf_fin,
    input logic bf_store,
    input logic [6:0] bf_pay_off,
    input logic bf_lead_ok,
    input logic [63:0] bf_lead_data,
    input logic bf_beat_valid,
    input logic [63:0] bf_beat_data,
    input logic [7:0] bf_beat_keep,
    input logic bf_beat_last,
    input logic txo_ready,
    input logic pick
);

  localparam int SESSIONS = 4;
  localparam int SID_W = 2;
  localparam int CCNT_W = 5;

  logic s_trig_accept;
  logic [3:0] s_trig_reason;
  logic [3:0] s_trig_tag;
  logic m_outcome_valid;
  logic [3:0] m_outcome_tag;
  logic [3:0] m_outcome_status;
  logic [31:0] m_outcome_seq;
  logic [SID_W-1:0] m_outcome_session;
  logic rsv_rel_valid;
  logic [SID_W-1:0] rsv_rel_session;
  logic [LEN_W-1:0] rsv_rel_len;
  logic first_cycle = 1'b1;

  otoe_fast_path #(
      .SESSIONS (SESSIONS),
      .CELLS    (16),
      .TEMPLATES(4)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_trig_valid     (s_trig_valid),
      .s_trig_session   (s_trig_session),
      .s_trig_template  (s_trig_template),
      .s_trig_accept    (s_trig_accept),
      .s_trig_reason    (s_trig_reason),
      .s_trig_tag       (s_trig_tag),
      .s_late_valid     (s_late_valid),
      .s_late_tag       (s_late_tag),
      .s_late_index     (s_late_index),
      .s_late_data      (s_late_data),
      .s_decide_valid   (s_decide_valid),
      .s_decide_tag     (s_decide_tag),
      .s_decide_commit  (s_decide_commit),
      .m_outcome_valid  (m_outcome_valid),
      .m_outcome_tag    (m_outcome_tag),
      .m_outcome_status (m_outcome_status),
      .m_outcome_seq    (m_outcome_seq),
      .m_outcome_session(m_outcome_session),
      .m_axis_tx_tdata  (),
      .m_axis_tx_tkeep  (),
      .m_axis_tx_tvalid (),
      .m_axis_tx_tready (m_axis_tx_tready),
      .m_axis_tx_tlast  (),
      .m_axis_tx_tuser  (),
      .cfg_port_mac     (48'h0),
      .cfg_port_ip      (32'h0),
      .cfg_vlan_en      (cfg_vlan_en),
      .cfg_vlan_id      (12'h0),
      .cfg_vlan_pcp     (3'h0),
      .scfg_valid       (scfg_valid),
      .scfg_session     (scfg_session),
      .scfg_data        (scfg_data),
      .tw_valid         (1'b0),
      .tw_template      (2'd0),
      .tw_word          (2'd0),
      .tw_data          ('0),
      .td_valid         (1'b0),
      .td_template      (2'd0),
      .td_data          ('0),
      .tpl_busy         (),
      .hs_wr_valid      (hs_wr_valid),
      .hs_wr_session    (hs_wr_session),
      .hs_wr_data       (hs_wr_data),
      .ts_now           (ts_now),
      .mir_est          (mir_est),
      .mir_credit       (mir_credit),
      .mir_mss          (mir_mss),
      .mir_cwnd_lim     (mir_cwnd_lim),
      .rel_valid        (rel_valid),
      .rel_session      (rel_session),
      .rel_len          (rel_len),
      .srel_valid       (srel_valid),
      .srel_session     (srel_session),
      .tb_ok            (tb_ok),
      .tb_take_valid    (),
      .tb_take_session  (),
      .sess_busy        (),
      .cells_avail      (cells_avail),
      .cells_room       (cells_room),
      .rsv_valid        (),
      .rsv_session      (),
      .rsv_len          (),
      .rsv_rel_valid    (rsv_rel_valid),
      .rsv_rel_session  (rsv_rel_session),
      .rsv_rel_len      (rsv_rel_len),
      .hr_valid         (hr_valid),
      .hr_session       (hr_session),
      .hr_len           (hr_len),
      .hr_grant         (),
      .hr_reason        (),
      .hrel_valid       (hrel_valid),
      .hrel_session     (hrel_session),
      .hrel_len         (hrel_len),
      .nsq_rd_session   (),
      .nsq_rd_seq       (nsq_rd_seq),
      .nsq_adv_valid    (),
      .nsq_adv_session  (),
      .nsq_adv_len      (),
      .nsq_adv_fp       (),
      .proj_adj_valid   (),
      .proj_adj_sub     (),
      .proj_adj_session (),
      .proj_adj_len     (),
      .bf_valid         (bf_valid),
      .bf_take          (),
      .bf_kind          (bf_kind),
      .bf_raw           (bf_raw),
      .bf_session       (bf_session),
      .bf_seq           (bf_seq),
      .bf_len           (bf_len),
      .bf_rel           (bf_rel),
      .bf_ack           (bf_ack),
      .bf_pure          (bf_pure),
      .bf_tsval         (bf_tsval),
      .bf_fin           (bf_fin),
      .bf_store         (bf_store),
      .bf_pay_off       (bf_pay_off),
      .bf_lead_ok       (bf_lead_ok),
      .bf_lead_data     (bf_lead_data),
      .bf_lead          (),
      .bf_beat_valid    (bf_beat_valid),
      .bf_beat_ready    (),
      .bf_beat_data     (bf_beat_data),
      .bf_beat_keep     (bf_beat_keep),
      .bf_beat_last     (bf_beat_last),
      .bf_drop          (),
      .bf_withdraw      (1'b0),
      .tx_end           (),
      .cw_start_valid   (),
      .cw_start_session (),
      .cw_start_seq     (),
      .cw_start_len     (),
      .cw_word_valid    (),
      .cw_word_data     (),
      .cw_end_valid     (),
      .cw_end_commit    (),
      .cw_end_sum       (),
      .txo_valid        (),
      .txo_ready        (txo_ready),
      .txo_session      (),
      .txo_data         (),
      .cnt_fp           ()
  );

  // Template lengths are 1 to 128 bytes, as a valid descriptor must be, so a frame has at most
  // 25 beats (70 header bytes and 128 payload bytes). The last beat is left free from beat 1 to
  // beat 24, which also allows frames shorter than the real ones.
  always_comb begin
    if (first_cycle) assume (rst);
    for (int t = 0; t < 4; t++) begin
      assume (dut.tpl_len[t*8+:8] != 8'd0 && dut.tpl_len[t*8+:8] <= 8'd128);
    end
    if (dut.beat_reg == 5'd0) assume (!dut.beat_last);
    if (dut.beat_reg >= 5'd24) assume (dut.beat_last);
  end

  // Shadow of the two slots
  logic [1:0] own;
  logic [2:0] own_gen[2];
  logic [SID_W-1:0] own_session[2];
  logic [7:0] own_len[2];
  logic [1:0] unsent;
  logic accept_slot;
  logic outcome_slot;

  assign accept_slot  = s_trig_tag[0];
  assign outcome_slot = m_outcome_tag[0];

  logic accepted_q;
  logic accepted_slot_q;
  logic outcome_q;
  logic outcome_slot_q;
  logic [1:0] sent_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    accepted_q <= !rst && s_trig_accept;
    accepted_slot_q <= accept_slot;
    outcome_q <= !rst && m_outcome_valid;
    outcome_slot_q <= outcome_slot;
    sent_q <= own & ~unsent;
    if (rst) begin
      own <= 2'b00;
      own_gen[0] <= 3'd0;
      own_gen[1] <= 3'd0;
    end else begin
      if (m_outcome_valid) own[outcome_slot] <= 1'b0;
      if (s_trig_accept) begin
        own[accept_slot] <= 1'b1;
        own_gen[accept_slot] <= s_trig_tag[3:1];
        own_session[accept_slot] <= s_trig_session;
        own_len[accept_slot] <= dut.trig_len;
      end
    end
  end

  // Slot phases
  localparam logic [2:0] PH_QUEUED = 3'd0;
  localparam logic [2:0] PH_TAKEN = 3'd1;
  localparam logic [2:0] PH_LOAD = 3'd2;
  localparam logic [2:0] PH_DRAIN = 3'd3;
  localparam logic [2:0] PH_DONE = 3'd4;
  localparam logic [1:0] FEED_FP = 2'd1;
  localparam logic [1:0] FEED_BF = 2'd2;
  localparam logic [1:0] FEED_DROP = 2'd3;

  // Output stage state
  logic [1:0] tx_feed;
  logic tx_out_valid;
  logic tx_out_fp;
  logic tx_out_last;
  logic tx_out_fresh;

  assign tx_feed      = dut.u_tx_out.feed_reg;
  assign tx_out_valid = dut.u_tx_out.out_valid_reg;
  assign tx_out_fp    = dut.u_tx_out.out_fp_reg;
  assign tx_out_last  = dut.u_tx_out.out_last_reg;
  assign tx_out_fresh = dut.u_tx_out.out_fresh_reg;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      unsent[k] = own[k] && dut.phase_reg[k] != PH_LOAD && dut.phase_reg[k] != PH_DRAIN;
    end
  end

  // With FOLLOW set, one accepted trigger, chosen by the solver, is followed to its outcome.
  // Its age counts the cycles in which the MAC is ready and the output stage neither feeds nor
  // holds a beat of a builder frame.
  logic tracking;
  logic tracked_slot;
  logic [2:0] tracked_gen;
  logic [7:0] age;
  logic port_ours;
  logic tracked_out;

  assign port_ours = m_axis_tx_tready && tx_feed != FEED_BF && tx_feed != FEED_DROP &&
      !(tx_out_valid && !tx_out_fp);
  assign tracked_out = tracking && m_outcome_valid && m_outcome_tag == {tracked_gen, tracked_slot};

  always_ff @(posedge clk) begin
    if (rst || FOLLOW == 0) begin
      tracking <= 1'b0;
      age <= '0;
    end else if (tracking) begin
      if (tracked_out) tracking <= 1'b0;
      if (port_ours && age != 8'hff) age <= age + 8'd1;
    end else if (s_trig_accept && pick) begin
      tracking <= 1'b1;
      tracked_slot <= accept_slot;
      tracked_gen <= s_trig_tag[3:1];
      age <= '0;
    end
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // The followed trigger's outcome comes within the bound
      if (tracking) begin
        assert (own[tracked_slot] && own_gen[tracked_slot] == tracked_gen);
        assert (age < BOUND);
      end

      // Lemmas that bound the age by the work left ahead of the followed frame: its own beats,
      // and before it starts the frame of the other slot
      if (tracking) begin
        case (dut.phase_reg[tracked_slot])
          PH_QUEUED: begin
            if (own[!tracked_slot] && dut.phase_reg[!tracked_slot] == PH_LOAD) begin
              assert (age <= {3'd0, dut.beat_reg});
            end else if (own[!tracked_slot] && dut.phase_reg[!tracked_slot] == PH_TAKEN) begin
              assert (age == 8'd0);
            end else if (own[!tracked_slot] && dut.phase_reg[!tracked_slot] == PH_QUEUED &&
                         dut.order_reg != tracked_slot) begin
              assert (age == 8'd0);
            end else begin
              assert (age <= 8'd26);
            end
          end
          PH_TAKEN: assert (age <= 8'd26);
          PH_LOAD:  assert (age <= 8'd26 + {3'd0, dut.beat_reg});
          default:  assert (age < BOUND);
        endcase
      end

      // A trigger takes only a free slot, and an outcome ends the frame that holds its slot
      if (s_trig_accept) assert (!own[accept_slot]);
      if (m_outcome_valid) begin
        assert (own[outcome_slot]);
        assert (m_outcome_tag[3:1] == own_gen[outcome_slot]);
        assert (m_outcome_session == own_session[outcome_slot]);
      end
      assert (dut.occ_reg == own);
      for (int k = 0; k < 2; k++) begin
        if (own[k]) begin
          assert (dut.gen_reg[k] == own_gen[k]);
          assert (dut.sess_reg[k] == own_session[k]);
          assert (dut.len_reg[k] == own_len[k]);
        end
      end
      // Lemmas that tie the slot phases to the frame being loaded and the output register
      for (int k = 0; k < 2; k++) begin
        if (own[k]) assert (dut.phase_reg[k] <= PH_DONE);
        if (own[k] && (dut.phase_reg[k] == PH_TAKEN || dut.phase_reg[k] == PH_LOAD)) begin
          assert (dut.act_valid_reg && dut.act_slot_reg == k);
        end
        if (own[k] && dut.phase_reg[k] == PH_DRAIN) begin
          assert (dut.wire_slot_reg == k);
          assert (tx_out_valid && tx_out_fp);
          assert (tx_out_last || (tx_out_fresh && dut.fp_or_last));
        end
        if (own[k] && dut.phase_reg[k] == PH_LOAD) begin
          assert (dut.wire_slot_reg == k);
          assert (dut.beat_reg != 5'd0);
          assert (tx_out_valid && tx_out_fp && !tx_out_last);
        end
        if (own[k] && dut.phase_reg[k] == PH_TAKEN) assert (dut.beat_reg == 5'd0);
      end
      assert (dut.act_valid_reg == (tx_feed == FEED_FP));
      if (dut.act_valid_reg) begin
        assert (own[dut.act_slot_reg]);
        assert (dut.phase_reg[dut.act_slot_reg] == PH_TAKEN ||
                dut.phase_reg[dut.act_slot_reg] == PH_LOAD);
        assert (dut.hdr_ok_reg);
        assert (dut.beat_reg <= 5'd24);
      end
      if (tx_out_valid && tx_out_fp) begin
        assert (own[dut.wire_slot_reg]);
        assert (dut.phase_reg[dut.wire_slot_reg] == PH_LOAD ||
                dut.phase_reg[dut.wire_slot_reg] == PH_DRAIN);
      end
      if (dut.fp_take) assert (dut.fp_valid);
      if (accepted_q) begin
        assert (dut.u_decide.add_valid_reg);
        assert (dut.u_decide.add_session_reg == own_session[accepted_slot_q]);
        assert (dut.u_decide.add_len_reg == {8'd0, own_len[accepted_slot_q]});
      end

      // An unsent frame hands its bytes back with its outcome, and a sent one leaves them to
      // the pipeline
      if (rsv_rel_valid) begin
        assert (m_outcome_valid && unsent[outcome_slot]);
        assert (rsv_rel_session == own_session[outcome_slot]);
        assert (rsv_rel_len == {8'd0, own_len[outcome_slot]});
      end
      if (m_outcome_valid && unsent[outcome_slot]) assert (rsv_rel_valid);
      for (int k = 0; k < 2; k++) begin
        if (sent_q[k] && own[k] && !(accepted_q && accepted_slot_q == k)) assert (!unsent[k]);
      end
      assert (dut.u_decide.drop_valid == rsv_rel_valid);
      if (rsv_rel_valid) begin
        assert (dut.u_decide.drop_session == own_session[outcome_slot]);
        assert (dut.u_decide.drop_len == own_len[outcome_slot]);
      end
    end
  end

  // Reach: both slots held, a frame dropped before it started and one committed and sent,
  // a slot taken again in the cycle after its outcome, and the followed trigger's outcome
  always_comb begin
    if (!first_cycle && !rst) begin
      cover (own == 2'b11);
      cover (rsv_rel_valid);
      cover (m_outcome_valid && !unsent[outcome_slot] && m_outcome_status == OUT_COMMITTED);
      cover (s_trig_accept && outcome_q && outcome_slot_q == accept_slot);
      if (FOLLOW != 0) cover (tracked_out);
    end
  end

endmodule
