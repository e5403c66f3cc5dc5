// rx deliver assertions, bound into otoe_rx_deliver
// The verdict pairing checks run only with VERDICT_CHECKS set, since a bind without
// the ports from verdict_en on leaves them undriven.
module otoe_rx_deliver_chk #(
    parameter int BUF_ROWS = 1024,
    parameter bit VERDICT_CHECKS = 1'b0,
    parameter int LATE_FINS = 64
) (
    clk,
    rst,
    rxr_valid,
    rxr_ready,
    rxr_data,
    rxr_last,
    rxv_valid,
    oq_count,
    fq_count,
    vq_count,
    used_rows,
    pbw_valid,
    pbw_keep,
    pfd_valid,
    ram_en,
    wr_en,
    data_issue,
    peek_issue,
    state,
    rows_init,
    pref,
    skip,
    rec_len,
    verdict_en,
    pfd_kind,
    pfd_tag,
    rxv_tag,
    vq_set,
    vq_set_slot,
    vq_put,
    vq_put_slot,
    vq_pop,
    vq_pop_slot,
    vq_valid,
    fin_push,
    fin_count
);

  localparam int ROW_AW = $clog2(BUF_ROWS);
  localparam int FQ_DEPTH = 32;
  localparam int TAGS = 8;
  localparam logic [1:0] PFD_TCP = 2'd1;
  localparam logic [2:0] D_IDLE = 3'd0;
  localparam logic [2:0] D_HDR = 3'd5;
  localparam logic [2:0] D_DATA = 3'd6;
  localparam logic [2:0] D_FIN = 3'd7;

  input logic clk;
  input logic rst;
  input logic rxr_valid;
  input logic rxr_ready;
  input logic [63:0] rxr_data;
  input logic rxr_last;
  input logic rxv_valid;
  input logic [4:0] oq_count;
  input logic [5:0] fq_count;
  input logic [5:0] vq_count;
  input logic [ROW_AW:0] used_rows;
  input logic pbw_valid;
  input logic [7:0] pbw_keep;
  input logic pfd_valid;
  input logic ram_en;
  input logic wr_en;
  input logic data_issue;
  input logic peek_issue;
  input logic [2:0] state;
  input logic rows_init;
  input logic pref;
  input logic [3:0] skip;
  input logic [15:0] rec_len;
  input logic verdict_en;
  input logic [1:0] pfd_kind;
  input logic [2:0] pfd_tag;
  input logic [2:0] rxv_tag;
  input logic vq_set;
  input logic [4:0] vq_set_slot;
  input logic vq_put;
  input logic [4:0] vq_put_slot;
  input logic vq_pop;
  input logic [4:0] vq_pop_slot;
  input logic [31:0] vq_valid;
  input logic fin_push;
  input logic [31:0] fin_count;

  // Failures are counted for the unit testbench's verdict and stop any other run
  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  logic [64:0] rxr_prev;

  always_ff @(posedge clk) begin
    rxr_prev <= {rxr_last, rxr_data};
  end

  a_rxr_hold :
  assert property (@(posedge clk) disable iff (rst)
      rxr_valid && !rxr_ready |=> rxr_valid && {rxr_last, rxr_data} == rxr_prev)
  else fail("rxr valid dropped or word changed before ready");

  a_queues_bound :
  assert property (@(posedge clk) disable iff (rst)
      fq_count <= FQ_DEPTH && oq_count <= TAGS && vq_count <= FQ_DEPTH)
  else
    fail($sformatf("frame or verdict queue overflow: %0d %0d %0d", fq_count, oq_count, vq_count));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (rst) used_rows <= BUF_ROWS)
  else fail("payload buffer overwritten");

  a_one_port :
  assert property (@(posedge clk) disable iff (rst) !(wr_en && (data_issue || peek_issue)))
  else fail("write and read in one cycle");

  a_ram_enable :
  assert property (@(posedge clk) disable iff (rst) ram_en == (wr_en || data_issue || peek_issue))
  else fail("RAM enable mismatch");

  // The record writer takes a frame only from a non-empty queue
  a_start_with_frame :
  assert property (@(posedge clk) disable iff (rst)
      state == D_IDLE && fq_count == 6'd0 |=> state == D_IDLE)
  else fail("record started with the frame queue empty");

  a_pfd_not_mid_word :
  assert property (@(posedge clk) disable iff (rst) pbw_valid |-> pbw_keep != 8'h00)
  else fail("empty word from rx parse");

  // Peer-closed record
  // It follows a finished record and is one header word of type SESSION EVENT, code 6
  a_fin_between_records :
  assert property (@(posedge clk) disable iff (rst) state == D_FIN |-> !rxr_valid || rxr_last)
  else fail("peer-closed record inside another record");

  a_fin_record :
  assert property (@(posedge clk) disable iff (rst)
      state == D_FIN && (!rxr_valid || rxr_ready) |=>
      state == D_IDLE && rxr_valid && rxr_last && rxr_data[7:0] == 8'd3 &&
      rxr_data[31:24] == 8'd6 && rxr_data[47:32] == 16'd0)
  else fail($sformatf("peer-closed record written as %h", rxr_data));

  // Row reads of a record
  logic [16:0] span_bytes;
  logic [12:0] rows_spanned;
  logic [12:0] rows_expected;
  logic [12:0] rows_issued;
  logic in_record;
  logic was_data;

  assign span_bytes = {13'd0, skip} + {1'b0, rec_len} + 17'd15;
  assign rows_spanned = span_bytes[16:4];
  assign in_record = (state == D_HDR) || (state == D_DATA);

  // The prefetch is issued in the cycle before the header, so it is taken from pref at the first
  // header cycle and only later reads are counted from data_issue
  always_ff @(posedge clk) begin
    if (rst) begin
      rows_expected <= '0;
      rows_issued <= '0;
      was_data <= 1'b0;
    end else begin
      was_data <= (state == D_DATA);
      if (in_record && rows_init) begin
        rows_expected <= rows_spanned;
        rows_issued   <= 13'(pref) + 13'(data_issue);
      end else if (in_record) begin
        rows_issued <= rows_issued + 13'(data_issue);
      end
    end
  end

  a_record_rows :
  assert property (@(posedge clk) disable iff (rst)
      was_data && state != D_DATA |-> rows_issued == rows_expected)
  else fail($sformatf("record read %0d rows, spans %0d", rows_issued, rows_expected));

  // Verdict pairing
  // Each tag holds either a TCP descriptor waiting for its verdict or a verdict waiting
  // for its descriptor. A second one of the same kind on a tag means a verdict was lost
  // or came twice. outstanding is read by the testbench at the end of a run.
  logic [TAGS-1:0] frame_wait;
  logic [TAGS-1:0] verdict_wait;
  int unsigned outstanding;
  int unsigned verdicts_paired;

  always_comb begin
    outstanding = $countones(frame_wait) + $countones(verdict_wait);
  end

  always_ff @(posedge clk) begin
    logic [TAGS-1:0] fw;
    logic [TAGS-1:0] vw;
    if (rst) begin
      frame_wait <= '0;
      verdict_wait <= '0;
      verdicts_paired <= 0;
    end else if (VERDICT_CHECKS && verdict_en) begin
      fw = frame_wait;
      vw = verdict_wait;
      if (rxv_valid) begin
        if (fw[rxv_tag]) begin
          fw[rxv_tag] = 1'b0;
          verdicts_paired <= verdicts_paired + 1;
        end else if (vw[rxv_tag]) begin
          fail($sformatf("second verdict on tag %0d before its frame", rxv_tag));
        end else begin
          vw[rxv_tag] = 1'b1;
        end
      end
      if (pfd_valid && pfd_kind == PFD_TCP) begin
        if (fw[pfd_tag]) fail($sformatf("verdict of the last frame on tag %0d lost", pfd_tag));
        if (vw[pfd_tag]) begin
          vw[pfd_tag] = 1'b0;
          verdicts_paired <= verdicts_paired + 1;
        end else begin
          fw[pfd_tag] = 1'b1;
        end
      end else if (pfd_valid) begin
        if (fw[pfd_tag]) fail($sformatf("verdict of the last frame on tag %0d lost", pfd_tag));
        if (vw[pfd_tag]) fail($sformatf("verdict on tag %0d for a frame without event", pfd_tag));
      end
      frame_wait <= fw;
      verdict_wait <= vw;
    end
  end

  a_tags_agree :
  assert property (@(posedge clk) disable iff (rst)
      VERDICT_CHECKS && verdict_en |-> oq_count == 5'(outstanding))
  else fail($sformatf("%0d tags unpaired, checker has %0d", oq_count, outstanding));

  // A frame slot takes one verdict and gives it up once
  a_slot_once :
  assert property (@(posedge clk) disable iff (rst)
      VERDICT_CHECKS && verdict_en |-> !(vq_set && vq_valid[vq_set_slot]) && !(vq_put && vq_valid[vq_put_slot]) &&
      !(vq_set && vq_put && vq_set_slot == vq_put_slot) && !(vq_pop && !vq_valid[vq_pop_slot]))
  else fail("frame verdict slot written twice or read empty");

  a_slot_count :
  assert property (@(posedge clk) disable iff (rst)
      VERDICT_CHECKS && verdict_en |-> 32'(vq_count) == $countones(vq_valid))
  else fail("verdict count differs from the slots held");

  // The late-FIN queue never overflows
  a_late_fin_room :
  assert property (@(posedge clk) disable iff (rst)
      VERDICT_CHECKS && verdict_en && fin_push |-> fin_count < LATE_FINS)
  else fail("late FIN pushed into a full queue");

endmodule
