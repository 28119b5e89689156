// =============================================================================
// ctc_noise_sva.sv : noise monitor checker bound into ctc_noise
// =============================================================================
`include "ctc_defs.vh"

module ctc_noise_sva #(
    parameter N_CH = 256
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [             4*N_CH-1:0] i_samples,
    input wire                           i_run,
    input wire [       `CTC_PHASE_W-1:0] i_phase,
    input wire [        `CTC_BCID_W-1:0] i_bcid,
    input wire                           i_orbit,
    input wire                           i_tp_busy,
    input wire [        `CTC_BCID_W-1:0] i_noise_first,
    input wire [        `CTC_BCID_W-1:0] i_noise_last,
    input wire [`CTC_NOISE_PERIOD_W-1:0] i_noise_period,
    input wire [   `CTC_NOISE_CNT_W-1:0] i_noise_threshold,
    input wire                           i_noise_automask,
    input wire [ `CTC_NOISE_LIMIT_W-1:0] i_noise_limit,
    input wire [               N_CH-1:0] i_auto_mask,
    input wire                           o_mask_ready,
    input wire [               N_CH-1:0] o_mask_new,
    input wire                           i_mask_take
);

  localparam BCID_W = `CTC_BCID_W;
  localparam PERIOD_W = `CTC_NOISE_PERIOD_W;
  localparam CNT_W = `CTC_NOISE_CNT_W;
  localparam LIMIT_W = `CTC_NOISE_LIMIT_W;
  localparam GUARD = `CTC_NOISE_GUARD;
  localparam DECIDE = `CTC_NOISE_DECIDE;

  typedef struct packed {
    logic [BCID_W-1:0]   first;
    logic [BCID_W-1:0]   last;
    logic [PERIOD_W-1:0] period;
    logic [CNT_W-1:0]    threshold;
    logic                automask;
    logic [LIMIT_W-1:0]  limit;
  } settings_t;

  localparam settings_t RESET_SETTINGS = '{
      first: `CTC_RST_NOISE_FIRST,
      last: `CTC_RST_NOISE_LAST,
      period: `CTC_RST_NOISE_PERIOD,
      threshold: `CTC_RST_NOISE_THR,
      automask: 1'b0,
      limit: `CTC_RST_NOISE_LIMIT
  };

  settings_t settings;

  assign settings = '{
          first: i_noise_first,
          last: i_noise_last,
          period: i_noise_period,
          threshold: i_noise_threshold,
          automask: i_noise_automask,
          limit: i_noise_limit
      };

  // ---------------------------------------------------------------------------
  // Word stages
  // ---------------------------------------------------------------------------
  // The time base describes the port cycle before, so a word and the busy
  // state of its port cycle meet it a cycle later. The word is judged a
  // cycle after that, when the settings loaded at a boundary show.
  logic [4*N_CH-1:0] word_port;
  logic              busy_port;
  logic [4*N_CH-1:0] word_judge;
  logic              valid_judge;
  logic              first_judge;
  logic              orbit_judge;
  logic [BCID_W-1:0] bcid_judge;
  logic              busy_judge;

  always_ff @(posedge clk) begin
    word_port  <= i_samples;
    word_judge <= word_port;
    if (!rst_n) begin
      busy_port   <= 1'b0;
      valid_judge <= 1'b0;
      first_judge <= 1'b0;
      orbit_judge <= 1'b0;
      bcid_judge  <= '0;
      busy_judge  <= 1'b0;
    end else begin
      busy_port   <= i_tp_busy;
      valid_judge <= i_run;
      first_judge <= i_run && i_phase == '0;
      orbit_judge <= i_run && i_orbit;
      bcid_judge  <= i_bcid;
      busy_judge  <= busy_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Intervals
  // ---------------------------------------------------------------------------
  logic              started;
  int unsigned       orbits;
  settings_t         latched;
  logic              decision;
  logic [ CNT_W-1:0] decision_threshold;
  logic [LIMIT_W-1:0] decision_limit;
  int unsigned       decision_age;
  logic              deciding;

  wire               start = orbit_judge && !started;
  wire               by_length = orbits + 1 >= (1 << latched.period);
  wire               changed = settings != latched;
  wire               ends = orbit_judge && started && (by_length || changed);
  wire               cut = (changed && !by_length) || decision;
  wire               decides = ends && !cut && latched.automask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started      <= 1'b0;
      orbits       <= 0;
      latched      <= RESET_SETTINGS;
      decision     <= 1'b0;
      decision_age <= 0;
      deciding     <= 1'b0;
    end else begin
      if (start || ends) begin
        started <= 1'b1;
        orbits  <= 0;
        latched <= settings;
      end else if (orbit_judge) begin
        orbits <= orbits + 1;
      end
      if (decides) begin
        decision           <= 1'b1;
        decision_threshold <= latched.threshold;
        decision_limit     <= latched.limit;
        decision_age       <= 3;
      end else begin
        if (i_mask_take) decision <= 1'b0;
        decision_age <= decision_age + 1;
      end
      deciding <= decides;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet crossings and counts
  // ---------------------------------------------------------------------------
  // busy_history holds the busy state of phase 0 of the eight crossings
  // before the judged one
  logic [GUARD-1:0] busy_history;
  logic             quiet_hold;
  logic             quiet_count;
  logic             valid_count;
  logic             restart_count;
  logic [4*N_CH-1:0] word_count;
  logic [ N_CH-1:0] last_bit;
  logic [CNT_W-1:0] count[N_CH];
  logic [ N_CH-1:0] noisy;

  wire settings_t window = (start || ends) ? settings : latched;
  wire quiet_first = bcid_judge >= window.first && bcid_judge <= window.last &&
      !busy_judge && busy_history == '0;
  wire quiet = first_judge ? quiet_first : quiet_hold;

  function automatic int edges_of(input logic [3:0] word, input logic last);
    edges_of = int'(word[0] && !last) + int'(word[1] && !word[0]) + int'(word[2] && !word[1]) +
        int'(word[3] && !word[2]);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_history  <= '0;
      quiet_hold    <= 1'b0;
      quiet_count   <= 1'b0;
      valid_count   <= 1'b0;
      restart_count <= 1'b0;
      last_bit      <= '0;
      noisy         <= '0;
    end else begin
      if (first_judge) begin
        busy_history <= {busy_history[GUARD-2:0], busy_judge};
        quiet_hold   <= quiet_first;
      end
      quiet_count   <= valid_judge && quiet;
      valid_count   <= valid_judge;
      restart_count <= start || ends;
      for (int channel = 0; channel < N_CH; channel++) begin
        automatic int edges = quiet_count ? edges_of(word_count[4*channel+:4], last_bit[channel]) : 0;
        if (deciding) noisy[channel] <= count[channel] > decision_threshold;
        if (restart_count) begin
          count[channel] <= CNT_W'(edges);
        end else if (valid_count) begin
          count[channel] <= (int'(count[channel]) + edges > 16'hFFFF) ? 16'hFFFF : count[channel] + CNT_W'(edges);
        end
        if (valid_count) last_bit[channel] <= word_count[4*channel+3];
      end
    end
    word_count <= word_judge;
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic             checking;
  logic             take_prev;
  logic [ N_CH-1:0] new_prev;
  logic [ N_CH-1:0] mask_prev;
  logic             ready_prev;
  logic [LIMIT_W-1:0] limit_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking   <= 1'b0;
      take_prev  <= 1'b0;
      ready_prev <= 1'b0;
    end else begin
      checking   <= 1'b1;
      take_prev  <= i_mask_take;
      ready_prev <= o_mask_ready;
    end
    new_prev  <= o_mask_new;
    mask_prev <= i_auto_mask;
    if (i_mask_take) limit_taken <= decision_limit;
  end

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  a_ready_decision :
  assert property (@(posedge clk) disable iff (!rst_n) o_mask_ready |-> decision)
  else $error("ctc_noise: mask ready without an uncut deciding interval");

  a_new_stable :
  assert property (@(posedge clk) disable iff (!rst_n) checking && ready_prev && o_mask_ready |->
      o_mask_new == new_prev)
  else $error("ctc_noise: new mask bits changed while ready");

  // The waiting decision is applied in the load cycle (B, 0) + 1 of a
  // boundary at least 1,024 cycles after (E, 0)
  a_take_late :
  assert property (@(posedge clk) disable iff (!rst_n) i_mask_take |-> decision_age >= DECIDE + 1)
  else $error("ctc_noise: decision taken %0d cycles after its interval end", $sampled(decision_age));

  // ---------------------------------------------------------------------------
  // New bits within the limit and on noisy channels only
  // ---------------------------------------------------------------------------
  // The bits set at (E, 0) + 4 can only be cleared until the boundary and
  // the new bits were clear then, so the take cycle already bounds the count
  a_limit_take :
  assert property (@(posedge clk) disable iff (!rst_n) i_mask_take && o_mask_new != '0 |->
      $countones(i_auto_mask | o_mask_new) <= decision_limit)
  else $error("ctc_noise: %0d AUTO_MASK bits with the new ones against a limit of %0d",
              $countones($sampled(i_auto_mask | o_mask_new)), $sampled(decision_limit));

  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n) checking && take_prev && new_prev != '0 |->
      $countones(i_auto_mask) <= limit_taken)
  else $error("ctc_noise: %0d AUTO_MASK bits set against a limit of %0d", $countones($sampled(i_auto_mask)),
              $sampled(limit_taken));

  a_noisy :
  assert property (@(posedge clk) disable iff (!rst_n) i_mask_take |-> (o_mask_new & ~noisy) == '0)
  else $error("ctc_noise: new mask bits %h on channels that were not noisy", $sampled(o_mask_new & ~noisy));

endmodule

bind ctc_noise ctc_noise_sva #(
    .N_CH(N_CH)
) u_ctc_noise_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .i_samples        (i_samples),
    .i_run            (i_run),
    .i_phase          (i_phase),
    .i_bcid           (i_bcid),
    .i_orbit          (i_orbit),
    .i_tp_busy        (i_tp_busy),
    .i_noise_first    (i_noise_first),
    .i_noise_last     (i_noise_last),
    .i_noise_period   (i_noise_period),
    .i_noise_threshold(i_noise_threshold),
    .i_noise_automask (i_noise_automask),
    .i_noise_limit    (i_noise_limit),
    .i_auto_mask      (i_auto_mask),
    .o_mask_ready     (o_mask_ready),
    .o_mask_new       (o_mask_new),
    .i_mask_take      (i_mask_take)
);
