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
    input wire [15:0] bf_win,
    input wire        bf_pure,
    input wire        drop_now,
    input wire        bf_drop,
    input wire        srel_valid,
    input wire [SID_W-1:0] srel_session,
    input wire [31:0] txe_ack
);

  localparam logic [2:0] TXK_SYN = 3'd3;
  localparam logic [2:0] TXK_RTX = 3'd6;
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

  // Window of each fast-path frame as it leaves, by byte position, and what the committed
  // frames that passed the waiting frame carried
  int mac_byte;
  logic [15:0] fp_win;
  logic [15:0] win_now;
  logic wait_pure;
  logic [31:0] wait_ack;
  logic [15:0] wait_win;
  logic ack_passed;
  logic [31:0] ack_pass_ack;
  logic [15:0] ack_pass_win;
  logic expect_drop;
  logic wait_dead;
  logic dead_now;
  logic wire_ack_passed;
  logic [31:0] wire_ack_pass;
  logic wire_pure;
  logic dropping;
  int win_off;

  wire first_load = waiting && bf_beat_valid && bf_beat_ready;
  wire pass_now = waiting && fp_end && fp_wire_session == wait_session;
  wire mac_xfer = m_axis_tx_tvalid && m_axis_tx_tready;

  always_comb begin
    win_off = (w_pay_off == 7'd58 || w_pay_off == 7'd70) ? 52 : 48;
    win_now = fp_win;
    for (int b = 0; b < 8; b++) begin
      if (mac_xfer && out_fp && mac_byte + b == win_off) win_now[15:8] = m_axis_tx_tdata[b*8+:8];
      if (mac_xfer && out_fp && mac_byte + b == win_off + 1) win_now[7:0] = m_axis_tx_tdata[b*8+:8];
    end
    dead_now = wait_dead || (srel_valid && srel_session == wait_session);
    expect_drop = dead_now || (wait_pure && (ack_passed || (pass_now && fp_end_commit)) &&
        ((pass_now && fp_end_commit) ? (fp_wire_ack == wait_ack && win_now == wait_win) :
                                       (ack_pass_ack == wait_ack && ack_pass_win == wait_win)));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mac_byte   <= 0;
      ack_passed <= 1'b0;
      dropping   <= 1'b0;
      wait_dead  <= 1'b0;
    end else begin
      if (mac_xfer) mac_byte <= m_axis_tx_tlast ? 0 : mac_byte + 8;
      fp_win <= win_now;
      if (pass_now && fp_end_commit) begin
        ack_passed   <= 1'b1;
        ack_pass_ack <= fp_wire_ack;
        ack_pass_win <= win_now;
      end
      if (first_load) begin
        wire_ack_passed <= ack_passed || (pass_now && fp_end_commit);
        wire_ack_pass   <= (pass_now && fp_end_commit) ? fp_wire_ack : ack_pass_ack;
        wire_pure       <= wait_pure;
        dropping        <= drop_now;
      end
      if (bf_drop) dropping <= 1'b0;
      if (waiting && srel_valid && srel_session == wait_session) wait_dead <= 1'b1;
      if (bf_take) begin
        wait_dead  <= 1'b0;
        ack_passed <= 1'b0;
        wait_pure  <= bf_pure;
        wait_ack   <= bf_ack;
        wait_win   <= bf_win;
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
        expect_fix       <= (passed || pass_now) && !wait_raw && wait_kind != TXK_SYN;
        wire_passed      <= passed || pass_now;
        wire_pass_commit <= pass_commit || (pass_now && fp_end_commit);
        wire_pass_end    <= pass_now && fp_end_commit ? fp_wire_seq + 32'(fp_wire_len) : pass_end;
        wire_pass_tsval  <= pass_now ? fp_wire_tsval : pass_tsval;
        load_age         <= 0;
      end else if (load_age < 100) begin
        load_age <= load_age + 1;
      end
      if (bf_take) begin
        waiting      <= 1'b1;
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

  // The builder never underruns a started frame
  a_bf_no_underrun :
  assert property (@(posedge clk) disable iff (rst) bf_beat_ready |-> bf_beat_valid);

  // Choices
  a_bf_take :
  assert property (@(posedge clk) disable iff (rst) bf_take |-> bf_valid && !fp_valid && !fp_accept);
  a_fp_take :
  assert property (@(posedge clk) disable iff (rst) fp_take |-> fp_valid);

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

  // Hold and refresh: a builder frame is refreshed exactly when a fast-path frame of its
  // session passed it, and then leaves with a sequence number and TSval no older than those
  // of the frames that passed it (a retransmission keeps its sequence number)
  a_refresh_iff_passed :
  assert property (@(posedge clk) disable iff (rst) fix_start |=> fix_on == $past(expect_fix));
  a_refresh_seq :
  assert property (@(posedge clk) disable iff (rst)
      SEQ_FROM_TABLE && push && !out_fp && wire_pass_commit && txe_kind != TXK_RTX && txe_kind != TXK_SYN |->
      txe_seq - wire_pass_end < 32'h8000_0000);
  a_refresh_tsval :
  assert property (@(posedge clk) disable iff (rst)
      push && !out_fp && wire_passed && txe_kind != TXK_SYN && (w_pay_off == PAY_OFF_TS || w_pay_off == PAY_OFF_VLAN_TS) |->
      txe_tsval - wire_pass_tsval < 32'h8000_0000);

  // A pure ACK is dropped exactly when a committed frame of its session that passed it carried
  // its ACK number and window, and any taken frame is dropped when its session was released
  // before its first beat loaded, or in that beat's cycle. A dropped frame ends without a frame
  // end, and one that is not dropped leaves with the ACK number of the last committed frame
  // that passed it.
  a_drop_iff_same :
  assert property (@(posedge clk) disable iff (rst) first_load |-> drop_now == expect_drop);
  a_drop_only_first :
  assert property (@(posedge clk) disable iff (rst) drop_now |-> first_load);
  a_drop_silent :
  assert property (@(posedge clk) disable iff (rst) dropping |-> !bf_load);
  a_drop_end :
  assert property (@(posedge clk) disable iff (rst) bf_drop |-> dropping || drop_now);
  a_refresh_ack :
  assert property (@(posedge clk) disable iff (rst)
      push && !out_fp && wire_pure && wire_ack_passed |-> txe_ack == wire_ack_pass);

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

endmodule
