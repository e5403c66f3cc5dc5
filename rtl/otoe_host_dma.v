// Host DMA: AXI4 manager for the submission and receive rings
//
// The submission ring is read in order into a descriptor store with one queue
// per session, commands go to the pipeline, and SEND payload is fetched only
// after the fast path grants a reservation. The receive ring takes records
// from rx deliver and headers built from host events and completions. Read ID
// 0 carries ring entries and ID 1 payload, and payload reads go first. All
// writes use ID 0.
module otoe_host_dma #(
    parameter SESSIONS = 64
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [ 3:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write uses one ID, so responses return in order
    input  wire [ 3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 1:0] m_axi_bresp,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    output wire [ 3:0] m_axi_arid,
    output wire [63:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    input  wire [ 3:0] m_axi_rid,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,

    input wire [63:0] cfg_sq_base,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] cfg_sq_pi,
    /* verilator lint_off UNUSEDSIGNAL */
    // The producer index is compared every cycle, so the doorbell adds nothing
    input wire        sq_doorbell,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [63:0] cfg_rq_base,
    input wire [ 4:0] cfg_rq_size_log2,
    input wire [31:0] cfg_rq_ci,
    input wire [ 1:0] cfg_dma_en,
    input wire [15:0] cfg_irq_mod_count,
    input wire [31:0] cfg_irq_mod_time,
    input wire [SESSIONS-1:0] sess_drained,
    input wire                        srel_valid,
    input wire [$clog2(SESSIONS)-1:0] srel_session,

    output wire [15:0] dma_sq_ci,
    output wire [31:0] dma_rq_pi,
    output wire [ 7:0] dma_status,
    output wire [ 3:0] irq_event,

    /* verilator lint_off UNUSEDSIGNAL */
    // The fast path answers for state and length, so these are not needed here
    input wire [   SESSIONS-1:0] mir_est,
    input wire [SESSIONS*16-1:0] mir_mss,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                        hce_valid,
    input  wire                        hce_ready,
    output wire [$clog2(SESSIONS)-1:0] hce_session,
    output wire [                50:0] hce_data,
    input  wire                        hev_valid,
    input  wire [$clog2(SESSIONS)-1:0] hev_session,
    input  wire [                23:0] hev_data,

    output wire                        hr_valid,
    output wire [$clog2(SESSIONS)-1:0] hr_session,
    output wire [                15:0] hr_len,
    input  wire                        hr_grant,
    input  wire [                 3:0] hr_reason,

    output wire                        hrel_valid,
    output wire [$clog2(SESSIONS)-1:0] hrel_session,
    output wire [                15:0] hrel_len,

    output wire                        hm_valid,
    input  wire                        hm_ready,
    output wire [$clog2(SESSIONS)-1:0] hm_session,
    output wire [                15:0] hm_len,
    output wire [                15:0] hm_sum,
    output wire                        hm_raw,
    output wire                        hd_valid,
    input  wire                        hd_ready,
    output wire [                63:0] hd_data,
    output wire [                 7:0] hd_keep,
    output wire                        hd_last,

    input  wire        rxr_valid,
    output wire        rxr_ready,
    input  wire [63:0] rxr_data,
    input  wire        rxr_last,
    input  wire [11:0] rxd_entries_in,
    input  wire [11:0] rxd_entries_done,

    output wire [3:0] cnt_dma
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STAGING_BYTES = 16384;

  // Submission ring
  wire        sq_ar_valid;
  wire        sq_ar_ready;
  wire [63:0] sq_ar_addr;
  wire [ 7:0] sq_ar_len;
  wire        sq_r_valid;
  wire        credit_return;
  wire        payload_error;
  wire        msg_done_valid;
  wire [$clog2(SESSIONS)-1:0] msg_done_session;
  wire        ap_valid;
  wire [ 7:0] ap_op;
  wire [ 7:0] ap_session;
  wire [15:0] ap_len;
  wire [15:0] ap_tag;
  wire [63:0] ap_addr;
  wire [31:0] ap_iss;
  wire        sq_halted;
  wire        sq_error;
  wire        sq_error_event;
  wire        sq_axi_error;
  wire        sq_entry_event;

  // Payload
  wire        pl_ar_valid;
  wire        pl_ar_busy;
  wire        pl_ar_start;
  wire        pl_ar_burst;
  wire [ 7:0] store_sessions;
  wire        pl_ar_ready;
  wire [63:0] pl_ar_addr;
  wire [ 7:0] pl_ar_len;
  wire        pl_r_valid;
  wire        pl_r_stall;
  wire        pl_axi_error;

  // Descriptor store to payload fetch and receive ring
  wire        fj_valid;
  wire        fj_ready;
  wire        fj_raw;
  wire [ 7:0] fj_session;
  wire [15:0] fj_len;
  wire [15:0] fj_tag;
  wire [63:0] fj_addr;
  wire [SESSIONS-1:0] sends_dead;
  wire        lc_valid;
  wire        lc_ready;
  wire [63:0] lc_data;
  wire        fc_valid;
  wire        fc_ready;
  wire [63:0] fc_data;
  wire        cmd_allow;

  // Receive ring status
  wire        rq_halted;
  wire        rq_error;
  wire        rq_error_event;
  wire        irq_rq_event;
  wire        record_event;
  wire        rq_axi_error;
  wire        drop_event;

  // Read address, held with its source until taken, payload first
  localparam AR_SQ = 1'b0;
  localparam AR_PAYLOAD = 1'b1;

  reg ar_lock_reg;
  reg ar_owner_reg;
  reg ar_select;

  always @* begin
    if (ar_lock_reg) begin
      ar_select = ar_owner_reg;
    end else begin
      ar_select = pl_ar_valid ? AR_PAYLOAD : AR_SQ;
    end
  end

  always @(posedge clk) begin
    ar_owner_reg <= ar_select;
    if (rst) begin
      ar_lock_reg <= 1'b0;
    end else begin
      ar_lock_reg <= m_axi_arvalid && !m_axi_arready;
    end
  end

  assign m_axi_arvalid = (ar_select == AR_SQ) ? sq_ar_valid : pl_ar_valid;
  assign m_axi_araddr  = (ar_select == AR_SQ) ? sq_ar_addr : pl_ar_addr;
  assign m_axi_arlen   = (ar_select == AR_SQ) ? sq_ar_len : pl_ar_len;
  assign m_axi_arid    = {3'd0, ar_select};
  assign m_axi_arsize  = 3'd3;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'd0;
  assign sq_ar_ready   = m_axi_arready && (ar_select == AR_SQ);
  assign pl_ar_ready   = m_axi_arready && (ar_select == AR_PAYLOAD);

  // Read data by ID
  assign m_axi_rready  = !pl_r_stall;
  assign sq_r_valid    = m_axi_rvalid && m_axi_rready && (m_axi_rid == 4'd0);
  assign pl_r_valid    = m_axi_rvalid && m_axi_rready && (m_axi_rid == 4'd1);

  otoe_dma_sq u_sq (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .cfg_sq_base     (cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cfg_sq_pi       (cfg_sq_pi),
      .cfg_enable      (cfg_dma_en[0]),
      .ar_valid        (sq_ar_valid),
      .ar_ready        (sq_ar_ready),
      .ar_addr         (sq_ar_addr),
      .ar_len          (sq_ar_len),
      .r_valid         (sq_r_valid),
      .r_data          (m_axi_rdata),
      .r_resp          (m_axi_rresp),
      .r_last          (m_axi_rlast),
      .credit_return   (credit_return),
      .payload_error   (payload_error),
      .payload_busy    (pl_ar_busy),
      .payload_start   (pl_ar_start),
      .payload_burst   (pl_ar_burst),
      .store_sessions  (store_sessions),
      .ap_valid        (ap_valid),
      .ap_op           (ap_op),
      .ap_session      (ap_session),
      .ap_len          (ap_len),
      .ap_tag          (ap_tag),
      .ap_addr         (ap_addr),
      .ap_iss          (ap_iss),
      .sq_ci           (dma_sq_ci),
      .sq_halted       (sq_halted),
      .sq_error        (sq_error),
      .error_event     (sq_error_event),
      .axi_error_event (sq_axi_error),
      .entry_event     (sq_entry_event)
  );

  otoe_dma_desc #(
      .SESSIONS     (SESSIONS),
      .STAGING_BYTES(STAGING_BYTES)
  ) u_desc (
      .clk          (clk),
      .rst          (rst),
      .ap_valid     (ap_valid),
      .ap_op        (ap_op),
      .ap_session   (ap_session),
      .ap_len       (ap_len),
      .ap_tag       (ap_tag),
      .ap_addr      (ap_addr),
      .ap_iss       (ap_iss),
      .credit_return(credit_return),
      .store_sessions(store_sessions),
      .cmd_allow    (cmd_allow),
      .hr_valid     (hr_valid),
      .hr_session   (hr_session),
      .hr_len       (hr_len),
      .hr_grant     (hr_grant),
      .hr_reason    (hr_reason),
      .hce_valid    (hce_valid),
      .hce_ready    (hce_ready),
      .hce_session  (hce_session),
      .hce_data     (hce_data),
      .fj_valid     (fj_valid),
      .fj_ready     (fj_ready),
      .fj_raw       (fj_raw),
      .fj_session   (fj_session),
      .fj_len       (fj_len),
      .fj_tag       (fj_tag),
      .fj_addr      (fj_addr),
      .lc_valid     (lc_valid),
      .lc_ready     (lc_ready),
      .lc_data      (lc_data),
      .msg_done_valid  (msg_done_valid),
      .msg_done_session(msg_done_session),
      .sess_drained    (sess_drained),
      .srel_valid      (srel_valid),
      .srel_session    (srel_session),
      .sends_dead      (sends_dead),
      .hev_valid       (hev_valid),
      .hev_session     (hev_session),
      .hev_data        (hev_data)
  );

  otoe_dma_send #(
      .SESSIONS(SESSIONS)
  ) u_send (
      .clk            (clk),
      .rst            (rst),
      .fj_valid       (fj_valid),
      .fj_ready       (fj_ready),
      .fj_raw         (fj_raw),
      .fj_session     (fj_session),
      .fj_len         (fj_len),
      .fj_tag         (fj_tag),
      .fj_addr        (fj_addr),
      .ar_valid       (pl_ar_valid),
      .ar_ready       (pl_ar_ready),
      .ar_addr        (pl_ar_addr),
      .ar_len         (pl_ar_len),
      .ar_busy        (pl_ar_busy),
      .ar_start       (pl_ar_start),
      .ar_burst       (pl_ar_burst),
      .r_valid        (pl_r_valid),
      .r_data         (m_axi_rdata),
      .r_resp         (m_axi_rresp),
      .r_last         (m_axi_rlast),
      .r_stall        (pl_r_stall),
      .fc_valid       (fc_valid),
      .fc_ready       (fc_ready),
      .fc_data        (fc_data),
      .hm_valid       (hm_valid),
      .hm_ready       (hm_ready),
      .hm_session     (hm_session),
      .hm_len         (hm_len),
      .hm_sum         (hm_sum),
      .hm_raw         (hm_raw),
      .hd_valid       (hd_valid),
      .hd_ready       (hd_ready),
      .hd_data        (hd_data),
      .hd_keep        (hd_keep),
      .hd_last        (hd_last),
      .payload_error  (payload_error),
      .sends_dead     (sends_dead),
      .msg_done_valid (msg_done_valid),
      .msg_done_session(msg_done_session),
      .hrel_valid     (hrel_valid),
      .hrel_session   (hrel_session),
      .hrel_len       (hrel_len),
      .axi_error_event(pl_axi_error)
  );

  otoe_dma_rq #(
      .SESSIONS(SESSIONS)
  ) u_rq (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .cfg_rq_base      (cfg_rq_base),
      .cfg_rq_size_log2 (cfg_rq_size_log2),
      .cfg_rq_ci        (cfg_rq_ci),
      .cfg_enable       (cfg_dma_en[1]),
      .cfg_irq_mod_count(cfg_irq_mod_count),
      .cfg_irq_mod_time (cfg_irq_mod_time),
      .aw_valid         (m_axi_awvalid),
      .aw_ready         (m_axi_awready),
      .aw_addr          (m_axi_awaddr),
      .aw_len           (m_axi_awlen),
      .w_valid          (m_axi_wvalid),
      .w_ready          (m_axi_wready),
      .w_data           (m_axi_wdata),
      .w_last           (m_axi_wlast),
      .b_valid          (m_axi_bvalid),
      .b_ready          (m_axi_bready),
      .b_resp           (m_axi_bresp),
      .hev_valid        (hev_valid),
      .hev_session      (hev_session),
      .hev_data         (hev_data),
      .lc_valid         (lc_valid),
      .lc_ready         (lc_ready),
      .lc_data          (lc_data),
      .fc_valid         (fc_valid),
      .fc_ready         (fc_ready),
      .fc_data          (fc_data),
      .rxr_valid        (rxr_valid),
      .rxr_ready        (rxr_ready),
      .rxr_data         (rxr_data),
      .rxr_last         (rxr_last),
      .rxd_entries_in   (rxd_entries_in),
      .rxd_entries_done (rxd_entries_done),
      .cmd_issued       (hce_valid && hce_ready),
      .cmd_allow        (cmd_allow),
      .rq_pi            (dma_rq_pi),
      .rq_halted        (rq_halted),
      .rq_error         (rq_error),
      .error_event      (rq_error_event),
      .irq_rq_event     (irq_rq_event),
      .record_event     (record_event),
      .axi_error_event  (rq_axi_error),
      .drop_event       (drop_event)
  );

  assign m_axi_awid                  = 4'd0;
  assign m_axi_awsize                = 3'd3;
  assign m_axi_awburst               = 2'b01;
  assign m_axi_awlock                = 1'b0;
  assign m_axi_awcache               = 4'b0011;
  assign m_axi_awprot                = 3'd0;
  assign m_axi_wstrb                 = 8'hFF;

  // Status, interrupts and counters
  assign dma_status                  = {4'd0, rq_error, sq_error, rq_halted, sq_halted};

  assign irq_event[IRQ_RQ]           = irq_rq_event;
  assign irq_event[IRQ_SQ_ERROR]     = sq_error_event;
  assign irq_event[IRQ_RQ_ERROR]     = rq_error_event;
  assign irq_event[IRQ_CFG_ERROR]    = 1'b0;

  assign cnt_dma[CNT_DMA_SQ_ENTRIES] = sq_entry_event;
  assign cnt_dma[CNT_DMA_RQ_RECORDS] = record_event;
  assign cnt_dma[CNT_DMA_AXI_ERROR]  = sq_axi_error || pl_axi_error || rq_axi_error;
  assign cnt_dma[CNT_DMA_RQ_DROP]    = drop_event;

endmodule
