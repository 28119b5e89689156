// ===========================================================================
// ctc_cfg_fields.vh : static register fields in the configuration vector
// ===========================================================================
// Included inside a module body that defines N_BOARDS and N_CH. Each module
// uses only part of the map, so unused-parameter warnings are off here.
/* verilator lint_off UNUSEDPARAM */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"

// ---------------------------------------------------------------------------
// Field offsets
// ---------------------------------------------------------------------------
localparam F_PHASE = 0;
localparam F_DEAD_TIME = 6;
localparam F_L1A_DELAY = 12;
localparam F_SKEW_A = 16;
localparam F_SKEW_B = 20;
localparam F_SKEW_SEL = 24;
localparam F_L1_LATENCY = 28;
localparam F_WIN_LEN = 37;
localparam F_WIN_PRE = 40;
localparam F_ECR_LO = 43;
localparam F_ECR_HI = 59;
localparam F_ROAD_WIDTH = 67;
localparam F_BUSY_THR = 69;
localparam F_TP_WIDTH = 74;
localparam F_CAL_COUNT = 80;
localparam F_CAL_SPACING = 88;
localparam F_HIST_BOARD = 96;
localparam F_STREAM_EN = 100;
localparam F_STREAM_SLOTS = 101;
localparam F_DRIFT_EN = 106;
localparam F_GAP_BCID = 107;
localparam F_DRIFT_PERIOD = 119;
localparam F_DRIFT_XING = 127;
localparam F_DRIFT_TARGET = 132;
localparam F_DRIFT_AVG = 138;
localparam F_DRIFT_THR = 141;
localparam F_DRIFT_CAP = 145;
localparam F_FAILOVER_EN = 149;
localparam F_FCMD_PRIMARY = 150;
localparam F_FAILOVER_LIMIT = 151;
localparam F_NOISE_FIRST = 159;
localparam F_NOISE_LAST = 171;
localparam F_NOISE_PERIOD = 183;
localparam F_NOISE_THR = 187;
localparam F_NOISE_AUTOMASK = 203;
localparam F_NOISE_LIMIT = 204;
localparam F_R3_LATENCY = 213;
localparam F_R3_BUFFERS = 222;
localparam F_TP_MASK = 227;
localparam F_TP_FINE = F_TP_MASK + N_BOARDS;
localparam F_TP_COARSE = F_TP_FINE + 6 * N_BOARDS;
localparam F_CH_MASK = F_TP_COARSE + 3 * N_BOARDS;
localparam F_CH_FINE = F_CH_MASK + N_CH;
localparam F_CH_COARSE = F_CH_FINE + 6 * N_CH;
localparam CFG_W = F_CH_COARSE + 4 * N_CH;

// ---------------------------------------------------------------------------
// Register numbers
// ---------------------------------------------------------------------------
// Globals follow their addresses from 0x0010, then from 0x0040, then
// TP_DELAY, then CH_CFG.
localparam R_PHASE = 0;
localparam R_DEAD_TIME = 1;
localparam R_L1A_DELAY = 2;
localparam R_SKEW_A = 3;
localparam R_SKEW_B = 4;
localparam R_SKEW_SEL = 5;
localparam R_L1_LATENCY = 6;
localparam R_WINDOW = 7;
localparam R_ECR_LO = 8;
localparam R_ECR_HI = 9;
localparam R_ROAD_WIDTH = 10;
localparam R_BUSY_THR = 11;
localparam R_TP_MASK = 12;
localparam R_TP_WIDTH = 13;
localparam R_CAL_COUNT = 14;
localparam R_CAL_SPACING = 15;
localparam R_HIST_BOARD = 16;
localparam R_STREAM_EN = 17;
localparam R_STREAM_SLOTS = 18;
localparam R_DRIFT_EN = 19;
localparam R_GAP_BCID = 20;
localparam R_DRIFT_PERIOD = 21;
localparam R_DRIFT_XING = 22;
localparam R_DRIFT_TARGET = 23;
localparam R_DRIFT_AVG = 24;
localparam R_DRIFT_THR = 25;
localparam R_DRIFT_CAP = 26;
localparam R_FAILOVER_EN = 27;
localparam R_FCMD_PRIMARY = 28;
localparam R_FAILOVER_LIMIT = 29;
localparam R_R3_LATENCY = 30;
localparam R_R3_BUFFERS = 31;
localparam R_NOISE_FIRST = 32;
localparam R_NOISE_LAST = 33;
localparam R_NOISE_PERIOD = 34;
localparam R_NOISE_THR = 35;
localparam R_NOISE_AUTOMASK = 36;
localparam R_NOISE_LIMIT = 37;
localparam R_GLOBALS = 38;
localparam R_TP_DELAY = R_GLOBALS;
localparam R_CH_CFG = R_TP_DELAY + N_BOARDS;
localparam N_REGS = R_CH_CFG + N_CH;

