// ===========================================================================
// ctc_tests_refuse.svh : request refusals and busy-run L1IDs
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

  // The next cut once the one before is taken, gap_lo to gap_hi crossings
  // on at a random phase from 1 to phase_hi
  task automatic refuse_cut_source(int gap_lo = 3, int gap_hi = 6, int phase_hi = 5);
    longint last;
    last = -1;
    forever begin
      longint at;
      @(posedge vif.clk);
      if (!refuse_cuts_on) break;
      if (strobe_cuts.size() > 0 || cuts_done != refuse_cuts_planned) continue;
      at = cut_cycle($urandom_range(gap_lo, gap_hi), $urandom_range(1, phase_hi));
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

  // =========================================================================
  // Units on m_data
  // =========================================================================
  // Header words and trailer of every unit transferred since reset, for
  // checks that follow the numbering rules alone
  typedef struct {
    bit [31:0] head0;
    bit [31:0] head1;
    bit [31:0] trailer;
    int        words;
  } refuse_unit_t;

  refuse_unit_t units_seen[$];
  bit           units_watch_on;

  task automatic watch_units();
    refuse_unit_t u;
    u.words = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        u.words = 0;
        continue;
      end
      if (vif.data_valid !== 1'b1 || vif.data_ready !== 1'b1) continue;
      if (u.words == 0) u.head0 = vif.data;
      if (u.words == 1) u.head1 = vif.data;
      u.words++;
      if (vif.data_last === 1'b1) begin
        u.trailer = vif.data;
        units_seen.push_back(u);
        u.words = 0;
      end
    end
  endtask

  task automatic units_begin();
    if (units_watch_on) return;
    units_watch_on = 1;
    fork
      watch_units();
    join_none
  endtask

  // Events carry consecutive L1IDs from 0 and never L1ID_NA, frames and
  // packets rising numbers with LOST set exactly after a gap. After ECRs
  // only an event with L1ID_NA is checked, for L1ID 0.
  function void check_numbering(input bit after_ecrs, output int busy_na, output int frame_gaps,
                                output int packet_gaps, output int events, output int frames,
                                output int packets);
    longint next_l1id, next_frame, next_packet;
    next_l1id   = 0;
    next_frame  = 0;
    next_packet = 0;
    busy_na     = 0;
    frame_gaps  = 0;
    packet_gaps = 0;
    events      = 0;
    frames      = 0;
    packets     = 0;
    foreach (units_seen[i]) begin
      refuse_unit_t u;
      longint number, gap;
      u = units_seen[i];
      number = u.head0[23:0];
      case (u.head0[31:28])
        WT_HDR0: begin
          if (after_ecrs) begin
            if (u.head0[27] && (number != 0 || u.trailer[27:16] != 0))
              fail($sformatf("event %0d: header 0 %08h and trailer %08h with L1ID_NA", events, u.head0, u.trailer));
          end else if (u.head0[27] || number != next_l1id % L1ID_MOD || u.trailer[27:16] != 12'(next_l1id))
            fail($sformatf("event %0d: header 0 %08h and trailer %08h, expected L1ID %06h", events, u.head0,
                           u.trailer, next_l1id % L1ID_MOD));
          if (u.head1[27] && u.head1[26]) busy_na++;
          next_l1id++;
          events++;
        end
        WT_FRAME0: begin
          gap = (number - next_frame % L1ID_MOD + L1ID_MOD) % L1ID_MOD;
          if (gap > L1ID_MOD / 2) fail($sformatf("frame %06h after frame %06h", number, next_frame - 1));
          if (u.head1[27] != (gap != 0))
            fail($sformatf("frame %06h: LOST %0d after %0d frames lost", number, u.head1[27], gap));
          if (u.trailer[27:16] != 12'(number)) fail($sformatf("frame %06h: trailer %08h", number, u.trailer));
          frame_gaps += int'(gap);
          next_frame = number + 1;
          frames++;
        end
        WT_PKT0: begin
          gap = (number - next_packet % L1ID_MOD + L1ID_MOD) % L1ID_MOD;
          if (gap > L1ID_MOD / 2) fail($sformatf("packet %06h after packet %06h", number, next_packet - 1));
          if (u.head1[27] != (gap != 0))
            fail($sformatf("packet %06h: LOST %0d after %0d R3s lost", number, u.head1[27], gap));
          if (u.trailer[27:16] != 12'(number)) fail($sformatf("packet %06h: trailer %08h", number, u.trailer));
          packet_gaps += int'(gap);
          next_packet = number + 1;
          packets++;
        end
        default: fail($sformatf("unit %0d starts with %08h", i, u.head0));
      endcase
    end
  endfunction

  // =========================================================================
  // Sustained backlog: requests of every kind in every crossing at WIN_LEN
  // 5, a cut every 3 to 12 crossings for several thousand crossings, then
  // regular strobes and a drain. Two crossings or more between cuts leave
  // at least five of full length in every ten.
  // =========================================================================
  // Each cut is at phase 1, leaving one cycle, because cuts at later phases
  // at this spacing take fewer reads than the margin gives back and no
  // request is refused. +CUT_PHASE_MAX=p draws the phase from 1 to p, and
  // +CUT_GAP_MIN and +CUT_GAP_MAX the gap between cuts in crossings.
  // +STALL_XINGS=n holds m_data_ready low for n crossings from the 1000th
  // crossing of cuts, so that refused runs meet busy runs in the descriptor
  // queue, and +STALL_ECR sends an ECR in every crossing of the stall, so
  // that runs fill the last entries and L1As join the tail run anyway.
  localparam bit [23:0] STALL_ECR_RESET = 24'h6303bb;
  localparam int SUSTAINED_XINGS = 4000;

  task automatic test_refuse_sustained();
    int cuts, waited, busy_na, frame_gaps, packet_gaps, events, frames, packets, phase_max, gap_min, gap_max;
    int stall_xings;
    bit stall_ecr;
    if (!$value$plusargs("CUT_PHASE_MAX=%d", phase_max)) phase_max = 1;
    if (!$value$plusargs("CUT_GAP_MIN=%d", gap_min)) gap_min = 3;
    if (!$value$plusargs("CUT_GAP_MAX=%d", gap_max)) gap_max = 12;
    if (!$value$plusargs("STALL_XINGS=%d", stall_xings)) stall_xings = 0;
    stall_ecr = $test$plusargs("STALL_ECR");
    r3_begin(300_000);
    units_begin();
    ready_mode = READY_ALWAYS;
    hits.enable = 0;
    fc_write(A_L1_LATENCY, 16'd30);
    fc_write(A_WINDOW, 16'h0005);
    fc_write(A_DEAD_TIME, 16'd1);
    if (stall_ecr) begin
      fc_write(A_ECR_RESET_LO, STALL_ECR_RESET[15:0]);
      fc_write(A_ECR_RESET_HI, 16'(STALL_ECR_RESET[23:16]));
    end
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

    // Cuts
    refuse_cuts_on = 1;
    fork
      refuse_cut_source(gap_min, gap_max, phase_max);
    join_none
    if (stall_xings > 0) begin
      wait_crossings(1000);
      ready_mode = READY_STALL;
      for (int i = 0; i < stall_xings; i++) begin
        if (stall_ecr) extra_bits[FC_ECR] = 1;
        wait_crossings(1);
      end
      ready_mode = READY_ALWAYS;
      wait_crossings(SUSTAINED_XINGS - 1000 - stall_xings);
    end else wait_crossings(SUSTAINED_XINGS);
    refuse_cuts_on = 0;
    while (cuts_done != refuse_cuts_planned) wait_crossings(1);
    cuts = cuts_done;
    $display("SUSTAINED %0d cuts, closest %0d cycles apart: %0d L1As, %0d stream requests and %0d R3s refused, request queue up to %0d, refused queue up to %0d, run queue up to %0d with up to %0d follow-on runs, refused runs of up to %0d L1As, %0d of them entered at 112 entries or more, %0d admitted waiting",
             cuts, refuse_cut_gap_min, model.refusals[REQ_L1A], model.refusals[REQ_STREAM], model.refusals[REQ_R3],
             model.request_queue_most, model.refused_queue_most, model.run_queue_most, model.follow_on_most,
             model.refused_run_most, model.refused_runs_high, model.admitted_waiting());
    waited = 0;
    while (clock.cycle - model.last_refusal < 200 && waited < 2000) begin
      wait_crossings(1);
      waited++;
    end
    refused_check(1, "after the cuts");
    i2c_check(A_STROBE_ERR_CNT, 1);
    if (model.strobe_err_cnt != cuts)
      fail($sformatf("model counts %0d strobe errors for %0d cuts", model.strobe_err_cnt, cuts));

    // Regular strobes under the same load until the backlog drains
    waited = 0;
    while (model.admitted_waiting() > 4 && waited < 2000) begin
      wait_crossings(1);
      waited++;
    end
    if (model.admitted_waiting() > 4)
      fail($sformatf("%0d admitted requests still wait for records 2000 crossings after the last cut",
                     model.admitted_waiting()));
    wait_crossings(200);

    // Drain and every register against the model
    r3_source_on = 0;
    r3_end(1000);
    check_numbering(stall_ecr, busy_na, frame_gaps, packet_gaps, events, frames, packets);
    $display("SUSTAINED %0d L1As, %0d events (%0d busy, %0d with BCID_NA), %0d frames with %0d numbers skipped, %0d lost (%0d refused), %0d packets with %0d numbers skipped, %0d R3s lost, %0d open events",
             l1a_sent, events, busy_events_seen, busy_na, frames, frame_gaps, model.frames_lost, model.lost_refused,
             packets, packet_gaps, model.r3_lost_total, open_events_checked);
    if (events != l1a_sent || events_checked != l1a_sent)
      fail($sformatf("%0d events on m_data, %0d compared, for %0d L1As", events, events_checked, l1a_sent));
    if (!stall_ecr && (busy_na < model.refusals[REQ_L1A] || busy_na > model.refusals[REQ_L1A] + model.run_members))
      fail($sformatf("%0d busy events with BCID_NA for %0d refused L1As and %0d run members", busy_na,
                     model.refusals[REQ_L1A], model.run_members));
    if (frames + model.frames_lost != model.frame_counter)
      fail($sformatf("%0d frames sent and %0d lost of %0d numbered", frames, model.frames_lost, model.frame_counter));
    if (frame_gaps > model.frames_lost)
      fail($sformatf("%0d frame numbers skipped for %0d frames lost", frame_gaps, model.frames_lost));
    if (model.lost_refused != model.refusals[REQ_STREAM])
      fail($sformatf("%0d frames lost at refusal for %0d refused stream requests", model.lost_refused,
                     model.refusals[REQ_STREAM]));
    if (packets + model.r3_lost_total != model.r3_accepted)
      fail($sformatf("%0d packets sent and %0d R3s lost of %0d accepted", packets, model.r3_lost_total,
                     model.r3_accepted));
    if (packet_gaps > model.r3_lost_total)
      fail($sformatf("%0d request numbers skipped for %0d R3s lost", packet_gaps, model.r3_lost_total));
    if (model.run_lost && !stall_ecr) fail("RUN_LOST set with no ECR sent");
    if (stall_ecr) require(model.run_lost, "RUN_LOST after ECRs in every crossing of a stall");
    require(model.refusals[REQ_L1A] > 0, "a refused L1A");
    require(model.refusals[REQ_R3] > 0, "a refused R3");
    if (gap_max <= 3) require(model.refused_run_most >= 2, "a refused run of two L1As");
    if (stall_xings > 0) require(model.refused_runs_high > 0, "a refused run entering at 112 entries or more");
  endtask

  // =========================================================================
  // L1ID_NA in one stall: 120 L1As fill the slots and the entries, then 17
  // frames with an ECR and an L1A, each followed by a frame with an L1A
  // =========================================================================
  // The stall alone decides every descriptor outcome, because no trailer
  // transfers. The first event's descriptor is taken two cycles after it
  // enters and every later one stays in use, the first 16 L1As hold the 16
  // slots, and each L1A enters ahead of the next one's decision. The L1IDs
  // follow the event counter and ECR_RESET.
  localparam bit [23:0] NA_ECR_RESET = 24'h6303bb;

  function void predict_stall(int l1ids[$], output bit l1id_na[$], output bit run_lost);
    bit run[$];
    bit flagged[$];
    int next[$];
    int used, tail;
    run_lost = 0;
    l1id_na.delete();
    foreach (l1ids[k]) begin
      bit slotted;
      used = run.size() - ((k > 0) ? 1 : 0);
      tail = run.size() - 1;
      slotted = k < EVENT_SLOTS;
      if (slotted && used < DESC_ENTRIES - 1 || !slotted && used < DESC_SINGLE) begin
        run.push_back(0);
        flagged.push_back(0);
        next.push_back(0);
      end else if (run[tail] && !flagged[tail] && next[tail] == l1ids[k]) begin
        next[tail] = (l1ids[k] + 1) % L1ID_MOD;
      end else if (used < DESC_ENTRIES) begin
        run.push_back(1);
        flagged.push_back(0);
        next.push_back((l1ids[k] + 1) % L1ID_MOD);
      end else begin
        flagged[tail] = 1;
        run_lost = 1;
      end
      l1id_na.push_back(run[run.size() - 1] && flagged[run.size() - 1]);
    end
  endfunction

  task automatic test_busy_ecr_na();
    int l1ids[$];
    bit expect_na[$];
    bit expect_run_lost;
    bit [15:0] status[$];
    int counter, na_seen, na_expected, events;
    max_cycles = 400_000;
    units_begin();
    fc_write(A_L1_LATENCY, 16'd20);
    fc_write(A_ECR_RESET_LO, NA_ECR_RESET[15:0]);
    fc_write(A_ECR_RESET_HI, 16'(NA_ECR_RESET[23:16]));
    fc_flush();
    fc_commit_now();
    ready_mode = READY_STALL;
    counter = 0;
    repeat (120) begin
      l1ids.push_back(counter);
      counter = (counter + 1) % L1ID_MOD;
      send_l1a(1);
    end
    repeat (17) begin
      counter = NA_ECR_RESET;
      extra_bits[FC_ECR] = 1;
      l1ids.push_back(counter);
      counter = (counter + 1) % L1ID_MOD;
      send_l1a(1);
      l1ids.push_back(counter);
      counter = (counter + 1) % L1ID_MOD;
      send_l1a(1);
    end
    predict_stall(l1ids, expect_na, expect_run_lost);

    // Every L1A released and entered before the serializer resumes
    wait_crossings(60);
    i2c_read(A_READOUT_STATUS, 1, status);
    if (status.size() != 1 || status[0][0] !== expect_run_lost)
      fail($sformatf("READOUT_STATUS read %04h in the stall, RUN_LOST expected %0d",
                     (status.size() > 0) ? status[0] : 16'hXXXX, expect_run_lost));
    if (model.run_lost != expect_run_lost)
      fail($sformatf("the model holds RUN_LOST %0d where the stall gives %0d", model.run_lost, expect_run_lost));
    ready_mode = READY_ALWAYS;
    drain();
    final_reads();

    // Every header 0 and trailer against the L1ID its L1A took at release
    na_seen = 0;
    na_expected = 0;
    events = 0;
    foreach (units_seen[i]) begin
      refuse_unit_t u;
      bit [31:0] head0, trailer;
      int k;
      u = units_seen[i];
      if (u.head0[31:28] != WT_HDR0) begin
        fail($sformatf("unit %0d starts with %08h, not an event header", i, u.head0));
        continue;
      end
      k = events++;
      if (k >= l1ids.size()) begin
        fail($sformatf("event %0d (header 0 %08h) beyond the %0d L1As sent", k, u.head0, l1ids.size()));
        continue;
      end
      head0   = {WT_HDR0, expect_na[k], 3'd0, expect_na[k] ? 24'd0 : 24'(l1ids[k])};
      trailer = {WT_TRAILER, expect_na[k] ? 12'd0 : 12'(l1ids[k]), 16'(u.words)};
      if (u.head0 !== head0 || u.trailer !== trailer)
        fail($sformatf("event %0d: header 0 %08h and trailer %08h, expected %08h and %08h", k, u.head0, u.trailer,
                       head0, trailer));
      if (u.head0[27]) na_seen++;
      if (expect_na[k]) na_expected++;
    end
    $display("SUMMARY %s events=%0d L1As=%0d L1ID_NA seen=%0d expected=%0d RUN_LOST=%0d", test_name, events,
             l1ids.size(), na_seen, na_expected, expect_run_lost);
    if (events != l1ids.size()) fail($sformatf("%0d events for %0d L1As", events, l1ids.size()));
    require(na_expected > 0, "an L1A that joins a run at 128 entries out of sequence");
  endtask
