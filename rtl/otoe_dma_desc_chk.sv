// Descriptor store assertions, bound into otoe_dma_desc
module otoe_dma_desc_chk #(
    parameter int SESSIONS = 64,
    // Cycles from a command's hand-over to its completion. The pipeline's W stage
    // posts it 6 cycles after A, and 0 leaves that part unchecked for testbenches
    // whose pipeline stand-in answers after a random delay.
    parameter int PIPE_CYCLES = 6
) (
    clk,
    rst,
    count_reg,
    held_reg,
    refill_reg,
    kind_reg,
    len_reg,
    sends_open_reg,
    cmd_wait_reg,
    sess_drained,
    cmd_allow,
    job_room,
    ap_valid,
    j1_valid_reg,
    j1_done,
    hce_valid,
    hce_ready,
    hce_session,
    hev_valid,
    hev_session,
    hev_data
);

  `include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);
  localparam int LISTS = SESSIONS + 2;
  localparam int CNT_W = 9;
  localparam int OPEN_W = 5;
  localparam logic [1:0] KIND_CMD = 2'd1;
  localparam int CMD_OPEN_BIT = 15;

  // Hand-over to the pipeline after the round-robin pick, the dispatch stage,
  // three jobs ahead in the job queue, the job reader and the hce register
  localparam int STORE_CYCLES = LISTS - 1 + 7;

  input logic clk;
  input logic rst;
  input logic [LISTS*CNT_W-1:0] count_reg;
  input logic [SID_W:0] held_reg;
  input logic [LISTS-1:0] refill_reg;
  input logic [LISTS*2-1:0] kind_reg;
  input logic [LISTS*16-1:0] len_reg;
  input logic [SESSIONS*OPEN_W-1:0] sends_open_reg;
  input logic [SESSIONS-1:0] cmd_wait_reg;
  input logic [SESSIONS-1:0] sess_drained;
  input logic cmd_allow;
  input logic job_room;
  input logic ap_valid;
  input logic j1_valid_reg;
  input logic j1_done;
  input logic hce_valid;
  input logic hce_ready;
  input logic [SID_W-1:0] hce_session;
  input logic hev_valid;
  input logic [SID_W-1:0] hev_session;
  input logic [23:0] hev_data;

  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    if (fail_count <= 20) $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  // A command at the head of its session's queue with nothing left to wait for
  function automatic bit free_to_go(int s);
    return count_reg[s*CNT_W+:CNT_W] != '0 && !refill_reg[s] && kind_reg[s*2+:2] == KIND_CMD
        && sends_open_reg[s*OPEN_W+:OPEN_W] == '0 && !cmd_wait_reg[s]
        && (!len_reg[s*16+CMD_OPEN_BIT] || sess_drained[s]);
  endfunction

  // Cycles in which the store or the pipeline may hold any command back
  wire held = !cmd_allow || !job_room || ap_valid || (j1_valid_reg && !j1_done) ||
      (hce_valid && !hce_ready);
  wire completion = hev_valid && hev_data[HEVB_TYPE+:HEV_W] == HEV_COMPLETION;
  wire handed = hce_valid && hce_ready;

  longint unsigned cycle = 0;
  longint unsigned held_total = 0;
  bit waiting[SESSIONS];
  bit in_pipe[SESSIONS];
  longint unsigned start_cycle[SESSIONS];
  longint unsigned start_held[SESSIONS];
  longint unsigned handed_cycle[SESSIONS];
  longint unsigned worst = 0;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SESSIONS; s++) begin
        waiting[s] <= 1'b0;
        in_pipe[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        longint unsigned spent;
        spent = (cycle - start_cycle[s]) - (held_total - start_held[s]);

        // Free to go until handed to the pipeline
        if (waiting[s] && handed && int'(hce_session) == s) begin
          waiting[s] <= 1'b0;
          in_pipe[s] <= 1'b1;
          handed_cycle[s] <= cycle;
          if (spent > worst) worst <= spent;
        end else if (waiting[s] && spent > STORE_CYCLES) begin
          fail($sformatf("command of session %0d not handed to the pipeline within %0d cycles", s,
                         STORE_CYCLES));
          waiting[s] <= 1'b0;
        end else if (!waiting[s] && !in_pipe[s] && free_to_go(s)) begin
          waiting[s] <= 1'b1;
          start_cycle[s] <= cycle;
          start_held[s] <= held_total;
        end

        // Completion from the pipeline's write-back
        if (completion && int'(hev_session) == s) begin
          in_pipe[s] <= 1'b0;
          if (PIPE_CYCLES != 0 && in_pipe[s] && cycle - handed_cycle[s] != PIPE_CYCLES) begin
            fail($sformatf("completion of session %0d %0d cycles after the hand-over", s,
                           cycle - handed_cycle[s]));
          end
        end
        if (PIPE_CYCLES != 0 && in_pipe[s] && cycle - handed_cycle[s] > PIPE_CYCLES) begin
          fail($sformatf("no completion of session %0d %0d cycles after the hand-over", s,
                         PIPE_CYCLES));
          in_pipe[s] <= 1'b0;
        end
      end
      cycle <= cycle + 1;
      if (held) held_total <= held_total + 1;
    end
  end

  // Sessions with entries, as the ring reader's pacing counts them
  always_ff @(posedge clk) begin
    if (!rst) begin
      automatic int held = 0;
      for (int s = 0; s < SESSIONS; s++) if (count_reg[s*CNT_W+:CNT_W] != '0) held++;
      if (int'(held_reg) != held)
        fail($sformatf("store counts %0d sessions with entries, the queues hold %0d", held_reg, held));
    end
  end

  final begin
    $display("otoe_dma_desc_chk %m: longest command wait %0d cycles, bound %0d", worst,
             STORE_CYCLES);
  end

endmodule
