// ===========================================================================
// ctc_tests_noise_corner.svh : noise monitor corner cases
// ===========================================================================
class ctc_tests_noise_corner extends ctc_tests_noise;

  localparam int QUIET_FIRST = 3444;
  localparam int QUIET_LAST  = 3546;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
    if (found) return;
    found = 1;
    case (name)
      "noise_threshold_edge": test_noise_threshold_edge();
      "noise_tp_window":      test_noise_tp_window();
      "noise_early":          test_noise_early();
      "noise_clear_meet":     test_noise_clear_meet();
      "noise_upset":          test_noise_upset();
      "noise_reset":          test_noise_reset();
      "noise_bcr":            test_noise_bcr();
      "noise_mask_pulse":     test_noise_mask_pulse();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // Helpers
  // =========================================================================
  // Generator bin of bin f of block crossing x
  function longint bin_of(longint x, int f);
    return longint'(BINS) * x + f + 4 * model.cycle0;
  endfunction

  // A pulse on channel c from bin f of block crossing x, before that
  // crossing is rendered
  function void pulse_at(int c, longint x, int f, int width);
    if (x < model.xing + 2) begin
      fail($sformatf("pulse of channel %0d for crossing %0d placed in crossing %0d, too late", c, x, model.xing));
      return;
    end
    hits.add_pulse(c, bin_of(x, f), width);
  endfunction

  // One edge per crossing from x on, in consecutive crossings
  function void edges_from(int c, longint x, int count);
    for (int i = 0; i < count; i++) pulse_at(c, x + i, 6 + 7 * (i % 4), 3);
  endfunction

  // First crossing at least `ahead` crossings on whose BCID is bcid, with
  // the counter running freely
  function longint xing_at_bcid(int bcid, int ahead = 4);
    longint x;
    x = model.xing + (bcid - model.bcid(model.xing) + BCID_BINS) % BCID_BINS;
    while (x < model.xing + ahead) x += BCID_BINS;
    return x;
  endfunction

  task automatic wait_xing(longint x);
    while (model.xing < x) @(posedge vif.clk);
  endtask

  // An L1A whose triggered crossing is t
  function void read_crossing(longint t);
    ctc_settings s;
    s = model.cfg.at(model.xing);
    schedule(t + s.l1_latency() - s.l1a_delay(), FC_L1A);
  endfunction

  // A straight track through the strip of channel c, each layer hit at bin
  // f of raw crossing x (channel offsets must be 0)
  function void track_at(int c, longint x, int f);
    int strip;
    strip = c % hits.n_strips;
    for (int l = 0; l < 4; l++) pulse_at(l * hits.n_strips + strip, x, f, 6);
  endfunction

  function void pick_channels(int count, output int picked[$]);
    int all[$];
    for (int c = 0; c < n_ch; c++) all.push_back(c);
    all.shuffle();
    picked.delete();
    for (int i = 0; i < count; i++) picked.push_back(all[i]);
  endfunction

  function bit holds(int list[$], int c);
    foreach (list[i]) if (list[i] == c) return 1;
    return 0;
  endfunction

  function longint port_cycle(longint x, int p);
    return model.cycle0 + PHASES * x + p;
  endfunction

  function ctc_noise_interval ended_at(longint e);
    foreach (model.noise.intervals[i]) if (model.noise.intervals[i].end_xing == e) return model.noise.intervals[i];
    return null;
  endfunction

  function ctc_noise_decision decided_at(longint e);
    foreach (model.noise.decisions[i]) if (model.noise.decisions[i].end_xing == e) return model.noise.decisions[i];
    return null;
  endfunction

  // The interval that ended at e, which the test needs
  function ctc_noise_interval need_interval(longint e, string what);
    ctc_noise_interval iv;
    iv = ended_at(e);
    if (iv == null) fail($sformatf("%s: the model ended no interval at crossing %0d", what, e));
    return iv;
  endfunction

  function ctc_noise_decision need_decision(longint e, string what);
    ctc_noise_decision d;
    d = decided_at(e);
    if (d == null) fail($sformatf("%s: the model made no decision for the interval ending at crossing %0d", what, e));
    return d;
  endfunction

  // The model's mask must follow the stimulus's intent
  function void expect_masked(int c, longint x, bit masked, string what);
    if (model.masked_at(c, x) != masked)
      fail($sformatf("%s: model has channel %0d %s in crossing %0d", what, c, masked ? "unmasked" : "masked", x));
  endfunction

  // Returns in the crossing after the boundary that applied decision d
  task automatic wait_applied(ctc_noise_decision d, string what);
    longint start;
    if (d == null) return;
    start = clock.cycle;
    while (d.apply_xing < 0) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 3 * BCID_BINS * PHASES) begin
        fail($sformatf("%s: decision of interval %0d not applied within 3 orbits", what, d.interval));
        return;
      end
    end
    wait_xing(d.apply_xing + 1);
  endtask

  function void expect_bin(string name);
    if (cov.noise_count(name) <= 0) fail($sformatf("noise cover point %s not reached", name));
  endfunction

  // A write of AUTO_MASK[c/16] with channel c's bit, by I2C, aimed to
  // complete in the given cycle. The master reports a write to the model
  // only after the acknowledge, up to 80 cycles after it completed, which
  // is too late when a boundary falls in between. The transaction is
  // therefore clocked here and reported at the SCL fall that completes it.
  task automatic clear_at_cycle(int c, longint target);
    bit [15:0] pointer, data;
    longint call, done;
    bit ack, ok, nack;
    pointer = A_AUTO_MASK + c / 16;
    data    = 16'(1 << (c % 16));
    call    = target - i2c.done_delay();
    if (clock.cycle >= call) begin
      fail($sformatf("clear of channel %0d aimed at cycle %0d asked for in cycle %0d, too late", c, target,
                     clock.cycle));
      return;
    end
    while (clock.cycle < call) @(negedge vif.clk);
    i2c.busy = 1;
    ok = 1;
    i2c.start();
    i2c.write_byte({i2c.address, 1'b0}, ack);
    ok &= ack;
    i2c.write_byte(pointer[15:8], ack);
    ok &= ack;
    i2c.write_byte(pointer[7:0], ack);
    ok &= ack;
    i2c.write_byte(data[15:8], ack);
    ok &= ack;
    for (int k = 7; k >= 0; k--) i2c.send_bit(data[k]);
    done = clock.cycle + 1 + I2C_DONE_CYCLES;
    if (ok) model.i2c_write(pointer, data, done, done);
    i2c.receive_bit(nack);
    ok &= !nack;
    i2c.stop();
    i2c.busy = 0;
    if (!ok) fail($sformatf("clear of channel %0d not acknowledged", c));
    if (done != target)
      fail($sformatf("clear of channel %0d completes in cycle %0d, aimed at %0d", c, done, target));
  endtask

  // Traffic only in colliding crossings, so that the gap holds the placed
  // pulses alone. Double and long pulses could carry an edge into the gap.
  task automatic gap_clean_traffic();
    hits.enable         = 1;
    hits.colliding_only = 1;
    hits.floor_ppm      = 0;
    hits.noise_ppm      = 5000;
    hits.track_ppm      = 20000;
    hits.double_pct     = 0;
    hits.long_pct       = 0;
    l1a_enable          = 1;
    l1a_mean            = 60;
  endtask

  task automatic no_hit_traffic();
    hits.noise_ppm = 0;
    hits.track_ppm = 0;
    hits.floor_ppm = 0;
  endtask

  // =========================================================================
  // A count one above the threshold by its last edge in the last quiet
  // crossing, and one that ends at the threshold
  // =========================================================================
  task automatic test_noise_threshold_edge();
    int threshold, noisy, level;
    int picked[$];
    longint s, e, last_quiet, apply;
    ctc_noise_interval iv;
    ctc_noise_decision d;
    max_cycles = 10 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = $urandom_range(4, 9);
    pick_channels(2, picked);
    noisy = picked[0];
    level = picked[1];
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 1, threshold, 1, 16);
    noise_release();

    // Interval of two orbits from the commit's BCR boundary
    s = model.noise.start_xing;
    if (model.bcid(s) != 0) fail($sformatf("interval starts at crossing %0d with BCID %0d", s, model.bcid(s)));
    e = s + 2 * BCID_BINS;
    last_quiet = e - 1 - (BCID_LAST - QUIET_LAST);
    $display("CORNER threshold_edge threshold %0d, channel %0d above it, channel %0d at it, interval %0d to %0d",
             threshold, noisy, level, s, e - 1);

    // Both: an edge in bin 0 of the first quiet crossing, two edges in one
    // word, edges in the second orbit, and one in the last quiet crossing.
    // The level channel also has edges just outside the window.
    pulse_at(noisy, s + QUIET_FIRST, 0, 2);
    pulse_at(noisy, s + 3500, 12, 1);
    pulse_at(noisy, s + 3500, 14, 1);
    edges_from(noisy, s + BCID_BINS + 3460, threshold - 3);
    pulse_at(noisy, last_quiet, 39, 2);

    pulse_at(level, s + QUIET_FIRST - 1, 38, 1);
    pulse_at(level, s + QUIET_FIRST, 0, 2);
    pulse_at(level, s + 3501, 20, 1);
    pulse_at(level, s + 3501, 22, 1);
    edges_from(level, s + BCID_BINS + 3470, threshold - 4);
    pulse_at(level, last_quiet, 37, 1);
    pulse_at(level, last_quiet + 1, 0, 2);

    // Hits and tracks through both channels around the apply boundary
    apply = e + BCID_BINS;
    for (int k = -1; k <= 1; k++) begin
      track_at(noisy, apply + k, 20);
      pulse_at(level, apply + k, 8, 4);
    end
    read_crossing(apply);

    wait_xing(e + 1);
    iv = need_interval(e, "threshold edge");
    if (iv != null) begin
      if (iv.ended_by != NOISE_END_LENGTH) fail($sformatf("interval ending at %0d ended by %0d", e, iv.ended_by));
      if (iv.counts[noisy] != threshold + 1 || iv.counts[level] != threshold)
        fail($sformatf("case not reached: model counts %0d and %0d, threshold %0d", iv.counts[noisy],
                       iv.counts[level], threshold));
    end
    noise_check_count_list('{noisy, level});

    // Flags and the waiting bit are final from (E,0)+1024
    while (clock.cycle < port_cycle(e, 0) + 1100) @(posedge vif.clk);
    d = need_decision(e, "threshold edge");
    if (d != null) begin
      if (!holds(d.masked, noisy)) fail($sformatf("model decision does not mask channel %0d", noisy));
      if (holds(d.noisy, level)) fail($sformatf("model finds channel %0d noisy at the threshold", level));
    end
    noise_check_status();
    noise_check_automask();
    wait_xing(apply + 2);
    if (d != null && d.apply_xing != apply)
      fail($sformatf("model applies the decision at crossing %0d, the first boundary 1,024 cycles after (E,0) is %0d",
                     d.apply_xing, apply));
    expect_masked(noisy, apply - 1, 0, "threshold edge");
    expect_masked(noisy, apply, 1, "threshold edge");
    expect_masked(level, apply, 0, "threshold edge");
    noise_check_regs();
    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // Test pulses at the largest delay and width against the quiet rule
  // =========================================================================
  // Counts of the bank against the model, and the model's counts against
  // the placed edges: only the listed channels count, one edge each
  task automatic tp_window_case(string what, int counted[$]);
    ctc_noise_interval iv;
    longint e;
    wait_interval_end();
    e = model.xing - 1;
    iv = need_interval(e, what);
    if (iv != null) begin
      if (!iv.bank_taken) fail($sformatf("%s: the bank did not take the interval", what));
      for (int c = 0; c < n_ch; c++)
        if (iv.counts[c] != (holds(counted, c) ? 1 : 0))
          fail($sformatf("%s: model counts %0d edges on channel %0d", what, iv.counts[c], c));
    end
    noise_check_counts();
    noise_check_status();
  endtask

  // A fresh interval whose end the bank will take
  task automatic fresh_interval();
    wait_interval_end();
    noise_release();
  endtask

  task automatic test_noise_tp_window();
    int far_first, skew, skipped;
    longint gap, r;
    int counted[$];
    max_cycles = 22 * BCID_BINS * PHASES;
    gap_clean_traffic();
    hits.enable = 0;

    // Board 1 returns the strobe 320 bins (199.7 ns) after it, the latest
    // return the margin must hold
    far_first = 16;
    for (int c = far_first; c < far_first + 16; c++) hits.cable[c] = 320 - hits.shift - hits.drift[1];

    // Pulses as late and wide as the registers allow, and a burst of 53
    // pulses two crossings apart, busy for 115 crossings
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, {5'd0, 3'd7, 2'd0, 6'd39});
    fc_write(A_TP_WIDTH, 16'd63);
    fc_write(A_TP_BOARD_MASK, 16'((1 << n_boards) - 1));
    fc_write(A_CAL_COUNT, 16'd53);
    fc_write(A_CAL_SPACING, 16'd2);
    noise_config(QUIET_FIRST, QUIET_LAST, 0, 100, 0, 16);
    drift_enable(3470, 1, 10, 0);
    for (int b = 0; b < n_boards; b++)
      if (model.drift.gap_coarse[b] != 7 || model.drift.gap_fine[b] != 39 || model.drift.gap_width != 63)
        fail($sformatf("gap settings of board %0d not latched at the largest delay and width", b));
    hits.enable = 1;
    skew = model.cfg.at(model.xing).cmd_delay(CMD_TP);

    // Gap pulse in G and a TP in r, each with edges in its first busy
    // crossing, the last crossing of its margin and the first one after it
    fresh_interval();
    gap = xing_at_bcid(3470);
    r   = xing_at_bcid(3500);
    schedule(r - skew, FC_TP);
    pulse_at(far_first + 0, gap, 39, 2);
    pulse_at(far_first + 1, gap + 1, 0, 2);
    pulse_at(far_first + 2, gap + 18, 39, 1);
    pulse_at(far_first + 3, gap + 19, 0, 2);
    pulse_at(far_first + 4, r, 39, 2);
    pulse_at(far_first + 5, r + 1, 0, 2);
    pulse_at(far_first + 6, r + 18, 39, 1);
    pulse_at(far_first + 7, r + 19, 0, 2);
    counted = '{far_first + 0, far_first + 3, far_first + 4, far_first + 7};
    wait_xing(r + 20);
    if (model.drift.gap_busy_until != gap + 10) fail($sformatf("no gap pulse fired in crossing %0d", gap));
    if (model.tp_busy_from != r) fail($sformatf("TP not released in crossing %0d", r));
    tp_window_case("gap pulse and TP", counted);

    // A burst over the whole window; the gap pulse is skipped
    fresh_interval();
    r = xing_at_bcid(3436);
    schedule(r - skew, FC_CAL);
    skipped = model.drift.skipped_busy;
    pulse_at(far_first + 8, r + QUIET_FIRST - 3436, 0, 2);
    wait_xing(r + 120);
    if (model.tp_busy_from != r || model.tp_busy_until != r + 10 + 52 * 2)
      fail($sformatf("calibration burst not released in crossing %0d", r));
    if (model.drift.skipped_busy == skipped) fail("gap pulse not skipped during the burst");
    counted.delete();
    tp_window_case("burst over the window", counted);

    // A burst from before the window to inside it, with edges at the end of
    // its margin
    fresh_interval();
    r = xing_at_bcid(3380);
    schedule(r - skew, FC_CAL);
    pulse_at(far_first + 9, r + 122, 39, 1);
    pulse_at(far_first + 10, r + 123, 0, 2);
    wait_xing(r + 130);
    if (model.tp_busy_until != r + 114) fail($sformatf("calibration burst not released in crossing %0d", r));
    counted = '{far_first + 10};
    tp_window_case("burst ending in the window", counted);

    drift_disable();
    drain();
    final_reads();
    noise_check_regs();
    if (tp_words_checked == 0) fail("no test-pulse sample was compared");
  endtask

  // =========================================================================
  // Early channels: hits of the next orbit's first bunches before the end
  // of the orbit, and the clamp of NOISE_LAST
  // =========================================================================
  task automatic early_case(string what, int early[$], int probe_counted, int probes[$]);
    longint w;
    ctc_noise_interval iv;
    int strips[$];
    fresh_interval();

    // Probes on channels at coarse 15, fine 39 and PHASE 39: an edge in
    // bin 5 or later of a crossing is assigned 17 crossings on
    w = xing_at_bcid(0, 10);
    pulse_at(probe_counted, w - 18, 39, 1);
    pulse_at(probes[0], w - 17, 5, 3);
    pulse_at(probes[1], w - 17, 30, 2);
    pulse_at(probes[2], w - 1, 20, 3);
    pulse_at(probes[3], w - 10, 2, 2);
    pulse_at(probes[3], w - 10, 10, 2);

    // Tracks of the next orbit's first four bunches through the early board
    wait_xing(w - 60);
    for (int j = 0; j < 4; j++) strips.push_back($urandom_range(0, hits.n_strips - 1));
    for (int j = 0; j < 4; j++) hits.add_straight_track(xing_to_g(w + j) - k0, strips[j], 4'hF);
    read_crossing(w + 1);
    wait_xing(w + 1);
    iv = need_interval(w, what);
    if (iv != null) begin
      if (iv.counts[probe_counted] != 1)
        fail($sformatf("%s: model counts %0d edges in the last quiet crossing", what, iv.counts[probe_counted]));
      foreach (probes[i])
        if (iv.counts[probes[i]] != 0)
          fail($sformatf("%s: model counts %0d edges after the last quiet crossing on channel %0d", what,
                         iv.counts[probes[i]], probes[i]));
      foreach (early[i])
        if (iv.counts[early[i]] != 0)
          fail($sformatf("%s: model counts %0d edges on early channel %0d", what, iv.counts[early[i]], early[i]));
    end
    noise_check_count_list(early);
    noise_check_count_list('{probe_counted});
    noise_check_count_list(probes);
    noise_check_status();
  endtask

  task automatic test_noise_early();
    int early[$], probes[$];
    int probe_counted;
    max_cycles = 16 * BCID_BINS * PHASES;
    k0 = 16;
    gap_clean_traffic();
    hits.track_ppm = 40000;
    hits.enable = 0;

    // Board 2 early: COARSE_OFF 15 on half of it, 11 to 14 on the rest
    for (int c = 32; c < 48; c++) begin
      make_early(c, k0, (c < 40) ? 15 : $urandom_range(11, 14));
      early.push_back(c);
    end
    calibrate(k0);
    probe_counted = 48;
    for (int c = 48; c < 53; c++) fc_write(A_CH_CFG + c, {4'd0, 4'd15, 2'd0, 6'd39});
    probes = '{49, 50, 51, 52};
    fc_write(A_PHASE, 16'd39);
    noise_config(QUIET_FIRST, QUIET_LAST, 0, 100, 0, 16);
    fc_commit_now();
    foreach (early[i])
      if (model_coarse(early[i]) < 11) fail($sformatf("early channel %0d has COARSE_OFF %0d", early[i],
                                                      model_coarse(early[i])));
    hits.enable = 1;
    early_case("NOISE_LAST 3546", early, probe_counted, probes);

    // NOISE_LAST written above 3546 by fast command and by I2C, clamped
    fc_write(A_NOISE_LAST, 16'd3563);
    fc_flush();
    i2c_write(A_NOISE_LAST, '{16'h0FFF});
    noise_check_settings();
    i2c_check(A_RANGE_ERR_CNT, 1);
    commit_at_wrap();
    if ((model.cfg.at(model.xing).get(A_NOISE_LAST) & 16'hFFF) > QUIET_LAST)
      fail($sformatf("model holds NOISE_LAST %0d", model.cfg.at(model.xing).get(A_NOISE_LAST)));
    noise_check_settings();
    early_case("NOISE_LAST clamped", early, probe_counted, probes);

    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // Software clears meeting new masks and boundaries
  // =========================================================================
  task automatic test_noise_clear_meet();
    int threshold;
    int picked[$];
    int meet_i2c, meet_fc, late_fc, after_b, at_b;
    longint e1, b1, b2, b3, b4, b5;
    max_cycles = 16 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = $urandom_range(3, 6);
    pick_channels(5, picked);
    meet_i2c = picked[0];
    meet_fc  = picked[1];
    late_fc  = picked[2];
    after_b  = picked[3];
    at_b     = picked[4];
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 0, threshold, 1, 16);

    // Five channels noisy in one interval, all masked at b1
    wait_interval_end();
    foreach (picked[i]) edges_from(picked[i], xing_at_bcid(3450 + 5 * i), threshold + 2);
    e1 = xing_at_bcid(0, 1);
    b1 = e1 + BCID_BINS;
    b2 = b1 + BCID_BINS;
    b3 = b2 + BCID_BINS;
    b4 = b3 + BCID_BINS;
    b5 = b4 + BCID_BINS;
    $display("CORNER clear_meet channels %0d %0d %0d %0d %0d, boundaries %0d %0d %0d %0d %0d %0d", meet_i2c,
             meet_fc, late_fc, after_b, at_b, e1, b1, b2, b3, b4, b5);

    // Fast-command clears decoded in b1-8 (acts at b1 with the new bit)
    // and in b1 (completes in (b1,3), acts at b2)
    fc_flush();
    schedule_write(b1 - 8, A_AUTO_MASK + meet_fc / 16, 16'(1 << (meet_fc % 16)));
    schedule_write(b1, A_AUTO_MASK + late_fc / 16, 16'(1 << (late_fc % 16)));

    // Readout around each boundary; long pulses over b2 and b5 on the
    // channels cleared there
    for (int k = -1; k <= 0; k++) begin
      pulse_at(meet_i2c, b1 + k, 10, 4);
      pulse_at(meet_fc, b1 + k, 16, 4);
      pulse_at(late_fc, b1 + k, 22, 4);
    end
    read_crossing(b1);
    pulse_at(late_fc, b2 - 1, 20, 50);
    read_crossing(b2);
    pulse_at(after_b, b4 - 1, 12, 4);
    pulse_at(after_b, b4, 12, 4);
    read_crossing(b4);
    pulse_at(at_b, b5 - 1, 30, 30);
    pulse_at(after_b, b5 - 1, 6, 50);
    read_crossing(b5);
    wait_xing(e1 + 2);
    expect_masked(meet_i2c, e1, 0, "clear meet");

    // I2C clear completing in (b1,0): acts at b1, with the new bit
    clear_at_cycle(meet_i2c, port_cycle(b1, 0));
    wait_xing(b1 + 2);
    expect_masked(meet_i2c, b1, 1, "I2C clear and new bit at one boundary");
    expect_masked(meet_fc, b1, 1, "fast-command clear and new bit at one boundary");
    expect_masked(late_fc, b1, 1, "fast-command clear after (b1,0)");
    expect_bin("clear_and_set");

    // Each read gets an orbit of its own, because a four-word read takes
    // half an orbit and the status read most of one. AUTO_MASK does not
    // change at b3, so its read there holds the mask that b4 keeps.
    noise_check_automask();
    wait_xing(b2 + 2);
    expect_masked(late_fc, b2, 0, "fast-command clear decoded in b1");
    noise_check_status();
    wait_xing(b3 + 2);
    noise_check_automask();

    // I2C clear completing in (b4,0)+1: acts at b5
    clear_at_cycle(after_b, port_cycle(b4, 0) + 1);
    wait_xing(b4 + 2);
    expect_masked(after_b, b4, 1, "I2C clear in (b4,0)+1");

    // CMD.CLEAR with that clear waiting leaves AUTO_MASK and the clear alone
    i2c_command(16'h0008);
    noise_check_automask();

    // I2C clear completing in (b5,0), in the middle of a pulse
    clear_at_cycle(at_b, port_cycle(b5, 0));
    wait_xing(b5 + 2);
    expect_masked(after_b, b5, 0, "I2C clear in (b4,0)+1 after CMD.CLEAR");
    expect_masked(at_b, b5, 0, "I2C clear in (b5,0)");
    expect_masked(meet_i2c, b5, 1, "clear met by a new bit");
    expect_bin("unmask_mid_pulse");
    noise_check_regs();
    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // Single upsets of the AUTO_MASK copies while masks are in force
  // =========================================================================
  // One flip in AUTO_MASK copy A, B or C (0 to 2), landing in the cycle
  // after the call. The copies must agree before it, the flip must show in
  // its copy alone, and one rising edge later all three must agree again:
  // on the old value, or on the new one when the flip lands in the load
  // cycle of a boundary that changes the mask.
  task automatic automask_flip(int copy, int position, bit load_cycle, string what);
    string name[3] = '{"A", "B", "C"};
    vif.am_flip_copy    = copy;
    vif.am_flip_bit     = position;
    vif.am_flip_request = 1'b1;
    wait (vif.am_flip_request === 1'b0);
    model.cfg.scrub_cnt++;
    for (int k = 0; k < 3; k++) begin
      bit [255:0] flipped;
      flipped = vif.am_before[k];
      if (k == copy) flipped[position] = ~flipped[position];
      if (vif.am_before[k] !== vif.am_before[0])
        fail($sformatf("%s: AUTO_MASK copy %s %h differs from copy A %h before the flip", what, name[k],
                       vif.am_before[k], vif.am_before[0]));
      if (vif.am_landed[k] !== flipped)
        fail($sformatf("%s: flip of copy %s bit %0d, copy %s reads %h, expected %h", what, name[copy], position,
                       name[k], vif.am_landed[k], flipped));
      if (vif.am_repaired[k] !== vif.am_repaired[0])
        fail($sformatf("%s: AUTO_MASK copy %s %h differs from copy A %h a cycle after the flip", what, name[k],
                       vif.am_repaired[k], vif.am_repaired[0]));
      if (!load_cycle && vif.am_repaired[k] !== vif.am_before[k])
        fail($sformatf("%s: AUTO_MASK copy %s reads %h a cycle after the flip, expected %h", what, name[k],
                       vif.am_repaired[k], vif.am_before[k]));
    end
    if (load_cycle && vif.am_repaired[0] !== 256'(model.noise.auto_mask))
      fail($sformatf("%s: AUTO_MASK copies read %h after the load, the model's mask %h", what, vif.am_repaired[0],
                     256'(model.noise.auto_mask)));
    $display("CORNER noise_upset %s: copy %s bit %0d", what, name[copy], position);
  endtask

  // The copies against the model's mask, away from a boundary
  function void copies_match_model(string what);
    bit [255:0] expected;
    expected = 256'(model.noise.auto_mask);
    if (vif.am_before[0] !== expected)
      fail($sformatf("%s: AUTO_MASK copy A %h before the flip, the model's mask %h", what, vif.am_before[0],
                     expected));
  endfunction

  task automatic test_noise_upset();
    int threshold;
    int picked[$];
    int masked[$], spare[$];
    longint e, b;
    max_cycles = 14 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = $urandom_range(3, 6);
    pick_channels(8, picked);
    for (int i = 0; i < 4; i++) masked.push_back(picked[i]);
    for (int i = 4; i < 8; i++) spare.push_back(picked[i]);
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 0, threshold, 1, 16);

    // Four channels masked, then noisy in every crossing, so that any mask
    // bit lost shows in the trigger map and the events
    wait_interval_end();
    foreach (masked[i]) edges_from(masked[i], xing_at_bcid(3450 + 6 * i), threshold + 2);
    wait_interval_end();
    wait_decision_applied();
    foreach (masked[i]) begin
      expect_masked(masked[i], model.xing, 1, "masks before the upsets");
      hits.add_noisy(masked[i], g_now() + 4, 200000);
    end
    noise_check_automask();

    // Flips far from a boundary in each copy: a set bit of a masked
    // channel and a clear bit of an unmasked one
    for (int i = 0; i < 6; i++) begin
      int position;
      position = (i % 2 == 0) ? masked[i / 2] : spare[i / 2];
      wait_crossings($urandom_range(40, 300));
      while (crossings_to_boundary() < 20 || model.bcid(model.xing) < 10) @(posedge vif.clk);
      automask_flip(i % 3, position, 0, "mid-orbit");
      copies_match_model("mid-orbit");
      wait_crossings(2);
    end
    i2c_check(A_SCRUB_CNT, 1);
    noise_check_automask();

    // A boundary that clears one masked channel and masks a spare one,
    // with flips in (B,0), in the load cycle (B,0)+1 on the bit it clears,
    // and in (B,0)+2 on the bit it sets
    wait_interval_end();
    edges_from(spare[0], xing_at_bcid(3450), threshold + 2);
    hits.stop_noisy(masked[0], g_now() + 3000);
    automask_clear(masked[0] / 16, 16'(1 << (masked[0] % 16)));
    e = xing_at_bcid(0, 1);
    b = e + BCID_BINS;
    wait_xing(e + 2);
    wait_cycle_exact(port_cycle(b, 0) - 1);
    automask_flip(1, masked[1], 0, "in (B,0)");
    automask_flip(0, masked[0], 1, "in the load cycle (B,0)+1");
    automask_flip(2, spare[0], 0, "in (B,0)+2");
    wait_xing(b + 2);
    expect_masked(masked[0], b, 0, "clear at the boundary of the upsets");
    expect_masked(spare[0], b, 1, "new bit at the boundary of the upsets");
    i2c_check(A_SCRUB_CNT, 1);
    noise_check_regs();
    foreach (masked[i]) hits.stop_noisy(masked[i], g_now() + 2);
    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // Reset in mid-interval and with a decision waiting
  // =========================================================================
  // The first access after reset: every word reads the model's value,
  // which must be the reset value
  task automatic first_read(bit [15:0] pointer, int count, bit [15:0] reset_value[$], string what);
    bit [15:0] data[$];
    bit ok;
    i2c.read(pointer, count, data, ok);
    if (!ok) begin
      fail($sformatf("%s: read of %04h after reset not acknowledged", what, pointer));
      return;
    end
    foreach (data[i]) begin
      bit [15:0] expected;
      void'(model.read_register(pointer + i, expected));
      if (expected != reset_value[i])
        fail($sformatf("%s: model register %04h is %04h after reset", what, pointer + i, expected));
      if (data[i] !== expected)
        fail($sformatf("%s: register %04h read %04h in the first access after reset, expected %04h", what,
                       pointer + i, data[i], expected));
      else noise_reads_checked++;
    end
  endtask

  task automatic test_noise_reset();
    int threshold;
    int picked[$];
    int before_reset, after_reset, waiting_ch;
    longint e, w, x0;
    ctc_noise_interval iv;
    max_cycles = 24 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = 3;
    pick_channels(6, picked);

    // Four noisy channels under a limit of two: two masked, two flagged,
    // the bank held, and a clear waiting
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 0, threshold, 1, 2);
    noise_release();
    wait_interval_end();
    for (int i = 0; i < 4; i++) edges_from(picked[i], xing_at_bcid(3450 + 6 * i), threshold + 2);
    wait_interval_end();
    wait_decision_applied();
    if (model.noise.limit_hit != 1 || model.noise.flag_cnt != 2 || model.noise.mask_cnt != 2)
      fail("case not reached: two masks and two flags before the reset");
    if (!model.noise.bank_valid) fail("case not reached: bank held before the reset");
    noise_check_regs();
    begin
      int masked_ch;
      masked_ch = -1;
      foreach (picked[i]) if (i < 4 && model.noise.auto_mask[picked[i]]) masked_ch = picked[i];
      if (masked_ch >= 0) automask_clear(masked_ch / 16, 16'(1 << (masked_ch % 16)));
    end

    // Edges building a count, then reset inside the window
    before_reset = picked[4];
    x0 = xing_at_bcid(3450);
    edges_from(before_reset, x0, 3);
    wait_xing(x0 + 30);
    if (model.noise.count[before_reset] == 0) fail("case not reached: no count before the reset");
    if (model.noise.pending_clear == 0) fail("case not reached: no clear waiting at the reset");
    reset_here();
    first_read(A_NOISE_STATUS, 7, '{0, 0, 0, 0, 0, 0, 0}, "reset in mid-interval");
    if (model.noise.pending_clear != 0) fail("model keeps a waiting clear over reset");

    // Interval 0 from crossing 0 under the reset settings, ended by a
    // commit at the first wrap, so the bank takes it cut
    after_reset = picked[5];
    wait_xing(4);
    edges_from(after_reset, QUIET_FIRST + 10, 2);
    edges_from(before_reset, QUIET_FIRST + 20, 1);
    noise_commit_at_wrap(QUIET_FIRST, QUIET_LAST, 0, threshold, 1, 2);
    iv = need_interval(BCID_BINS, "first interval after reset");
    if (iv != null) begin
      if (iv.number != 0 || iv.start_xing != 0) fail($sformatf("model's first interval is %0d from crossing %0d",
                                                               iv.number, iv.start_xing));
      if (iv.counts[before_reset] != 1 || iv.counts[after_reset] != 2)
        fail($sformatf("model counts %0d and %0d in the first interval", iv.counts[before_reset],
                       iv.counts[after_reset]));
    end
    noise_check_regs();
    noise_check_count_list('{before_reset, after_reset});
    noise_release();

    // A decision waiting for its boundary when reset comes
    waiting_ch = picked[0];
    wait_interval_end();
    edges_from(waiting_ch, xing_at_bcid(3460), threshold + 3);
    e = xing_at_bcid(0, 1);
    wait_xing(e + 1);
    while (clock.cycle < port_cycle(e, 0) + 1100) @(posedge vif.clk);
    if (model.noise.waiting == null) fail("case not reached: no decision waiting");
    noise_check_status();
    wait_xing(e + 300);
    reset_here();
    first_read(A_AUTO_MASK, n_boards, '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, "reset with a decision waiting");

    // Never applied: the channel's hits around the first boundary stay
    w = BCID_BINS;
    for (int k = -1; k <= 1; k++) pulse_at(waiting_ch, w + k, 14, 4);
    read_crossing(w);
    noise_check_regs();
    wait_xing(w + 2);
    expect_masked(waiting_ch, w, 0, "decision dropped by reset");
    noise_check_regs();
    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // BCR at a wrong count, and a boundary within 1,024 cycles of the last
  // =========================================================================
  task automatic test_noise_bcr();
    int threshold, skew;
    int picked[$];
    int old_gap, new_gap, early_cut, in_cut, after_cut;
    longint s, m, e, b, r;
    ctc_noise_interval iv;
    ctc_noise_decision d;
    max_cycles = 20 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = $urandom_range(3, 6);
    pick_channels(5, picked);
    old_gap   = picked[0];
    new_gap   = picked[1];
    early_cut = picked[2];
    in_cut    = picked[3];
    after_cut = picked[4];
    skew = model.cfg.at(model.xing).cmd_delay(CMD_BCR);

    // Two-orbit intervals. A BCR about 1,000 crossings after S makes a
    // boundary m that counts, so the interval ends one orbit after m.
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 1, threshold, 1, 16);
    noise_release();
    s = model.noise.start_xing;
    r = s + 1000 + $urandom_range(0, 200);
    m = r + 1;
    e = m + BCID_BINS;
    schedule(r - skew, FC_BCR);
    edges_from(old_gap, s + QUIET_FIRST, threshold + 2);
    edges_from(new_gap, m + QUIET_FIRST + 4, threshold + 1);
    wait_xing(m + 1);
    if (model.bcid(m) != 0) fail($sformatf("no boundary after the BCR in crossing %0d", r));
    noise_check_status();
    wait_xing(e + 1);
    iv = need_interval(e, "BCR at a wrong count");
    if (iv != null) begin
      if (iv.start_xing != s || iv.ended_by != NOISE_END_LENGTH)
        fail($sformatf("model's interval ending at %0d started at %0d, ended by %0d", e, iv.start_xing, iv.ended_by));
      if (iv.counts[old_gap] != 0 || iv.counts[new_gap] != threshold + 1)
        fail($sformatf("model counts %0d where the gap was and %0d where it moved", iv.counts[old_gap],
                       iv.counts[new_gap]));
    end

    // The status is read while the decision waits and the held bank after
    // it, so the bank read ends after the decision's boundary
    d = need_decision(e, "BCR at a wrong count");
    while (clock.cycle < port_cycle(e, 0) + 1100) @(posedge vif.clk);
    if (d != null && model.noise.waiting != d) fail("case not reached: the decision is not waiting");
    noise_check_status();
    noise_check_count_list('{old_gap, new_gap});
    noise_release();
    wait_applied(d, "BCR at a wrong count");
    expect_masked(new_gap, e + BCID_BINS, 1, "BCR at a wrong count");
    expect_masked(old_gap, e + BCID_BINS, 0, "BCR at a wrong count");
    noise_check_automask();

    // One-orbit intervals with every crossing up to 3546 quiet and no
    // traffic hits
    no_hit_traffic();
    noise_commit_now(0, QUIET_LAST, 0, threshold, 1, 16);
    noise_release();
    wait_interval_end();
    edges_from(early_cut, xing_at_bcid(200), threshold + 2);
    e = xing_at_bcid(0, 1);

    // A BCR makes a boundary m 50 crossings (500 cycles) after e, with the
    // decision of the interval ending at e waiting: the interval from e to
    // m is cut, and the decision applies at b, an orbit after m
    r = e + 49;
    m = r + 1;
    b = m + BCID_BINS;
    schedule(r - skew, FC_BCR);
    schedule_write(e + 20, A_CMD, 16'h0010);
    edges_from(in_cut, e + 5, threshold + 4);
    edges_from(after_cut, m + 300, threshold + 1);
    for (int k = -1; k <= 1; k++) begin
      pulse_at(early_cut, m + k, 10, 4);
      pulse_at(early_cut, b + k, 10, 4);
    end
    read_crossing(m);
    read_crossing(b);
    wait_xing(m + 1);
    iv = need_interval(m, "boundary 500 cycles on");
    if (iv != null && iv.ended_by != NOISE_CUT_WAITING)
      fail($sformatf("model's interval ending at %0d ended by %0d, not cut", m, iv.ended_by));
    if (iv != null && !iv.bank_taken) fail("case not reached: the bank did not take the cut interval");
    noise_check_status();
    noise_check_count_list('{early_cut, in_cut, after_cut});
    wait_xing(b + 2);
    d = need_decision(e, "boundary 500 cycles on");
    if (d != null && d.apply_xing != b) fail($sformatf("model applies the decision at %0d, not at %0d", d.apply_xing, b));
    expect_masked(early_cut, m, 0, "decision at the short boundary");
    expect_masked(early_cut, b, 1, "decision after the short boundary");
    if (decided_at(m) != null) fail("model decides for the cut interval");
    wait_xing(b + BCID_BINS + 2);
    expect_masked(after_cut, b + BCID_BINS, 1, "interval ending where the waiting decision applies");
    expect_masked(in_cut, b + BCID_BINS, 0, "cut interval");
    expect_bin("cut_waiting");
    noise_check_regs();
    drain();
    final_reads();
    noise_check_regs();
  endtask

  // =========================================================================
  // Masks starting at B in the middle of pulses, seen in the readout
  // =========================================================================
  task automatic test_noise_mask_pulse();
    int threshold, strip, control;
    int masked[4];
    longint e, b;
    ctc_noise_decision d;
    max_cycles = 10 * BCID_BINS * PHASES;
    gap_clean_traffic();
    threshold = $urandom_range(3, 6);
    strip = $urandom_range(0, hits.n_strips - 2);
    for (int l = 0; l < 4; l++) masked[l] = l * hits.n_strips + strip;
    control = hits.n_strips + strip + 1;
    fc_write(A_DEAD_TIME, 16'($urandom_range(0, 20)));
    noise_commit_now(QUIET_FIRST, QUIET_LAST, 0, threshold, 1, 16);

    // One channel of each layer on one strip noisy in one interval
    wait_interval_end();
    for (int l = 0; l < 4; l++) edges_from(masked[l], xing_at_bcid(3450 + 8 * l), threshold + 1 + l);
    e = xing_at_bcid(0, 1);
    b = e + BCID_BINS;

    // Pulses high at the end of crossing b-1, which the mask cuts at bin 0
    // of b, and a neighbour that keeps its whole pulse
    pulse_at(masked[0], b - 1, 15, 65);
    pulse_at(masked[1], b - 1, 39, 30);
    pulse_at(masked[2], b - 1, 0, 45);
    pulse_at(masked[3], b - 2, 20, 100);
    pulse_at(control, b - 1, 15, 65);
    for (int l = 0; l < 4; l++) pulse_at(masked[l], b + 1, 12, 4);
    read_crossing(b - 1);
    read_crossing(b);
    read_crossing(b + 1);
    wait_xing(e + 1);
    noise_check_status();
    wait_decision_applied();
    d = need_decision(e, "mask in the middle of a pulse");
    foreach (masked[l]) begin
      if (d != null && !holds(d.masked, masked[l])) fail($sformatf("model decision does not mask channel %0d", masked[l]));
      expect_masked(masked[l], b - 1, 0, "mask in the middle of a pulse");
      expect_masked(masked[l], b, 1, "mask in the middle of a pulse");
    end
    expect_bin("mask_mid_pulse");
    noise_check_regs();
    drain();
    final_reads();
    noise_check_regs();
  endtask

endclass
