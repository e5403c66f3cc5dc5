// Template copy assertions
module otoe_fp_reader_chk (
    input wire       clk,
    input wire       rst,
    input wire [1:0] occ,
    input wire       fill_valid,
    input wire       fill_grant,
    input wire       fill_slot,
    input wire [2:0] fill_word_0,
    input wire [2:0] fill_word_1,
    input wire       fr_valid,
    input wire       fr_slot,
    input wire [1:0] fr_word,
    input wire       rd_en,
    input wire       rd_slot,
    input wire [5:0] rd_chunk
);

  wire [2:0] rd_fill_word = rd_slot ? fill_word_1 : fill_word_0;
  wire [2:0] rd_word = {1'b0, rd_chunk[3:2]};
  wire rd_in_flight = fr_valid && fr_slot == rd_slot && fr_word == rd_chunk[3:2];

  // Fills
  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) fill_grant |-> fill_valid);
  a_fill_occ :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> occ[fill_slot]);
  a_fill_range :
  assert property (@(posedge clk) disable iff (rst) fill_word_0 <= 3'd4 && fill_word_1 <= 3'd4);

  // A beat reads only chunks whose word is already in the copy
  a_chunk_ready :
  assert property (@(posedge clk) disable iff (rst)
      rd_en && rd_chunk < 6'd16 |-> rd_fill_word > rd_word && !rd_in_flight);

endmodule
