// Bound checker of otoe_host_dma
module otoe_host_dma_chk #(
    parameter SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire [63:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire        m_axi_wvalid,
    input wire        m_axi_wready,
    input wire [63:0] m_axi_wdata,
    input wire        m_axi_wlast,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 3:0] m_axi_arid,
    input wire [63:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,

    input wire                        hce_valid,
    input wire                        hce_ready,
    input wire [$clog2(SESSIONS)-1:0] hce_session,
    input wire [                50:0] hce_data,

    input wire        hr_valid,
    input wire [15:0] hr_len,

    input wire                        hr_grant,
    input wire [$clog2(SESSIONS)-1:0] hr_session,
    input wire                        hrel_valid,
    input wire [$clog2(SESSIONS)-1:0] hrel_session,
    input wire [                15:0] hrel_len,

    input wire                        hm_valid,
    input wire                        hm_ready,
    input wire [$clog2(SESSIONS)-1:0] hm_session,
    input wire [                15:0] hm_len,
    input wire [                15:0] hm_sum,
    input wire                        hm_raw,
    input wire                        hd_valid,
    input wire                        hd_ready,
    input wire                        hd_last,
    input wire [                 7:0] hd_keep,

    // Internal
    input wire       absorb,
    input wire       absorb_slot_ready,
    input wire       job_push,
    input wire       job_push_ready,
    input wire [8:0] store_credit,
    input wire [8:0] free_count,
    input wire       payload_beat,
    input wire       payload_ar_valid,
    input wire       fill_job_valid,
    input wire       staged,
    input wire       staged_push_ready,
    input wire       staged_cpl_ready,
    input wire       word_write,
    input wire       word_write_ready,
    input wire       stream_word,
    input wire       stream_last,
    input wire       stream_end,
    input wire       write_resp,
    input wire       write_resp_expected,

    // Host events against rx deliver's entries
    input wire [11:0] rxd_entries_in,
    input wire [11:0] rxd_entries_done,
    input wire        event_push,
    input wire        event_write
);

  // Nothing issued before init
  a_no_ar_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_axi_arvalid);
  a_no_aw_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_axi_awvalid && !m_axi_wvalid);

  // Bursts stay inside one 4 KiB page
  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + {2'b0, m_axi_arlen, 3'b0} + 13'd8) <= 13'd4096);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + {2'b0, m_axi_awlen, 3'b0} + 13'd8) <= 13'd4096);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_araddr[2:0] == 3'd0);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0);

  // A waiting payload burst goes first unless a ring burst already holds the channel
  a_ar_payload_first :
  assert property (@(posedge clk) disable iff (rst)
      payload_ar_valid && !$past(m_axi_arvalid && !m_axi_arready && (m_axi_arid == 4'd0))
      |-> m_axi_arvalid && (m_axi_arid == 4'd1));

  // Valid held and payload stable until ready
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_hce_hold :
  assert property (@(posedge clk) disable iff (rst)
      hce_valid && !hce_ready |=> hce_valid && $stable(
      hce_session
  ) && $stable(
      hce_data
  ));
  a_hm_hold :
  assert property (@(posedge clk) disable iff (rst) hm_valid && !hm_ready |=> hm_valid && $stable(
      hm_session
  ) && $stable(
      hm_len
  ) && $stable(
      hm_sum
  ) && $stable(
      hm_raw
  ));

  // Requests carry a length
  a_hr_len :
  assert property (@(posedge clk) disable iff (rst) hr_valid |-> hr_len != 16'd0);
  a_hm_len :
  assert property (@(posedge clk) disable iff (rst) hm_valid |-> hm_len != 16'd0);

  // No underrun once a message is taken
  reg in_message;
  always @(posedge clk) begin
    if (rst) begin
      in_message <= 1'b0;
    end else if (hm_valid && hm_ready) begin
      in_message <= 1'b1;
    end else if (hd_valid && hd_ready && hd_last) begin
      in_message <= 1'b0;
    end
  end
  a_no_underrun :
  assert property (@(posedge clk) disable iff (rst) in_message |-> hd_valid);
  a_no_offer_in_message :
  assert property (@(posedge clk) disable iff (rst) in_message |-> !hm_valid);
  a_hd_only_in_message :
  assert property (@(posedge clk) disable iff (rst) hd_valid |-> in_message);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      hd_valid |-> hd_keep[0] && ((hd_keep & (hd_keep + 8'd1)) == 8'd0));
  a_keep_full :
  assert property (@(posedge clk) disable iff (rst) hd_valid && !hd_last |-> hd_keep == 8'hFF);

  // Every grant ends exactly once, taken by the builder or handed back, in
  // the session's order and with its own length
  int granted[SESSIONS][$];
  reg grant_end_bad;

  always @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SESSIONS; s++) granted[s].delete();
      grant_end_bad <= 1'b0;
    end else begin
      grant_end_bad <= 1'b0;
      if (hrel_valid) begin
        if (granted[hrel_session].size() == 0 || granted[hrel_session][0] != int'(hrel_len)) begin
          grant_end_bad <= 1'b1;
        end else begin
          void'(granted[hrel_session].pop_front());
        end
      end
      if (hm_valid && hm_ready && !hm_raw) begin
        if (granted[hm_session].size() == 0 || granted[hm_session][0] != int'(hm_len)) begin
          grant_end_bad <= 1'b1;
        end else begin
          void'(granted[hm_session].pop_front());
        end
      end
      if (hr_valid && hr_grant) granted[hr_session].push_back(int'(hr_len));
    end
  end

  a_grant_ends_once :
  assert property (@(posedge clk) disable iff (rst) !grant_end_bad);

  // Store slots and queues never overflow
  a_absorb_slot :
  assert property (@(posedge clk) disable iff (rst) absorb |-> absorb_slot_ready);
  a_job_room :
  assert property (@(posedge clk) disable iff (rst) job_push |-> job_push_ready);
  a_store_credit :
  assert property (@(posedge clk) disable iff (rst) store_credit <= 9'd256);
  a_free_count :
  assert property (@(posedge clk) disable iff (rst) free_count <= 9'd256);

  // Payload and staging
  a_fill_job :
  assert property (@(posedge clk) disable iff (rst) payload_beat |-> fill_job_valid);
  a_staged_room :
  assert property (@(posedge clk) disable iff (rst)
      staged |-> staged_push_ready && staged_cpl_ready);
  a_word_write_room :
  assert property (@(posedge clk) disable iff (rst) word_write |-> word_write_ready);

  // Receive records end where their header says, and every response was expected
  a_stream_end :
  assert property (@(posedge clk) disable iff (rst) stream_word |-> stream_last == stream_end);
  a_write_resp :
  assert property (@(posedge clk) disable iff (rst) write_resp |-> write_resp_expected);

  // A host event is written only after every entry that rx deliver took in by its push
  // cycle is done. The checker keeps its own marks, in push order.
  int unsigned event_marks[$];
  reg event_push_prev;
  reg event_early;
  reg entries_behind;
  always @(posedge clk) begin
    if (rst) begin
      event_marks.delete();
      event_push_prev <= 1'b0;
      event_early <= 1'b0;
    end else begin
      event_push_prev <= event_push;
      event_early <= 1'b0;
      if (event_write) begin
        if (event_marks.size() == 0) begin
          event_early <= 1'b1;
        end else begin
          automatic logic [11:0] gap = 12'(event_marks.pop_front()) - rxd_entries_done;
          if (gap != 12'd0 && !gap[11]) event_early <= 1'b1;
        end
      end
      if (event_push_prev) event_marks.push_back(int'(rxd_entries_in));
    end
  end

  a_event_behind_entries :
  assert property (@(posedge clk) disable iff (rst) !event_early);

  // Entries in the delivery path never approach half the counters' range
  always @* entries_behind = 12'(rxd_entries_in - rxd_entries_done) < 12'd1024;
  a_entries_bound :
  assert property (@(posedge clk) disable iff (rst) entries_behind);

endmodule
