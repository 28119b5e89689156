// ===========================================================================
// ctc_defs.vh : shared widths, fields and register addresses
// ===========================================================================
`ifndef CTC_DEFS_VH
`define CTC_DEFS_VH

// ---------------------------------------------------------------------------
// Time base
// ---------------------------------------------------------------------------
`define CTC_PHASES            10
`define CTC_PHASE_W           4
`define CTC_BINS              40
`define CTC_BIN_W             6
`define CTC_XING_W            16
`define CTC_BCID_W            12
`define CTC_BCID_LAST         12'd3563
`define CTC_BCID_HIST_DEPTH   32
`define CTC_L1ID_W            24

// ---------------------------------------------------------------------------
// Fast-command frame: data bit numbers d0..d10
// ---------------------------------------------------------------------------
`define CTC_FRAME_W           16
`define CTC_FC_DATA_W         11
`define CTC_FC_L1A            0
`define CTC_FC_BCR            1
`define CTC_FC_ECR            2
`define CTC_FC_TP             3
`define CTC_FC_CAL            4
`define CTC_FC_WR_VALID       5
`define CTC_FC_WR_FIRST       6
`define CTC_FC_NIBBLE_LSB     7
`define CTC_FC_NIBBLE_W       4
`define CTC_WR_FRAMES         8
`define CTC_CMD_QUEUE_DEPTH   16
// Frames travel XORed with this non-codeword pattern (interface 4.1)
`define CTC_FRAME_XOR         16'h5A35
// Failover run counts saturate at 255 (interface 4.8.5)
`define CTC_RUN_W             8

// ---------------------------------------------------------------------------
// Channel fields
// ---------------------------------------------------------------------------
`define CTC_CH_PER_BOARD      16
`define CTC_FINE_W            6
`define CTC_TOT_W             6
`define CTC_TOT_MAX           6'd63
`define CTC_COARSE_W          4
`define CTC_DEAD_W            6
`define CTC_FINE_LAST         6'd39

// ---------------------------------------------------------------------------
// Pending queues
// ---------------------------------------------------------------------------
`define CTC_PQ_DEPTH          6
`define CTC_TAG_W             5
`define CTC_CLOSE_XING        3

// ---------------------------------------------------------------------------
// Crossing record, REC_W = N_CH + 439
// ---------------------------------------------------------------------------
`define CTC_REC_SLOTS         32
`define CTC_SLOT_W            13
`define CTC_SLOT_FINE_LSB     0
`define CTC_SLOT_TOT_LSB      6
`define CTC_SLOT_DOUBLE       12
`define CTC_COUNT_W           9
`define CTC_REC_W(nch)        ((nch) + 439)
`define CTC_REC_MAP_LSB       0
`define CTC_REC_SLOT_LSB(nch) (nch)
`define CTC_REC_BCID_LSB(nch) ((nch) + 416)
`define CTC_REC_COUNT_LSB(nch) ((nch) + 428)
`define CTC_REC_TRUNC(nch)    ((nch) + 437)
`define CTC_REC_OVF(nch)      ((nch) + 438)

// ---------------------------------------------------------------------------
// Level-1 buffer
// ---------------------------------------------------------------------------
`define CTC_L1_DEPTH          512
`define CTC_L1_ADDR_W         9
`define CTC_ECC_DATA_W        64
`define CTC_ECC_CODE_W        72
`define CTC_L1_TAG_W          7
`define CTC_L1_WORDS(nch)     (((nch) + 439 + 7 + 63) / 64)
`define CTC_REC_FLAG_NODATA   0
`define CTC_REC_FLAG_SBE      1
`define CTC_REC_FLAG_DBE      2
`define CTC_REC_FLAG_W        3

// ---------------------------------------------------------------------------
// Windows and latency
// ---------------------------------------------------------------------------
`define CTC_WIN_LEN_W         3
`define CTC_WIN_MAX           5
`define CTC_LAT_W             9
`define CTC_LAT_MIN           9'd16
`define CTC_LAT_MAX           9'd480

// ---------------------------------------------------------------------------
// Derandomizer and busy
// ---------------------------------------------------------------------------
`define CTC_SLOTS             16
`define CTC_SLOT_ID_W         4
`define CTC_DESC_DEPTH        128
`define CTC_DESC_SINGLE       112
`define CTC_RUN_CNT_W         32
`define CTC_BUSY_THR_W        5
`define CTC_REQ_LIMIT         112

// Decision phases, as the phase input shows them a cycle late
`define CTC_L1A_PHASE         4'd8
`define CTC_FRAME_PHASE       4'd1

// Admitted requests, refused requests and refused runs
`define CTC_PEND_ADDR_W       5
`define CTC_REFUSED_DEPTH     16
`define CTC_RUNQ_DEPTH        32
`define CTC_RUNQ_FOLLOW       15
`define CTC_REFUSED_CNT_W     16

