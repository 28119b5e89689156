// ===========================================================================
// ctc_cfg_view.v : configuration vector as 16-bit register words
// ===========================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_cfg_view #(
    parameter N_BOARDS = 16
) (
    input  wire [      `CTC_CFG_W(N_BOARDS)-1:0] i_cfg,
    output wire [16*`CTC_CFG_REGS(N_BOARDS)-1:0] o_words
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  // -------------------------------------------------------------------------
  // Global registers
  // -------------------------------------------------------------------------
  assign o_words[16*R_PHASE+:16]          = {10'd0, i_cfg[F_PHASE+:6]};
  assign o_words[16*R_DEAD_TIME+:16]      = {10'd0, i_cfg[F_DEAD_TIME+:6]};
  assign o_words[16*R_L1A_DELAY+:16]      = {12'd0, i_cfg[F_L1A_DELAY+:4]};
  assign o_words[16*R_SKEW_A+:16]         = {12'd0, i_cfg[F_SKEW_A+:4]};
  assign o_words[16*R_SKEW_B+:16]         = {12'd0, i_cfg[F_SKEW_B+:4]};
  assign o_words[16*R_SKEW_SEL+:16]       = {12'd0, i_cfg[F_SKEW_SEL+:4]};
  assign o_words[16*R_L1_LATENCY+:16]     = {7'd0, i_cfg[F_L1_LATENCY+:9]};
  assign o_words[16*R_WINDOW+:16]         = {9'd0, i_cfg[F_WIN_PRE+:3], 1'b0, i_cfg[F_WIN_LEN+:3]};
  assign o_words[16*R_ECR_LO+:16]         = i_cfg[F_ECR_LO+:16];
  assign o_words[16*R_ECR_HI+:16]         = {8'd0, i_cfg[F_ECR_HI+:8]};
  assign o_words[16*R_ROAD_WIDTH+:16]     = {14'd0, i_cfg[F_ROAD_WIDTH+:2]};
  assign o_words[16*R_BUSY_THR+:16]       = {11'd0, i_cfg[F_BUSY_THR+:5]};
  assign o_words[16*R_TP_WIDTH+:16]       = {10'd0, i_cfg[F_TP_WIDTH+:6]};
  assign o_words[16*R_CAL_COUNT+:16]      = {8'd0, i_cfg[F_CAL_COUNT+:8]};
  assign o_words[16*R_CAL_SPACING+:16]    = {8'd0, i_cfg[F_CAL_SPACING+:8]};
  assign o_words[16*R_HIST_BOARD+:16]     = {12'd0, i_cfg[F_HIST_BOARD+:4]};
  assign o_words[16*R_STREAM_EN+:16]      = {15'd0, i_cfg[F_STREAM_EN]};
  assign o_words[16*R_STREAM_SLOTS+:16]   = {11'd0, i_cfg[F_STREAM_SLOTS+:5]};
  assign o_words[16*R_DRIFT_EN+:16]       = {15'd0, i_cfg[F_DRIFT_EN]};
  assign o_words[16*R_GAP_BCID+:16]       = {4'd0, i_cfg[F_GAP_BCID+:12]};
  assign o_words[16*R_DRIFT_PERIOD+:16]   = {8'd0, i_cfg[F_DRIFT_PERIOD+:8]};
  assign o_words[16*R_DRIFT_XING+:16]     = {11'd0, i_cfg[F_DRIFT_XING+:5]};
  assign o_words[16*R_DRIFT_TARGET+:16]   = {10'd0, i_cfg[F_DRIFT_TARGET+:6]};
  assign o_words[16*R_DRIFT_AVG+:16]      = {13'd0, i_cfg[F_DRIFT_AVG+:3]};
  assign o_words[16*R_DRIFT_THR+:16]      = {12'd0, i_cfg[F_DRIFT_THR+:4]};
  assign o_words[16*R_DRIFT_CAP+:16]      = {12'd0, i_cfg[F_DRIFT_CAP+:4]};
  assign o_words[16*R_FAILOVER_EN+:16]    = {15'd0, i_cfg[F_FAILOVER_EN]};
  assign o_words[16*R_FCMD_PRIMARY+:16]   = {15'd0, i_cfg[F_FCMD_PRIMARY]};
  assign o_words[16*R_FAILOVER_LIMIT+:16] = {8'd0, i_cfg[F_FAILOVER_LIMIT+:8]};
  assign o_words[16*R_R3_LATENCY+:16]     = {7'd0, i_cfg[F_R3_LATENCY+:9]};
  assign o_words[16*R_R3_BUFFERS+:16]     = {11'd0, i_cfg[F_R3_BUFFERS+:5]};
  assign o_words[16*R_NOISE_FIRST+:16]    = {4'd0, i_cfg[F_NOISE_FIRST+:12]};
  assign o_words[16*R_NOISE_LAST+:16]     = {4'd0, i_cfg[F_NOISE_LAST+:12]};
  assign o_words[16*R_NOISE_PERIOD+:16]   = {12'd0, i_cfg[F_NOISE_PERIOD+:4]};
  assign o_words[16*R_NOISE_THR+:16]      = i_cfg[F_NOISE_THR+:16];
  assign o_words[16*R_NOISE_AUTOMASK+:16] = {15'd0, i_cfg[F_NOISE_AUTOMASK]};
  assign o_words[16*R_NOISE_LIMIT+:16]    = {7'd0, i_cfg[F_NOISE_LIMIT+:9]};

  generate
    if (N_BOARDS < 16) begin : g_mask_pad
      assign o_words[16*R_TP_MASK+:16] = {{(16 - N_BOARDS) {1'b0}}, i_cfg[F_TP_MASK+:N_BOARDS]};
    end else begin : g_mask_full
      assign o_words[16*R_TP_MASK+:16] = i_cfg[F_TP_MASK+:16];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Board and channel registers
  // -------------------------------------------------------------------------
  genvar board;
  genvar channel;
  generate
    for (board = 0; board < N_BOARDS; board = board + 1) begin : g_tp_delay
      assign o_words[16*(R_TP_DELAY+board)+:16] = {
        5'd0, i_cfg[F_TP_COARSE+3*board+:3], 2'd0, i_cfg[F_TP_FINE+6*board+:6]
      };
    end

    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_ch_cfg
      assign o_words[16*(R_CH_CFG+channel)+:16] = {
        i_cfg[F_CH_MASK+channel],
        3'd0,
        i_cfg[F_CH_COARSE+4*channel+:4],
        2'd0,
        i_cfg[F_CH_FINE+6*channel+:6]
      };
    end
  endgenerate

endmodule
