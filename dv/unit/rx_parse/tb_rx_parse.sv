// Receive path unit testbench: rx parse and rx deliver against scapy-built cases
module tb_rx_parse;

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SESSIONS = 64;
  localparam int TEMPLATES = 256;
  localparam int SID_W = $clog2(SESSIONS);
  localparam int TPL_W = $clog2(TEMPLATES);
  localparam int MAX_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_done = 1'b0;

  always #1 clk = ~clk;

  // MAC receive
  logic [63:0] rx_tdata = '0;
  logic [7:0] rx_tkeep = '0;
  logic rx_tvalid = 1'b0;
  logic rx_tready;
  logic rx_tlast = 1'b0;
  logic rx_tuser = 1'b0;

  // Configuration
  logic [47:0] cfg_port_mac = '0;
  logic [31:0] cfg_port_ip = '0;
  logic cfg_vlan_en = 1'b0;
  logic [11:0] cfg_vlan_id = '0;
  logic scfg_valid = 1'b0;
  logic [SID_W-1:0] scfg_session = '0;
  logic [SCFG_W-1:0] scfg_data = '0;
  logic td_valid = 1'b0;
  logic [TPL_W-1:0] td_template = '0;
  logic [TDESC_W-1:0] td_data = '0;

  // Pipeline stand-in
  logic rxe_valid;
  logic rxe_ready = 1'b0;
  logic [SID_W-1:0] rxe_session;
  logic [RXE_W-1:0] rxe_data;
  logic rxd_valid;
  logic [SID_W-1:0] rxd_session;
  logic rxv_valid = 1'b0;
  logic [SID_W-1:0] rxv_session = '0;
  logic [RXV_W-1:0] rxv_data = '0;

  // Between the two units
  logic pb_frame_start;
  logic pbw_valid;
  logic [63:0] pbw_data;
  logic [7:0] pbw_keep;
  logic pfd_valid;
  logic [1:0] pfd_kind;
  logic [SID_W-1:0] pfd_session;
  logic [LEN_W-1:0] pfd_len;
  logic pfd_stored;

  // Records and counters
  logic rxr_valid;
  logic rxr_ready = 1'b0;
  logic [63:0] rxr_data;
  logic rxr_last;
  logic [CNT_RXP_W-1:0] cnt_rxp;
  logic evq_drop;
  logic [CNT_RXD_W-1:0] cnt_rxd;

  otoe_rx_parse #(
      .SESSIONS(SESSIONS)
  ) u_parse (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .s_axis_rx_tdata (rx_tdata),
      .s_axis_rx_tkeep (rx_tkeep),
      .s_axis_rx_tvalid(rx_tvalid),
      .s_axis_rx_tready(rx_tready),
      .s_axis_rx_tlast (rx_tlast),
      .s_axis_rx_tuser (rx_tuser),
      .cfg_port_mac    (cfg_port_mac),
      .cfg_port_ip     (cfg_port_ip),
      .cfg_vlan_en     (cfg_vlan_en),
      .cfg_vlan_id     (cfg_vlan_id),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_data       (scfg_data),
      .rxe_valid       (rxe_valid),
      .rxe_ready       (rxe_ready),
      .rxe_session     (rxe_session),
      .rxe_data        (rxe_data),
      .rxd_valid       (rxd_valid),
      .rxd_session     (rxd_session),
      .pb_frame_start  (pb_frame_start),
      .pbw_valid       (pbw_valid),
      .pbw_data        (pbw_data),
      .pbw_keep        (pbw_keep),
      .pfd_valid       (pfd_valid),
      .pfd_kind        (pfd_kind),
      .pfd_session     (pfd_session),
      .pfd_len         (pfd_len),
      .pfd_stored      (pfd_stored),
      .cnt_rxp         (cnt_rxp),
      .evq_drop        (evq_drop)
  );

  otoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES)
  ) u_deliver (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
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
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .scfg_data     (scfg_data),
      .td_valid      (td_valid),
      .td_template   (td_template),
      .td_data       (td_data),
      .rxr_valid     (rxr_valid),
      .rxr_ready     (rxr_ready),
      .rxr_data      (rxr_data),
      .rxr_last      (rxr_last),
      .cnt_rxd       (cnt_rxd),
      .fin_hold      ()
  );

  // ---------------------------------------------------------------------------
  // Case files
  typedef struct {int unsigned w[30];} event_t;
  localparam int EV_FRAME = 27;

  typedef struct {
    int unsigned  rtype;
    int unsigned  flags;
    int unsigned  sid;
    int unsigned  len;
    byte unsigned data[$];
  } record_t;

  string stim_lines[$];
  event_t exp_events[$];
  record_t exp_records[$];
  int unsigned exp_counts[string];
  string counter_names[10] = '{
      "FRAMES",
      "BAD_FCS",
      "BAD_IPCSUM",
      "BAD_TCPCSUM",
      "MALFORMED",
      "TO_HOST",
      "PAY_FULL",
      "SEGMENTS",
      "MESSAGES",
      "RING_DROP"
  };
  int unsigned got_counts[string];

  string case_name;
  string case_path;
  int errors = 0;
  longint unsigned cycle = 0;
  int sink_mode = 2;
  int gap_cycles = 0;
  int idle_pct = 0;
  int hold_cycles = 0;

  // Pipeline-like ready (+pipe_ready): low for runs of one to three cycles with
  // a high cycle between them, so that no offer waits more than three cycles,
  // as behind the session table's same-session hold
  bit pipe_ready = 0;
  int pipe_low = 0;
  int evq_drops = 0;
  int evq_peak = 0;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic int hex_byte(string text, int index);
    string two;
    two = text.substr(2 * index, 2 * index + 1);
    return two.atohex();
  endfunction

  task automatic read_files();
    int fd;
    string line;
    fd = $fopen({case_path, ".stim"}, "r");
    if (fd == 0) begin
      error({"cannot open ", case_path, ".stim"});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() > 0 && line[0] != "#") stim_lines.push_back(line);
    end
    $fclose(fd);
    fd = $fopen({case_path, ".exp"}, "r");
    if (fd == 0) begin
      error({"cannot open ", case_path, ".exp"});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line[0] == "E") begin
        event_t ev;
        int n;
        n = $sscanf(
            line,
            "E %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            ev.w[0],
            ev.w[1],
            ev.w[2],
            ev.w[3],
            ev.w[4],
            ev.w[5],
            ev.w[6],
            ev.w[7],
            ev.w[8],
            ev.w[9],
            ev.w[10],
            ev.w[11],
            ev.w[12],
            ev.w[13],
            ev.w[14],
            ev.w[15],
            ev.w[16],
            ev.w[17],
            ev.w[18],
            ev.w[19],
            ev.w[20],
            ev.w[21],
            ev.w[22],
            ev.w[23],
            ev.w[24],
            ev.w[25],
            ev.w[26],
            ev.w[27]
        );
        if (n != 28) error($sformatf("unparsed event line (%0d fields): %s", n, line));
        exp_events.push_back(ev);
      end else if (line[0] == "R") begin
        record_t rec;
        string hex;
        int n;
        n = $sscanf(line, "R %h %h %h %h %s", rec.rtype, rec.flags, rec.sid, rec.len, hex);
        if (n != 5) error({"unparsed record line: ", line});
        if (hex != "-") begin
          for (int i = 0; i < hex.len() / 2; i++) rec.data.push_back(byte'(hex_byte(hex, i)));
        end
        if (rec.data.size() != rec.len) error({"record length mismatch in line: ", line});
        exp_records.push_back(rec);
      end else if (line[0] == "C") begin
        string name;
        int unsigned value;
        if ($sscanf(line, "C %s %h", name, value) != 2) error({"unparsed counter line: ", line});
        exp_counts[name] = value;
      end else begin
        error({"unknown expected-result line: ", line});
      end
    end
    $fclose(fd);
    foreach (counter_names[i]) begin
      got_counts[counter_names[i]] = 0;
      if (!exp_counts.exists(counter_names[i])) error({"no expected count for ", counter_names[i]});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frames sent, numbered from reset as rx parse tags them
  longint unsigned frame_end_cycle[int];
  string frame_layout[int];
  int frame_bytes[int];
  int frames_sent = 0;

  function automatic string layout_of(string hex);
    int eth_len;
    int ip_len;
    int tcp_at;
    int tcp_len;
    string tagging;
    eth_len = (hex_byte(hex, 12) == 8'h81 && hex_byte(hex, 13) == 8'h00) ? 18 : 14;
    ip_len  = 4 * (hex_byte(hex, eth_len) & 15);
    tcp_at  = eth_len + ip_len;
    tcp_len = (2 * (tcp_at + 13) <= hex.len()) ? 4 * (hex_byte(hex, tcp_at + 12) >> 4) : 0;
    tagging = (eth_len == 18) ? "VLAN" : "untagged";
    return $sformatf("%s, IPv4 header %0d, TCP header %0d", tagging, ip_len, tcp_len);
  endfunction

  // Latency of receive events per layout, counted only for events that did not queue
  int lat_min[string];
  int lat_max[string];
  int lat_count[string];
  int latency_limit = -1;

  function automatic void note_latency(string layout, int latency);
    if (!lat_count.exists(layout)) begin
      lat_min[layout] = latency;
      lat_max[layout] = latency;
      lat_count[layout] = 0;
    end
    if (latency < lat_min[layout]) lat_min[layout] = latency;
    if (latency > lat_max[layout]) lat_max[layout] = latency;
    lat_count[layout]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline stand-in: takes events within a few cycles and answers in any order, some
  // verdicts of pure ACKs before rx deliver has seen the frame
  typedef struct {
    longint unsigned  due;
    int               frame;
    logic [SID_W-1:0] sid;
    logic [RXV_W-1:0] data;
  } verdict_t;

  verdict_t verdicts[$];
  longint unsigned last_offer = 0;
  int offer_gap = 99;
  int prev_since_frame = 0;
  int prev_gap = 99;
  longint unsigned last_accept = 0;
  longint unsigned offer_cycle = 0;
  bit offer_queued = 1'b0;
  int offer_lead = 0;
  logic rxe_waiting = 1'b0;
  int events_seen = 0;
  int pfds_seen = 0;
  int last_verdict_frame = -1;
  int verdicts_reordered = 0;
  int verdicts_before_pfd = 0;
  int verdicts_overlapped = 0;
  int bare_events = 0;
  int rxd_lead_min = 1 << 30;
  int rxd_run = 0;
  logic [SID_W-1:0] rxd_run_session = '0;

  // ACK previews for the builder hold
  // Every segment that raises an event must have been previewed with its session, ACK
  // number and payload test. The hold must be able to stop a first beat presented in the
  // cycle after a pure ACK's last beat, so a pure ACK of at least the Ethernet minimum of
  // 60 bytes must be previewed no later than the cycle of its last beat.
  typedef struct {
    longint unsigned  at;
    logic [SID_W-1:0] sid;
    logic [31:0]      ack;
    bit               bare;
  } preview_t;

  preview_t previews[$];
  logic [SID_W-1:0] look_session_q = '0;
  int preview_checked = 0;
  int preview_lead_min[string];
  int preview_lead_max[string];

  always @(posedge clk) begin
    if (!rst && u_parse.rxa_valid)
      previews.push_back('{cycle, look_session_q, u_parse.rxa_ack, u_parse.rxa_pure});
    if (!rst && u_parse.rxa_look) look_session_q <= u_parse.rxa_look_session;
  end

  function automatic void check_preview(event_t ev);
    int found;
    int frame;
    int lead;
    string layout;
    preview_t pv;
    found = -1;
    for (int i = 0; i < previews.size(); i++) begin
      if (previews[i].sid == SID_W'(ev.w[0]) && previews[i].ack == ev.w[2] &&
          previews[i].bare == (ev.w[5] == 0)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      error($sformatf("event %0d (session %0d ack %h) had no ACK preview", events_seen, ev.w[0],
                      ev.w[2]));
      return;
    end
    pv = previews[found];
    for (int i = 0; i <= found; i++) void'(previews.pop_front());
    frame = ev.w[EV_FRAME];
    if (ev.w[5] != 0 || !frame_end_cycle.exists(frame) || frame_bytes[frame] < 60) return;
    lead = int'(frame_end_cycle[frame]) - int'(pv.at);
    layout = frame_layout[frame];
    if (!preview_lead_min.exists(layout)) begin
      preview_lead_min[layout] = lead;
      preview_lead_max[layout] = lead;
    end
    if (lead < preview_lead_min[layout]) preview_lead_min[layout] = lead;
    if (lead > preview_lead_max[layout]) preview_lead_max[layout] = lead;
    preview_checked++;
    if (lead < 0)
      error($sformatf(
            "event %0d (%s, %0d bytes, no payload): ACK preview %0d cycles after the last beat",
            events_seen, layout, frame_bytes[frame], -lead));
  endfunction

  function automatic void check_event(logic [SID_W-1:0] sid, logic [RXE_W-1:0] data);
    event_t ev;
    verdict_t verdict;
    int unsigned sack_n;
    if (exp_events.size() == 0) begin
      error($sformatf("unexpected receive event for session %0d seq %h", sid, data[RXE_SEQ+:SEQ_W]
            ));
      return;
    end
    ev = exp_events.pop_front();
    events_seen++;
    check_preview(ev);
    if (sid != ev.w[0])
      error($sformatf("event %0d session %0d, expected %0d", events_seen, sid, ev.w[0]));
    if (data[RXE_SEQ+:32] != ev.w[1])
      error($sformatf("event %0d seq %h, expected %h", events_seen, data[RXE_SEQ+:32], ev.w[1]));
    if (data[RXE_ACK+:32] != ev.w[2])
      error($sformatf("event %0d ack %h, expected %h", events_seen, data[RXE_ACK+:32], ev.w[2]));
    if (data[RXE_WND+:16] != ev.w[3])
      error($sformatf("event %0d wnd %h, expected %h", events_seen, data[RXE_WND+:16], ev.w[3]));
    if (data[RXE_FLAGS+:8] != ev.w[4])
      error($sformatf("event %0d flags %h, expected %h", events_seen, data[RXE_FLAGS+:8], ev.w[4]));
    if (data[RXE_PLEN+:16] != ev.w[5])
      error($sformatf("event %0d plen %0d, expected %0d", events_seen, data[RXE_PLEN+:16], ev.w[5]
            ));
    if (data[RXE_PAY_OK] != ev.w[6][0])
      error($sformatf("event %0d pay_ok %0d, expected %0d", events_seen, data[RXE_PAY_OK], ev.w[6]
            ));
    if (data[RXE_MSS_V] != ev.w[7][0])
      error($sformatf("event %0d mss_v %0d, expected %0d", events_seen, data[RXE_MSS_V], ev.w[7]));
    if (ev.w[7] != 0 && data[RXE_MSS+:16] != ev.w[8])
      error($sformatf("event %0d mss %0d, expected %0d", events_seen, data[RXE_MSS+:16], ev.w[8]));
    if (data[RXE_WS_V] != ev.w[9][0])
      error($sformatf("event %0d ws_v %0d, expected %0d", events_seen, data[RXE_WS_V], ev.w[9]));
    if (ev.w[9] != 0 && data[RXE_WS+:4] != ev.w[10])
      error($sformatf("event %0d ws %0d, expected %0d", events_seen, data[RXE_WS+:4], ev.w[10]));
    if (data[RXE_SACKP] != ev.w[11][0])
      error($sformatf("event %0d sackp %0d, expected %0d", events_seen, data[RXE_SACKP], ev.w[11]));
    if (data[RXE_TS_V] != ev.w[12][0])
      error($sformatf("event %0d ts_v %0d, expected %0d", events_seen, data[RXE_TS_V], ev.w[12]));
    if (ev.w[12] != 0 && data[RXE_TSVAL+:32] != ev.w[13])
      error($sformatf("event %0d tsval %h, expected %h", events_seen, data[RXE_TSVAL+:32], ev.w[13]
            ));
    if (ev.w[12] != 0 && data[RXE_TSECR+:32] != ev.w[14])
      error($sformatf("event %0d tsecr %h, expected %h", events_seen, data[RXE_TSECR+:32], ev.w[14]
            ));
    sack_n = data[RXE_SACK_N+:3];
    if (sack_n != ev.w[15])
      error($sformatf("event %0d sack_n %0d, expected %0d", events_seen, sack_n, ev.w[15]));
    for (int i = 0; i < 4; i++) begin
      if (i < ev.w[15]) begin
        if (data[RXE_SACK+64*i+:32] != ev.w[16+2*i] || data[RXE_SACK+64*i+32+:32] != ev.w[17+2*i])
          error($sformatf(
                "event %0d sack block %0d %h-%h, expected %h-%h",
                events_seen,
                i,
                data[RXE_SACK+64*i+:32],
                data[RXE_SACK+64*i+32+:32],
                ev.w[16+2*i],
                ev.w[17+2*i]
                ));
      end
    end
    if (data[RXE_TAG+:RX_TAG_W] != RX_TAG_W'(ev.w[EV_FRAME]))
      error($sformatf(
            "event %0d tag %0d, expected %0d (frame %0d)",
            events_seen,
            data[RXE_TAG+:RX_TAG_W],
            ev.w[EV_FRAME] % 8,
            ev.w[EV_FRAME]
            ));

    // Offer spacing: 8 cycles, except for an offer right behind one that came at least 11
    // cycles after its frame's last beat (a late event) and was itself spaced
    if (frame_end_cycle.exists(ev.w[EV_FRAME])) begin
      int since_frame;
      since_frame = int'(offer_cycle - frame_end_cycle[ev.w[EV_FRAME]]);
      if (offer_gap < 8 && !(prev_since_frame >= 11 && prev_gap >= 8))
        error($sformatf("receive events offered %0d cycles apart", offer_gap));
      prev_since_frame = since_frame;
      prev_gap = offer_gap;
    end

    // Latency from the last beat, for events that did not wait behind another
    if (frame_end_cycle.exists(ev.w[EV_FRAME]) && !offer_queued) begin
      int latency;
      string layout;
      latency = int'(offer_cycle - frame_end_cycle[ev.w[EV_FRAME]]);
      layout  = {frame_layout[ev.w[EV_FRAME]], ev.w[5] == 0 ? ", no payload" : ", payload"};
      note_latency(layout, latency);
      if (ev.w[5] == 0 && latency_limit >= 0 && latency > latency_limit)
        error($sformatf(
              "event %0d (%s) offered %0d cycles after the last beat, limit %0d",
              events_seen,
              layout,
              latency,
              latency_limit
              ));
    end
    if (ev.w[5] == 0) bare_events++;
    // A queued event becomes the named one only when the event ahead of it is taken
    if (!offer_queued) begin
      if (offer_lead < 1)
        error($sformatf("event %0d offered without the session held before", events_seen));
      if (offer_lead < rxd_lead_min) rxd_lead_min = offer_lead;
    end

    // Half of the verdicts come within three cycles, the rest up to 24 cycles later
    verdict.due = cycle + 1 + longint'($urandom_range(0, 1) ? $urandom_range(0, 2) :
                                                              $urandom_range(3, 23));
    verdict.frame = ev.w[EV_FRAME];
    if (verdicts.size() != 0) verdicts_overlapped++;
    verdict.sid = sid;
    verdict.data = '0;
    verdict.data[RXV_DELIVER] = ev.w[24][0];
    verdict.data[RXV_TRIM+:LEN_W] = ev.w[25][15:0];
    verdict.data[RXV_LEN+:LEN_W] = ev.w[26][15:0];
    verdict.data[RXV_TAG+:RX_TAG_W] = RX_TAG_W'(ev.w[EV_FRAME]);
    verdicts.push_back(verdict);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      rxe_ready   <= 1'b0;
      rxv_valid   <= 1'b0;
      rxe_waiting <= 1'b0;
      pfds_seen = 0;
      last_verdict_frame = -1;
      rxd_run = 0;
    end else begin
      if (hold_cycles > 0) hold_cycles--;
      if (pipe_ready) begin
        if (pipe_low > 0) begin
          rxe_ready <= 1'b0;
          pipe_low--;
        end else begin
          rxe_ready <= 1'b1;
          if ($urandom_range(0, 99) < 40) pipe_low = $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 3;
        end
      end else begin
        rxe_ready <= (hold_cycles == 0) && ($urandom_range(0, 3) != 0);
      end
      if (evq_drop) evq_drops++;
      if (int'(u_parse.evq_count) > evq_peak) evq_peak = int'(u_parse.evq_count);

      // Session hold: the cycles it has named the offered session before the offer
      if (rxe_valid && (!rxd_valid || rxd_session != rxe_session))
        error($sformatf("event for session %0d offered while rxd names %0d (valid %0d)",
                        rxe_session, rxd_session, rxd_valid));
      if (rxe_valid && !rxe_waiting) begin
        offer_gap = events_seen > 0 ? int'(cycle - last_offer) : 99;
        offer_queued = events_seen > 0 && ((cycle - last_offer) <= 8 || (cycle - last_accept) <= 1);
        offer_lead = (rxd_run_session == rxe_session) ? rxd_run : 0;
        last_offer = cycle;
        offer_cycle = cycle;
      end
      if (rxd_valid && rxd_run > 0 && rxd_session == rxd_run_session) begin
        rxd_run++;
      end else begin
        rxd_run = rxd_valid ? 1 : 0;
        rxd_run_session = rxd_session;
      end
      rxe_waiting <= rxe_valid && !rxe_ready;
      if (rxe_valid && rxe_ready) begin
        check_event(rxe_session, rxe_data);
        last_accept = cycle;
      end

      // Descriptor tags, counted here from reset
      if (pfd_valid) begin
        if (u_parse.pfd_tag_reg != RX_TAG_W'(pfds_seen) ||
            u_deliver.rx_tag_reg != RX_TAG_W'(pfds_seen))
          error($sformatf("descriptor %0d tagged %0d in rx parse and %0d in rx deliver",
                          pfds_seen, u_parse.pfd_tag_reg, u_deliver.rx_tag_reg));
        pfds_seen++;
      end

      // Any due verdict, earliest first
      rxv_valid <= 1'b0;
      if (verdicts.size() != 0) begin
        int pick;
        pick = -1;
        foreach (verdicts[i]) begin
          if (verdicts[i].due <= cycle && (pick < 0 || verdicts[i].due < verdicts[pick].due))
            pick = i;
        end
        if (pick >= 0) begin
          verdict_t verdict;
          verdict = verdicts[pick];
          verdicts.delete(pick);
          if (verdict.frame < last_verdict_frame) verdicts_reordered++;
          if (verdict.frame >= pfds_seen) verdicts_before_pfd++;
          last_verdict_frame = verdict.frame;
          rxv_valid <= 1'b1;
          rxv_session <= verdict.sid;
          rxv_data <= verdict.data;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record sink
  logic [63:0] rec_words[$];
  int records_seen = 0;

  function automatic void check_record();
    record_t rec;
    logic [63:0] head;
    int unsigned len;
    head = rec_words[0];
    len  = head[47:32];
    records_seen++;
    if (exp_records.size() == 0) begin
      error($sformatf(
            "unexpected record type %0d session %0d length %0d", head[7:0], head[23:16], len));
      return;
    end
    rec = exp_records.pop_front();
    if (head[7:0] != rec.rtype || head[15:8] != rec.flags || head[23:16] != rec.sid ||
        len != rec.len || head[31:24] != 0 || head[63:48] != 0) begin
      error($sformatf(
            "record %0d header %h, expected type %0d flags %0d session %0d length %0d",
            records_seen,
            head,
            rec.rtype,
            rec.flags,
            rec.sid,
            rec.len
            ));
      return;
    end
    if (rec_words.size() != 1 + (len + 7) / 8) begin
      error($sformatf("record %0d has %0d words for %0d bytes", records_seen, rec_words.size(), len
            ));
      return;
    end
    for (int i = 0; i < 8 * (rec_words.size() - 1); i++) begin
      byte unsigned got;
      got = rec_words[1+i/8][8*(i%8)+:8];
      if (i < len && got != rec.data[i]) begin
        error($sformatf("record %0d byte %0d is %h, expected %h", records_seen, i, got, rec.data[i]
              ));
        return;
      end
      if (i >= len && got != 0) begin
        error($sformatf("record %0d pad byte %0d is %h", records_seen, i, got));
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rxr_ready <= 1'b0;
    end else begin
      case (sink_mode)
        0: rxr_ready <= 1'b0;
        1: rxr_ready <= ($urandom_range(0, 3) != 0);
        default: rxr_ready <= 1'b1;
      endcase
      if (rxr_valid && rxr_ready) begin
        rec_words.push_back(rxr_data);
        if (rxr_last) begin
          check_record();
          rec_words.delete();
        end
      end
    end
  end

  // Counter pulses
  always @(posedge clk) begin
    if (!rst) begin
      if (cnt_rxp[CNT_RXP_FRAMES]) got_counts["FRAMES"]++;
      if (cnt_rxp[CNT_RXP_BAD_FCS]) got_counts["BAD_FCS"]++;
      if (cnt_rxp[CNT_RXP_BAD_IPCSUM]) got_counts["BAD_IPCSUM"]++;
      if (cnt_rxp[CNT_RXP_BAD_TCPCSUM]) got_counts["BAD_TCPCSUM"]++;
      if (cnt_rxp[CNT_RXP_MALFORMED]) got_counts["MALFORMED"]++;
      if (cnt_rxp[CNT_RXP_TO_HOST]) got_counts["TO_HOST"]++;
      if (cnt_rxp[CNT_RXP_PAY_FULL]) got_counts["PAY_FULL"]++;
      if (cnt_rxp[CNT_RXP_SEGMENTS]) got_counts["SEGMENTS"]++;
      if (cnt_rxd[CNT_RXD_MESSAGES]) got_counts["MESSAGES"]++;
      if (cnt_rxd[CNT_RXD_RING_DROP]) got_counts["RING_DROP"]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  task automatic send_bytes(string hex, int beats_limit, bit user);
    int total;
    int beats;
    logic [63:0] word;
    total = hex.len() / 2;
    beats = (total + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      if (beats_limit >= 0 && b >= beats_limit) break;
      if (b > 0 && $urandom_range(0, 99) < idle_pct) begin
        rx_tvalid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      word = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < total) word[8*i+:8] = 8'(hex_byte(hex, 8 * b + i));
      end
      rx_tdata  <= word;
      rx_tkeep  <= 8'hFF >> (8 - ((total - 8 * b) > 8 ? 8 : (total - 8 * b)));
      rx_tvalid <= 1'b1;
      rx_tlast  <= (b == beats - 1);
      rx_tuser  <= (b == beats - 1) && user;
      @(posedge clk);
      while (!rx_tready) @(posedge clk);
      if (b == beats - 1) begin
        frame_end_cycle[frames_sent] = cycle;
        frame_layout[frames_sent] = layout_of(hex);
        frame_bytes[frames_sent] = (8 * beats > total) ? total : 8 * beats;
        frames_sent++;
      end
    end
  endtask

  // Only one assignment to the beat signals per time step, so the next frame is never cut
  task automatic idle(int cycles);
    rx_tvalid <= 1'b0;
    rx_tlast  <= 1'b0;
    rx_tuser  <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_engine();
    rst <= 1'b1;
    init_done <= 1'b0;
    rx_tvalid <= 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (8) @(posedge clk);
    init_done <= 1'b1;
    verdicts.delete();
    rec_words.delete();
    frames_sent = 0;
    frame_end_cycle.delete();
    frame_layout.delete();
    frame_bytes.delete();
    previews.delete();
  endtask

  task automatic run_line(string line);
    string hex;
    int unsigned a, b, c, d, e, f, g;
    logic [ SCFG_W-1:0] sdata;
    logic [TDESC_W-1:0] tdata;
    if (line[0] != "F" && line[0] != "I" && line[0] != "K" && line[0] != "G" && line[0] != "H" &&
        line[0] != "L") begin
      rx_tvalid <= 1'b0;
      rx_tlast  <= 1'b0;
      rx_tuser  <= 1'b0;
    end
    case (line[0])
      "P": begin
        string mac;
        string ip;
        void'($sscanf(line, "P %s %s %h %h", mac, ip, a, b));
        cfg_port_mac <= {mac.substr(0, 3).atohex(), mac.substr(4, 11).atohex()};
        cfg_port_ip  <= ip.atohex();
        cfg_vlan_en  <= a[0];
        cfg_vlan_id  <= b[11:0];
        @(posedge clk);
      end
      "S": begin
        string rip;
        void'($sscanf(line, "S %h %h %h %s %h %h %h", a, b, c, rip, d, e, f));
        sdata = '0;
        sdata[SCFG_LOCAL_PORT+:16] = b[15:0];
        sdata[SCFG_REMOTE_PORT+:16] = c[15:0];
        sdata[SCFG_REMOTE_IP+:32] = rip.atohex();
        sdata[SCFG_VALID] = d[0];
        sdata[SCFG_FRAME_EN] = e[0];
        sdata[SCFG_FRAME_TPL+:TID_W] = f[TID_W-1:0];
        scfg_valid <= 1'b1;
        scfg_session <= a[SID_W-1:0];
        scfg_data <= sdata;
        @(posedge clk);
        scfg_valid <= 1'b0;
        @(negedge clk);
      end
      "T": begin
        void'($sscanf(line, "T %h %h %h %h %h %h %h", a, b, c, d, e, f, g));
        tdata = '0;
        tdata[TD_VALID] = b[0];
        tdata[TD_MLEN_EN] = c[0];
        tdata[TD_MLEN_OFF+:7] = d[6:0];
        tdata[TD_MLEN_WIDTH+:3] = e[2:0];
        tdata[TD_MLEN_BE] = f[0];
        tdata[TD_MLEN_ADJ+:16] = g[15:0];
        td_valid <= 1'b1;
        td_template <= a[TPL_W-1:0];
        td_data <= tdata;
        @(posedge clk);
        td_valid <= 1'b0;
        @(negedge clk);
      end
      "K": begin
        void'($sscanf(line, "K %h", a));
        sink_mode = a;
      end
      "G": begin
        void'($sscanf(line, "G %h", a));
        gap_cycles = a;
      end
      "I": begin
        void'($sscanf(line, "I %h", a));
        idle_pct = a;
      end
      "H": begin
        void'($sscanf(line, "H %h", a));
        hold_cycles = a;
      end
      "L": begin
        void'($sscanf(line, "L %h", a));
        latency_limit = a;
      end
      "W": begin
        void'($sscanf(line, "W %h", a));
        idle(a);
      end
      "F": begin
        void'($sscanf(line, "F %h %s", a, hex));
        send_bytes(hex, -1, a[0]);
        if (gap_cycles > 0) idle(gap_cycles);
      end
      "X": begin
        void'($sscanf(line, "X %h %s", a, hex));
        send_bytes(hex, a, 1'b0);
        reset_engine();
      end
      default: error({"unknown stimulus line: ", line});
    endcase
  endtask

  // Delivery engine occupancy, printed with +trace
  int state_cycles[8];
  int fq_max = 0;
  always @(posedge clk) begin
    if (!rst) state_cycles[u_deliver.state_reg]++;
    if (!rst && u_deliver.fq_count_reg > fq_max) fq_max = u_deliver.fq_count_reg;
  end

  // Frame verdict trace
  bit trace = 0;
  always @(posedge clk) begin
    if (trace && u_parse.l4_valid_reg && u_parse.l4_idx_reg < 2)
      $display(
          "%0d l4 idx %0d tag %0d data %h match %h ipm %h src %h valid %h",
          cycle,
          u_parse.l4_idx_reg,
          u_parse.l4_tag_reg,
          u_parse.l4_data_reg,
          u_parse.u_cam.match_reg,
          u_parse.u_cam.ip_match_reg,
          u_parse.cam_ip_reg,
          u_parse.u_cam.cam_valid_reg
      );
    if (trace && u_parse.eval) begin
      $display("%0d eval tag %0d ea %b fa %h ia %h da %h cand %b here %b tcs %b optbad %b cnt %b",
               cycle, u_parse.eval_tag, u_parse.ev_ea, u_parse.ev_fa, u_parse.ev_ia, u_parse.ev_da,
               u_parse.ev_cand, u_parse.ev_tcp_here, u_parse.tcs_ok_reg[u_parse.eval_tag],
               u_parse.opt_bad, u_parse.cnt_eval);
    end
  end

  // Port trace (+ports=<file>)
  // Every change of rx parse's outputs with its cycle, so that two builds of the unit can be
  // compared cycle for cycle on the same case and seed.
  int ports_fd = 0;
  string ports_line;
  string ports_last = "";

  always @(posedge clk) begin
    if (ports_fd != 0) begin
      ports_line = $sformatf(
          "%b %b %h %h %b %h %b %h %h %b %b %h %h %b %h %h %h %h %b",
          rx_tready, rxe_valid, rxe_session, rxe_data, rxd_valid, rxd_session,
          u_parse.rxh_valid, u_parse.rxh_session, u_parse.rxh_seq, pb_frame_start, pbw_valid,
          pbw_data, pbw_keep, pfd_valid, pfd_kind, pfd_session, pfd_len, cnt_rxp, evq_drop);
      if (ports_line != ports_last) $fdisplay(ports_fd, "%0d %s", cycle, ports_line);
      ports_last = ports_line;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("FAIL rx_parse_%s: watchdog after %0d cycles, %0d events and %0d records missing",
               case_name, cycle, exp_events.size(), exp_records.size());
      $fatal(1);
    end
  end

  initial begin
    int drain;
    if (!$value$plusargs("case=%s", case_path)) begin
      $display("FAIL rx_parse: no +case= given");
      $finish;
    end
    case_name = case_path;
    for (int i = case_path.len() - 1; i >= 0; i--) begin
      if (case_path[i] == "/") begin
        case_name = case_path.substr(i + 1, case_path.len() - 1);
        break;
      end
    end
    trace = $test$plusargs("trace");
    if ($value$plusargs("ports=%s", ports_line)) ports_fd = $fopen(ports_line, "w");
    pipe_ready = $test$plusargs("pipe_ready");
    if (pipe_ready) case_name = {case_name, "_pipe"};
    read_files();
    reset_engine();
    foreach (stim_lines[i]) run_line(stim_lines[i]);
    idle(1);

    // Drain, then make sure nothing more arrives
    drain = 0;
    while ((exp_events.size() != 0 || exp_records.size() != 0 || verdicts.size() != 0) &&
           drain < 100000) begin
      @(posedge clk);
      drain++;
    end
    // Nothing is in flight now, so no session may be held
    repeat (100) @(posedge clk);
    for (int i = 0; i < 400; i++) begin
      @(posedge clk);
      if (rxd_valid) begin
        error($sformatf("session %0d still held with nothing in flight", rxd_session));
        break;
      end
    end

    if (exp_events.size() != 0) error($sformatf("%0d receive events missing", exp_events.size()));
    if (exp_records.size() != 0) error($sformatf("%0d records missing", exp_records.size()));
    foreach (counter_names[i]) begin
      if (got_counts[counter_names[i]] != exp_counts[counter_names[i]])
        error($sformatf(
              "counter %s is %0d, expected %0d",
              counter_names[i],
              got_counts[counter_names[i]],
              exp_counts[counter_names[i]]
              ));
    end
    if (u_deliver.u_deliver_chk.outstanding != 0)
      error($sformatf("%0d tags with a frame or verdict never paired",
                      u_deliver.u_deliver_chk.outstanding));
    // Both orders must have been exercised wherever the traffic allowed it
    if (latency_limit >= 0 && verdicts_before_pfd == 0)
      error("no verdict came before its frame's descriptor");
    if (verdicts_overlapped >= 20 && verdicts_reordered == 0) error("no verdict came out of order");
    foreach (lat_count[layout])
      $display("latency %s: %0d events, %0d to %0d cycles from the last beat to rxe_valid",
               layout, lat_count[layout], lat_min[layout], lat_max[layout]);
    $display("verdicts: %0d paired, %0d overlapped, %0d out of frame order, %0d before the descriptor",
             u_deliver.u_deliver_chk.verdicts_paired, verdicts_overlapped, verdicts_reordered,
             verdicts_before_pfd);
    if (events_seen > 0) $display("session held at least %0d cycles before each event", rxd_lead_min);
    foreach (preview_lead_min[layout])
      $display("ACK preview %s, no payload: %0d to %0d cycles before the last beat", layout,
               preview_lead_min[layout], preview_lead_max[layout]);
    if (bare_events > 0 && preview_checked == 0 && frames_sent > 0)
      $display("no pure ACK of 60 bytes or more raised an event, so no preview was timed");
    $display("event queue: peak %0d events, %0d segments dropped for want of an entry", evq_peak, evq_drops);
    if (pipe_ready && evq_drops != 0) error($sformatf("%0d segments dropped at the event queue", evq_drops));
    if (u_parse.u_event.u_evq.u_evq_chk.fail_count != 0)
      error($sformatf("%0d event queue assertions failed", u_parse.u_event.u_evq.u_evq_chk.fail_count));
    if (u_parse.u_parse_chk.fail_count != 0)
      error($sformatf("%0d rx parse assertions failed", u_parse.u_parse_chk.fail_count));
    if (u_deliver.u_deliver_chk.fail_count != 0)
      error($sformatf("%0d rx deliver assertions failed", u_deliver.u_deliver_chk.fail_count));
    if (trace) begin
      foreach (state_cycles[i]) $display("delivery state %0d: %0d cycles", i, state_cycles[i]);
      $display("frame queue peak %0d", fq_max);
    end
    if (errors == 0) begin
      $display("PASS rx_parse_%s", case_name);
    end else begin
      $display("FAIL rx_parse_%s: %0d errors", case_name, errors);
      $fatal(1);
    end
    if (ports_fd != 0) $fclose(ports_fd);
    $finish;
  end

endmodule
