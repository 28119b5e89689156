// ===========================================================================
// ctc_cfg_legal.v : register decode and legal-range check of one write
// ===========================================================================
`include "ctc_defs.vh"

module ctc_cfg_legal #(
    parameter N_BOARDS = 16
) (
    input  wire [15:0] i_addr,
    input  wire [15:0] i_data,
    output wire [ 8:0] o_index,
    output wire [15:0] o_value,
    output wire        o_accept,
    output wire        o_range_err,
    output wire        o_cmd
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  // -------------------------------------------------------------------------
  // Address decode
  // -------------------------------------------------------------------------
  localparam [4:0] BOARD_COUNT = N_BOARDS[4:0];
  localparam [8:0] CHANNEL_COUNT = N_CH[8:0];
  localparam [8:0] TP_DELAY_BASE = R_TP_DELAY[8:0];
  localparam [8:0] CH_CFG_BASE = R_CH_CFG[8:0];
  localparam [15:0] A_TP_DELAY = `CTC_A_TP_DELAY;
  localparam [15:0] A_CH_CFG = `CTC_A_CH_CFG;
  localparam [16:0] TP_MASK_ALL = (17'd1 << N_BOARDS) - 17'd1;
  localparam [4:0] SLOTS_MAX = `CTC_SLOTS;
  localparam [11:0] GAP_BCID_MIN = `CTC_GAP_BCID_MIN;
  localparam [11:0] GAP_BCID_MAX = `CTC_BCID_LAST;
  localparam [2:0] AVG_MAX = `CTC_DRIFT_AVG_MAX;
  localparam [15:0] A_NOISE_FIRST = `CTC_A_NOISE_FIRST;
  localparam [5:0] NOISE_BASE = R_NOISE_FIRST[5:0];
  localparam [11:0] NOISE_BCID_MAX = `CTC_NOISE_BCID_MAX;
  localparam [3:0] NOISE_PERIOD_MAX = `CTC_NOISE_PERIOD_MAX;
  localparam [8:0] NOISE_LIMIT_MAX = 9'd256;
  localparam [4:0] R3_BUFFERS_MAX = `CTC_R3_BUFFERS;

  wire               mapped;
  wire               is_global;
  wire               is_noise;
  wire               is_tp_delay;
  wire               is_ch_cfg;
  wire        [ 5:0] global_index;
  wire signed [31:0] global_number;

  assign is_global = (i_addr >= `CTC_A_PHASE) && (i_addr <= `CTC_A_GLOBAL_LAST);
  assign is_noise = (i_addr >= `CTC_A_NOISE_FIRST) && (i_addr <= `CTC_A_NOISE_LIMIT);
  assign is_tp_delay = (i_addr[15:4] == A_TP_DELAY[15:4]) && ({1'b0, i_addr[3:0]} < BOARD_COUNT);
  assign is_ch_cfg = (i_addr[15:8] == A_CH_CFG[15:8]) && ({1'b0, i_addr[7:0]} < CHANNEL_COUNT);
  assign global_index = is_noise ? NOISE_BASE + (i_addr[5:0] - A_NOISE_FIRST[5:0]) :
                                   {1'b0, i_addr[4:0] - 5'h10};
  assign global_number = $signed({26'd0, global_index});

  assign mapped = is_global || is_noise || is_tp_delay || is_ch_cfg;
  assign o_cmd = (i_addr == `CTC_A_CMD);
  assign o_index      = is_ch_cfg   ? CH_CFG_BASE + {1'b0, i_addr[7:0]} :
                        is_tp_delay ? TP_DELAY_BASE + {5'd0, i_addr[3:0]} :
                                      {3'd0, global_index};

  // -------------------------------------------------------------------------
  // Clamps and refusals
  // -------------------------------------------------------------------------
  wire [2:0] win_len;
  wire [2:0] win_pre_max;
  wire [2:0] win_pre;
  wire       win_err;

  assign win_len     = (i_data[2:0] == 3'd0) ? 3'd1 : (i_data[2:0] > 3'd5) ? 3'd5 : i_data[2:0];
  assign win_pre_max = win_len - 3'd1;
  assign win_pre     = (i_data[6:4] > win_pre_max) ? win_pre_max : i_data[6:4];
  assign win_err     = (win_len != i_data[2:0]) || (win_pre != i_data[6:4]);

  reg [15:0] value;
  reg        refuse;
  reg        clamp;

  always @* begin
    value  = 16'd0;
    refuse = 1'b0;
    clamp  = 1'b0;
    if (is_ch_cfg) begin
      value  = {i_data[15], 3'd0, i_data[11:8], 2'd0, i_data[5:0]};
      refuse = i_data[5:0] > `CTC_FINE_LAST;
    end else if (is_tp_delay) begin
      value  = {5'd0, i_data[10:8], 2'd0, i_data[5:0]};
      refuse = i_data[5:0] > `CTC_FINE_LAST;
    end else begin
      case (global_number)
        R_PHASE: begin
          value  = {10'd0, i_data[5:0]};
          refuse = i_data[5:0] > `CTC_FINE_LAST;
        end
        R_DEAD_TIME: value = {10'd0, i_data[5:0]};
        R_L1A_DELAY, R_SKEW_A, R_SKEW_B, R_SKEW_SEL, R_HIST_BOARD: begin
          value = {12'd0, i_data[3:0]};
        end
        R_L1_LATENCY: begin
          if (i_data[8:0] < `CTC_LAT_MIN) begin
            value = {7'd0, `CTC_LAT_MIN};
            clamp = 1'b1;
          end else if (i_data[8:0] > `CTC_LAT_MAX) begin
            value = {7'd0, `CTC_LAT_MAX};
            clamp = 1'b1;
          end else begin
            value = {7'd0, i_data[8:0]};
          end
        end
        R_WINDOW: begin
          value = {9'd0, win_pre, 1'b0, win_len};
          clamp = win_err;
        end
        R_ECR_LO: value = i_data;
        R_ECR_HI: value = {8'd0, i_data[7:0]};
        R_ROAD_WIDTH: begin
          value = {14'd0, (i_data[1:0] == 2'd3) ? 2'd2 : i_data[1:0]};
          clamp = i_data[1:0] == 2'd3;
        end
        R_BUSY_THR: begin
          value = {11'd0, (i_data[4:0] > 5'd16) ? 5'd16 : i_data[4:0]};
          clamp = i_data[4:0] > 5'd16;
        end
        R_TP_MASK: value = i_data & TP_MASK_ALL[15:0];
        R_TP_WIDTH: begin
          value = {10'd0, (i_data[5:0] == 6'd0) ? 6'd1 : i_data[5:0]};
          clamp = i_data[5:0] == 6'd0;
        end
        R_CAL_COUNT, R_CAL_SPACING: begin
          value = {8'd0, (i_data[7:0] == 8'd0) ? 8'd1 : i_data[7:0]};
          clamp = i_data[7:0] == 8'd0;
        end
        R_STREAM_EN: value = {15'd0, i_data[0]};
        R_STREAM_SLOTS: begin
          value = {11'd0, (i_data[4:0] > SLOTS_MAX) ? SLOTS_MAX : i_data[4:0]};
          clamp = i_data[4:0] > SLOTS_MAX;
        end
        R_DRIFT_EN: value = {15'd0, i_data[0]};
        R_GAP_BCID: begin
          if (i_data[11:0] < GAP_BCID_MIN) begin
            value = {4'd0, GAP_BCID_MIN};
            clamp = 1'b1;
          end else if (i_data[11:0] > GAP_BCID_MAX) begin
            value = {4'd0, GAP_BCID_MAX};
            clamp = 1'b1;
          end else begin
            value = {4'd0, i_data[11:0]};
          end
        end
        R_DRIFT_PERIOD: begin
          value = {8'd0, (i_data[7:0] == 8'd0) ? 8'd1 : i_data[7:0]};
          clamp = i_data[7:0] == 8'd0;
        end
        R_DRIFT_XING: value = {11'd0, i_data[4:0]};
        R_DRIFT_TARGET: begin
          value  = {10'd0, i_data[5:0]};
          refuse = i_data[5:0] > `CTC_FINE_LAST;
        end
        R_DRIFT_AVG: begin
          value = {13'd0, (i_data[2:0] > AVG_MAX) ? AVG_MAX : i_data[2:0]};
          clamp = i_data[2:0] > AVG_MAX;
        end
        R_DRIFT_THR: begin
          value = {12'd0, (i_data[3:0] == 4'd0) ? 4'd1 : i_data[3:0]};
          clamp = i_data[3:0] == 4'd0;
        end
        R_DRIFT_CAP: value = {12'd0, i_data[3:0]};
        R_FAILOVER_EN, R_FCMD_PRIMARY: value = {15'd0, i_data[0]};
        R_FAILOVER_LIMIT: begin
          value = {8'd0, (i_data[7:0] == 8'd0) ? 8'd1 : i_data[7:0]};
          clamp = i_data[7:0] == 8'd0;
        end
        R_R3_LATENCY: begin
          if (i_data[8:0] < `CTC_LAT_MIN) begin
            value = {7'd0, `CTC_LAT_MIN};
            clamp = 1'b1;
          end else if (i_data[8:0] > `CTC_LAT_MAX) begin
            value = {7'd0, `CTC_LAT_MAX};
            clamp = 1'b1;
          end else begin
            value = {7'd0, i_data[8:0]};
          end
        end
        R_R3_BUFFERS: begin
          if (i_data[4:0] == 5'd0) begin
            value = 16'd1;
            clamp = 1'b1;
          end else if (i_data[4:0] > R3_BUFFERS_MAX) begin
            value = {11'd0, R3_BUFFERS_MAX};
            clamp = 1'b1;
          end else begin
            value = {11'd0, i_data[4:0]};
          end
        end
        R_NOISE_FIRST, R_NOISE_LAST: begin
          value = {4'd0, (i_data[11:0] > NOISE_BCID_MAX) ? NOISE_BCID_MAX : i_data[11:0]};
          clamp = i_data[11:0] > NOISE_BCID_MAX;
        end
        R_NOISE_PERIOD: begin
          value = {12'd0, (i_data[3:0] > NOISE_PERIOD_MAX) ? NOISE_PERIOD_MAX : i_data[3:0]};
          clamp = i_data[3:0] > NOISE_PERIOD_MAX;
        end
        R_NOISE_THR: value = i_data;
        R_NOISE_AUTOMASK: value = {15'd0, i_data[0]};
        R_NOISE_LIMIT: begin
          value = {7'd0, (i_data[8:0] > NOISE_LIMIT_MAX) ? NOISE_LIMIT_MAX : i_data[8:0]};
          clamp = i_data[8:0] > NOISE_LIMIT_MAX;
        end
        default: value = 16'd0;
      endcase
    end
  end

  assign o_value     = value;
  assign o_accept    = mapped && !refuse;
  assign o_range_err = mapped && (refuse || clamp);

endmodule