// ---------------------------------------------------------------------------
// Reset values
// ---------------------------------------------------------------------------
localparam [8:0] RST_R3_LATENCY = 9'd400;
localparam [4:0] RST_R3_BUFFERS = 5'd8;

localparam [CFG_W-1:0] CFG_RESET =
    ({{(CFG_W - 6) {1'b0}}, `CTC_RST_DEAD_TIME} << F_DEAD_TIME) |
    ({{(CFG_W - 4) {1'b0}}, `CTC_RST_SKEW_SEL} << F_SKEW_SEL) |
    ({{(CFG_W - 9) {1'b0}}, `CTC_RST_L1_LATENCY} << F_L1_LATENCY) |
    ({{(CFG_W - 3) {1'b0}}, `CTC_RST_WIN_LEN} << F_WIN_LEN) |
    ({{(CFG_W - 3) {1'b0}}, `CTC_RST_WIN_PRE} << F_WIN_PRE) |
    ({{(CFG_W - 2) {1'b0}}, `CTC_RST_ROAD_WIDTH} << F_ROAD_WIDTH) |
    ({{(CFG_W - 5) {1'b0}}, `CTC_RST_BUSY_THR} << F_BUSY_THR) |
    ({{(CFG_W - 6) {1'b0}}, `CTC_RST_TP_WIDTH} << F_TP_WIDTH) |
    ({{(CFG_W - 8) {1'b0}}, `CTC_RST_CAL_COUNT} << F_CAL_COUNT) |
    ({{(CFG_W - 8) {1'b0}}, `CTC_RST_CAL_SPACING} << F_CAL_SPACING) |
    ({{(CFG_W - 5) {1'b0}}, `CTC_RST_STREAM_SLOTS} << F_STREAM_SLOTS) |
    ({{(CFG_W - 12) {1'b0}}, `CTC_RST_GAP_BCID} << F_GAP_BCID) |
    ({{(CFG_W - 8) {1'b0}}, `CTC_RST_DRIFT_PERIOD} << F_DRIFT_PERIOD) |
    ({{(CFG_W - 5) {1'b0}}, `CTC_RST_DRIFT_XING} << F_DRIFT_XING) |
    ({{(CFG_W - 3) {1'b0}}, `CTC_RST_DRIFT_AVG} << F_DRIFT_AVG) |
    ({{(CFG_W - 4) {1'b0}}, `CTC_RST_DRIFT_THR} << F_DRIFT_THR) |
    ({{(CFG_W - 4) {1'b0}}, `CTC_RST_DRIFT_CAPTURE} << F_DRIFT_CAP) |
    ({{(CFG_W - 1) {1'b0}}, `CTC_RST_FAILOVER_EN} << F_FAILOVER_EN) |
    ({{(CFG_W - 1) {1'b0}}, `CTC_RST_FCMD_PRIMARY} << F_FCMD_PRIMARY) |
    ({{(CFG_W - 8) {1'b0}}, `CTC_RST_FAILOVER_LIM} << F_FAILOVER_LIMIT) |
    ({{(CFG_W - 12) {1'b0}}, `CTC_RST_NOISE_FIRST} << F_NOISE_FIRST) |
    ({{(CFG_W - 12) {1'b0}}, `CTC_RST_NOISE_LAST} << F_NOISE_LAST) |
    ({{(CFG_W - 4) {1'b0}}, `CTC_RST_NOISE_PERIOD} << F_NOISE_PERIOD) |
    ({{(CFG_W - 16) {1'b0}}, `CTC_RST_NOISE_THR} << F_NOISE_THR) |
    ({{(CFG_W - 9) {1'b0}}, `CTC_RST_NOISE_LIMIT} << F_NOISE_LIMIT) |
    ({{(CFG_W - 9) {1'b0}}, RST_R3_LATENCY} << F_R3_LATENCY) |
    ({{(CFG_W - 5) {1'b0}}, RST_R3_BUFFERS} << F_R3_BUFFERS) |
    ({{(CFG_W - N_BOARDS) {1'b0}}, {N_BOARDS{1'b1}}} << F_TP_MASK);
`pragma diagnostic pop
/* verilator lint_on UNUSEDPARAM */