// Event flags, in header-1 order from bit 27 down, then header 0 bit 27 on
// top, which header 1 does not carry
`define CTC_EVF_L1ID_NA       7
`define CTC_EVF_BUSY          6
`define CTC_EVF_LOST          6
`define CTC_EVF_BCID_NA       5
`define CTC_EVF_NODATA        4
`define CTC_EVF_DBE           3
`define CTC_EVF_SBE           2
`define CTC_EVF_TRUNC         1
`define CTC_EVF_OVF           0
`define CTC_EVF_HDR1_W        7
`define CTC_EVF_W             8

// ---------------------------------------------------------------------------
// Event words
// ---------------------------------------------------------------------------
`define CTC_WORD_W            32
`define CTC_WT_HDR0           4'hA
`define CTC_WT_HDR1           4'hB
`define CTC_WT_XING           4'hC
`define CTC_WT_HIT            4'h8
`define CTC_WT_TRAILER        4'hE
`define CTC_WT_FRAME_HDR0     4'h9
`define CTC_WT_FRAME_HDR1     4'hD

// ---------------------------------------------------------------------------
// Streaming
// ---------------------------------------------------------------------------
`define CTC_FRAME_XINGS       4
`define CTC_FRAME_LEN_W       3
`define CTC_FRAME_NUM_W       24
`define CTC_STREAM_LAG        13
`define CTC_STREAM_SLOTS_W    5

// ---------------------------------------------------------------------------
// Regional readout requests (interface 18)
// ---------------------------------------------------------------------------
`define CTC_R3_MASK_W         4
`define CTC_R3_NUM_W          24
`define CTC_R3_BUFFERS        16
`define CTC_R3_BUF_W          4
`define CTC_R3_BUFFERS_W      5
`define CTC_R3_QUEUE_DEPTH    16
`define CTC_R3_COUNT_LAG      4
`define CTC_WT_PKT_HDR0       4'h6
`define CTC_WT_PKT_HDR1       4'h7
// Packet flags, in header-1 order from bit 27 down
`define CTC_PKF_LOST          6
`define CTC_PKF_FLOSS         5
`define CTC_PKF_NODATA        4
`define CTC_PKF_DBE           3
`define CTC_PKF_SBE           2
`define CTC_PKF_TRUNC         1
`define CTC_PKF_OVF           0
`define CTC_PKF_W             7

// ---------------------------------------------------------------------------
// Drift tracking
// ---------------------------------------------------------------------------
`define CTC_GAP_BCID_MIN      12'd3444
`define CTC_DRIFT_PROC        4
`define CTC_DRIFT_READY       40
`define CTC_DRIFT_STROBE_PRE  21
`define CTC_DRIFT_PERIOD_W    8
`define CTC_DRIFT_XING_W      5
`define CTC_DRIFT_AVG_W       3
`define CTC_DRIFT_AVG_MAX     3'd4
`define CTC_DRIFT_THR_W       4
`define CTC_DRIFT_CAP_W       4
`define CTC_DRIFT_ERR_W       8
`define CTC_DRIFT_SUM_W       9
`define CTC_DRIFT_CNT_W       5
`define CTC_DRIFT_NET_W       8

// ---------------------------------------------------------------------------
// Trigger primitives
// ---------------------------------------------------------------------------
`define CTC_TRIG_LATENCY      24
`define CTC_MAP_DELAY         16
`define CTC_REC_DELAY         11
`define CTC_MAX_CAND          4
`define CTC_STRIP_W           6
`define CTC_LAYERS            4
`define CTC_ROAD_W_W          2

// ---------------------------------------------------------------------------
// Test pulses
// ---------------------------------------------------------------------------
`define CTC_TP_COARSE_W       3
`define CTC_TP_WIDTH_W        6
`define CTC_CAL_W             8
`define CTC_TP_BUSY_XINGS     10

// ---------------------------------------------------------------------------
// Noise monitor
// ---------------------------------------------------------------------------
`define CTC_NOISE_CNT_W       16
`define CTC_NOISE_PERIOD_W    4
`define CTC_NOISE_PERIOD_MAX  12
`define CTC_NOISE_LIMIT_W     9
`define CTC_NOISE_BCID_MAX    3546
`define CTC_NOISE_GUARD       8
`define CTC_NOISE_DECIDE      1024
`define CTC_NOISE_NUM_W       16

