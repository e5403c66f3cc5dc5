// Output stage assertions
module otoe_tx_out_chk #(
    parameter int SID_W = 6,
    // Builder frames take their sequence number from the next-sequence table
    parameter bit SEQ_FROM_TABLE = 1
) (
    input wire        clk,
    input wire        rst,
    input wire [63:0] m_axis_tx_tdata,
    input wire [ 7:0] m_axis_tx_tkeep,
    input wire        m_axis_tx_tvalid,
    input wire        m_axis_tx_tready,
    input wire        m_axis_tx_tlast,
    input wire        m_axis_tx_tuser,
    input wire        bf_valid,
    input wire        bf_take,
    input wire        bf_lead,
    input wire        bf_beat_valid,
    input wire        bf_beat_ready,
    input wire        fp_valid,
    input wire        fp_accept,
    input wire        fp_take,
    input wire        push,
    input wire        txo_valid,
    input wire        txo_ready,
    input wire [ 2:0] txq_count_reg,
    input wire        cw_start_valid,
    input wire        cw_word_valid,
    input wire        cw_end_valid,
    input wire        cw_push_a,
    input wire        cw_push_b,
    input wire [ 2:0] cwq_count_reg,
    input wire        word_pend,
    input wire        flush_pend,
    input wire        end_pend,
    input wire        end_held,
    input wire        cut_on,
    input wire [SID_W-1:0] bf_session,
    input wire [ 2:0] bf_kind,
    input wire        bf_raw,
    input wire [SID_W-1:0] fp_session,
    input wire        fp_end,
    input wire        fp_end_commit,
    input wire [SID_W-1:0] fp_wire_session,
    input wire [31:0] fp_wire_seq,
    input wire [31:0] fp_wire_ack,
    input wire [15:0] fp_wire_len,
    input wire [31:0] fp_wire_tsval,
    input wire        out_fp,
    input wire [ 6:0] w_pay_off,
    input wire [ 2:0] txe_kind,
    input wire [31:0] txe_seq,
    input wire [31:0] txe_tsval,
    input wire [ 3:0] bbeat,
    input wire        bf_load,
    input wire        fix_start,
    input wire        fix_on,
    input wire [31:0] bf_ack,
    input wire        bf_pure,
    input wire        drop_now,
    input wire        bf_drop,
    input wire        srel_valid,
    input wire [SID_W-1:0] srel_session,
    input wire [31:0] txe_ack
);

  localparam logic [2:0] TXK_SYN = 3'd3;
  localparam logic [2:0] TXK_RTX = 3'd6;
  localparam logic [2:0] TXK_RST = 3'd7;
  localparam int CSUM_BEAT = 6;
  localparam logic [6:0] PAY_OFF_TS = 7'd66;
  localparam logic [6:0] PAY_OFF_VLAN_TS = 7'd70;
  // Stages from the first-beat load to the checksum difference: refreshed fields, the two
  // 32-bit differences, their sum and the fold
  localparam int DELTA_STAGES = 5;

  // A taken builder frame until its first beat loads, and the fast-path frames that pass it
  logic waiting;
  logic [SID_W-1:0] wait_session;
  logic [2:0] wait_kind;
  logic wait_raw;
  logic passed;
  logic pass_commit;
  logic [31:0] pass_end;
  logic [31:0] pass_tsval;
  logic expect_fix;
  logic wire_pass_commit;
  logic wire_passed;
  logic [31:0] wire_pass_end;
  logic [31:0] wire_pass_tsval;
  int load_age;

  // Pure ACK of the waiting frame and whether a committed frame of its session passed it
  logic wait_pure;
  logic [31:0] wait_ack;
  logic ack_passed;
  logic expect_drop;
  logic wait_dead;
  logic dead_now;
  logic [31:0] wire_ack;
  logic wire_pure;
  logic dropping;

  wire first_load = waiting && bf_beat_valid && bf_beat_ready;
  wire pass_now = waiting && fp_end && fp_wire_session == wait_session;
  wire mac_xfer = m_axis_tx_tvalid && m_axis_tx_tready;

  always_comb begin
    dead_now = wait_dead || (srel_valid && srel_session == wait_session);
    expect_drop = dead_now || (wait_pure && (ack_passed || (pass_now && fp_end_commit)));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ack_passed <= 1'b0;
      dropping   <= 1'b0;
      wait_dead  <= 1'b0;
    end else begin
      if (pass_now && fp_end_commit) ack_passed <= 1'b1;
      if (first_load) begin
        wire_ack  <= wait_ack;
        wire_pure <= wait_pure;
        dropping  <= drop_now;
      end
      if (bf_lead) begin
        wire_ack  <= bf_ack;
        wire_pure <= bf_pure;
      end
      if (bf_drop) dropping <= 1'b0;
      if (waiting && srel_valid && srel_session == wait_session) wait_dead <= 1'b1;
      if (bf_take) begin
        wait_dead  <= 1'b0;
        ack_passed <= 1'b0;
        wait_pure  <= bf_pure;
        wait_ack   <= bf_ack;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting    <= 1'b0;
      passed     <= 1'b0;
      expect_fix <= 1'b0;
      load_age   <= 0;
    end else begin
      if (pass_now) begin
        passed     <= 1'b1;
        pass_tsval <= fp_wire_tsval;
        if (fp_end_commit) begin
          pass_commit <= 1'b1;
          pass_end    <= fp_wire_seq + 32'(fp_wire_len);
        end
      end
      if (first_load) begin
        waiting          <= 1'b0;
        expect_fix       <= !wait_raw && wait_kind != TXK_SYN && (wait_kind != TXK_RST || passed || pass_now);
        wire_passed      <= passed || pass_now;
        wire_pass_commit <= pass_commit || (pass_now && fp_end_commit);
        wire_pass_end    <= pass_now && fp_end_commit ? fp_wire_seq + 32'(fp_wire_len) : pass_end;
        wire_pass_tsval  <= pass_now ? fp_wire_tsval : pass_tsval;
        load_age         <= 0;
      end else if (bf_lead) begin
        expect_fix       <= !bf_raw && bf_kind != TXK_SYN && bf_kind != TXK_RST;
        wire_passed      <= 1'b0;
        wire_pass_commit <= 1'b0;
        load_age         <= 0;
      end else if (load_age < 100) begin
        load_age <= load_age + 1;
      end
      if (bf_take) begin
        waiting      <= !bf_lead;
        passed       <= 1'b0;
        pass_commit  <= 1'b0;
        wait_session <= bf_session;
        wait_kind    <= bf_kind;
        wait_raw     <= bf_raw;
      end
    end
  end

  // A held beat and its tlast and tuser never change
  property p_tx_stable;
    @(posedge clk) disable iff (rst)
    m_axis_tx_tvalid && !m_axis_tx_tready |=>
        m_axis_tx_tvalid && $stable(
        m_axis_tx_tdata
    ) && $stable(
        m_axis_tx_tkeep
    ) && $stable(
        m_axis_tx_tlast
    ) && $stable(
        m_axis_tx_tuser
    );
  endproperty
  a_tx_stable :
  assert property (p_tx_stable);

  // The builder never underruns a started frame. A taken frame's first beat may wait for the
  // builder hold or a resend.
  a_bf_no_underrun :
  assert property (@(posedge clk) disable iff (rst) bf_beat_ready && !waiting |-> bf_beat_valid);

  // Choices
  a_bf_take :
  assert property (@(posedge clk) disable iff (rst) bf_take |-> bf_valid && !fp_valid && !fp_accept);
  a_fp_take :
  assert property (@(posedge clk) disable iff (rst) fp_take |-> fp_valid);
  a_bf_lead :
  assert property (@(posedge clk) disable iff (rst) bf_lead |-> bf_take && !bf_raw);

  // Outcome FIFO never overflows
  a_txq_room :
  assert property (@(posedge clk) disable iff (rst)
      push |-> txq_count_reg < 3'd4 || (txo_valid && txo_ready));

  // One cell-write event a cycle
  a_cw_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {cw_start_valid, cw_word_valid, cw_end_valid}
  ));

  // Cell-write FIFO never overflows
  a_cwq_room :
  assert property (@(posedge clk) disable iff (rst)
      {1'b0, cwq_count_reg} + {3'd0, cw_push_a} + {3'd0, cw_push_b} <= 4'd4 + {3'd0, cwq_count_reg != 3'd0});

  // Hold and refresh: every builder frame but a SYN, a raw frame or an RST that no fast-path
  // frame passed is refreshed at its first beat, and one that a fast-path frame of its session passed leaves with a sequence number
  // and TSval no older than those of the frames that passed it (a retransmission keeps its
  // sequence number)
  a_refresh_all :
  assert property (@(posedge clk) disable iff (rst) fix_start |=> fix_on == $past(expect_fix));
  a_refresh_seq :
  assert property (@(posedge clk) disable iff (rst)
      SEQ_FROM_TABLE && push && !out_fp && wire_pass_commit && txe_kind != TXK_RTX && txe_kind != TXK_SYN |->
      txe_seq - wire_pass_end < 32'h8000_0000);
  a_refresh_tsval :
  assert property (@(posedge clk) disable iff (rst)
      push && !out_fp && wire_passed && txe_kind != TXK_SYN && (w_pay_off == PAY_OFF_TS || w_pay_off == PAY_OFF_VLAN_TS) |->
      txe_tsval - wire_pass_tsval < 32'h8000_0000);

  // A pure ACK is dropped exactly when a committed frame of its session passed it, and any taken
  // frame is dropped when its session was released before its first beat loaded, or in that
  // beat's cycle. A dropped frame ends without a frame end, and a pure ACK that is not dropped
  // leaves with an ACK number no older than the one it was taken with.
  a_drop_iff_same :
  assert property (@(posedge clk) disable iff (rst) first_load |-> drop_now == expect_drop);
  a_drop_only_first :
  assert property (@(posedge clk) disable iff (rst) drop_now |-> first_load);
  a_drop_silent :
  assert property (@(posedge clk) disable iff (rst) dropping |-> !bf_load);
  a_drop_end :
  assert property (@(posedge clk) disable iff (rst) bf_drop |-> dropping || drop_now);
  a_pure_ack_fresh :
  assert property (@(posedge clk) disable iff (rst)
      push && !out_fp && wire_pure |-> txe_ack - wire_ack < 32'h8000_0000);

  // A builder frame on the wire at its session's release presents its next new beat with tlast
  // and tuser, unless it is the release's RST or a raw frame, or its last beat is already shown
  logic bwire;
  logic [SID_W-1:0] bwire_session;
  logic bwire_exempt;
  logic cut_due;
  logic mac_held;
  wire mac_fresh = m_axis_tx_tvalid && !mac_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      bwire    <= 1'b0;
      cut_due  <= 1'b0;
      mac_held <= 1'b0;
    end else begin
      mac_held <= m_axis_tx_tvalid && !m_axis_tx_tready;
      if (first_load && !drop_now) begin
        bwire         <= 1'b1;
        bwire_session <= wait_session;
        bwire_exempt  <= wait_raw || wait_kind == TXK_RST;
      end else if (bf_lead) begin
        bwire         <= 1'b1;
        bwire_session <= bf_session;
        bwire_exempt  <= bf_raw || bf_kind == TXK_RST;
      end else if (mac_xfer && m_axis_tx_tlast && !out_fp) begin
        bwire <= 1'b0;
      end
      if (bwire && !bwire_exempt && srel_valid && srel_session == bwire_session &&
          !(m_axis_tx_tvalid && m_axis_tx_tlast && !out_fp))
        cut_due <= 1'b1;
      else if (mac_fresh && !out_fp)
        cut_due <= 1'b0;
    end
  end

  a_rel_cut :
  assert property (@(posedge clk) disable iff (rst)
      cut_due && mac_fresh && !out_fp |-> m_axis_tx_tlast && m_axis_tx_tuser);

  // A SYN never goes ahead of a queued fast-path frame of its own session
  a_syn_after_fp :
  assert property (@(posedge clk) disable iff (rst)
      first_load && wait_kind == TXK_SYN |-> !(fp_valid && fp_session == wait_session));

  // The checksum difference of a refreshed header is ready before the checksum beat loads
  a_csum_delta_ready :
  assert property (@(posedge clk) disable iff (rst)
      bf_load && fix_on && bbeat == 4'(CSUM_BEAT) |-> load_age >= DELTA_STAGES - 1);

  // Words, tails and ends of frames never meet in one cycle
  a_cw_sources :
  assert property (@(posedge clk) disable iff (rst) $onehot0({word_pend, flush_pend, end_pend}));

  // A cut frame's held cell-write end leaves in the cycle the builder lets go of the frame, and
  // no later frame's start goes ahead of it
  a_end_held_out :
  assert property (@(posedge clk) disable iff (rst)
      end_held && !cut_on |-> !(word_pend || flush_pend || end_pend));
  a_end_held_first :
  assert property (@(posedge clk) disable iff (rst) end_held |-> !cw_push_b);

endmodule
