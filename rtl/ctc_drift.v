// =============================================================================
// ctc_drift.v : drift tracker for gap test pulses
// =============================================================================
`include "ctc_defs.vh"

module ctc_drift #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire [ `CTC_XING_W-1:0] i_xing,
    input wire                    i_orbit,
    input wire                    i_strobe_err,

    // Gap pulses
    input wire                i_gap_fire,
    input wire [N_BOARDS-1:0] i_gap_mask,

    // Entries removed by the record close
    input wire                                s_pop_valid,
    input wire [            `CTC_XING_W-1:0] s_pop_xing,
    input wire [            16*N_BOARDS-1:0] s_pop_hit,
    input wire [`CTC_FINE_W*16*N_BOARDS-1:0] s_pop_fine,

    // Configuration
    input wire                         i_drift_en,
    input wire [      `CTC_FINE_W-1:0] i_phase_off,
    input wire [`CTC_DRIFT_XING_W-1:0] i_drift_xing,
    input wire [       `CTC_BIN_W-1:0] i_drift_target,
    input wire [ `CTC_DRIFT_AVG_W-1:0] i_drift_avg,
    input wire [ `CTC_DRIFT_THR_W-1:0] i_drift_thr,
    input wire [ `CTC_DRIFT_CAP_W-1:0] i_drift_cap,

    // Moves
    output wire                   o_move_ready,
    output wire [16*N_BOARDS-1:0] o_move_up,
    output wire [16*N_BOARDS-1:0] o_move_dn,
    input  wire                   i_move_take,

    // Status registers
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output wire                   o_reg_ack,
    output wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam N_CH = 16 * N_BOARDS;
  localparam XING_W = `CTC_XING_W;
  localparam FINE_W = `CTC_FINE_W;
  localparam ERR_W = `CTC_DRIFT_ERR_W;
  localparam MAG_W = ERR_W - 1;
  localparam SUM_W = `CTC_DRIFT_SUM_W;
  localparam CNT_W = `CTC_DRIFT_CNT_W;
  localparam AVG_W = `CTC_DRIFT_AVG_W;
  localparam CAP_W = `CTC_DRIFT_CAP_W;
  localparam BOARD_W = (N_BOARDS > 1) ? $clog2(N_BOARDS) : 1;
  localparam SLOTS = 4;
  localparam REJ_W = 11;
  localparam BOARD_REJ_W = 7;
  localparam AGE_W = 5;
  localparam [AGE_W-1:0] AGE_NONE = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_VOID = `CTC_DRIFT_STROBE_PRE + `CTC_DRIFT_PROC;
  localparam [5:0] FINISH_WAIT = `CTC_DRIFT_READY - 2;
  localparam [31:0] WALK_ROOM_WIDE = N_BOARDS + 5;
  localparam [5:0] WALK_ROOM = WALK_ROOM_WIDE[5:0];
  localparam [ERR_W-1:0] BINS = `CTC_BINS;
  localparam [XING_W-1:0] CLOSE_XINGS = `CTC_DRIFT_PROC + 1;
  localparam [31:0] LAST_BOARD_WIDE = N_BOARDS - 1;
  localparam [BOARD_W-1:0] LAST_BOARD = LAST_BOARD_WIDE[BOARD_W-1:0];

  // ---------------------------------------------------------------------------
  // Enabling commit
  // ---------------------------------------------------------------------------
  reg  enable_reg;
  wire enable_rise;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= i_drift_en;
    end
  end

  assign enable_rise = i_drift_en & !enable_reg;

  // ---------------------------------------------------------------------------
  // Averaging change
  // ---------------------------------------------------------------------------
  reg  [AVG_W-1:0] avg_seen_reg;
  wire             avg_change;

  always @(posedge clk) begin
    if (!rst_n) begin
      avg_seen_reg <= {AVG_W{1'b0}};
    end else begin
      avg_seen_reg <= i_drift_avg;
    end
  end

  assign avg_change = (i_drift_avg != avg_seen_reg);

  // ---------------------------------------------------------------------------
  // Strobe error age
  // ---------------------------------------------------------------------------
  // Crossings since the last irregular strobe, saturating. A gap delay below
  // 21 puts the start of the void range before the pulse itself, so the
  // history must be kept all the time.
  reg [AGE_W-1:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= AGE_NONE;
    end else if (i_strobe_err) begin
      age_reg <= {AGE_W{1'b0}};
    end else if (i_run && i_phase == {`CTC_PHASE_W{1'b0}} && age_reg != AGE_NONE) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse control
  // ---------------------------------------------------------------------------
  reg                   ready_reg;
  reg                   pulse_reg;
  reg                   setup_reg;
  reg                   armed_reg;
  reg                   closed_reg;
  reg                   orbit_void_reg;
  reg                   void_reg;
  reg                   walk_started_reg;
  reg  [           5:0] timer_reg;
  reg  [    XING_W-1:0] centre_reg;
  reg  [    XING_W-1:0] slot_xing_reg    [0:SLOTS-1];
  reg  [    XING_W-1:0] close_xing_reg;
  reg  [           6:0] offset_reg;
  reg  [     CAP_W-1:0] cap_reg;
  reg  [     AVG_W-1:0] avg_reg;
  reg  [ `CTC_DRIFT_THR_W-1:0] thr_reg;
  reg  [     ERR_W-1:0] base_reg         [0:SLOTS-1];
  reg  [     SUM_W-1:0] limit_reg;
  reg  [     CNT_W-1:0] decide_reg;
  wire                  fire;
  wire                  close_now;
  wire                  finish;
  wire                  walk_start;
  wire                  strobe_void;

  assign fire = i_gap_fire & !pulse_reg & !ready_reg & !enable_rise;
  assign close_now = armed_reg & !closed_reg & i_run & (i_phase == {`CTC_PHASE_W{1'b0}}) &
                     (i_xing == close_xing_reg);
  assign strobe_void = i_strobe_err | (age_reg <= AGE_VOID);
  assign finish = closed_reg & (timer_reg == 6'd0);

  // Settings in force in the pulse crossing
  always @(posedge clk) begin
    if (!rst_n) begin
      centre_reg <= {XING_W{1'b0}};
      offset_reg <= 7'd0;
      cap_reg    <= {CAP_W{1'b0}};
      avg_reg    <= {AVG_W{1'b0}};
      thr_reg    <= {`CTC_DRIFT_THR_W{1'b0}};
    end else if (fire) begin
      centre_reg <= i_xing + {{(XING_W - `CTC_DRIFT_XING_W) {1'b0}}, i_drift_xing};
      offset_reg <= {1'b0, i_phase_off} + {1'b0, i_drift_target};
      cap_reg    <= i_drift_cap;
      avg_reg    <= (i_drift_avg > `CTC_DRIFT_AVG_MAX) ? `CTC_DRIFT_AVG_MAX : i_drift_avg;
      thr_reg    <= i_drift_thr;
    end
  end

  // Window crossings, error bases and decision limits
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_xing_reg[0] <= {XING_W{1'b0}};
      slot_xing_reg[1] <= {XING_W{1'b0}};
      slot_xing_reg[2] <= {XING_W{1'b0}};
      slot_xing_reg[3] <= {XING_W{1'b0}};
      close_xing_reg   <= {XING_W{1'b0}};
      base_reg[0]      <= {ERR_W{1'b0}};
      base_reg[1]      <= {ERR_W{1'b0}};
      base_reg[2]      <= {ERR_W{1'b0}};
      base_reg[3]      <= {ERR_W{1'b0}};
      limit_reg        <= {SUM_W{1'b0}};
      decide_reg       <= {CNT_W{1'b0}};
    end else if (setup_reg) begin
      slot_xing_reg[0] <= centre_reg - 1'b1;
      slot_xing_reg[1] <= centre_reg;
      slot_xing_reg[2] <= centre_reg + 1'b1;
      slot_xing_reg[3] <= centre_reg + {{(XING_W - 2) {1'b0}}, 2'd2};
      close_xing_reg   <= centre_reg + CLOSE_XINGS;
      base_reg[0]      <= (~BINS + 1'b1) - {1'b0, offset_reg};
      base_reg[1]      <= {ERR_W{1'b0}} - {1'b0, offset_reg};
      base_reg[2]      <= BINS - {1'b0, offset_reg};
      base_reg[3]      <= (BINS << 1) - {1'b0, offset_reg};
      limit_reg        <= {{(SUM_W - `CTC_DRIFT_THR_W) {1'b0}}, thr_reg} << avg_reg;
      decide_reg       <= {{(CNT_W - 1) {1'b0}}, 1'b1} << avg_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      pulse_reg        <= 1'b0;
      setup_reg        <= 1'b0;
      armed_reg        <= 1'b0;
      closed_reg       <= 1'b0;
      orbit_void_reg   <= 1'b0;
      void_reg         <= 1'b0;
      walk_started_reg <= 1'b0;
      timer_reg        <= 6'd0;
    end else if (fire) begin
      pulse_reg        <= 1'b1;
      setup_reg        <= 1'b1;
      armed_reg        <= 1'b0;
      closed_reg       <= 1'b0;
      orbit_void_reg   <= 1'b0;
      void_reg         <= 1'b0;
      walk_started_reg <= 1'b0;
    end else begin
      setup_reg <= 1'b0;
      if (setup_reg) armed_reg <= 1'b1;
      if (armed_reg && !closed_reg && i_orbit) orbit_void_reg <= 1'b1;
      if (close_now) begin
        closed_reg <= 1'b1;
        void_reg   <= orbit_void_reg | i_orbit | strobe_void;
        timer_reg  <= FINISH_WAIT;
      end else if (closed_reg && timer_reg != 6'd0) begin
        timer_reg <= timer_reg - 1'b1;
      end
      if (walk_start) walk_started_reg <= 1'b1;
      if (finish) begin
        pulse_reg  <= 1'b0;
        armed_reg  <= 1'b0;
        closed_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pop capture
  // ---------------------------------------------------------------------------
  // Hits of the four window crossings, cleared at every fire so a pop that
  // never arrives leaves no stale entries.
  reg  [       N_CH-1:0] slot_hit_reg [0:SLOTS-1];
  reg  [FINE_W*N_CH-1:0] slot_fine_reg[0:SLOTS-1];
  reg  [      SLOTS-1:0] loaded_reg;
  wire [      SLOTS-1:0] pop_match;

  genvar slot;

  for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
    assign pop_match[slot] = armed_reg & s_pop_valid & (s_pop_xing == slot_xing_reg[slot]);

    always @(posedge clk) begin
      if (!rst_n || fire) begin
        slot_hit_reg[slot] <= {N_CH{1'b0}};
      end else if (pop_match[slot] && !walk_started_reg) begin
        slot_hit_reg[slot] <= s_pop_hit;
      end
    end

    always @(posedge clk) begin
      if (pop_match[slot] && !walk_started_reg) begin
        slot_fine_reg[slot] <= s_pop_fine;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fire) begin
      loaded_reg <= {SLOTS{1'b0}};
    end else begin
      loaded_reg <= loaded_reg | (pop_match & {SLOTS{!walk_started_reg}});
    end
  end

  // The last crossing closes at the close cycle, so its pop always comes
  // after the void decision.
  assign walk_start = closed_reg & !void_reg & loaded_reg[SLOTS-1] & !walk_started_reg &
                      (timer_reg >= WALK_ROOM);

  // ---------------------------------------------------------------------------
  // Channel walk, one board per cycle
  // ---------------------------------------------------------------------------
  reg               walk_reg;
  reg [BOARD_W-1:0] walk_board_reg;
  reg [BOARD_W-1:0] error_board_reg;
  reg [BOARD_W-1:0] acc_board_reg;
  integer           k;
  integer           ch;

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      walk_reg       <= 1'b0;
      walk_board_reg <= {BOARD_W{1'b0}};
    end else if (walk_start) begin
      walk_reg       <= 1'b1;
      walk_board_reg <= {BOARD_W{1'b0}};
    end else if (walk_reg) begin
      walk_board_reg <= walk_board_reg + 1'b1;
      if (walk_board_reg == LAST_BOARD) walk_reg <= 1'b0;
    end
  end

  // Stage 1: board read
  reg               read_valid_reg;
  reg [BOARD_W-1:0] read_board_reg;
  reg [       15:0] read_hit_reg    [0:SLOTS-1];
  reg [ 16*FINE_W-1:0] read_fine_reg[0:SLOTS-1];

  // Board decodes of the walk stages
  wire [N_BOARDS-1:0] walk_select;
  wire [N_BOARDS-1:0] error_select;
  wire [N_BOARDS-1:0] acc_select;

  genvar board;

  for (board = 0; board < N_BOARDS; board = board + 1) begin : g_board
    localparam [31:0] NUMBER = board;

    assign walk_select[board]  = (walk_board_reg == NUMBER[BOARD_W-1:0]);
    assign error_select[board] = (error_board_reg == NUMBER[BOARD_W-1:0]);
    assign acc_select[board]   = (acc_board_reg == NUMBER[BOARD_W-1:0]);
  end

  reg [          15:0] board_hit [0:SLOTS-1];
  reg [16*FINE_W-1:0] board_fine[0:SLOTS-1];
  integer b;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      board_hit[k]  = 16'd0;
      board_fine[k] = {(16 * FINE_W) {1'b0}};
      for (b = 0; b < N_BOARDS; b = b + 1) begin
        if (walk_select[b]) begin
          board_hit[k]  = slot_hit_reg[k][b*16+:16] & {16{i_gap_mask[b]}};
          board_fine[k] = slot_fine_reg[k][b*16*FINE_W+:16*FINE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      read_valid_reg <= 1'b0;
      read_board_reg <= {BOARD_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) read_hit_reg[k] <= 16'd0;
    end else begin
      read_valid_reg <= walk_reg;
      read_board_reg <= walk_board_reg;
      for (k = 0; k < SLOTS; k = k + 1) read_hit_reg[k] <= board_hit[k];
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) read_fine_reg[k] <= board_fine[k];
  end

  // Stage 2: errors and their magnitudes
  reg                  error_valid_reg;
  reg  [         15:0] error_hit_reg  [0:SLOTS-1];
  reg  [16*ERR_W-1:0] error_reg      [0:SLOTS-1];
  reg  [16*MAG_W-1:0] mag_reg        [0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      error_valid_reg <= 1'b0;
      error_board_reg <= {BOARD_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) error_hit_reg[k] <= 16'd0;
    end else begin
      error_valid_reg <= read_valid_reg;
      error_board_reg <= read_board_reg;
      for (k = 0; k < SLOTS; k = k + 1) error_hit_reg[k] <= read_hit_reg[k];
    end
  end

  always @(posedge clk) begin : error_calc
    reg [ERR_W-1:0] error;
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (ch = 0; ch < 16; ch = ch + 1) begin
        error = {{(ERR_W - FINE_W) {1'b0}}, read_fine_reg[k][ch*FINE_W+:FINE_W]} + base_reg[k];
        error_reg[k][ch*ERR_W+:ERR_W] <= error;
        mag_reg[k][ch*MAG_W+:MAG_W]   <= error[ERR_W-1] ? (~error[MAG_W-1:0] + 1'b1) :
                                                          error[MAG_W-1:0];
      end
    end
  end

  // Stage 3: nearest entry per channel, ties to the earlier crossing
  reg  [              15:0] pick_hit      [0:SLOTS-1];
  reg  [              15:0] pick_choose   [0:SLOTS-1];
  reg  [              15:0] pick_inside   [0:SLOTS-1];
  reg  [              15:0] pick_sample;
  reg  [              47:0] pick_reject;
  reg  [      16*ERR_W-1:0] pick_error;
  reg                       pick_valid_reg;
  reg  [       BOARD_W-1:0] pick_board_reg;
  reg  [              15:0] sample_reg;
  reg  [      16*ERR_W-1:0] pick_error_reg;
  reg  [              47:0] reject_reg;
  reg  [      16*SUM_W-1:0] pick_sum_reg;
  reg  [      16*CNT_W-1:0] pick_count_reg;
  reg  [  SUM_W*N_CH-1:0] sum_reg;
  reg  [  CNT_W*N_CH-1:0] count_reg;

  // A slot is chosen when no earlier slot is at least as near and no later
  // one nearer, so the comparisons run side by side.
  reg [SLOTS*SLOTS-1:0] pick_order;
  integer               other;

  always @* begin
    for (ch = 0; ch < 16; ch = ch + 1) begin
      pick_order = {(SLOTS * SLOTS) {1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        pick_hit[k][ch]    = error_hit_reg[k][ch];
        pick_inside[k][ch] = mag_reg[k][ch*MAG_W+:MAG_W] <= {{(MAG_W - CAP_W) {1'b0}}, cap_reg};
        for (other = k + 1; other < SLOTS; other = other + 1) begin
          pick_order[k*SLOTS+other] =
              mag_reg[k][ch*MAG_W+:MAG_W] <= mag_reg[other][ch*MAG_W+:MAG_W];
        end
      end

      pick_sample[ch]            = 1'b0;
      pick_error[ch*ERR_W+:ERR_W] = {ERR_W{1'b0}};
      pick_reject[3*ch+:3]       = 3'd0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        pick_choose[k][ch] = pick_hit[k][ch];
        for (other = 0; other < SLOTS; other = other + 1) begin
          if (other < k) begin
            pick_choose[k][ch] = pick_choose[k][ch] &
                (!pick_hit[other][ch] | !pick_order[other*SLOTS+k]);
          end else if (other > k) begin
            pick_choose[k][ch] = pick_choose[k][ch] &
                (!pick_hit[other][ch] | pick_order[k*SLOTS+other]);
          end
        end
        pick_sample[ch] = pick_sample[ch] | (pick_choose[k][ch] & pick_inside[k][ch]);
        pick_error[ch*ERR_W+:ERR_W] = pick_error[ch*ERR_W+:ERR_W] |
            (error_reg[k][ch*ERR_W+:ERR_W] & {ERR_W{pick_choose[k][ch]}});
        pick_reject[3*ch+:3] = pick_reject[3*ch+:3] + {2'b00, pick_hit[k][ch]};
      end
      pick_reject[3*ch+:3] = pick_reject[3*ch+:3] - {2'b00, pick_sample[ch]};
    end
  end

  reg [16*SUM_W-1:0] board_sum;
  reg [16*CNT_W-1:0] board_count;

  always @* begin
    board_sum   = {(16 * SUM_W) {1'b0}};
    board_count = {(16 * CNT_W) {1'b0}};
    for (b = 0; b < N_BOARDS; b = b + 1) begin
      if (error_select[b]) begin
        board_sum   = sum_reg[b*16*SUM_W+:16*SUM_W];
        board_count = count_reg[b*16*CNT_W+:16*CNT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      pick_valid_reg <= 1'b0;
      pick_board_reg <= {BOARD_W{1'b0}};
      sample_reg     <= 16'd0;
      reject_reg     <= 48'd0;
    end else begin
      pick_valid_reg <= error_valid_reg;
      pick_board_reg <= error_board_reg;
      sample_reg     <= pick_sample;
      reject_reg     <= pick_reject;
    end
  end

  always @(posedge clk) begin
    pick_error_reg <= pick_error;
    pick_sum_reg   <= board_sum;
    pick_count_reg <= board_count;
  end

  // Stage 4: accumulation and the board's rejects
  reg                     acc_valid_reg;
  reg  [    16*SUM_W-1:0] acc_sum_reg;
  reg  [    16*CNT_W-1:0] acc_count_reg;
  reg  [ BOARD_REJ_W-1:0] acc_reject_reg;
  reg  [              15:0] acc_sample_reg;

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      acc_valid_reg  <= 1'b0;
      acc_board_reg  <= {BOARD_W{1'b0}};
      acc_reject_reg <= {BOARD_REJ_W{1'b0}};
      acc_sample_reg <= 16'd0;
    end else begin : accumulate
      reg [BOARD_REJ_W-1:0] total;
      acc_valid_reg <= pick_valid_reg;
      acc_board_reg <= pick_board_reg;
      acc_sample_reg <= sample_reg;
      total = {BOARD_REJ_W{1'b0}};
      for (ch = 0; ch < 16; ch = ch + 1) begin
        total = total + {{(BOARD_REJ_W - 3) {1'b0}}, reject_reg[3*ch+:3]};
      end
      acc_reject_reg <= pick_valid_reg ? total : {BOARD_REJ_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (ch = 0; ch < 16; ch = ch + 1) begin
      acc_sum_reg[ch*SUM_W+:SUM_W] <= pick_sum_reg[ch*SUM_W+:SUM_W] +
          (sample_reg[ch] ? {{(SUM_W - ERR_W) {pick_error_reg[ch*ERR_W+ERR_W-1]}},
                             pick_error_reg[ch*ERR_W+:ERR_W]} : {SUM_W{1'b0}});
      acc_count_reg[ch*CNT_W+:CNT_W] <= pick_count_reg[ch*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, sample_reg[ch]};
    end
  end

  // Stage 5: channel decision and write-back
  reg  [N_CH-1:0] up_reg;
  reg  [N_CH-1:0] down_reg;
  reg             any_move_reg;
  reg  [REJ_W-1:0] pulse_reject_reg;
  reg  [      15:0] decided;
  reg  [      15:0] late;
  reg  [      15:0] early;
  reg  [     SUM_W:0] wide_sum [0:15];

  always @* begin
    for (ch = 0; ch < 16; ch = ch + 1) begin
      wide_sum[ch] = {acc_sum_reg[ch*SUM_W+SUM_W-1], acc_sum_reg[ch*SUM_W+:SUM_W]};
      decided[ch]  = acc_sample_reg[ch] & (acc_count_reg[ch*CNT_W+:CNT_W] >= decide_reg);
      late[ch]     = decided[ch] & ($signed(wide_sum[ch]) >= $signed({1'b0, limit_reg}));
      early[ch]    = decided[ch] & ($signed(wide_sum[ch]) <= -$signed({1'b0, limit_reg}));
    end
  end

  // A change of the averaging that comes while a closed pulse is walked is
  // held until its finish, so the pulse adds its samples before the clear.
  reg  clear_pending_reg;
  wire sums_held;
  wire sums_clear;

  assign sums_held  = (closed_reg & !finish) | close_now;
  assign sums_clear = (avg_change | clear_pending_reg) & !sums_held;

  always @(posedge clk) begin
    if (!rst_n || enable_rise || sums_clear) begin
      clear_pending_reg <= 1'b0;
    end else if (avg_change) begin
      clear_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || enable_rise || sums_clear) begin
      sum_reg   <= {(SUM_W * N_CH) {1'b0}};
      count_reg <= {(CNT_W * N_CH) {1'b0}};
    end else if (acc_valid_reg) begin
      for (b = 0; b < N_BOARDS; b = b + 1) begin
        if (acc_select[b]) begin
          for (ch = 0; ch < 16; ch = ch + 1) begin
            sum_reg[(b*16+ch)*SUM_W+:SUM_W] <=
                decided[ch] ? {SUM_W{1'b0}} : acc_sum_reg[ch*SUM_W+:SUM_W];
            count_reg[(b*16+ch)*CNT_W+:CNT_W] <=
                decided[ch] ? {CNT_W{1'b0}} : acc_count_reg[ch*CNT_W+:CNT_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      up_reg           <= {N_CH{1'b0}};
      down_reg         <= {N_CH{1'b0}};
      any_move_reg     <= 1'b0;
      pulse_reject_reg <= {REJ_W{1'b0}};
    end else if (fire) begin
      any_move_reg     <= 1'b0;
      pulse_reject_reg <= {REJ_W{1'b0}};
    end else if (i_move_take) begin
      up_reg   <= {N_CH{1'b0}};
      down_reg <= {N_CH{1'b0}};
    end else if (acc_valid_reg) begin
      for (b = 0; b < N_BOARDS; b = b + 1) begin
        if (acc_select[b]) begin
          up_reg[b*16+:16]   <= early;
          down_reg[b*16+:16] <= late;
        end
      end
      any_move_reg                   <= any_move_reg | (|early) | (|late);
      pulse_reject_reg <= pulse_reject_reg + {{(REJ_W - BOARD_REJ_W) {1'b0}}, acc_reject_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  // A pulse whose last pop came too late to walk is void, as its entries are
  // unknown.
  wire pulse_void;

  assign pulse_void = void_reg | !walk_started_reg;

  always @(posedge clk) begin
    if (!rst_n || enable_rise) begin
      ready_reg <= 1'b0;
    end else if (finish) begin
      ready_reg <= !pulse_void & any_move_reg;
    end else if (i_move_take) begin
      ready_reg <= 1'b0;
    end
  end

  assign o_move_ready = ready_reg;
  assign o_move_up    = up_reg;
  assign o_move_dn    = down_reg;

  // ---------------------------------------------------------------------------
  // Void and reject counters
  // ---------------------------------------------------------------------------
  // Both move only in the finish cycle, after a clear in the same cycle.
  reg  [`CTC_REG_DW-1:0] void_cnt_reg;
  reg  [`CTC_REG_DW-1:0] reject_cnt_reg;
  wire [`CTC_REG_DW-1:0] void_base;
  wire [`CTC_REG_DW-1:0] reject_base;
  wire [  `CTC_REG_DW:0] void_sum;
  wire [  `CTC_REG_DW:0] reject_sum;
  wire [      REJ_W-1:0] reject_add;

  assign void_base   = i_clear ? {`CTC_REG_DW{1'b0}} : void_cnt_reg;
  assign reject_base = i_clear ? {`CTC_REG_DW{1'b0}} : reject_cnt_reg;
  assign reject_add  = (finish && !pulse_void) ? pulse_reject_reg : {REJ_W{1'b0}};
  assign void_sum    = {1'b0, void_base} + {{`CTC_REG_DW{1'b0}}, finish & pulse_void};
  assign reject_sum  = {1'b0, reject_base} + {{(`CTC_REG_DW + 1 - REJ_W) {1'b0}}, reject_add};

  always @(posedge clk) begin
    if (!rst_n) begin
      void_cnt_reg   <= {`CTC_REG_DW{1'b0}};
      reject_cnt_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      void_cnt_reg   <= void_sum[`CTC_REG_DW] ? {`CTC_REG_DW{1'b1}} : void_sum[`CTC_REG_DW-1:0];
      reject_cnt_reg <= reject_sum[`CTC_REG_DW] ? {`CTC_REG_DW{1'b1}} :
                                                  reject_sum[`CTC_REG_DW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  reg                    reg_ack_reg;
  reg  [`CTC_REG_DW-1:0] reg_rdata_reg;
  wire                   read_void;
  wire                   read_reject;

  assign read_void   = i_reg_rd & (i_reg_addr == `CTC_A_GAP_VOID_CNT);
  assign read_reject = i_reg_rd & (i_reg_addr == `CTC_A_DRIFT_REJ_CNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_void | read_reject;
      if (read_void) begin
        reg_rdata_reg <= void_cnt_reg;
      end else if (read_reject) begin
        reg_rdata_reg <= reject_cnt_reg;
      end else begin
        reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule
