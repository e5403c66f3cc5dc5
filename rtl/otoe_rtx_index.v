// Segment index of the retransmission buffer
//
// A summary row per session lists up to 16 group rows as a ring from oldest to newest, and each
// group row lists up to 16 segments by start sequence and head cell. Lookups run as a pipeline of
// two dependent reads with parallel modulo-2^18 compares and have first use of both read ports.
// One sequencer serializes the index writers (commits, and the walker's peeks and retires), each
// a read-modify-write of whole rows, and hands out group rows from their own free list. A commit
// that finds its session's ring full is parked while the walker frees a row of an old generation.
module otoe_rtx_index #(
    parameter SESSIONS = 64,
    parameter CELLS    = 2048
) (
    clk,
    rst,
    lk_req_valid,
    lk_busy,
    lk_req_tag,
    lk_req_session,
    lk_req_key,
    lk_req_gen,
    lk_meta_valid,
    lk_meta_cell,
    lk_out_valid,
    lk_out_tag,
    lk_out_hit,
    lk_out_cell,
    op_valid,
    op_ready,
    op_kind,
    op_session,
    op_key,
    op_cell,
    op_gen,
    op_done,
    op_empty,
    op_head,
    commit_done,
    commit_session,
    commit_gen,
    commit_slots,
    slot_rel_valid,
    slot_rel_session,
    slot_rel_count,
    grp_alloc_valid,
    grp_alloc_id,
    grp_free_valid,
    grp_free_id,
    grp_starved,
    ring_full,
    commit_hold
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CID_W = $clog2(CELLS);
  `include "otoe_rtx_meta.vh"
  localparam GROUPS = CELLS / 16 + 2 * SESSIONS;
  localparam GID_W = $clog2(GROUPS);
  localparam GCNT_W = $clog2(GROUPS + 1);
  localparam LTAG_W = 4;

  // Summary row: ring state, then 16 entries of {start, group, generation, last entry}
  localparam S_HEAD = 0;
  localparam S_COUNT = S_HEAD + 4;
  localparam S_FILL = S_COUNT + 5;
  localparam S_RETIRE = S_FILL + 5;
  localparam S_ENTRY = S_RETIRE + 4;
  localparam E_GID = KEY_W;
  localparam E_GEN = E_GID + GID_W;
  localparam E_LAST = E_GEN + GEN_W;
  localparam SE_W = E_LAST + 4;
  localparam SUM_W = S_ENTRY + 16 * SE_W;

  // Group row: 16 entries of {start, head cell}
  localparam GE_W = KEY_W + CID_W;
  localparam GRP_W = 16 * GE_W;

  // Sequencer operations and states
  localparam OP_COMMIT = 2'd0;
  localparam OP_PEEK = 2'd1;

  localparam Q_IDLE = 3'd0;
  localparam Q_SUM = 3'd1;
  localparam Q_DEC = 3'd2;
  localparam Q_GRP = 3'd3;
  localparam Q_FIN = 3'd4;

  input wire clk;
  input wire rst;

  input wire lk_req_valid;
  input wire lk_busy;
  input wire [LTAG_W-1:0] lk_req_tag;
  input wire [SID_W-1:0] lk_req_session;
  input wire [KEY_W-1:0] lk_req_key;
  input wire [GEN_W-1:0] lk_req_gen;
  output wire lk_meta_valid;
  output wire [CID_W-1:0] lk_meta_cell;
  output wire lk_out_valid;
  output wire [LTAG_W-1:0] lk_out_tag;
  output wire lk_out_hit;
  output wire [CID_W-1:0] lk_out_cell;

  input wire op_valid;
  output reg op_ready;
  input wire [1:0] op_kind;
  input wire [SID_W-1:0] op_session;
  input wire [KEY_W-1:0] op_key;
  input wire [CID_W-1:0] op_cell;
  input wire [GEN_W-1:0] op_gen;
  output reg op_done;
  output reg op_empty;
  output reg [CID_W-1:0] op_head;
  output reg commit_done;
  output wire [SID_W-1:0] commit_session;
  output wire [GEN_W-1:0] commit_gen;
  output reg [4:0] commit_slots;
  output reg slot_rel_valid;
  output wire [SID_W-1:0] slot_rel_session;
  output reg [4:0] slot_rel_count;
  output reg grp_alloc_valid;
  output wire [GID_W-1:0] grp_alloc_id;
  output reg grp_free_valid;
  output reg [GID_W-1:0] grp_free_id;
  output reg grp_starved;
  output reg ring_full;
  output wire commit_hold;

  // RAM ports
  reg sum_ren;
  reg [SID_W-1:0] sum_raddr;
  wire [SUM_W-1:0] sum_rdata;
  reg sum_wen;
  reg [SID_W-1:0] sum_waddr;
  reg [SUM_W-1:0] sum_wdata;
  reg grp_ren;
  reg [GID_W-1:0] grp_raddr;
  wire [GRP_W-1:0] grp_rdata;
  reg grp_wen;
  reg [GID_W-1:0] grp_waddr;
  reg [GRP_W-1:0] grp_wdata;
  reg gfl_ren;
  wire [GID_W-1:0] gfl_rdata;

  // Lookup pipeline registers
  reg l1_valid_reg;
  reg [LTAG_W-1:0] l1_tag_reg;
  reg [KEY_W-1:0] l1_key_reg;
  reg [GEN_W-1:0] l1_gen_reg;
  reg l2_valid_reg;
  reg l2_valid_next;
  reg [LTAG_W-1:0] l2_tag_reg;
  reg [KEY_W-1:0] l2_key_reg;
  reg l2_hit_reg;
  reg l2_hit_next;
  reg [GID_W-1:0] l2_gid_reg;
  reg [GID_W-1:0] l2_gid_next;
  reg [4:0] l2_lo_reg;
  reg [4:0] l2_lo_next;
  reg [4:0] l2_hi_reg;
  reg [4:0] l2_hi_next;
  reg l3_valid_reg;
  reg [LTAG_W-1:0] l3_tag_reg;
  reg [KEY_W-1:0] l3_key_reg;
  reg l3_hit_reg;
  reg [4:0] l3_lo_reg;
  reg [4:0] l3_hi_reg;
  reg l4_valid_reg;
  reg [LTAG_W-1:0] l4_tag_reg;
  reg l4_hit_reg;
  reg l4_hit_next;
  reg [CID_W-1:0] l4_cell_reg;
  reg [CID_W-1:0] l4_cell_next;
  reg l5_valid_reg;
  reg [LTAG_W-1:0] l5_tag_reg;
  reg l5_hit_reg;
  reg [CID_W-1:0] l5_cell_reg;

  // Summary rows are cleared after reset, one a cycle
  reg init_busy_reg;
  reg init_busy_next;
  reg [SID_W-1:0] init_row_reg;
  reg [SID_W-1:0] init_row_next;

  // Sequencer registers
  reg [2:0] q_state_reg;
  reg [2:0] q_state_next;
  reg [1:0] q_kind_reg;
  reg [SID_W-1:0] q_session_reg;
  reg [KEY_W-1:0] q_key_reg;
  reg [CID_W-1:0] q_cell_reg;
  reg [GEN_W-1:0] q_gen_reg;
  reg [SUM_W-1:0] q_sum_reg;
  reg [SUM_W-1:0] q_sum_next;
  reg [GRP_W-1:0] q_grp_reg;
  reg [GRP_W-1:0] q_grp_next;
  reg [GID_W-1:0] q_gid_reg;
  reg [GID_W-1:0] q_gid_next;
  reg q_resume;

  // Commit parked on a full ring, retried once a row of its session is freed
  reg hold_reg;
  reg hold_next;
  reg [SID_W-1:0] hold_session_reg;
  reg [SID_W-1:0] hold_session_next;
  reg hold_retry_reg;
  reg hold_retry_next;

  // Group free list and spare row
  reg [GCNT_W-1:0] gnever_reg;
  reg [GCNT_W-1:0] gnever_next;
  reg [GCNT_W-1:0] gfl_count_reg;
  reg [GCNT_W-1:0] gfl_count_next;
  reg [GID_W-1:0] gfl_rd_reg;
  reg [GID_W-1:0] gfl_rd_next;
  reg [GID_W-1:0] gfl_wr_reg;
  reg [GID_W-1:0] gfl_wr_next;
  reg gspare_valid_reg;
  reg gspare_valid_next;
  reg gspare_ram_reg;
  reg gspare_ram_next;
  reg [GID_W-1:0] gspare_id_reg;
  reg [GID_W-1:0] gspare_id_next;
  reg gspare_take;

  wire [GID_W-1:0] gspare_id = gspare_ram_reg ? gfl_rdata : gspare_id_reg;

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(SUM_W)
  ) u_sum_ram (
      .clk  (clk),
      .wen  (sum_wen),
      .waddr(sum_waddr),
      .wdata(sum_wdata),
      .ren  (sum_ren),
      .raddr(sum_raddr),
      .rdata(sum_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(GRP_W)
  ) u_grp_ram (
      .clk  (clk),
      .wen  (grp_wen),
      .waddr(grp_waddr),
      .wdata(grp_wdata),
      .ren  (grp_ren),
      .raddr(grp_raddr),
      .rdata(grp_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(GID_W)
  ) u_gfl_ram (
      .clk  (clk),
      .wen  (grp_free_valid),
      .waddr(gfl_wr_reg),
      .wdata(grp_free_id),
      .ren  (gfl_ren),
      .raddr(gfl_rd_reg),
      .rdata(gfl_rdata)
  );

  function automatic [GID_W-1:0] gid_step;
    input [GID_W-1:0] id;
    begin
      if (id == GROUPS[GID_W-1:0] - 1'b1) begin
        gid_step = {GID_W{1'b0}};
      end else begin
        gid_step = id + 1'b1;
      end
    end
  endfunction

  // Stage 1: newest group at or below the key
  reg [15:0] s1_live;
  reg [15:0] s1_newest;
  reg [15:0] s1_match;
  reg [15:0] s1_pick;
  reg [3:0] s1_age;
  reg [KEY_W-1:0] s1_diff;
  integer i;

  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      s1_age = i[3:0] - sum_rdata[S_HEAD+:4];
      s1_live[i] = {1'b0, s1_age} < sum_rdata[S_COUNT+:5];
      s1_newest[i] = {1'b0, s1_age} == sum_rdata[S_COUNT+:5] - 1'b1;
      s1_diff = l1_key_reg - sum_rdata[S_ENTRY+i*SE_W+:KEY_W];
      s1_match[i] = s1_live[i] && !s1_diff[KEY_W-1] &&
          sum_rdata[S_ENTRY+i*SE_W+E_GEN+:GEN_W] == l1_gen_reg;
    end
    for (i = 0; i < 16; i = i + 1) begin
      s1_pick[i] = s1_match[i] && (s1_newest[i] || !s1_match[(i+1)%16]);
    end

    l2_valid_next = l1_valid_reg;
    l2_hit_next = |s1_pick && !init_busy_reg;
    l2_gid_next = {GID_W{1'b0}};
    l2_lo_next = 5'd0;
    l2_hi_next = 5'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if (s1_pick[i]) begin
        l2_gid_next = l2_gid_next | sum_rdata[S_ENTRY+i*SE_W+E_GID+:GID_W];
        l2_hi_next  = {1'b0, sum_rdata[S_ENTRY+i*SE_W+E_LAST+:4]} + 5'd1;
        if (i[3:0] == sum_rdata[S_HEAD+:4]) begin
          l2_lo_next = {1'b0, sum_rdata[S_RETIRE+:4]};
        end
      end
    end
  end

  // Stage 3: newest segment of the group at or below the key
  reg [15:0] s3_match;
  reg [15:0] s3_pick;
  reg [KEY_W-1:0] s3_diff;

  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      s3_diff = l3_key_reg - grp_rdata[i*GE_W+:KEY_W];
      s3_match[i] = i[4:0] >= l3_lo_reg && i[4:0] < l3_hi_reg && !s3_diff[KEY_W-1];
    end
    for (i = 0; i < 15; i = i + 1) begin
      s3_pick[i] = s3_match[i] && !s3_match[i+1];
    end
    s3_pick[15] = s3_match[15];

    l4_hit_next  = l3_hit_reg && |s3_pick;
    l4_cell_next = {CID_W{1'b0}};
    for (i = 0; i < 16; i = i + 1) begin
      if (s3_pick[i]) begin
        l4_cell_next = l4_cell_next | grp_rdata[i*GE_W+KEY_W+:CID_W];
      end
    end
  end

  assign lk_meta_valid = l4_valid_reg && l4_hit_reg;
  assign lk_meta_cell  = l4_cell_reg;
  assign lk_out_valid  = l5_valid_reg;
  assign lk_out_tag    = l5_tag_reg;
  assign lk_out_hit    = l5_hit_reg;
  assign lk_out_cell   = l5_cell_reg;

  // Sequencer
  wire [3:0] q_head = q_sum_reg[S_HEAD+:4];
  wire [4:0] q_count = q_sum_reg[S_COUNT+:5];
  wire [4:0] q_fill = q_sum_reg[S_FILL+:5];
  wire [3:0] q_retire = q_sum_reg[S_RETIRE+:4];
  wire [3:0] q_newest = q_head + q_count[3:0] - 1'b1;
  wire [3:0] q_append = q_head + q_count[3:0];
  wire [GID_W-1:0] q_oldest_gid = q_sum_reg[S_ENTRY+q_head*SE_W+E_GID+:GID_W];
  wire [3:0] q_oldest_last = q_sum_reg[S_ENTRY+q_head*SE_W+E_LAST+:4];
  wire [GID_W-1:0] q_newest_gid = q_sum_reg[S_ENTRY+q_newest*SE_W+E_GID+:GID_W];
  wire [GEN_W-1:0] q_newest_gen = q_sum_reg[S_ENTRY+q_newest*SE_W+E_GEN+:GEN_W];
  wire [GEN_W-1:0] q_oldest_gen = q_sum_reg[S_ENTRY+q_head*SE_W+E_GEN+:GEN_W];

  // A group row holds one generation, so that the lookup's compares stay in one sequence space
  wire q_need_row = q_count == 5'd0 || q_fill == 5'd16 || q_newest_gen != q_gen_reg;
  wire q_row_done = q_retire == q_oldest_last;

  assign commit_session   = q_session_reg;
  assign commit_gen       = q_gen_reg;
  assign slot_rel_session = q_session_reg;
  assign grp_alloc_id     = gspare_id;
  assign commit_hold      = hold_reg;

  always @* begin
    q_state_next    = q_state_reg;
    q_sum_next      = q_sum_reg;
    q_grp_next      = q_grp_reg;
    q_gid_next      = q_gid_reg;
    q_resume        = 1'b0;
    hold_next       = hold_reg;
    hold_session_next = hold_session_reg;
    hold_retry_next = hold_retry_reg;
    op_ready        = 1'b0;
    op_done         = 1'b0;
    op_empty        = 1'b0;
    op_head         = q_grp_reg[q_retire*GE_W+KEY_W+:CID_W];
    commit_done     = 1'b0;
    commit_slots    = 5'd1;
    slot_rel_valid  = 1'b0;
    slot_rel_count  = q_count == 5'd1 ? q_fill : 5'd16;
    grp_alloc_valid = 1'b0;
    grp_free_valid  = 1'b0;
    grp_free_id     = q_oldest_gid;
    grp_starved     = 1'b0;
    ring_full       = 1'b0;
    gspare_take     = 1'b0;
    sum_wen         = 1'b0;
    sum_waddr       = q_session_reg;
    sum_wdata       = q_sum_reg;
    init_busy_next  = init_busy_reg;
    init_row_next   = init_row_reg;
    grp_wen         = 1'b0;
    grp_waddr       = q_gid_reg;
    grp_wdata       = q_grp_reg;

    // Lookups have first use of both read ports
    sum_ren         = lk_req_valid;
    sum_raddr       = lk_req_session;
    grp_ren         = l2_valid_reg && l2_hit_reg;
    grp_raddr       = l2_gid_reg;

    case (q_state_reg)
      Q_IDLE: begin
        if (init_busy_reg) begin
          sum_wen       = 1'b1;
          sum_waddr     = init_row_reg;
          sum_wdata     = {SUM_W{1'b0}};
          init_row_next = init_row_reg + 1'b1;
          if (init_row_reg == SESSIONS[SID_W-1:0] - 1'b1) begin
            init_busy_next = 1'b0;
          end
        end else if (hold_reg && hold_retry_reg && !lk_busy) begin
          q_resume        = 1'b1;
          hold_retry_next = 1'b0;
          sum_ren         = 1'b1;
          sum_raddr       = hold_session_reg;
          q_state_next    = Q_SUM;
        end else if (op_valid && !lk_busy && !(hold_reg && op_kind == OP_COMMIT)) begin
          op_ready     = 1'b1;
          sum_ren      = 1'b1;
          sum_raddr    = op_session;
          q_state_next = Q_SUM;
        end
      end

      Q_SUM: begin
        q_sum_next   = sum_rdata;
        q_state_next = Q_DEC;
      end

      Q_DEC: begin
        case (q_kind_reg)
          OP_COMMIT: begin
            if (q_need_row) begin
              // Open a group row, with only its first entry meaningful
              if (q_count == 5'd16) begin
                // Park the commit and let the walker through. Only a row of an older generation
                // than the commit's can be freed without a new ACK, so the checker flags the rest.
                ring_full         = q_oldest_gen == q_gen_reg;
                hold_next         = 1'b1;
                hold_session_next = q_session_reg;
                hold_retry_next   = 1'b0;
                q_state_next      = Q_IDLE;
              end else if (gspare_valid_reg) begin
                gspare_take                                 = 1'b1;
                grp_alloc_valid                             = 1'b1;
                grp_wen                                     = 1'b1;
                grp_waddr                                   = gspare_id;
                grp_wdata                                   = {GRP_W{1'b0}};
                grp_wdata[0+:GE_W]                          = {q_cell_reg, q_key_reg};
                sum_wen                                     = 1'b1;
                sum_wdata[S_ENTRY+q_append*SE_W+:SE_W]      = {4'd0, q_gen_reg, gspare_id, q_key_reg};
                sum_wdata[S_COUNT+:5]                       = q_count + 5'd1;
                sum_wdata[S_FILL+:5]                        = 5'd1;
                if (q_count == 5'd0) begin
                  sum_wdata[S_RETIRE+:4] = 4'd0;
                end else begin
                  commit_slots = 5'd17 - q_fill;
                end
                commit_done                                 = 1'b1;
                op_done                                     = 1'b1;
                hold_next                                   = 1'b0;
                q_state_next                                = Q_IDLE;
              end else begin
                grp_starved = 1'b1;
              end
            end else if (!grp_ren) begin
              grp_ren      = 1'b1;
              grp_raddr    = q_newest_gid;
              q_gid_next   = q_newest_gid;
              q_state_next = Q_GRP;
            end
          end

          OP_PEEK: begin
            if (q_count == 5'd0) begin
              op_done      = 1'b1;
              op_empty     = 1'b1;
              q_state_next = Q_IDLE;
            end else if (!grp_ren) begin
              grp_ren      = 1'b1;
              grp_raddr    = q_oldest_gid;
              q_gid_next   = q_oldest_gid;
              q_state_next = Q_GRP;
            end
          end

          default: begin
            // Retire the oldest entry, and return its row once every entry in it is retired
            sum_wen = 1'b1;
            if (q_row_done) begin
              grp_free_valid         = 1'b1;
              slot_rel_valid         = 1'b1;
              sum_wdata[S_HEAD+:4]   = q_head + 4'd1;
              sum_wdata[S_COUNT+:5]  = q_count - 5'd1;
              sum_wdata[S_RETIRE+:4] = 4'd0;
              if (q_count == 5'd1) begin
                sum_wdata[S_FILL+:5] = 5'd0;
              end
            end else begin
              sum_wdata[S_RETIRE+:4] = q_retire + 4'd1;
            end
            op_done      = 1'b1;
            q_state_next = Q_IDLE;
          end
        endcase
      end

      Q_GRP: begin
        q_grp_next   = grp_rdata;
        q_state_next = Q_FIN;
      end

      Q_FIN: begin
        op_done      = 1'b1;
        q_state_next = Q_IDLE;
        if (q_kind_reg == OP_COMMIT) begin
          grp_wen                               = 1'b1;
          grp_wdata[q_fill[3:0]*GE_W+:GE_W]     = {q_cell_reg, q_key_reg};
          sum_wen                               = 1'b1;
          sum_wdata[S_FILL+:5]                  = q_fill + 5'd1;
          sum_wdata[S_ENTRY+q_newest*SE_W+E_LAST+:4] = q_fill[3:0];
          commit_done                           = 1'b1;
          hold_next                             = 1'b0;
        end
      end

      default: begin
        q_state_next = Q_IDLE;
      end
    endcase

    if (hold_reg && grp_free_valid && q_session_reg == hold_session_reg) begin
      hold_retry_next = 1'b1;
    end
  end

  // Spare group row, first from the never-used range and then from the free list
  always @* begin
    gnever_next       = gnever_reg;
    gfl_count_next    = gfl_count_reg;
    gfl_rd_next       = gfl_rd_reg;
    gfl_wr_next       = gfl_wr_reg;
    gspare_valid_next = gspare_valid_reg;
    gspare_ram_next   = gspare_ram_reg;
    gspare_id_next    = gspare_id;
    gfl_ren           = 1'b0;

    if (gspare_take) begin
      gspare_valid_next = 1'b0;
    end
    if (!gspare_valid_reg || gspare_take) begin
      if (gnever_reg != GROUPS[GCNT_W-1:0]) begin
        gspare_valid_next = 1'b1;
        gspare_ram_next   = 1'b0;
        gspare_id_next    = gnever_reg[GID_W-1:0];
        gnever_next       = gnever_reg + 1'b1;
      end else if (gfl_count_reg != {GCNT_W{1'b0}}) begin
        gfl_ren           = 1'b1;
        gspare_valid_next = 1'b1;
        gspare_ram_next   = 1'b1;
        gfl_rd_next       = gid_step(gfl_rd_reg);
        gfl_count_next    = gfl_count_next - 1'b1;
      end
    end

    if (grp_free_valid) begin
      gfl_wr_next    = gid_step(gfl_wr_reg);
      gfl_count_next = gfl_count_next + 1'b1;
    end
  end

  // State
  always @(posedge clk) begin
    l1_tag_reg    <= lk_req_tag;
    l1_key_reg    <= lk_req_key;
    l1_gen_reg    <= lk_req_gen;
    l2_tag_reg    <= l1_tag_reg;
    l2_key_reg    <= l1_key_reg;
    l2_hit_reg    <= l2_hit_next;
    l2_gid_reg    <= l2_gid_next;
    l2_lo_reg     <= l2_lo_next;
    l2_hi_reg     <= l2_hi_next;
    l3_tag_reg    <= l2_tag_reg;
    l3_key_reg    <= l2_key_reg;
    l3_hit_reg    <= l2_hit_reg;
    l3_lo_reg     <= l2_lo_reg;
    l3_hi_reg     <= l2_hi_reg;
    l4_tag_reg    <= l3_tag_reg;
    l4_hit_reg    <= l4_hit_next;
    l4_cell_reg   <= l4_cell_next;
    l5_tag_reg    <= l4_tag_reg;
    l5_hit_reg    <= l4_hit_reg;
    l5_cell_reg   <= l4_cell_reg;
    q_sum_reg     <= q_sum_next;
    q_grp_reg     <= q_grp_next;
    q_gid_reg     <= q_gid_next;
    gspare_id_reg <= gspare_id_next;
    if (op_ready) begin
      q_kind_reg    <= op_kind;
      q_session_reg <= op_session;
    end
    if (q_resume) begin
      q_kind_reg    <= OP_COMMIT;
      q_session_reg <= hold_session_reg;
    end

    // A parked commit keeps its fields while the walker's operations pass
    if (op_ready && op_kind == OP_COMMIT) begin
      q_key_reg  <= op_key;
      q_cell_reg <= op_cell;
      q_gen_reg  <= op_gen;
    end
    hold_session_reg <= hold_session_next;

    if (rst) begin
      l1_valid_reg     <= 1'b0;
      l2_valid_reg     <= 1'b0;
      l3_valid_reg     <= 1'b0;
      l4_valid_reg     <= 1'b0;
      l5_valid_reg     <= 1'b0;
      q_state_reg      <= Q_IDLE;
      init_busy_reg    <= 1'b1;
      init_row_reg     <= {SID_W{1'b0}};
      gnever_reg       <= {GCNT_W{1'b0}};
      gfl_count_reg    <= {GCNT_W{1'b0}};
      gfl_rd_reg       <= {GID_W{1'b0}};
      gfl_wr_reg       <= {GID_W{1'b0}};
      gspare_valid_reg <= 1'b0;
      gspare_ram_reg   <= 1'b0;
      hold_reg         <= 1'b0;
      hold_retry_reg   <= 1'b0;
    end else begin
      l1_valid_reg     <= lk_req_valid;
      l2_valid_reg     <= l2_valid_next;
      l3_valid_reg     <= l2_valid_reg;
      l4_valid_reg     <= l3_valid_reg;
      l5_valid_reg     <= l4_valid_reg;
      q_state_reg      <= q_state_next;
      init_busy_reg    <= init_busy_next;
      init_row_reg     <= init_row_next;
      gnever_reg       <= gnever_next;
      gfl_count_reg    <= gfl_count_next;
      gfl_rd_reg       <= gfl_rd_next;
      gfl_wr_reg       <= gfl_wr_next;
      gspare_valid_reg <= gspare_valid_next;
      gspare_ram_reg   <= gspare_ram_next;
      hold_reg         <= hold_next;
      hold_retry_reg   <= hold_retry_next;
    end
  end

endmodule
