// Retransmission buffer widths and metadata row layout, after SID_W and CID_W

// Each unit uses a subset of these
/* verilator lint_off UNUSEDPARAM */

localparam GEN_W = 4;
localparam KEY_W = 18;

// Metadata row
localparam M_NEXT    = 0;
localparam M_LAST    = M_NEXT + CID_W;
localparam M_SEQ     = M_LAST + CID_W;
localparam M_LEN     = M_SEQ + SEQ_W;
localparam M_SUM     = M_LEN + LEN_W;
localparam M_SESSION = M_SUM + 16;
localparam M_GEN     = M_SESSION + SID_W;
localparam META_W    = M_GEN + GEN_W;

/* verilator lint_on UNUSEDPARAM */
