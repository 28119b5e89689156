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
      "l1_upset":        test_l1_upset();
      "cfg_upset":       test_cfg_upset();
      "hist_swap":       test_hist_swap();
      "cal_align":       test_cal_align();
      "phase_scan":      test_phase_scan();
      "bcr_place":       test_bcr_place();
      "strobe_error":    test_strobe_error();
      "run_lost":        test_run_lost();
      "derand_last_two": test_derand_last_two();
      "write_race":      test_write_race();
      "coinc_features":  test_coinc_features();
      "trunc_windows":   test_trunc_windows();
      "window_sweep":    test_window_sweep();
      "scan_corners":    test_scan_corners();
      "i2c_reset_states": test_i2c_reset_states();
      "strobe_l1a":      test_strobe_l1a();
      "l1a_dense":       test_l1a_dense();
      "ready_held":      test_ready_held();
      "stream_basic":    test_stream_basic();
      "stream_l1a":      test_stream_l1a();
      "stream_backpressure": test_stream_backpressure();
      "stream_reset":    test_stream_reset();
      "stream_enable":   test_stream_enable();
      "stream_bcr":      test_stream_bcr();
      "stream_ecr":      test_stream_ecr();
      "stream_strobe":   test_stream_strobe();
      "stream_trunc":    test_stream_trunc();
      "stream_dbe":      test_stream_dbe();
      "stream_lost_slots": test_stream_lost_slots();
      "stream_lost_limit": test_stream_lost_limit();
      "stream_word_rate": test_stream_word_rate();
      "stream_target_full": test_stream_target(0);
      "stream_target_half": test_stream_target(1);
      "stream_slots_commit": test_stream_slots_commit();
      "stream_lost_clear": test_stream_lost_clear();
      "stream_bcr_short": test_stream_bcr_short();
      "stream_strobe_cut": test_stream_strobe_cut();
      "failover_smoke":  test_failover_smoke();
      "noise_smoke":     test_noise_smoke();
      "noise_end_cycles": test_noise_end_cycles();
      "r3_basic":        test_r3_basic();
      "r3_l1a":          test_r3_l1a();
      "r3_stream":       test_r3_stream();
      "r3_backpressure": test_r3_backpressure();
      "r3_reset":        test_r3_reset();
      "r3_first_access": test_r3_first_access();
      "r3_write_pause":  test_r3_write_pause();
      "r3_dbe":          test_r3_dbe();
      "r3_lost":         test_r3_lost();
      "r3_mask0":        test_r3_mask0();
      "r3_records":      test_r3_records();
      "r3_latency_ends": test_r3_latency_ends();
      "r3_commit":       test_r3_commit();
      "r3_bcr_ecr":      test_r3_bcr_ecr();
      "r3_strobe":       test_r3_strobe();
      "r3_target_half":  test_r3_target_half();
      "r3_target_stream": test_r3_target_stream();
      "r3_target_every": test_r3_target_every();
      "strobe_cut_repeat": test_strobe_cut_repeat();
      "strobe_cut_single": test_strobe_cut_single();
      "strobe_phases":   test_strobe_phases();
      "strobe_cut_refuse": test_strobe_cut_refuse();
      "strobe_bcr_cut":  test_strobe_bcr_cut();
      "refuse_sustained": test_refuse_sustained();
      "busy_ecr_na":     test_busy_ecr_na();
      default: begin
        bit found;
        run_more(test_name, found);
        if (!found) fail($sformatf("no test named %s", test_name));
      end
    endcase
    finish();
    $finish;
  endtask

  // Tests of later files, selected in their own classes
  virtual task automatic run_more(string name, output bit found);
    found = 0;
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
    max_cycles = 160_000;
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
    max_cycles = 200_000;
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
      if (!ok || data[0] !== 16'hC7C1 || data[1] !== VERSION)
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
    max_cycles = 150_000;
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
    if (run_events_seen == 0) fail("no busy event in the run form");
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
  // Level-1 storage upsets: single flips corrected, double flips flagged
  // -------------------------------------------------------------------------
  task automatic flip(int slot, int position);
    vif.flip_slot    = slot;
    vif.flip_bit     = position;
    vif.flip_request = 1'b1;
    while (vif.flip_request) @(posedge vif.clk);
  endtask

  task automatic test_l1_upset();
    int singles, doubles, reads;
    int words;
    max_cycles = 600_000;
    words = (n_ch + 439 + 63) / 64;
    fc_write(A_L1_LATENCY, 16'd100);
    fc_flush();
    fc_commit_now();
    hits.noise_ppm = 20000;
    hits.track_ppm = 50000;
    ready_mode = READY_ALWAYS;
    wait_crossings(600);
    for (int i = 0; i < 120; i++) begin
      longint x;
      int word, kind;
      x = model.xing - 8;
      word = $urandom_range(0, words - 1);
      kind = $urandom_range(0, 2);
      if (model.record[x].dbe || model.record[x].sbe_words > 0) begin
        wait_crossings(3);
        continue;
      end
      if (kind == 0) begin
        // Two flips in one word
        int a, b;
        a = $urandom_range(0, 71);
        b = (a + $urandom_range(1, 71)) % 72;
        flip(x % 512, 72 * word + a);
        flip(x % 512, 72 * word + b);
        model.record[x].dbe = 1;
        model.record[x].dbe_words++;
        doubles++;
        // A single flip in another word as well, now and then
        if ($urandom_range(0, 1) == 0) begin
          int other;
          other = (word + $urandom_range(1, words - 1)) % words;
          flip(x % 512, 72 * other + $urandom_range(0, 71));
          model.record[x].sbe_words++;
          singles++;
        end
      end else begin
        flip(x % 512, 72 * word + $urandom_range(0, 71));
        model.record[x].sbe_words++;
        singles++;
      end
      // L1As whose windows read the record, once or twice
      schedule(x + 1 + 100, FC_L1A);
      reads++;
      if ($urandom_range(0, 2) == 0) begin
        schedule(x - 1 + 100, FC_L1A);
        reads++;
      end
      wait_crossings($urandom_range(8, 20));
    end
    wait_crossings(200);
    drain();
    final_reads();
    $display("UPSETS single=%0d double=%0d reads=%0d sbe_cnt=%0d dbe_cnt=%0d", singles, doubles, reads,
             model.l1_sbe_cnt, model.l1_dbe_cnt);
    if (model.l1_sbe_cnt == 0 || model.l1_dbe_cnt == 0) fail("no corrected or no double error was read");
  endtask

  // -------------------------------------------------------------------------
  // Histogram banks under traffic: swap, pending swap, release, reset
  // -------------------------------------------------------------------------
  int hist_channels[$];

  // Every channel of the BCID board, and two of the others
  function void pick_hist_channels(int board);
    hist_channels.delete();
    for (int c = 16 * board; c < 16 * board + 16; c++) hist_channels.push_back(c);
    for (int i = 0; i < 2; i++) hist_channels.push_back((16 * board + 16 + $urandom_range(0, n_ch - 17)) % n_ch);
  endfunction

  // Reads the frozen bank: fine time of the picked channels, the BCID bins
  // the bank can hold, and every three-bunch counter
  task automatic compare_bank(string what);
    int last;
    last = 0;
    for (int n = 0; n < BCID_BINS; n++) if (model.scan.bcid_hist[1 - model.scan.active][n] != 0) last = n;
    compare_triple({what, " three-bunch"});
    compare_fine(hist_channels, {what, " fine time"});
    compare_bcid(0, last + 16, {what, " BCID"});
    $display("BANK %s: S=%0d, BCID bins 0 to %0d read", what, model.scan.swap_xing, last + 15);
  endtask

  task automatic traffic(bit on);
    hits.enable = on;
    l1a_enable  = on;
  endtask

  task automatic wait_swap(int count);
    longint start;
    start = clock.cycle;
    while (model.scan.swaps < count) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 20_000) begin
        fail($sformatf("swap %0d not taken within 2,000 crossings", count));
        break;
      end
    end
    wait_crossings(4);
  endtask

  // A BCR every 300 crossings keeps the BCID range of a bank short
  bit periodic_bcr;
  task automatic bcr_loop();
    forever begin
      wait_crossings(300);
      if (periodic_bcr) extra_bits[FC_BCR] = 1;
    end
  endtask

  task automatic hist_setup(int board);
    for (int b = 0; b < n_boards; b++)
      fc_write(A_TP_DELAY + b, {5'd0, 3'($urandom_range(0, 7)), 2'd0, 6'($urandom_range(0, 39))});
    fc_write(A_HIST_BOARD, 16'(board));
    fc_write(A_L1_LATENCY, 16'd60);
    fc_write(A_TP_WIDTH, 16'($urandom_range(2, 30)));
    fc_flush();
    fc_commit_now();
  endtask

  task automatic test_hist_swap();
    int board;
    int taken;
    longint x;
    max_cycles = 12_000_000;
    model.scan.strict = 1;
    traffic(0);
    wait_sweep_done("reset");
    board = $urandom_range(0, n_boards - 1);
    pick_hist_channels(board);
    hist_setup(board);
    tp_feedback = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_mean = 10;
    ready_mode = READY_ALWAYS;
    fork
      bcr_loop();
    join_none
    periodic_bcr = 1;
    traffic(1);

    for (int round = 0; round < 3; round++) begin
      // Test pulses through the cable model during the bank, one in every
      // 64 crossings at most, as in the load the monitor is sized for
      fork
        begin
          for (int i = 0; i < 6; i++) begin
            wait_crossings($urandom_range(80, 120));
            extra_bits[FC_TP] = 1;
          end
        end
      join_none
      wait_crossings(300);

      // Swap at the next BCR; the bank freezes 512 crossings on. The count
      // is taken before the request, because a BCR can pass while the
      // acknowledge and the STOP still run.
      taken = model.scan.swaps;
      i2c_command(16'h0002);
      wait_swap(taken + 1);
      i2c_check(A_SWAP_XING, 1);
      wait_frozen();
      i2c_check(A_SCAN_STATUS, 3);

      // A swap before the release waits over a boundary
      if (round == 1) begin
        i2c_command(16'h0002);
        i2c_check(A_SCAN_STATUS, 1);
        wait_crossings(450);
        i2c_check(A_SCAN_STATUS, 3);
      end

      // The frozen bank is read under hits but without L1As, because the
      // events slow the 360,000 crossings of I2C reads of a bank by 40%
      l1a_enable = 0;
      compare_bank($sformatf("bank %0d", round));

      if (round < 2) begin
        // No boundary while a waiting swap depends on the sweep end. Hits
        // stay off until the waiting swap, so that the bank holds no BCID
        // beyond the periodic BCR.
        periodic_bcr = round != 1;
        l1a_enable = 1;
        if (round == 1) hits.enable = 0;
        i2c_command(16'h0004);
        wait_sweep_done("release");
        periodic_bcr = 1;
        if (round == 1) begin
          // The waiting swap takes the next boundary after the sweep
          wait_swap(taken + 2);
          hits.enable = 1;
          i2c_check(A_SWAP_XING, 1);
          wait_frozen();
          l1a_enable = 0;
          compare_bank("bank of the waiting swap");
          l1a_enable = 1;
          i2c_command(16'h0004);
          wait_sweep_done("release");
        end
      end else begin
        // Four banks in a row hold every entry removed since HIST_READY
        // exactly once: their sums match the model's count up to the
        // last swap, whatever the bank
        int sum_errors;
        longint entries;
        sum_errors = 0;
        entries = 0;
        foreach (hist_channels[i]) begin
          int c;
          c = hist_channels[i];
          entries += model.scan.channel_at_swap[c];
          if (bank_sum[c] != model.scan.channel_at_swap[c]) begin
            sum_errors++;
            fail($sformatf("channel %0d: %0d counts in four banks, %0d entries removed", c, bank_sum[c],
                           model.scan.channel_at_swap[c]));
          end
        end
        $display("TARGET swap_under_traffic %0d channels, %0d entries over four banks, %0d channels not counted exactly once",
                 hist_channels.size(), entries, sum_errors);
        // Release by fast command, and a reset a few cycles after it
        x = model.xing + 12;
        schedule_write(x, A_CMD, 16'h0004);
        reset_start.push_back(model.cycle0 + 10 * x + 3 + $urandom_range(1, 30));
        reset_length.push_back($urandom_range(2, 10));
        traffic(0);
        wait_crossings(30);
        wait_sweep_done("reset during the sweep");
        i2c_check(A_SCAN_STATUS, 3);
        hist_setup(board);
        traffic(1);
        wait_crossings(300);
        taken = model.scan.swaps;
        i2c_command(16'h0002);
        wait_swap(taken + 1);
        wait_frozen();
        l1a_enable = 0;
        compare_bank("bank after the reset");
      end
    end
    periodic_bcr = 0;
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Alignment target: one test-pulse calibration pass, then physics hits
  // -------------------------------------------------------------------------
  // Hit words of one captured event as (assigned crossing, fine time) per
  // channel, with F the first crossing of its window
  function void parse_event(bit [31:0] event_words[$], longint first, ref int times[][$]);
    longint a;
    a = first;
    foreach (event_words[i]) begin
      bit [31:0] w;
      w = event_words[i];
      if (i < 2) continue;
      if (w[31:28] == WT_XING) a = first + w[27:25];
      else if (w[31:28] == WT_HIT && w[23:16] < n_ch) times[w[23:16]].push_back(int'(40 * a + w[13:8]));
    end
  endfunction

  function int median(int values[$]);
    values.sort();
    return values[values.size() / 2];
  endfunction

  task automatic wait_events(int count);
    longint start;
    start = clock.cycle;
    while (seen_events.size() < count) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 100_000) begin
        fail($sformatf("only %0d of %0d events arrived", seen_events.size(), count));
        break;
      end
    end
  endtask

  task automatic test_cal_align();
    int coarse[16], fine[16];
    int arrival[][$];
    int corrected[][$];
    int delay[];
    int events, misses, aligned;
    bit [15:0] settings[$];
    bit ok;
    max_cycles = 3_000_000;
    k0 = 6;
    arrival = new[n_ch];
    corrected = new[n_ch];
    delay = new[n_ch];
    hits.noise_ppm = 2000;
    hits.track_ppm = 0;
    tp_feedback = 1;
    keep_events = 1;
    ready_mode = READY_ALWAYS;

    // Board delays as for flight and cable time, a window of five from T
    for (int b = 0; b < n_boards; b++) begin
      coarse[b] = $urandom_range(0, 7);
      fine[b] = $urandom_range(0, 39);
      fc_write(A_TP_DELAY + b, {5'd0, 3'(coarse[b]), 2'd0, 6'(fine[b])});
    end
    fc_write(A_WINDOW, 16'h0005);
    fc_write(A_L1_LATENCY, 16'd16);
    fc_flush();

    // One board at a time, three pulses each, read back as events
    for (int b = 0; b < n_boards; b++) begin
      fc_write(A_TP_BOARD_MASK, 16'(1 << b));
      fc_flush();
      fc_commit_now();
      for (int n = 0; n < 3; n++) begin
        longint r, t;
        int times[][$];
        times = new[n_ch];
        r = model.xing + 4;
        t = r + 3 + coarse[b];
        schedule(r, FC_TP);
        schedule(t + 16, FC_L1A);
        events = seen_events.size() + 1;
        wait_events(events);
        parse_event(seen_events[events - 1], t, times);
        for (int c = 16 * b; c < 16 * b + 16; c++)
          if (times[c].size() > 0) arrival[c].push_back(times[c][0] - 40 * int'(r + 1 + coarse[b]) - fine[b]);
        wait_crossings(4);
      end
    end

    // Offsets that put every arrival at bin 20 of crossing k0 after it
    for (int c = 0; c < n_ch; c++) begin
      int total;
      if (arrival[c].size() == 0) begin
        $display("CALIBRATION channel %0d: no test pulse seen", c);
        total = 40 * k0 + 20 - 145;
      end else begin
        delay[c] = median(arrival[c]);
        total = 40 * k0 + 20 - delay[c];
      end
      if (total < 0) total = 0;
      if (total > 15 * 40 + 39) total = 15 * 40 + 39;
      settings.push_back({4'd0, 4'(total / 40), 2'd0, 6'(total % 40)});
    end
    i2c.write(A_CH_CFG, settings, ok);
    if (!ok) fail("offset write not acknowledged");
    i2c.write(A_WINDOW, '{16'h0013}, ok);
    i2c.write(A_TP_BOARD_MASK, '{16'h0000}, ok);
    i2c_write(A_CMD, '{16'h0001});
    bcr_boundary();
    wait_crossings(20);
    i2c_check(A_ACTIVE | A_CH_CFG, 8);

    // Physics-like hits: one channel in eleven per bunch, L1A on T = g + k0
    tp_feedback = 0;
    events = seen_events.size();
    for (int i = 0; i < 44; i++) begin
      longint g, t;
      g = clock.cycle / 10;
      for (int c = i % 11; c < n_ch; c += 11) hits.add_shaped(c, 40 * g + hits.cable[c] + $urandom_range(0, 3));
      t = g - model.cycle0 / 10 + k0;
      schedule(t + 16, FC_L1A);
      wait_crossings(6);
      // Events come back in L1A order
      events++;
      wait_events(events - 2);
    end
    wait_events(events);
    for (int i = 0; i < 44; i++) begin
      int times[][$];
      longint t;
      bit [31:0] w;
      times = new[n_ch];
      w = seen_events[seen_events.size() - 44 + i][0];
      parse_event(seen_events[seen_events.size() - 44 + i], 0, times);
      for (int c = i % 11; c < n_ch; c += 11)
        if (times[c].size() > 0) corrected[c].push_back(times[c][0]);
    end

    // Common target: bin 20 of the window's middle crossing (position 1)
    aligned = 0;
    for (int c = 0; c < n_ch; c++) begin
      int m;
      if (corrected[c].size() == 0) begin
        $display("MISS channel %0d: no hit read back (cable %0d bins, measured %0d)", c, hits.cable[c],
                 delay[c]);
        continue;
      end
      m = median(corrected[c]) - 40 - 20;
      if (m >= -4 && m <= 4) aligned++;
      else $display("MISS channel %0d: %0d bins from the target (cable %0d bins, measured %0d)", c, m,
                    hits.cable[c], delay[c]);
    end
    misses = n_ch - aligned;
    $display("TARGET alignment %0d of %0d channels within +-4 bins (%0.1f%%), %0d misses, target 99%%",
             aligned, n_ch, 100.0 * aligned / n_ch, misses);
    if (aligned * 100 < 99 * n_ch) fail("alignment target missed");
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Phase-scan target: find an injected global shift with the counters
  // -------------------------------------------------------------------------
  real ratio[40];

  // Reads the frozen three-bunch counters of the last point and releases;
  // point -1 is the bank from before the scan
  task automatic scan_point_read(int point);
    bit [15:0] data[$];
    longint sums[3];
    wait_frozen();
    i2c_read(A_TRIPLE, 8 * n_boards, data);
    void'(compare_reads(A_TRIPLE, data, $sformatf("phase %0d three-bunch", point)));
    sums = '{0, 0, 0};
    for (int b = 0; b < n_boards; b++)
      for (int k = 0; k < 3; k++) sums[k] += {data[8 * b + 2 * k + 1][7:0], data[8 * b + 2 * k]};
    if (point >= 0) begin
      ratio[point] = (sums[0] + sums[1] + sums[2] == 0) ? 0.0 :
                     real'(sums[1]) / real'(sums[0] + sums[1] + sums[2]);
      $display("SCAN phase %2d: T-1 %0d, T %0d, T+1 %0d, ratio %0.3f", point, sums[0], sums[1], sums[2],
               ratio[point]);
    end
    i2c_command(16'h0004);
    wait_sweep_done("release");
  endtask

  task automatic test_phase_scan();
    int shift, triggers;
    real top, bottom, threshold, crossing_phase, found;
    int edge_at;
    max_cycles = 8_000_000;
    k0 = 8;
    triggers = 1000;
    if (!$value$plusargs("TRIGGERS=%d", triggers)) triggers = 1000;
    model.scan.strict = 1;
    hits.enable = 0;
    hits.track_ppm = 0;
    hits.noise_ppm = 5000;
    ready_mode = READY_ALWAYS;
    wait_sweep_done("reset");
    calibrate(k0);
    fc_write(A_L1_LATENCY, 16'd40);
    fc_flush();
    fc_commit_now();
    shift = $urandom_range(0, 32) - 16;
    hits.shift = shift;
    hits.enable = 1;

    for (int point = 0; point <= 40; point++) begin
      // Quiet, then the new phase and a swap at one BCR boundary
      wait_crossings(60);
      if (point < 40) fc_write(A_PHASE, 16'(point));
      fc_write(A_CMD, 16'h0003);
      fc_flush();
      wait_crossings(4);
      bcr_boundary();
      if (model.scan.swaps != point + 1) fail($sformatf("swap of point %0d not taken", point));
      fork
        begin
          // Tracks in the triggered bunch, an L1A every two crossings
          if (point < 40)
            for (int i = 0; i < triggers; i++) begin
              longint g;
              g = clock.cycle / 10;
              hits.add_track(g, $urandom_range(0, n_strips() - 1), 4'hF);
              schedule(g - model.cycle0 / 10 + k0 + 40, FC_L1A);
              wait_crossings(2);
            end
        end
        scan_point_read(point - 1);
      join
    end

    // Half height of the falling edge, between the plateau and the floor
    top = 0.0;
    bottom = 1.0;
    foreach (ratio[p]) begin
      if (ratio[p] > top) top = ratio[p];
      if (ratio[p] < bottom) bottom = ratio[p];
    end
    threshold = (top + bottom) / 2.0;
    edge_at = -1;
    for (int p = 1; p < 40; p++)
      if (edge_at < 0 && ratio[p - 1] >= threshold && ratio[p] < threshold) edge_at = p;
    if (edge_at < 0) begin
      fail("no falling edge in the phase scan");
      found = 99.0;
    end else begin
      crossing_phase = (edge_at - 1) + (ratio[edge_at - 1] - threshold) / (ratio[edge_at - 1] - ratio[edge_at]);
      // Hits sit at bins 20 to 23 with no shift, so half of them cross at 18
      found = 18.0 - crossing_phase;
    end
    $display("TARGET phase_scan injected shift %0d bins, found %0.1f bins (edge at phase %0.1f), error %0.1f, target 2",
             shift, found, crossing_phase, found - shift);
    if (found - shift > 2.0 || shift - found > 2.0) fail("phase-scan target missed");
    drain();
    final_reads();
  endtask

  function int n_strips();
    return n_ch / 4;
  endfunction

  // -------------------------------------------------------------------------
  // BCR placement: find an injected BCR offset with the BCID histogram
  // -------------------------------------------------------------------------
  task automatic test_bcr_place();
    bit filled[BCID_BINS];
    int delta, board, found, best, hits_sent;
    longint g1, s1;
    bit [15:0] data[$];
    int score[BCID_BINS];
    max_cycles = 9_000_000;
    k0 = 8;
    model.scan.strict = 1;
    hits.enable = 0;
    hits.track_ppm = 0;
    hits.noise_ppm = 1000;
    wait_sweep_done("reset");
    board = $urandom_range(0, n_boards - 1);
    calibrate(k0);
    fc_write(A_HIST_BOARD, 16'(board));
    fc_flush();
    fc_commit_now();
    hits.enable = 1;

    // Machine bunch pattern: trains of random length at random places
    foreach (filled[m]) filled[m] = 0;
    for (int i = 0; i < 14; i++) begin
      int start, length;
      start = $urandom_range(0, BCID_BINS - 1);
      length = $urandom_range(3, 30);
      for (int m = start; m < start + length; m++) filled[m % BCID_BINS] = 1;
    end

    // The machine's BCR makes the bunch counter read m - delta; a swap
    // waits for it, so the bank holds exactly one orbit
    delta = $urandom_range(0, BCID_BINS - 1);
    i2c_command(16'h0002);
    g1 = clock.cycle / 10 + 30;
    schedule(g1 - model.cycle0 / 10 - 1, FC_BCR);
    wait_swap(1);
    s1 = model.scan.swap_xing;
    if (s1 != g1 - model.cycle0 / 10) fail($sformatf("swap at %0d, not at the BCR boundary %0d", s1,
                                                     g1 - model.cycle0 / 10));
    fork
      begin
        // The bank from before S1 is released, so the next swap is free to
        // take the natural boundary one orbit after S1
        wait_frozen();
        i2c_command(16'h0004);
        wait_sweep_done("release");
        i2c_command(16'h0002);
      end
    join_none
    while (clock.cycle / 10 < g1 + BCID_BINS - k0 - 12) begin
      longint g;
      int m;
      g = clock.cycle / 10;
      m = int'((g - g1 + delta) % BCID_BINS);
      if (filled[m] && $urandom_range(0, 9) < 6) begin
        hits.add_track(g, $urandom_range(0, n_strips() - 1), 4'hF);
        hits_sent++;
      end
      wait_crossings(1);
    end
    wait_swap(2);
    wait_frozen();
    i2c_read(A_BCID_HIST, BCID_BINS, data);
    void'(compare_reads(A_BCID_HIST, data, "BCID histogram"));

    // Software side: correlate the histogram with the known pattern
    best = -1;
    found = -1;
    for (int d = 0; d < BCID_BINS; d++) begin
      score[d] = 0;
      for (int m = 0; m < BCID_BINS; m++)
        if (filled[m]) score[d] += data[(m + k0 - d + 2 * BCID_BINS) % BCID_BINS];
      if (score[d] > best) begin
        best = score[d];
        found = d;
      end
    end
    $display("TARGET bcr_place injected offset %0d, found %0d (score %0d, %0d tracks on board %0d)", delta,
             found, best, hits_sent, board);
    if (found != delta) fail("BCR offset not found");
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Missing and early strobes
  // -------------------------------------------------------------------------
  task automatic test_strobe_error();
    max_cycles = 300_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    l1a_mean = 12;
    fc_write(A_L1_LATENCY, 16'd40);
    fc_flush();
    fc_commit_now();
    for (int i = 0; i < 6; i++) begin
      longint at;
      wait_crossings(300);
      // Quiet around the irregular strobe, whose neighbours are unspecified
      traffic(0);
      wait_crossings(80);
      at = 10 * (clock.cycle / 10 + 5);
      if (i % 2 == 0) strobe_drop_cycle = at;
      else strobe_extra_cycle = at + $urandom_range(1, 9);
      wait_crossings(30);
      hits.enable = 1;
      // No L1A window may reach the irregular crossings
      wait_crossings(50);
      l1a_enable = 1;
      i2c_check(A_TIMING_STATUS, 6);
    end
    wait_crossings(300);
    drain();
    final_reads();
    if (model.strobe_err_cnt == 0) fail("no strobe error stimulated");
  endtask

  // -------------------------------------------------------------------------
  // Descriptor queue overflow: more than 15 ECRs within one stall
  // -------------------------------------------------------------------------
  task automatic test_run_lost();
    max_cycles = 600_000;
    fc_write(A_L1_LATENCY, 16'd20);
    fc_flush();
    fc_commit_now();
    hits.noise_ppm = 20000;
    ready_mode = READY_STALL;
    // 130 L1As fill every descriptor entry that single events may take
    for (int i = 0; i < 130; i++) begin
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
    end
    // Each ECR makes the next busy L1A open a run; the 17th has no entry
    for (int i = 0; i < 24; i++) begin
      extra_bits[FC_ECR] = 1;
      wait_crossings(2);
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
      extra_bits[FC_L1A] = 1;
      wait_crossings(2);
    end
    wait_crossings(100);
    begin
      bit [15:0] data[$];
      i2c_read(A_READOUT_STATUS, 1, data);
      if (data[0][0] !== 1'b1) fail($sformatf("RUN_LOST not set after the stall: READOUT_STATUS %04h", data[0]));
      else reads_checked++;
    end
    if (!model.run_lost) fail("RUN_LOST not predicted by the model after the stall");
    ready_mode = READY_ALTERNATE;
    drain();
    final_reads();
    i2c_write(A_CMD, '{16'h0008});
    model.run_lost = 0;
    i2c_check(A_READOUT_STATUS, 1);
  endtask

  // -------------------------------------------------------------------------
  // Demotion at the last free entry: L1As with a free slot turned busy
  // -------------------------------------------------------------------------
  task automatic send_l1a(int spacing);
    extra_bits[FC_L1A] = 1;
    wait_crossings(spacing);
  endtask

  // One event leaves while the serializer is otherwise stopped, and its slot
  // and entry are free well before the next decision
  task automatic release_one_event();
    int seen;
    seen = events_checked;
    ready_events = seen + 1;
    ready_mode = READY_EVENTS;
    while (events_checked == seen) wait_crossings(1);
    ready_mode = READY_STALL;
    wait_crossings(30);
  endtask

  function void expect_demoted(int count, string what);
    ctc_event last;
    if (model.event_queue.size() > 0) begin
      last = model.event_queue[$];
      $display("DEMOTION %s: L1ID %06h entered at %0d entries in use, %0d demoted so far", what, last.l1id,
               last.entries_in_use, model.demoted);
    end
    if (model.demoted != count)
      fail($sformatf("%s: %0d L1As demoted by the model, %0d expected", what, model.demoted, count));
  endfunction

  task automatic test_derand_last_two();
    int busy_before;
    max_cycles = 600_000;
    fc_write(A_L1_LATENCY, 16'd20);
    fc_write(A_WINDOW, 16'h0001);
    fc_flush();
    fc_commit_now();
    hits.noise_ppm = 20000;
    ready_mode = READY_STALL;

    // Every slot held, then a pause so that the packer has taken the first
    // descriptor. The entries then fill with 112 single events and one run.
    for (int i = 0; i < 16; i++) send_l1a(2);
    wait_crossings(200);
    for (int i = 0; i < 104; i++) send_l1a(2);

    // Each ECR makes the next busy L1A open a run, up to all 128 entries
    for (int i = 0; i < 15; i++) begin
      extra_bits[FC_ECR] = 1;
      wait_crossings(2);
      send_l1a(2);
    end
    wait_crossings(60);
    expect_demoted(0, "queue filled");
    i2c_check(A_BUSY_EVENT_CNT, 1);
    busy_before = model.busy_event_cnt;

    // One event leaves, which frees a slot and leaves 127 entries in use.
    // The next L1A takes the slot, is demoted when it enters and joins the
    // tail run, and the one after it does the same on the slot given back.
    release_one_event();
    send_l1a(40);
    expect_demoted(1, "L1A with a free slot at 127 entries");
    if (model.busy_event_cnt != busy_before + 1) fail("demoted L1A not counted by the model");
    i2c_check(A_BUSY_EVENT_CNT, 1);
    send_l1a(40);
    expect_demoted(2, "second L1A on the same free slot");

    // After an ECR the L1ID does not follow the tail run, and the demoted
    // L1A opens a run in the last entry
    extra_bits[FC_ECR] = 1;
    wait_crossings(2);
    send_l1a(40);
    expect_demoted(3, "L1A after an ECR");
    i2c_check(A_BUSY_EVENT_CNT, 1);

    // Four more events leave, and an L1A at 124 entries keeps its slot
    repeat (4) release_one_event();
    send_l1a(40);
    expect_demoted(3, "L1A below 127 entries");

    // Release, every event compared in L1ID order
    ready_mode = READY_ALTERNATE;
    drain();
    final_reads();
    $display("DEMOTION total demoted=%0d busy=%0d run form=%0d events=%0d", model.demoted, busy_events_seen,
             run_events_seen, events_checked);
    if (model.run_members < 2 || run_events_seen < model.run_members)
      fail($sformatf("%0d events in the run form, %0d required by the model", run_events_seen, model.run_members));
  endtask

  // -------------------------------------------------------------------------
  // I2C and fast-command writes completing in one cycle and either side
  // -------------------------------------------------------------------------
  // The fast-command write completes in phase 3 of its eighth frame's
  // crossing, and the I2C write is started so that it completes offset
  // cycles later. On one register the later write remains and a tie goes to
  // the fast command. On two registers both are applied.
  task automatic race_point(int offset, bit two_registers);
    bit [15:0] data[$];
    bit [15:0] fc_value, i2c_value, i2c_address, expected;
    longint x, fc_done, call;
    bit ok;
    fc_value    = 16'($urandom_range(0, 19));
    i2c_value   = 16'($urandom_range(20, 39));
    i2c_address = two_registers ? A_DEAD_TIME : A_PHASE;
    x = (clock.cycle + i2c.done_delay() + 200 - model.cycle0) / 10;
    fc_done = model.cycle0 + 10 * x + 3;
    call = fc_done + offset - i2c.done_delay();
    schedule_write(x, A_PHASE, fc_value);
    while (clock.cycle < call) @(negedge vif.clk);
    i2c.write(i2c_address, '{i2c_value}, ok);
    if (!ok) fail("I2C write not acknowledged");
    if (i2c.done_cycle != fc_done + offset)
      fail($sformatf("I2C write completes in cycle %0d, aimed at %0d", i2c.done_cycle, fc_done + offset));
    wait_crossings(2);
    i2c_read(A_PHASE, 2, data);
    void'(compare_reads(A_PHASE, data, "write race"));

    // The outcome as the specification gives it, apart from the model
    expected = (two_registers || offset <= 0) ? fc_value : i2c_value;
    if (data[0] !== expected)
      fail($sformatf("PHASE read %0d with the I2C write %0d cycles after the fast command, expected %0d",
                     data[0], offset, expected));
    if (two_registers && data[1] !== i2c_value)
      fail($sformatf("DEAD_TIME read %0d, the I2C write of %0d lost", data[1], i2c_value));
    $display("RACE offset %0d, %s: PHASE %0d DEAD_TIME %0d (fast command %0d, I2C %0d)", offset,
             two_registers ? "two registers" : "one register", data[0], data[1], fc_value, i2c_value);
  endtask

  task automatic test_write_race();
    max_cycles = 1_000_000;
    hits.noise_ppm = 0;
    hits.track_ppm = 0;
    for (int round = 0; round < 2; round++)
      for (int offset = -1; offset <= 1; offset++) begin
        race_point(offset, 0);
        race_point(offset, 1);
      end
    i2c_write(A_PHASE, '{16'd5});
    i2c_check(A_PHASE, 2);
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // I2C after a reset released with the bus in each of its four states
  // -------------------------------------------------------------------------
  // The filters restart low, so a bus held with SCL high and SDA low is no
  // START. From that state, and from both lines low with SCL raised first,
  // an address clocked at once must not be acknowledged. From an idle bus,
  // and with SDA high and SCL raised at once, the START comes in the fifth
  // cycle after reset.
  int reset_ack_cycles;

  task automatic watch_sda(longint first, longint last);
    while (clock.cycle < last) begin
      @(posedge vif.clk);
      if (clock.cycle >= first && vif.sda_oe === 1'b1) reset_ack_cycles++;
    end
  endtask

  task automatic identity_read(string what);
    bit [15:0] data[$];
    bit ok;
    i2c.read(A_CHIP_ID, 2, data, ok);
    if (!ok) begin
      fail($sformatf("%s: identifier read not acknowledged", what));
      return;
    end
    void'(compare_reads(A_CHIP_ID, data, what));
  endtask

  task automatic reset_state_case(bit scl, bit sda);
    longint at, first;
    string what;
    bit ack;
    what = $sformatf("reset released with SCL=%0d SDA=%0d", scl, sda);
    $display("RESET %s", what);
    wait_crossings($urandom_range(30, 60));
    at = clock.cycle + 20 + $urandom_range(0, 9);
    reset_start.push_back(at);
    reset_length.push_back($urandom_range(2, 12));
    vif.scl = scl;
    vif.sda_drive_low = !sda;
    while (clock.cycle + 1 <= at || reset_in(clock.cycle + 1)) @(negedge vif.clk);
    first = clock.cycle + 1;
    if (sda) begin
      vif.scl = 1'b1;
      identity_read(what);
      return;
    end

    // SCL up with SDA held low looks like a START only to a filter that
    // started high
    vif.scl = 1'b1;
    reset_ack_cycles = 0;
    fork
      watch_sda(first, first + i2c.probe_cycles());
    join_none
    i2c.wait_cycles(i2c.scl_high);
    vif.scl = 1'b0;
    i2c.write_byte({i2c.address, 1'b0}, ack);
    i2c.stop();
    while (clock.cycle < first + i2c.probe_cycles()) @(posedge vif.clk);
    if (ack || reset_ack_cycles > 0)
      fail($sformatf("%s: address acknowledged without a START (%0d cycles of SDA pulled)", what,
                     reset_ack_cycles));
    else reads_checked++;
    identity_read(what);
  endtask

  task automatic test_i2c_reset_states();
    int order[4];
    max_cycles = 400_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    order = '{3, 1, 2, 0};
    order.shuffle();
    foreach (order[i]) reset_state_case(order[i][1], order[i][0]);
    wait_crossings(100);
    drain();
    final_reads();
  endtask

  // -------------------------------------------------------------------------
  // Scan-monitor corners: armed, ignored and waiting swaps, a hit storm that
  // loses fine-time increments, the three-bunch split around S
  // -------------------------------------------------------------------------
  int storm_crossings;

  // Every channel hit once in every crossing while the storm is on, far
  // above the load the monitor is sized for. The hits fall in fine bins 8
  // to 15, so that the bank holds few words to read.
  task automatic storm_loop();
    forever begin
      wait_crossings(1);
      if (storm_on) begin
        longint g;
        g = clock.cycle / 10 + 3;
        for (int c = 0; c < n_ch; c++) hits.add_pulse(c, 40 * g + 8 + $urandom_range(0, 7), 3);
        storm_crossings++;
      end
    end
  endtask

  // SCAN_STATUS read against the model, which must know it here
  task automatic scan_status_check(string what);
    bit [15:0] data[$];
    bit [15:0] expected;
    i2c_read(A_SCAN_STATUS, 1, data);
    if (!model.read_register(A_SCAN_STATUS, expected)) begin
      fail($sformatf("%s: SCAN_STATUS read %04h while the model does not know it", what, data[0]));
      return;
    end
    reads_checked++;
    if (data[0] !== expected) fail($sformatf("%s: SCAN_STATUS read %04h, expected %04h", what, data[0], expected));
    else sample_scan_read(data[0]);
  endtask

  task automatic wait_swap_long(int count);
    longint start;
    start = clock.cycle;
    while (model.scan.swaps < count) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 60_000) begin
        fail($sformatf("swap %0d not taken within 6,000 crossings", count));
        break;
      end
    end
    wait_crossings(4);
  endtask

  // Cycles of an I2C read of the given number of words, STOP and bus free
  // time included
  function int read_cycles(int words);
    return 5 + 2 * i2c.scl_high + 2 * i2c.first_byte_cycles() + 2 * i2c.byte_cycles() + 2 * i2c.long_bit() +
        i2c.scl_low + words * i2c.read_word_cycles();
  endfunction

  // L1As whose triggered crossings are S-1, S and S+1 of the last swap
  task automatic schedule_split_l1as();
    longint s;
    s = model.scan.swap_xing;
    for (int k = -1; k <= 1; k++) schedule(s + k + model.cfg.at(model.xing).l1_latency(), FC_L1A);
  endtask

  // The fine-time words of a bank that may have lost increments, over the
  // bins the model counted in and over every bin of two channels: no bin
  // above the model, and the bins short of it add up to the lost count. An
  // increment counted in a wrong bin shows as one missing.
  task automatic compare_lossy_fine(output longint missing, output int above);
    int fb, whole_a, whole_b;
    fb = 1 - model.scan.active;
    missing = 0;
    above = 0;
    whole_a = $urandom_range(0, n_ch - 1);
    whole_b = $urandom_range(0, n_ch - 1);
    for (int c = 0; c < n_ch; c++) begin
      bit [15:0] data[$];
      int first, last;
      first = BINS;
      last = -1;
      for (int f = 0; f < BINS; f++)
        if (model.scan.fine[fb][c * BINS + f] != 0) begin
          if (first == BINS) first = f;
          last = f;
        end
      if (c == whole_a || c == whole_b) begin
        first = 0;
        last = BINS - 1;
      end
      if (last < first) continue;
      i2c_read(A_FINE_HIST + 64 * c + first, last - first + 1, data);
      foreach (data[i]) begin
        int f, expected;
        f = first + i;
        expected = model.scan.fine[fb][c * BINS + f];
        hist_words_checked++;
        if (data[i] > expected) begin
          above++;
          if (above <= 8)
            fail($sformatf("fine time channel %0d bin %0d read %0d, above the %0d increments made", c, f,
                           data[i], expected));
        end else missing += expected - data[i];
      end
    end
  endtask

  task automatic test_scan_corners();
    int board;
    longint s1, s2, storm_bcid, missing;
    int above;
    longint room, boundary;
    bit drain_done;
    bit [15:0] data[$];
    bit [15:0] status;
    ctc_scan_coverage::scan_bin_t needed[$];
    max_cycles = 4_000_000;
    model.scan.strict = 1;
    traffic(0);
    wait_sweep_done("reset");
    board = $urandom_range(0, n_boards - 1);
    hist_channels.delete();
    for (int i = 0; i < 3; i++) hist_channels.push_back($urandom_range(0, n_ch - 1));
    hist_setup(board);
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_mean = 10;
    ready_mode = READY_ALWAYS;
    fork
      storm_loop();
    join_none
    traffic(1);
    i2c_check(A_HIST_LOST_CNT, 1);

    // A plain swap is armed, not waiting, and a second request is ignored;
    // both take the natural wrap. The request of the drain after S must be
    // under way before S, so all five transactions go in one orbit.
    room = 2 * i2c.write_cycles(1) + 2 * read_cycles(1) + i2c.done_delay() + 400 -
        PHASES * (CLOSE_XINGS + FROZEN_XINGS / 2);
    if (crossings_to_boundary() * PHASES < room) bcr_boundary();
    boundary = model.cycle0 + PHASES * (model.xing + 1 + crossings_to_boundary());
    i2c_command(16'h0002);
    scan_status_check("swap armed");
    i2c_command(16'h0002);
    scan_status_check("second request while armed");

    // A request completing half-way through the drain after S
    drain_done = 0;
    fork
      begin
        i2c_command_at(16'h0002, boundary + PHASES * (CLOSE_XINGS + FROZEN_XINGS / 2));
        drain_done = 1;
      end
    join_none

    // The next bank holds the storm alone
    while (crossings_to_boundary() > 30) @(posedge vif.clk);
    hits.enable = 0;
    wait_swap_long(1);
    s1 = model.scan.swap_xing;
    if (model.cycle0 + PHASES * s1 != boundary)
      fail($sformatf("swap at S=%0d, not at the natural wrap of cycle %0d", s1, boundary));
    schedule_split_l1as();

    // The request of the drain waits over the frozen point and over a BCR
    // boundary
    while (!drain_done) @(posedge vif.clk);
    if (model.scan.wait_from != SCAN_WAIT_DRAIN || !model.scan.draining)
      fail($sformatf("swap request not placed in the drain after S=%0d (crossing %0d)", s1, model.xing));
    i2c_check(A_SWAP_XING, 1);
    wait_frozen();
    scan_status_check("request of the drain, bank frozen");
    bcr_boundary();
    wait_crossings(20);
    i2c_check(A_SWAP_XING, 1);
    if (model.scan.swaps != 1) fail("the waiting swap took a boundary before the release");
    compare_triple("first bank three-bunch");
    compare_fine(hist_channels, "first bank fine time");
    compare_bcid(0, 24, "first bank BCID");
    compare_bcid(BCID_BINS - 24, 24, "first bank BCID");

    // Release under a hit storm: the sweep outlasts a status read, which
    // shows the waiting request, and increments are lost. No boundary may
    // pass between the end of the sweep and the poll that sees it, so the
    // storm, the release and two polls go in one orbit.
    i2c_check(A_HIST_LOST_CNT, 1);
    room = 20 * PHASES + i2c.write_cycles(1) + 3 * read_cycles(1) + 30 * PHASES + 400;
    if (crossings_to_boundary() * PHASES < room) bcr_boundary();
    l1a_mean = 40;
    storm_bcid = model.bcid_next;
    model.scan.overload = 1;
    storm_on = 1;
    wait_crossings(20);
    i2c_command(16'h0004);
    i2c_read(A_SCAN_STATUS, 1, data);
    status = data[0];
    storm_on = 0;
    $display("STORM SCAN_STATUS %04h read %0d crossings into the storm", status, storm_crossings);
    if (!status[3])
      fail($sformatf("sweep over before the status read under the storm (SCAN_STATUS %04h)", status));
    else if (status[2:0] !== 3'b101)
      fail($sformatf("SCAN_STATUS %04h during the sweep with a waiting swap, expected xxx101 in bits 2:0", status));
    else begin
      reads_checked++;
      sample_scan_read(status);
    end
    wait_crossings(30);
    model.scan.overload = 0;
    l1a_mean = 10;
    wait_sweep_done("release under the storm");

    // The waiting swap takes a BCR boundary
    bcr_boundary();
    wait_swap_long(2);
    s2 = model.scan.swap_xing;
    schedule_split_l1as();
    i2c_check(A_SWAP_XING, 1);
    wait_frozen();

    // The storm bank: exact three-bunch and BCID counts, and fine-time
    // increments each counted or lost
    l1a_enable = 0;
    compare_triple("storm bank three-bunch");
    compare_bcid(int'(storm_bcid), 48, "storm bank BCID");
    compare_lossy_fine(missing, above);
    i2c_read(A_HIST_LOST_CNT, 1, data);
    $display("LOST %0d increments of %0d storm crossings lost, %0d missing from the bank, %0d bins above",
             data[0], storm_crossings, missing, above);
    if (data[0] == 16'hFFFF) fail("HIST_LOST_CNT saturated, conservation not checked");
    else if (longint'(data[0]) - model.scan.lost_cnt != missing)
      fail($sformatf("HIST_LOST_CNT %0d, but %0d increments are missing from the bank", data[0], missing));
    else if (missing == 0) fail("no fine-time increment was lost under the storm");
    else begin
      reads_checked++;
      model.scan.lost_seen(data[0]);
      scan_cov.sample(ctc_scan_coverage::HIST_LOST);
    end
    i2c_check(A_SCAN_STATUS, 2);

    // Release, then a clear of the lost count and flag
    traffic(1);
    i2c_command(16'h0004);
    wait_sweep_done("release");
    i2c_command(16'h0008);
    i2c_check(A_SCAN_STATUS, 2);
    drain();
    final_reads();

    needed = '{ctc_scan_coverage::ARMED, ctc_scan_coverage::ARMED_READ, ctc_scan_coverage::IGNORED,
               ctc_scan_coverage::WAIT_FROZEN, ctc_scan_coverage::WAIT_SWEEP, ctc_scan_coverage::WAIT_DRAIN,
               ctc_scan_coverage::TAKEN_WRAP, ctc_scan_coverage::TAKEN_BCR, ctc_scan_coverage::RELEASE,
               ctc_scan_coverage::SWEEP_TRAFFIC, ctc_scan_coverage::HIST_LOST,
               ctc_scan_coverage::SPLIT_BEFORE, ctc_scan_coverage::SPLIT_AT, ctc_scan_coverage::SPLIT_AFTER};
    foreach (needed[i])
      if (scan_cov.count(needed[i]) == 0) fail($sformatf("scan cover point %s not reached", needed[i].name()));
  endtask

  // -------------------------------------------------------------------------
  // Configuration upsets: one active copy repaired, a refused commit
  // -------------------------------------------------------------------------
  task automatic cfg_flip(int target, int position);
    vif.cfg_flip_target  = target;
    vif.cfg_flip_bit     = position;
    vif.cfg_flip_request = 1'b1;
    while (vif.cfg_flip_request) @(posedge vif.clk);
  endtask

  task automatic test_cfg_upset();
    int width;
    max_cycles = 900_000;
    width = vif.cfg_copy_width;
    if (!this.randomize()) fail("knob randomization failed");
    hits.enable = 0;
    calibrate(k0);
    apply_knobs();
    fc_flush();
    fc_commit_now();
    hits.enable = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;

    // Single flips in the active copies, each repaired by the scrub
    for (int i = 0; i < 40; i++) begin
      wait_crossings($urandom_range(20, 120));
      cfg_flip($urandom_range(1, 3), $urandom_range(0, width - 1));
      model.cfg.scrub_cnt++;
    end
    wait_crossings(20);
    i2c_check(A_SCRUB_CNT, 1);
    i2c_check(A_ACTIVE | A_PHASE, 17);

    // A shadow flip behind the parity refuses the next commit whole
    i2c_write(A_PHASE, '{16'd7});
    i2c_write(A_DEAD_TIME, '{16'd9});
    i2c_write(A_CMD, '{16'h0001});
    cfg_flip(0, 1);
    model.cfg.upset_shadow(A_PHASE, 16'h0002);
    bcr_boundary();
    wait_crossings(20);
    i2c_check(A_CFG_STATUS, 5);
    i2c_check(A_ACTIVE | A_PHASE, 2);
    i2c_check(A_PHASE, 2);

    // Rewriting the register mends the parity, and the next commit is taken
    i2c_write(A_PHASE, '{16'd7});
    i2c_write(A_CMD, '{16'h0001});
    bcr_boundary();
    wait_crossings(20);
    i2c_check(A_CFG_STATUS, 5);
    i2c_check(A_ACTIVE | A_PHASE, 2);
    wait_crossings(300);
    drain();
    final_reads();
  endtask

  // =========================================================================
  // Coincidence, record truncation and window features
  // =========================================================================
  // Testbench bunch whose aligned pulses are assigned to crossing a
  function longint bunch_for(longint a);
    return a - k0 + model.cycle0 / 10;
  endfunction

  // Earliest crossing that aligned pulses placed now still reach
  function longint next_reachable();
    return model.xing + k0 + 4;
  endfunction

  // Channels aligned on crossing k0 after their bunch, then the settings
  task automatic aligned_setup(int road, int window, int l1_latency);
    hits.enable = 0;
    calibrate(k0);
    fc_write(A_ROAD_WIDTH, 16'(road));
    fc_write(A_WINDOW, 16'(window));
    fc_write(A_L1_LATENCY, 16'(l1_latency));
    fc_flush();
    fc_commit_now();
  endtask

  // Commits one register value by fast command and checks that the model
  // took it
  task automatic commit_setting(bit [15:0] address, bit [15:0] data);
    fc_write(address, data);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).get(address) != data)
      fail($sformatf("register %04h is %04h after the commit, %04h written", address,
                     model.cfg.at(model.xing).get(address), data));
  endtask

  // Blocks of one captured event as window position, COUNT, BCID and flags.
  // Each block is also checked against its own crossing word: the kept hit
  // words, and map words whose ones add up to COUNT when TRUNC is set.
  typedef struct {
    int position;
    int count;
    int bcid;
    bit nodata;
    bit dbe;
    bit trunc;
  } block_t;

  function void event_blocks(bit [31:0] ev[$], output block_t blocks[$]);
    int i;
    blocks.delete();
    i = 2;
    while (i < ev.size() - 1) begin
      bit [31:0] w;
      block_t b;
      int kept;
      w = ev[i];
      if (w[31:28] != WT_XING) begin
        fail($sformatf("word %0d of event %06h is %08h where a crossing word belongs", i, ev[0][23:0], w));
        return;
      end
      b.position = w[27:25];
      b.nodata   = w[24];
      b.dbe      = w[23];
      b.trunc    = w[22];
      b.count    = w[20:12];
      b.bcid     = w[11:0];
      blocks.push_back(b);
      i++;
      if (b.dbe) continue;
      kept = (b.count > REC_SLOTS) ? REC_SLOTS : b.count;
      for (int j = 0; j < kept; j++)
        if (i + j >= ev.size() || ev[i + j][31:28] != WT_HIT)
          fail($sformatf("event %06h: block at position %0d lacks hit word %0d", ev[0][23:0], b.position, j));
      i += kept;
      if (b.trunc != (b.count > REC_SLOTS))
        fail($sformatf("event %06h: TRUNC %0d with COUNT %0d", ev[0][23:0], b.trunc, b.count));
      if (b.trunc) begin
        int ones;
        ones = 0;
        for (int j = 0; j < n_ch / 32 && i + j < ev.size(); j++) ones += $countones(ev[i + j]);
        if (ones != b.count)
          fail($sformatf("event %06h: map words hold %0d hits, COUNT %0d", ev[0][23:0], ones, b.count));
        i += n_ch / 32;
      end
    end
  endfunction

  // Waits until every L1A sent so far has left as an event
  task automatic wait_l1as_done();
    longint start;
    start = clock.cycle;
    while (scheduled_xing.size() > 0 || model.cmd_queue[CMD_L1A].size() > 0 ||
           model.released.size() > 0 || model.event_queue.size() > 0) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 100_000) begin
        fail($sformatf("%0d events still expected", model.event_queue.size()));
        break;
      end
    end
  endtask

  // Traffic stops long enough that no noise pulse reaches the crossings
  // placed next, so that a pulse never lands on a noise pulse still high
  int traffic_noise_ppm = 20000;
  int traffic_track_ppm = 30000;

  task automatic quiet(bit on);
    if (on) begin
      hits.noise_ppm = 0;
      hits.track_ppm = 0;
      wait_crossings(10);
    end else begin
      hits.noise_ppm = traffic_noise_ppm;
      hits.track_ppm = traffic_track_ppm;
    end
  endtask

  // Fails for every bin of the list that the test did not reach
  function void require(bit reached, string what);
    if (!reached) fail({what, " was never reached"});
  endfunction

  // -------------------------------------------------------------------------
  // Coincidence at full size: road widths 0 to 2 under traffic, overflow,
  // touching roads, a mid-chamber block and the whole chamber hit
  // -------------------------------------------------------------------------
  localparam int PLAN_TRACKS = 0;
  localparam int PLAN_TOUCH  = 1;
  localparam int PLAN_MID    = 2;
  localparam int PLAN_FULL   = 3;

  int plan_kind[longint];
  int plan_strip[longint];
  int plan_tracks[longint];
  int touch_tried[3];
  int touch_split[3];
  int many_tried[3];
  int many_overflow[3];
  int block_overflow[3];
  int plans_judged;

  // Judges each directed crossing on its expected primitive, which the
  // scoreboard compares with the block later
  task automatic watch_plans();
    forever begin
      @(posedge vif.clk);
      foreach (exp_prim[i]) begin
        ctc_primitive p;
        int w;
        p = exp_prim[i];
        if (!plan_kind.exists(p.xing)) continue;
        w = model.cfg.at(p.xing).road_width();
        case (plan_kind[p.xing])
          PLAN_TOUCH: begin
            bit low, high;
            low = 0;
            high = 0;
            for (int k = 0; k < p.count; k++) begin
              if (p.strip[6 * k +: 6] == plan_strip[p.xing]) low = 1;
              if (p.strip[6 * k +: 6] == plan_strip[p.xing] + 2 * w + 1) high = 1;
            end
            touch_tried[w]++;
            if (low && high) touch_split[w]++;
          end
          PLAN_TRACKS: begin
            if (plan_tracks[p.xing] > MAX_CAND) begin
              many_tried[w]++;
              if (p.overflow) many_overflow[w]++;
            end
          end
          default: if (p.overflow && p.count == MAX_CAND) block_overflow[w]++;
        endcase
        plan_kind.delete(p.xing);
        plans_judged++;
      end
    end
  endtask

  // Tracks of one crossing, apart by more than a road so none touch
  function void place_tracks(longint a, int count, int w);
    int strip;
    strip = $urandom_range(0, 3);
    for (int t = 0; t < count && strip < n_strips; t++) begin
      bit [3:0] mask;
      mask = ($urandom_range(0, 2) == 0) ? (4'hF & ~(4'h1 << $urandom_range(0, 3))) : 4'hF;
      hits.add_straight_track(bunch_for(a), strip, mask);
      strip += 2 * w + 3 + $urandom_range(0, 2);
    end
  endfunction

  task automatic test_coinc_features();
    int full_events;
    max_cycles = 400_000;
    k0 = 8;
    keep_events = 1;
    aligned_setup(1, 16'h0013, 40);
    fork
      watch_plans();
    join_none
    hits.enable = 1;
    traffic_track_ppm = 50000;
    quiet(0);
    l1a_enable = 1;
    l1a_mean = 40;

    for (int w = 0; w < 3; w++) begin
      commit_setting(A_ROAD_WIDTH, 16'(w));
      for (int i = 0; i < 48; i++) begin
        longint a;
        a = next_reachable();
        if (i == 16 || i == 40) begin
          // Whole chamber, then strips 16 to 47 of every layer, each read by an L1A
          int first, last;
          first = (i == 16) ? 0 : n_strips / 4;
          last  = (i == 16) ? n_strips - 1 : 3 * n_strips / 4 - 1;
          quiet(1);
          a = next_reachable();
          for (int l = 0; l < 4; l++)
            for (int s = first; s <= last; s++) hits.add_aligned(l * n_strips + s, bunch_for(a), 6);
          plan_kind[a] = (i == 16) ? PLAN_FULL : PLAN_MID;
          schedule(a + 40, FC_L1A);
          while (model.xing <= a + 2) wait_crossings(1);
          quiet(0);
        end else if (i % 3 == 2) begin
          // Two tracks whose roads touch
          int strip;
          strip = $urandom_range(w + 1, n_strips - 3 * w - 3);
          hits.add_straight_track(bunch_for(a), strip, 4'hF);
          hits.add_straight_track(bunch_for(a), strip + 2 * w + 1, 4'hF);
          plan_kind[a] = PLAN_TOUCH;
          plan_strip[a] = strip;
        end else begin
          plan_kind[a] = PLAN_TRACKS;
          plan_tracks[a] = 1 + i % 7;
          place_tracks(a, 1 + i % 7, w);
        end
        wait_crossings(8);
      end
    end
    drain();
    final_reads();

    // Every width with every candidate count, overflow and split touching roads
    full_events = 0;
    foreach (seen_events[e]) begin
      block_t blocks[$];
      event_blocks(seen_events[e], blocks);
      foreach (blocks[j]) if (blocks[j].count == n_ch) full_events++;
    end
    for (int w = 0; w < 3; w++) begin
      int total;
      total = 0;
      for (int c = 0; c <= MAX_CAND; c++) begin
        total += cov.width_count(c, w);
        require(cov.width_count(c, w) > 0, $sformatf("%0d candidates at road width %0d", c, w));
      end
      $display("FEATURE coinc width %0d: %0d primitives, %0d with overflow; %0d of %0d crossings of 5 to 7 tracks overflowed; touching pairs split %0d of %0d; %0d all-hit blocks overflowed",
               w, total, cov.n_overflow_width[w], many_overflow[w], many_tried[w], touch_split[w],
               touch_tried[w], block_overflow[w]);
      require(many_overflow[w] > 0, $sformatf("overflow of 5 to 7 tracks at road width %0d", w));
      require(block_overflow[w] == 2, $sformatf("overflow of both all-hit blocks at road width %0d", w));
      require(touch_tried[w] > 0 && 2 * touch_split[w] >= touch_tried[w],
              $sformatf("two candidates from touching roads at road width %0d", w));
    end
    $display("FEATURE coinc: %0d directed crossings judged, %0d events with a 256-hit block", plans_judged,
             full_events);
    require(full_events >= 3, "an event of every width with every channel hit in one crossing");
  endtask

  // -------------------------------------------------------------------------
  // Truncated records at full size: crossings of 33, 64 and 256 hits read
  // at the triggered crossing and at both ends of the window
  // -------------------------------------------------------------------------
  int trunc_blocks[string];

  // Distinct random channels
  function void pick_channels(int count, output int channels[$]);
    int order[$];
    for (int c = 0; c < n_ch; c++) order.push_back(c);
    order.shuffle();
    channels.delete();
    for (int i = 0; i < count; i++) channels.push_back(order[i]);
  endfunction


  // One dense crossing d read by an L1A for each window position in the list
  task automatic dense_crossing(int size, int positions[$], int pre);
    longint d;
    int channels[$];
    quiet(1);
    d = next_reachable();
    pick_channels(size, channels);
    foreach (channels[i]) hits.add_aligned(channels[i], bunch_for(d), 6);
    // A few hits either side, one of them a double pulse that merges
    pick_channels(6, channels);
    for (int i = 0; i < 3; i++) hits.add_aligned(channels[i], bunch_for(d - 1), 5);
    for (int i = 3; i < 6; i++) hits.add_aligned(channels[i], bunch_for(d + 1), 3);
    hits.add_pulse(channels[5], 40 * bunch_for(d + 1) + hits.cable[channels[5]] + 12, 3);
    positions.sort();
    positions.reverse();
    foreach (positions[i]) schedule(d - positions[i] + pre + int'(latency), FC_L1A);
    while (model.xing <= d + 6) wait_crossings(1);
    quiet(0);
  endtask

  // Hits on one channel in ten crossings in a row, so its queue overflows;
  // an L1A reads the last five
  task automatic queue_overflow(int pre);
    longint a;
    int c;
    quiet(1);
    c = 0;
    for (int i = 1; i < n_ch; i++) if (hits.cable[i] < hits.cable[c]) c = i;
    a = next_reachable();
    for (int i = 0; i < 10; i++) hits.add_aligned(c, bunch_for(a + i), 4);
    schedule(a + 7 + int'(latency), FC_L1A);
    while (model.xing <= a + 14) wait_crossings(1);
    quiet(0);
  endtask

  task automatic test_trunc_windows();
    int settings[4][2] = '{'{5, 2}, '{4, 3}, '{3, 0}, '{1, 0}};
    int sizes[3] = '{33, 64, 256};
    int dropped;
    max_cycles = 300_000;
    k0 = 8;
    latency = 24;
    keep_events = 1;
    ready_mode = READY_ALWAYS;
    aligned_setup(1, 16'h0013, latency);
    hits.enable = 1;
    quiet(0);

    foreach (settings[s]) begin
      int len, pre;
      len = settings[s][0];
      pre = settings[s][1];
      commit_setting(A_WINDOW, 16'((pre << 4) | len));
      if (s == 0) begin
        dropped = model.hits_dropped;
        queue_overflow(pre);
      end
      foreach (sizes[k]) begin
        int positions[$];
        positions = '{0};
        if (pre != 0) positions.push_back(pre);
        if (len - 1 != pre) positions.push_back(len - 1);
        // The fine-time histogram takes one 256-hit crossing in 64
        wait_crossings(60);
        dense_crossing(sizes[k], positions, pre);
      end
      wait_l1as_done();

      // Truncated blocks by size and window position
      foreach (seen_events[e]) begin
        block_t blocks[$];
        event_blocks(seen_events[e], blocks);
        foreach (blocks[j])
          if (blocks[j].trunc) begin
            string key;
            key = $sformatf("%0d/%0d %0d@%0d", len, pre, blocks[j].count, blocks[j].position);
            if (!trunc_blocks.exists(key)) trunc_blocks[key] = 0;
            trunc_blocks[key]++;
          end
      end
      seen_events.delete();
      foreach (sizes[k]) begin
        int positions[$];
        positions = '{0, pre, len - 1};
        foreach (positions[i]) begin
          string key;
          key = $sformatf("%0d/%0d %0d@%0d", len, pre, sizes[k], positions[i]);
          require(trunc_blocks.exists(key), {"truncated block of window/pre count@position ", key});
        end
      end
    end
    drain();
    final_reads();
    foreach (trunc_blocks[key]) $display("FEATURE trunc window %s: %0d blocks", key, trunc_blocks[key]);
    $display("FEATURE trunc: %0d events with TRUNC, %0d hits dropped, %0d events with OVERFLOW",
             cov.flag_count(5, 1), model.hits_dropped - dropped, cov.flag_count(6, 1));
    require(model.hits_dropped > dropped, "a hit dropped on a full queue");
    require(cov.flag_count(6, 1) > 0, "an event with OVERFLOW");
    require(cov.n_outcome[1] > 0, "a merged hit");
    require(cov.n_words[3] > 0, "an event of over 40 words");
  endtask

  // -------------------------------------------------------------------------
  // Every legal window, with L1As one and two crossings apart
  // -------------------------------------------------------------------------
  task automatic test_window_sweep();
    int windows[6][5];
    int pairs_one[6][5];
    int pairs_two[6][5];
    int unresolved;
    int prev_len, prev_pre, prev_bcid;
    max_cycles = 400_000;
    keep_events = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    l1a_mean = 8;
    l1a_min_spacing = 2;

    // Every coarse offset, and fine offsets that with PHASE 39 give every carry
    for (int c = 0; c < n_ch; c++) fc_write(A_CH_CFG + c, {4'd0, 4'(c % 16), 2'd0, 6'((7 * c) % 40)});
    fc_write(A_PHASE, 16'd39);

    for (int len = 1; len <= 5; len++)
      for (int pre = 0; pre < len; pre++) begin
        int setting_latency;
        setting_latency = (pre == 0) ? 16 : $urandom_range(16, 80);
        fc_write(A_L1_LATENCY, 16'(setting_latency));
        commit_setting(A_WINDOW, 16'((pre << 4) | len));
        if (model.cfg.at(model.xing).l1_latency() != setting_latency)
          fail($sformatf("L1_LATENCY %0d not taken", setting_latency));
        $display("WINDOW length %0d pre %0d latency %0d from crossing %0d", len, pre, setting_latency,
                 model.xing);
        // Pairs two crossings apart, and one apart for the short windows.
        // A random L1A between the two breaks a pair, so ten are sent.
        for (int i = 0; i < 10; i++) begin
          longint x;
          x = model.xing + 4;
          schedule(x, FC_L1A);
          schedule(x + ((i % 2 == 1 && len <= 2) ? 1 : 2), FC_L1A);
          wait_crossings(25);
        end
      end
    drain();
    final_reads();

    // Window length from header 1, WIN_PRE from the BCIDs of T and of any
    // block; windows across a BCR give no answer
    unresolved = 0;
    prev_len = -1;
    foreach (seen_events[e]) begin
      bit [31:0] h;
      block_t blocks[$];
      int len, pre, bcid_t;
      h = seen_events[e][1];
      if (h[27] || h[26]) begin
        prev_len = -1;
        continue;
      end
      len = h[14:12];
      bcid_t = h[11:0];
      event_blocks(seen_events[e], blocks);
      pre = -1;
      foreach (blocks[j])
        if (!blocks[j].nodata && !blocks[j].dbe) begin
          pre = (bcid_t - (blocks[j].bcid - blocks[j].position) + 2 * BCID_BINS) % BCID_BINS;
          break;
        end
      if (pre < 0 || pre >= len) begin
        unresolved++;
        prev_len = -1;
        continue;
      end
      windows[len][pre]++;
      if (prev_len == len && prev_pre == pre) begin
        int apart;
        apart = (bcid_t - prev_bcid + BCID_BINS) % BCID_BINS;
        if (apart == 1) pairs_one[len][pre]++;
        if (apart == 2) pairs_two[len][pre]++;
      end
      prev_len = len;
      prev_pre = pre;
      prev_bcid = bcid_t;
    end
    for (int len = 1; len <= 5; len++)
      for (int pre = 0; pre < len; pre++) begin
        $display("FEATURE window length %0d pre %0d: %0d events, %0d pairs one crossing apart, %0d two apart",
                 len, pre, windows[len][pre], pairs_one[len][pre], pairs_two[len][pre]);
        require(windows[len][pre] >= 10, $sformatf("ten events of window length %0d pre %0d", len, pre));
        require(pairs_two[len][pre] > 0, $sformatf("L1As two crossings apart at window length %0d pre %0d",
                                                   len, pre));
        if (len <= 2)
          require(pairs_one[len][pre] > 0, $sformatf("L1As one crossing apart at window length %0d pre %0d",
                                                     len, pre));
      end
    $display("FEATURE window: %0d events without a block to place T", unresolved);
    foreach (cov.n_carry[i]) require(cov.n_carry[i] > 0, $sformatf("carry %0d", i));
    foreach (cov.n_coarse[i]) require(cov.n_coarse[i] > 0, $sformatf("coarse offset %0d", i));
    for (int len = 1; len <= 5; len++) require(cov.n_win_len[len] > 0, $sformatf("an event of window length %0d", len));
    require(cov.flag_count(3, 1) > 0, "an event with NODATA");
    require(cov.flag_count(2, 1) > 0, "an event with BCID_NA");
  endtask

  // -------------------------------------------------------------------------
  // Irregular strobes under traffic, with windows over the crossings around
  // -------------------------------------------------------------------------
  task automatic test_strobe_l1a();
    bit [15:0] windows[3] = '{16'h0025, 16'h0013, 16'h0045};
    max_cycles = 1_500_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    ready_mode = READY_ALWAYS;
    l1a_enable = 1;
    l1a_mean = 12;
    for (int round = 0; round < 3; round++) begin
      fc_write(A_L1_LATENCY, 16'd40);
      fc_write(A_WINDOW, windows[round]);
      fc_flush();
      fc_commit_now();
      for (int i = 0; i < 14; i++) begin
        longint at, x;
        wait_crossings($urandom_range(100, 160));
        // The strobe cycle is phase 0 of crossing x, or lies inside it
        at = 10 * (clock.cycle / 10 + 6);
        x  = model.xing + (at - model.xing_cycle) / 10;
        if ((i + round) % 2 == 0) strobe_drop_cycle = at;
        else strobe_extra_cycle = at + $urandom_range(1, 9);
        // L1As released in the crossings around the strobe, and L1As whose
        // windows cover every crossing from x-12 to x+24
        // After a strobe at a wrong phase, the frame meant for x+1 reaches x+2
        for (longint d = x - 2; d <= x + 3; d++)
          if (strobe_drop_cycle == at || d <= x || d > x + 2) schedule(d, FC_L1A);
        for (longint t = x - 12; t <= x + 24; t++) schedule(t + 40, FC_L1A);
        wait_crossings(80);
        i2c_check(A_TIMING_STATUS, 6);
      end
    end
    wait_crossings(200);
    drain();
    final_reads();
    if (model.strobe_err_cnt == 0) fail("no strobe error stimulated");
    if (open_events_checked == 0) fail("no window held hits left open by a strobe");
  endtask

  // -------------------------------------------------------------------------
  // L1As in every crossing or every second one, dense and no-data windows
  // -------------------------------------------------------------------------
  function int events_queued();
    return model.event_queue.size() + model.released.size() + model.cmd_queue[CMD_L1A].size();
  endfunction

  // L1As every spacing crossings until count are sent
  task automatic dense_stretch(int spacing, int count, string what);
    int start;
    longint first;
    start = l1a_sent;
    first = clock.cycle;
    l1a_min_spacing = spacing;
    l1a_mean = spacing;
    l1a_enable = 1;
    while (l1a_sent - start < count) wait_crossings(1);
    l1a_enable = 0;
    $display("STRETCH %s: %0d L1As every %0d crossings over %0d crossings, %0d queued", what,
             l1a_sent - start, spacing, (clock.cycle - first) / 10, events_queued());
  endtask

  task automatic wait_queued_below(int count);
    longint start;
    start = clock.cycle;
    while (events_queued() >= count) begin
      wait_crossings(1);
      if (clock.cycle - start > 400_000) begin
        fail($sformatf("%0d events still queued after %0d cycles", events_queued(), clock.cycle - start));
        break;
      end
    end
  endtask

  task automatic reset_now();
    reset_start.push_back(clock.cycle + 3 + $urandom_range(0, 9));
    reset_length.push_back($urandom_range(2, 25));
    while (!reset_in(clock.cycle + 1)) @(posedge vif.clk);
    while (reset_in(clock.cycle + 1)) @(negedge vif.clk);
  endtask

  task automatic test_l1a_dense();
    int pres[3] = '{0, 2, 4};
    max_cycles = 3_000_000;
    hits.track_ppm = 100000;
    ready_mode = READY_ALWAYS;
    directed_after_reset = 1;
    for (int round = 0; round < 3; round++) begin
      if (round > 0) reset_now();

      // No-data windows from the first crossing after reset, while the
      // window and the longest latency are set
      hits.noise_ppm = 20000;
      l1a_min_spacing = 1;
      l1a_mean = 1;
      l1a_enable = 1;
      fc_write(A_L1_LATENCY, 16'd480);
      fc_write(A_WINDOW, 16'((pres[round] << 4) | 5));
      fc_flush();
      fc_commit_now();
      dense_stretch(1, 420 - int'(model.xing), "no-data windows");
      wait_queued_below(20);

      // Records of 5% and 40% occupancy, ready always high. Both lie above
      // the load at which every fine-time increment is counted, so the lost
      // count is not predicted until the next reset.
      hits.noise_ppm = 50000;
      model.scan.overload = 1;
      wait_crossings(10);
      dense_stretch(1, 400, "5% every crossing");
      wait_queued_below(20);
      dense_stretch(2, 400, "5% every second crossing");
      wait_queued_below(20);
      hits.noise_ppm = 400000;
      wait_crossings(10);
      dense_stretch(1, 400, "40% every crossing");
      wait_queued_below(20);
      dense_stretch(2, 400, "40% every second crossing");
      wait_queued_below(20);

      // Ready at random, then held low
      ready_mode = READY_RANDOM;
      ready_pct = 50;
      dense_stretch(1 + round % 2, 400, "40%, ready at random");
      ready_mode = READY_ALWAYS;
      wait_queued_below(20);
      ready_mode = READY_STALL;
      dense_stretch(2 - round % 2, 90, "40%, ready held low");
      wait_crossings(100);
      ready_mode = READY_ALWAYS;
      wait_queued_below(20);
    end
    hits.noise_ppm = 20000;
    drain();
    final_reads();
    if (busy_events_seen == 0) fail("no busy event was produced");
  endtask

  // -------------------------------------------------------------------------
  // m_data_ready held low for thousands of crossings at the longest latency
  // -------------------------------------------------------------------------
  task automatic test_ready_held();
    bit [15:0] windows[3] = '{16'h0045, 16'h0005, 16'h0025};
    int holds[3] = '{6000, 8000, 3000};
    max_cycles = 1_500_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_mean = 40;
    l1a_min_spacing = 2;
    ready_mode = READY_ALTERNATE;
    for (int round = 0; round < 3; round++) begin
      fc_write(A_L1_LATENCY, 16'd480);
      fc_write(A_WINDOW, windows[round]);
      fc_flush();
      fc_commit_now();
      l1a_enable = 1;
      wait_crossings(600);
      ready_mode = READY_STALL;
      wait_crossings(holds[round]);
      // The last hold ends with L1As in 100 consecutive crossings
      if (round == 2) begin
        l1a_min_spacing = 1;
        l1a_mean = 1;
        wait_crossings(100);
        l1a_min_spacing = 2;
        l1a_mean = 40;
      end
      $display("HOLD %0d crossings: %0d events queued, %0d busy so far", holds[round], events_queued(),
               model.busy_event_cnt);
      // The queue drains under L1As
      ready_mode = READY_ALWAYS;
      wait_queued_below(60);
      ready_mode = READY_RANDOM;
      ready_pct = 30;
      wait_crossings(1000);
      ready_mode = READY_ALTERNATE;
    end
    drain();
    final_reads();
    if (busy_events_seen == 0 || run_events_seen == 0)
      fail($sformatf("%0d busy events and %0d in runs; both are needed", busy_events_seen, run_events_seen));
  endtask

  // =========================================================================
  // Streaming
  // =========================================================================
  // BCID of a coming crossing x, with no BCR released before it
  function int predicted_bcid(longint x);
    int b;
    b = (model.bcid_next < 0) ? 0 : model.bcid_next;
    return int'((b + x - model.xing - 1) % 3564);
  endfunction

  // Next crossing after the given one at the given position in its frame
  function longint crossing_at(longint after, int position);
    longint x;
    x = after + 1;
    while (predicted_bcid(x) % FRAME_XINGS != position) x++;
    return x;
  endfunction

  task automatic stream_traffic(int crossings, int checks);
    for (int i = 0; i < checks; i++) begin
      wait_crossings(crossings / checks);
      check_stream_counters();
    end
  endtask

  function void require_frames(int count);
    if (frames_checked < count) fail($sformatf("only %0d frames compared, %0d needed", frames_checked, count));
  endfunction

  // -------------------------------------------------------------------------
  // Streaming alone, random knobs, occupancy and frame slots
  // -------------------------------------------------------------------------
  task automatic test_stream_basic();
    int slots;
    if (!this.randomize()) fail("knob randomization failed");
    max_cycles = 600_000;
    slots = $urandom_range(1, 16);
    hits.noise_ppm = $urandom_range(5000, 40000);
    ready_mode = ($urandom_range(0, 1) == 0) ? READY_ALTERNATE : READY_ALWAYS;
    apply_knobs();
    stream_start(slots);
    $display("STREAM slots=%0d noise=%0d ppm ready=%s", slots, hits.noise_ppm, ready_mode.name());
    stream_traffic(4000, 4);
    drain();
    final_reads();
    require_frames(900);
  endtask

  // -------------------------------------------------------------------------
  // Streaming with Poisson L1As
  // -------------------------------------------------------------------------
  task automatic test_stream_l1a();
    int slots;
    if (!this.randomize()) fail("knob randomization failed");
    max_cycles = 800_000;
    slots = $urandom_range(1, 16);
    hits.noise_ppm = 20000;
    ready_mode = READY_ALTERNATE;
    apply_knobs();
    stream_start(slots);
    l1a_enable = 1;
    l1a_mean = 40;
    stream_traffic(5000, 5);
    drain();
    final_reads();
    require_frames(1100);
    if (events_checked < 60) fail($sformatf("only %0d events compared", events_checked));
    require(stream_cov.count(ctc_stream_coverage::SAME_XING) > 0, "a frame and an L1A released in one crossing");
  endtask

  // -------------------------------------------------------------------------
  // Streaming and L1As with m_data_ready at random
  // -------------------------------------------------------------------------
  task automatic test_stream_backpressure();
    max_cycles = 1_000_000;
    hits.noise_ppm = 30000;
    ready_mode = READY_RANDOM;
    stream_start($urandom_range(1, 16));
    l1a_enable = 1;
    l1a_mean = 20;
    for (int i = 0; i < 12; i++) begin
      ready_pct = $urandom_range(25, 90);
      wait_crossings(500);
      if (i % 3 == 2) check_stream_counters();
    end
    drain();
    final_reads();
    require_frames(600);
  endtask

  // -------------------------------------------------------------------------
  // Reset under streaming and L1As, registers read from the first cycle after
  // -------------------------------------------------------------------------
  task automatic test_stream_reset();
    max_cycles = 600_000;
    l1a_enable = 1;
    l1a_mean = 10;
    ready_mode = READY_RANDOM;
    ready_pct = 60;
    directed_after_reset = 1;
    for (int i = 0; i < 2; i++) begin
      bit [15:0] data[$];
      bit ok;
      stream_start($urandom_range(1, 16));
      wait_crossings(600 + $urandom_range(0, 200));
      reset_now();
      // First cycle after reset: an I2C read begins
      i2c.read(A_CHIP_ID, 2, data, ok);
      if (!ok || data[0] !== 16'hC7C1 || data[1] !== VERSION)
        fail($sformatf("identifier read after reset: ok=%0d %p", ok, data));
      else reads_checked += 2;
      i2c_check(A_STREAM_EN, 2);
      i2c_check(A_FRAME_NUM_LO, 2);
      i2c_check(A_STREAM_LOST_CNT, 1);
      i2c_check(A_READOUT_STATUS, 1);
    end
    stream_start(8);
    wait_crossings(600);
    drain();
    final_reads();
    if (resets_done < 3) fail("fewer resets than planned");
    require_frames(200);
  endtask

  // -------------------------------------------------------------------------
  // STREAM_EN on and off at BCR and natural boundaries under L1As
  // -------------------------------------------------------------------------
  task automatic test_stream_enable();
    max_cycles = 1_500_000;
    hits.noise_ppm = 20000;
    l1a_enable = 1;
    l1a_mean = 10;
    ready_mode = READY_ALTERNATE;
    for (int round = 0; round < 8; round++) begin
      bit enable;
      int slots;
      enable = (round % 2 == 0);
      slots  = $urandom_range(1, 16);
      if (round % 4 >= 2) begin
        int commits;
        i2c_write(A_STREAM_EN, '{16'(enable), 16'(slots)});
        commits = model.cfg.commit_cnt;
        i2c_write(A_CMD, '{16'h0001});
        while (model.cfg.commit_cnt == commits) @(posedge vif.clk);
        wait_crossings(20);
      end else begin
        fc_write(A_STREAM_SLOTS, 16'(slots));
        fc_write(A_STREAM_EN, 16'(enable));
        fc_flush();
        fc_commit_now();
      end
      if (model.cfg.at(model.xing).stream_en() != enable) fail("STREAM_EN not taken by the commit");
      wait_crossings($urandom_range(200, 500));
      if (enable) check_stream_counters();
      else begin
        i2c_check(A_FRAME_NUM_LO, 2);
        i2c_check(A_STREAM_LOST_CNT, 1);
        i2c_check(A_ACTIVE | A_STREAM_EN, 2);
      end
    end
    drain();
    final_reads();
    require_frames(150);
  endtask

  // -------------------------------------------------------------------------
  // BCRs at a wrong count while streaming: frames of 1 to 3 crossings
  // -------------------------------------------------------------------------
  task automatic test_stream_bcr();
    max_cycles = 600_000;
    hits.noise_ppm = 20000;
    l1a_enable = 1;
    l1a_mean = 20;
    ready_mode = READY_ALTERNATE;
    stream_start(8);
    for (int i = 0; i < 24; i++) begin
      longint x;
      // The BCR released in x ends x's frame after BCID(x) mod 4 + 1 crossings
      x = crossing_at(model.xing + $urandom_range(20, 120), i % FRAME_XINGS);
      schedule(x, FC_BCR);
      while (model.xing <= x + 30) wait_crossings(1);
      if (i % 8 == 7) check_stream_counters();
    end
    drain();
    final_reads();
    require(stream_cov.count(ctc_stream_coverage::SHORT_1) > 0, "a frame of one crossing");
    require(stream_cov.count(ctc_stream_coverage::SHORT_2) > 0, "a frame of two crossings");
    require(stream_cov.count(ctc_stream_coverage::SHORT_3) > 0, "a frame of three crossings");
    if (model.orbit_err_cnt == 0) fail("no BCR at a wrong count");
  endtask

  // -------------------------------------------------------------------------
  // ECRs while streaming: frame numbers and frames unchanged
  // -------------------------------------------------------------------------
  task automatic test_stream_ecr();
    max_cycles = 600_000;
    hits.noise_ppm = 20000;
    fc_write(A_ECR_RESET_LO, 16'($urandom));
    fc_write(A_ECR_RESET_HI, 16'($urandom_range(0, 255)));
    stream_start($urandom_range(2, 16));
    l1a_enable = 1;
    l1a_mean = 10;
    ready_mode = READY_ALTERNATE;
    for (int i = 0; i < 30; i++) begin
      wait_crossings($urandom_range(20, 120));
      extra_bits[FC_ECR] = 1;
      if (i % 3 == 0) extra_bits[FC_L1A] = 1;
      if (i % 10 == 9) check_stream_counters();
    end
    drain();
    final_reads();
    require_frames(400);
  endtask

  // -------------------------------------------------------------------------
  // Missing and wrong-phase strobes while streaming
  // -------------------------------------------------------------------------
  task automatic test_stream_strobe();
    max_cycles = 600_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    l1a_mean = 12;
    ready_mode = READY_ALWAYS;
    fc_write(A_L1_LATENCY, 16'd40);
    stream_start(8);
    for (int i = 0; i < 8; i++) begin
      longint at;
      wait_crossings(300);
      // Half of the strobes fall in quiet crossings; around the others the
      // frames hold hits that the strobe leaves open
      if (i % 4 < 2) traffic(0);
      else l1a_enable = 0;
      wait_crossings(80);
      at = 10 * (clock.cycle / 10 + 5);
      if (i % 2 == 0) strobe_drop_cycle = at;
      else strobe_extra_cycle = at + $urandom_range(1, 9);
      wait_crossings(30);
      hits.enable = 1;
      // No L1A window may reach the irregular crossings
      wait_crossings(50);
      l1a_enable = 1;
      i2c_check(A_TIMING_STATUS, 6);
    end
    wait_crossings(300);
    drain();
    final_reads();
    if (model.strobe_err_cnt == 0) fail("no strobe error stimulated");
    require(open_frames_checked > 0, "a frame holding hits left open by a strobe");
    require_frames(700);
  endtask

  // -------------------------------------------------------------------------
  // Frames holding truncated crossings at each position
  // -------------------------------------------------------------------------
  task automatic test_stream_trunc();
    int sizes[2] = '{33, 64};
    max_cycles = 400_000;
    k0 = 8;
    latency = 24;
    ready_mode = READY_ALWAYS;
    aligned_setup(1, 16'h0013, latency);
    stream_start(8);
    hits.enable = 1;
    quiet(0);
    foreach (sizes[k])
      for (int position = 0; position < FRAME_XINGS; position++) begin
        longint d;
        int channels[$];
        quiet(1);
        d = crossing_at(next_reachable() - 1, position);
        pick_channels(sizes[k], channels);
        foreach (channels[i]) hits.add_aligned(channels[i], bunch_for(d), 6);
        while (model.xing <= d + 6) wait_crossings(1);
        quiet(0);
        // An L1A with its triggered crossing on the dense one now and then
        if (position == k) schedule(d + latency, FC_L1A);
        wait_crossings(40);
      end
    drain();
    final_reads();
    for (int p = 0; p < FRAME_XINGS; p++)
      require(frame_blocks_trunc[p] >= 2, $sformatf("two truncated blocks at frame position %0d", p));
    $display("FEATURE stream trunc: truncated blocks at positions 0-3: %0d %0d %0d %0d", frame_blocks_trunc[0],
             frame_blocks_trunc[1], frame_blocks_trunc[2], frame_blocks_trunc[3]);
  endtask

  // -------------------------------------------------------------------------
  // Frames holding double-error and corrected records
  // -------------------------------------------------------------------------
  task automatic test_stream_dbe();
    int singles, doubles, words;
    max_cycles = 600_000;
    words = (n_ch + 439 + 63) / 64;
    hits.noise_ppm = 20000;
    hits.track_ppm = 50000;
    ready_mode = READY_ALWAYS;
    stream_start(8);
    wait_crossings(100);
    for (int i = 0; i < 60; i++) begin
      longint x;
      int word;
      // Record x is written and its frame is decided at x+13 or later
      x = model.xing - 8;
      word = $urandom_range(0, words - 1);
      if (model.record[x].dbe || model.record[x].sbe_words > 0) begin
        wait_crossings(3);
        continue;
      end
      if (i % 3 != 2) begin
        int a, b;
        a = $urandom_range(0, 71);
        b = (a + $urandom_range(1, 71)) % 72;
        flip(x % 512, 72 * word + a);
        flip(x % 512, 72 * word + b);
        model.record[x].dbe = 1;
        model.record[x].dbe_words++;
        doubles++;
        if ($urandom_range(0, 1) == 0) begin
          int other;
          other = (word + $urandom_range(1, words - 1)) % words;
          flip(x % 512, 72 * other + $urandom_range(0, 71));
          model.record[x].sbe_words++;
          singles++;
        end
      end else begin
        flip(x % 512, 72 * word + $urandom_range(0, 71));
        model.record[x].sbe_words++;
        singles++;
      end
      wait_crossings($urandom_range(5, 12));
    end
    drain();
    final_reads();
    $display("UPSETS single=%0d double=%0d sbe_cnt=%0d dbe_cnt=%0d, double-error blocks at positions 0-3: %0d %0d %0d %0d",
             singles, doubles, model.l1_sbe_cnt, model.l1_dbe_cnt, frame_blocks_dbe[0], frame_blocks_dbe[1],
             frame_blocks_dbe[2], frame_blocks_dbe[3]);
    require(stream_cov.count(ctc_stream_coverage::FRAME_DBE) > 0, "a frame with a double-error record");
    for (int p = 0; p < FRAME_XINGS; p++)
      require(frame_blocks_dbe[p] > 0, $sformatf("a double-error block at frame position %0d", p));
  endtask

  // -------------------------------------------------------------------------
  // Lost frames at full frame slots: few slots and a slow serializer
  // -------------------------------------------------------------------------
  task automatic test_stream_lost_slots();
    int settings[3] = '{2, 0, 16};
    int clear_lost = -1;
    max_cycles = 1_000_000;
    hits.noise_ppm = 50000;
    l1a_enable = 1;
    l1a_mean = 40;
    ready_mode = READY_RANDOM;
    ready_pct = 20;
    foreach (settings[k]) begin
      int lost;
      // After every frame was lost, the clear leaves the LOST flag that
      // waits for the next frame; streaming is off so that no decision meets it
      if (settings[k] == 16) begin
        l1a_enable = 0;
        stream_stop();
        wait_crossings(20);
        if (!model.lost_pending) fail("no LOST flag waiting before the clear");
        i2c_write(A_CMD, '{16'h0008});
        i2c_check(A_STREAM_LOST_CNT, 1);
        l1a_enable = 1;
        clear_lost = lost_flags_seen;
      end
      lost = model.frames_lost;
      stream_start(settings[k]);
      stream_traffic(1500, 2);
      $display("STREAM slots=%0d: %0d frames lost so far, %0d at the cap, %0d flagged", settings[k],
               model.frames_lost, model.lost_at_cap, lost_flags_seen);
      if (model.frames_lost == lost) fail($sformatf("no frame lost with %0d frame slots", settings[k]));
    end
    drain();
    final_reads();
    require(stream_cov.count(ctc_stream_coverage::LOST_CAP) > 0, "a frame lost at the frame-slot cap");
    require(lost_flags_seen > 0, "a frame with LOST");
    require(stream_cov.count(ctc_stream_coverage::SLOTS_0) > 0, "a decision with STREAM_SLOTS 0");
    require(stream_cov.count(ctc_stream_coverage::SLOTS_16) > 0, "a decision with STREAM_SLOTS 16");
    require(clear_lost >= 0 && lost_flags_seen > clear_lost, "a frame with LOST after the clear");
  endtask

  // -------------------------------------------------------------------------
  // Lost frames at the limit of 112 waiting requests with a slot free
  // -------------------------------------------------------------------------
  // The serializer stalls until a busy run builds, then lets out one event
  // at a time while L1As go on. An L1A on the freed slot enters as a single
  // event and the busy L1A after it opens a run, so the entries in use climb
  // by one a round until L1As with a free slot are demoted.
  task automatic test_stream_lost_limit();
    int taken, rounds, demoting_rounds;
    max_cycles = 1_500_000;
    hits.noise_ppm = 20000;
    fc_write(A_L1_LATENCY, 16'd30);
    stream_start(16);
    ready_mode = READY_ALWAYS;
    l1a_enable = 1;
    l1a_mean = 2;
    wait_crossings(200);

    // Stall until the busy run is long. Each ECR then makes the next busy
    // L1A open a run, which brings the entries in use close to 128.
    ready_mode = READY_STALL;
    while (model.requests_waiting() < 200) wait_crossings(1);
    repeat (8) begin
      extra_bits[FC_ECR] = 1;
      wait_crossings(12);
    end

    // One event or frame a round. L1As come at random gaps from here, so a
    // stream decision often meets the freed slot before an L1A takes it.
    l1a_mean = 8;
    demoting_rounds = 0;
    for (rounds = 0; rounds < 40 && demoting_rounds < 8; rounds++) begin
      taken = events_checked + frames_checked;
      ready_mode = READY_ALWAYS;
      while (events_checked + frames_checked == taken) @(posedge vif.clk);
      ready_mode = READY_STALL;
      wait_crossings(24);
      if (model.demoted > 0) demoting_rounds++;
      $display("STALL round %0d: %0d requests waiting, %0d entries at the last enqueue, %0d free slots, %0d demoted, %0d frames lost at the limit",
               rounds, model.requests_waiting(), model.entries.size(), model.free_slots(clock.cycle),
               model.demoted, model.lost_at_limit);
    end

    // Release with streaming on until a frame carries LOST
    l1a_enable = 0;
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 2000 && lost_flags_seen == 0; i++) wait_crossings(1);
    check_stream_counters();
    drain();
    final_reads();
    $display("FEATURE stream limit: %0d frames lost at the limit, %0d at the cap, %0d with no slot, %0d busy events, %0d demoted, %0d run members, at most %0d entries in use, %0d rounds",
             model.lost_at_limit, model.lost_at_cap, model.lost_at_full, busy_events_seen, model.demoted,
             model.run_members, model.most_entries, rounds);
    require(stream_cov.count(ctc_stream_coverage::LOST_LIMIT) > 0, "a frame lost at the waiting-request limit");
    require(run_events_seen > 0, "a busy run");
    require(lost_flags_seen > 0, "a frame with LOST");
    require(model.demoted > 0, "a demoted L1A");
    require(model.most_entries == 128, "an enqueue at 128 entries in use");
  endtask

  // -------------------------------------------------------------------------
  // Word rate: m_data_valid held while an event or frame is due
  // -------------------------------------------------------------------------
  task automatic test_stream_word_rate();
    max_cycles = 1_000_000;
    hits.noise_ppm = 20000;
    ready_mode = READY_ALWAYS;
    word_rate_check = 1;
    stream_start(8);
    l1a_enable = 1;
    l1a_mean = 40;
    stream_traffic(6000, 3);
    drain();
    final_reads();
    require_frames(1400);
    require(word_rate_cycles > 0, "a cycle with a word due");
  endtask

  // -------------------------------------------------------------------------
  // Streaming targets at 16 boards: serializer at one word per cycle (full)
  // and per two cycles (half)
  // -------------------------------------------------------------------------
  task automatic test_stream_target(bit half);
    longint crossings;
    string  name;
    name = half ? "stream_target_half" : "stream_target_full";
    max_cycles = 2_000_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    l1a_min_spacing = 2;
    l1a_mean = 40;
    ready_mode = half ? READY_ALTERNATE : READY_ALWAYS;
    word_rate_check = !half;
    stream_start(8);
    l1a_enable = 1;
    while (model.stream_first_xing < 0 || model.xing - model.stream_first_xing < 20_000) begin
      wait_crossings(100);
      if (model.xing % 5000 < 100) check_stream_counters();
    end
    drain();
    final_reads();
    crossings = model.stream_last_xing - model.stream_first_xing + 1;
    $display("TARGET %s crossings=%0d frames=%0d events=%0d lost_frames=%0d busy_events=%0d max_frames_held=%0d",
             name, crossings, frames_checked, events_checked, model.frames_lost, busy_events_seen,
             model.max_frames_held);
    if (crossings < 20_000) fail($sformatf("only %0d crossings streamed", crossings));
    if (frames_checked + model.frames_lost != model.frames_closed)
      fail($sformatf("%0d frames compared and %0d lost of %0d", frames_checked, model.frames_lost,
                     model.frames_closed));
    if (busy_events_seen != 0) fail("busy events under the streaming load");
    if (!half && model.frames_lost != 0) fail("frames lost with the serializer at one word per cycle");
    if (half) require(model.frames_lost > 0 && lost_flags_seen > 0, "lost and flagged frames at one word per two cycles");
  endtask


  // =========================================================================
  // Streaming review cases
  // =========================================================================
  // First stream release at or after crossing x, among the frames closed
  function longint release_from(longint x);
    foreach (model.stream_closed[i])
      if (model.stream_closed[i].release_xing >= x) return model.stream_closed[i].release_xing;
    fail($sformatf("no frame closed for a release at or after crossing %0d", x));
    return -1;
  endfunction

  // Expected frame or event released in crossing r that took a slot, or null
  function ctc_event expected_at(longint r, bit frame);
    foreach (model.event_queue[i])
      if (model.event_queue[i].frame == frame && model.event_queue[i].release_xing == r)
        return model.event_queue[i];
    return null;
  endfunction

  function longint cycle_of(longint x, int p);
    return model.cycle0 + PHASES * x + p;
  endfunction

  task automatic wait_cycle(longint n);
    while (clock.cycle < n) @(posedge vif.clk);
  endtask

  // READOUT_STATUS to STREAM_LOST_CNT read against the model. A frame lost
  // during the read leaves only a STREAM_LOST already set to compare.
  task automatic check_lost_registers(string what);
    bit [15:0] data[$];
    int lost;
    bit sticky;
    lost   = model.frames_lost;
    sticky = model.stream_lost;
    i2c_read(A_READOUT_STATUS, 3, data);
    if (data.size() != 3) return;
    if (model.frames_lost != lost) begin
      if (sticky && data[0][2] !== 1'b1) fail($sformatf("%s: STREAM_LOST read 0 while set", what));
      reads_checked++;
      return;
    end
    if (data[0][2] !== model.stream_lost)
      fail($sformatf("%s: STREAM_LOST read %0d, expected %0d", what, data[0][2], model.stream_lost));
    if (data[1] !== model.sat16(model.busy_event_cnt))
      fail($sformatf("%s: BUSY_EVENT_CNT read %0d, expected %0d", what, data[1], model.busy_event_cnt));
    if (data[2] !== model.sat16(model.stream_lost_cnt))
      fail($sformatf("%s: STREAM_LOST_CNT read %0d, expected %0d", what, data[2], model.stream_lost_cnt));
    reads_checked += 3;
  endtask

  // -------------------------------------------------------------------------
  // STREAM_SLOTS lowered from 8 to 2 while 8 frames hold slots, then raised
  // to 16, serializer at one word per two cycles
  // -------------------------------------------------------------------------
  task automatic test_stream_slots_commit();
    int     lost_cap, taken, held_max;
    longint start;
    max_cycles = 1_500_000;
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    l1a_min_spacing = 2;
    l1a_mean = 40;
    ready_mode = READY_ALTERNATE;
    stream_start(8);
    l1a_enable = 1;

    // Frames back up to the cap of 8; the serializer stops while 8 hold
    // slots. Trailers not yet counted by a decision are taken off.
    start = model.xing;
    forever begin
      @(posedge vif.clk);
      if (model.xing - start > 5000) begin
        fail("frames never held 8 slots at one word per two cycles");
        break;
      end
      if (model.frames_held - model.frame_free_cycle.size() < 8) continue;
      ready_mode = READY_STALL;
      repeat (2) @(posedge vif.clk);
      if (model.frames_held - model.frame_free_cycle.size() == 8) break;
      ready_mode = READY_ALTERNATE;
    end

    // Lower to 2 while the serializer holds every trailer
    fc_write(A_STREAM_SLOTS, 16'd2);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).stream_slots() != 2) fail("STREAM_SLOTS 2 not taken by the commit");
    $display("LOWER frames held %0d at STREAM_SLOTS %0d, %0d slots free", model.frames_held,
             model.cfg.at(model.xing).stream_slots(), model.free_slots(clock.cycle));
    if (model.frames_held != 8) fail($sformatf("%0d frames hold slots after the lowering commit", model.frames_held));
    lost_cap = model.lost_at_cap;
    taken = model.frames_total;

    // Held frames leave one by one; new frames are lost until fewer than 2 hold slots
    ready_mode = READY_ALTERNATE;
    start = model.xing;
    while (model.frames_total == taken && model.xing - start < 3000) wait_crossings(1);
    $display("LOWER first frame taken %0d crossings after the serializer resumed, %0d lost at the cap",
             model.xing - start, model.lost_at_cap - lost_cap);
    require(model.lost_at_cap > lost_cap, "a frame lost at the lowered cap while held frames drain");
    require(model.frames_total > taken, "a frame taken after the lowering commit");
    i2c_check(A_ACTIVE | A_STREAM_SLOTS, 1);
    stream_traffic(1000, 2);

    // Raise to 16 at one word per two cycles; L1As may find every slot held
    fc_write(A_STREAM_SLOTS, 16'd16);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).stream_slots() != 16) fail("STREAM_SLOTS 16 not taken by the commit");
    i2c_check(A_ACTIVE | A_STREAM_SLOTS, 1);
    held_max = 0;
    for (int i = 0; i < 4000; i++) begin
      wait_crossings(1);
      if (model.frames_held > held_max) held_max = model.frames_held;
      if (i % 1000 == 999) check_stream_counters();
    end
    drain();
    final_reads();
    $display("FEATURE stream slots commit: %0d frames held at most after the raise, %0d busy events, %0d frames lost",
             held_max, busy_events_seen, model.frames_lost);
    require(held_max > 8, "more than 8 frames holding slots after the raise");
    require_frames(1000);
  endtask

  // -------------------------------------------------------------------------
  // CMD.CLEAR between a lost frame and the next frame, and with no loss
  // -------------------------------------------------------------------------
  // The clear is a fast-command write whose completion (x, 3) falls between
  // two stream decisions, at 1 to 3 crossings after the lost one.
  task automatic test_stream_lost_clear();
    int flagged, plain;
    max_cycles = 800_000;
    hits.noise_ppm = 20000;
    ready_mode = READY_ALWAYS;
    stream_start(1);
    wait_crossings(40);
    for (int round = 0; round < 3; round++) begin
      longint   lost_at, next_at, clear_at;
      int       lost;
      ctc_event e;

      // Frames lost at the cap of one frame slot
      ready_mode = READY_STALL;
      lost = model.frames_lost;
      while (model.frames_lost == lost) wait_crossings(1);
      check_lost_registers("after a lost frame");
      check_stream_counters();

      // One more lost frame, then the clear, then the next frame
      lost_at  = release_from(model.xing + 9);
      next_at  = lost_at + FRAME_XINGS;
      clear_at = lost_at + 1 + round;
      schedule_write(clear_at, A_CMD, 16'h0008);
      wait_cycle(cycle_of(lost_at, 3));
      lost = model.frames_lost;
      if (expected_at(lost_at, 1) != null || !model.lost_pending) fail("the frame before the clear was not lost");
      ready_mode = READY_ALWAYS;
      wait_cycle(cycle_of(clear_at, 5));
      if (!model.lost_pending || model.stream_lost || model.stream_lost_cnt != 0)
        fail("the clear left STREAM_LOST set or dropped the waiting LOST flag");
      wait_cycle(cycle_of(next_at, 3));
      e = expected_at(next_at, 1);
      if (e == null) fail($sformatf("the frame of crossing %0d after the clear took no slot", next_at));
      else if (!e.lost_flag) fail("the frame after the clear does not carry LOST in the model");
      else flagged++;
      if (model.frames_lost != lost) fail("a frame lost after the clear");
      wait_crossings(20);
      check_lost_registers("after the clear and the flagged frame");

      // A second clear with no frame lost since
      if (model.lost_pending) fail("a LOST flag waits before the second clear");
      lost_at  = release_from(model.xing + 9);
      clear_at = lost_at + 1 + round;
      next_at  = lost_at + FRAME_XINGS;
      schedule_write(clear_at, A_CMD, 16'h0008);
      wait_cycle(cycle_of(next_at, 3));
      e = expected_at(next_at, 1);
      if (e == null || model.frames_lost != lost)
        fail($sformatf("the frame of crossing %0d after the second clear took no slot", next_at));
      else if (e.lost_flag) fail("the frame after the second clear carries LOST in the model");
      else plain++;
      wait_crossings(20);
      check_lost_registers("after the second clear");
      check_stream_counters();
    end
    drain();
    final_reads();
    $display("FEATURE stream lost clear: %0d frames flagged after a clear, %0d unflagged after a second clear",
             flagged, plain);
    if (flagged != 3 || plain != 3) fail("a clear case was not reached");
  endtask

  // -------------------------------------------------------------------------
  // Frames of 4, 1, 1 and 1 crossings over and over, L1As in every crossing
  // at WIN_LEN 5 and L1_LATENCY 16
  // -------------------------------------------------------------------------
  task automatic test_stream_bcr_short();
    bit [15:0] windows[2] = '{16'h0005, 16'h0045};
    int        repeats = 64;
    int        wanted = 180;
    int        short_before;
    max_cycles = 800_000;
    hits.noise_ppm = 5000;
    hits.track_ppm = 10000;
    ready_mode = READY_ALWAYS;
    word_rate_check = 1;
    l1a_min_spacing = 1;
    l1a_mean = 1;
    fc_write(A_L1_LATENCY, 16'd16);
    foreach (windows[k]) begin
      longint last;
      fc_write(A_WINDOW, windows[k]);
      if (k == 0) stream_start(8);
      else begin
        fc_flush();
        fc_commit_now();
      end
      l1a_enable = 1;
      wait_crossings(40);

      // A full frame ends at last; BCRs released in the three crossings after it
      last = crossing_at(model.xing + 20, FRAME_XINGS - 1);
      short_before = stream_cov.count(ctc_stream_coverage::SHORT_1);
      for (int i = 0; i < repeats; i++)
        for (int j = 1; j <= 3; j++) schedule(last + 7 * i + j, FC_BCR);
      while (model.xing <= last + 7 * repeats + 40) wait_crossings(10);
      check_stream_counters();
      l1a_enable = 0;
      wait_crossings(60);
      $display("PATTERN window %04h: %0d frames of one crossing compared, %0d frames lost, %0d busy events",
               windows[k], stream_cov.count(ctc_stream_coverage::SHORT_1) - short_before, model.frames_lost,
               busy_events_seen);
      // A frame lost to a full pool is counted and not compared, so the
      // pattern runs a few more times than the frames it needs
      require(stream_cov.count(ctc_stream_coverage::SHORT_1) - short_before >= wanted,
              $sformatf("%0d frames of one crossing at window %04h", wanted, windows[k]));
    end
    drain();
    final_reads();
    if (model.orbit_err_cnt == 0) fail("no BCR at a wrong count");
    if (events_checked < 700) fail($sformatf("only %0d events compared", events_checked));
  endtask

  // -------------------------------------------------------------------------
  // A strobe at phase 2 of crossing r, which releases a stream request and
  // an L1A, while a trailer transfers in (r, 1) with every slot held
  // -------------------------------------------------------------------------
  // The stream decision falls to (r+1, 2), and the L1A's to (r+2, 9), since
  // the inserted crossing r+1 ends after 8 cycles. Even rounds hold a frame
  // at the head of the queue, odd rounds an event. From round 2 on a second
  // trailer transfers in (r+2, 5), in time only for the L1A's decision.
  task automatic test_stream_strobe_cut();
    int frame_took, l1a_took, l1a_busy, aims;
    max_cycles = 1_000_000;
    hits.noise_ppm = 5000;
    ready_mode = READY_ALWAYS;
    fc_write(A_L1_LATENCY, 16'd40);
    stream_start(8);
    hits.enable = 1;
    wait_crossings(100);
    for (int round = 0; round < 8; round++) begin
      longint   first, r, c, trailer;
      bit       head_frame;
      ctc_event e;
      head_frame = (round % 2 == 0);

      // Every slot held, trailers held back from (first-1, 0) on
      ready_mode = READY_ALWAYS;
      while (model.event_queue.size() > 0 || model.released.size() > 0) @(posedge vif.clk);
      first = release_from(model.xing + 4);
      if (!head_frame) schedule(first - 1, FC_L1A);
      for (int i = 1; i <= (head_frame ? 8 : 7); i++) schedule(first + i, FC_L1A);
      wait_cycle(cycle_of(first - 1, 0));
      if (model.event_queue.size() > 0) fail("a frame still expected when the trailers are held");
      aim_cycle  = -1;
      ready_mode = READY_TRAILER;
      while (model.free_slots(clock.cycle) > 0 || model.frames_held < 8) begin
        wait_crossings(1);
        if (model.xing > first + 60) begin
          fail("slots not all held");
          break;
        end
      end

      // The cut crossing
      r = release_from(model.xing + 10);
      c = cycle_of(r, 0);
      schedule(r, FC_L1A);
      // The frame's decision falls in (r+1, 0), which sees a trailer of
      // (r, 0) and misses one of (r, 1)
      trailer = c + ((round / 2) % 2 == 0 ? 1 : 0);
      strobe_extra_cycle = c + 2;
      aim_cycle = trailer;
      if (model.event_queue.size() == 0 || model.event_queue[0].frame != head_frame)
        fail("wrong request at the head of the queue");
      wait_cycle(c + 2);
      if (last_trailer_cycle != trailer) fail($sformatf("no trailer transfer in cycle %0d", trailer));
      if (round >= 4) aim_cycle = c + 15;
      wait_cycle(c + 20);
      if (round >= 4 && last_trailer_cycle == c + 15) aims++;
      e = expected_at(r, 1);
      if (e != null) frame_took++;
      e = expected_at(r, 0);
      if (e == null) fail($sformatf("no event of the L1A released in crossing %0d", r));
      else if (e.busy) l1a_busy++;
      else l1a_took++;
      $display("CUT round %0d at crossing %0d from cycle %0d, trailer in phase %0d: head %s, frame %s, L1A %s",
               round, r, c, trailer - c,
               head_frame ? "frame" : "event", expected_at(r, 1) != null ? "took a slot" : "lost",
               (e != null && !e.busy) ? "took a slot" : "busy");

      // Drain, and let the records around the cut leave in frames
      ready_mode = READY_ALWAYS;
      wait_crossings(80);
    end
    drain();
    final_reads();
    $display("FEATURE stream strobe cut: frame took the freed slot %0d times, L1A took one %0d times, busy %0d times, %0d second trailers aimed",
             frame_took, l1a_took, l1a_busy, aims);
    if (model.strobe_err_cnt == 0) fail("no strobe error stimulated");
    require(frame_took > 0, "a frame taking the slot freed in (r, 0)");
    require(l1a_took > 0, "an L1A of the cut crossing taking a slot");
    require(l1a_busy > 0, "a busy L1A of the cut crossing");
    require(aims > 0, "a second trailer in (r+2, 5)");
  endtask

  // -------------------------------------------------------------------------
  // Failover smoke: B a clean copy of A, a frame in every crossing, faults
  // on A, one dead stretch of A, L1As and writes
  // -------------------------------------------------------------------------
  task automatic test_failover_smoke();
    longint dead_from;
    max_cycles = 400_000;
    hits.noise_ppm = 5000;
    hits.track_ppm = 30000;
    b_enable = 1;
    frame_every_crossing = 1;
    l1a_enable = 1;
    l1a_mean = 20;
    wait_crossings(40);

    // Settings while both inputs are clean
    fc_write(A_L1A_DELAY, 16'd3);
    fc_write(A_WINDOW, 16'h0012);
    failover_config(1, 0, 12);
    fc_commit_now();
    check_failover_regs();
    if (model.cfg.at(model.xing).failover_limit() != 12) fail("FAILOVER_LIMIT 12 not committed");

    // Random faults on A, with B standing in
    link_miss_ppm[0] = 10000;
    link_sbe_ppm[0]  = 20000;
    link_dbe_ppm[0]  = 10000;
    link_tbe_ppm[0]  = 4000;
    wait_crossings(1500);
    check_failover_regs();

    // A dead for 40 crossings: B takes over and keeps the active input
    dead_from = g_now() + 2;
    link_window(0, dead_from, dead_from + 39, LINK_DEAD);
    wait_crossings(80);
    if (model.fo_active != 1) fail("input B not active after input A died");

    // Writes and a commit carried by B, then A stuck at 1 as the standby
    fc_write(A_SKEW_A, 16'd2);
    fc_write(A_L1A_DELAY, 16'd1);
    fc_flush();
    fc_commit_now();
    wait_crossings(1000);
    link_window(0, g_now() + 2, g_now() + 31, LINK_STUCK1);
    wait_crossings(400);
    check_failover_regs();

    drain();
    final_reads();
    check_failover_regs();
    require(model.fo_changes.size() > 0, "a change of the active input");
    require(model.fo_subst_xing.size() > 0, "a substitution");
    require(model.fo_mismatch_xing.size() > 0, "a mismatch");
    require(link_window_xings[0] >= 70, "both windows on input A");
    require(failover_reads_checked == 52, "every failover register read");
  endtask

  // -------------------------------------------------------------------------
  // Noise monitor smoke: intervals of one orbit, two noisy channels, room
  // for one automatic mask bit
  // -------------------------------------------------------------------------
  task automatic test_noise_smoke();
    int noisy[2];
    int listed[$];
    int first_masked, events_masked;
    longint release_end;
    ctc_noise_decision d;
    max_cycles = 24 * 35640;
    hits.colliding_only = 1;
    hits.noise_ppm = 3000;
    hits.track_ppm = 30000;
    hits.floor_ppm = 300;
    l1a_enable = 1;
    l1a_mean   = 40;
    noisy[0] = $urandom_range(0, 15);
    noisy[1] = $urandom_range(16, n_ch - 1);
    listed = '{noisy[0], noisy[1], (noisy[0] + 1) % n_ch, n_ch - 1};
    wait_crossings(40);

    // The commit cuts interval 0; interval 1 runs one orbit with the two
    // noisy channels
    noise_commit_at_wrap(3444, 3546, 0, 20, 1, 1);
    hits.add_noisy(noisy[0], g_now() + 4, 500_000);
    hits.add_noisy(noisy[1], g_now() + 4, 500_000);
    noise_check_status();
    noise_release();
    noise_check_settings();

    // Interval 1 decides: the lower channel gets the bit, the other is
    // flagged; the bit is applied one orbit later
    wait_interval_end();
    noise_check_status();
    noise_check_count_list(listed);
    wait_decision_applied();
    first_masked = events_checked;
    noise_check_regs();
    noise_check_counts();

    // The bank of interval 1 was held meanwhile; released, it takes the next
    noise_release(1);
    wait_interval_end();
    noise_check_status();
    noise_check_count_list(listed);

    // Software clears the bit; the channel is still noisy and the room is
    // back, so the next decision masks it again
    automask_clear(noisy[0] / 16, 16'd1 << (noisy[0] % 16));
    wait_interval_end();
    noise_check_automask();
    noise_check_status();

    // A release decoded in the last crossing of an interval frees the bank
    // for that interval
    while (crossings_to_boundary() < 40) wait_crossings(10);
    release_end = model.xing + 1 + crossings_to_boundary();
    schedule_write(release_end - 1, A_CMD, 16'd1 << CMD_BIT_NOISE_RELEASE);
    wait_interval_end();
    noise_check_status();
    hits.clear_noisy();
    events_masked = events_checked - first_masked;
    drain();
    final_reads();
    noise_check_regs();

    // The stimulus did what the test needs
    require(model.noise.intervals.size() >= 4, "four interval ends");
    require(model.noise.intervals[0].ended_by == NOISE_CUT_COMMIT, "interval 0 cut by the commit");
    require(model.noise.intervals[1].ended_by == NOISE_END_LENGTH, "interval 1 ended by its length");
    require(model.noise.decisions.size() >= 2, "two decisions");
    if (model.noise.decisions.size() > 0) begin
      d = model.noise.decisions[0];
      require(d.interval == 1 && d.masked.size() == 1 && d.masked[0] == noisy[0],
              "the first decision masks the lower noisy channel");
      require(d.flagged.size() == 1 && d.flagged[0] == noisy[1], "the first decision flags the other one");
      require(d.apply_xing >= 0, "the first decision applied");
    end
    require(model.noise.mask_cnt >= 2, "the channel masked twice");
    require(model.noise.intervals[model.noise.intervals.size() - 1].end_xing >= release_end &&
            cov.noise_count("release_at_end") > 0, "a release in the last crossing of an interval");
    require(events_masked > 0, "events compared while the channel was masked");
    require(noise_reads_checked >= 7 * 4 + n_ch, "noise registers read");
  endtask

  // -------------------------------------------------------------------------
  // Noise monitor update cycles: CMD.CLEAR and CMD.NOISE_RELEASE by I2C aimed
  // at the cycles in which the end effects, the flags and NOISE_MASK_CNT
  // are made
  // -------------------------------------------------------------------------
  task automatic test_noise_end_cycles();
    int noisy[2];
    int listed[$];
    longint e1, e2, e3, e4, e5;
    bit skip_kept, flags_kept, mask_kept, release_ignored, release_taken;
    max_cycles = 18 * 35640;
    hits.colliding_only = 1;
    hits.noise_ppm = 3000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    l1a_mean   = 40;
    noisy[0] = $urandom_range(0, 15);
    noisy[1] = $urandom_range(16, n_ch - 1);
    listed = '{noisy[0], noisy[1], n_ch - 1};
    wait_crossings(40);

    // The commit cuts interval 0 into the bank, which stays held; interval
    // 1 masks the lower channel and flags the other
    noise_commit_at_wrap(3444, 3546, 0, 20, 1, 1);
    hits.add_noisy(noisy[0], g_now() + 4, 500_000);
    hits.add_noisy(noisy[1], g_now() + 4, 500_000);
    noise_check_status();

    // E1: a clear completed in (E,0) + 7 acts in (E,0) + 8 and wipes the
    // skip of the held bank counted in (E,0) + 7
    e1 = next_boundary_cycle();
    $display("NOISE end cycles: E1 at cycle %0d", e1);
    i2c_command_at(16'd1 << CMD_BIT_CLEAR, e1 + 7);
    wait_crossings(2);
    skip_kept = model.noise.skip_cnt == 0;
    noise_check_status();

    // E2 applies the bit: a clear completed in (B,0) acts in (B,0) + 1 and
    // keeps NOISE_MASK_CNT
    e2 = next_boundary_cycle();
    i2c_command_at(16'd1 << CMD_BIT_CLEAR, e2);
    wait_crossings(2);
    mask_kept = model.noise.mask_cnt == 1;
    noise_check_status();
    noise_check_automask();

    // E3: a release in (E,0) + 6 is ignored while the bank takes E3
    e3 = next_boundary_cycle();
    if (e3 < clock.cycle + 2 * i2c.done_delay() + 2000) e3 += BCID_BINS * PHASES;
    i2c_command_at(16'd1 << CMD_BIT_NOISE_RELEASE, e3 - i2c.done_delay() - 1000);
    i2c_command_at(16'd1 << CMD_BIT_NOISE_RELEASE, e3 + 6);
    wait_crossings(2);
    release_ignored = model.noise.bank_valid;
    noise_check_status();
    noise_check_count_list(listed);

    // E4: a clear completed in (E,0) + 1,022 keeps the flag of the other
    // channel
    e4 = next_boundary_cycle();
    i2c_command_at(16'd1 << CMD_BIT_CLEAR, e4 + 1022);
    wait_crossings(2);
    flags_kept = model.noise.flag_cnt == 1 && model.noise.limit_hit;
    noise_check_status();
    noise_check_flagged();

    // E5: a release in (E,0) + 7 frees the bank it took
    e5 = next_boundary_cycle();
    if (e5 < clock.cycle + 2 * i2c.done_delay() + 2000) e5 += BCID_BINS * PHASES;
    i2c_command_at(16'd1 << CMD_BIT_NOISE_RELEASE, e5 - i2c.done_delay() - 1000);
    i2c_command_at(16'd1 << CMD_BIT_NOISE_RELEASE, e5 + 7);
    wait_crossings(2);
    release_taken = !model.noise.bank_valid &&
                    model.noise.bank_num == model.noise.intervals[model.noise.intervals.size() - 1].number;
    noise_check_status();
    noise_check_count_list(listed);
    hits.clear_noisy();
    drain();
    final_reads();
    noise_check_regs();

    require(skip_kept, "a CMD.CLEAR completed in (E,0) + 7 with the bank held");
    require(flags_kept, "a CMD.CLEAR completed in (E,0) + 1,022 of a decision with a flag");
    require(mask_kept, "a CMD.CLEAR completed in (B,0) of a boundary with a new bit");
    require(release_ignored, "a release in (E,0) + 6 while the bank takes E");
    require(release_taken, "a release in (E,0) + 7 after the bank took E");
  endtask

  `include "ctc_tests_r3.svh"
  `include "ctc_tests_strobe.svh"
  `include "ctc_tests_refuse.svh"
endclass
