// =============================================================================
// ctc_fv_noise.sv : noise monitor and automatic mask proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_noise #(
    parameter N_BOARDS = 4
) (
    input wire clk,

    // Free inputs of the proof
    input wire                            rst_n,
    input wire                            bc_strobe,
    input wire                            bcr,
    input wire [      4*16*N_BOARDS-1:0]  samples,
    input wire                            tp_busy,
    input wire [        `CTC_BCID_W-1:0]  set_first,
    input wire [        `CTC_BCID_W-1:0]  set_last,
    input wire [`CTC_NOISE_PERIOD_W-1:0]  set_period,
    input wire [   `CTC_NOISE_CNT_W-1:0]  set_threshold,
    input wire                            set_automask,
    input wire [ `CTC_NOISE_LIMIT_W-1:0]  set_limit,
    input wire                            release_cmd,
    input wire                            clear_cmd,
    input wire                            reg_rd,
    input wire [        `CTC_REG_AW-1:0]  reg_addr,
    input wire                            clr_valid,
    input wire [                    3:0]  clr_word,
    input wire [                   15:0]  clr_data,
    input wire                            free_ready,
    input wire [        16*N_BOARDS-1:0]  free_new,
    input wire [        16*N_BOARDS-1:0]  upset_a,
    input wire [        16*N_BOARDS-1:0]  upset_b,
    input wire [        16*N_BOARDS-1:0]  upset_c
);

  localparam N_CH = 16 * N_BOARDS;
  localparam WORDS = N_CH / 16;
  localparam PHASE_W = `CTC_PHASE_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam PERIOD_W = `CTC_NOISE_PERIOD_W;
  localparam CNT_W = `CTC_NOISE_CNT_W;
  localparam LIMIT_W = `CTC_NOISE_LIMIT_W;
  localparam SET_W = 2 * BCID_W + PERIOD_W + CNT_W + 1 + LIMIT_W;
  localparam AGE_W = 11;
  localparam [PHASE_W-1:0] PHASE_LAST = `CTC_PHASES - 1;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  reg       init_reg = 1'b1;
  reg [1:0] settle_reg = 2'd0;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (settle_reg != 2'd3) settle_reg <= settle_reg + 2'd1;
  end

  // The word registers have no reset and agree with the harness's own from
  // the first, second and third cycle on
  wire settled_port = settle_reg >= 2'd1;
  wire settled_judge = settle_reg >= 2'd2;
  wire settled_count = settle_reg == 2'd3;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  // The phase counter of the timing unit, with a free strobe and a free BCR,
  // so crossings may be cut short and boundaries may come at any crossing.
  // The registers describe the port cycle before, as the unit's outputs do.
  reg               run_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [ BCID_W-1:0] bcid_reg;
  reg               orbit_reg;

  wire              phase_last = phase_reg == PHASE_LAST;
  wire              slot = run_reg ? (bc_strobe | phase_last) : bc_strobe;
  wire [ BCID_W-1:0] bcid_next = (!run_reg || bcr || bcid_reg == `CTC_BCID_LAST) ?
                                 {BCID_W{1'b0}} : bcid_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
      bcid_reg  <= {BCID_W{1'b0}};
      orbit_reg <= 1'b0;
    end else begin
      orbit_reg <= slot && bcid_next == {BCID_W{1'b0}};
      if (slot) begin
        run_reg   <= 1'b1;
        phase_reg <= {PHASE_W{1'b0}};
        bcid_reg  <= bcid_next;
      end else if (run_reg) begin
        phase_reg <= phase_reg + 1'b1;
      end
    end
  end

  // The edge group and the group Others load in (B, 0) + 1, the cycle that
  // marks the boundary, and show the new values from the cycle after it
  wire boundary = run_reg && orbit_reg;

  // ---------------------------------------------------------------------------
  // Active noise settings
  // ---------------------------------------------------------------------------
  // A commit may change any setting at any boundary, within the ranges that
  // the configuration unit clamps to
  reg [ BCID_W-1:0] first_reg;
  reg [ BCID_W-1:0] last_reg;
  reg [PERIOD_W-1:0] period_reg;
  reg [  CNT_W-1:0] threshold_reg;
  reg               automask_reg;
  reg [LIMIT_W-1:0] limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg     <= `CTC_RST_NOISE_FIRST;
      last_reg      <= `CTC_RST_NOISE_LAST;
      period_reg    <= `CTC_RST_NOISE_PERIOD;
      threshold_reg <= `CTC_RST_NOISE_THR;
      automask_reg  <= 1'b0;
      limit_reg     <= `CTC_RST_NOISE_LIMIT;
    end else if (boundary) begin
      first_reg     <= set_first;
      last_reg      <= set_last;
      period_reg    <= set_period;
      threshold_reg <= set_threshold;
      automask_reg  <= set_automask;
      limit_reg     <= set_limit;
    end
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (set_first <= `CTC_NOISE_BCID_MAX);
    assume (set_last <= `CTC_NOISE_BCID_MAX);
    assume (set_period <= `CTC_NOISE_PERIOD_MAX);
    assume (set_limit <= N_CH);
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  wire            mask_ready;
  wire [N_CH-1:0] mask_new;
  wire            mask_take;
  wire [N_CH-1:0] auto_mask;
  wire [WORDS-1:0] repair;

`ifdef FV_HOLD
  // The decision is free, so the mask proof holds for any monitor
  assign mask_ready = free_ready;
  assign mask_new   = free_new;
`else
  ctc_noise #(
      .N_BOARDS(N_BOARDS),
      .N_CH    (N_CH)
  ) u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_samples        (samples),
      .i_run            (run_reg),
      .i_phase          (phase_reg),
      .i_bcid           (bcid_reg),
      .i_orbit          (orbit_reg),
      .i_tp_busy        (tp_busy),
      .i_noise_first    (first_reg),
      .i_noise_last     (last_reg),
      .i_noise_period   (period_reg),
      .i_noise_threshold(threshold_reg),
      .i_noise_automask (automask_reg),
      .i_noise_limit    (limit_reg),
      .i_auto_mask      (auto_mask),
      .o_mask_ready     (mask_ready),
      .o_mask_new       (mask_new),
      .i_mask_take      (mask_take),
      .i_release        (release_cmd),
      .i_clear          (clear_cmd),
      .i_reg_rd         (reg_rd),
      .i_reg_addr       (reg_addr),
      .o_reg_ack        (),
      .o_reg_rdata      ()
  );
`endif

  ctc_cfg_automask #(
      .N_CH(N_CH)
  ) u_am (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_load      (boundary),
      .i_clr_valid (clr_valid),
      .i_clr_word  (clr_word),
      .i_clr_data  (clr_data),
      .i_mask_ready(mask_ready),
      .i_mask_new  (mask_new),
      .o_mask_take (mask_take),
      .o_auto_mask (auto_mask),
      .o_repair    (repair)
  );

  // ---------------------------------------------------------------------------
  // Time base and settings invariants
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!init_reg) begin
      assert (phase_reg <= PHASE_LAST);
      assert (bcid_reg <= `CTC_BCID_LAST);
      if (orbit_reg) assert (run_reg && phase_reg == 0 && bcid_reg == 0);
      assert (first_reg <= `CTC_NOISE_BCID_MAX);
      assert (last_reg <= `CTC_NOISE_BCID_MAX);
      assert (period_reg <= `CTC_NOISE_PERIOD_MAX);
      assert (limit_reg <= N_CH);
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  reg            checking_reg = 1'b0;
  reg            load_prev_reg;
  reg            take_prev_reg;
  reg [N_CH-1:0] mask_prev_reg;
  reg [N_CH-1:0] new_prev_reg;

  always @(posedge clk) begin
    checking_reg  <= rst_n && !init_reg;
    load_prev_reg <= boundary;
    take_prev_reg <= mask_take;
    mask_prev_reg <= auto_mask;
    new_prev_reg  <= mask_new;
  end

  // Counted as a tree of pairs, which the solvers take far better than a
  // chain when they compare counts of related vectors
  function automatic [LIMIT_W-1:0] ones;
    input [N_CH-1:0] bits;
    reg     [LIMIT_W-1:0] level[0:N_CH-1];
    integer               index;
    integer               width;
    begin
      for (index = 0; index < N_CH; index = index + 1) level[index] = {{(LIMIT_W - 1) {1'b0}}, bits[index]};
      for (width = N_CH / 2; width >= 1; width = width / 2) begin
        for (index = 0; index < width; index = index + 1) level[index] = level[2*index] + level[2*index+1];
      end
      ones = level[0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // A load without new bits sets no bit
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking_reg && load_prev_reg && !(take_prev_reg && new_prev_reg != 0)) begin
      assert ((auto_mask & ~mask_prev_reg) == 0);
    end
  end

`ifdef FV_HOLD
  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------
  // Each copy's register is cut in the script and given here as the value
  // the copy would have written, with any bits flipped but never one bit in
  // two copies. New flips come only while the three copies agree.
  wire [N_CH-1:0] copy_a = u_am.u_am_copy_a.o_copy;
  wire [N_CH-1:0] copy_b = u_am.u_am_copy_b.o_copy;
  wire [N_CH-1:0] copy_c = u_am.u_am_copy_c.o_copy;
  wire [N_CH-1:0] vote = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);

  function automatic [N_CH-1:0] copy_next;
    input [N_CH-1:0] own;
    input [N_CH-1:0] other_a;
    input [N_CH-1:0] other_b;
    input [N_CH-1:0] load;
    input [N_CH-1:0] shadow;
    begin
      copy_next = (load & shadow) |
          (~load & ((own & other_a) | (own & other_b) | (other_a & other_b)));
    end
  endfunction

  reg [N_CH-1:0] written_a_reg;
  reg [N_CH-1:0] written_b_reg;
  reg [N_CH-1:0] written_c_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_a_reg <= {N_CH{1'b0}};
      written_b_reg <= {N_CH{1'b0}};
      written_c_reg <= {N_CH{1'b0}};
    end else begin
      written_a_reg <= copy_next(copy_a, u_am.u_am_copy_a.i_other_a, u_am.u_am_copy_a.i_other_b,
                                 u_am.u_am_copy_a.i_load, u_am.u_am_copy_a.i_shadow) ^ upset_a;
      written_b_reg <= copy_next(copy_b, u_am.u_am_copy_b.i_other_a, u_am.u_am_copy_b.i_other_b,
                                 u_am.u_am_copy_b.i_load, u_am.u_am_copy_b.i_shadow) ^ upset_b;
      written_c_reg <= copy_next(copy_c, u_am.u_am_copy_c.i_other_a, u_am.u_am_copy_c.i_other_b,
                                 u_am.u_am_copy_c.i_load, u_am.u_am_copy_c.i_shadow) ^ upset_c;
    end
  end

  always @(*) begin
    if (!init_reg) begin
      assume (copy_a == written_a_reg);
      assume (copy_b == written_b_reg);
      assume (copy_c == written_c_reg);
    end
    assume (((upset_a & upset_b) | (upset_a & upset_c) | (upset_b & upset_c)) == 0);
    if (copy_a != copy_b || copy_a != copy_c) assume ({upset_a, upset_b, upset_c} == 0);
  end

  // ---------------------------------------------------------------------------
  // Own record of the waiting clears
  // ---------------------------------------------------------------------------
  reg  [N_CH-1:0] pending_reg;
  reg  [N_CH-1:0] marks;
  reg  [N_CH-1:0] target_reg;
  reg  [N_CH-1:0] upset_a_reg;
  reg  [N_CH-1:0] upset_b_reg;
  reg  [N_CH-1:0] upset_c_reg;
  integer         word;

  always @(*) begin
    marks = {N_CH{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (clr_valid && clr_word == word) marks[16*word+:16] = clr_data;
    end
  end

  wire [N_CH-1:0] loaded = (auto_mask & ~pending_reg) | (mask_ready ? mask_new : {N_CH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {N_CH{1'b0}};
    end else if (boundary) begin
      pending_reg <= marks;
    end else begin
      pending_reg <= pending_reg | marks;
    end
    target_reg <= boundary ? loaded : auto_mask;
    upset_a_reg <= rst_n ? upset_a : {N_CH{1'b0}};
    upset_b_reg <= rst_n ? upset_b : {N_CH{1'b0}};
    upset_c_reg <= rst_n ? upset_c : {N_CH{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // AUTO_MASK moves only in a boundary's load cycle
  // ---------------------------------------------------------------------------
  // Outside a load cycle the vote holds and every copy takes the vote, which
  // repairs an upset copy. A load writes the clears and new bits into all
  // three. Only the flip given in the cycle before can make a copy differ.
  wire [N_CH-1:0] differ = (copy_a ^ auto_mask) | (copy_b ^ auto_mask) | (copy_c ^ auto_mask);
  wire [N_CH-1:0] upset_reg = upset_a_reg | upset_b_reg | upset_c_reg;
  integer         repair_word;

  always @(*) begin
    if (checking_reg) begin
      assert (auto_mask == vote);
      if (!load_prev_reg) assert (auto_mask == mask_prev_reg);
      assert (auto_mask == target_reg);
      assert (((copy_a ^ target_reg) & ~upset_a_reg) == 0);
      assert (((copy_b ^ target_reg) & ~upset_b_reg) == 0);
      assert (((copy_c ^ target_reg) & ~upset_c_reg) == 0);
    end
    if (!init_reg) begin
      assert (pending_reg == u_am.pending_reg);
      assert (((copy_a ^ auto_mask) & ~upset_a_reg) == 0);
      assert (((copy_b ^ auto_mask) & ~upset_b_reg) == 0);
      assert (((copy_c ^ auto_mask) & ~upset_c_reg) == 0);
      assert (((upset_a_reg & upset_b_reg) | (upset_a_reg & upset_c_reg) | (upset_b_reg & upset_c_reg)) == 0);
    end
    if (rst_n && !init_reg) begin
      assert (mask_take == (boundary && mask_ready));
      for (repair_word = 0; repair_word < WORDS; repair_word = repair_word + 1) begin
        assert (repair[repair_word] == |differ[16*repair_word+:16]);
      end
    end
  end
`endif

`ifndef FV_HOLD
  // ---------------------------------------------------------------------------
  // Own record of the word stages
  // ---------------------------------------------------------------------------
  // A word and the busy state of its port cycle are met with the time base a
  // cycle later, and judged once more a cycle later, when a boundary's new
  // settings show. The counts take the judged word in the cycle after that.
  reg [4*N_CH-1:0] word_port_reg;
  reg              busy_port_reg;
  reg [4*N_CH-1:0] word_judge_reg;
  reg              valid_judge_reg;
  reg              first_judge_reg;
  reg              orbit_judge_reg;
  reg [ BCID_W-1:0] bcid_judge_reg;
  reg              busy_judge_reg;

  always @(posedge clk) begin
    word_port_reg  <= samples;
    word_judge_reg <= word_port_reg;
    if (!rst_n) begin
      busy_port_reg   <= 1'b0;
      valid_judge_reg <= 1'b0;
      first_judge_reg <= 1'b0;
      orbit_judge_reg <= 1'b0;
      bcid_judge_reg  <= {BCID_W{1'b0}};
      busy_judge_reg  <= 1'b0;
    end else begin
      busy_port_reg   <= tp_busy;
      valid_judge_reg <= run_reg;
      first_judge_reg <= run_reg && phase_reg == 0;
      orbit_judge_reg <= boundary;
      bcid_judge_reg  <= bcid_reg;
      busy_judge_reg  <= busy_port_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Own record of the intervals
  // ---------------------------------------------------------------------------
  wire [SET_W-1:0] settings = {first_reg, last_reg, period_reg, threshold_reg, automask_reg, limit_reg};

  reg              started_reg;
  reg  [     12:0] orbits_reg;
  reg  [SET_W-1:0] latched_reg;
  reg              decision_reg;
  reg  [  CNT_W-1:0] decision_threshold_reg;
  reg  [LIMIT_W-1:0] decision_limit_reg;
  reg  [  AGE_W-1:0] decision_age_reg;

  wire [ BCID_W-1:0] latched_first = latched_reg[SET_W-1-:BCID_W];
  wire [ BCID_W-1:0] latched_last = latched_reg[SET_W-1-BCID_W-:BCID_W];
  wire [PERIOD_W-1:0] latched_period = latched_reg[CNT_W+1+LIMIT_W+:PERIOD_W];
  wire [  CNT_W-1:0] latched_threshold = latched_reg[1+LIMIT_W+:CNT_W];
  wire               latched_automask = latched_reg[LIMIT_W];
  wire [LIMIT_W-1:0] latched_limit = latched_reg[LIMIT_W-1:0];

  wire               start = orbit_judge_reg && !started_reg;
  wire               by_length = {1'b0, orbits_reg} + 14'd1 >= (14'd1 << latched_period);
  wire               changed = settings != latched_reg;
  wire               ends = orbit_judge_reg && started_reg && (by_length || changed);
  wire               cut = (changed && !by_length) || decision_reg;
  wire               decides = ends && !cut && latched_automask;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg  <= 1'b0;
      orbits_reg   <= 13'd0;
      latched_reg  <= {`CTC_RST_NOISE_FIRST, `CTC_RST_NOISE_LAST, `CTC_RST_NOISE_PERIOD, `CTC_RST_NOISE_THR,
                       1'b0, `CTC_RST_NOISE_LIMIT};
      decision_reg <= 1'b0;
    end else begin
      if (start || ends) begin
        started_reg <= 1'b1;
        orbits_reg  <= 13'd0;
        latched_reg <= settings;
      end else if (orbit_judge_reg) begin
        orbits_reg <= orbits_reg + 13'd1;
      end
      if (decides) begin
        decision_reg <= 1'b1;
      end else if (mask_take) begin
        decision_reg <= 1'b0;
      end
    end
    if (decides) begin
      decision_threshold_reg <= latched_threshold;
      decision_limit_reg     <= latched_limit;
      decision_age_reg   <= 11'd3;
    end else if (decision_age_reg != AGE_MAX) begin
      decision_age_reg <= decision_age_reg + 11'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Own record of the quiet crossings
  // ---------------------------------------------------------------------------
  // busy_history_reg holds the busy state of phase 0 of the eight crossings
  // before the judged one
  reg [`CTC_NOISE_GUARD-1:0] busy_history_reg;
  reg                        quiet_reg;
  reg [         4*N_CH-1:0] word_count_reg;
  reg                        valid_count_reg;
  reg                        quiet_count_reg;
  reg                        restart_reg;
  reg                        deciding_reg;

  wire [BCID_W-1:0] window_first = (start || ends) ? first_reg : latched_first;
  wire [BCID_W-1:0] window_last = (start || ends) ? last_reg : latched_last;
  wire              quiet_first = bcid_judge_reg >= window_first && bcid_judge_reg <= window_last &&
                                  !busy_judge_reg && busy_history_reg == 0;
  wire              quiet = first_judge_reg ? quiet_first : quiet_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_history_reg <= 0;
      quiet_reg        <= 1'b0;
    end else if (first_judge_reg) begin
      busy_history_reg <= {busy_history_reg[`CTC_NOISE_GUARD-2:0], busy_judge_reg};
      quiet_reg        <= quiet_first;
    end
  end

  always @(posedge clk) begin
    word_count_reg <= word_judge_reg;
    if (!rst_n) begin
      valid_count_reg <= 1'b0;
      quiet_count_reg <= 1'b0;
      restart_reg     <= 1'b0;
      deciding_reg    <= 1'b0;
    end else begin
      valid_count_reg <= valid_judge_reg;
      quiet_count_reg <= valid_judge_reg && quiet;
      restart_reg     <= start || ends;
      deciding_reg    <= decides;
    end
  end

  // ---------------------------------------------------------------------------
  // A decision's bits stay within its interval's limit
  // ---------------------------------------------------------------------------
  reg [LIMIT_W-1:0] limit_taken_reg;

  always @(posedge clk) begin
    if (mask_take) limit_taken_reg <= decision_limit_reg;
  end

  // The decision is applied in the load cycle (B, 0) + 1 of a boundary B at
  // least 1,024 cycles after (E, 0). The count of the mask with the new bits
  // in that cycle and the count after the load are proved in two tasks, as
  // each takes the solver long.
  always @(*) begin
    if (rst_n && !init_reg && mask_take) assert (decision_age_reg >= `CTC_NOISE_DECIDE + 1);
`ifdef FV_LIMIT_LOAD
    if (checking_reg && take_prev_reg && new_prev_reg != 0) begin
      assert (ones(auto_mask) <= limit_taken_reg);
    end
`endif
`ifdef FV_LIMIT_TAKE
    if (rst_n && !init_reg && mask_take && mask_new != 0) begin
      assert (ones(auto_mask | mask_new) <= decision_limit_reg);
    end
`endif
  end
`endif

`ifdef FV_NOISY
  // ---------------------------------------------------------------------------
  // Own record of the counts
  // ---------------------------------------------------------------------------
  // The counts become valid with the first restart after reset. At an
  // interval end they hold the completed interval until the restart, and a
  // deciding end keeps its noisy channels until the next one.
  reg [      N_CH-1:0] last_bit_reg;
  reg [CNT_W*N_CH-1:0] count_reg;
  reg                  counting_reg;
  reg [      N_CH-1:0] noisy_reg;
  reg [CNT_W*N_CH-1:0] count_next;
  reg [      N_CH-1:0] noisy_next;
  reg [           3:0] word;
  reg [           2:0] edges;
  reg [       CNT_W:0] sum;
  integer              channel;

  always @(*) begin
    count_next = count_reg;
    noisy_next = noisy_reg;
    for (channel = 0; channel < N_CH; channel = channel + 1) begin
      word  = word_count_reg[4*channel+:4];
      edges = {2'd0, word[0] & !last_bit_reg[channel]} + {2'd0, word[1] & !word[0]} +
              {2'd0, word[2] & !word[1]} + {2'd0, word[3] & !word[2]};
      if (!quiet_count_reg) edges = 3'd0;
      if (deciding_reg) noisy_next[channel] = count_reg[CNT_W*channel+:CNT_W] > decision_threshold_reg;
      if (restart_reg) begin
        count_next[CNT_W*channel+:CNT_W] = {{(CNT_W - 3) {1'b0}}, edges};
      end else if (valid_count_reg) begin
        sum = {1'b0, count_reg[CNT_W*channel+:CNT_W]} + {{(CNT_W - 2) {1'b0}}, edges};
        count_next[CNT_W*channel+:CNT_W] = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_bit_reg <= {N_CH{1'b0}};
      counting_reg <= 1'b0;
      noisy_reg    <= {N_CH{1'b0}};
    end else begin
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if (valid_count_reg) last_bit_reg[channel] <= word_count_reg[4*channel+3];
      end
      if (restart_reg) counting_reg <= 1'b1;
      noisy_reg <= noisy_next;
    end
    count_reg <= count_next;
  end

  // ---------------------------------------------------------------------------
  // Only a noisy channel of an uncut interval gets a bit
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (rst_n && !init_reg) begin
      if (mask_ready) assert (decision_reg);
      if (mask_take) assert ((mask_new & ~noisy_reg) == 0);
    end
  end
`endif

`ifndef FV_HOLD
  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // Without upsets the mask copies agree. The monitor's word stages,
  // interval state and decision state follow the harness's own records. No
  // property above reads the monitor's internals.
  wire [N_CH-1:0] copy_a = u_am.u_am_copy_a.o_copy;
  wire [N_CH-1:0] copy_b = u_am.u_am_copy_b.o_copy;
  wire [N_CH-1:0] copy_c = u_am.u_am_copy_c.o_copy;
  wire [SET_W-1:0] monitor_latched = {u_noise.first_bcid_reg, u_noise.last_bcid_reg, u_noise.period_reg,
                                      u_noise.threshold_reg, u_noise.automask_reg, u_noise.limit_reg};

  always @(*) begin
    assert (init_reg == (settle_reg == 2'd0));
    if (settle_reg == 2'd1) assert (!valid_judge_reg && !orbit_judge_reg && !started_reg && !valid_count_reg);
    if (settle_reg == 2'd2) assert (!valid_count_reg && !restart_reg);
    if (!init_reg) begin
      if (settled_port) assert (u_noise.samples_reg == word_port_reg);
      assert (u_noise.busy_reg == busy_port_reg);
      if (settled_judge) assert (u_noise.word_reg == word_judge_reg);
      assert (u_noise.valid_reg == valid_judge_reg);
      assert (u_noise.first_reg == first_judge_reg);
      assert (u_noise.orbit_reg == orbit_judge_reg);
      assert (u_noise.window_reg == (bcid_judge_reg >= latched_first && bcid_judge_reg <= latched_last));
      if (orbit_judge_reg) assert (bcid_judge_reg == 0);
      assert (u_noise.busy_first_reg == busy_judge_reg);
      assert (copy_a == copy_b && copy_b == copy_c);
      assert (u_noise.started_reg == started_reg);
      assert (u_noise.orbits_reg == orbits_reg);
      assert (orbits_reg < (13'd1 << latched_period));
      assert (latched_period <= `CTC_NOISE_PERIOD_MAX);
      assert (monitor_latched == latched_reg);
      assert (u_noise.decision_pending == decision_reg);
      assert (u_noise.busy_history_reg == busy_history_reg);
      assert (u_noise.quiet_hold_reg == quiet_reg);
      assert (u_noise.count_valid_reg == valid_count_reg);
      assert (u_noise.count_quiet_reg == quiet_count_reg);
      assert (u_noise.restart_reg == restart_reg);
      assert (deciding_reg == (decision_reg && decision_age_reg == 11'd3));
      if (restart_reg) assert (started_reg);
      if (quiet_count_reg) assert (valid_count_reg);
      if (settled_count) assert (u_noise.count_word_reg == word_count_reg);
      if (decision_reg && u_noise.u_decide.age_reg == 11'd3) begin
        assert (u_noise.decide_threshold_reg == decision_threshold_reg);
      end
      if (decision_reg) assert (u_noise.u_decide.limit_reg == decision_limit_reg);
    end
  end
`endif

`ifdef FV_NOISY
  always @(*) begin
    if (!init_reg) begin
      if (counting_reg) assert (started_reg);
      if (deciding_reg) assert (restart_reg && counting_reg);
      if (started_reg && !restart_reg) assert (counting_reg);
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < N_CH; lane = lane + 1) begin : g_lane
      always @(*) begin
        if (!init_reg) begin
          assert (u_noise.g_ch[lane].u_count.last_reg == last_bit_reg[lane]);
          if (counting_reg) assert (u_noise.g_ch[lane].u_count.count_reg == count_reg[CNT_W*lane+:CNT_W]);
        end
      end
    end
  endgenerate
`endif

`ifndef FV_HOLD
  // Decision steps, counted in cycles from (E, 0). The walk takes one
  // channel a cycle from step 7 and rotates the candidates and new bits, so
  // after k walked channels channel j sits at bit (j - k) mod N_CH, and the
  // new bits of the walked channels fill the top k bits. used_reg holds the
  // mask bits of step 4, which the monitor counts for the room.
  wire               pending = u_noise.u_decide.pending_reg;
  wire [  AGE_W-1:0] age = u_noise.u_decide.age_reg;
  wire [        7:0] walked = age < 11'd7 ? 8'd0 : age >= 11'd7 + N_CH ? N_CH : age - 11'd7;
  wire [        7:0] turn = walked == N_CH ? 8'd0 : walked;
  wire [ N_CH-1:0]   cand = u_noise.u_decide.cand_reg;
  wire [ N_CH-1:0]   given = u_noise.u_decide.new_reg;
  wire [LIMIT_W-1:0] room = u_noise.u_decide.room_reg;
  wire [LIMIT_W-1:0] given_count = u_noise.u_decide.new_count_reg;
  wire [ N_CH-1:0]   walked_bits = ~({N_CH{1'b1}} >> walked);
  reg  [ N_CH-1:0]   used_reg;
  wire [LIMIT_W-1:0] used_count = ones(used_reg);
  wire [LIMIT_W-1:0] room_start = decision_limit_reg > used_count ? decision_limit_reg - used_count : 0;
  wire [2*N_CH-1:0]  used_twice = {used_reg, used_reg} >> turn;
  wire [ N_CH-1:0]   used_walked = used_twice[N_CH-1:0];

  always @(posedge clk) begin
    if (pending && age == 11'd4) used_reg <= auto_mask;
  end

  always @(*) begin
    if (!init_reg) begin
      if (pending) begin
        assert (decision_age_reg >= 11'd3);
        assert (age == (decision_age_reg > `CTC_NOISE_DECIDE ? `CTC_NOISE_DECIDE : decision_age_reg));
      end
      assert (u_noise.u_decide.ready_reg == (pending && decision_age_reg > `CTC_NOISE_DECIDE));
      assert (u_noise.u_decide.waiting_reg == (pending && decision_age_reg >= `CTC_NOISE_DECIDE));
`ifdef FV_LIMIT
      if (pending && age == 11'd5) assert (u_noise.u_decide.used_sum == used_count);
      if (pending && age == 11'd6) assert (u_noise.u_decide.used_reg == used_count);
      if (pending && age >= 11'd5) begin
        assert ((auto_mask & ~used_reg) == 0);
        assert ((cand & used_walked) == 0);
      end
      if (pending && age >= 11'd7) begin
        assert ({1'b0, room} + {1'b0, given_count} == {1'b0, room_start});
        assert ((given & walked_bits & used_walked) == 0);
        assert (ones(given & walked_bits) == given_count);
      end
`endif
    end
  end
`endif

`ifdef FV_NOISY
  wire [2*N_CH-1:0] noisy_twice = {noisy_reg, noisy_reg} >> turn;
  wire [  N_CH-1:0] noisy_walked = noisy_twice[N_CH-1:0];

  always @(*) begin
    if (!init_reg && pending && age >= 11'd4) begin
      assert ((cand & ~noisy_walked) == 0);
      assert ((given & walked_bits & ~noisy_walked) == 0);
    end
  end
`endif

endmodule