// ---------------------------------------------------------------------------
// Histograms
// ---------------------------------------------------------------------------
`define CTC_HIST_W            16
`define CTC_TRIPLE_W          24
`define CTC_BCID_BINS         3564
`define CTC_TB_COUNT_W        5
`define CTC_SWAP_GUARD        16

// ---------------------------------------------------------------------------
// Commit groups: delay in cycles from the cycle after o_orbit
// ---------------------------------------------------------------------------
`define CTC_CDLY_EDGE         0
`define CTC_CDLY_DESKEW       1
`define CTC_CDLY_COINC        9
`define CTC_CDLY_SCAN         35
`define CTC_CDLY_MAX          40

// ---------------------------------------------------------------------------
// Register bus
// ---------------------------------------------------------------------------
`define CTC_REG_AW            16
`define CTC_REG_DW            16
`define CTC_REG_TIMEOUT       64
`define CTC_CHIP_ID           16'hC7C1
`define CTC_VERSION           16'h0150

// ---------------------------------------------------------------------------
// Register map
// ---------------------------------------------------------------------------
`define CTC_A_CHIP_ID         16'h0000
`define CTC_A_VERSION         16'h0001
`define CTC_A_CMD             16'h0002
`define CTC_A_CFG_STATUS      16'h0003
`define CTC_A_SCRUB_CNT       16'h0004
`define CTC_A_RANGE_ERR_CNT   16'h0005
`define CTC_A_COMMIT_CNT      16'h0006
`define CTC_A_COMMIT_REF_CNT  16'h0007

`define CTC_A_PHASE           16'h0010
`define CTC_A_DEAD_TIME       16'h0011
`define CTC_A_L1A_DELAY       16'h0012
`define CTC_A_SKEW_A          16'h0013
`define CTC_A_SKEW_B          16'h0014
`define CTC_A_SKEW_SEL        16'h0015
`define CTC_A_L1_LATENCY      16'h0016
`define CTC_A_WINDOW          16'h0017
`define CTC_A_ECR_RESET_LO    16'h0018
`define CTC_A_ECR_RESET_HI    16'h0019
`define CTC_A_ROAD_WIDTH      16'h001A
`define CTC_A_BUSY_THRESHOLD  16'h001B
`define CTC_A_TP_BOARD_MASK   16'h001C
`define CTC_A_TP_WIDTH        16'h001D
`define CTC_A_CAL_COUNT       16'h001E
`define CTC_A_CAL_SPACING     16'h001F
`define CTC_A_HIST_BOARD      16'h0020
`define CTC_A_STREAM_EN       16'h0021
`define CTC_A_STREAM_SLOTS    16'h0022
`define CTC_A_DRIFT_EN        16'h0023
`define CTC_A_GAP_BCID        16'h0024
`define CTC_A_DRIFT_PERIOD    16'h0025
`define CTC_A_DRIFT_XING      16'h0026
`define CTC_A_DRIFT_TARGET    16'h0027
`define CTC_A_DRIFT_AVG       16'h0028
`define CTC_A_DRIFT_THRESHOLD 16'h0029
`define CTC_A_DRIFT_CAPTURE   16'h002A
`define CTC_A_FAILOVER_EN     16'h002B
`define CTC_A_FCMD_PRIMARY    16'h002C
`define CTC_A_FAILOVER_LIMIT  16'h002D
`define CTC_A_R3_LATENCY      16'h002E
`define CTC_A_R3_BUFFERS      16'h002F
// End of the global static range
`define CTC_A_GLOBAL_LAST     `CTC_A_R3_BUFFERS
`define CTC_A_TP_DELAY        16'h0030
`define CTC_A_NOISE_FIRST     16'h0040
`define CTC_A_NOISE_LAST      16'h0041
`define CTC_A_NOISE_PERIOD    16'h0042
`define CTC_A_NOISE_THRESHOLD 16'h0043
`define CTC_A_NOISE_AUTOMASK  16'h0044
`define CTC_A_NOISE_LIMIT     16'h0045
`define CTC_A_CH_CFG          16'h0100

`define CTC_A_TIMING_STATUS   16'h0200
`define CTC_A_FRAME_SBE_CNT   16'h0201
`define CTC_A_FRAME_DBE_CNT   16'h0202
`define CTC_A_WRITE_ERR_CNT   16'h0203
`define CTC_A_ORBIT_ERR_CNT   16'h0204
`define CTC_A_STROBE_ERR_CNT  16'h0205
`define CTC_A_BCID            16'h0206
`define CTC_A_EVCNT_LO        16'h0207
`define CTC_A_EVCNT_HI        16'h0208
`define CTC_A_XING            16'h0209
`define CTC_A_FRAME_NUM_LO    16'h020A
`define CTC_A_FRAME_NUM_HI    16'h020B
`define CTC_A_R3_NUM_LO       16'h020C
`define CTC_A_R3_NUM_HI       16'h020D
`define CTC_A_R3_MASK_ERR_CNT 16'h020E
`define CTC_A_DROP_CNT        16'h0210
`define CTC_A_L1_SBE_CNT      16'h0220
`define CTC_A_L1_DBE_CNT      16'h0221
`define CTC_A_L1_STALE_CNT    16'h0222
`define CTC_A_READOUT_STATUS  16'h0228
`define CTC_A_BUSY_EVENT_CNT  16'h0229
`define CTC_A_STREAM_LOST_CNT 16'h022A
`define CTC_A_R3_LOST_CNT     16'h022B
`define CTC_A_TP_IGNORED_CNT  16'h0230
`define CTC_A_TP_STATUS       16'h0231
`define CTC_A_SCAN_STATUS     16'h0238
`define CTC_A_HIST_LOST_CNT   16'h0239
`define CTC_A_SWAP_XING       16'h023A
`define CTC_A_DRIFT_STATUS    16'h0240
`define CTC_A_GAP_SENT_CNT    16'h0241
`define CTC_A_GAP_SKIP_CNT    16'h0242
`define CTC_A_GAP_VOID_CNT    16'h0243
`define CTC_A_DRIFT_REJ_CNT   16'h0244
`define CTC_A_MOVE_APPL_CNT   16'h0245
`define CTC_A_MOVE_REF_CNT    16'h0246
`define CTC_A_MOVE_DROP_CNT   16'h0247
`define CTC_A_FAILOVER_STATUS 16'h0250
`define CTC_A_A_MISS_CNT      16'h0251
`define CTC_A_A_SBE_CNT       16'h0252
`define CTC_A_A_DBE_CNT       16'h0253
`define CTC_A_B_MISS_CNT      16'h0254
`define CTC_A_B_SBE_CNT       16'h0255
`define CTC_A_B_DBE_CNT       16'h0256
`define CTC_A_SWITCH_CNT      16'h0257
`define CTC_A_SUBST_CNT       16'h0258
`define CTC_A_MISMATCH_CNT    16'h0259
`define CTC_A_NOISE_STATUS    16'h0260
`define CTC_A_NOISE_BANK_NUM  16'h0261
`define CTC_A_NOISE_INTERVAL  16'h0262
`define CTC_A_NOISE_SKIP_CNT  16'h0263
`define CTC_A_NOISE_CUT_CNT   16'h0264
`define CTC_A_NOISE_MASK_CNT  16'h0265
`define CTC_A_NOISE_FLAG_CNT  16'h0266
`define CTC_A_NOISE_FLAGGED   16'h0270
`define CTC_A_AUTO_MASK       16'h0280
`define CTC_A_DRIFT_NET       16'h0300
`define CTC_A_TRIPLE          16'h0400
`define CTC_A_NOISE_COUNT     16'h0500
`define CTC_A_BCID_HIST       16'h1000
`define CTC_A_FINE_HIST       16'h4000
`define CTC_A_ACTIVE          16'h8000

