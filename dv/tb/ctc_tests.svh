// ===========================================================================
// ctc_tests.svh : top-level tests selected by name
// ===========================================================================
class ctc_tests extends ctc_env;

  // Knobs drawn once per test with the solver; bulk stimulus uses $urandom
  rand int unsigned latency;
  rand int unsigned win_len;
  rand int unsigned win_pre;
  rand int unsigned road_width;
  rand int unsigned phase;
  rand int unsigned dead_time;
  rand int unsigned k0;

  constraint c_legal {
    latency inside {[16:480]};
    win_len inside {[1:5]};
    win_pre < win_len;
    road_width inside {[0:2]};
    phase inside {[0:15]};
    dead_time inside {[0:20]};
    k0 inside {[5:16]};
  }

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
    model.log_hits = 1;
  endfunction

  task automatic run();
    $display("TEST STARTED %s boards=%0d", test_name, n_boards);
    i2c.idle();
    vif.i2c_addr = i2c.address;
    fork
      clock_loop();
    join_none
    case (test_name)
      "smoke":           test_smoke();
      "random_main":     test_random_main(6000);
      "reset_traffic":   test_reset_traffic();
      "config_commit":   test_config_commit();
      "phase_change":    test_phase_change();
      "boundary_wrap":   test_boundary_wrap();
      "evcnt_rollover":  test_evcnt_rollover();
      "derand_full":     test_derand_full();
      "zero_loss":       test_zero_loss();
      "trig_latency":    test_trig_latency();
      "test_pulse":      test_test_pulse();
      "slot_edge":       test_slot_edge();
      "l1_upset":        test_upset("level-1 SRAM");
      "cfg_upset":       test_upset("configuration triplet");
      default: fail($sformatf("no test named %s", test_name));
    endcase
    finish();
    $finish;
  endtask

  // Settings of the drawn knobs through fast-command writes
  task automatic apply_knobs();
    fc_write(A_L1_LATENCY, 16'(latency));
    fc_write(A_WINDOW, 16'((win_pre << 4) | win_len));
    fc_write(A_ROAD_WIDTH, 16'(road_width));
    fc_write(A_PHASE, 16'(phase));
    fc_write(A_DEAD_TIME, 16'(dead_time));
    $display("KNOBS latency=%0d window=%0d/%0d road=%0d phase=%0d dead=%0d k0=%0d", latency,
             win_len, win_pre, road_width, phase, dead_time, k0);
  endtask

  // -------------------------------------------------------------------------
  // Smoke: default settings, a few tracks and L1As
  // -------------------------------------------------------------------------
  task automatic test_smoke();
    hits.noise_ppm = 2000;
    hits.track_ppm = 50000;
    max_cycles = 120_000;
    wait_crossings(420);
    for (int i = 0; i < 12; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(9);
    end
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Random main path: aligned channels, noise, tracks, L1As and BCRs
  // -------------------------------------------------------------------------
  task automatic test_random_main(int crossings);
    if (!this.randomize()) fail("knob randomization failed");
    max_cycles = 10 * crossings + 200_000;
    hits.enable = 0;
    calibrate(k0);
    apply_knobs();
    fc_flush();
    fc_commit_now();
    hits.enable = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    bcr_enable = 1;
    l1a_enable = 1;
    sbe_ppm = 10000;
    dbe_ppm = 3000;
    ready_mode = READY_ALTERNATE;
    wait_crossings(crossings);
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Reset under traffic, twice, with accesses in the first cycles after it
  // -------------------------------------------------------------------------
  task automatic test_reset_traffic();
    max_cycles = 120_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    l1a_mean = 10;
    ready_mode = READY_RANDOM;
    directed_after_reset = 1;
    for (int i = 0; i < 2; i++) begin
      longint at;
      bit [15:0] data[$];
      bit ok;
      wait_crossings(900 + $urandom_range(0, 200));
      at = clock.cycle + 3 + $urandom_range(0, 9);
      reset_start.push_back(at);
      reset_length.push_back($urandom_range(2, 25));
      while (!reset_in(clock.cycle + 1)) @(posedge vif.clk);
      while (reset_in(clock.cycle + 1)) @(negedge vif.clk);
      // First cycle after reset: an I2C read begins
      i2c.read(A_CHIP_ID, 2, data, ok);
      if (!ok || data[0] !== 16'hC7C1 || data[1] !== 16'h0100)
        fail($sformatf("identifier read after reset: ok=%0d %p", ok, data));
      else reads_checked += 2;
    end
    wait_crossings(600);
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Configuration through I2C and fast commands, commits at boundaries
  // -------------------------------------------------------------------------
  task automatic test_config_commit();
    bit ack;
    max_cycles = 900_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;

    // Identification, a foreign address and the default map
    i2c_check(A_CHIP_ID, 8);
    i2c.probe(i2c.address ^ 7'h11, ack);
    if (ack) fail("foreign I2C address acknowledged");
    i2c_check(A_PHASE, 17);
    i2c_check(A_CH_CFG, 4);
    i2c_check(A_ACTIVE | A_PHASE, 17);

    // Shadow writes by I2C, with refused and clamped values
    i2c_write(A_PHASE, '{16'd7, 16'd9, 16'd3});
    i2c_write(A_L1_LATENCY, '{16'd40, 16'h0077});
    i2c_write(A_ROAD_WIDTH, '{16'd3});
    i2c_write(A_PHASE, '{16'd50});
    i2c_write(A_CH_CFG + 5, '{16'h0215, 16'h8000, 16'h003F});
    i2c_check(A_PHASE, 17);
    i2c_check(A_CH_CFG + 5, 3);
    i2c_check(A_ACTIVE | A_PHASE, 17);
    i2c_check(A_CFG_STATUS, 3);

    // Commit by I2C in mid-orbit, taken at the natural boundary
    wait_i2c_window(20000);
    i2c_write(A_CMD, '{16'h0001});
    i2c_check(A_CFG_STATUS, 1);
    begin
      int commits;
      commits = model.cfg.commit_cnt;
      while (model.cfg.commit_cnt == commits) @(posedge vif.clk);
    end
    wait_crossings(20);
    i2c_check(A_ACTIVE | A_PHASE, 17);
    i2c_check(A_ACTIVE | A_CH_CFG + 5, 3);
    i2c_check(A_CFG_STATUS, 5);

    // Fast-command writes and a commit at a BCR boundary
    fc_write(A_L1A_DELAY, 16'd5);
    fc_write(A_SKEW_A, 16'd3);
    fc_write(A_WINDOW, 16'h0025);
    fc_write(A_ECR_RESET_LO, 16'h1234);
    fc_write(A_BUSY_THRESHOLD, 16'd20);
    fc_flush();
    i2c_check(A_L1A_DELAY, 3);
    fc_commit_now();
    extra_bits[FC_ECR] = 1;
    wait_crossings(600);
    i2c_check(A_ACTIVE | A_PHASE, 17);

    // Both sources in one test, then a counter clear
    i2c_write(A_DEAD_TIME, '{16'd12});
    fc_write(A_DEAD_TIME, 16'd6);
    fc_flush();
    i2c_check(A_DEAD_TIME, 1);
    i2c_check(A_RANGE_ERR_CNT, 3);
    i2c_write(A_CMD, '{16'h0008});
    i2c_check(A_CFG_STATUS, 5);
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Global phase changes under traffic
  // -------------------------------------------------------------------------
  task automatic test_phase_change();
    max_cycles = 300_000;
    latency = 60; win_len = 3; win_pre = 1; road_width = 1; phase = 0; dead_time = 4; k0 = 8;
    hits.enable = 0;
    calibrate(k0);
    apply_knobs();
    fc_flush();
    fc_commit_now();
    hits.enable = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 100000;
    l1a_enable = 1;
    l1a_mean = 8;
    for (int i = 0; i < 6; i++) begin
      wait_crossings(300);
      fc_write(A_PHASE, 16'($urandom_range(0, 39)));
      fc_commit_now();
    end
    wait_crossings(300);
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Hits on the carry boundaries and assigned crossings past BCID 3563
  // -------------------------------------------------------------------------
  task automatic test_boundary_wrap();
    max_cycles = 600_000;
    hits.enable = 0;
    // Channel c gets fine offset 10 + c % 30 and coarse offset c % 16
    for (int c = 0; c < n_ch; c++)
      fc_write(A_CH_CFG + c, {4'd0, 4'(c % 16), 2'd0, 6'(10 + c % 30)});
    fc_write(A_L1_LATENCY, 16'd16);
    fc_write(A_WINDOW, 16'h0045);
    fc_write(A_PHASE, 16'd1);
    fc_flush();
    fc_commit_now();
    l1a_enable = 1;
    l1a_mean = 4;
    hits.enable = 1;
    hits.noise_ppm = 5000;
    hits.track_ppm = 0;
    while (model.bcid_next < 3520 || model.bcid_next > 3560) begin
      boundary_hits(40);
      if (model.bcid_next < 3400) wait_crossings(40);
    end
    // Through the wrap of the bunch counter
    repeat (3) boundary_hits(40);
    drain();
    final_reads();
  endtask

  // Sums of exactly 39, 40, 79 and 80 bins on a spread of channels
  task automatic boundary_hits(int crossings);
    for (int i = 0; i < crossings; i++) begin
      longint g;
      g = clock.cycle / 10 + 4;
      for (int k = 0; k < 6; k++) begin
        int c, s, f;
        c = $urandom_range(0, n_ch - 1);
        s = (k % 4 == 0) ? 39 : (k % 4 == 1) ? 40 : (k % 4 == 2) ? 79 : 80;
        f = s - (10 + c % 30) - 1;
        if (f >= 0 && f < 40) hits.add_pulse(c, 40 * g + f, $urandom_range(1, 20));
      end
      wait_crossings(1);
    end
  endtask

  // -------------------------------------------------------------------------
  // Event counter rollover at 2^24
  // -------------------------------------------------------------------------
  task automatic test_evcnt_rollover();
    max_cycles = 100_000;
    hits.noise_ppm = 20000;
    fc_write(A_ECR_RESET_LO, 16'hFFF0);
    fc_write(A_ECR_RESET_HI, 16'h00FF);
    fc_write(A_L1_LATENCY, 16'd20);
    fc_flush();
    fc_commit_now();
    extra_bits[FC_ECR] = 1;
    wait_crossings(3);
    for (int i = 0; i < 40; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
    end
    // ECR and L1A in one frame, then past the wrap again
    extra_bits[FC_ECR] = 1;
    extra_bits[FC_L1A] = 1;
    wait_crossings(2);
    for (int i = 0; i < 20; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
    end
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // L1As while the serializer holds m_data_ready low
  // -------------------------------------------------------------------------
  task automatic test_derand_full();
    max_cycles = 400_000;
    fc_write(A_L1_LATENCY, 16'd30);
    fc_write(A_WINDOW, 16'h0025);
    fc_write(A_BUSY_THRESHOLD, 16'd5);
    fc_flush();
    fc_commit_now();
    hits.noise_ppm = 20000;
    hits.track_ppm = 50000;
    l1a_enable = 1;
    l1a_mean = 6;
    ready_mode = READY_STALL;
    wait_crossings(800);
    ready_mode = READY_RANDOM;
    ready_pct = 30;
    wait_crossings(400);
    ready_mode = READY_STALL;
    wait_crossings(1500);
    ready_mode = READY_ALTERNATE;
    wait_crossings(300);
    drain();
    final_reads();
    if (busy_events_seen == 0) fail("no busy event was produced");
  endtask

  // -------------------------------------------------------------------------
  // Trailer transfers one and two cycles before a slot decision
  // -------------------------------------------------------------------------
  task automatic test_slot_edge();
    max_cycles = 200_000;
    fc_write(A_L1_LATENCY, 16'd30);
    fc_write(A_WINDOW, 16'h0001);
    fc_flush();
    fc_commit_now();
    hits.noise_ppm = 20000;
    ready_mode = READY_STALL;
    for (int i = 0; i < 17; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
    end
    ready_mode = READY_AIM;
    aim_offset = 1;
    for (int i = 0; i < 60; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(6);
    end
    ready_mode = READY_ALTERNATE;
    drain();
    final_reads();
    if (busy_events_seen < 20) fail($sformatf("only %0d busy events at the slot edge", busy_events_seen));
  endtask

  // -------------------------------------------------------------------------
  // Zero-loss target: 1 MHz Poisson L1As, 2% occupancy, ready every other cycle
  // -------------------------------------------------------------------------
  task automatic test_zero_loss();
    int target_events;
    longint lost;
    target_events = 20000;
    max_cycles = 64'd12_000_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    l1a_enable = 1;
    l1a_mean = 40;
    l1a_min_spacing = 2;
    ready_mode = READY_ALTERNATE;
    while (model.events_total < target_events) wait_crossings(100);
    drain();
    lost = longint'(l1a_sent) - events_checked;
    final_reads();
    $display("TARGET zero_loss events=%0d lost=%0d busy=%0d", events_checked, lost, busy_events_seen);
    if (lost != 0) fail("events lost");
    if (busy_events_seen != 0) fail("busy events under the zero-loss load");
  endtask

  // -------------------------------------------------------------------------
  // Trigger latency over random traffic and every coarse offset
  // -------------------------------------------------------------------------
  task automatic test_trig_latency();
    max_cycles = 400_000;
    hits.enable = 0;
    for (int c = 0; c < n_ch; c++)
      fc_write(A_CH_CFG + c, {4'd0, 4'($urandom_range(0, 15)), 2'd0, 6'($urandom_range(0, 39))});
    fc_write(A_ROAD_WIDTH, 16'($urandom_range(0, 2)));
    fc_write(A_PHASE, 16'($urandom_range(0, 39)));
    fc_flush();
    fc_commit_now();
    hits.enable = 1;
    hits.noise_ppm = 60000;
    hits.track_ppm = 200000;
    wait_crossings(3000);
    drain();
    $display("TARGET trigger_latency K=%0d cycles (min %0d, max %0d, over %0d primitives)",
             k_max, k_min, k_max, prims_checked);
    if (k_min != k_max) fail("trigger latency is not constant");
  endtask

  // -------------------------------------------------------------------------
  // Test pulses and calibration bursts, some while the generator is busy
  // -------------------------------------------------------------------------
  task automatic test_test_pulse();
    max_cycles = 300_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    for (int round = 0; round < 3; round++) begin
      for (int b = 0; b < n_boards; b++)
        fc_write(A_TP_DELAY + b, {5'd0, 3'($urandom_range(0, 7)), 2'd0, 6'($urandom_range(0, 39))});
      fc_write(A_TP_WIDTH, 16'($urandom_range(1, 63)));
      fc_write(A_TP_BOARD_MASK, 16'($urandom));
      fc_write(A_CAL_COUNT, 16'($urandom_range(1, 6)));
      fc_write(A_CAL_SPACING, 16'($urandom_range(1, 20)));
      fc_write(A_SKEW_B, 16'($urandom_range(0, 15)));
      fc_flush();
      fc_commit_now();
      for (int i = 0; i < 60; i++) begin
        if ($urandom_range(0, 2) == 0) extra_bits[FC_CAL] = 1;
        else extra_bits[FC_TP] = 1;
        wait_crossings($urandom_range(1, 30));
      end
      wait_crossings(200);
    end
    drain();
    final_reads();
    if (tp_words_checked == 0) fail("no test-pulse sample was seen");
  endtask

  // -------------------------------------------------------------------------
  // Single-event upsets need a documented reference into the design
  // -------------------------------------------------------------------------
  task automatic test_upset(string where);
    fail($sformatf("no documented hierarchical reference for a bit flip in the %s", where));
  endtask

endclass
