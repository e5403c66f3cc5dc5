// Submission ring reader of the host DMA
//
// We read entries in order with bursts of up to eight entries, only as many as
// the descriptor store has reserved room for and, while payload reads are under
// way and the store holds entries of eight sessions, about one entry per fetched
// message. Each entry goes to the store in the cycle its last word arrives. An
// error response halts the ring, the rest of the outstanding reads is drained and
// dropped, and a restart resumes from the consumer index.
module otoe_dma_sq (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire [63:0] cfg_sq_base,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] cfg_sq_pi,
    input wire        cfg_enable,

    output wire        ar_valid,
    input  wire        ar_ready,
    output wire [63:0] ar_addr,
    output wire [ 7:0] ar_len,

    input wire        r_valid,
    input wire [63:0] r_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 0 only tells DECERR from SLVERR, and both halt the ring
    input wire [ 1:0] r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        r_last,

    input wire credit_return,
    input wire payload_error,
    input wire       payload_busy,
    input wire       payload_start,
    input wire       payload_burst,
    input wire [7:0] store_sessions,

    output wire        ap_valid,
    output wire [ 7:0] ap_op,
    output wire [ 7:0] ap_session,
    output wire [15:0] ap_len,
    output wire [15:0] ap_tag,
    output wire [63:0] ap_addr,
    output wire [31:0] ap_iss,

    output wire [15:0] sq_ci,
    output wire        sq_halted,
    output wire        sq_error,
    output wire        error_event,
    output wire        axi_error_event,
    output wire        entry_event
);

  localparam STORE_SLOTS = 256;
  localparam BURST_ENTRIES = 8;
  localparam MAX_BURSTS = 4;

  // Issue side
  reg         ar_valid_reg;
  reg         ar_valid_next;
  reg  [63:0] ar_addr_reg;
  reg  [63:0] ar_addr_next;
  reg  [ 7:0] ar_len_reg;
  reg  [ 7:0] ar_len_next;
  reg  [15:0] rd_idx_reg;
  reg  [15:0] rd_idx_next;
  reg  [ 8:0] credit_reg;
  reg  [ 8:0] credit_next;
  reg  [ 2:0] bursts_reg;
  reg  [ 2:0] bursts_next;

  // Absorb side
  reg  [ 1:0] beat_reg;
  reg  [ 1:0] beat_next;
  reg  [63:0] word0_reg;
  reg  [63:0] word0_next;
  reg  [63:0] word1_reg;
  reg  [63:0] word1_next;
  reg  [31:0] iss_reg;
  reg  [31:0] iss_next;
  reg         entry_bad_reg;
  reg         entry_bad_next;
  reg         discard_reg;
  reg         discard_next;
  reg  [15:0] ci_reg;
  reg  [15:0] ci_next;

  // Status
  reg         halted_reg;
  reg         halted_next;
  reg         error_reg;
  reg         error_next;
  reg         enable_prev_reg;

  wire [ 3:0] size_log2 = (cfg_sq_size_log2 > 4'd8) ? 4'd8 : cfg_sq_size_log2;
  wire [ 8:0] ring_entries = 9'd1 << size_log2;
  wire [ 7:0] ring_mask = ring_entries[7:0] - 8'd1;
  wire [ 7:0] ring_slot = rd_idx_reg[7:0] & ring_mask;
  wire [15:0] avail = cfg_sq_pi - rd_idx_reg;
  wire [ 8:0] to_end = ring_entries - {1'b0, ring_slot};
  wire [12:0] ring_offset = {ring_slot, 5'd0};

  // Ring position, registered for timing and not used in the cycle after the read index moves
  reg  [ 3:0] avail_reg;
  reg  [ 8:0] to_end_reg;
  reg  [63:0] entry_addr_reg;
  reg         stale_reg;
  wire        stale_next;

  always @(posedge clk) begin
    avail_reg      <= (avail > BURST_ENTRIES) ? BURST_ENTRIES[3:0] : avail[3:0];
    to_end_reg     <= to_end;
    entry_addr_reg <= cfg_sq_base + {51'd0, ring_offset};
    if (rst) begin
      stale_reg <= 1'b1;
    end else begin
      stale_reg <= stale_next;
    end
  end

  wire [7:0] to_4k = 8'd128 - {1'b0, entry_addr_reg[11:5]};
  wire [8:0] limit_ring = (to_end_reg < {1'b0, to_4k}) ? to_end_reg : {1'b0, to_4k};
  wire [8:0] limit_room = (credit_reg < {5'd0, avail_reg}) ? credit_reg : {5'd0, avail_reg};

  // Entries in the next burst
  wire [8:0] burst_entries = (limit_ring < limit_room) ? limit_ring : limit_room;

  wire running = init_done && cfg_enable && !halted_reg && !discard_reg;

  // Ring reads give way to payload reads only once the store holds entries of eight
  // sessions, enough for the dispatch to interleave them. From then on, while payload is
  // read, the ring reader may read one entry per fetched message and one more per eight
  // payload bursts of a long message. Host memory may answer reads in order, and an entry
  // burst is as long as the payload of four small messages, so reading ahead at full rate
  // would leave staging empty while the store absorbs a full ring. Below eight sessions
  // the ring is read at full rate, because back-to-back frames of one session leave the
  // line idle in between.
  localparam PACE_SESSIONS = 8;

  reg  [3:0] allow_reg;
  reg  [4:0] allow_sum;
  reg  [2:0] long_count_reg;
  wire       long_tick = payload_burst && (long_count_reg == 3'd7);
  wire       paced = payload_busy && (store_sessions >= PACE_SESSIONS[7:0]);
  wire       allowed = !paced || ({5'd0, allow_reg} >= burst_entries);

  wire issue = running && !ar_valid_reg && !stale_reg && (bursts_reg != MAX_BURSTS)
      && (burst_entries != 9'd0) && allowed;

  always @* begin
    allow_sum = {1'b0, allow_reg} + {4'd0, payload_start} + {4'd0, long_tick};
    if (issue) begin
      allow_sum = ({4'd0, allow_sum} > burst_entries) ? allow_sum - burst_entries[4:0] : 5'd0;
    end
    if (allow_sum > BURST_ENTRIES) begin
      allow_sum = BURST_ENTRIES[4:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      allow_reg      <= 4'd0;
      long_count_reg <= 3'd0;
    end else begin
      allow_reg <= allow_sum[3:0];
      if (payload_start) begin
        long_count_reg <= 3'd0;
      end else if (payload_burst) begin
        long_count_reg <= long_count_reg + 3'd1;
      end
    end
  end

  wire beat_error = r_valid && r_resp[1];
  wire entry_done = r_valid && (beat_reg == 2'd3);
  wire entry_ok = entry_done && !discard_reg && !entry_bad_reg && !beat_error;
  wire halt_now = (beat_error && !discard_reg) || (payload_error && !halted_reg);

  always @* begin
    ar_valid_next = ar_valid_reg;
    ar_addr_next = ar_addr_reg;
    ar_len_next = ar_len_reg;
    rd_idx_next = rd_idx_reg;
    credit_next = credit_reg;
    bursts_next = bursts_reg;
    beat_next = beat_reg;
    word0_next = word0_reg;
    word1_next = word1_reg;
    iss_next = iss_reg;
    entry_bad_next = entry_bad_reg;
    discard_next = discard_reg;
    ci_next = ci_reg;
    halted_next = halted_reg;
    error_next = error_reg;

    // Burst request
    if (ar_valid_reg && ar_ready) begin
      ar_valid_next = 1'b0;
    end
    if (issue) begin
      ar_valid_next = 1'b1;
      ar_addr_next  = entry_addr_reg;
      ar_len_next   = {burst_entries[5:0], 2'b00} - 8'd1;
      rd_idx_next   = rd_idx_reg + {7'd0, burst_entries};
    end

    // Entry words
    if (r_valid) begin
      beat_next = beat_reg + 2'd1;
      case (beat_reg)
        2'd0: word0_next = r_data;
        2'd1: word1_next = r_data;
        2'd2: iss_next = r_data[31:0];
        default: ;
      endcase
      entry_bad_next = (beat_reg == 2'd3) ? 1'b0 : (entry_bad_reg || beat_error);
    end
    if (entry_ok) begin
      ci_next = ci_reg + 16'd1;
    end

    // Slot credit, taken at issue and returned by the store or by a dropped entry
    credit_next = credit_reg - (issue ? burst_entries : 9'd0) + {8'd0, credit_return}
        + {8'd0, entry_done && !entry_ok};

    // Outstanding bursts
    bursts_next = bursts_reg + {2'd0, issue} - {2'd0, r_valid && r_last};

    // Halt and drain
    if (beat_error && !discard_reg) begin
      discard_next = 1'b1;
    end
    if (discard_reg && (bursts_reg == 3'd0) && !ar_valid_reg) begin
      discard_next = 1'b0;
      rd_idx_next  = ci_reg;
    end
    if (halt_now) begin
      halted_next = 1'b1;
      error_next  = 1'b1;
    end
    if (!cfg_enable) begin
      halted_next = 1'b0;
    end
    if (cfg_enable && !enable_prev_reg) begin
      error_next = 1'b0;
    end
  end

  assign stale_next = rd_idx_next != rd_idx_reg;

  always @(posedge clk) begin
    ar_addr_reg <= ar_addr_next;
    ar_len_reg  <= ar_len_next;
    word0_reg   <= word0_next;
    word1_reg   <= word1_next;
    iss_reg     <= iss_next;
    if (rst) begin
      ar_valid_reg    <= 1'b0;
      rd_idx_reg      <= 16'd0;
      credit_reg      <= STORE_SLOTS[8:0];
      bursts_reg      <= 3'd0;
      beat_reg        <= 2'd0;
      entry_bad_reg   <= 1'b0;
      discard_reg     <= 1'b0;
      ci_reg          <= 16'd0;
      halted_reg      <= 1'b0;
      error_reg       <= 1'b0;
      enable_prev_reg <= 1'b0;
    end else begin
      ar_valid_reg    <= ar_valid_next;
      rd_idx_reg      <= rd_idx_next;
      credit_reg      <= credit_next;
      bursts_reg      <= bursts_next;
      beat_reg        <= beat_next;
      entry_bad_reg   <= entry_bad_next;
      discard_reg     <= discard_next;
      ci_reg          <= ci_next;
      halted_reg      <= halted_next;
      error_reg       <= error_next;
      enable_prev_reg <= cfg_enable;
    end
  end

  assign ar_valid        = ar_valid_reg;
  assign ar_addr         = ar_addr_reg;
  assign ar_len          = ar_len_reg;

  assign ap_valid        = entry_ok;
  assign ap_op           = word0_reg[7:0];
  assign ap_session      = word0_reg[23:16];
  assign ap_len          = word0_reg[47:32];
  assign ap_tag          = word0_reg[63:48];
  assign ap_addr         = word1_reg;
  assign ap_iss          = iss_reg;

  assign sq_ci           = ci_reg;
  assign sq_halted       = halted_reg;
  assign sq_error        = error_reg;
  assign error_event     = halt_now;
  assign axi_error_event = beat_error;
  assign entry_event     = entry_ok;

endmodule