// Command register bits
`define CTC_CMD_COMMIT        0
`define CTC_CMD_SWAP          1
`define CTC_CMD_RELEASE       2
`define CTC_CMD_CLEAR         3
`define CTC_CMD_NOISE_RELEASE 4

// Static register reset values
`define CTC_RST_DEAD_TIME     6'd4
`define CTC_RST_SKEW_SEL      4'hC
`define CTC_RST_L1_LATENCY    9'd400
`define CTC_RST_WIN_LEN       3'd3
`define CTC_RST_WIN_PRE       3'd1
`define CTC_RST_ROAD_WIDTH    2'd1
`define CTC_RST_BUSY_THR      5'd2
`define CTC_RST_TP_WIDTH      6'd8
`define CTC_RST_CAL_COUNT     8'd1
`define CTC_RST_CAL_SPACING   8'd16
`define CTC_RST_STREAM_SLOTS  5'd8
`define CTC_RST_GAP_BCID      12'd3500
`define CTC_RST_DRIFT_PERIOD  8'd1
`define CTC_RST_DRIFT_XING    5'd10
`define CTC_RST_DRIFT_AVG     3'd2
`define CTC_RST_DRIFT_THR     4'd1
`define CTC_RST_DRIFT_CAPTURE 4'd4
`define CTC_RST_FAILOVER_EN   1'b1
`define CTC_RST_FCMD_PRIMARY  1'b0
`define CTC_RST_FAILOVER_LIM  8'd16
`define CTC_RST_NOISE_FIRST   12'd3444
`define CTC_RST_NOISE_LAST    12'd3546
`define CTC_RST_NOISE_PERIOD  4'd4
`define CTC_RST_NOISE_THR     16'd100
`define CTC_RST_NOISE_LIMIT   9'd16

`endif
