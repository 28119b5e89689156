// ===========================================================================
// ctc_noise.v : per-channel noise monitor and mask decisions
// ===========================================================================
`include "ctc_defs.vh"

module ctc_noise #(
    parameter N_BOARDS = 16,
    parameter N_CH     = 16 * N_BOARDS
) (
    input wire clk,
    input wire rst_n,

    // Samples and time base
    input wire [      4*N_CH-1:0] i_samples,
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire [ `CTC_BCID_W-1:0] i_bcid,
    input wire                    i_orbit,
    input wire                    i_tp_busy,

    // Active settings, group Others
    input wire [       `CTC_BCID_W-1:0] i_noise_first,
    input wire [       `CTC_BCID_W-1:0] i_noise_last,
    input wire [`CTC_NOISE_PERIOD_W-1:0] i_noise_period,
    input wire [   `CTC_NOISE_CNT_W-1:0] i_noise_threshold,
    input wire                           i_noise_automask,
    input wire [ `CTC_NOISE_LIMIT_W-1:0] i_noise_limit,

    // Automatic mask
    input  wire [N_CH-1:0] i_auto_mask,
    output wire            o_mask_ready,
    output wire [N_CH-1:0] o_mask_new,
    input  wire            i_mask_take,

    // Commands
    input wire i_release,
    input wire i_clear,

    // Status registers
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output wire                   o_reg_ack,
    output wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam CNT_W = `CTC_NOISE_CNT_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam PERIOD_W = `CTC_NOISE_PERIOD_W;
  localparam LIMIT_W = `CTC_NOISE_LIMIT_W;
  localparam NUM_W = `CTC_NOISE_NUM_W;
  localparam GUARD = `CTC_NOISE_GUARD;
  localparam DW = `CTC_REG_DW;
  localparam WORDS = N_CH / 16;
  localparam ORBITS_W = `CTC_NOISE_PERIOD_MAX + 1;

  // Interval end effects are read from (E, 0) + 8, five cycles after the
  // end is found in (E, 0) + 2.
  localparam END_DELAY = 5;

  localparam [PERIOD_W-1:0] PERIOD_MAX = `CTC_NOISE_PERIOD_MAX;
  localparam [DW-1:0] CNT_MAX = {DW{1'b1}};

  // Register offsets from NOISE_STATUS
  localparam [3:0] REG_STATUS = 4'h0;
  localparam [3:0] REG_BANK_NUM = 4'h1;
  localparam [3:0] REG_INTERVAL = 4'h2;
  localparam [3:0] REG_SKIP_CNT = 4'h3;
  localparam [3:0] REG_CUT_CNT = 4'h4;
  localparam [3:0] REG_MASK_CNT = 4'h5;
  localparam [3:0] REG_FLAG_CNT = 4'h6;

  // Saturating counter step, after a clear in the same cycle
  function [DW-1:0] count_add;
    input [DW-1:0] value;
    input clear;
    input [LIMIT_W-1:0] amount;
    reg [DW:0] sum;
    begin
      sum       = {1'b0, clear ? {DW{1'b0}} : value} + {{(DW + 1 - LIMIT_W) {1'b0}}, amount};
      count_add = sum[DW] ? CNT_MAX : sum[DW-1:0];
    end
  endfunction

  // -------------------------------------------------------------------------
  // Time base alignment
  // -------------------------------------------------------------------------
  // The time base describes the previous port cycle, so the word and the
  // busy state are taken one cycle late to meet it.
  reg [4*N_CH-1:0] samples_reg;
  reg              busy_reg;

  always @(posedge clk) begin
    samples_reg <= i_samples;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= i_tp_busy;
    end
  end

  // -------------------------------------------------------------------------
  // Crossing stage
  // -------------------------------------------------------------------------
  // Held one more cycle so that the settings loaded at a boundary, from
  // (B, 0) + 2, judge the boundary crossing itself.
  reg [4*N_CH-1:0] word_reg;
  reg              valid_reg;
  reg              first_reg;
  reg              orbit_reg;
  reg              busy_first_reg;

  always @(posedge clk) begin
    word_reg <= samples_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      first_reg      <= 1'b0;
      orbit_reg      <= 1'b0;
      busy_first_reg <= 1'b0;
    end else begin
      valid_reg      <= i_run;
      first_reg      <= i_run && i_phase == {`CTC_PHASE_W{1'b0}};
      orbit_reg      <= i_run && i_orbit;
      busy_first_reg <= busy_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Interval settings
  // -------------------------------------------------------------------------
  reg  [  BCID_W-1:0] first_bcid_reg;
  reg  [  BCID_W-1:0] last_bcid_reg;
  reg  [PERIOD_W-1:0] period_reg;
  reg  [   CNT_W-1:0] threshold_reg;
  reg                 automask_reg;
  reg  [ LIMIT_W-1:0] limit_reg;
  wire                changed;

  assign changed = (i_noise_first != first_bcid_reg) || (i_noise_last != last_bcid_reg) ||
                   (i_noise_period != period_reg) || (i_noise_threshold != threshold_reg) ||
                   (i_noise_automask != automask_reg) || (i_noise_limit != limit_reg);

  // -------------------------------------------------------------------------
  // Quiet crossings
  // -------------------------------------------------------------------------
  reg  [ GUARD-1:0] busy_history_reg;
  reg               quiet_hold_reg;
  reg               window_reg;
  wire [BCID_W-1:0] next_first;
  wire [BCID_W-1:0] next_last;
  wire              in_window;
  wire              busy_near;
  wire              quiet;

  // The window is judged a cycle ahead, with the active values while a
  // boundary word is counted, as they are then the next interval's. The
  // boundary crossing itself has BCID 0 and needs only the new first BCID.
  assign next_first   = orbit_reg ? i_noise_first : first_bcid_reg;
  assign next_last    = orbit_reg ? i_noise_last : last_bcid_reg;
  assign in_window    = orbit_reg ? (i_noise_first == {BCID_W{1'b0}}) : window_reg;
  assign busy_near    = busy_first_reg || (busy_history_reg != {GUARD{1'b0}});
  assign quiet        = first_reg ? (in_window && !busy_near) : quiet_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= 1'b0;
    end else begin
      window_reg <= (i_bcid >= next_first) && (i_bcid <= next_last);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_history_reg <= {GUARD{1'b0}};
      quiet_hold_reg   <= 1'b0;
    end else if (first_reg) begin
      busy_history_reg <= {busy_history_reg[GUARD-2:0], busy_first_reg};
      quiet_hold_reg   <= quiet;
    end
  end

  // -------------------------------------------------------------------------
  // Interval ends
  // -------------------------------------------------------------------------
  reg                 started_reg;
  reg  [ORBITS_W-1:0] orbits_reg;
  wire [ORBITS_W-1:0] orbits_next;
  wire [PERIOD_W-1:0] period_used;
  wire                length_end;
  wire                interval_end;
  wire                interval_cut;
  wire                interval_decide;
  wire                bank_free;
  wire                decision_pending;
  wire                start_now;
  reg  [END_DELAY-1:0] end_pipe_reg;
  reg  [END_DELAY-1:0] take_pipe_reg;
  reg  [END_DELAY-1:0] cut_pipe_reg;
  reg                  bank_valid_reg;

  assign orbits_next     = orbits_reg + 1'b1;
  assign period_used     = (period_reg > PERIOD_MAX) ? PERIOD_MAX : period_reg;
  assign length_end      = (orbits_next >> period_used) != {ORBITS_W{1'b0}};
  assign start_now       = orbit_reg && !started_reg;
  assign interval_end    = orbit_reg && started_reg && (length_end || changed);
  assign interval_cut    = (changed && !length_end) || decision_pending;
  assign interval_decide = interval_end && !interval_cut && automask_reg;
  assign bank_free       = !bank_valid_reg && (take_pipe_reg == {END_DELAY{1'b0}});

  // The ended interval's threshold, for the channel compares of (E, 0) + 3
  reg [CNT_W-1:0] decide_threshold_reg;

  always @(posedge clk) begin
    if (interval_end) begin
      decide_threshold_reg <= threshold_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      orbits_reg  <= {ORBITS_W{1'b0}};
    end else if (start_now || interval_end) begin
      started_reg <= 1'b1;
      orbits_reg  <= {ORBITS_W{1'b0}};
    end else if (orbit_reg) begin
      orbits_reg <= orbits_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_bcid_reg <= `CTC_RST_NOISE_FIRST;
      last_bcid_reg  <= `CTC_RST_NOISE_LAST;
      period_reg     <= `CTC_RST_NOISE_PERIOD;
      threshold_reg  <= `CTC_RST_NOISE_THR;
      automask_reg   <= 1'b0;
      limit_reg      <= `CTC_RST_NOISE_LIMIT;
    end else if (start_now || interval_end) begin
      first_bcid_reg <= i_noise_first;
      last_bcid_reg  <= i_noise_last;
      period_reg     <= i_noise_period;
      threshold_reg  <= i_noise_threshold;
      automask_reg   <= i_noise_automask;
      limit_reg      <= i_noise_limit;
    end
  end

  // -------------------------------------------------------------------------
  // Count stage
  // -------------------------------------------------------------------------
  // Every control of the count is a register, as each drives all channels.
  reg [4*N_CH-1:0] count_word_reg;
  reg              count_valid_reg;
  reg              count_quiet_reg;
  reg              restart_reg;
  reg              bank_load_reg;

  always @(posedge clk) begin
    count_word_reg <= word_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
      count_quiet_reg <= 1'b0;
      restart_reg     <= 1'b0;
      bank_load_reg   <= 1'b0;
    end else begin
      count_valid_reg <= valid_reg;
      count_quiet_reg <= valid_reg && quiet;
      restart_reg     <= start_now || interval_end;
      bank_load_reg   <= interval_end && bank_free;
    end
  end

  wire [      N_CH-1:0] over;
  wire [CNT_W*N_CH-1:0] bank;

  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_ch
      ctc_noise_count u_count (
          .clk        (clk),
          .rst_n      (rst_n),
          .i_valid    (count_valid_reg),
          .i_quiet    (count_quiet_reg),
          .i_restart  (restart_reg),
          .i_word     (count_word_reg[4*ch+:4]),
          .i_bank_load(bank_load_reg),
          .i_threshold(decide_threshold_reg),
          .o_over     (over[ch]),
          .o_bank     (bank[CNT_W*ch+:CNT_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Decision
  // -------------------------------------------------------------------------
  wire                 publish;
  wire [     N_CH-1:0] flag_bits;
  wire [  LIMIT_W-1:0] flag_count;
  wire                 taken;
  wire [  LIMIT_W-1:0] new_count;
  wire                 waiting;

  ctc_noise_decide #(
      .N_CH(N_CH)
  ) u_decide (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (interval_decide),
      .i_limit     (limit_reg),
      .i_over      (over),
      .i_auto_mask (i_auto_mask),
      .o_pending   (decision_pending),
      .o_waiting   (waiting),
      .o_mask_ready(o_mask_ready),
      .o_mask_new  (o_mask_new),
      .i_mask_take (i_mask_take),
      .o_publish   (publish),
      .o_flag_bits (flag_bits),
      .o_flag_count(flag_count),
      .o_taken     (taken),
      .o_new_count (new_count)
  );

  // -------------------------------------------------------------------------
  // Bank status and interval numbers
  // -------------------------------------------------------------------------
  reg  [NUM_W-1:0] interval_reg;
  reg  [NUM_W-1:0] bank_num_reg;
  reg              bank_cut_reg;
  wire             end_apply;
  wire             take_apply;
  wire             cut_apply;

  assign end_apply  = end_pipe_reg[END_DELAY-1];
  assign take_apply = take_pipe_reg[END_DELAY-1];
  assign cut_apply  = cut_pipe_reg[END_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      end_pipe_reg  <= {END_DELAY{1'b0}};
      take_pipe_reg <= {END_DELAY{1'b0}};
      cut_pipe_reg  <= {END_DELAY{1'b0}};
    end else begin
      end_pipe_reg  <= {end_pipe_reg[END_DELAY-2:0], interval_end};
      take_pipe_reg <= {take_pipe_reg[END_DELAY-2:0], interval_end && bank_free};
      cut_pipe_reg  <= {cut_pipe_reg[END_DELAY-2:0], interval_end && interval_cut};
    end
  end

  // A release meets an empty bank while a new one is on its way, so it is
  // ignored, as BANK_VALID still reads 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_valid_reg <= 1'b0;
      bank_cut_reg   <= 1'b0;
      bank_num_reg   <= {NUM_W{1'b0}};
      interval_reg   <= {NUM_W{1'b0}};
    end else begin
      if (take_apply) begin
        bank_valid_reg <= 1'b1;
        bank_cut_reg   <= cut_apply;
        bank_num_reg   <= interval_reg;
      end else if (i_release) begin
        bank_valid_reg <= 1'b0;
      end
      if (end_apply) begin
        interval_reg <= interval_reg + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Flags and counters
  // -------------------------------------------------------------------------
  reg [N_CH-1:0] flagged_reg;
  reg            limit_hit_reg;
  reg [  DW-1:0] skip_cnt_reg;
  reg [  DW-1:0] cut_cnt_reg;
  reg [  DW-1:0] mask_cnt_reg;
  reg [  DW-1:0] flag_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flagged_reg   <= {N_CH{1'b0}};
      limit_hit_reg <= 1'b0;
      skip_cnt_reg  <= {DW{1'b0}};
      cut_cnt_reg   <= {DW{1'b0}};
      mask_cnt_reg  <= {DW{1'b0}};
      flag_cnt_reg  <= {DW{1'b0}};
    end else begin
      flagged_reg   <= (i_clear ? {N_CH{1'b0}} : flagged_reg) |
                       (publish ? flag_bits : {N_CH{1'b0}});
      limit_hit_reg <= (limit_hit_reg && !i_clear) ||
                       (publish && flag_count != {LIMIT_W{1'b0}});
      skip_cnt_reg  <= count_add(skip_cnt_reg, i_clear,
                                 {{(LIMIT_W - 1) {1'b0}}, end_apply && !take_apply});
      cut_cnt_reg   <= count_add(cut_cnt_reg, i_clear,
                                 {{(LIMIT_W - 1) {1'b0}}, end_apply && cut_apply});
      mask_cnt_reg  <= count_add(mask_cnt_reg, i_clear, taken ? new_count : {LIMIT_W{1'b0}});
      flag_cnt_reg  <= count_add(flag_cnt_reg, i_clear, publish ? flag_count : {LIMIT_W{1'b0}});
    end
  end

  // -------------------------------------------------------------------------
  // Register read
  // -------------------------------------------------------------------------
  localparam [`CTC_REG_AW-1:0] A_STATUS = `CTC_A_NOISE_STATUS;
  localparam [`CTC_REG_AW-1:0] A_FLAGGED = `CTC_A_NOISE_FLAGGED;
  localparam [`CTC_REG_AW-1:0] A_COUNT = `CTC_A_NOISE_COUNT;
  localparam [`CTC_REG_AW-1:0] WORD_REGS = WORDS[`CTC_REG_AW-1:0];
  localparam [`CTC_REG_AW-1:0] CH_REGS = N_CH[`CTC_REG_AW-1:0];

  wire                   read_status;
  wire                   read_flagged;
  wire                   read_count;
  wire [`CTC_REG_AW-1:0] status_offset;
  wire [`CTC_REG_AW-1:0] flagged_offset;
  wire [`CTC_REG_AW-1:0] count_offset;
  reg  [         DW-1:0] status_word;
  reg  [         DW-1:0] flagged_word;
  reg  [         DW-1:0] count_word;
  reg                    reg_ack_reg;
  reg  [         DW-1:0] reg_rdata_reg;

  assign status_offset  = i_reg_addr - A_STATUS;
  assign flagged_offset = i_reg_addr - A_FLAGGED;
  assign count_offset   = i_reg_addr - A_COUNT;
  assign read_status    = i_reg_rd && (i_reg_addr >= A_STATUS) &&
                          (status_offset <= {12'd0, REG_FLAG_CNT});
  assign read_flagged   = i_reg_rd && (i_reg_addr >= A_FLAGGED) && (flagged_offset < WORD_REGS);
  assign read_count     = i_reg_rd && (i_reg_addr >= A_COUNT) && (count_offset < CH_REGS);

  always @(*) begin
    case (status_offset[3:0])
      REG_STATUS:   status_word = {{(DW - 4) {1'b0}}, waiting, limit_hit_reg, bank_cut_reg,
                                   bank_valid_reg};
      REG_BANK_NUM: status_word = bank_num_reg;
      REG_INTERVAL: status_word = interval_reg;
      REG_SKIP_CNT: status_word = skip_cnt_reg;
      REG_CUT_CNT:  status_word = cut_cnt_reg;
      REG_MASK_CNT: status_word = mask_cnt_reg;
      REG_FLAG_CNT: status_word = flag_cnt_reg;
      default:      status_word = {DW{1'b0}};
    endcase
  end

  integer index;
  always @(*) begin
    flagged_word = {DW{1'b0}};
    for (index = 0; index < WORDS; index = index + 1) begin
      if (flagged_offset == index[`CTC_REG_AW-1:0]) flagged_word = flagged_reg[16*index+:16];
    end
    count_word = {DW{1'b0}};
    for (index = 0; index < N_CH; index = index + 1) begin
      if (count_offset == index[`CTC_REG_AW-1:0]) count_word = bank[CNT_W*index+:CNT_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {DW{1'b0}};
    end else begin
      reg_ack_reg <= read_status | read_flagged | read_count;
      if (read_status) begin
        reg_rdata_reg <= status_word;
      end else if (read_flagged) begin
        reg_rdata_reg <= flagged_word;
      end else if (read_count && bank_valid_reg) begin
        reg_rdata_reg <= count_word;
      end else begin
        reg_rdata_reg <= {DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule
