// ===========================================================================
// ctc_tests_strobe.svh : crossings cut short by wrong-phase strobes
// ===========================================================================

  // =========================================================================
  // Set-up shared by the cut tests
  // =========================================================================
  bit r3_source_on;

  // L1_LATENCY 30, window of one crossing, DEAD_TIME 1 and streaming, with
  // the BCR of the commit; then an L1A in every crossing and one pulse in
  // every crossing on its own channel, so every record differs
  task automatic cut_dense_setup();
    ready_mode = READY_ALWAYS;
    hits.enable = 0;
    fc_write(A_L1_LATENCY, 16'd30);
    fc_write(A_WINDOW, 16'h0001);
    fc_write(A_DEAD_TIME, 16'd1);
    stream_start(8);
    pulse_every_crossing = 1;
    l1a_min_spacing = 1;
    l1a_mean = 1;
    l1a_enable = 1;
    wait_crossings(40);
  endtask

  // Cycle of phase p in the crossing count crossings after the current one
  function longint cut_cycle(int ahead, int p);
    return cycle_of(model.xing + ahead, p);
  endfunction

  // Every L1A sent yields exactly one event, every cut was taken and counted
  function void cut_checks(int cuts);
    $display("CUTS %0d taken, %0d strobe errors, %0d L1As sent, %0d events, %0d frames, %0d open events, %0d void records",
             cuts_done, model.strobe_err_cnt, l1a_sent, events_checked, frames_checked, open_events_checked,
             model.void_xing.size());
    if (cuts_done != cuts) fail($sformatf("%0d cuts taken, %0d planned", cuts_done, cuts));
    if (model.strobe_err_cnt != cuts) fail($sformatf("model counts %0d strobe errors for %0d cuts",
                                                     model.strobe_err_cnt, cuts));
    if (events_checked != l1a_sent) fail($sformatf("%0d events for %0d L1As", events_checked, l1a_sent));
    if (busy_events_seen != 0) fail($sformatf("%0d busy events with the serializer always ready", busy_events_seen));
  endfunction

  // =========================================================================
  // Repeated cuts: every 121 cycles a strobe in phase 1, so the crossing in
  // progress has one cycle, with regular strobes from it
  // =========================================================================
  // At 16 boards only the strobe counter is read, because every I2C read
  // there costs more simulator time than the cuts themselves.
  task automatic test_strobe_cut_repeat();
    int cuts;
    longint first;
    cuts = (n_boards > 4) ? 20 : 24;
    max_cycles = 200_000;
    cut_dense_setup();
    first = cut_cycle(4, 1);
    for (int k = 0; k < cuts; k++) strobe_cuts.push_back(first + 121 * k);
    wait_cycle(first + 121 * cuts + 400);
    drain();
    if (n_boards > 4) i2c_check(A_TIMING_STATUS, 6);
    else final_reads();
    cut_checks(cuts);
  endtask

  // =========================================================================
  // One cut at phase 1, 2 and 3, far apart
  // =========================================================================
  task automatic test_strobe_cut_single();
    max_cycles = 200_000;
    cut_dense_setup();
    for (int p = 1; p <= 3; p++) begin
      longint at;
      at = cut_cycle(4, p);
      strobe_cuts.push_back(at);
      wait_cycle(at + 1000);
    end
    drain();
    final_reads();
    cut_checks(3);
  endtask

  // =========================================================================
  // One wrong-phase strobe at each phase 1 to 9 under L1As, frames, R3s
  // and random hits, 200 crossings apart
  // =========================================================================
  // An R3 scheduled three crossings ahead, reading a record that holds no
  // hit a cut leaves open, because packets are compared word for word
  task automatic cut_r3_source(int mean);
    longint last;
    last = -1;
    forever begin
      longint d, t;
      @(posedge vif.clk);
      if (!r3_source_on || !model.running || model.xing == last) continue;
      last = model.xing;
      if ($urandom_range(0, mean - 1) != 0) continue;
      d = model.xing + 3;
      t = d - model.cfg.at(model.xing).r3_latency() + model.cfg.at(model.xing).l1a_delay();
      if (model.open_ch.exists(t) || model.open_ch.exists(t - 1)) continue;
      schedule_r3(d, any_region_mask());
    end
  endtask

  task automatic test_strobe_phases();
    r3_begin(400_000);
    ready_mode = READY_ALWAYS;
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    fc_write(A_L1_LATENCY, 16'd40);
    fc_write(A_DEAD_TIME, 16'd1);
    r3_settings(40, 16);
    stream_start(8);
    l1a_min_spacing = 1;
    l1a_mean = 4;
    l1a_enable = 1;
    r3_source_on = 1;
    fork
      cut_r3_source(6);
    join_none
    wait_crossings(60);
    for (int p = 1; p <= 9; p++) begin
      longint at;
      at = cut_cycle(4, p);
      strobe_cuts.push_back(at);
      wait_cycle(at + 2000);
    end
    r3_source_on = 0;
    r3_end(100);
    cut_checks(9);
    require(open_events_checked > 0, "an event with hits left open by a cut");
  endtask

  // =========================================================================
  // BCRs released in crossings of one, two and three cycles, in one of one
  // cycle before another and in two of two cycles, once at the natural wrap
  // and once a crossing past it
  // =========================================================================
  // The crossing that a BCR released in r makes 0 is r + ahead, and the
  // crossing before it has BCID 3563 at the wrap or 0 past it. The first
  // cases release the BCR in the crossing that an extra strobe inserts, the
  // others in crossings that strobes cut short. Skew A is 1, so the BCR of
  // an inserted crossing, which has no frame, comes from the frame before
  // it. The last case releases a BCR in each of its two crossings, and the
  // second always counts an error, because the crossing before the one it
  // makes 0 was made 0 by the first. Tracks give primitives with
  // candidates, and CMD.CLEAR after each read makes every ORBIT_ERR and
  // ORBIT_ERR_CNT read belong to one case.
  task automatic test_strobe_bcr_cut();
    localparam int CASES = 7;
    int  first_len[CASES]  = '{1, 2, 1, 2, 3, 1, 2};
    int  second_len[CASES] = '{0, 0, 0, 0, 0, 1, 2};
    int  ahead[CASES]      = '{2, 2, 2, 2, 1, 3, 2};
    bit  inserted[CASES]   = '{1, 1, 0, 0, 0, 0, 0};
    bit  twice[CASES]      = '{0, 0, 0, 0, 0, 0, 1};
    int  cuts, extras, candidates;
    max_cycles = 700_000;
    fc_write(A_SKEW_A, 16'd1);
    cut_dense_setup();
    hits.enable    = 1;
    hits.noise_ppm = 2000;
    hits.track_ppm = 100_000;
    cuts   = 0;
    extras = 0;
    for (int k = 0; k < CASES; k++)
      for (int past = 0; past <= 1; past++) begin
        longint r, z;
        int bcid_r, prims, events, frames;
        bcid_r = (BCID_BINS - ahead[k] + past) % BCID_BINS;
        r = model.xing + 1 + (bcid_r - model.bcid_next + BCID_BINS) % BCID_BINS;
        if (r < model.xing + 8) r += BCID_BINS;
        z = r + ahead[k];
        schedule(r - 1, FC_BCR);
        if (twice[k]) schedule(r, FC_BCR);
        if (inserted[k]) begin
          strobe_extra_cycle = cycle_of(r - 1, PHASES - first_len[k]);
          extras++;
        end else begin
          strobe_cuts.push_back(cycle_of(r, first_len[k]));
          if (second_len[k] > 0) strobe_cuts.push_back(cycle_of(r, first_len[k]) + second_len[k]);
          cuts += (second_len[k] > 0) ? 2 : 1;
        end
        prims  = prims_checked;
        events = events_checked;
        frames = frames_checked;
        while (model.xing < z + 61) wait_crossings(1);

        // The case as planned, on the model's own counts
        if (model.bcid(r) != bcid_r || model.bcid(z) != 0 || model.bcid(z - 1) != (past ? 0 : BCID_LAST) ||
            (twice[k] && model.bcid(z + 1) != 0) || model.orbit_err_cnt != past + twice[k])
          fail($sformatf("case %0d/%0d: BCIDs %0d %0d %0d %0d of crossings %0d to %0d and %0d orbit errors",
                         k, past, model.bcid(r), model.bcid(z - 1), model.bcid(z), model.bcid(z + 1), r, z + 1,
                         model.orbit_err_cnt));
        $display("%s released in %s crossing %0d of length %0d%s, BCID %0d, crossing %0d made 0, %0d orbit errors",
                 twice[k] ? "BCRs" : "BCR", inserted[k] ? "inserted" : "cut", r, first_len[k],
                 (second_len[k] > 0) ? $sformatf(" before one of length %0d", second_len[k]) : "", bcid_r, z,
                 model.orbit_err_cnt);
        i2c_check(A_TIMING_STATUS, 6);
        if (prims_checked == prims || events_checked == events || frames_checked == frames)
          fail($sformatf("case %0d/%0d: no primitive, event or frame compared after the BCR", k, past));
        i2c_command(16'h0008);
        wait_crossings(10);
      end
    drain();
    final_reads();
    $display("CUTS %0d taken, %0d extra strobes, %0d L1As sent, %0d events, %0d frames, %0d primitives",
             cuts_done, extras, l1a_sent, events_checked, frames_checked, prims_checked);
    if (cuts_done != cuts) fail($sformatf("%0d cuts taken, %0d planned", cuts_done, cuts));
    if (events_checked != l1a_sent) fail($sformatf("%0d events for %0d L1As", events_checked, l1a_sent));
    candidates = 0;
    for (int c = 1; c <= 4; c++) candidates += cov.width_count(c, 1);
    require(candidates > 0, "a primitive with candidates");
  endtask
