// =============================================================================
// ctc_tpgen.v : test-pulse and calibration-burst generator
// =============================================================================
`include "ctc_defs.vh"

module ctc_tpgen #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base and released commands
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire                    i_tp,
    input wire                    i_cal,

    // Configuration
    input wire [                 N_BOARDS-1:0] i_tp_board_mask,
    input wire [      `CTC_BIN_W*N_BOARDS-1:0] i_tp_fine,
    input wire [`CTC_TP_COARSE_W*N_BOARDS-1:0] i_tp_coarse,
    input wire [          `CTC_TP_WIDTH_W-1:0] i_tp_width,
    input wire [               `CTC_CAL_W-1:0] i_cal_count,
    input wire [               `CTC_CAL_W-1:0] i_cal_spacing,

    // Strobe samples
    output wire [4*N_BOARDS-1:0] m_tp_samples,

    // Status registers
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output wire                   o_reg_ack,
    output wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam COARSE_W = `CTC_TP_COARSE_W;
  localparam HISTORY = (1 << COARSE_W) + 1;
  localparam [3:0] TAIL_XINGS = `CTC_TP_BUSY_XINGS;
  localparam [`CTC_PHASE_W-1:0] LAST_PHASE = `CTC_PHASES - 1;

  // ---------------------------------------------------------------------------
  // Word phase
  // ---------------------------------------------------------------------------
  // i_phase describes the previous port cycle, and the output register is
  // loaded for the next one. The phase of that word is registered from
  // i_phase + 3 to keep the adder off the sample path. The word of (0, 2) is
  // therefore left at 0, which no pulse can reach.
  reg  [`CTC_PHASE_W-1:0] phase_ahead;
  reg  [`CTC_PHASE_W-1:0] next_phase_reg;
  reg                     next_run_reg;
  wire [`CTC_PHASE_W-1:0] next_phase;
  wire                    word_run;
  wire                    boundary;

  always @* begin
    if (i_phase >= LAST_PHASE - 4'd2) begin
      phase_ahead = i_phase - (LAST_PHASE - 4'd2);
    end else begin
      phase_ahead = i_phase + 4'd3;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_phase_reg <= 4'd0;
      next_run_reg   <= 1'b0;
    end else begin
      next_phase_reg <= phase_ahead;
      next_run_reg   <= i_run;
    end
  end

  assign next_phase = next_phase_reg;
  assign word_run   = next_run_reg;

  // Crossing state moves on at the end of phase 9
  assign boundary   = word_run & (next_phase == 4'd0);

  // ---------------------------------------------------------------------------
  // Release and busy window
  // ---------------------------------------------------------------------------
  // TP acts before CAL in one crossing, so a CAL beside an accepted TP is
  // ignored.
  reg  busy_reg;
  wire tp_accept;
  wire cal_accept;
  wire accept;
  wire tp_ignored;
  wire cal_ignored;

  assign tp_accept   = i_tp & !busy_reg;
  assign cal_accept  = i_cal & !busy_reg & !i_tp;
  assign accept      = tp_accept | cal_accept;
  assign tp_ignored  = i_tp & busy_reg;
  assign cal_ignored = i_cal & (busy_reg | i_tp);

  // ---------------------------------------------------------------------------
  // Latched settings
  // ---------------------------------------------------------------------------
  reg [           N_BOARDS-1:0] mask_reg;
  reg [`CTC_BIN_W*N_BOARDS-1:0] fine_reg;
  reg [  COARSE_W*N_BOARDS-1:0] coarse_reg;
  reg [    `CTC_TP_WIDTH_W-1:0] width_reg;
  reg [         `CTC_CAL_W-1:0] spacing_reg;

  // Reset as well, so the idle strobes are known before the first release
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg    <= {N_BOARDS{1'b0}};
      fine_reg    <= {(`CTC_BIN_W * N_BOARDS) {1'b0}};
      coarse_reg  <= {(COARSE_W * N_BOARDS) {1'b0}};
      width_reg   <= {`CTC_TP_WIDTH_W{1'b0}};
      spacing_reg <= {`CTC_CAL_W{1'b0}};
    end else if (accept) begin
      mask_reg    <= i_tp_board_mask;
      fine_reg    <= i_tp_fine;
      coarse_reg  <= i_tp_coarse;
      width_reg   <= i_tp_width;
      spacing_reg <= i_cal_spacing;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst schedule
  // ---------------------------------------------------------------------------
  // pending_reg counts pulses still to schedule and countdown_reg the
  // crossings to the next one. After the last pulse tail_reg counts down the
  // ten crossings of the busy window.
  reg  [`CTC_CAL_W-1:0] pending_reg;
  reg  [`CTC_CAL_W-1:0] countdown_reg;
  reg  [           3:0] tail_reg;
  reg  [   HISTORY-1:0] sched_reg;
  wire                  burst_fire;
  wire [`CTC_CAL_W-1:0] burst_length;

  assign burst_fire   = (pending_reg != {`CTC_CAL_W{1'b0}}) & (countdown_reg <= 8'd1);
  assign burst_length = (i_cal_count == {`CTC_CAL_W{1'b0}}) ? 8'd0 : i_cal_count - 8'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      pending_reg   <= {`CTC_CAL_W{1'b0}};
      countdown_reg <= {`CTC_CAL_W{1'b0}};
      tail_reg      <= 4'd0;
      sched_reg     <= {HISTORY{1'b0}};
    end else if (boundary) begin
      sched_reg <= {sched_reg[HISTORY-2:0], burst_fire};
      if (burst_fire) begin
        pending_reg   <= pending_reg - 8'd1;
        countdown_reg <= spacing_reg;
        tail_reg      <= TAIL_XINGS;
      end else if (pending_reg != {`CTC_CAL_W{1'b0}}) begin
        countdown_reg <= countdown_reg - 8'd1;
      end else if (tail_reg != 4'd0) begin
        tail_reg <= tail_reg - 4'd1;
      end else begin
        busy_reg <= 1'b0;
      end
    end else if (accept) begin
      busy_reg      <= 1'b1;
      sched_reg[0]  <= 1'b1;
      pending_reg   <= cal_accept ? burst_length : 8'd0;
      countdown_reg <= i_cal_spacing;
      tail_reg      <= TAIL_XINGS;
    end
  end

  // ---------------------------------------------------------------------------
  // Board strobes
  // ---------------------------------------------------------------------------
  // A pulse scheduled at crossing p rises in crossing p + 1 + coarse. The
  // word of phase 0 is formed before the history moves on, so it looks one
  // entry lower.
  wire [HISTORY-2:0] start_view;

  assign start_view = (next_phase == 4'd0) ? sched_reg[HISTORY-2:0] : sched_reg[HISTORY-1:1];

  genvar board;

  for (board = 0; board < N_BOARDS; board = board + 1) begin : g_board
    wire start;

    assign start = mask_reg[board] & start_view[coarse_reg[board*COARSE_W+:COARSE_W]];

    ctc_tpgen_board u_board (
        .clk         (clk),
        .rst_n       (rst_n),
        .i_run       (word_run),
        .i_next_phase(next_phase),
        .i_start     (start),
        .i_fine      (fine_reg[board*`CTC_BIN_W+:`CTC_BIN_W]),
        .i_width     (width_reg),
        .o_samples   (m_tp_samples[4*board+:4])
    );
  end

  // ---------------------------------------------------------------------------
  // Ignored-command counter
  // ---------------------------------------------------------------------------
  // A clear and an ignored command in one cycle: the clear acts first, so
  // the command is still counted.
  reg  [`CTC_REG_DW-1:0] ignored_cnt_reg;
  reg                    ignored_flag_reg;
  wire [            1:0] ignored_now;
  wire [`CTC_REG_DW-1:0] ignored_base;
  wire [  `CTC_REG_DW:0] ignored_sum;

  assign ignored_now  = {1'b0, tp_ignored} + {1'b0, cal_ignored};
  assign ignored_base = i_clear ? {`CTC_REG_DW{1'b0}} : ignored_cnt_reg;
  assign ignored_sum  = {1'b0, ignored_base} + {{(`CTC_REG_DW - 1) {1'b0}}, ignored_now};

  always @(posedge clk) begin
    if (!rst_n) begin
      ignored_cnt_reg  <= {`CTC_REG_DW{1'b0}};
      ignored_flag_reg <= 1'b0;
    end else begin
      ignored_cnt_reg  <= ignored_sum[`CTC_REG_DW] ? {`CTC_REG_DW{1'b1}} :
                                                     ignored_sum[`CTC_REG_DW-1:0];
      ignored_flag_reg <= (ignored_flag_reg & !i_clear) | (ignored_now != 2'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  reg                    reg_ack_reg;
  reg  [`CTC_REG_DW-1:0] reg_rdata_reg;
  wire                   read_count;
  wire                   read_status;

  assign read_count  = i_reg_rd & (i_reg_addr == `CTC_A_TP_IGNORED_CNT);
  assign read_status = i_reg_rd & (i_reg_addr == `CTC_A_TP_STATUS);

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_count | read_status;
      if (read_count) begin
        reg_rdata_reg <= ignored_cnt_reg;
      end else if (read_status) begin
        reg_rdata_reg <= {{(`CTC_REG_DW - 2) {1'b0}}, ignored_flag_reg, busy_reg};
      end else begin
        reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule
