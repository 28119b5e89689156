// ===========================================================================
// ctc_tests_refuse.svh : request admission under dense crossing cuts
// ===========================================================================

  // =========================================================================
  // Dense cuts: an L1A, an R3 and the stream requests in every crossing at
  // WIN_LEN 5 and WIN_PRE 0, a cut at phase 1 to 5 every 3 to 6 crossings
  // until every kind of request has been refused twice, then regular
  // strobes under the same load
  // =========================================================================
  bit     refuse_cuts_on;
  int     refuse_cuts_planned;
  longint refuse_cut_gap_min = -1;

  // The next cut once the one before is taken, at a random phase
  task automatic refuse_cut_source();
    longint last;
    last = -1;
    forever begin
      longint at;
      @(posedge vif.clk);
      if (!refuse_cuts_on) break;
      if (strobe_cuts.size() > 0 || cuts_done != refuse_cuts_planned) continue;
      at = cut_cycle($urandom_range(3, 6), $urandom_range(1, 5));
      if (last >= 0 && (refuse_cut_gap_min < 0 || at - last < refuse_cut_gap_min)) refuse_cut_gap_min = at - last;
      last = at;
      strobe_cuts.push_back(at);
      refuse_cuts_planned++;
    end
  endtask

  // An R3 in every crossing, three crossings ahead, whose regions leave out
  // every channel with a hit that a cut leaves open in record T, because
  // packets are compared word for word
  task automatic refuse_r3_source();
    longint last;
    last = -1;
    forever begin
      longint d, t;
      bit [MAX_CH-1:0] open;
      bit [3:0] regions;
      @(posedge vif.clk);
      if (!r3_source_on || !model.running || model.xing == last) continue;
      last = model.xing;
      d = model.xing + 3;
      t = d - model.cfg.at(model.xing).r3_latency() + model.cfg.at(model.xing).l1a_delay();
      open = '0;
      if (model.open_ch.exists(t)) open |= model.open_ch[t];
      if (model.open_ch.exists(t - 1)) open |= model.open_ch[t - 1];
      regions = '0;
      for (int c = 0; c < n_ch; c++) if (open[c]) regions[(c / 16) % 4] = 1'b1;
      if (regions == 4'hF) continue;
      schedule_r3(d, ~regions);
    end
  endtask

  function longint refusals_total();
    return model.refusals[REQ_L1A] + model.refusals[REQ_STREAM] + model.refusals[REQ_R3];
  endfunction

  // READOUT_STATUS.REFUSED against the model, where the flag held one value
  // from ten cycles before the read to its end
  task automatic refused_check(bit expected, string what);
    bit [15:0] data[$];
    bit held;
    longint lo, hi;
    held = model.admit_refused;
    lo = clock.cycle;
    i2c_read(A_READOUT_STATUS, 1, data);
    hi = clock.cycle;
    if (data.size() != 1) return;
    if (model.admit_refused != held || model.last_refusal >= lo - 10) begin
      fail($sformatf("%s: a refusal in cycle %0d falls in the read of READOUT_STATUS (%0d to %0d)", what,
                     model.last_refusal, lo, hi));
      return;
    end
    if (held != expected)
      fail($sformatf("%s: the model holds REFUSED %0d where the test expects %0d", what, held, expected));
    if (data[0][4] !== held)
      fail($sformatf("%s: READOUT_STATUS read %04h, REFUSED expected %0d", what, data[0], held));
    else reads_checked++;
  endtask

  task automatic test_strobe_cut_refuse();
    longint regular_from, refused_at_cuts, refused_at_regular, waited;
    int cuts, queue_most;
    r3_begin(600_000);
    ready_mode = READY_ALWAYS;
    hits.enable = 0;
    fc_write(A_L1_LATENCY, 16'd30);
    fc_write(A_WINDOW, 16'h0005);
    fc_write(A_DEAD_TIME, 16'd1);
    r3_settings(40, 16);
    stream_start(8);
    pulse_every_crossing = 1;
    l1a_min_spacing = 1;
    l1a_mean = 1;
    l1a_enable = 1;
    r3_source_on = 1;
    fork
      refuse_r3_source();
    join_none
    wait_crossings(100);
    if (refusals_total() != 0) fail($sformatf("%0d requests refused before the first cut", refusals_total()));

    // Dense cuts until every kind was refused at least twice. A stream
    // request arrives two cycles ahead of the L1A and R3 of its crossing,
    // after a request has usually taken its last record, so its refusals
    // are rare.
    refuse_cuts_on = 1;
    fork
      refuse_cut_source();
    join_none
    while (refuse_cuts_planned < 2000 &&
           (model.refusals[REQ_L1A] < 2 || model.refusals[REQ_STREAM] < 2 || model.refusals[REQ_R3] < 2))
      wait_crossings(1);
    refuse_cuts_on = 0;
    while (cuts_done != refuse_cuts_planned) wait_crossings(1);
    cuts = cuts_done;
    regular_from = clock.cycle;
    refused_at_cuts = refusals_total();
    wait_crossings(2);
    waited = 0;
    while (clock.cycle - model.last_refusal < 200 && waited < 2000) begin
      wait_crossings(1);
      waited++;
    end
    $display("REFUSE after %0d cuts: %0d L1As, %0d stream requests and %0d R3s refused from cycle %0d, %0d admitted waiting",
             cuts, model.refusals[REQ_L1A], model.refusals[REQ_STREAM], model.refusals[REQ_R3], model.first_refusal,
             model.admitted_waiting());
    refused_check(1, "after the cuts");
    i2c_check(A_STROBE_ERR_CNT, 1);
    if (model.strobe_err_cnt != cuts)
      fail($sformatf("model counts %0d strobe errors for %0d cuts", model.strobe_err_cnt, cuts));

    // Regular strobes under the same load: the backlog drains, then CMD.CLEAR
    waited = 0;
    while (model.admitted_waiting() > 4 && waited < 2000) begin
      wait_crossings(1);
      waited++;
    end
    if (model.admitted_waiting() > 4)
      fail($sformatf("%0d admitted requests still wait for records 2000 crossings after the last cut",
                     model.admitted_waiting()));
    refused_at_regular = refusals_total();
    $display("REFUSE backlog down to %0d in cycle %0d, %0d refused after the last cut in cycle %0d, the last in cycle %0d",
             model.admitted_waiting(), clock.cycle, refused_at_regular - refused_at_cuts, regular_from,
             model.last_refusal);

    // CMD.CLEAR while no counter moves, because the model hears of the
    // write only after its acknowledge
    l1a_enable = 0;
    r3_source_on = 0;
    waited = 0;
    while ((model.event_queue.size() > 0 || model.packet_queue.size() > 0 || model.released.size() > 0 ||
            model.r3_pending()) && waited < 2000) begin
      wait_crossings(1);
      waited++;
    end
    wait_crossings(20);
    i2c_command(16'd1 << CMD_BIT_CLEAR);
    wait_crossings(20);
    refused_check(0, "after CMD.CLEAR");

    // The same load again, in crossings of full length only
    l1a_enable = 1;
    r3_source_on = 1;
    wait_crossings(600);
    if (refusals_total() != refused_at_regular)
      fail($sformatf("%0d requests refused in crossings of full length after the backlog drained, the last in cycle %0d",
                     refusals_total() - refused_at_regular, model.last_refusal));
    refused_check(0, "600 crossings of full length under the same load");

    // Drain, then every register against the model
    r3_source_on = 0;
    r3_end(200);
    queue_most = model.request_queue_most;
    $display("REFUSE %0d cuts, closest %0d cycles apart, %0d L1As, %0d events (%0d busy), %0d frames, %0d frames lost (%0d refused), %0d packets, %0d R3s lost, request queue up to %0d, %0d open events",
             cuts, refuse_cut_gap_min, l1a_sent, events_checked, busy_events_seen, frames_checked, model.frames_lost,
             model.lost_refused, packets_checked, model.r3_lost_total, queue_most, open_events_checked);
    if (events_checked != l1a_sent) fail($sformatf("%0d events for %0d L1As", events_checked, l1a_sent));
    if (busy_events_seen < model.refusals[REQ_L1A])
      fail($sformatf("%0d busy events for %0d refused L1As", busy_events_seen, model.refusals[REQ_L1A]));
    if (model.lost_refused != model.refusals[REQ_STREAM])
      fail($sformatf("%0d frames lost at refusal for %0d refused stream requests", model.lost_refused,
                     model.refusals[REQ_STREAM]));
    if (model.run_lost) fail("RUN_LOST set with the serializer always ready");
    require(model.refusals[REQ_L1A] > 0, "a refused L1A");
    require(model.refusals[REQ_STREAM] > 0, "a refused stream request");
    require(model.refusals[REQ_R3] > 0, "a refused R3");
  endtask
