// rx parse frame tags and per-tag record layouts, after SID_W

// Each unit of rx parse uses a subset of these
/* verilator lint_off UNUSEDPARAM */

// Frame descriptor kinds towards rx deliver
localparam PFD_DROP = 2'd0;
localparam PFD_TCP = 2'd1;
localparam PFD_RAW = 2'd2;

// Frames in flight are named by a small tag so that late stages find their own
localparam FTAG_W = 3;
localparam FTAGS = 8;
localparam RAW_DELAY = 6;
localparam EVAL_DELAY = 8;
localparam EVQ_DEPTH = 4;
localparam EVQ_AW = 2;
localparam MIN_FRAME = 16'd60;

// Per-tag records: Ethernet, frame end, IPv4 header, TCP decision
localparam EA_MAC = 0;
localparam EA_GROUP = 1;
localparam EA_VLAN_OK = 2;
localparam EA_IPV4 = 3;
localparam EA_TAGGED = 4;
localparam EA_W = 5;
localparam FA_FCS_BAD = 0;
localparam FA_LEN = 1;
localparam FA_W = FA_LEN + 16;
localparam IA_VER_OK = 0;
localparam IA_IHL_OK = 1;
localparam IA_FRAG = 2;
localparam IA_TCP = 3;
localparam IA_DST_OK = 4;
localparam IA_CSUM_OK = 5;
localparam IA_TOTLEN = 6;
localparam IA_W = IA_TOTLEN + 16;
localparam DA_CAND = 0;
localparam DA_LEN_BAD = 1;
localparam DA_SID = 2;
localparam DA_POFF = DA_SID + SID_W;
localparam DA_PLEN = DA_POFF + 8;
localparam DA_W = DA_PLEN + 16;

/* verilator lint_on UNUSEDPARAM */
