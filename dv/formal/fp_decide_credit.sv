// Send credit proof harness for otoe_fp_decide
// The pipeline is abstracted: the credit mirrors, template lengths and cell counts are free, and
// the releases return only bytes still reserved, as outcomes, dropped frames and failed SENDs do.
module fp_decide_credit (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_trig_valid,
    input logic [1:0] s_trig_session,
    input logic [1:0] s_trig_template,
    input logic [3:0] tpl_valid,
    input logic [31:0] tpl_len,
    input logic slots_full,
    input logic [3:0] mir_est,
    input logic [4*17-1:0] mir_credit,
    input logic [4*16-1:0] mir_mss,
    input logic [3:0] mir_cwnd_lim,
    input logic [3:0] tb_ok,
    input logic [4:0] cells_avail,
    input logic [4*5-1:0] cells_room,
    input logic hr_valid,
    input logic [1:0] hr_session,
    input logic [15:0] hr_len,
    input logic rel_valid,
    input logic [1:0] rel_session,
    input logic [15:0] rel_len,
    input logic drop_valid,
    input logic [1:0] drop_session,
    input logic [7:0] drop_len,
    input logic hrel_valid,
    input logic [1:0] hrel_session,
    input logic [15:0] hrel_len,
    input logic [1:0] watch
);

  localparam int SESSIONS = 4;
  localparam int CREDIT_W = 17;

  logic trig_ok;
  logic [3:0] trig_reason;
  logic trig_accept;
  logic [7:0] trig_len;
  logic host_grant;
  logic [3:0] host_reason;
  logic first_cycle = 1'b1;

  otoe_fp_decide #(
      .SESSIONS (4),
      .CELLS    (16),
      .TEMPLATES(4)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .s_trig_valid   (s_trig_valid),
      .s_trig_session (s_trig_session),
      .s_trig_template(s_trig_template),
      .tpl_valid      (tpl_valid),
      .tpl_len        (tpl_len),
      .slots_full     (slots_full),
      .mir_est        (mir_est),
      .mir_credit     (mir_credit),
      .mir_mss        (mir_mss),
      .mir_cwnd_lim   (mir_cwnd_lim),
      .tb_ok          (tb_ok),
      .cells_avail    (cells_avail),
      .cells_room     (cells_room),
      .hr_valid       (hr_valid),
      .hr_session     (hr_session),
      .hr_len         (hr_len),
      .rel_valid      (rel_valid),
      .rel_session    (rel_session),
      .rel_len        (rel_len),
      .drop_valid     (drop_valid),
      .drop_session   (drop_session),
      .drop_len       (drop_len),
      .hrel_valid     (hrel_valid),
      .hrel_session   (hrel_session),
      .hrel_len       (hrel_len),
      .trig_ok        (trig_ok),
      .trig_reason    (trig_reason),
      .trig_accept    (trig_accept),
      .trig_len       (trig_len),
      .host_grant     (host_grant),
      .host_reason    (host_reason)
  );

  // One session, chosen by the solver and fixed, has its granted bytes counted outside the
  // design. As in the design, a grant is added to the count a cycle after it is made.
  logic [1:0] watch_reg;
  logic [CREDIT_W+1:0] after_rel;
  logic [CREDIT_W+1:0] after_drop;
  logic [CREDIT_W+1:0] after_hrel;
  logic [CREDIT_W:0] taken;
  logic [CREDIT_W:0] rel_here;
  logic [CREDIT_W:0] drop_here;
  logic [CREDIT_W:0] hrel_here;
  logic [CREDIT_W:0] booked;
  logic [CREDIT_W:0] fresh;
  logic [CREDIT_W:0] outstanding;

  always_comb begin
    taken = '0;
    rel_here = (rel_valid && rel_session == watch) ? rel_len : '0;
    drop_here = (drop_valid && drop_session == watch) ? drop_len : '0;
    hrel_here = (hrel_valid && hrel_session == watch) ? hrel_len : '0;
    after_rel = {1'b0, outstanding} - {1'b0, rel_here};
    after_drop = after_rel - {1'b0, drop_here};
    after_hrel = after_drop - {1'b0, hrel_here};
    if (trig_accept && s_trig_session == watch) taken += trig_len;
    if (host_grant && hr_session == watch) taken += hr_len;
    outstanding = booked + fresh;
  end

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    watch_reg   <= watch;
    if (rst) begin
      booked <= '0;
      fresh  <= '0;
    end else begin
      booked <= after_hrel[CREDIT_W:0];
      fresh  <= taken;
    end
  end

  // Releases return reserved bytes only
  always_comb begin
    if (first_cycle) assume (rst);
    if (!first_cycle) assume (watch == watch_reg);
    if (!rst) assume (!after_rel[CREDIT_W+1] && !after_drop[CREDIT_W+1] && !after_hrel[CREDIT_W+1]);
  end

  // The design's count of the session
  logic [CREDIT_W-1:0] counted;
  logic [CREDIT_W-1:0] counted_fresh;

  always_comb begin
    counted = dut.reserved_reg[watch*CREDIT_W+:CREDIT_W];
    counted_fresh = (dut.add_valid_reg && dut.add_session_reg == watch) ? dut.add_len_reg : '0;
  end

  // Credit left after a grant of the session
  logic [CREDIT_W+1:0] trig_left;
  logic [CREDIT_W+1:0] host_left;

  always_comb begin
    trig_left = {2'b0, mir_credit[watch*CREDIT_W+:CREDIT_W]} - {1'b0, booked} - {1'b0, fresh} - trig_len;
    host_left = {2'b0, mir_credit[watch*CREDIT_W+:CREDIT_W]} - {1'b0, booked} - {1'b0, fresh} - hr_len;
  end

  always_comb begin
    if (!first_cycle && !rst) begin
      // A grant fits the credit the pipeline published, after every byte already reserved
      if (trig_accept && s_trig_session == watch) assert (!trig_left[CREDIT_W+1]);
      if (host_grant && hr_session == watch) assert (!host_left[CREDIT_W+1]);

      // Every reservation is counted once and returned once
      assert ({1'b0, counted} == booked);
      assert ({1'b0, counted_fresh} == fresh);
      assert (!outstanding[CREDIT_W]);
    end
  end

endmodule
