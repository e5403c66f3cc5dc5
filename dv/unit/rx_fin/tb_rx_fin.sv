// Peer-closed records of rx deliver: after the FIN segment's data, and for a FIN
// without payload whose verdict comes before, with or after the frame's end, also
// while the frame queue is full, what RX_RING_DROP counts, the entry counts that
// order host events behind the records, and the late-FIN limit with its hold
module tb_rx_fin;

`include "otoe_defs.vh"

  localparam int SESSIONS = 8;
  localparam int SID_W = $clog2(SESSIONS);
  localparam int TEMPLATES = 256;
  localparam logic [1:0] PFD_TCP = 2'd1;
  localparam logic [1:0] PFD_RAW = 2'd2;
  localparam int FRAME_QUEUE = 32;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic pb_frame_start = 1'b0;
  logic pbw_valid = 1'b0;
  logic [63:0] pbw_data = '0;
  logic [7:0] pbw_keep = '0;
  logic pfd_valid = 1'b0;
  logic [1:0] pfd_kind = '0;
  logic [SID_W-1:0] pfd_session = '0;
  logic [LEN_W-1:0] pfd_len = '0;
  logic pfd_stored;
  logic rxv_valid = 1'b0;
  logic [SID_W-1:0] rxv_session = '0;
  logic [RXV_W-1:0] rxv_data = '0;
  logic rxr_valid;
  logic [63:0] rxr_data;
  logic rxr_last;
  logic [CNT_RXD_W-1:0] cnt_rxd;
  logic [ORD_W-1:0] entries_in;
  logic [ORD_W-1:0] entries_done;
  logic fin_hold;
  logic rxr_ready = 1'b1;

  otoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES),
      .BUF_ROWS (64)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (!rst),
      .pb_frame_start(pb_frame_start),
      .pbw_valid     (pbw_valid),
      .pbw_data      (pbw_data),
      .pbw_keep      (pbw_keep),
      .pfd_valid     (pfd_valid),
      .pfd_kind      (pfd_kind),
      .pfd_session   (pfd_session),
      .pfd_len       (pfd_len),
      .pfd_stored    (pfd_stored),
      .rxv_valid     (rxv_valid),
      .rxv_session   (rxv_session),
      .rxv_data      (rxv_data),
      .scfg_valid    (1'b0),
      .scfg_session  ('0),
      .scfg_data     ('0),
      .td_valid      (1'b0),
      .td_template   ('0),
      .td_data       ('0),
      .rxr_valid     (rxr_valid),
      .rxr_ready     (rxr_ready),
      .rxr_data      (rxr_data),
      .rxr_last      (rxr_last),
      .entries_in    (entries_in),
      .entries_done  (entries_done),
      .cnt_rxd       (cnt_rxd),
      .fin_hold      (fin_hold)
  );

  // Every word the engine writes, in order
  logic [64:0] words[$];
  always @(posedge clk) begin
    if (!rst && rxr_valid && rxr_ready) words.push_back({rxr_last, rxr_data});
  end

  logic last_stored = 1'b0;
  always @(posedge clk) begin
    if (pfd_valid) last_stored <= pfd_stored;
  end

  int ring_drops = 0;
  always @(posedge clk) begin
    if (!rst && cnt_rxd[CNT_RXD_RING_DROP]) ring_drops++;
  end

  int errors = 0;
  int checks = 0;
  logic [RX_TAG_W-1:0] tag = '0;

  task automatic frame(logic [SID_W-1:0] session, int len, logic [1:0] kind = PFD_TCP);
    @(negedge clk);
    pb_frame_start = 1'b1;
    @(negedge clk);
    pb_frame_start = 1'b0;
    for (int w = 0; w < (len + 7) / 8; w++) begin
      pbw_valid = 1'b1;
      pbw_data = {8{8'(w + 1)}};
      pbw_keep = 8'hFF;
      @(negedge clk);
    end
    pbw_valid = 1'b0;
    pfd_valid = 1'b1;
    pfd_kind = kind;
    pfd_session = session;
    pfd_len = LEN_W'(len);
    @(negedge clk);
    pfd_valid = 1'b0;
  endtask

  // FIN without payload whose verdict comes in the frame-end cycle
  task automatic frame_with_fin(logic [SID_W-1:0] session, logic [RX_TAG_W-1:0] frame_tag);
    @(negedge clk);
    pb_frame_start = 1'b1;
    @(negedge clk);
    pb_frame_start = 1'b0;
    pfd_valid = 1'b1;
    pfd_kind = PFD_TCP;
    pfd_session = session;
    pfd_len = '0;
    rxv_valid = 1'b1;
    rxv_session = session;
    rxv_data = '0;
    rxv_data[RXV_TAG+:RX_TAG_W] = frame_tag;
    rxv_data[RXV_FIN] = 1'b1;
    @(negedge clk);
    pfd_valid = 1'b0;
    rxv_valid = 1'b0;
  endtask

  task automatic verdict(logic [SID_W-1:0] session, logic [RX_TAG_W-1:0] frame_tag, int len, bit fin);
    @(negedge clk);
    rxv_valid = 1'b1;
    rxv_session = session;
    rxv_data = '0;
    rxv_data[RXV_DELIVER] = (len != 0);
    rxv_data[RXV_LEN+:LEN_W] = LEN_W'(len);
    rxv_data[RXV_TAG+:RX_TAG_W] = frame_tag;
    rxv_data[RXV_FIN] = fin;
    @(negedge clk);
    rxv_valid = 1'b0;
  endtask

  task automatic expect_header(string what, logic [7:0] rtype, logic [7:0] code,
                               logic [SID_W-1:0] session, int len);
    logic [64:0] w;
    checks++;
    if (words.size() == 0) begin
      errors++;
      $display("ERROR %s: no record", what);
      return;
    end
    w = words.pop_front();
    if (w[7:0] !== rtype || w[31:24] !== code || w[23:16] !== 8'(session) || w[47:32] !== 16'(len)) begin
      errors++;
      $display("ERROR %s: header %h", what, w[63:0]);
    end
    for (int i = 0; i < (len + 7) / 8; i++) begin
      if (words.size() != 0) void'(words.pop_front());
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    // FIN with 20 bytes of data: the MESSAGE record first, then the event
    frame(3, 20);
    verdict(3, tag, 20, 1);
    tag++;
    repeat (40) @(negedge clk);
    expect_header("data of the FIN segment", RQ_REC_MSG, 8'd0, 3, 20);
    expect_header("peer closed after data", RQ_REC_EVENT, 8'd6, 3, 0);

    // FIN without payload, verdict before the frame's end
    verdict(5, tag, 0, 1);
    frame(5, 0);
    tag++;
    repeat (20) @(negedge clk);
    expect_header("peer closed, early verdict", RQ_REC_EVENT, 8'd6, 5, 0);

    // FIN without payload, verdict after the frame's end
    frame(6, 0);
    verdict(6, tag, 0, 1);
    tag++;
    repeat (20) @(negedge clk);
    expect_header("peer closed, late verdict", RQ_REC_EVENT, 8'd6, 6, 0);

    // Data of another session ahead of a late FIN keeps its place
    frame(1, 16);
    frame(2, 0);
    verdict(2, tag + 3'd1, 0, 1);
    verdict(1, tag, 16, 0);
    tag += 3'd2;
    repeat (40) @(negedge clk);
    expect_header("data queued before the FIN", RQ_REC_MSG, 8'd0, 1, 16);
    expect_header("peer closed behind it", RQ_REC_EVENT, 8'd6, 2, 0);

    // A pure ACK writes nothing
    frame(4, 0);
    verdict(4, tag, 0, 0);
    tag++;
    repeat (20) @(negedge clk);
    checks++;
    if (words.size() != 0) begin
      errors++;
      $display("ERROR pure ACK: %0d words written", words.size());
    end

    // RX_RING_DROP so far: nothing, as no record was refused by the ring
    checks++;
    if (ring_drops != 0) begin
      errors++;
      $display("ERROR ring drops: %0d counted for FINs, ACKs and delivered data", ring_drops);
    end

    // Frame queue full behind a stalled ring. Two FINs without payload whose verdicts
    // come late both keep their peer-closed records. A raw frame that finds no room
    // counts in RX_RING_DROP, a segment refused for want of room does not.
    rxr_ready = 1'b0;
    for (int i = 0; i < FRAME_QUEUE; i++) begin
      frame(1, 8);
      verdict(1, tag, 8, 0);
      tag++;
    end
    frame(2, 0);
    verdict(2, tag, 0, 1);
    tag++;
    frame(3, 0);
    verdict(3, tag, 0, 1);
    tag++;
    verdict(6, tag, 0, 1);
    frame(6, 0);
    tag++;
    frame_with_fin(7, tag);
    tag++;
    frame(4, 30, PFD_RAW);
    tag++;
    frame(5, 8);
    checks++;
    if (last_stored !== 1'b0) begin
      errors++;
      $display("ERROR full queue: segment stored");
    end
    tag++;
    repeat (20) @(negedge clk);

    // Entries so far: five before the stall, the 32 frames and the four FINs. None of
    // those behind the stall is done while the ring takes nothing.
    checks++;
    if (entries_in != ORD_W'(41) || entries_done != ORD_W'(5)) begin
      errors++;
      $display("ERROR entry counts at the stall: %0d in, %0d done, expected 41 and 5",
               entries_in, entries_done);
    end
    rxr_ready = 1'b1;
    repeat (FRAME_QUEUE * 12 + 100) @(negedge clk);
    checks++;
    if (entries_in != ORD_W'(41) || entries_done != ORD_W'(41)) begin
      errors++;
      $display("ERROR entry counts after the stall: %0d in, %0d done, expected 41", entries_in,
               entries_done);
    end
    for (int i = 0; i < FRAME_QUEUE; i++) begin
      expect_header("data queued before the FINs", RQ_REC_MSG, 8'd0, 1, 8);
    end
    expect_header("first late FIN at a full queue", RQ_REC_EVENT, 8'd6, 2, 0);
    expect_header("second late FIN at a full queue", RQ_REC_EVENT, 8'd6, 3, 0);
    expect_header("FIN with an early verdict at a full queue", RQ_REC_EVENT, 8'd6, 6, 0);
    expect_header("FIN with its verdict at a full queue", RQ_REC_EVENT, 8'd6, 7, 0);
    checks++;
    if (words.size() != 0) begin
      errors++;
      $display("ERROR full queue: %0d words left over", words.size());
    end
    checks++;
    if (ring_drops != 1) begin
      errors++;
      $display("ERROR ring drops: %0d counted, expected the one raw frame", ring_drops);
    end

    // Late-FIN limit. Behind a stalled ring, every session's FIN waits as a late FIN
    // and the hold goes up with the last of them. The pipeline may already have taken
    // one FIN per receive tag by then, session 0's FIN of a new connection among them,
    // and each of those still gets its record, in order.
    begin
      int base_in;
      logic [SID_W-1:0] late_order[$];
      base_in = int'(entries_in);
      rxr_ready = 1'b0;
      for (int i = 0; i < FRAME_QUEUE; i++) begin
        frame(1, 8);
        verdict(1, tag, 8, 0);
        tag++;
      end
      for (int s = 0; s < SESSIONS; s++) begin
        checks++;
        if (fin_hold !== 1'b0) begin
          errors++;
          $display("ERROR late-FIN hold up with %0d late FINs", s);
        end
        frame(SID_W'(s), 0);
        verdict(SID_W'(s), tag, 0, 1);
        late_order.push_back(SID_W'(s));
        tag++;
      end
      @(negedge clk);
      checks++;
      if (fin_hold !== 1'b1) begin
        errors++;
        $display("ERROR late-FIN hold down with %0d late FINs", SESSIONS);
      end
      for (int i = 0; i < 7; i++) begin
        frame(SID_W'((i * 3) % SESSIONS), 0);
        verdict(SID_W'((i * 3) % SESSIONS), tag, 0, 1);
        late_order.push_back(SID_W'((i * 3) % SESSIONS));
        tag++;
      end
      repeat (20) @(negedge clk);
      checks++;
      if (int'(ORD_W'(entries_in - ORD_W'(base_in))) != FRAME_QUEUE + SESSIONS + 7) begin
        errors++;
        $display("ERROR late-FIN limit: %0d entries in, expected %0d",
                 ORD_W'(entries_in - ORD_W'(base_in)), FRAME_QUEUE + SESSIONS + 7);
      end
      rxr_ready = 1'b1;
      repeat (FRAME_QUEUE * 12 + 200) @(negedge clk);
      checks++;
      if (fin_hold !== 1'b0) begin
        errors++;
        $display("ERROR late-FIN hold still up after the ring took every record");
      end
      for (int i = 0; i < FRAME_QUEUE; i++) begin
        expect_header("data queued before the late FINs", RQ_REC_MSG, 8'd0, 1, 8);
      end
      foreach (late_order[i]) begin
        expect_header($sformatf("late FIN %0d of %0d", i + 1, late_order.size()), RQ_REC_EVENT,
                      8'd6, late_order[i], 0);
      end
      checks++;
      if (words.size() != 0) begin
        errors++;
        $display("ERROR late-FIN limit: %0d words left over", words.size());
      end
    end

    if (errors == 0) $display("PASS rx_fin: %0d checks", checks);
    else $display("FAIL rx_fin: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
