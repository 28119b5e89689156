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
    input wire [ `CTC_BCID_W-1:0] i_bcid,
    input wire                    i_orbit,

    // Gap pulses of drift tracking
    input  wire                           i_drift_en,
    input  wire [        `CTC_BCID_W-1:0] i_gap_bcid,
    input  wire [`CTC_DRIFT_PERIOD_W-1:0] i_drift_period,
    input  wire [  `CTC_DRIFT_XING_W-1:0] i_drift_xing,
    input  wire                           i_moves_waiting,
    output wire                           o_gap_fire,
    output wire [           N_BOARDS-1:0] o_gap_mask,

    // Configuration
    input wire [                 N_BOARDS-1:0] i_tp_board_mask,
    input wire [      `CTC_BIN_W*N_BOARDS-1:0] i_tp_fine,
    input wire [`CTC_TP_COARSE_W*N_BOARDS-1:0] i_tp_coarse,
    input wire [          `CTC_TP_WIDTH_W-1:0] i_tp_width,
    input wire [               `CTC_CAL_W-1:0] i_cal_count,
    input wire [               `CTC_CAL_W-1:0] i_cal_spacing,

    // Strobe samples and busy window
    output wire [4*N_BOARDS-1:0] m_tp_samples,
    output wire                  o_busy,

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
  localparam PERIOD_W = `CTC_DRIFT_PERIOD_W;
  localparam GAP_W = N_BOARDS + (`CTC_BIN_W + COARSE_W) * N_BOARDS + `CTC_TP_WIDTH_W;

  // Latest gap pulse whose walk and hits all stay inside the gap
  localparam [`CTC_BCID_W:0] GAP_SUM_LAST = `CTC_BCID_LAST - 5 - `CTC_DRIFT_PROC;
  localparam [`CTC_BCID_W-1:0] GAP_BCID_LAST = `CTC_BCID_LAST - 25;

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
  // Gap settings
  // ---------------------------------------------------------------------------
  // The TP values committed with DRIFT_EN load in the same cycle as DRIFT_EN,
  // so the first cycle that shows DRIFT_EN high also shows them.
  reg              drift_en_reg;
  wire             enabling;
  wire [GAP_W-1:0] gap_load;
  wire [GAP_W-1:0] gap_copy_a;
  wire [GAP_W-1:0] gap_copy_b;
  wire [GAP_W-1:0] gap_copy_c;
  wire [GAP_W-1:0] gap_vote;

  always @(posedge clk) begin
    if (!rst_n) begin
      drift_en_reg <= 1'b0;
    end else begin
      drift_en_reg <= i_drift_en;
    end
  end

  assign enabling = i_drift_en & !drift_en_reg;
  assign gap_load = {GAP_W{enabling}};

  // Three copies, each rewritten from its own vote every cycle
  ctc_cfg_tmr_copy #(
      .WIDTH(GAP_W)
  ) u_gap_copy_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(gap_copy_b),
      .i_other_b(gap_copy_c),
      .i_load   (gap_load),
      .i_shadow ({i_tp_board_mask, i_tp_fine, i_tp_coarse, i_tp_width}),
      .o_copy   (gap_copy_a)
  );

  ctc_cfg_tmr_copy #(
      .WIDTH(GAP_W)
  ) u_gap_copy_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(gap_copy_a),
      .i_other_b(gap_copy_c),
      .i_load   (gap_load),
      .i_shadow ({i_tp_board_mask, i_tp_fine, i_tp_coarse, i_tp_width}),
      .o_copy   (gap_copy_b)
  );

  ctc_cfg_tmr_copy #(
      .WIDTH(GAP_W)
  ) u_gap_copy_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(gap_copy_a),
      .i_other_b(gap_copy_b),
      .i_load   (gap_load),
      .i_shadow ({i_tp_board_mask, i_tp_fine, i_tp_coarse, i_tp_width}),
      .o_copy   (gap_copy_c)
  );

  assign gap_vote = (gap_copy_a & gap_copy_b) | (gap_copy_a & gap_copy_c) |
                    (gap_copy_b & gap_copy_c);

  wire [           N_BOARDS-1:0] gap_mask;
  wire [`CTC_BIN_W*N_BOARDS-1:0] gap_fine;
  wire [  COARSE_W*N_BOARDS-1:0] gap_coarse;
  wire [    `CTC_TP_WIDTH_W-1:0] gap_width;

  assign {gap_mask, gap_fine, gap_coarse, gap_width} = gap_vote;
  assign o_gap_mask = gap_mask;

  // ---------------------------------------------------------------------------
  // Orbit count
  // ---------------------------------------------------------------------------
  // DRIFT_PERIOD of a commit at boundary B shows one cycle after the orbit
  // pulse, so the count steps in that cycle. The incremented count is kept
  // ready in its own register to keep the adder apart from the compare.
  reg                 orbit_seen_reg;
  reg  [PERIOD_W-1:0] orbit_count_reg;
  reg  [PERIOD_W-1:0] orbit_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_seen_reg  <= 1'b0;
      orbit_count_reg <= {PERIOD_W{1'b0}};
      orbit_next_reg  <= {{(PERIOD_W - 1) {1'b0}}, 1'b1};
    end else begin
      orbit_seen_reg <= i_orbit;
      if (enabling) begin
        orbit_count_reg <= {PERIOD_W{1'b0}};
        orbit_next_reg  <= {{(PERIOD_W - 1) {1'b0}}, 1'b1};
      end else begin
        if (orbit_seen_reg) begin
          orbit_count_reg <= (orbit_next_reg >= i_drift_period) ? {PERIOD_W{1'b0}} :
                                                                  orbit_next_reg;
        end
        orbit_next_reg <= orbit_count_reg + {{(PERIOD_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gap decision
  // ---------------------------------------------------------------------------
  // Decided in phase 1 of crossing G, one cycle ahead of the release of G.
  // The late sum is formed in phase 0, whose BCID phase 1 still shows.
  reg  [`CTC_BCID_W:0] gap_sum_reg;
  reg                  busy_reg;
  wire                 gap_due;
  wire                 gap_late;
  wire                 gap_fire;
  wire                 gap_skip;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_sum_reg <= {(`CTC_BCID_W + 1) {1'b0}};
    end else begin
      gap_sum_reg <= {1'b0, i_bcid} +
                     {{(`CTC_BCID_W + 1 - `CTC_DRIFT_XING_W) {1'b0}}, i_drift_xing};
    end
  end

  assign gap_due  = i_run & (i_phase == 4'd1) & i_drift_en & (i_bcid == i_gap_bcid) &
                    (orbit_count_reg == {PERIOD_W{1'b0}});
  assign gap_late = (gap_sum_reg > GAP_SUM_LAST) | (i_bcid > GAP_BCID_LAST);
  assign gap_fire = gap_due & !gap_late & !busy_reg & !i_moves_waiting;
  assign gap_skip = gap_due & !gap_fire;

  assign o_gap_fire = gap_fire;

  // ---------------------------------------------------------------------------
  // Release and busy window
  // ---------------------------------------------------------------------------
  // TP acts before CAL in one crossing, so a CAL beside an accepted TP is
  // ignored. A gap pulse fired in the same cycle wins over both.
  wire tp_accept;
  wire cal_accept;
  wire accept;
  wire tp_ignored;
  wire cal_ignored;

  assign tp_accept   = i_tp & !busy_reg & !gap_fire;
  assign cal_accept  = i_cal & !busy_reg & !gap_fire & !i_tp;
  assign accept      = tp_accept | cal_accept;
  assign tp_ignored  = i_tp & (busy_reg | gap_fire);
  assign cal_ignored = i_cal & (busy_reg | gap_fire | i_tp);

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
    end else if (gap_fire) begin
      mask_reg   <= gap_mask;
      fine_reg   <= gap_fine;
      coarse_reg <= gap_coarse;
      width_reg  <= gap_width;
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
    end else if (gap_fire) begin
      busy_reg      <= 1'b1;
      sched_reg[0]  <= 1'b1;
      pending_reg   <= 8'd0;
      tail_reg      <= TAIL_XINGS;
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
  // Gap pulse counters
  // ---------------------------------------------------------------------------
  reg [`CTC_REG_DW-1:0] gap_sent_cnt_reg;
  reg [`CTC_REG_DW-1:0] gap_skip_cnt_reg;

  function [`CTC_REG_DW-1:0] count_next;
    input [`CTC_REG_DW-1:0] value;
    input clear;
    input increment;
    reg [`CTC_REG_DW-1:0] base;
    begin
      base       = clear ? {`CTC_REG_DW{1'b0}} : value;
      count_next = (increment && base != {`CTC_REG_DW{1'b1}}) ? base + 1'b1 : base;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_sent_cnt_reg <= {`CTC_REG_DW{1'b0}};
      gap_skip_cnt_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      gap_sent_cnt_reg <= count_next(gap_sent_cnt_reg, i_clear, gap_fire);
      gap_skip_cnt_reg <= count_next(gap_skip_cnt_reg, i_clear, gap_skip);
    end
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  reg                    reg_ack_reg;
  reg  [`CTC_REG_DW-1:0] reg_rdata_reg;
  wire                   read_count;
  wire                   read_status;
  wire                   read_sent;
  wire                   read_skip;

  assign read_count  = i_reg_rd & (i_reg_addr == `CTC_A_TP_IGNORED_CNT);
  assign read_status = i_reg_rd & (i_reg_addr == `CTC_A_TP_STATUS);
  assign read_sent   = i_reg_rd & (i_reg_addr == `CTC_A_GAP_SENT_CNT);
  assign read_skip   = i_reg_rd & (i_reg_addr == `CTC_A_GAP_SKIP_CNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_count | read_status | read_sent | read_skip;
      if (read_count) begin
        reg_rdata_reg <= ignored_cnt_reg;
      end else if (read_status) begin
        reg_rdata_reg <= {{(`CTC_REG_DW - 2) {1'b0}}, ignored_flag_reg, busy_reg};
      end else if (read_sent) begin
        reg_rdata_reg <= gap_sent_cnt_reg;
      end else if (read_skip) begin
        reg_rdata_reg <= gap_skip_cnt_reg;
      end else begin
        reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;
  assign o_busy      = busy_reg;

endmodule
