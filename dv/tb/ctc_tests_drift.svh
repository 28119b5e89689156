// ===========================================================================
// ctc_tests_drift.svh : drift-tracking tests of the tracker's rules
// ===========================================================================
class ctc_tests_drift extends ctc_tests;

  localparam int ORBIT = 3564;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    found = 1;
    case (name)
      "drift_random":        test_drift_random();
      "drift_reset":         test_drift_reset();
      "drift_reset_access":  test_drift_reset_access();
      "drift_commit_meet":   test_drift_commit_meet();
      "drift_sw_pending":    test_drift_sw_pending();
      "drift_coarse_limits": test_drift_coarse_limits();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // Shared steps
  // =========================================================================
  // Channels calibrated on crossing k0, every board pulsed with the delay
  // that holds that calibration, then the enabling commit
  task automatic drift_start(int xing, int target, int avg, int threshold, int capture,
                             int gap_bcid = 3500, int period = 1);
    bit [15:0] delay;
    bit flowing;
    flowing = hits.enable;
    hits.enable = 0;
    calibrate(k0);
    delay = drift_gap_delay(k0, xing, target);
    fc_write(A_TP_BOARD_MASK, 16'((32'd1 << n_boards) - 1));
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, delay);
    fc_write(A_TP_WIDTH, 16'd8);
    drift_enable(gap_bcid, period, xing, target, avg, threshold, capture);
    hits.enable = flowing;
    $display("DRIFT k0=%0d D=%0d target=%0d avg=%0d threshold=%0d capture=%0d gap_bcid=%0d period=%0d delay=%04h",
             k0, xing, target, avg, threshold, capture, gap_bcid, period, delay);
  endtask

  // Crossing index of the next orbit boundary by counting
  function longint next_boundary();
    return model.xing + ORBIT - model.bcid(model.xing);
  endfunction

  // Waits until the moves of a pulse wait for their boundary
  task automatic wait_moves(int orbits, string what);
    longint start;
    start = clock.cycle;
    while (!model.drift.pending) begin
      @(posedge vif.clk);
      if (clock.cycle - start > longint'(orbits) * ORBIT * PHASES) begin
        fail($sformatf("%s: no moves within %0d orbits", what, orbits));
        return;
      end
    end
  endtask

  // Waits for the boundary that takes the waiting moves
  task automatic wait_moves_taken();
    while (model.drift.pending) @(posedge vif.clk);
    wait_crossings(2);
  endtask

  function int first_waiting(int board);
    for (int c = 16 * board; c < 16 * board + 16; c++)
      if (model.drift.waiting_up[c] || model.drift.waiting_dn[c]) return c;
    return -1;
  endfunction

  function void require_count(int count, string what);
    if (count == 0) fail({what, " was never reached"});
  endfunction

  // Offsets, net moves and counters of a few channels against the model
  task automatic drift_check_channels(int channels[$]);
    foreach (channels[i]) begin
      drift_check_offsets(channels[i], 1);
      drift_check_net(channels[i], 1);
    end
    drift_check_status();
  endtask

  // =========================================================================
  // Tracking under physics traffic with random settings and cable drift
  // =========================================================================
  task automatic test_drift_random();
    int xing, target, avg, threshold, capture, gap_bcid, period, orbits;
    if (!this.randomize()) fail("knob randomization failed");
    orbits = 24;
    max_cycles = longint'(orbits + 16) * ORBIT * PHASES;
    xing      = k0 + $urandom_range(2, 8);
    target    = $urandom_range(0, 39);
    avg       = $urandom_range(0, 2);
    threshold = $urandom_range(1, 2);
    capture   = $urandom_range(5, 12);
    gap_bcid  = $urandom_range(GAP_BCID_MIN, BCID_LAST - GAP_HIT_SPAN);
    if (gap_bcid > BCID_LAST - xing - 5 - DRIFT_PROC) gap_bcid = BCID_LAST - xing - 5 - DRIFT_PROC;
    period    = $urandom_range(1, 2);
    hits.enable = 0;
    apply_knobs();
    drift_start(xing, target, avg, threshold, capture, gap_bcid, period);
    for (int b = 0; b < n_boards; b++)
      set_board_drift(b, ((b % 2 == 0) ? 1 : -1) * int'($urandom_range(2, 5)));
    hits.enable    = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    bcr_enable = 1;
    l1a_enable = 1;
    sbe_ppm    = 10000;
    dbe_ppm    = 3000;

    for (int orbit = 0; orbit < orbits; orbit++) begin
      // Cable drift, one bin at a time, within six bins
      if (orbit % 2 == 0) begin
        int b, step;
        b = $urandom_range(0, n_boards - 1);
        step = ($urandom_range(0, 1) == 0) ? -1 : 1;
        if (hits.drift[b] + step > 6 || hits.drift[b] + step < -6) step = -step;
        set_board_drift(b, hits.drift[b] + step);
        $display("DRIFT orbit %0d: board %0d drifts to %0d bins", orbit, b, hits.drift[b]);
      end

      // Settings committed at the next boundary: those of the measurement,
      // and TP and PHASE values that must not move a gap pulse
      case ($urandom_range(0, 5))
        0: fc_write(A_DRIFT_CAPTURE, 16'($urandom_range(5, 15)));
        1: fc_write(A_DRIFT_THRESHOLD, 16'($urandom_range(1, 3)));
        2: if (avg < 4) begin
             avg++;
             fc_write(A_DRIFT_AVG, 16'(avg));
           end
        3: fc_write(A_TP_DELAY + $urandom_range(0, n_boards - 1), {5'd0, 3'($urandom_range(0, 7)), 2'd0,
                                                                   6'($urandom_range(0, 39))});
        4: fc_write(A_PHASE, 16'($urandom_range(0, 39)));
        default: fc_write(A_DRIFT_PERIOD, 16'($urandom_range(1, 2)));
      endcase
      if (orbit == orbits / 2) fc_write(A_GAP_BCID, 16'(BCID_LAST - xing - DRIFT_PROC - 5 + 1));
      if (orbit == orbits / 2 + 2) fc_write(A_GAP_BCID, 16'(gap_bcid));
      fc_write(A_CMD, 16'h0001);
      fc_flush();
      drift_check_status();
      run_orbits(1);
    end
    drain();
    final_reads();
    drift_check_settings();
    drift_check_status();
    drift_check_net(0, n_ch);
    drift_check_offsets(0, n_ch);
    require_count(model.drift.fired, "a fired gap pulse");
    require_count(model.drift.skipped_late, "a gap pulse skipped as late");
    require_count(model.drift.samples, "a sample");
    require_count(model.drift.rejected, "a rejected entry");
    require_count(model.drift.moves_up, "a move up");
    require_count(model.drift.moves_dn, "a move down");
    require_count(model.drift.applied, "an applied move");
  endtask

  // =========================================================================
  // Reset under traffic with moves waiting and during a measurement
  // =========================================================================
  // Places a reset a few cycles ahead and returns after it
  task automatic reset_here();
    longint at;
    at = clock.cycle + 3 + $urandom_range(0, 6);
    reset_start.push_back(at);
    reset_length.push_back($urandom_range(2, 25));
    while (!reset_in(clock.cycle + 1)) @(posedge vif.clk);
    while (reset_in(clock.cycle + 1)) @(negedge vif.clk);
  endtask

  task automatic drift_traffic();
    hits.enable    = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable     = 1;
    l1a_mean       = 20;
    ready_mode     = READY_RANDOM;
  endtask

  task automatic test_drift_reset();
    int pending_resets, measuring_resets, fired_before, applied_before;
    max_cycles = 30 * ORBIT * PHASES;
    k0 = 8;
    directed_after_reset = 1;
    drift_traffic();
    for (int round = 0; round < 2; round++) begin
      drift_start(12, 5, 0, 1, 8);
      set_board_drift(0, 4);
      set_board_drift(1, -4);
      if (round == 0) begin
        // Moves waiting for their boundary are dropped
        wait_moves(3, "reset with moves waiting");
        if (model.drift.pending) begin
          pending_resets++;
          reset_here();
        end
      end else begin
        // A pulse under measurement is abandoned
        while (model.drift.pulse == null) @(posedge vif.clk);
        wait_crossings($urandom_range(1, 8));
        if (model.drift.pulse != null) begin
          measuring_resets++;
          reset_here();
        end
      end
      set_board_drift(0, 0);
      set_board_drift(1, 0);

      // Tracking is off after reset: no gap pulse in a whole orbit
      fired_before = model.drift.fired;
      wait_crossings(ORBIT + 100);
      if (model.drift.fired != fired_before) fail("gap pulse after reset without an enabling commit");
      drift_check_status();
      drift_check_net(0, 4);
      drift_check_settings();
    end

    // Tracking works again after the resets
    drift_start(12, 5, 0, 1, 8);
    set_board_drift(2, 3);
    applied_before = model.drift.applied;
    run_orbits(3);
    drain();
    final_reads();
    drift_check_status();
    drift_check_net(32, 16);
    drift_check_offsets(32, 16);
    require_count(pending_resets, "a reset with moves waiting");
    require_count(measuring_resets, "a reset during a measurement");
    require_count(model.drift.applied - applied_before, "a move applied after the resets");
  endtask

  // =========================================================================
  // Register access in the first cycle after reset, tracking on before it
  // =========================================================================
  task automatic test_drift_reset_access();
    bit [15:0] data[$];
    bit [15:0] taken[$];
    bit known[$];
    bit ok;
    int moved, enables, fired_before;
    max_cycles = 30 * ORBIT * PHASES;
    k0 = 7;
    drift_traffic();
    drift_start(11, 10, 0, 1, 8);
    for (int b = 0; b < n_boards; b++) set_board_drift(b, (b % 2 == 0) ? 3 : -3);
    wait_moves(3, "moves before the reset");
    wait_moves_taken();
    drift_check_status();
    moved = 0;
    for (int c = 0; c < n_ch; c++) if (model.drift.net[c] != 0) moved++;
    require_count(moved, "a channel with net moves before the reset");
    require_count(model.drift.sent_cnt, "GAP_SENT_CNT above 0 before the reset");

    // An I2C read begins in the first cycle after reset
    reset_here();
    i2c_read_taken(A_DRIFT_STATUS, 8, data, ok, taken, known);
    if (!ok || taken.size() != data.size()) fail("drift status read after reset not acknowledged");
    else foreach (data[i]) begin
      if (taken[i] != 0) fail($sformatf("model register %04h is %04h after reset", A_DRIFT_STATUS + i, taken[i]));
      if (data[i] !== taken[i])
        fail($sformatf("register %04h read %04h in the first access after reset, expected %04h",
                       A_DRIFT_STATUS + i, data[i], taken[i]));
      else drift_reads_checked++;
    end
    drift_check_net(0, n_ch);
    drift_check_settings();

    // Tracking set up again by I2C writes and a commit
    enables = model.drift.enables;
    fired_before = model.drift.fired;
    i2c_write(A_TP_DELAY, '{drift_gap_delay(k0, 11, 10)});
    for (int c = 0; c < 16; c++) i2c_write(A_CH_CFG + c, '{aligned_ch_cfg(c, k0)});
    i2c_write(A_DRIFT_XING, '{16'd11, 16'd10, 16'd0, 16'd1, 16'd8});
    i2c_write(A_DRIFT_EN, '{16'd1});
    i2c_write(A_TP_BOARD_MASK, '{16'h0001});
    i2c_write(A_CMD, '{16'h0001});
    bcr_boundary();
    if (model.drift.enables != enables + 1) fail("tracking not enabled again after the reset");
    run_orbits(2);
    drain();
    final_reads();
    drift_check_status();
    drift_check_net(0, 16);
    require_count(model.drift.fired - fired_before, "a gap pulse after the reset");
  endtask

  // =========================================================================
  // A move and a software commit on one channel at one boundary
  // =========================================================================
  // Quiet channels, so that every channel of a drifted board moves in
  // every pulse; L1As still read the gap hits out
  task automatic quiet_tracking();
    hits.enable    = 1;
    hits.noise_ppm = 0;
    hits.track_ppm = 0;
    l1a_enable     = 1;
    l1a_mean       = 30;
  endtask

  task automatic test_drift_commit_meet();
    int c_written, c_held, moved_on_commit, held_cases, commits;
    bit [15:0] software, held_value;
    max_cycles = 55 * ORBIT * PHASES;
    k0 = 9;
    hits.noise_ppm = 0;
    hits.track_ppm = 0;
    model.scan.strict = 1;
    wait_sweep_done("reset");
    quiet_tracking();
    drift_start(14, 0, 0, 1, 12);
    set_board_drift(0, 8);
    set_board_drift(1, -8);

    // Channel of board 0 written and committed while its move is decided:
    // the commit keeps the software value and drops the move, the other
    // channels move from their committed values
    wait_moves_taken();
    run_orbits(1);
    c_written = 16 * 0 + $urandom_range(0, 15);
    software = aligned_ch_cfg(c_written, k0) ^ 16'h0100;
    commits = model.cfg.commit_cnt;
    fc_write(A_CH_CFG + c_written, software);
    fc_write(A_DEAD_TIME, 16'd5);
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    wait_moves(2, "moves at the commit");
    if (!model.drift.waiting_dn[c_written]) fail($sformatf("channel %0d has no move at the commit", c_written));
    moved_on_commit = model.drift.commit_meets;
    wait_moves_taken();
    if (model.cfg.at(model.xing).get(A_CH_CFG + c_written) != software)
      fail($sformatf("channel %0d lost its software value to a move", c_written));
    if (model.cfg.commit_cnt != commits + 1) fail("the software commit was not taken");
    drift_check_channels('{c_written, c_written ^ 1, 16 + c_written % 16});

    // A commit of another register meets the moves of both boards
    fc_write(A_ROAD_WIDTH, 16'd2);
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    wait_moves(2, "moves at the second commit");
    wait_moves_taken();
    drift_check_channels('{0, 17});

    // A write held past (B,0) lands after the move of its channel. The
    // write starts before the pulse, on a channel whose move is certain.
    // The cables of board 1 drift two bins further, so that its channels
    // move in the pulse of this orbit however long the reads above took.
    wait_bcid(100);
    set_board_drift(1, hits.drift[1] - 2);
    c_held = -1;
    for (int c = 16; c < 32; c++) if (c_held < 0 && gap_error(c) <= -1) c_held = c;
    if (c_held < 0) fail("no channel of board 1 is left to move");
    else begin
      longint target_cycle, call;
      int net_before;
      bit ok;
      net_before = model.drift.net[c_held];
      target_cycle = model.cycle0 + PHASES * next_boundary() + 5;
      call = target_cycle - i2c.done_delay();
      held_value = aligned_ch_cfg(c_held, k0);
      if (call <= clock.cycle) fail("no time left for the held write");
      else begin
        while (clock.cycle < call) @(negedge vif.clk);
        i2c.write(A_CH_CFG + c_held, '{held_value}, ok);
        if (!ok) fail("held write not acknowledged");
        if (i2c.done_cycle != target_cycle)
          fail($sformatf("held write completes in cycle %0d, aimed at %0d", i2c.done_cycle, target_cycle));
        wait_crossings(4);
        if (model.cfg.shadow.get(A_CH_CFG + c_held) != held_value)
          fail($sformatf("channel %0d: shadow %04h after the held write %04h", c_held,
                         model.cfg.shadow.get(A_CH_CFG + c_held), held_value));
        if (model.drift.net[c_held] == net_before)
          fail($sformatf("channel %0d: no move at the boundary of the held write", c_held));
        else held_cases++;
        drift_check_channels('{c_held});
      end
    end

    // A histogram bank over every move so far: fine times of moved,
    // written and unmoved channels, and the BCID bins of the gap hits
    i2c_command(16'h0002);
    wait_swap_long(1);
    wait_frozen();
    begin
      int channels[$];
      channels = '{0, 1, 17, 18, 33, 34, c_written};
      if (c_held >= 0) channels.push_back(c_held);
      compare_fine(channels, "bank over the moves");
    end
    compare_bcid(3490, 50, "bank over the moves");
    run_orbits(1);
    drain();
    final_reads();
    drift_check_status();
    drift_check_net(0, 32);
    drift_check_offsets(0, 32);
    require_count(hist_words_checked, "a histogram word");
    require_count(model.drift.dropped, "a move dropped for a software commit");
    require_count(model.drift.commit_meets - moved_on_commit, "a move on a committed value");
    require_count(held_cases, "a write held past the boundary of a move");
  endtask

  // =========================================================================
  // A software change pending on a channel with a move due
  // =========================================================================
  task automatic test_drift_sw_pending();
    int c, dropped_before, applied_on_channel;
    bit [15:0] software;
    max_cycles = 30 * ORBIT * PHASES;
    k0 = 10;
    quiet_tracking();
    drift_start(15, 20, 0, 1, 10);
    set_board_drift(1, 9);

    // Written without a commit while the move is due: dropped at two
    // boundaries, since no commit is accepted in between
    wait_moves(2, "first moves");
    wait_moves_taken();
    c = 16 + $urandom_range(0, 15);
    software = model.cfg.at(model.xing).get(A_CH_CFG + c);
    software[5:0] = (software[5:0] >= 2) ? software[5:0] - 6'd2 : software[5:0] + 6'd2;
    fc_write(A_CH_CFG + c, software);
    fc_flush();
    dropped_before = model.drift.dropped;
    for (int round = 0; round < 2; round++) begin
      wait_moves(2, "moves on the written channel");
      if (!model.drift.waiting_dn[c]) fail($sformatf("channel %0d has no move in round %0d", c, round));
      wait_moves_taken();
      drift_check_channels('{c});
    end
    if (model.drift.dropped - dropped_before < 2) fail("the pending write did not drop two moves");
    if (model.cfg.at(model.xing).get(A_CH_CFG + c) == software) fail("software value active without a commit");

    // The commit makes the software value active, and later moves apply
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    run_orbits(1);
    if (model.cfg.at(model.xing).get(A_CH_CFG + c) != software) fail("software value not committed");
    applied_on_channel = model.drift.net[c];
    wait_moves(3, "moves after the commit");
    wait_moves_taken();
    applied_on_channel = model.drift.net[c] - applied_on_channel;
    drift_check_channels('{c});
    drain();
    final_reads();
    drift_check_status();
    drift_check_offsets(16, 16);
    drift_check_net(16, 16);
    require_count(model.drift.dropped - dropped_before, "a move dropped for a pending write");
    require_count(applied_on_channel, "a move on the channel after its commit");
  endtask

  // =========================================================================
  // Coarse offsets at 0 and 15 with moves that would leave the range
  // =========================================================================
  // With D = 20 and target 0, the gap error of channel c on board b is
  // delay(c) + offset(c) - (800 - gap_delay(b)). The cables of four channels
  // are set so that each starts three bins off: a move down at offset 0, a
  // move up at offset 639, and fine wraps from offsets 39 and 40.
  task automatic test_drift_coarse_limits();
    int gap[4] = '{359, 40, 200, 200};
    int span[4];
    int low, high, wrap_up, wrap_down;
    int refused_low, refused_high, wrapped_up, wrapped_down;
    max_cycles = 24 * ORBIT * PHASES;
    quiet_tracking();
    hits.enable = 0;
    for (int b = 0; b < n_boards; b++) span[b] = 800 - gap[b];
    low       = 3;
    wrap_down = 5;
    high      = 16 + 7;
    wrap_up   = 16 + 9;
    hits.cable[low]       = span[0] + 3;
    hits.cable[wrap_down] = span[0] + 3 - 40;
    hits.cable[high]      = span[1] - 3 - 639;
    hits.cable[wrap_up]   = span[1] - 3 - 39;
    for (int c = 0; c < n_ch; c++) begin
      int total;
      total = (c == low) ? 0 : (c == wrap_down) ? 40 : (c == high) ? 639 : (c == wrap_up) ? 39 :
              span[c / 16] - hits.cable[c];
      if (total > 639) begin
        hits.cable[c] += total - 639;
        total = 639;
      end
      fc_write(A_CH_CFG + c, {4'd0, 4'(total / 40), 2'd0, 6'(total % 40)});
    end
    fc_write(A_TP_BOARD_MASK, 16'((32'd1 << n_boards) - 1));
    for (int b = 0; b < n_boards; b++)
      fc_write(A_TP_DELAY + b, {5'd0, 3'(gap[b] / 40 - 1), 2'd0, 6'(gap[b] % 40)});
    fc_write(A_TP_WIDTH, 16'd6);
    drift_enable(3500, 1, 20, 0, 0, 1, 6);
    hits.enable = 1;
    foreach (gap[b]) if (b < n_boards) $display("DRIFT board %0d gap delay %0d", b, gap[b]);
    for (int c = 0; c < n_ch; c++)
      if (gap_error(c) != 0 && c != low && c != high && c != wrap_up && c != wrap_down)
        fail($sformatf("channel %0d starts %0d bins off", c, gap_error(c)));

    for (int round = 0; round < 4; round++) begin
      int low_was, high_was, up_was, down_was;
      wait_moves(2, "moves at the coarse limits");
      low_was  = model_offset(low);
      high_was = model_offset(high);
      up_was   = model_offset(wrap_up);
      down_was = model_offset(wrap_down);
      if (model.drift.waiting_dn[low] && low_was == 0) refused_low++;
      if (model.drift.waiting_up[high] && high_was == 639) refused_high++;
      if (model.drift.waiting_up[wrap_up] && up_was == 39) wrapped_up++;
      if (model.drift.waiting_dn[wrap_down] && down_was == 40) wrapped_down++;
      wait_moves_taken();
      $display("DRIFT round %0d: offsets %0d %0d %0d %0d, refused %0d", round, model_offset(low),
               model_offset(high), model_offset(wrap_up), model_offset(wrap_down), model.drift.refused_cnt);
      if (round == 0 || round == 3) drift_check_channels('{low, high, wrap_up, wrap_down});
    end
    drain();
    final_reads();
    drift_check_offsets(0, 32);
    drift_check_status();
    if (model_offset(low) != 0 || model_offset(high) != 639)
      fail("a channel at a coarse limit moved out of it");
    require_count(refused_low, "a move below coarse 0");
    require_count(refused_high, "a move above coarse 15");
    require_count(wrapped_up, "a move from fine 39 into the next coarse step");
    require_count(wrapped_down, "a move from fine 0 into the previous coarse step");
  endtask

endclass
