// Receive delivery queue, table and framing layouts, after SID_W and ROW_AW

// Each unit uses a subset of these
/* verilator lint_off UNUSEDPARAM */

localparam FQ_DEPTH = 32;
localparam FQ_AW = 5;
localparam VQ_DEPTH = FQ_DEPTH;
localparam VQ_AW = FQ_AW;

// Frame queue entry
localparam FQ_RAW = 0;
localparam FQ_BASE = 1;
localparam FQ_LEN = FQ_BASE + ROW_AW + 1;
localparam FQ_SID = FQ_LEN + 16;
localparam FQ_W = FQ_SID + SID_W;

// Template length-field entry
localparam TE_VALID = 0;
localparam TE_EN = 1;
localparam TE_OFF = 2;
localparam TE_WIDTH = TE_OFF + 7;
localparam TE_BE = TE_WIDTH + 3;
localparam TE_ADJ = TE_BE + 1;
localparam TE_W = TE_ADJ + 16;

// Per-session framing state
localparam FS_KNOWN = 0;
localparam FS_STARTED = 1;
localparam FS_REM = 2;
localparam FS_SEEN = FS_REM + 33;
localparam FS_FACC = FS_SEEN + 8;
localparam FS_FCNT = FS_FACC + 32;
localparam FS_W = FS_FCNT + 3;

/* verilator lint_on UNUSEDPARAM */
