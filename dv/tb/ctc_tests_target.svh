// ===========================================================================
// ctc_tests_target.svh : drift-tracking target and corner tests
// ===========================================================================
class ctc_tests_target extends ctc_tests_drift;

  // -------------------------------------------------------------------------
  // Tracking settings shared by the tests
  // -------------------------------------------------------------------------
  int     track_gap_bcid  = 3500;
  int     track_xing      = 10;
  int     track_target    = 20;
  longint gap_crossing;
  int     orbit_drift[];

  // Background register reads
  bit     reader_stop;
  bit     reader_busy;
  int     reader_next;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
    orbit_drift = new[n_boards];
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
    if (found) return;
    found = 1;
    case (name)
      "drift_phase_tpdelay": test_drift_phase_tpdelay();
      "drift_mask_noise":    test_drift_mask_noise();
      "drift_gap_late":      test_drift_gap_late();
      "drift_cal_meet":      test_drift_cal_meet();
      "drift_strobe":        test_drift_strobe();
      "drift_upset":         test_drift_upset();
      "drift_gap_upset":     test_drift_gap_upset();
      "drift_target":        test_drift_target(1);
      "drift_target_off":    test_drift_target(0);
      "drift_phase_scan":    test_drift_phase_scan();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // Helpers
  // =========================================================================
  // Ideal offsets, gap delays holding them, enabling commit
  task automatic tracking_setup(int k, bit [15:0] mask, int avg, int threshold, int capture);
    bit [15:0] delay;
    k0 = k;
    hits.enable = 0;
    calibrate(k0);
    delay = drift_gap_delay(k0, track_xing, track_target);
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, delay);
    fc_write(A_TP_BOARD_MASK, mask);
    fc_write(A_TP_WIDTH, 16'd8);
    drift_enable(track_gap_bcid, 1, track_xing, track_target, avg, threshold, capture);
    if (!model.cfg.at(model.xing).drift_en()) fail("tracking not enabled by the enabling commit");
  endtask

  function void board_drift(int b, int amount);
    set_board_drift(b, amount);
    orbit_drift[b] = amount;
  endfunction

  // A given number of crossings before the next gap crossing G
  task automatic before_gap(int ahead);
    wait_bcid(track_gap_bcid - ahead);
    gap_crossing = model.xing + ahead;
  endtask

  // Moves are applied in (B,0)+2, so the checks after a boundary wait for
  // the crossing after it
  task automatic next_orbits(int count);
    run_orbits(count);
    wait_crossings(2);
  endtask

  // Returns one time unit after the rising edge that ends cycle n, so that
  // a flip requested now lands in cycle n + 1
  task automatic wait_cycle_exact(longint n);
    while (clock.cycle < n) begin
      @(posedge vif.clk);
      #1;
    end
    if (clock.cycle != n) fail($sformatf("cycle %0d passed while waiting for cycle %0d", clock.cycle, n));
  endtask

  // Largest alignment error of a channel range
  function int worst_alignment(int first, int count);
    int worst;
    worst = 0;
    for (int c = first; c < first + count; c++) begin
      int e;
      e = alignment_error(c, k0);
      if (e < 0) e = -e;
      if (e > worst) worst = e;
    end
    return worst;
  endfunction

  // Orbits until the masked boards are back on their calibrated time
  task automatic converge(bit [15:0] mask, int most, string what);
    for (int i = 0; i < most; i++) begin
      bit done;
      done = 1;
      for (int b = 0; b < n_boards; b++)
        if (mask[b] && worst_alignment(16 * b, 16) != 0) done = 0;
      if (done) begin
        $display("CONVERGED %s after %0d orbits", what, i);
        return;
      end
      next_orbits(1);
    end
    fail($sformatf("%s: tracked boards not back on their calibrated time after %0d orbits", what, most));
  endtask

  // An L1A whose window holds the measured crossings of the pulse in G, so
  // that every gap hit is compared with the model's moved offsets
  function void read_gap_crossings(longint g);
    schedule(g + track_xing + model.cfg.at(model.xing).l1_latency(), FC_L1A);
  endfunction

  // A pulse placed straight on channel c, without its cable, whose entry
  // has error e against the target of the pulse in G
  function void pulse_at_error(int c, longint g, int e, int width);
    longint start;
    start = 40 * (g + track_xing) + e + track_target - model_offset(c) + 4 * model.cycle0;
    hits.add_pulse(c, start, width);
  endfunction

  // Drift registers, offsets and net moves of some boards
  task automatic drift_check_boards(bit [15:0] boards);
    drift_check_status();
    for (int b = 0; b < n_boards; b++)
      if (boards[b]) begin
        drift_check_offsets(16 * b, 16);
        drift_check_net(16 * b, 16);
      end
  endtask

  // Offsets and net moves of four channels at a time, in turn
  task automatic background_reads();
    reader_stop = 0;
    reader_busy = 1;
    reader_next = 0;
    fork
      begin
        while (!reader_stop) begin
          drift_check_offsets(reader_next, 4);
          drift_check_net(reader_next, 4);
          reader_next = (reader_next + 4) % n_ch;
        end
        reader_busy = 0;
      end
    join_none
  endtask

  task automatic stop_background_reads();
    reader_stop = 1;
    while (reader_busy) @(posedge vif.clk);
  endtask

  // =========================================================================
  // PHASE, TP_DELAY and TP_BOARD_MASK changed while tracking
  // =========================================================================
  task automatic test_drift_phase_tpdelay();
    int kept[];
    int applied, fired, tps;
    bit [15:0] delay;
    max_cycles = 2_500_000;
    kept = new[n_ch];
    l1a_enable = 0;
    ready_mode = READY_ALWAYS;

    // Board 3 outside the latched mask
    tracking_setup(8, 16'h0007, 0, 1, 8);
    board_drift(0, 2);
    board_drift(1, -2);
    board_drift(2, 1);
    board_drift(3, 3);
    converge(16'h0007, 10, "first drift");
    if (model.drift.applied == 0) fail("no move applied before the changes");

    // A committed PHASE change with the drift standing still
    foreach (kept[c]) kept[c] = model_offset(c);
    fired = model.drift.fired;
    fc_write(A_PHASE, 16'd13);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).phase() != 13) fail("PHASE 13 not committed");
    for (int i = 0; i < 3; i++) begin
      before_gap(40);
      read_gap_crossings(gap_crossing);
      next_orbits(1);
    end
    if (model.drift.fired - fired < 3) fail("fewer than three gap pulses after the PHASE change");
    foreach (kept[c])
      if (model_offset(c) != kept[c])
        fail($sformatf("channel %0d offset moved from %0d to %0d after a PHASE change", c, kept[c],
                       model_offset(c)));
    drift_check_boards(16'h000F);

    // The tracker follows a further step under the new PHASE
    applied = model.drift.applied;
    board_drift(0, 3);
    converge(16'h0007, 8, "step under PHASE 13");
    if (model.drift.applied == applied) fail("no move applied under the new PHASE");

    // New TP delays and mask, committed while tracking: the gap pulses keep
    // the latched ones, so board 3 stays untracked and board 0 tracked
    for (int b = 0; b < n_boards; b++) begin
      delay = drift_gap_delay(k0, track_xing, track_target);
      delay[5:0] = (delay[5:0] + 3) % 40;
      if (b == 1) delay[10:8] = (delay[10:8] + 1) % 8;
      fc_write(A_TP_DELAY + b, delay);
    end
    fc_write(A_TP_BOARD_MASK, 16'h000E);
    fc_write(A_TP_WIDTH, 16'd20);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).tp_mask() != 16'h000E) fail("new TP_BOARD_MASK not committed");
    foreach (kept[c]) kept[c] = model_offset(c);
    applied = model.drift.applied;
    fired = model.drift.fired;
    board_drift(0, 1);
    board_drift(3, 5);
    for (int i = 0; i < 4; i++) begin
      before_gap(300);
      // A test pulse far from the gap uses the new delays and mask
      schedule(gap_crossing - 200, FC_TP);
      tps++;
      read_gap_crossings(gap_crossing);
      next_orbits(1);
    end
    if (model.drift.fired - fired < 4) fail("fewer than four gap pulses after the TP change");
    if (model.drift.applied == applied) fail("no move applied after the TP change");
    if (worst_alignment(0, 16) > 1) fail("board 0 not tracked after it left TP_BOARD_MASK");
    for (int c = 48; c < 64 && c < n_ch; c++)
      if (model_offset(c) != kept[c]) fail($sformatf("channel %0d of untracked board 3 moved", c));
    if (model.drift.gap_mask != 16'h0007) fail($sformatf("latched gap mask %04h changed", model.drift.gap_mask));
    drift_check_boards(16'h000F);
    $display("CORNER drift_phase_tpdelay PHASE change and TP change while tracking, %0d test pulses", tps);
    drift_disable();
    drain();
    final_reads();
    if (tp_words_checked == 0) fail("no test-pulse sample was compared");
  endtask

  // =========================================================================
  // Noise in the measured crossings, inside and outside the gap mask
  // =========================================================================
  task automatic test_drift_mask_noise();
    int start_offset[];
    int tempting, far, captured;
    max_cycles = 2_500_000;
    start_offset = new[n_ch];
    ready_mode = READY_ALWAYS;

    // Board 2 outside the latched mask
    tracking_setup(8, 16'h000B, 1, 1, 6);
    foreach (start_offset[c]) start_offset[c] = model_offset(c);
    board_drift(0, 1);
    board_drift(1, -1);
    board_drift(2, 3);

    for (int orbit = 0; orbit < 10; orbit++) begin
      before_gap(25);
      for (int c = 0; c < n_ch; c++) begin
        int b;
        b = c / 16;
        if (b == 2) begin
          // Near the target on an untracked board: samples if it were tracked
          pulse_at_error(c, gap_crossing, 2, 6);
          tempting++;
        end else if ($urandom_range(0, 3) == 0) begin
          // In another measured crossing than the gap hit: rejected
          case ($urandom_range(0, 2))
            0: pulse_at_error(c, gap_crossing, -int'($urandom_range(25, 55)), 4);
            1: pulse_at_error(c, gap_crossing, int'($urandom_range(25, 55)), 4);
            default: pulse_at_error(c, gap_crossing, int'($urandom_range(65, 95)), 4);
          endcase
          far++;
        end else if ($urandom_range(0, 5) == 0) begin
          // Just after the measured crossings: not seen by the tracker
          pulse_at_error(c, gap_crossing, int'($urandom_range(105, 130)), 4);
        end else if ($urandom_range(0, 7) == 0) begin
          // Ahead of the gap hit in its crossing and outside the capture:
          // the hit merges into it and the channel has no sample
          pulse_at_error(c, gap_crossing, -12 - int'($urandom_range(0, 8)), 3);
          captured++;
        end
      end
      read_gap_crossings(gap_crossing);
      if (orbit == 5) board_drift(0, 2);
      next_orbits(1);
    end
    for (int c = 32; c < 48 && c < n_ch; c++) begin
      if (model_offset(c) != start_offset[c])
        fail($sformatf("channel %0d outside the gap mask moved from %0d to %0d", c, start_offset[c],
                       model_offset(c)));
      if (model_net(c) != 0) fail($sformatf("channel %0d outside the gap mask has net moves %0d", c, model_net(c)));
    end
    if (model.drift.rejected == 0) fail("no hit rejected by the tracker");
    if (model.drift.applied == 0) fail("no move applied on the tracked boards");
    drift_check_boards(16'h000F);
    $display("CORNER drift_mask_noise %0d pulses near the target outside the mask, %0d in next crossings, %0d outside the capture, %0d rejected",
             tempting, far, captured, model.drift.rejected);
    drift_disable();
    drain();
    final_reads();
  endtask

  // =========================================================================
  // GAP_BCID one crossing too late for DRIFT_XING, and exactly at the limit
  // =========================================================================
  task automatic commit_gap(int bcid, int xing);
    fc_write(A_GAP_BCID, 16'(bcid));
    fc_write(A_DRIFT_XING, 16'(xing));
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).gap_bcid() != bcid || model.cfg.at(model.xing).drift_xing() != xing)
      fail($sformatf("GAP_BCID %0d and DRIFT_XING %0d not committed", bcid, xing));
  endtask

  // The latest GAP_BCID that fires: the measured crossings and the moves
  // must fit the gap, and so must every hit of the pulse
  function int gap_limit(int xing);
    int limit;
    limit = BCID_LAST - xing - 9;
    if (limit > BCID_LAST - 25) limit = BCID_LAST - 25;
    return limit;
  endfunction

  task automatic test_drift_gap_late();
    int xings[3] = '{20, 31, 10};
    max_cycles = 3_000_000;
    l1a_enable = 0;

    // D = 20 with hits on target, so that the pulse at the limit has moves
    // ready exactly 10 cycles before the boundary that takes them
    track_xing = 20;
    tracking_setup(12, 16'h000F, 0, 1, 4);

    foreach (xings[i]) begin
      int limit, late, fired, applied, ignored, tps;
      limit = gap_limit(xings[i]);

      // One crossing late: skipped in every orbit, no strobe, nothing busy,
      // so a TP released in G fires
      commit_gap(limit + 1, xings[i]);
      late = model.drift.skipped_late + model.drift.skipped_hit_limit;
      fired = model.drift.fired;
      ignored = model.tp_ignored_cnt;
      tps = model.tp_fired;
      before_gap(40);
      schedule(gap_crossing, FC_TP);
      next_orbits(2);
      if (model.tp_ignored_cnt != ignored || model.tp_fired != tps + 1)
        fail($sformatf("GAP_BCID %0d with D %0d: a TP in the crossing of a skipped pulse did not fire", limit + 1,
                       xings[i]));
      if (model.drift.skipped_late + model.drift.skipped_hit_limit - late < 2)
        fail($sformatf("GAP_BCID %0d with D %0d: late pulses not skipped", limit + 1, xings[i]));
      if (model.drift.fired != fired) fail($sformatf("GAP_BCID %0d with D %0d: a pulse fired", limit + 1, xings[i]));
      drift_check_status();

      // At the limit: fired, and its moves taken at the next boundary
      fired = model.drift.fired;
      applied = model.drift.applied;
      if (xings[i] == track_xing) board_drift(1, orbit_drift[1] + 1);
      commit_gap(limit, xings[i]);
      next_orbits(2);
      if (model.drift.fired - fired < 2)
        fail($sformatf("GAP_BCID %0d with D %0d: pulses at the limit not fired", limit, xings[i]));
      if (xings[i] == track_xing && model.drift.applied == applied)
        fail("no move of a pulse at the limit applied");
      drift_check_boards(16'h0002);
      $display("CORNER drift_gap_late D %0d: GAP_BCID %0d skipped, %0d fired, %0d moves applied", xings[i],
               limit + 1, limit, model.drift.applied - applied);
    end
    drift_disable();
    drain();
    final_reads();
  endtask

  // =========================================================================
  // CAL bursts and TPs meeting gap pulses, both orders
  // =========================================================================
  task automatic test_drift_cal_meet();
    int busy_skips, ignored, fired;
    max_cycles = 3_000_000;
    l1a_enable = 0;
    fc_write(A_CAL_COUNT, 16'd3);
    fc_write(A_CAL_SPACING, 16'd5);
    tracking_setup(8, 16'h000F, 0, 1, 4);

    // CAL busy from r to r + 20
    for (int kind = 0; kind < 7; kind++) begin
      int skips, ignored_before, fired_before;
      before_gap(40);
      skips = model.drift.skipped_busy;
      ignored_before = model.tp_ignored_cnt;
      fired_before = model.drift.fired;
      case (kind)
        0: schedule(gap_crossing - 20, FC_CAL);   // busy up to G: skipped
        1: schedule(gap_crossing - 21, FC_CAL);   // busy up to G-1: fired
        2: schedule(gap_crossing, FC_CAL);        // in G: ignored
        3: begin                                  // TP and CAL in G
          schedule(gap_crossing, FC_CAL);
          schedule(gap_crossing, FC_TP);
        end
        4: schedule(gap_crossing + 10, FC_TP);    // last busy crossing
        5: schedule(gap_crossing + 11, FC_TP);    // first free crossing
        default: schedule(gap_crossing - 1, FC_TP);  // busy up to G+9: skipped
      endcase
      read_gap_crossings(gap_crossing);
      next_orbits(1);
      case (kind)
        0, 6: if (model.drift.skipped_busy == skips) fail($sformatf("case %0d: gap pulse not skipped while busy", kind));
        1, 5: if (model.tp_ignored_cnt != ignored_before || model.drift.fired == fired_before)
                fail($sformatf("case %0d: request and gap pulse did not both fire", kind));
        2, 4: if (model.tp_ignored_cnt - ignored_before != 1)
                fail($sformatf("case %0d: request in the gap pulse's window not ignored", kind));
        default: if (model.tp_ignored_cnt - ignored_before != 2)
                   fail($sformatf("case %0d: TP and CAL in G not both ignored", kind));
      endcase
      busy_skips += model.drift.skipped_busy - skips;
      ignored += model.tp_ignored_cnt - ignored_before;
      fired += model.drift.fired - fired_before;
      i2c_check(A_TP_IGNORED_CNT, 2);
      drift_check_status();
    end
    $display("CORNER drift_cal_meet %0d gap pulses skipped while busy, %0d requests ignored, %0d gap pulses fired",
             busy_skips, ignored, fired);
    drift_disable();
    drain();
    final_reads();
    if (tp_words_checked == 0) fail("no test-pulse sample was compared");
  endtask

  // =========================================================================
  // Irregular strobes inside and just outside the void window
  // =========================================================================
  task automatic test_drift_strobe();
    int voids, clean;
    max_cycles = 3_000_000;
    l1a_enable = 0;
    tracking_setup(8, 16'h000F, 0, 1, 4);
    board_drift(0, 1);
    converge(16'h000F, 6, "first drift");

    // Offset of X from G+D, strobe kind (0 missing, 1 wrong phase) and
    // whether the pulse is void
    for (int i = 0; i < 8; i++) begin
      int offsets[8] = '{-21, -22, 5, 6, 0, 6, -22, -23};
      bit extra[8]   = '{0, 0, 0, 0, 1, 1, 1, 1};
      bit void_pulse[8] = '{1, 0, 1, 0, 1, 0, 1, 0};
      longint x;
      int voided, applied;
      // Board 0 one bin off for the pulse; a void pulse leaves it off. The
      // step waits for the crossings before G, because the register checks
      // of the last case span gap pulses of their own.
      before_gap(50);
      if (worst_alignment(0, 16) == 0) board_drift(0, orbit_drift[0] + ((i % 4 < 2) ? 1 : -1));
      x = gap_crossing + track_xing + offsets[i];
      voided = model.drift.voided;
      applied = model.drift.applied;
      // A wrong-phase strobe in crossing X-1 also makes X+1 irregular
      if (extra[i]) strobe_extra_cycle = cycle_of(x - 1, $urandom_range(2, 8));
      else strobe_drop_cycle = cycle_of(x, 0);
      next_orbits(1);
      $display("STROBE case %0d: X = G+D%s%0d, %s, fired %0d, voided %0d, samples %0d, moves applied %0d, board 0 error %0d",
               i, (offsets[i] < 0) ? "-" : "+", (offsets[i] < 0) ? -offsets[i] : offsets[i],
               extra[i] ? "wrong phase" : "missing", model.drift.fired, model.drift.voided, model.drift.samples,
               model.drift.applied - applied, worst_alignment(0, 16));
      if (void_pulse[i]) begin
        if (model.drift.voided - voided != 1)
          fail($sformatf("case %0d: strobe %0d crossings from G+D did not void the pulse", i, offsets[i]));
        if (model.drift.applied != applied) fail($sformatf("case %0d: a void pulse moved an offset", i));
        voids++;
      end else begin
        if (model.drift.voided != voided)
          fail($sformatf("case %0d: strobe %0d crossings from G+D voided the pulse", i, offsets[i]));
        if (model.drift.applied == applied) fail($sformatf("case %0d: the pulse moved no offset", i));
        clean++;
      end
      i2c_check(A_TIMING_STATUS, 6);
      drift_check_boards(16'h0001);
      wait_crossings(100);
    end

    // A wrong-phase strobe in (G,1) cuts G before its decision, so there is
    // no pulse and nothing counts. One in (G,2) comes after the decision and
    // voids the pulse that fired.
    for (int p = 1; p <= 2; p++) begin
      int fired, skipped, voided;
      before_gap(50);
      fired = model.drift.fired;
      skipped = model.drift.skip_cnt;
      voided = model.drift.voided;
      strobe_extra_cycle = cycle_of(gap_crossing, p);
      $display("STROBE wrong-phase strobe in phase %0d of gap crossing %0d, cycle %0d", p, gap_crossing,
               strobe_extra_cycle);
      next_orbits(1);
      if (p == 1 && (model.drift.fired != fired || model.drift.voided != voided ||
                     model.drift.skip_cnt != skipped))
        fail("a gap crossing cut in phase 1 was decided");
      if (p == 2 && (model.drift.fired != fired + 1 || model.drift.voided != voided + 1))
        fail("a gap crossing cut in phase 2 did not fire a void pulse");
      if (p == 2) voids++;
      i2c_check(A_TIMING_STATUS, 6);
      drift_check_boards(16'h0001);
      wait_crossings(100);
    end
    $display("CORNER drift_strobe %0d void pulses, %0d pulses next to a strobe, a gap crossing cut before its decision, %0d strobe errors",
             voids, clean, model.strobe_err_cnt);
    drift_disable();
    drain();
    final_reads();
  endtask

  // =========================================================================
  // Copy upsets of a channel register around its move
  // =========================================================================
  task automatic test_drift_upset();
    int channel, fine_bit, coarse_bit, applied;
    longint boundary_cycle;
    max_cycles = 3_000_000;
    l1a_enable = 0;
    channel = $urandom_range(0, 15);
    hits.enable = 0;
    calibrate(8);
    fc_flush();
    fc_commit_now();
    locate_copy_bit(A_CH_CFG + channel, 0, fine_bit);
    locate_copy_bit(A_CH_CFG + channel, 8, coarse_bit);
    tracking_setup(8, 16'h000F, 0, 1, 4);

    // Each orbit a step of board 0, so every one of its channels has a move
    // waiting at the boundary: copy, cycle from (B,0), bit
    for (int i = 0; i < 6; i++) begin
      int copies[6] = '{1, 2, 3, 1, 2, 3};
      int when[6]   = '{2, 2, 1, -3, 2, 3};
      int position;
      bit seen[3];
      longint b;
      board_drift(0, (i % 2 == 0) ? 1 : 0);
      before_gap(20);
      while (!model.drift.pending && model.bcid(model.xing) != 0) @(posedge vif.clk);
      if (!model.drift.pending || (!model.drift.waiting_up[channel] && !model.drift.waiting_dn[channel])) begin
        fail($sformatf("case %0d: no move waiting on channel %0d", i, channel));
        continue;
      end
      b = model.xing + BCID_BINS - model.bcid(model.xing);
      boundary_cycle = cycle_of(b, 0);
      position = (i == 4) ? coarse_bit : fine_bit;
      applied = model.drift.applied;

      // A move of one bin always toggles FINE_OFF bit 0, which copy A must
      // show from the end of the load cycle (B,0)+2 on, and not before
      fork
        begin
          for (int k = 0; k < 3; k++) begin
            bit [4095:0] copy;
            wait_cycle_exact(boundary_cycle + k);
            read_copy_a(copy);
            seen[k] = copy[fine_bit];
          end
        end
        begin
          wait_cycle_exact(boundary_cycle + when[i] - 1);
          cfg_flip(copies[i], position);
        end
      join
      model.cfg.scrub_cnt++;
      if (seen[0] != seen[1] || seen[1] == seen[2])
        fail($sformatf("case %0d: copy A of channel %0d bit 0 reads %b, %b, %b after (B,0), (B,0)+1 and (B,0)+2",
                       i, channel, seen[0], seen[1], seen[2]));
      wait_crossings(10);
      if (model.drift.applied == applied) fail($sformatf("case %0d: the move was not applied", i));
      i2c_check(A_SCRUB_CNT, 1);
      drift_check_offsets(channel, 1);
      drift_check_net(channel, 1);
      $display("CORNER drift_upset copy %0d bit %0d of channel %0d flipped %0d cycles from (B,0)", copies[i], position,
               channel, when[i]);
    end
    drift_check_boards(16'h0001);
    drift_disable();
    drain();
    final_reads();
  endtask

  // =========================================================================
  // Upsets of the latched gap settings while tracking
  // =========================================================================
  // Ones of the gap mask, delays and width that the model latched
  function int gap_ones();
    int ones;
    ones = $countones(model.drift.gap_mask & 16'((1 << n_boards) - 1)) + $countones(6'(model.drift.gap_width));
    for (int b = 0; b < n_boards; b++)
      ones += $countones(6'(model.drift.gap_fine[b])) + $countones(3'(model.drift.gap_coarse[b]));
    return ones;
  endfunction

  // One flip in gap copy A, B or C (0 to 2), landing in the cycle after the
  // call. It must show in that copy alone and be rewritten from the vote by
  // the next rising edge. The bit layout is not known here, so the copies
  // are held against the model by their count of ones.
  task automatic gap_flip(int copy, int position, output bit was);
    string name[3] = '{"A", "B", "C"};
    vif.gap_flip_copy    = copy;
    vif.gap_flip_bit     = position;
    vif.gap_flip_request = 1'b1;
    wait (vif.gap_flip_request === 1'b0);
    was = vif.gap_before[copy][position];
    if ($countones(vif.gap_before[0]) != gap_ones())
      fail($sformatf("gap copy A %h holds %0d ones, the latched settings %0d", vif.gap_before[0],
                     $countones(vif.gap_before[0]), gap_ones()));
    for (int k = 0; k < 3; k++) begin
      bit [255:0] flipped;
      flipped = vif.gap_before[k];
      if (k == copy) flipped[position] = ~flipped[position];
      if (vif.gap_before[k] !== vif.gap_before[0])
        fail($sformatf("gap copy %s %h differs from copy A %h before the flip", name[k], vif.gap_before[k],
                       vif.gap_before[0]));
      if (vif.gap_landed[k] !== flipped)
        fail($sformatf("flip of gap copy %s bit %0d: copy %s reads %h, expected %h", name[copy], position, name[k],
                       vif.gap_landed[k], flipped));
      if (vif.gap_repaired[k] !== vif.gap_before[k])
        fail($sformatf("flip of gap copy %s bit %0d: copy %s reads %h a cycle later, expected %h", name[copy],
                       position, name[k], vif.gap_repaired[k], vif.gap_before[k]));
    end
  endtask

  task automatic test_drift_gap_upset();
    string kind_name[6] = '{"far from the pulse", "ahead of the decision", "at the decision",
                            "between the decision and the rise", "while the strobe is high",
                            "while the pulse is measured"};
    string copy_name[3] = '{"A", "B", "C"};
    int orbits, width, gap_width, first_board, flips, set, cleared, fired, voided, applied;
    int per_copy[3], per_bit[];
    int order[$];
    bit [15:0] mask, delay;
    max_cycles = 1_500_000;
    ready_mode = READY_ALWAYS;
    orbits = 10;

    // One board outside the latched mask, equal gap delays of coarse 3 and
    // fine 13 that hold the calibration, a random gap width
    k0 = 6;
    track_xing = 10;
    track_target = 33;
    first_board = -1;
    mask = 16'((1 << n_boards) - 1) & ~(16'd1 << $urandom_range(0, n_boards - 1));
    for (int b = n_boards - 1; b >= 0; b--) if (mask[b]) first_board = b;
    gap_width = $urandom_range(8, 40);
    hits.enable = 0;
    calibrate(k0);
    delay = drift_gap_delay(k0, track_xing, track_target);
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, delay);
    fc_write(A_TP_BOARD_MASK, mask);
    fc_write(A_TP_WIDTH, 16'(gap_width));
    drift_enable(track_gap_bcid, 1, track_xing, track_target, 0, 1, 4);
    width = vif.gap_copy_width;
    $display("DRIFT gap mask %04h, delay %04h, width %0d, %0d bits in each gap copy", mask, delay, gap_width, width);
    if (width != 10 * n_boards + 6) begin
      fail($sformatf("gap copies of %0d bits, expected a mask bit, fine, coarse and width", width));
      return;
    end
    per_bit = new[width];
    hits.enable    = 1;
    hits.noise_ppm = 5000;
    hits.track_ppm = 10000;
    l1a_enable     = 1;
    background_reads();

    for (int orbit = 0; orbit < orbits; orbit++) begin
      longint x, g, rise, last;
      longint land[6];
      int coarse, fine;

      // Tracked boards one bin off in every other orbit, so each pulse moves
      wait_bcid(100);
      for (int b = 0; b < n_boards; b++) if (mask[b]) board_drift(b, orbit % 2 == 0 ? 1 : 0);
      fired   = model.drift.fired;
      voided  = model.drift.voided;
      applied = model.drift.applied;

      // Landing cycles, one of each kind, around the gap pulse of crossing G
      x = model.xing;
      g = x + track_gap_bcid - model.bcid(x);
      coarse = model.drift.gap_coarse[first_board];
      fine   = model.drift.gap_fine[first_board];
      rise = cycle_of(g + 1 + coarse, fine / 4);
      last = cycle_of(g + 1 + coarse, (fine + model.drift.gap_width - 1) / 4);
      land[0] = cycle_of(x + 20, 0) + $urandom_range(0, int'(cycle_of(g - 30, 9) - cycle_of(x + 20, 0)));
      land[1] = cycle_of(g - 3, 0) + $urandom_range(0, 30);
      land[2] = cycle_of(g, $urandom_range(1, 2));
      land[3] = cycle_of(g, 3) + $urandom_range(0, int'(rise - 1 - cycle_of(g, 3)));
      land[4] = rise + $urandom_range(0, int'(last - rise));
      land[5] = cycle_of(g + track_xing - 1, 0) + $urandom_range(0, 69);
      read_gap_crossings(g);

      for (int k = 0; k < 6; k++) begin
        int copy, position;
        bit was;
        if (k > 0 && land[k] <= land[k - 1]) begin
          fail($sformatf("orbit %0d: flip %0d placed in cycle %0d, not after %0d", orbit, k, land[k], land[k - 1]));
          continue;
        end
        if (order.size() == 0) begin
          for (int i = 0; i < width; i++) order.push_back(i);
          order.shuffle();
        end
        position = order.pop_front();
        copy = $urandom_range(0, 2);
        wait_cycle_exact(land[k] - 1);
        gap_flip(copy, position, was);
        flips++;
        per_copy[copy]++;
        per_bit[position]++;
        if (was) cleared++;
        else set++;
        $display("CORNER drift_gap_upset copy %s bit %0d flipped %0d to %0d, %0d cycles from (G,1), %s",
                 copy_name[copy], position, was, !was, land[k] - cycle_of(g, 1), kind_name[k]);
      end

      // The pulse fires as the model has it, and its moves are taken
      next_orbits(1);
      if (model.drift.fired != fired + 1) fail($sformatf("orbit %0d: %0d gap pulses fired, expected one", orbit,
                                                         model.drift.fired - fired));
      if (model.drift.voided != voided) fail($sformatf("orbit %0d: gap pulse void", orbit));
      if (model.drift.applied == applied) fail($sformatf("orbit %0d: no move applied", orbit));
    end
    stop_background_reads();

    // Gap repairs leave SCRUB_CNT alone
    drift_check_boards(16'((1 << n_boards) - 1));
    i2c_check(A_SCRUB_CNT, 1);
    foreach (per_bit[i]) if (per_bit[i] == 0) fail($sformatf("gap copy bit %0d never flipped", i));
    foreach (per_copy[k]) if (per_copy[k] == 0) fail($sformatf("gap copy %s never flipped", copy_name[k]));
    if (set == 0 || cleared == 0) fail("flips did not both set and clear a bit");
    $display("CORNER drift_gap_upset %0d flips of %0d bits over %0d orbits, copies A/B/C %0d/%0d/%0d, %0d set and %0d cleared, %0d gap pulses, %0d moves applied",
             flips, width, orbits, per_copy[0], per_copy[1], per_copy[2], set, cleared, model.drift.fired,
             model.drift.applied);
    drift_disable();
    drain();
    final_reads();
    if (tp_words_checked == 0) fail("no test-pulse sample was compared");
    if (events_checked == 0) fail("no event was compared");
  endtask

  // =========================================================================
  // Alignment target with drifting boards, tracking on or off
  // =========================================================================
  // Calibration pass of the alignment target. The offsets go by fast
  // command, which takes a twentieth of the I2C time at 16 boards.
  task automatic calibration_pass();
    int coarse[16], fine[16];
    int arrival[][$];
    int events;
    arrival = new[n_ch];
    tp_feedback = 1;
    keep_events = 1;
    for (int b = 0; b < n_boards; b++) begin
      coarse[b] = $urandom_range(0, 7);
      fine[b] = $urandom_range(0, 39);
      fc_write(A_TP_DELAY + b, {5'd0, 3'(coarse[b]), 2'd0, 6'(fine[b])});
    end
    fc_write(A_WINDOW, 16'h0005);
    fc_write(A_L1_LATENCY, 16'd16);
    fc_flush();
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
    for (int c = 0; c < n_ch; c++) begin
      int total;
      if (arrival[c].size() == 0) begin
        $display("CALIBRATION channel %0d: no test pulse seen", c);
        total = 40 * k0 + 20 - 145;
      end else total = 40 * k0 + 20 - median(arrival[c]);
      if (total < 0) total = 0;
      if (total > 15 * 40 + 39) total = 15 * 40 + 39;
      fc_write(A_CH_CFG + c, {4'd0, 4'(total / 40), 2'd0, 6'(total % 40)});
    end
    fc_write(A_WINDOW, 16'h0013);
    fc_flush();
    fc_commit_now();
    keep_events = 0;
    seen_events.delete();
  endtask

  task automatic test_drift_target(bit tracking);
    int amplitude[], step_every[], since_step[], goal[];
    bit returning[];
    int hold[];
    int checks, converged_at, misses, worst, total_within, total_checked;
    int max_drift, orbit, quiet_orbits;
    real fraction, lowest;
    string mode;
    mode = tracking ? "on" : "off";
    max_cycles = 12_000_000;
    k0 = 6;
    amplitude = new[n_boards];
    step_every = new[n_boards];
    since_step = new[n_boards];
    goal = new[n_boards];
    returning = new[n_boards];
    hold = new[n_boards];
    hits.noise_ppm = 1000;
    hits.track_ppm = 0;
    ready_mode = READY_ALWAYS;
    if (n_boards != 16)
      $display("DRIFT TARGET run at %0d boards, because the run at 16 boards takes more than 10 minutes", n_boards);

    calibration_pass();

    // Tracking holds the calibrated time: equal gap delays on every board
    for (int b = 0; b < n_boards; b++) fc_write(A_TP_DELAY + b, drift_gap_delay(k0, track_xing, track_target));
    fc_write(A_TP_BOARD_MASK, 16'((1 << n_boards) - 1));
    fc_write(A_TP_WIDTH, 16'd8);
    if (tracking) drift_enable(track_gap_bcid, 1, track_xing, track_target, 2, 1, 4);
    else begin
      fc_flush();
      fc_commit_now();
      tp_feedback = 1;
    end

    // Drift of every board: out to its amplitude one bin at a time, held,
    // then halfway back. A quarter of the boards go to +6 bins and a
    // quarter to -6 bins.
    for (int b = 0; b < n_boards; b++) begin
      case (b % 4)
        0: amplitude[b] = 6;
        1: amplitude[b] = -6;
        default: amplitude[b] = int'($urandom_range(0, 12)) - 6;
      endcase
      step_every[b] = $urandom_range(4, 5);
      since_step[b] = -int'($urandom_range(0, 3));
      goal[b] = amplitude[b];
      hold[b] = 3;
    end
    background_reads();

    checks = 0;
    converged_at = -1;
    lowest = 1.0;
    worst = 0;
    max_drift = 0;
    quiet_orbits = 0;
    orbit = 0;
    while (quiet_orbits < 6) begin
      bit moving;
      int aligned;

      // Drift steps early in the orbit, no faster than one bin per four
      // gap pulses
      wait_bcid(200);
      moving = 0;
      for (int b = 0; b < n_boards; b++) begin
        since_step[b]++;
        if (orbit_drift[b] == goal[b]) begin
          if (!returning[b]) begin
            hold[b]--;
            if (hold[b] <= 0) begin
              returning[b] = 1;
              goal[b] = amplitude[b] / 2;
            end
          end
        end else if (since_step[b] >= step_every[b]) begin
          board_drift(b, orbit_drift[b] + ((goal[b] > orbit_drift[b]) ? 1 : -1));
          since_step[b] = 0;
        end
        if (orbit_drift[b] != goal[b] || !returning[b]) moving = 1;
        if (orbit_drift[b] > max_drift) max_drift = orbit_drift[b];
        if (-orbit_drift[b] > max_drift) max_drift = -orbit_drift[b];
      end
      if (!moving) quiet_orbits++;

      // One check per gap pulse, after the moves of the last one
      wait_bcid(2000);
      read_gap_crossings(model.xing + track_gap_bcid - 2000);
      aligned = 0;
      for (int c = 0; c < n_ch; c++) begin
        int e;
        e = alignment_error(c, k0);
        if (e >= -4 && e <= 4) aligned++;
        else begin
          misses++;
          $display("DRIFT MISS check %0d channel %0d error %0d bins (board drift %0d, offset %0d)", checks, c, e,
                   orbit_drift[c / 16], model_offset(c));
        end
        if (e < 0) e = -e;
        if (converged_at >= 0 && e > worst) worst = e;
      end
      $display("DRIFT CHECK %0d orbit %0d: %0d of %0d channels within 4 bins, board drift %p", checks, orbit, aligned,
               n_ch, orbit_drift);
      if (converged_at < 0 && aligned * 100 >= 99 * n_ch) converged_at = checks;
      if (converged_at >= 0) begin
        fraction = real'(aligned) / n_ch;
        if (fraction < lowest) lowest = fraction;
        total_within += aligned;
        total_checked += n_ch;
      end
      checks++;
      orbit++;
    end
    stop_background_reads();

    fraction = (total_checked == 0) ? 0.0 : real'(total_within) / total_checked;
    $display("DRIFT TARGET tracking %s boards=%0d checks=%0d channels=%0d first convergence at check %0d worst=%0d bins fraction=%0.4f lowest check=%0.4f misses=%0d moves=%0d largest drift=%0d bins, target 99%% within +-4 bins",
             mode, n_boards, checks, n_ch, converged_at, worst, fraction, lowest, misses, model.drift.applied,
             max_drift);
    if (max_drift < 6) fail("no board drifted the full 6 bins");
    if (converged_at < 0) fail("alignment never reached the target");
    if (tracking) begin
      if (checks - converged_at < 20) fail("fewer than 20 checks after the first convergence");
      if (lowest < 0.99) fail("drift target missed");
      if (model.drift.applied == 0) fail("tracking applied no move");
    end else begin
      if (lowest >= 0.99) fail("the drift without tracking stayed inside the target, so the target cannot fail");
      if (model.drift.applied != 0) fail("moves applied with tracking off");
    end
    drift_check_status();
    if (tracking) drift_disable();
    drain();
    final_reads();
  endtask

  // =========================================================================
  // Phase-scan target with tracking on
  // =========================================================================
  task automatic test_drift_phase_scan();
    int shift, triggers, samples, fired;
    real top, bottom, threshold, crossing_phase, found;
    int edge_at;
    max_cycles = 9_000_000;
    triggers = 1000;
    model.scan.strict = 1;
    hits.enable = 0;
    hits.track_ppm = 0;
    hits.noise_ppm = 5000;
    ready_mode = READY_ALWAYS;
    wait_sweep_done("reset");
    fc_write(A_L1_LATENCY, 16'd40);

    // Every board 3 bins late, which would take the scan past its target
    // unless tracking takes it out first
    tracking_setup(8, 16'((1 << n_boards) - 1), 1, 1, 15);
    for (int b = 0; b < n_boards; b++) board_drift(b, 3);
    converge(16'((1 << n_boards) - 1), 16, "drift before the scan");
    if (model.drift.applied == 0) fail("tracking applied no move before the scan");
    samples = model.drift.samples;
    fired = model.drift.fired;

    // The beam's own phase offset, which the test pulses do not see
    shift = int'($urandom_range(0, 32)) - 16;
    hits.enable = 1;

    for (int point = 0; point <= 40; point++) begin
      // New phase and swap at a natural boundary, so that every orbit holds
      // a gap pulse. Reading a frozen bank takes several orbits, so a point
      // spans as many.
      if (point < 40) fc_write(A_PHASE, 16'(point));
      fc_write(A_CMD, 16'h0003);
      fc_flush();
      for (int i = 0; i < 3 && model.scan.swaps != point + 1; i++) begin
        next_orbits(1);
        wait_crossings(4);
      end
      if (model.scan.swaps != point + 1) fail($sformatf("swap of point %0d not taken", point));
      fork
        begin
          if (point < 40)
            for (int i = 0; i < triggers; i++) begin
              longint g;
              g = clock.cycle / 10;
              hits.shift = shift;
              hits.add_track(g, $urandom_range(0, n_strips() - 1), 4'hF);
              hits.shift = 0;
              schedule(g - model.cycle0 / 10 + k0 + 40, FC_L1A);
              wait_crossings(2);
            end
        end
        scan_point_read(point - 1);
      join
    end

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
      found = 18.0 - crossing_phase;
    end
    $display("TARGET drift_phase_scan injected shift %0d bins, found %0.1f bins (edge at phase %0.1f), error %0.1f, target 2, %0d gap pulses and %0d samples during the scan",
             shift, found, crossing_phase, found - shift, model.drift.fired - fired, model.drift.samples - samples);
    if (found - shift > 2.0 || shift - found > 2.0) fail("phase-scan target missed with tracking on");
    if (model.drift.samples == samples) fail("the tracker took no sample during the scan");
    drift_check_boards(16'((1 << n_boards) - 1));
    drift_disable();
    drain();
    final_reads();
  endtask

endclass
