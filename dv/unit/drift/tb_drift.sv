// =============================================================================
// tb_drift.sv : random gap pulses against a reference of ctc_drift
// =============================================================================
`include "ctc_defs.vh"

module tb_drift #(
    parameter N_BOARDS = 4,
    parameter N_PULSES = 160,
    parameter SATURATE = 0
);

  localparam N_CH = 16 * N_BOARDS;
  localparam PHASES = `CTC_PHASES;
  localparam BINS = `CTC_BINS;
  localparam POP_LAG = 10;
  localparam READY_LAG = `CTC_DRIFT_READY;
  localparam STROBE_PRE = `CTC_DRIFT_STROBE_PRE;
  localparam PROC = `CTC_DRIFT_PROC;
  localparam SLOTS = 4;
  localparam CLOSE = PROC + 1;
  localparam longint XING_START = 64'd65200;
  localparam longint WATCHDOG_CYCLES = 4000000;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n;
  logic                run;
  logic [         3:0] phase;
  logic [        15:0] xing_port;
  logic                orbit;
  logic                strobe_err;
  logic                gap_fire;
  logic [N_BOARDS-1:0] gap_mask;
  logic                pop_valid;
  logic [        15:0] pop_xing;
  logic [    N_CH-1:0] pop_hit;
  logic [  6*N_CH-1:0] pop_fine;
  logic                drift_en;
  logic [         5:0] phase_off;
  logic [         4:0] drift_xing;
  logic [         5:0] drift_target;
  logic [         2:0] drift_avg;
  logic [         3:0] drift_thr;
  logic [         3:0] drift_cap;
  logic                move_ready;
  logic [    N_CH-1:0] move_up;
  logic [    N_CH-1:0] move_dn;
  logic                move_take;
  logic                clear;
  logic                reg_rd;
  logic [        15:0] reg_addr;
  logic                reg_ack;
  logic [        15:0] reg_rdata;

  always #5 clk = ~clk;

  ctc_drift #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_run         (run),
      .i_phase       (phase),
      .i_xing        (xing_port),
      .i_orbit       (orbit),
      .i_strobe_err  (strobe_err),
      .i_gap_fire    (gap_fire),
      .i_gap_mask    (gap_mask),
      .s_pop_valid   (pop_valid),
      .s_pop_xing    (pop_xing),
      .s_pop_hit     (pop_hit),
      .s_pop_fine    (pop_fine),
      .i_drift_en    (drift_en),
      .i_phase_off   (phase_off),
      .i_drift_xing  (drift_xing),
      .i_drift_target(drift_target),
      .i_drift_avg   (drift_avg),
      .i_drift_thr   (drift_thr),
      .i_drift_cap   (drift_cap),
      .o_move_ready  (move_ready),
      .o_move_up     (move_up),
      .o_move_dn     (move_dn),
      .i_move_take   (move_take),
      .i_clear       (clear),
      .i_reg_rd      (reg_rd),
      .i_reg_addr    (reg_addr),
      .o_reg_ack     (reg_ack),
      .o_reg_rdata   (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference model (interface specification, drift tracking)
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     g;
    int         d;
    int         target;
    int         phase;
    int         avg;
    int         thr;
    int         cap;
    longint     close_cycle;
    bit         closed;
    bit         loaded     [SLOTS];
    bit         hit        [SLOTS][N_CH];
    int         fine       [SLOTS][N_CH];
  } pulse_t;

  class drift_model;
    int          sum       [N_CH];
    int          count     [N_CH];
    bit          up        [N_CH];
    bit          dn        [N_CH];
    bit          ready;
    int          void_cnt;
    int          reject_cnt;
    longint      errors    [$];
    longint      orbits    [$];
    bit          active;
    bit          clear_pending;
    pulse_t      pulse;

    // Statistics
    int          evaluated;
    int          voids;
    int          samples;
    int          rejects;
    int          ties;
    int          moves_up;
    int          moves_dn;
    int          decisions;
    int          fourth_samples;
    int          avg_clears;
    int          held_clears;

    function void reset();
      foreach (sum[c]) begin
        sum[c]   = 0;
        count[c] = 0;
        up[c]    = 1'b0;
        dn[c]    = 1'b0;
      end
      ready      = 1'b0;
      void_cnt   = 0;
      reject_cnt = 0;
      errors.delete();
      orbits.delete();
      active        = 1'b0;
      clear_pending = 1'b0;
    endfunction

    function void enable();
      foreach (sum[c]) begin
        sum[c]   = 0;
        count[c] = 0;
        up[c]    = 1'b0;
        dn[c]    = 1'b0;
      end
      ready         = 1'b0;
      active        = 1'b0;
      clear_pending = 1'b0;
    endfunction

    // Averaging change, counted when it drops a partial sum
    function void clear_sums(input bit held);
      bit dropped = 1'b0;
      foreach (sum[c]) begin
        if (count[c] != 0) dropped = 1'b1;
        sum[c]   = 0;
        count[c] = 0;
      end
      if (dropped && held) held_clears++;
      else if (dropped) avg_clears++;
    endfunction

    function bit void_of(pulse_t p);
      foreach (orbits[i]) if (orbits[i] >= p.g + 1 && orbits[i] <= p.g + p.d + CLOSE) return 1'b1;
      foreach (errors[i]) begin
        if (errors[i] >= p.g + p.d - STROBE_PRE && errors[i] <= p.g + p.d + CLOSE) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Returns the counter increments of the pulse
    function void evaluate(input bit [N_BOARDS-1:0] mask, output int void_add,
                           output int reject_add);
      pulse_t p = pulse;
      bit     any_move = 1'b0;
      void_add   = 0;
      reject_add = 0;
      active     = 1'b0;
      if (void_of(p)) begin
        void_add = 1;
        voids++;
        return;
      end
      evaluated++;
      for (int c = 0; c < N_CH; c++) begin
        int best_k = -1;
        int best_e = 0;
        int entries = 0;
        if (!mask[c/16]) continue;
        for (int k = 0; k < SLOTS; k++) begin
          int e;
          if (!(p.loaded[k] && p.hit[k][c])) continue;
          entries++;
          e = BINS * (k - 1) + p.fine[k][c] - p.phase - p.target;
          if (best_k < 0 || (e < 0 ? -e : e) < (best_e < 0 ? -best_e : best_e)) begin
            best_k = k;
            best_e = e;
          end else if ((e < 0 ? -e : e) == (best_e < 0 ? -best_e : best_e)) begin
            ties++;
          end
        end
        if (best_k >= 0 && (best_e < 0 ? -best_e : best_e) <= p.cap) begin
          samples++;
          if (best_k == SLOTS - 1) fourth_samples++;
          entries--;
          sum[c]   += best_e;
          count[c] += 1;
          if (count[c] >= (1 << p.avg)) begin
            decisions++;
            if (sum[c] >= p.thr * (1 << p.avg)) begin
              dn[c] = 1'b1;
              any_move = 1'b1;
              moves_dn++;
            end else if (sum[c] <= -p.thr * (1 << p.avg)) begin
              up[c] = 1'b1;
              any_move = 1'b1;
              moves_up++;
            end
            sum[c]   = 0;
            count[c] = 0;
          end
        end
        reject_add += entries;
      end
      rejects += reject_add;
      if (any_move) ready = 1'b1;
    endfunction

    function void take();
      ready = 1'b0;
      foreach (up[c]) begin
        up[c] = 1'b0;
        dn[c] = 1'b0;
      end
    endfunction
  endclass

  drift_model model = new();

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint          at;
    longint          xing;
    logic [N_CH-1:0] hit;
    logic [6*N_CH-1:0] fine;
  } pop_t;

  pop_t   pops         [$];
  bit     orbit_at     [longint];
  bit     error_at     [longint];
  longint cycle = 0;
  longint xing = XING_START;
  int     phase_count = 0;
  bit     planned = 1'b0;
  longint plan_g;
  int     plan_phase;
  int     plan_d;
  longint take_wait_xing = -1;
  int     bias         [N_CH];
  bit     read_pending = 1'b0;
  logic   [15:0] read_expected;
  bit     read_own;
  bit     take_seen = 1'b0;
  int     scenario_seen[9];
  int     next_scenario = 1;
  bit     model_enable = 1'b0;
  bit     scramble_pending = 1'b0;
  bit     late_avg_pending = 1'b0;
  int     avg_seen = -1;

  int     checks = 0;
  int     errors = 0;
  int     reads_checked = 0;
  int     clears = 0;
  int     resets = 0;
  int     enables = 0;
  int     fired = 0;
  int     takes = 0;
  int     ready_cycles = 0;
  int     void_records = 0;
  int     saturated_reads = 0;
  int     reset_first = SATURATE ? 4 : N_PULSES / 3;
  int     reset_second = SATURATE ? 8 : 2 * N_PULSES / 3;

  function automatic bit [15:0] sat16(input int value);
    return (value > 16'hFFFF) ? 16'hFFFF : 16'(value);
  endfunction

  function automatic bit all_scenarios_seen();
    foreach (scenario_seen[i]) if (scenario_seen[i] == 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // Window crossing content: a channel biased hit near the target, extra
  // entries, outliers and exact ties between crossings
  function automatic void window_pop(input pulse_t p, input int k, output logic [N_CH-1:0] hit,
                                     output logic [6*N_CH-1:0] fine);
    int offset = p.phase + p.target;
    for (int c = 0; c < N_CH; c++) begin
      int choice = $urandom_range(99);
      int spot;
      int e;
      hit[c] = 1'b0;
      fine[6*c+:6] = 6'($urandom_range(BINS - 1));
      if (choice < 55) begin
        e    = bias[c] + $urandom_range(4) - 2;
        spot = e + offset + BINS;
        if (spot >= 0 && spot < SLOTS * BINS && spot / BINS == k) begin
          hit[c] = 1'b1;
          fine[6*c+:6] = 6'(spot % BINS);
        end
      end else if (choice < 75) begin
        // Exact tie, mirrored around the target
        int m = int'(($urandom_range(3) == 0) ? $urandom_range(1, 60) : $urandom_range(1, 10));
        int low = offset + BINS - m;
        int high = offset + BINS + m;
        if (low >= 0 && high < SLOTS * BINS && low / BINS != high / BINS) begin
          if (low / BINS == k) begin
            hit[c] = 1'b1;
            fine[6*c+:6] = 6'(low % BINS);
          end else if (high / BINS == k) begin
            hit[c] = 1'b1;
            fine[6*c+:6] = 6'(high % BINS);
          end
        end
      end
      if (choice >= 75 && choice < (SATURATE ? 100 : 92)) hit[c] = 1'b1;
      if (SATURATE && !hit[c]) hit[c] = 1'b1;
    end
  endfunction

  function automatic void plan_pulse();
    int scenario;
    planned    = 1'b1;
    plan_g     = xing + longint'($urandom_range(24, 40));
    plan_phase = $urandom_range(1);
    plan_d     = $urandom_range(31);
    // Window edges in turn, so every one is met in a short run
    if ($urandom_range(1) == 0) begin
      scenario = 0;
    end else begin
      scenario      = next_scenario;
      next_scenario = next_scenario % 8 + 1;
    end
    scenario_seen[scenario]++;
    case (scenario)
      1: orbit_at[plan_g] = 1'b1;
      2: orbit_at[plan_g+1] = 1'b1;
      3: orbit_at[plan_g+plan_d+CLOSE] = 1'b1;
      4: orbit_at[plan_g+plan_d+CLOSE+1] = 1'b1;
      5: error_at[plan_g+plan_d-STROBE_PRE-1] = 1'b1;
      6: error_at[plan_g+plan_d-STROBE_PRE] = 1'b1;
      7: error_at[plan_g+plan_d+CLOSE] = 1'b1;
      8: error_at[plan_g+plan_d+CLOSE+1] = 1'b1;
      default: ;
    endcase
    drift_xing   = 5'(plan_d);
    drift_target = 6'($urandom_range(BINS - 1));
    phase_off    = 6'($urandom_range(BINS - 1));
    // Offsets near a crossing edge allow ties inside the capture range, and
    // the largest offsets put the target in the fourth crossing
    case ($urandom_range(4))
      0: begin
        drift_target = 6'($urandom_range(4));
        phase_off    = 6'($urandom_range(4));
      end
      1: begin
        drift_target = 6'($urandom_range(16, 20));
        phase_off    = 6'($urandom_range(16, 19));
      end
      2: begin
        drift_target = 6'($urandom_range(33, 39));
        phase_off    = 6'($urandom_range(33, 39));
      end
      default: ;
    endcase
    if ($urandom_range(5) == 0) begin
      drift_avg = 3'($urandom_range(3) == 0 ? $urandom_range(4) : $urandom_range(1));
    end
    drift_thr    = 4'($urandom_range(3) == 0 ? $urandom_range(1, 15) : $urandom_range(1, 3));
    drift_cap    = 4'($urandom_range(3) == 0 ? $urandom_range(15) : $urandom_range(3, 8));
    if ($urandom_range(4) == 0) begin
      foreach (bias[c]) bias[c] = int'($urandom_range(16)) - 8;
    end
  endfunction

  function automatic void scramble_settings();
    drift_xing   = 5'($urandom);
    drift_target = 6'($urandom_range(BINS - 1));
    phase_off    = 6'($urandom_range(BINS - 1));
    if ($urandom_range(4) == 0) drift_avg = 3'($urandom_range(4));
    drift_thr    = 4'($urandom_range(1, 15));
    drift_cap    = 4'($urandom);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  // Inputs are driven just after the edge and the outputs read there show
  // the state of the cycle being driven.
  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("TEST FAILED tb_drift watchdog at cycle %0d", cycle);
      $finish;
    end
  endtask

  task automatic check_outputs(input bit took_last);
    checks++;
    if (move_ready !== model.ready) begin
      fail($sformatf("move_ready %b, expected %b", move_ready, model.ready));
    end
    if (move_ready) ready_cycles++;
    if ((move_up & move_dn) != '0) fail("move up and down on one channel");
    if (model.ready) begin
      for (int c = 0; c < N_CH; c++) begin
        if (move_up[c] !== model.up[c] || move_dn[c] !== model.dn[c]) begin
          fail($sformatf("channel %0d moves up %b dn %b, expected %b %b", c, move_up[c],
                         move_dn[c], model.up[c], model.dn[c]));
          break;
        end
      end
    end
    if (took_last && (move_up != '0 || move_dn != '0)) fail("moves kept after the take");
    if (read_pending) begin
      reads_checked++;
      if (read_own) begin
        if (reg_ack !== 1'b1 || reg_rdata !== read_expected) begin
          fail($sformatf("read ack %b data %h, expected %h", reg_ack, reg_rdata,
                         read_expected));
        end
      end else if (reg_ack !== 1'b0 || reg_rdata !== 16'd0) begin
        fail($sformatf("foreign read answered ack %b data %h", reg_ack, reg_rdata));
      end
    end else if (reg_ack !== 1'b0 || reg_rdata !== 16'd0) begin
      fail("acknowledge without a read");
    end
  endtask

  task automatic drive_idle();
    gap_fire   = 1'b0;
    orbit      = 1'b0;
    strobe_err = 1'b0;
    pop_valid  = 1'b0;
    move_take  = 1'b0;
    clear      = 1'b0;
    reg_rd     = 1'b0;
  endtask

  // One cycle of the timing view and of every source around the tracker
  task automatic drive_cycle();
    drive_idle();
    run       = 1'b1;
    phase     = 4'(phase_count);
    xing_port = 16'(xing);

    // Irregular strobes and orbit boundaries at phase 0
    if (phase_count == 0) begin
      if (orbit_at.exists(xing) || $urandom_range(399) == 0) orbit = 1'b1;
      if (take_wait_xing >= 0 && xing >= take_wait_xing) begin
        orbit          = 1'b1;
        take_wait_xing = -1;
      end
      if (error_at.exists(xing) || $urandom_range(799) == 0) strobe_err = 1'b1;
    end

    // Record-close pops, one per crossing
    if (phase_count == 0) begin
      pop_t pop;
      pop.at   = cycle + POP_LAG;
      pop.xing = xing - 3;
      pop.hit  = '0;
      pop.fine = '0;
      for (int c = 0; c < N_CH; c++) begin
        pop.fine[6*c+:6] = 6'($urandom_range(BINS - 1));
        if ($urandom_range(9) == 0) pop.hit[c] = 1'b1;
      end
      if (model.active) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (pop.xing == model.pulse.g + model.pulse.d - 1 + k) begin
            window_pop(model.pulse, k, pop.hit, pop.fine);
            if ($urandom_range(29) == 0) begin
              pop.hit = '0;
              void_records++;
            end
          end
        end
      end
      pops.push_back(pop);
    end
    while (pops.size() > 0 && pops[0].at < cycle) void'(pops.pop_front());
    if (pops.size() > 0 && pops[0].at == cycle) begin
      pop_t pop = pops.pop_front();
      pop_valid = 1'b1;
      pop_xing  = 16'(pop.xing);
      pop_hit   = pop.hit;
      pop_fine  = pop.fine;
    end else if ($urandom_range(1) == 0) begin
      pop_xing = 16'($urandom);
      pop_hit  = {N_CH{1'bx}};
    end

    // Gap pulses, never while moves wait
    if (drift_en && !model.active && !model.ready && !planned && take_wait_xing < 0 &&
        phase_count == 5) begin
      plan_pulse();
    end
    if (planned && xing == plan_g && phase_count == plan_phase) begin
      gap_fire = 1'b1;
      planned  = 1'b0;
      fired++;
    end

    // Moves taken at an orbit boundary
    move_take = orbit && move_ready && run;
    if (move_take) takes++;

    // Commands and reads
    if (!SATURATE && $urandom_range(299) == 0 || SATURATE && fired == 2 && $urandom_range(9) == 0) begin
      clear = 1'b1;
      clears++;
    end
    if ($urandom_range(3) == 0) begin
      case ($urandom_range(4))
        0, 1: reg_addr = `CTC_A_GAP_VOID_CNT;
        2, 3: reg_addr = `CTC_A_DRIFT_REJ_CNT;
        default: reg_addr = 16'($urandom_range(16'h0240, 16'h0247));
      endcase
      reg_rd = 1'b1;
    end
  endtask

  // Reference step for the cycle just driven
  task automatic model_cycle(output bit took);
    int void_add = 0;
    int reject_add = 0;
    bit rise = 1'b0;

    took = 1'b0;
    if (!rst_n) begin
      model.reset();
      model_enable = 1'b0;
      read_pending = 1'b0;
      avg_seen     = -1;
      return;
    end
    rise = drift_en && !model_enable;
    model_enable = drift_en;

    if (strobe_err) model.errors.push_back(xing);
    if (orbit) model.orbits.push_back(xing);
    while (model.errors.size() > 0 && model.errors[0] < xing - 200) void'(model.errors.pop_front());
    while (model.orbits.size() > 0 && model.orbits[0] < xing - 200) void'(model.orbits.pop_front());

    // Register reads see the counters of this cycle
    read_pending = reg_rd;
    read_own = reg_rd && (reg_addr == `CTC_A_GAP_VOID_CNT || reg_addr == `CTC_A_DRIFT_REJ_CNT);
    read_expected = (reg_addr == `CTC_A_GAP_VOID_CNT) ? sat16(model.void_cnt) :
                                                        sat16(model.reject_cnt);
    if (reg_rd && reg_addr == `CTC_A_DRIFT_REJ_CNT && model.reject_cnt == 16'hFFFF) saturated_reads++;

    if (model.active && model.pulse.closed && cycle == model.pulse.close_cycle + READY_LAG - 1) begin
      model.evaluate(gap_mask, void_add, reject_add);
      if (model.clear_pending) begin
        model.clear_sums(1'b1);
        model.clear_pending = 1'b0;
      end
    end
    if (clear) begin
      model.void_cnt   = 0;
      model.reject_cnt = 0;
    end
    model.void_cnt   = sat16(model.void_cnt + void_add);
    model.reject_cnt = sat16(model.reject_cnt + reject_add);

    if (move_take) begin
      model.take();
      took = 1'b1;
    end
    if (rise) model.enable();

    if (gap_fire && !model.active) begin
      model.active            = 1'b1;
      model.pulse.g           = xing;
      model.pulse.d           = drift_xing;
      model.pulse.target      = drift_target;
      model.pulse.phase       = phase_off;
      model.pulse.avg         = drift_avg;
      model.pulse.thr         = drift_thr;
      model.pulse.cap         = drift_cap;
      model.pulse.closed      = 1'b0;
      model.pulse.loaded      = '{default: 1'b0};
      if ($urandom_range(1) == 0) scramble_pending = 1'b1;
      if ($urandom_range(5) == 0) late_avg_pending = 1'b1;
    end
    if (model.active && !model.pulse.closed && phase_count == 0 &&
        xing == model.pulse.g + model.pulse.d + CLOSE) begin
      model.pulse.closed      = 1'b1;
      model.pulse.close_cycle = cycle;
      if (model.ready) fail("moves waiting at a pulse close");
    end
    if (model.active && pop_valid) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (longint'(pop_xing) == ((model.pulse.g + model.pulse.d - 1 + k) & 64'hFFFF)) begin
          model.pulse.loaded[k] = 1'b1;
          for (int c = 0; c < N_CH; c++) begin
            model.pulse.hit[k][c]  = pop_hit[c];
            model.pulse.fine[k][c] = pop_fine[6*c+:6];
          end
        end
      end
    end

    // A closed pulse adds its samples before an averaging change clears
    if (int'(drift_avg) != avg_seen) begin
      if (model.active && model.pulse.closed) model.clear_pending = 1'b1;
      else model.clear_sums(1'b0);
    end
    avg_seen = drift_avg;
  endtask

  task automatic advance_time();
    phase_count++;
    if (phase_count == PHASES) begin
      phase_count = 0;
      xing++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    static bit took = 1'b0;

    rst_n    = 1'b0;
    drift_en = 1'b0;
    gap_mask = '0;
    run      = 1'b0;
    phase    = '0;
    xing_port = '0;
    pop_xing = '0;
    pop_hit  = '0;
    pop_fine = '0;
    reg_addr = '0;
    $display("TEST STARTED tb_drift N_BOARDS=%0d", N_BOARDS);
    drift_avg = 3'($urandom_range(1));
    scramble_settings();
    foreach (bias[c]) bias[c] = int'($urandom_range(16)) - 8;
    gap_mask = SATURATE ? '1 : N_BOARDS'($urandom) | N_BOARDS'(1);
    drive_idle();
    repeat (3) next_cycle();
    model.reset();
    rst_n = 1'b1;

    while ((fired < N_PULSES || model.active || model.ready) && errors < 40) begin
      next_cycle();
      check_outputs(took);

      // Reset in the middle of the run
      if (fired == reset_first && resets == 0 || fired == reset_second && resets == 1) begin
        if ($urandom_range(20) == 0) begin
          resets++;
          rst_n = 1'b0;
        end
      end else if (!rst_n) begin
        rst_n = 1'b1;
        planned = 1'b0;
        take_wait_xing = -1;
      end

      // Enabling commits with a new gap mask, only between pulses
      if (rst_n && !model.active && !model.ready && !planned && take_wait_xing < 0 &&
          phase_count == 2) begin
        if (!drift_en) begin
          if ($urandom_range(3) == 0) begin
            drift_en = 1'b1;
            enables++;
          end
        end else if ($urandom_range(40) == 0 || gap_mask == '0 ||
                     (fired == N_PULSES / 2 && enables < 2)) begin
          drift_en = 1'b0;
          gap_mask = N_BOARDS'($urandom);
          if (gap_mask == '0) gap_mask[$urandom_range(N_BOARDS - 1)] = 1'b1;
          if ($urandom_range(3) == 0 || SATURATE) gap_mask = '1;
        end
      end

      if (scramble_pending) begin
        scramble_settings();
        scramble_pending = 1'b0;
      end

      // Averaging change while a closed pulse is walked
      if (late_avg_pending && model.active && model.pulse.closed && $urandom_range(15) == 0) begin
        drift_avg        = drift_avg + 3'($urandom_range(1, 4));
        late_avg_pending = 1'b0;
      end

      if (rst_n) begin
        drive_cycle();
        if (model.ready && take_wait_xing < 0 && !move_take) take_wait_xing = xing + $urandom_range(1, 6);
      end else begin
        drive_idle();
        run = 1'b1;
        phase = 4'(phase_count);
        xing_port = 16'(xing);
        planned = 1'b0;
        take_wait_xing = -1;
      end
      model_cycle(took);
      advance_time();
    end

    if (errors == 0 && checks > 0 && model.evaluated >= N_PULSES / 3 && model.voids >= 8 &&
        model.samples > 0 && model.rejects > 0 && model.ties > 0 && model.moves_up > 0 &&
        (!SATURATE || saturated_reads > 100) &&
        model.moves_dn > 0 && takes > 0 && reads_checked > 1000 && clears > 2 && resets >= 2 &&
        enables >= 2 && model.fourth_samples > 0 && model.avg_clears > 0 &&
        (SATURATE || model.held_clears > 0) && all_scenarios_seen()) begin
      $display("TEST PASSED tb_drift N_BOARDS=%0d checks=%0d pulses=%0d evaluated=%0d void=%0d",
               N_BOARDS, checks, fired, model.evaluated, model.voids);
      $display("  samples=%0d rejects=%0d ties=%0d decisions=%0d up=%0d down=%0d takes=%0d",
               model.samples, model.rejects, model.ties, model.decisions, model.moves_up,
               model.moves_dn, takes);
      $display("  reads=%0d clears=%0d resets=%0d enables=%0d void records=%0d saturated reads=%0d",
               reads_checked, clears, resets, enables, void_records, saturated_reads);
      $display("  fourth crossing samples=%0d averaging clears=%0d held clears=%0d",
               model.fourth_samples, model.avg_clears, model.held_clears);
    end else begin
      $error("TEST FAILED tb_drift errors=%0d checks=%0d pulses=%0d evaluated=%0d void=%0d",
             errors, checks, fired, model.evaluated, model.voids);
      $error("  samples=%0d rejects=%0d ties=%0d up=%0d down=%0d takes=%0d reads=%0d",
             model.samples, model.rejects, model.ties, model.moves_up, model.moves_dn, takes,
             reads_checked);
      $error("  clears=%0d resets=%0d enables=%0d scenarios %p saturated reads=%0d",
             clears, resets, enables, scenario_seen, saturated_reads);
      $error("  fourth crossing samples=%0d averaging clears=%0d held clears=%0d",
             model.fourth_samples, model.avg_clears, model.held_clears);
    end
    $finish;
  end

endmodule
