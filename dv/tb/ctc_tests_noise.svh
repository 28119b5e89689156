// ===========================================================================
// ctc_tests_noise.svh : noise monitor and automatic mask tests
// ===========================================================================
class ctc_tests_noise extends ctc_tests_failover;

  localparam int NOISE_GUARD  = 8;
  localparam int NOISE_DELAY  = 1024;
  localparam int HIT_REACH    = 17;

  // -------------------------------------------------------------------------
  // Monitors of the noise tests
  // -------------------------------------------------------------------------
  bit     monitor_on;
  longint monitor_cycle;
  longint monitor_last_xing;

  // Decisions checked against the rules of the specification
  bit     decision_rule_done[longint];
  bit     decision_apply_done[longint];
  int     decisions_ruled;
  int     decisions_applied;
  int     most_masked;

  // Test-pulse edges at the channel inputs and the generator's busy windows
  bit     tp_last_bit[16];
  int     tp_edge_ch[$];
  longint tp_edge_g[$];
  longint busy_from[$];
  longint busy_until[$];

  // Readout words of watched channels, by assigned crossing
  bit     watched[int];
  int     readout_state;
  int     readout_hits_left;
  int     readout_map_left;
  int     readout_bcid;
  int     readout_map_word;
  int     seen_ch[$];
  longint seen_xing[$];
  int     words_scanned;

  // BCID of every crossing since the monitors started
  int     bcid_seen[longint];

  // Noisy channels made by the test
  int     noisy_ch[$];
  longint noisy_from[$];

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
    if (found) return;
    found = 1;
    case (name)
      "noise_target":  test_noise_target();
      "noise_main":    test_noise_main();
      "noise_limit":   test_noise_limit();
      "noise_commits": test_noise_commits();
      "noise_release": test_noise_release();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // Helpers
  // =========================================================================
  function int setting_at(longint x, bit [15:0] address);
    return int'(model.cfg.at(x).get(address));
  endfunction

  function int noise_limit_now();
    return setting_at(model.xing, A_NOISE_LIMIT);
  endfunction

  // The model keeps the BCIDs of the last 1,100 crossings only
  function int bcid_at(longint x);
    if (bcid_seen.exists(x)) return bcid_seen[x];
    if (x > model.xing - 1000) return model.bcid(x);
    fail($sformatf("BCID of crossing %0d not recorded", x));
    return -1;
  endfunction

  function void print_intervals(int count);
    int n;
    n = model.noise.intervals.size();
    for (int i = (n > count) ? n - count : 0; i < n; i++) begin
      ctc_noise_interval iv;
      iv = model.noise.intervals[i];
      $display("NOISE INTERVAL %0d: crossings %0d to %0d, %0d boundaries, %s, bank %0d, decided %0d", iv.number,
               iv.start_xing, iv.end_xing - 1, iv.boundaries, end_name(iv.ended_by), iv.bank_taken, iv.decided);
    end
  endfunction

  function longint cycle_of(longint x);
    return model.cycle0 + PHASES * x;
  endfunction

  function ctc_noise_interval interval_ending(longint e);
    foreach (model.noise.intervals[i])
      if (model.noise.intervals[i].end_xing == e) return model.noise.intervals[i];
    return null;
  endfunction

  function ctc_noise_interval last_interval();
    int n;
    n = model.noise.intervals.size();
    return (n == 0) ? null : model.noise.intervals[n - 1];
  endfunction

  function ctc_noise_decision decision_of(longint e);
    foreach (model.noise.decisions[i])
      if (model.noise.decisions[i].end_xing == e) return model.noise.decisions[i];
    return null;
  endfunction

  function int find_index(int list[$], int value);
    foreach (list[i]) if (list[i] == value) return i;
    return -1;
  endfunction

  function bit listed(int list[$], int value);
    return find_index(list, value) >= 0;
  endfunction

  function bit same_list(int a[$], int b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function string channel_list(int channels[$]);
    string s;
    s = "";
    foreach (channels[i]) s = {s, (i == 0) ? "" : " ", $sformatf("%0d", channels[i])};
    return (s == "") ? "none" : s;
  endfunction

  function string end_name(int how);
    case (how)
      NOISE_END_LENGTH:  return "length";
      NOISE_CUT_COMMIT:  return "cut by commit";
      NOISE_CUT_WAITING: return "cut, decision waiting";
      default:           return "?";
    endcase
  endfunction

  function void noisy_start(int c, longint first_g, int ppm);
    hits.add_noisy(c, first_g, ppm);
    noisy_ch.push_back(c);
    noisy_from.push_back(first_g);
    watched[c] = 1;
  endfunction

  // A register read must not hold the bank while the test waits for one
  task automatic release_checked(bit by_i2c);
    noise_release(by_i2c);
    wait_crossings(2);
  endtask

  // -------------------------------------------------------------------------
  // Decision rules: noisy channels above the threshold and not yet masked,
  // ascending, the first up to the room masked and the others flagged
  // -------------------------------------------------------------------------
  function void check_decision_rule(ctc_noise_decision d);
    ctc_noise_interval iv;
    bit [MAX_CH-1:0] prior;
    int threshold, limit, room, noisy;
    int want_masked[$], want_flagged[$];
    iv = interval_ending(d.end_xing);
    if (iv == null) begin
      fail($sformatf("decision of crossing %0d has no interval in the log", d.end_xing));
      return;
    end
    threshold = setting_at(iv.start_xing, A_NOISE_THRESHOLD);
    limit     = setting_at(iv.start_xing, A_NOISE_LIMIT);
    if (iv.ended_by != NOISE_END_LENGTH || !iv.decided || setting_at(iv.start_xing, A_NOISE_AUTOMASK) == 0)
      fail($sformatf("interval %0d (%s, automask %0d) made a decision", iv.number, end_name(iv.ended_by),
                     setting_at(iv.start_xing, A_NOISE_AUTOMASK)));
    prior = model.auto_mask_at(d.end_xing);
    room = limit - $countones(prior);
    if (room < 0) room = 0;
    noisy = 0;
    for (int c = 0; c < n_ch; c++) begin
      if (iv.counts[c] <= threshold) continue;
      noisy++;
      if (prior[c]) continue;
      if (want_masked.size() < room) want_masked.push_back(c);
      else want_flagged.push_back(c);
    end
    if (d.room != room || !same_list(d.masked, want_masked) || !same_list(d.flagged, want_flagged) ||
        d.noisy.size() != noisy)
      fail($sformatf("decision of interval %0d: room %0d, masked %s, flagged %s; the rules give room %0d, masked %s, flagged %s",
                     iv.number, d.room, channel_list(d.masked), channel_list(d.flagged), room,
                     channel_list(want_masked), channel_list(want_flagged)));
    decisions_ruled++;
    $display("NOISE DECISION interval %0d ended at crossing %0d: room %0d, noisy %0d, masked %s, flagged %s",
             iv.number, d.end_xing, room, noisy, channel_list(d.masked), channel_list(d.flagged));
  endfunction

  // The new bits appear exactly at the first boundary 1,024 cycles or more
  // after the interval end, and the limit holds there
  function void check_decision_apply(ctc_noise_decision d);
    bit [MAX_CH-1:0] prior, later;
    ctc_noise_interval iv;
    int limit;
    if (bcid_at(d.apply_xing) != 0)
      fail($sformatf("decision of crossing %0d applied at crossing %0d, not a boundary", d.end_xing, d.apply_xing));
    if (d.apply_cycle - d.end_cycle < NOISE_DELAY)
      fail($sformatf("decision of crossing %0d applied %0d cycles after the interval end", d.end_xing,
                     d.apply_cycle - d.end_cycle));
    for (longint x = d.end_xing + 1; x < d.apply_xing; x++)
      if (bcid_at(x) == 0 && cycle_of(x) >= d.end_cycle + NOISE_DELAY)
        fail($sformatf("decision of crossing %0d skipped the boundary at crossing %0d", d.end_xing, x));
    prior = model.auto_mask_at(d.apply_xing - 1);
    later  = model.auto_mask_at(d.apply_xing);
    foreach (d.masked[i])
      if (prior[d.masked[i]] || !later[d.masked[i]])
        fail($sformatf("channel %0d of the decision of crossing %0d: AUTO_MASK %0d before and %0d from boundary %0d",
                       d.masked[i], d.end_xing, prior[d.masked[i]], later[d.masked[i]], d.apply_xing));
    iv = interval_ending(d.end_xing);
    limit = (iv == null) ? 0 : setting_at(iv.start_xing, A_NOISE_LIMIT);
    if (d.masked.size() > 0 && $countones(later) > limit)
      fail($sformatf("%0d AUTO_MASK bits after boundary %0d, limit %0d", $countones(later), d.apply_xing, limit));
    if ($countones(later) > most_masked) most_masked = $countones(later);
    decisions_applied++;
  endfunction

  // -------------------------------------------------------------------------
  // Monitors, sampled at every rising edge
  // -------------------------------------------------------------------------
  task automatic start_monitors();
    monitor_on = 1;
    monitor_last_xing = -1;
    foreach (tp_last_bit[b]) tp_last_bit[b] = 0;
    @(negedge vif.clk);
    monitor_cycle = clock.cycle;
    fork
      while (monitor_on) begin
        // The outputs are sampled at the edge, as the environment's own
        // monitors do, so the cycle is counted here
        @(posedge vif.clk);
        monitor_cycle++;
        if (vif.rst_n !== 1'b1) continue;
        watch_tp(monitor_cycle);
        watch_readout();
        if (model.running && model.xing != monitor_last_xing) begin
          monitor_last_xing = model.xing;
          bcid_seen[model.xing] = model.bcid(model.xing);
          watch_decisions();
        end
      end
    join_none
  endtask

  function void watch_decisions();
    foreach (model.noise.decisions[i]) begin
      ctc_noise_decision d;
      d = model.noise.decisions[i];
      if (!decision_rule_done.exists(d.end_xing) && model.xing >= d.end_xing + 2) begin
        decision_rule_done[d.end_xing] = 1;
        check_decision_rule(d);
      end
      if (!decision_apply_done.exists(d.end_xing) && d.apply_xing >= 0 && model.xing >= d.apply_xing + 1) begin
        decision_apply_done[d.end_xing] = 1;
        check_decision_apply(d);
      end
    end
  endfunction

  // Rising strobe edges of each board reach its channels through their
  // own delays. The generator's busy windows are taken from the model.
  function void watch_tp(longint n);
    if ((vif.tp_samples & tp_mask()) == 0) begin
      foreach (tp_last_bit[b]) tp_last_bit[b] = 0;
    end else for (int b = 0; b < n_boards; b++) begin
      bit [3:0] w;
      w = vif.tp_samples[4 * b +: 4];
      if ($isunknown(w)) continue;
      for (int j = 0; j < 4; j++) begin
        if (w[j] && !tp_last_bit[b])
          for (int c = 16 * b; c < 16 * b + 16; c++) begin
            tp_edge_ch.push_back(c);
            tp_edge_g.push_back((4 * n + j + hits.delay(c)) / BINS);
          end
        tp_last_bit[b] = w[j];
      end
    end
    if (model.tp_busy_from >= 0) begin
      int k;
      k = busy_from.size();
      if (k > 0 && busy_from[k - 1] == model.tp_busy_from) busy_until[k - 1] = model.tp_busy_until;
      else begin
        busy_from.push_back(model.tp_busy_from);
        busy_until.push_back(model.tp_busy_until);
      end
    end
  endfunction

  // Hit and map words of the readout, with the crossing of their block
  function void watch_readout();
    bit [31:0] w;
    if (vif.data_valid !== 1'b1 || vif.data_ready !== 1'b1) return;
    w = vif.data;
    words_scanned++;
    case (readout_state)
      0: readout_state = 1;
      1: readout_state = 2;
      2: begin
        if (w[31:28] == 4'hC) begin
          readout_bcid = int'(w[11:0]);
          readout_hits_left = w[23] ? 0 : ((w[20:12] > 32) ? 32 : int'(w[20:12]));
          readout_map_left  = (w[22] && !w[23]) ? n_ch / 32 : 0;
          readout_map_word  = 0;
          if (readout_hits_left > 0) readout_state = 3;
          else if (readout_map_left > 0) readout_state = 4;
        end
      end
      3: begin
        if (watched.exists(int'(w[23:16]))) seen_hit(int'(w[23:16]));
        readout_hits_left--;
        if (readout_hits_left == 0) readout_state = (readout_map_left > 0) ? 4 : 2;
      end
      default: begin
        for (int i = 0; i < 32; i++)
          if (w[i] && watched.exists(32 * readout_map_word + i)) seen_hit(32 * readout_map_word + i);
        readout_map_word++;
        readout_map_left--;
        if (readout_map_left == 0) readout_state = 2;
      end
    endcase
    if (vif.data_last === 1'b1) readout_state = 0;
  endfunction

  // The block's latest crossing with the block's BCID, which an event
  // reaches well within an orbit. A hit of crossing A has its leading edge
  // in one of the crossings A-17 to A, so one of them must be unmasked.
  function void seen_hit(int c);
    for (longint x = model.xing; x >= 0 && x > model.xing - ORBIT; x--)
      if (bcid_at(x) == readout_bcid) begin
        bit open;
        seen_ch.push_back(c);
        seen_xing.push_back(x);
        open = 0;
        for (longint r = x - HIT_REACH; r <= x; r++) if (!model.masked_at(c, r)) open = 1;
        if (!open) fail($sformatf("hit of channel %0d in crossing %0d read out, the channel masked from crossing %0d on",
                                  c, x, x - HIT_REACH));
        return;
      end
    fail($sformatf("hit of channel %0d with BCID %0d in no crossing of the last orbit", c, readout_bcid));
  endfunction

  task automatic stop_monitors();
    monitor_on = 0;
    @(posedge vif.clk);
    watch_decisions();
    foreach (model.noise.decisions[i]) begin
      ctc_noise_decision d;
      d = model.noise.decisions[i];
      if (!decision_rule_done.exists(d.end_xing) && model.xing >= d.end_xing + 2)
        fail($sformatf("decision of the interval ending at crossing %0d was never checked", d.end_xing));
      if (d.apply_xing >= 0 && model.xing >= d.apply_xing + 1 && !decision_apply_done.exists(d.end_xing))
        fail($sformatf("decision of the interval ending at crossing %0d applied at %0d, never checked", d.end_xing,
                       d.apply_xing));
    end
  endtask

  // -------------------------------------------------------------------------
  // After the mask, no hit whose leading edge came in crossing B or later
  // may reach the readout. Such a hit is assigned at most 17 crossings
  // after its raw crossing.
  // -------------------------------------------------------------------------
  function void scan_masked_hits(int c, longint b, string what, output int prior, output int later);
    prior = 0;
    later = 0;
    foreach (seen_ch[i]) begin
      if (seen_ch[i] != c) continue;
      if (seen_xing[i] < b) prior++;
      else if (seen_xing[i] >= b + HIT_REACH) begin
        later++;
        if (later <= 3)
          fail($sformatf("%s: hit of channel %0d in crossing %0d read out after its mask at boundary %0d", what, c,
                         seen_xing[i], b));
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Test-pulse edges in crossings of the quiet BCIDs: inside a busy window,
  // in the eight crossings after it, or unguarded (which would be counted)
  // -------------------------------------------------------------------------
  function void tp_edge_report(int first, int last, output int in_busy, output int in_margin,
                               output int unguarded);
    int w;
    in_busy = 0;
    in_margin = 0;
    unguarded = 0;
    w = 0;
    foreach (tp_edge_ch[i]) begin
      longint x;
      int bcid;
      bit found;
      x = g_to_xing(tp_edge_g[i]);
      if (x > model.xing) continue;
      bcid = bcid_at(x);
      if (bcid < first || bcid > last) continue;
      found = 0;
      for (int k = 0; k < busy_from.size(); k++) begin
        if (x >= busy_from[k] && x <= busy_until[k]) begin
          in_busy++;
          found = 1;
          break;
        end
        if (x > busy_until[k] && x <= busy_until[k] + NOISE_GUARD) begin
          in_margin++;
          found = 1;
          break;
        end
      end
      if (!found) begin
        unguarded++;
        if (unguarded <= 3)
          fail($sformatf("test-pulse edge of channel %0d in crossing %0d (BCID %0d) outside every busy window and margin",
                         tp_edge_ch[i], x, bcid));
      end
    end
  endfunction

  function void noise_summary();
    $display("NOISE SUMMARY %s intervals=%0d decisions=%0d ruled=%0d applied=%0d mask_cnt=%0d flag_cnt=%0d cut=%0d skip=%0d quiet crossings=%0d most AUTO_MASK bits=%0d noise reads=%0d",
             test_name, model.noise.intervals.size(), model.noise.decisions.size(), decisions_ruled,
             decisions_applied, model.noise.mask_cnt, model.noise.flag_cnt, model.noise.cut_cnt,
             model.noise.skip_cnt, model.noise.quiet_xings, most_masked, noise_reads_checked);
  endfunction

  // =========================================================================
  // Target: noisy channels masked in time under physics and test pulses
  // =========================================================================
  // One CAL burst per orbit in the quiet BCIDs, clear of the gap pulse
  bit cal_stop;

  task automatic cal_bursts();
    cal_stop = 0;
    fork
      while (!cal_stop) begin
        wait_bcid(3400);
        if (!cal_stop) schedule(model.xing + 50, FC_CAL);
      end
    join_none
  endtask

  task automatic test_noise_target();
    int threshold, period, limit, floor_ppm, noisy_ppm, orbits, noisy_count;
    int early[$], early_coarse[$], list[$], quiet_masked, late_masks, scan_before, scan_after;
    int in_busy, in_margin, unguarded, full_reads, list_reads;
    bit [15:0] cal_delay;
    longint t_start, end_g;
    threshold   = 3;
    period      = 1;
    limit       = 16;
    floor_ppm   = 200;
    orbits      = 22;
    noisy_count = 10;
    max_cycles  = longint'(orbits + 16) * ORBIT * PHASES;
    k0 = 16;
    track_xing = 20;
    track_target = 20;
    hits.enable = 0;
    hits.colliding_only = 1;
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    hits.floor_ppm = floor_ppm;

    // Early channels at COARSE_OFF 13 to 15, two of them at 15. The last
    // one is also made noisy.
    while (early.size() < n_boards / 2) begin
      int c;
      c = $urandom_range(0, n_ch - 1);
      if (listed(early, c)) continue;
      early.push_back(c);
      early_coarse.push_back((early.size() <= 2) ? 15 : $urandom_range(13, 15));
    end
    foreach (early[i]) make_early(early[i], k0, early_coarse[i]);
    calibrate(k0);

    // Gap pulses that hold the calibration, then CAL delays late enough for
    // the last pulse of a burst to arrive after its busy window
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, drift_gap_delay(k0, track_xing, track_target));
    fc_write(A_TP_BOARD_MASK, 16'((32'd1 << n_boards) - 1));
    fc_write(A_TP_WIDTH, 16'd8);
    noise_config(3444, 3546, period, threshold, 1, limit);
    drift_enable(track_gap_bcid, 1, track_xing, track_target, 2, 1, 4);
    cal_delay = {5'd0, 3'd7, 2'd0, 6'($urandom_range(20, 39))};
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, cal_delay);
    fc_write(A_CAL_COUNT, 16'd3);
    fc_write(A_CAL_SPACING, 16'd12);
    fc_flush();
    fc_commit_now();
    foreach (early[i])
      if (model_coarse(early[i]) != early_coarse[i])
        fail($sformatf("early channel %0d has COARSE_OFF %0d, %0d wanted", early[i], model_coarse(early[i]),
                       early_coarse[i]));
    $display("NOISE TARGET settings: period %0d (%0d orbits), threshold %0d, limit %0d, floor %0d ppm, early channels %s at COARSE_OFF %s, CAL delay %04h",
             period, 1 << period, threshold, limit, floor_ppm, channel_list(early), channel_list(early_coarse),
             cal_delay);

    // Noisy channels at ten times the threshold rate of the quiet crossings
    // that the gap pulse and the CAL burst leave, 41 of 103 per orbit, each
    // starting at a random crossing of the first eleven orbits
    noisy_ppm = 10 * 1_000_000 * threshold / (41 << period);
    if (noisy_ppm > 1_000_000) noisy_ppm = 1_000_000;
    t_start = clock.cycle;
    end_g = g_now() + longint'(orbits) * ORBIT;
    while (noisy_ch.size() < noisy_count) begin
      int c;
      c = (noisy_ch.size() == 0) ? early[early.size() - 1] : $urandom_range(0, n_ch - 1);
      if (listed(noisy_ch, c) || (noisy_ch.size() > 0 && listed(early, c))) continue;
      noisy_start(c, g_now() + $urandom_range(200, 11 * ORBIT), noisy_ppm);
    end
    for (int i = 0; i < noisy_ch.size(); i++)
      $display("NOISE TARGET channel %0d noisy at %0d ppm from crossing %0d", noisy_ch[i], noisy_ppm,
               g_to_xing(noisy_from[i]));
    start_monitors();
    cal_bursts();
    hits.enable = 1;
    l1a_enable = 1;
    bcr_enable = 1;

    // Bank reads: the noisy and early channels with the first two boards,
    // and the whole bank once
    for (int c = 0; c < 32; c++) list.push_back(c);
    foreach (noisy_ch[i]) if (!listed(list, noisy_ch[i])) list.push_back(noisy_ch[i]);
    foreach (early[i]) if (!listed(list, early[i])) list.push_back(early[i]);
    list.sort();
    full_reads = 0;
    list_reads = 0;
    while (g_now() < end_g) begin
      wait_interval_end(1);
      if (model.noise.bank_valid) begin
        if (full_reads == 0 && g_now() > end_g - 14 * ORBIT) begin
          noise_check_counts();
          full_reads++;
        end else begin
          noise_check_count_list(list);
          list_reads++;
        end
        noise_check_status();
        release_checked(list_reads % 2);
      end
      noise_check_automask();
    end
    if (full_reads == 0) fail("the whole bank was never read");
    cal_stop = 1;
    wait_interval_end(1);
    noise_check_regs();
    drain();

    // Every noisy channel masked at the boundary of its first noisy interval
    late_masks = 0;
    scan_before = 0;
    scan_after = 0;
    foreach (noisy_ch[i]) begin
      int c, prior, later;
      ctc_noise_interval first_noisy;
      ctc_noise_decision d;
      c = noisy_ch[i];
      first_noisy = null;
      foreach (model.noise.intervals[k])
        if (first_noisy == null && model.noise.intervals[k].counts[c] >
            setting_at(model.noise.intervals[k].start_xing, A_NOISE_THRESHOLD))
          first_noisy = model.noise.intervals[k];
      if (first_noisy == null) begin
        fail($sformatf("noisy channel %0d never exceeded the threshold", c));
        continue;
      end
      d = decision_of(first_noisy.end_xing);
      if (d == null || !listed(d.masked, c) || d.apply_xing < 0) begin
        fail($sformatf("noisy channel %0d: interval %0d (%s) exceeded the threshold with %0d but did not mask it",
                       c, first_noisy.number, end_name(first_noisy.ended_by), first_noisy.counts[c]));
        continue;
      end
      scan_masked_hits(c, d.apply_xing, "target", prior, later);
      scan_before += prior;
      scan_after += later;
      $display("NOISE TARGET MASK channel %0d: noisy from crossing %0d, interval %0d ended at crossing %0d with count %0d, masked at boundary %0d, %0d crossings after the noise began, %0d hits read out before the mask and %0d after",
               c, g_to_xing(noisy_from[i]), first_noisy.number, first_noisy.end_xing, first_noisy.counts[c],
               d.apply_xing, d.apply_xing - g_to_xing(noisy_from[i]), prior, later);
      if (d.apply_xing - g_to_xing(noisy_from[i]) > longint'(3 << period) * ORBIT) late_masks++;
    end

    // No quiet channel masked or flagged, early ones included
    quiet_masked = 0;
    for (int c = 0; c < n_ch; c++) begin
      if (listed(noisy_ch, c)) continue;
      if (model.noise.auto_mask[c] || model.noise.flagged[c]) begin
        quiet_masked++;
        fail($sformatf("quiet channel %0d%s masked or flagged", c, listed(early, c) ? " (early)" : ""));
      end
    end

    // Test-pulse edges fell where a wrong busy rule would count them
    tp_edge_report(3444, 3546, in_busy, in_margin, unguarded);
    if (in_busy == 0) fail("no test-pulse edge fell in a busy window of the quiet BCIDs");
    if (in_margin == 0) fail("no test-pulse edge fell in the eight crossings after a busy window");
    if (scan_before == 0) fail("no hit of a noisy channel was read out before its mask");
    if (late_masks > 0) fail($sformatf("%0d channels masked more than three intervals after their noise began", late_masks));
    if (model.drift.fired == 0) fail("no gap pulse fired");
    if (model.tp_fired == 0) fail("no CAL burst fired");
    $display("NOISE TARGET boards=%0d noisy=%0d masked=%0d quiet masked or flagged=%0d most AUTO_MASK bits=%0d limit=%0d bank reads=%0d whole=%0d",
             n_boards, noisy_ch.size(), $countones(model.noise.auto_mask), quiet_masked, most_masked, limit,
             list_reads + full_reads, full_reads);
    $display("NOISE TARGET test-pulse edges in quiet BCIDs: %0d in busy windows, %0d in the margin, %0d unguarded; noisy hits read out before the mask %0d, after %0d; gap pulses %0d, pulses and bursts %0d; %0d cycles",
             in_busy, in_margin, unguarded, scan_before, scan_after, model.drift.fired, model.tp_fired,
             clock.cycle - t_start);
    stop_monitors();
    noise_summary();
    final_reads();
  endtask

  // =========================================================================
  // Random settings, noisy channels, reads, releases and clears
  // =========================================================================
  task automatic random_noise_settings(output int first, output int last, output int period,
                                       output int threshold, output bit automask, output int limit);
    first = $urandom_range(3444, 3500);
    last  = $urandom_range(first, 3546);
    if ($urandom_range(0, 7) == 0) last = first - 1;
    if ($urandom_range(0, 7) == 0) last = 3563;
    period    = $urandom_range(0, 1);
    threshold = $urandom_range(2, 30);
    automask  = ($urandom_range(0, 3) != 0);
    limit     = $urandom_range(1, 8);
  endtask

  // CMD.CLEAR with the noisy channels paused. At their rates the pending
  // queues drop hits in most crossings, and the model takes the clear at
  // the crossing level, so a drop counted in the cycles of the clear's
  // crossing could go to either side of it.
  int main_noisy_ch[$];
  int main_noisy_ppm[$];

  task automatic paused_clear();
    wait_bcid(100);
    foreach (main_noisy_ch[i]) hits.stop_noisy(main_noisy_ch[i], g_now());
    wait_crossings(30);
    i2c_command(16'h0008);
    foreach (main_noisy_ch[i]) hits.add_noisy(main_noisy_ch[i], g_now() + 2, main_noisy_ppm[i]);
  endtask

  task automatic test_noise_main();
    int first, last, period, threshold, limit, phases, clears, releases, cmd_clears;
    bit automask, streaming;
    if (!this.randomize()) fail("knob randomization failed");
    phases = 6;
    max_cycles = longint'(phases * 8 + 12) * ORBIT * PHASES;
    hits.enable = 0;
    calibrate(k0);
    apply_knobs();
    fc_flush();
    fc_commit_now();
    hits.enable = 1;
    hits.noise_ppm = 10000;
    hits.track_ppm = 20000;
    hits.floor_ppm = 300;
    l1a_enable = 1;
    bcr_enable = 1;
    start_monitors();
    streaming = 0;
    clears = 0;
    releases = 0;
    cmd_clears = 0;

    for (int phase = 0; phase < phases; phase++) begin
      random_noise_settings(first, last, period, threshold, automask, limit);
      if ($urandom_range(0, 1)) noise_commit_now(first, last, period, threshold, automask, limit);
      else noise_commit_at_wrap(first, last, period, threshold, automask, limit);
      $display("NOISE MAIN phase %0d: window %0d to %0d, period %0d, threshold %0d, automask %0d, limit %0d, streaming %0d",
               phase, first, last, period, threshold, automask, limit, streaming);
      noise_check_settings();

      // Streaming in the middle phases, a CMD.CLEAR in every third
      if (phase == 2 || phase == 4) begin
        if (streaming) stream_stop();
        else stream_start($urandom_range(4, 16));
        streaming = !streaming;
      end
      if (phase % 3 == 1) begin
        paused_clear();
        cmd_clears++;
      end
      if (phase == phases - 1)
        for (int w = 0; w < n_boards; w++)
          if (model.noise.auto_mask[16 * w +: 16] != 0) begin
            automask_clear(w, model.noise.auto_mask[16 * w +: 16], w % 2 == 0);
            clears++;
          end

      // Noisy channels above and below the threshold rate, some stopped
      for (int k = 0; k < 2; k++) begin
        int c, ppm;
        c = $urandom_range(0, n_ch - 1);
        ppm = ($urandom_range(0, 2) == 0) ? 2000 : $urandom_range(100_000, 1_000_000);
        hits.add_noisy(c, g_now() + $urandom_range(10, ORBIT), ppm);
        main_noisy_ch.push_back(c);
        main_noisy_ppm.push_back(ppm);
        watched[c] = 1;
      end
      if (phase % 3 == 2) begin
        hits.clear_noisy();
        main_noisy_ch.delete();
        main_noisy_ppm.delete();
      end

      for (int step = 0; step < 2; step++) begin
        wait_interval_end(1);
        if (model.noise.bank_valid && $urandom_range(0, 2) != 0) begin
          int channels[$];
          int from;
          from = $urandom_range(0, n_ch - 8);
          for (int c = from; c < from + 8; c++) channels.push_back(c);
          noise_check_count_list(channels);
          release_checked($urandom_range(0, 1));
          releases++;
        end
        case ($urandom_range(0, 4))
          0: begin
            noise_check_status();
            noise_check_flagged();
          end
          1: begin
            int w;
            bit [15:0] bits;
            w = $urandom_range(0, n_boards - 1);
            bits = model.noise.auto_mask[16 * w +: 16];
            if (bits == 0) bits = 16'($urandom);
            else bits = bits & 16'($urandom);
            automask_clear(w, bits, $urandom_range(0, 1));
            clears++;
          end
          2: begin
            paused_clear();
            cmd_clears++;
          end
          3: noise_check_automask();
          default: release_checked(1);
        endcase
      end
      noise_check_regs();
    end
    if (streaming) stream_stop();
    drain();
    noise_check_regs();
    noise_check_counts();
    if (model.noise.decisions.size() == 0) fail("no decision was made");
    begin
      int masks;
      masks = 0;
      foreach (model.noise.decisions[i]) masks += model.noise.decisions[i].masked.size();
      if (masks == 0) fail("no decision masked a channel");
    end
    if (frames_checked == 0) fail("no frame was streamed");
    $display("FEATURE noise_main phases=%0d releases=%0d automask clears=%0d CMD.CLEAR=%0d frames=%0d events=%0d",
             phases, releases, clears, cmd_clears, frames_checked, events_checked);
    stop_monitors();
    noise_summary();
    final_reads();
  endtask

  // =========================================================================
  // Noisy channels beyond NOISE_MASK_LIMIT
  // =========================================================================
  // The test keeps its own mask and flag sets from the channels it made
  // noisy and compares the model's decisions with them
  function void expect_decision(ctc_noise_decision d, int noisy[$], ref bit [MAX_CH-1:0] masked,
                                ref bit [MAX_CH-1:0] flagged, input int limit, string what);
    int want_masked[$], want_flagged[$], room;
    room = limit - $countones(masked);
    if (room < 0) room = 0;
    noisy.sort();
    foreach (noisy[i]) begin
      if (masked[noisy[i]]) continue;
      if (want_masked.size() < room) want_masked.push_back(noisy[i]);
      else want_flagged.push_back(noisy[i]);
    end
    $display("NOISE LIMIT %s: interval ended at crossing %0d, room %0d, masked %s, flagged %s (expected %s and %s)",
             what, d.end_xing, d.room, channel_list(d.masked), channel_list(d.flagged), channel_list(want_masked),
             channel_list(want_flagged));
    if (!same_list(d.masked, want_masked) || !same_list(d.flagged, want_flagged))
      fail($sformatf("%s: decision differs from the test's expectation", what));
    foreach (want_masked[i]) masked[want_masked[i]] = 1;
    foreach (want_flagged[i]) flagged[want_flagged[i]] = 1;
  endfunction

  task automatic wait_decision(string what, output ctc_noise_decision d);
    int n;
    n = model.noise.decisions.size();
    wait_interval_end(1);
    d = null;
    if (model.noise.decisions.size() != n + 1) begin
      fail($sformatf("%s: %0d decisions at the interval end", what, model.noise.decisions.size() - n));
      return;
    end
    d = model.noise.decisions[n];
  endtask

  // The lowest masked channels made quiet and cleared, right after an
  // interval end, so that they count nothing in the next one
  task automatic quiet_and_clear(int count, ref int noisy[$], ref bit [MAX_CH-1:0] masked);
    for (int i = 0; i < count; i++) begin
      int c;
      c = -1;
      for (int k = 0; k < n_ch; k++) if (masked[k] && c < 0) c = k;
      if (c < 0) begin
        fail("no masked channel to clear");
        return;
      end
      hits.stop_noisy(c, g_now());
      automask_clear(c / 16, 16'(1) << (c % 16), i % 2 == 0);
      masked[c] = 0;
      if (listed(noisy, c)) noisy.delete(find_index(noisy, c));
    end
  endtask

  // The flags of a decision count 1,023 cycles after its interval end
  task automatic settled_flags(output int value);
    ctc_noise_interval iv;
    iv = last_interval();
    while (iv != null && clock.cycle < iv.end_cycle + NOISE_DELAY + 10) @(posedge vif.clk);
    value = model.noise.flag_cnt;
  endtask

  task automatic test_noise_limit();
    int noisy[$], limit, threshold, flags_before, flags_now;
    bit [MAX_CH-1:0] masked, flagged;
    ctc_noise_decision d;
    max_cycles = 30 * ORBIT * PHASES;
    hits.noise_ppm = 5000;
    hits.track_ppm = 20000;
    hits.floor_ppm = 200;
    l1a_enable = 1;
    bcr_enable = 1;
    limit = 3;
    threshold = 10;
    masked = '0;
    flagged = '0;
    start_monitors();
    noise_commit_now(3444, 3546, 0, threshold, 1, limit);

    // Eight channels noisy from one interval on, drawn in random order
    while (noisy.size() < 8) begin
      int c;
      c = $urandom_range(0, n_ch - 1);
      if (!listed(noisy, c)) noisy.push_back(c);
    end
    wait_interval_end(1);
    foreach (noisy[i]) noisy_start(noisy[i], g_now() + 5, 600_000);
    wait_decision("limit 3, eight noisy", d);
    if (d == null) return;
    expect_decision(d, noisy, masked, flagged, limit, "limit 3, eight noisy");
    settled_flags(flags_before);
    if (!model.noise.limit_hit || flags_before != 5)
      fail($sformatf("LIMIT_HIT %0d and NOISE_FLAG_CNT %0d after the first decision, 1 and 5 expected",
                     model.noise.limit_hit, flags_before));
    noise_check_regs();

    // The next interval has no room: its noisy channels are flagged again
    settled_flags(flags_before);
    wait_decision("no room", d);
    if (d == null) return;
    expect_decision(d, noisy, masked, flagged, limit, "no room");
    settled_flags(flags_now);
    if (flags_now != flags_before + 5)
      fail($sformatf("NOISE_FLAG_CNT went from %0d to %0d at a decision with five flags", flags_before, flags_now));
    noise_check_regs();

    // CMD.CLEAR clears the flags, counters and LIMIT_HIT, not AUTO_MASK
    settled_flags(flags_now);
    i2c_command(16'h0008);
    wait_crossings(2);
    if (model.noise.limit_hit || model.noise.flagged != 0 || model.noise.flag_cnt != 0)
      fail("CMD.CLEAR left a flag or a counter of the monitor");
    if (model.noise.auto_mask != masked) fail("CMD.CLEAR changed AUTO_MASK");
    noise_check_regs();
    flagged = '0;

    // Two masked channels quiet again and cleared: room for two more
    wait_interval_end(1);
    quiet_and_clear(2, noisy, masked);
    wait_decision("two cleared", d);
    if (d == null) return;
    expect_decision(d, noisy, masked, flagged, limit, "two cleared");
    wait_decision_applied();
    noise_check_regs();

    // A lower limit clears nothing and sets nothing until enough is cleared
    noise_commit_at_wrap(3444, 3546, 0, threshold, 1, 2);
    if (model.noise.auto_mask != masked) fail("the commit of a lower limit changed AUTO_MASK");
    limit = 2;
    wait_decision("limit lowered to 2", d);
    if (d == null) return;
    expect_decision(d, noisy, masked, flagged, limit, "limit lowered to 2");
    quiet_and_clear(2, noisy, masked);
    wait_decision("two more cleared under limit 2", d);
    if (d == null) return;
    expect_decision(d, noisy, masked, flagged, limit, "two more cleared under limit 2");
    wait_decision_applied();
    noise_check_regs();
    drain();
    noise_check_regs();
    if (model.noise.auto_mask != masked) fail("AUTO_MASK differs from the test's expectation at the end");
    $display("FEATURE noise_limit decisions=%0d masked=%0d flagged=%0d flag_cnt=%0d limit_hit=%0d",
             model.noise.decisions.size(), $countones(model.noise.auto_mask), $countones(model.noise.flagged),
             model.noise.flag_cnt, model.noise.limit_hit);
    stop_monitors();
    noise_summary();
    final_reads();
  endtask

  // =========================================================================
  // Commits of the settings against the intervals
  // =========================================================================
  // Each step commits at the next wrap, so every interval of the chain
  // starts at a wrap. A channel made noisy just after that start counts in
  // the interval's quiet crossings only and is unmasked at its end, so a
  // decision the interval should not make would mask it.
  int commit_fresh[$];

  function int fresh_channel();
    int c;
    do c = $urandom_range(0, n_ch - 1);
    while (listed(commit_fresh, c));
    commit_fresh.push_back(c);
    noisy_start(c, g_now() + 2, 600_000);
    return c;
  endfunction

  task automatic commit_step(int value[6], int expect_end, string what, output ctc_noise_interval iv,
                             output int fresh_c);
    int ends, cut_cnt, threshold;
    ends = model.noise.intervals.size();
    cut_cnt = model.noise.cut_cnt;
    threshold = setting_at(model.xing, A_NOISE_THRESHOLD);
    noise_commit_at_wrap(value[0], value[1], value[2], value[3], value[4], value[5]);
    iv = last_interval();
    if (expect_end < 0) begin
      if (model.noise.intervals.size() != ends || model.noise.cut_cnt != cut_cnt)
        fail($sformatf("%s: %0d intervals ended, %0d cut", what, model.noise.intervals.size() - ends,
                       model.noise.cut_cnt - cut_cnt));
    end else if (model.noise.intervals.size() != ends + 1 || iv.ended_by != expect_end) begin
      print_intervals(3);
      fail($sformatf("%s: %0d intervals ended, the last %s, %s expected", what, model.noise.intervals.size() - ends,
                     (iv == null) ? "none" : end_name(iv.ended_by), end_name(expect_end)));
    end else begin
      int c;
      c = commit_fresh[commit_fresh.size() - 1];
      if (iv.counts[c] <= threshold || model.auto_mask_at(iv.end_xing)[c])
        fail($sformatf("%s: channel %0d counted %0d in interval %0d with AUTO_MASK %0d at its end, so a decision would not show",
                       what, c, iv.counts[c], iv.number, model.auto_mask_at(iv.end_xing)[c]));
      if (expect_end == NOISE_CUT_COMMIT && (iv.decided || decision_of(iv.end_xing) != null ||
                                             model.noise.cut_cnt != cut_cnt + 1))
        fail($sformatf("%s: cut interval %0d decided %0d, NOISE_CUT_CNT +%0d", what, iv.number, iv.decided,
                       model.noise.cut_cnt - cut_cnt));
      if (expect_end == NOISE_END_LENGTH && (!iv.decided || decision_of(iv.end_xing) == null ||
                                             !listed(decision_of(iv.end_xing).masked, c)))
        fail($sformatf("%s: interval %0d ended by its length without masking channel %0d", what, iv.number, c));
      $display("NOISE COMMIT %s at boundary %0d: interval %0d (%0d boundaries) %s, fresh channel %0d counted %0d",
               what, iv.end_xing, iv.number, iv.boundaries, end_name(iv.ended_by), c, iv.counts[c]);
    end
    fresh_c = fresh_channel();
  endtask

  // Returns once the running interval has passed count boundaries
  task automatic wait_boundaries(int count, string what);
    int number;
    number = model.noise.interval;
    while (model.noise.interval == number && model.noise.boundaries < count) @(posedge vif.clk);
    if (model.noise.interval != number)
      fail($sformatf("%s: interval %0d ended before its boundary %0d", what, number, count));
  endtask

  task automatic test_noise_commits();
    bit [15:0] address[6];
    int base[6], changed[6], value[6], cuts, fresh_c;
    ctc_noise_interval iv;
    ctc_noise_decision d;
    max_cycles = 36 * ORBIT * PHASES;
    hits.noise_ppm = 5000;
    hits.track_ppm = 20000;
    hits.floor_ppm = 200;
    l1a_enable = 1;
    bcr_enable = 1;
    address = '{A_NOISE_FIRST, A_NOISE_LAST, A_NOISE_PERIOD, A_NOISE_THRESHOLD, A_NOISE_AUTOMASK,
                A_NOISE_LIMIT};
    base    = '{3444, 3546, 2, 10, 1, 16};
    changed = '{3450, 3540, 1, 12, 0, 15};
    start_monitors();
    noise_commit_at_wrap(base[0], base[1], base[2], base[3], base[4], base[5]);
    fresh_c = fresh_channel();
    cuts = 0;

    // A changed value committed at the wrap that ends the first orbit of an
    // interval cuts it, and so does the commit back at the end of the next
    // interval's second orbit. NOISE_PERIOD 1 ends its interval by length
    // at the commit back, which is then no cut.
    for (int k = 0; k < 6; k++) begin
      foreach (value[i]) value[i] = base[i];
      value[k] = changed[k];
      if (model.noise.bank_valid) release_checked(0);
      commit_step(value, NOISE_CUT_COMMIT, $sformatf("%04h from %0d to %0d", address[k], base[k], changed[k]), iv,
                  fresh_c);
      if (iv != null && iv.ended_by == NOISE_CUT_COMMIT) begin
        cuts++;
        if (!model.noise.bank_valid || !model.noise.bank_cut || model.noise.bank_num != iv.number)
          fail($sformatf("cut interval %0d not in the bank with BANK_CUT", iv.number));
      end
      noise_check(A_ACTIVE | address[k], 1, "changed setting");
      noise_check_status();

      // The reads take about an orbit, so the commit back waits for the
      // interval's first boundary and is taken at its second
      wait_boundaries(1, $sformatf("%04h changed", address[k]));
      commit_step(base, (k == 2) ? NOISE_END_LENGTH : NOISE_CUT_COMMIT,
                  $sformatf("%04h back from %0d to %0d", address[k], changed[k], base[k]), iv, fresh_c);
      if (iv != null && iv.ended_by == NOISE_CUT_COMMIT) cuts++;
    end
    noise_check_settings();

    // The values already active, taken at the interval's second boundary
    // because the settings reads outlast the first: no cut, and the
    // boundary counts toward the length. Then a commit at the length end
    // (no cut, a decision) and one at that decision's boundary, which
    // applies it and cuts.
    wait_boundaries(1, "settings read");
    commit_step(base, -1, "unchanged values", iv, fresh_c);
    if (model.noise.boundaries != 2) fail($sformatf("%0d boundaries after the unchanged commit", model.noise.boundaries));
    noise_check_status();
    value = base;
    value[3] = base[3] + 1;
    wait_boundaries((1 << base[2]) - 1, "unchanged values");
    commit_step(value, NOISE_END_LENGTH, "threshold at the length end", iv, fresh_c);
    d = (iv == null) ? null : decision_of(iv.end_xing);
    noise_check_status();
    if (d != null) begin
      int mask_cnt;
      mask_cnt = model.noise.mask_cnt;
      commit_step(base, NOISE_CUT_COMMIT, "threshold at the decision's boundary", iv, fresh_c);
      if (iv == null || d.apply_xing != iv.end_xing || model.noise.mask_cnt != mask_cnt + d.masked.size() ||
          d.masked.size() == 0)
        fail($sformatf("commit at the decision's boundary: applied at %0d, interval ended at %0d, NOISE_MASK_CNT %0d to %0d",
                       d.apply_xing, (iv == null) ? -1 : iv.end_xing, mask_cnt, model.noise.mask_cnt));
      else
        $display("NOISE COMMIT at boundary %0d: the decision of interval %0d applied (%s), interval %0d cut",
                 d.apply_xing, d.interval, channel_list(d.masked), iv.number);
      if (iv != null && iv.ended_by == NOISE_CUT_COMMIT) cuts++;
    end
    noise_check_regs();
    drain();
    noise_check_regs();
    $display("FEATURE noise_commits cuts=%0d cut_cnt=%0d decisions=%0d commits=%0d fresh channels=%0d", cuts,
             model.noise.cut_cnt, model.noise.decisions.size(), model.cfg.commit_cnt, commit_fresh.size());
    stop_monitors();
    noise_summary();
    final_reads();
  endtask

  // =========================================================================
  // Held bank, skipped intervals and releases
  // =========================================================================
  task automatic test_noise_release();
    int held, skips, number;
    longint e;
    int channels[$];
    ctc_noise_interval iv;
    max_cycles = 30 * ORBIT * PHASES;
    hits.noise_ppm = 5000;
    hits.track_ppm = 20000;
    hits.floor_ppm = 2000;
    l1a_enable = 1;
    bcr_enable = 1;
    start_monitors();
    for (int c = 0; c < 8; c++) channels.push_back(c);
    noisy_start(3, g_now() + 5, 300_000);

    // Nothing in the bank: counts read 0 and a release is ignored
    noise_check_count_list(channels);
    noise_release(1);
    noise_check_status();

    // The commit cuts interval 0, which fills the empty bank
    noise_commit_now(3444, 3546, 0, 1000, 0, 16);
    iv = last_interval();
    if (!model.noise.bank_valid || !model.noise.bank_cut || iv == null || model.noise.bank_num != iv.number)
      fail("the cut interval did not fill the empty bank");
    noise_check_status();
    release_checked(0);

    // The next interval end fills the bank, and three more are skipped
    wait_interval_end(1);
    held = model.noise.bank_num;
    if (!model.noise.bank_valid || model.noise.bank_cut) fail("the bank was not filled at the interval end");
    skips = model.noise.skip_cnt;
    wait_interval_end(3);
    if (model.noise.bank_num != held || model.noise.skip_cnt != skips + 3)
      fail($sformatf("held bank: number %0d (held %0d), %0d skips", model.noise.bank_num, held,
                     model.noise.skip_cnt - skips));
    iv = null;
    foreach (model.noise.intervals[i]) if (model.noise.intervals[i].number == held) iv = model.noise.intervals[i];
    if (iv == null || iv.counts.size() != model.noise.bank.size()) fail("the held interval is not in the log");
    else foreach (iv.counts[c]) if (iv.counts[c] != model.noise.bank[c]) begin
      fail($sformatf("the held bank lost channel %0d of interval %0d", c, held));
      break;
    end
    noise_check_count_list(channels);
    noise_check_status();
    $display("NOISE RELEASE bank of interval %0d held over three interval ends, NOISE_SKIP_CNT %0d, channel 3 count %0d",
             held, model.noise.skip_cnt, model.noise.bank[3]);

    // A release in mid-interval: the next end fills the bank
    release_checked(0);
    number = model.noise.interval;
    wait_interval_end(1);
    if (!model.noise.bank_valid || model.noise.bank_num != number)
      fail($sformatf("after the release the bank holds interval %0d, %0d expected", model.noise.bank_num, number));
    noise_check_count_list(channels);
    noise_check_status();

    // Releases completed in the crossing before the interval end and in the
    // end crossing itself
    for (int late = 0; late < 2; late++) begin
      longint x;
      int prior;
      wait_bcid(3000);
      if (!model.noise.bank_valid) fail("no bank held before the aimed release");
      x = model.xing + ORBIT - model.bcid(model.xing) - 1 + late;
      schedule_write(x, A_CMD, 16'h0010);
      number = model.noise.interval;
      prior = model.noise.bank_num;
      wait_interval_end(1);
      e = last_interval().end_xing;
      if (late == 0 && (!model.noise.bank_valid || model.noise.bank_num != number))
        fail($sformatf("release completed in crossing %0d, before the end at %0d: bank %0d, %0d expected", x, e,
                       model.noise.bank_num, number));
      if (late == 1 && (model.noise.bank_valid || model.noise.bank_num != prior))
        fail($sformatf("release completed in crossing %0d, the end crossing: bank %0d valid %0d, %0d expected released",
                       x, model.noise.bank_num, model.noise.bank_valid, prior));
      $display("NOISE RELEASE completed in crossing %0d, interval end %0d: bank %0d valid %0d, NOISE_SKIP_CNT %0d", x, e,
               model.noise.bank_num, model.noise.bank_valid, model.noise.skip_cnt);
      noise_check_status();
    end

    // CMD.CLEAR leaves the bank and the numbers alone
    wait_interval_end(1);
    i2c_command(16'h0008);
    wait_crossings(2);
    if (model.noise.skip_cnt != 0 || !model.noise.bank_valid) fail("CMD.CLEAR: counters kept or bank dropped");
    noise_check_status();
    noise_check_count_list(channels);
    drain();
    noise_check_regs();
    $display("FEATURE noise_release skips=%0d bank=%0d interval=%0d intervals=%0d", model.noise.skip_cnt,
             model.noise.bank_num, model.noise.interval, model.noise.intervals.size());
    stop_monitors();
    noise_summary();
    final_reads();
  endtask

endclass
