// Ones'-complement sum helpers, included inside a module

// Fold of a sum of up to 64 16-bit words into 16 bits
function automatic [15:0] csum_fold;
  input [21:0] value;
  reg [16:0] partial;
  begin
    partial   = {1'b0, value[15:0]} + {11'd0, value[21:16]};
    csum_fold = partial[15:0] + {15'd0, partial[16]};
  end
endfunction

// RFC 1624 difference of a 32-bit field, unfolded: ~old + new over its two 16-bit words.
// Added to a ones'-complement sum, it replaces old by new in that sum.
function automatic [17:0] csum_diff32;
  input [31:0] old_value;
  input [31:0] new_value;
  begin
    csum_diff32 = {2'd0, ~old_value[31:16]} + {2'd0, ~old_value[15:0]} +
                  {2'd0, new_value[31:16]} + {2'd0, new_value[15:0]};
  end
endfunction

// RFC 1624 patch of a folded sum: the 16-bit word old_word is replaced by new_word
function automatic [15:0] csum_patch;
  input [15:0] sum;
  input [15:0] old_word;
  input [15:0] new_word;
  begin
    csum_patch = csum_fold({6'd0, sum} + {6'd0, ~old_word} + {6'd0, new_word});
  end
endfunction
