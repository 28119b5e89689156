// ===========================================================================
// ctc_tests_r3.svh : regional readout request tests and targets
// ===========================================================================

  // =========================================================================
  // Packet watch
  // =========================================================================
  // Every packet on m_data is also checked here against rules of its own
  // format that need no model: markers, region, word count, and the request
  // numbers, which may skip only where header 1 carries LOST.
  typedef struct {
    int       number;
    bit [3:0] mask;
    bit       lost;
    bit       floss;
    bit       nodata;
    bit       dbe;
    int       count;
    int       words;
    longint   cycle;
  } r3_packet_t;

  ctc_r3_coverage r3_cov = new();
  r3_packet_t     r3_seen[$];
  bit [31:0]      r3_unit[$];
  int             r3_kinds[$];
  int             r3_prev_number = -1;
  int             r3_watch_packets;
  int             r3_watch_gaps;
  int             r3_watch_faults;
  int             r3_watch_units;
  int             r3_write_pos;
  bit             r3_watch_on;

  function bit r3_in_region(int channel, bit [3:0] mask);
    return mask[(channel / 16) % 4];
  endfunction

  function void r3_packet_fault(string why);
    string seen;
    seen = "";
    foreach (r3_unit[i]) if (i < 48) seen = {seen, $sformatf(" %08h", r3_unit[i])};
    r3_watch_faults++;
    fail($sformatf("packet format: %s\n  seen %0d words:%s", why, r3_unit.size(), seen));
  endfunction

  function void r3_packet_done(longint n);
    r3_packet_t p;
    bit [31:0] h1, xw;
    int size, i, kept, expected;
    bit gap;
    size = r3_unit.size();
    if (size < 4) begin
      r3_packet_fault("fewer than 4 words");
      return;
    end
    h1 = r3_unit[1];
    xw = r3_unit[2];
    p.number = int'(r3_unit[0][23:0]);
    p.mask   = r3_unit[0][27:24];
    p.lost   = h1[27];
    p.floss  = h1[26];
    p.nodata = h1[25];
    p.dbe    = h1[24];
    p.count  = int'(xw[20:12]);
    p.words  = size;
    p.cycle  = n;
    r3_watch_packets++;

    // Header words and the crossing word
    if (p.mask == 0) r3_packet_fault("region mask 0");
    if (h1[31:28] != WT_PKT1 || h1[20:12] != 0) r3_packet_fault("header 1");
    if ((p.nodata || p.dbe) && h1[11:0] != 0) r3_packet_fault("BCID of a no-data or double-error record");
    if (xw[31:28] != WT_XING || xw[27:25] != 0) r3_packet_fault("crossing word");
    if ({xw[24:22], xw[21]} != {h1[25:24], h1[22], h1[21]} || xw[11:0] != h1[11:0]) r3_packet_fault("crossing word flags or BCID against header 1");

    // Hit and map words
    i = 3;
    if (p.nodata || p.dbe) begin
      if (size != 4) r3_packet_fault("words after the crossing word of a no-data or double-error record");
    end else begin
      int previous;
      previous = -1;
      kept = 0;
      while (i < size - 1 && r3_unit[i][31:28] == WT_HIT && kept < REC_SLOTS) begin
        int c;
        c = int'(r3_unit[i][23:16]);
        if (!r3_in_region(c, p.mask)) r3_packet_fault($sformatf("hit of channel %0d outside the region", c));
        if (c <= previous) r3_packet_fault("hits out of slot order");
        previous = c;
        kept++;
        i++;
      end
      if (h1[22]) begin
        int ones;
        ones = 0;
        for (int j = 0; j < n_ch / 32; j++) begin
          bit [31:0] w;
          if (i >= size - 1) begin
            r3_packet_fault("map words missing");
            break;
          end
          w = r3_unit[i];
          for (int b = 0; b < 32; b++)
            if (w[b] && !r3_in_region(32 * j + b, p.mask))
              r3_packet_fault($sformatf("map bit of channel %0d outside the region", 32 * j + b));
          ones += $countones(w);
          i++;
        end
        if (ones != p.count) r3_packet_fault($sformatf("map words hold %0d hits, COUNT %0d", ones, p.count));
        if (kept > p.count) r3_packet_fault("more hit words than COUNT");
      end else if (kept != p.count) r3_packet_fault($sformatf("%0d hit words, COUNT %0d", kept, p.count));
      if (i != size - 1) r3_packet_fault("words after the block");
    end

    // Trailer
    if (r3_unit[size - 1] !== {WT_TRAILER, 12'(p.number), 16'(size)}) r3_packet_fault("trailer");

    // Request numbers: one more than the last unless R3s were lost between
    expected = (r3_prev_number < 0) ? 0 : (r3_prev_number + 1) % L1ID_MOD;
    gap = (p.number != expected);
    if (gap) r3_watch_gaps++;
    if (gap != p.lost) begin
      r3_watch_faults++;
      fail($sformatf("packet %06h after %06h carries LOST=%0d", p.number,
                     (r3_prev_number < 0) ? 24'hFFFFFF : 24'(r3_prev_number), p.lost));
    end
    r3_prev_number = p.number;
    r3_cov.sample_packet(h1, gap);
    r3_seen.push_back(p);
  endfunction

  // Alternation: four units in a row that change kind each time
  function void r3_unit_done(longint n);
    int kind;
    r3_watch_units++;
    kind = (r3_unit[0][31:28] == WT_PKT0) ? 1 : 0;
    if (kind == 1) r3_packet_done(n);
    r3_kinds.push_back(kind);
    if (r3_kinds.size() > 4) void'(r3_kinds.pop_front());
    if (r3_kinds.size() == 4 && r3_kinds[0] != r3_kinds[1] && r3_kinds[1] != r3_kinds[2] &&
        r3_kinds[2] != r3_kinds[3])
      r3_cov.sample(ctc_r3_coverage::ALTERNATION);
  endfunction

  // The frame of input A in phase 0, followed through the write sequence
  function void r3_watch_frame();
    bit [10:0] d;
    if (vif.fcmd_valid !== 1'b1 || ctc_frame_code::decode(vif.fcmd_frame, d) == FRAME_DOUBLE) begin
      r3_write_pos = 0;
      return;
    end
    if (d[FC_WR_FIRST] && !d[FC_WR_VALID]) begin
      if (d[10:7] == 0) r3_write_pos = 0;
      else begin
        if (d[FC_L1A]) r3_cov.sample(ctc_r3_coverage::WITH_L1A);
        if (r3_write_pos > 0) r3_cov.sample_pause(r3_write_pos);
      end
    end else if (d[FC_WR_VALID]) begin
      if (d[FC_WR_FIRST]) r3_write_pos = 1;
      else if (r3_write_pos > 0) r3_write_pos = (r3_write_pos == 7) ? 0 : r3_write_pos + 1;
    end else r3_write_pos = 0;
  endfunction

  task automatic r3_watch();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        r3_unit.delete();
        r3_kinds.delete();
        r3_prev_number = -1;
        r3_write_pos = 0;
        continue;
      end
      if (vif.bc_strobe === 1'b1) r3_watch_frame();
      if (vif.data_valid === 1'b1 && vif.data_ready === 1'b1) begin
        r3_unit.push_back(vif.data);
        if (vif.data_last === 1'b1) begin
          r3_unit_done(clock.cycle);
          r3_unit.delete();
        end
      end
    end
  endtask

  // =========================================================================
  // Helpers
  // =========================================================================
  task automatic r3_begin(longint cycles);
    max_cycles = cycles;
    if (!r3_watch_on) begin
      r3_watch_on = 1;
      fork
        r3_watch();
      join_none
    end
  endtask

  function bit [3:0] any_region_mask();
    return 4'($urandom_range(1, 15));
  endfunction

  // Decode crossing of an R3 that reads record t, with the settings of now
  function longint r3_decode_for(longint t);
    ctc_settings s;
    s = model.cfg.at(model.xing);
    return t + s.r3_latency() - s.l1a_delay();
  endfunction

  task automatic wait_past(longint x);
    while (model.xing <= x) wait_crossings(1);
  endtask

  function void r3_summary();
    longint accepted;
    accepted = model.r3_accepted;
    $display("SUMMARY %s r3 accepted=%0d packets=%0d watched=%0d format_faults=%0d lost=%0d gaps=%0d lost_flags=%0d floss_flags=%0d mask0=%0d latency_max=%0.1f latency_mean=%0.1f over64=%0d boundaries=%0d after_packet=%0d",
             test_name, accepted, packets_checked, r3_watch_packets, r3_watch_faults, model.r3_lost_total, r3_watch_gaps,
             r3_lost_flags_seen, r3_floss_flags_seen, model.r3_mask0_total, pkt_latency_max,
             pkt_latency_mean(), pkt_latency_over(64), boundaries_checked, packets_after_packet);
    r3_cov.report();
  endfunction

  // Drain, final reads and the goals every R3 test shares
  task automatic r3_end(int min_packets);
    drain();
    wait_crossings(20);
    final_reads();
    r3_check_regs();
    r3_summary();
    if (packets_checked < min_packets)
      fail($sformatf("only %0d packets compared, %0d needed", packets_checked, min_packets));
    if (r3_watch_packets != packets_checked)
      fail($sformatf("%0d packets on m_data, %0d compared", r3_watch_packets, packets_checked));
  endtask

  // Reads registers while nothing moves them and compares every word with
  // the given values
  task automatic r3_read_expect(bit [15:0] pointer, bit [15:0] expected[$], string what);
    bit [15:0] data[$];
    i2c_read(pointer, expected.size(), data);
    foreach (expected[i]) begin
      if (i >= data.size() || data[i] !== expected[i])
        fail($sformatf("%s: register %04h read %04h, expected %04h", what, pointer + i,
                       (i < data.size()) ? data[i] : 16'hXXXX, expected[i]));
      else reads_checked++;
    end
  endtask

  task automatic r3_read_one(bit [15:0] address, output bit [15:0] value);
    bit [15:0] data[$];
    i2c_read(address, 1, data);
    value = (data.size() > 0) ? data[0] : 16'hFFFF;
  endtask

  // =========================================================================
  // R3s alone, random masks, latencies and buffers
  // =========================================================================
  task automatic test_r3_basic();
    int r3_latency_value, buffers;
    if (!this.randomize()) fail("knob randomization failed");
    r3_begin(1_500_000);
    hits.noise_ppm = $urandom_range(5000, 40000);
    hits.track_ppm = 20000;
    ready_mode = ($urandom_range(0, 1) == 0) ? READY_ALTERNATE : READY_ALWAYS;
    apply_knobs();
    fc_write(A_L1A_DELAY, 16'($urandom_range(0, 15)));
    r3_latency_value = $urandom_range(16, 480);
    buffers = $urandom_range(1, 16);
    r3_commit(r3_latency_value, buffers);
    $display("R3 latency=%0d buffers=%0d l1a_delay=%0d noise=%0d ppm ready=%s", r3_latency_value, buffers,
             model.cfg.at(model.xing).l1a_delay(), hits.noise_ppm, ready_mode.name());
    r3_enable = 1;
    for (int i = 0; i < 4; i++) begin
      r3_mean = $urandom_range(3, 20);
      wait_crossings(1500);
      r3_check_regs();
    end
    r3_end(200);
  endtask

  // =========================================================================
  // R3s with L1As, in the same frames too
  // =========================================================================
  task automatic test_r3_l1a();
    if (!this.randomize()) fail("knob randomization failed");
    r3_begin(1_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALTERNATE;
    apply_knobs();
    r3_commit($urandom_range(16, 480), 8);
    l1a_enable = 1;
    l1a_mean = 20;
    r3_enable = 1;
    r3_mean = 8;
    for (int i = 0; i < 60; i++) begin
      longint x;
      x = model.xing + $urandom_range(5, 60);
      schedule_r3(x, any_region_mask(), 11'(1 << FC_L1A));
      wait_past(x);
      if (i % 20 == 19) r3_check_regs();
    end
    r3_end(300);
    if (events_checked < 200) fail($sformatf("only %0d events compared", events_checked));
    if (r3_cov.count(ctc_r3_coverage::WITH_L1A) < 60) fail("fewer R3 frames with an L1A than scheduled");
  endtask

  // =========================================================================
  // R3s while streaming, with L1As
  // =========================================================================
  task automatic test_r3_stream();
    int slots;
    if (!this.randomize()) fail("knob randomization failed");
    r3_begin(1_500_000);
    slots = $urandom_range(1, 16);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;
    apply_knobs();
    r3_commit($urandom_range(16, 480), 8);
    stream_start(slots);
    l1a_enable = 1;
    l1a_mean = 40;
    r3_enable = 1;
    r3_mean = 10;
    stream_traffic(5000, 5);
    r3_end(300);
    require_frames(1000);
    if (events_checked < 60) fail($sformatf("only %0d events compared", events_checked));
    require(r3_cov.count(ctc_r3_coverage::ALTERNATION) > 0, "packets alternating with events or frames");
  endtask

  // =========================================================================
  // R3s, L1As and streaming with m_data_ready at random
  // =========================================================================
  task automatic test_r3_backpressure();
    r3_begin(2_000_000);
    hits.noise_ppm = 30000;
    hits.track_ppm = 20000;
    ready_mode = READY_RANDOM;
    r3_commit($urandom_range(40, 480), $urandom_range(4, 16));
    stream_start($urandom_range(1, 16));
    l1a_enable = 1;
    l1a_mean = 20;
    r3_enable = 1;
    r3_mean = 6;
    for (int i = 0; i < 12; i++) begin
      ready_pct = $urandom_range(25, 90);
      wait_crossings(500);
      if (i % 4 == 3) r3_check_regs();
    end
    r3_end(400);
    require(boundaries_checked > 0, "a boundary with the priority rule checked");
    require(r3_cov.count(ctc_r3_coverage::ALTERNATION) > 0, "packets alternating with events or frames");
  endtask

  // =========================================================================
  // Reset under R3 traffic
  // =========================================================================
  task automatic test_r3_reset();
    r3_begin(2_000_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_RANDOM;
    ready_pct = 60;
    for (int i = 0; i < 3; i++) begin
      int start_packets;
      r3_commit($urandom_range(16, 480), $urandom_range(1, 16));
      l1a_enable = 1;
      l1a_mean = 10;
      r3_enable = 1;
      r3_mean = 3;
      wait_crossings(500 + $urandom_range(0, 300));
      start_packets = packets_checked;
      if (start_packets == 0) fail("no packet before the reset");
      reset_now();
      r3_enable = 0;
      l1a_enable = 0;
      wait_crossings(30);
      r3_check_regs();
      i2c_check(A_R3_LATENCY, 2);
      i2c_check(A_ACTIVE | A_R3_LATENCY, 2);
    end
    r3_enable = 1;
    l1a_enable = 1;
    wait_crossings(800);
    r3_end(300);
    if (resets_done < 4) fail("fewer resets than planned");
    require(packets_since_reset > 0, "a packet after the last reset");
  endtask

  // =========================================================================
  // Register access in the first cycle after reset
  // =========================================================================
  // The registers are moved away from their reset values, then a read of
  // one group begins in the first cycle after reset. The values are the
  // model's, and the model's must be the reset values of the register table.
  task automatic r3_first_read(bit [15:0] pointer, int count, bit [15:0] reset_value[$]);
    bit [15:0] data[$];
    bit ok;
    i2c.read(pointer, count, data, ok);
    if (!ok || data.size() != count) begin
      fail($sformatf("read of %04h in the first cycle after reset not acknowledged", pointer));
      return;
    end
    foreach (data[i]) begin
      bit [15:0] expected;
      if (!model.read_register(pointer + i, expected)) begin
        fail($sformatf("register %04h unknown to the model after reset", pointer + i));
        continue;
      end
      if (expected !== reset_value[i])
        fail($sformatf("model register %04h is %04h after reset, %04h in the register table", pointer + i,
                       expected, reset_value[i]));
      if (data[i] !== expected)
        fail($sformatf("register %04h read %04h in the first access after reset, expected %04h", pointer + i,
                       data[i], expected));
      else reads_checked++;
    end
  endtask

  task automatic r3_move_registers();
    bit [15:0] value;
    r3_commit(100, 1);
    ready_mode = READY_STALL;
    r3_enable = 1;
    r3_mean = 2;
    r3_mask0_ppm = 200000;
    wait_crossings(200);
    r3_enable = 0;
    r3_mask0_ppm = 0;
    ready_mode = READY_ALWAYS;
    wait_crossings(600);
    if (model.r3_counter == 0 || model.r3_lost_cnt == 0 || model.r3_mask_err_cnt == 0)
      fail($sformatf("R3 registers not moved before the reset: number %0d lost %0d mask errors %0d",
                     model.r3_counter, model.r3_lost_cnt, model.r3_mask_err_cnt));
  endtask

  task automatic test_r3_first_access();
    r3_begin(1_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    for (int round = 0; round < 5; round++) begin
      r3_move_registers();
      reset_now();
      case (round)
        0: r3_first_read(A_R3_LATENCY, 2, '{16'd400, 16'd8});
        1: r3_first_read(A_R3_NUM_LO, 3, '{16'd0, 16'd0, 16'd0});
        2: r3_first_read(A_R3_LOST_CNT, 1, '{16'd0});
        3: r3_first_read(A_ACTIVE | A_R3_LATENCY, 2, '{16'd400, 16'd8});
        default: begin
          bit [15:0] data[$];
          bit ok;
          i2c.read(A_TIMING_STATUS, 1, data, ok);
          if (!ok || data.size() != 1 || data[0][6] !== 1'b0)
            fail($sformatf("TIMING_STATUS in the first access after reset: %p", data));
          else reads_checked++;
          i2c.read(A_READOUT_STATUS, 1, data, ok);
          if (!ok || data.size() != 1 || data[0][3] !== 1'b0)
            fail($sformatf("READOUT_STATUS in the first access after reset: %p", data));
          else reads_checked++;
        end
      endcase
      r3_check_regs();
    end
    r3_enable = 1;
    r3_mean = 10;
    wait_crossings(600);
    r3_end(50);
    if (resets_done < 6) fail("fewer resets than planned");
  endtask

  // =========================================================================
  // R3 inside an addressed write at each frame position
  // =========================================================================
  // Each write sets R3_LATENCY in the shadow and is read back. The R3 is
  // placed after write frame 0 (before the sequence) to 8 (after it), and
  // neither the write nor the R3 may be lost.
  task automatic test_r3_write_pause();
    bit [15:0] write_errors, value;
    r3_begin(2_000_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;
    r3_commit(200, 16);
    l1a_enable = 1;
    l1a_mean = 20;
    r3_read_one(A_WRITE_ERR_CNT, write_errors);
    for (int round = 0; round < 3; round++)
      for (int after = 0; after <= 8; after++) begin
        bit [15:0] data;
        data = 16'($urandom_range(16, 480));
        if (round == 2) begin
          longint x;
          x = model.xing + 20;
          schedule_write_r3(x, A_R3_LATENCY, data, after, any_region_mask());
          wait_past(x + 10);
        end else begin
          fc_write_r3(A_R3_LATENCY, data, after, any_region_mask());
          fc_flush();
        end
        wait_crossings(2);
        r3_read_expect(A_R3_LATENCY, '{data}, $sformatf("write with an R3 after frame %0d", after));
      end
    i2c_check(A_R3_LATENCY, 1);
    r3_read_expect(A_WRITE_ERR_CNT, '{write_errors}, "write errors after the paused writes");

    // Random R3s pause queued writes as well
    r3_enable = 1;
    r3_mean = 2;
    for (int i = 0; i < 20; i++) begin
      bit [15:0] data;
      data = 16'($urandom_range(16, 480));
      fc_write(A_R3_LATENCY, data);
      fc_flush();
      wait_crossings(2);
      r3_read_expect(A_R3_LATENCY, '{data}, "write with random R3s");
    end
    r3_enable = 0;
    r3_read_expect(A_WRITE_ERR_CNT, '{write_errors}, "write errors after the writes with random R3s");
    r3_end(60);
    for (int p = 1; p <= 7; p++)
      require(r3_cov.count(ctc_r3_coverage::r3_bin_t'(int'(ctc_r3_coverage::PAUSE_1) + p - 1)) > 0,
              $sformatf("an R3 after write frame %0d", p));
  endtask

  // =========================================================================
  // Dropped and missing frames before an R3: no number, FRAME_LOSS next
  // =========================================================================
  // Frames are sent in every crossing, so a crossing without a used frame
  // comes only from the test. Each round sends R3 A, then a double-error R3
  // frame, a missing frame or nothing, then R3 B. B carries FRAME_LOSS
  // exactly when a frame was lost, and the numbers never skip.
  task automatic test_r3_dbe();
    int expect_floss[$];
    int first, dropped, missing;
    r3_begin(1_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;
    frame_every_crossing = 1;
    r3_commit(60, 16);
    l1a_enable = 1;
    l1a_mean = 30;
    wait_crossings(20);
    first = r3_seen.size();
    for (int i = 0; i < 45; i++) begin
      longint x;
      x = model.xing + $urandom_range(5, 20);
      schedule_r3(x, any_region_mask());
      case (i % 3)
        0: begin
          schedule_r3_dbe(x + 2, any_region_mask());
          dropped++;
        end
        1: begin
          schedule_missing(x + 2);
          missing++;
        end
        default: ;
      endcase
      schedule_r3(x + 4, any_region_mask());
      expect_floss.push_back(0);
      expect_floss.push_back(i % 3 != 2);
      wait_past(x + 6);
    end
    r3_end(90);
    if (r3_seen.size() - first != expect_floss.size())
      fail($sformatf("%0d packets after the first round began, %0d R3s scheduled", r3_seen.size() - first,
                     expect_floss.size()));
    else
      foreach (expect_floss[k]) begin
        r3_packet_t p;
        p = r3_seen[first + k];
        // The first R3 follows crossings that the test did not set up
        if (k == 0) continue;
        if (p.floss != expect_floss[k])
          fail($sformatf("packet %06h: FRAME_LOSS=%0d, expected %0d (round %0d)", p.number, p.floss,
                         expect_floss[k], k / 2));
        if (p.number != r3_seen[first + k - 1].number + 1)
          fail($sformatf("packet %06h follows %06h", p.number, r3_seen[first + k - 1].number));
      end
    $display("R3 dbe: %0d dropped R3 frames, %0d missing frames, %0d packets with FRAME_LOSS", dropped, missing,
             r3_floss_flags_seen);
    if (model.r3_lost_total != 0) fail("R3s lost with 16 buffers and the serializer always ready");
    require(r3_cov.count(ctc_r3_coverage::PKT_FRAME_LOSS) >= 30, "a packet with FRAME_LOSS after each lost frame");
  endtask

  // =========================================================================
  // Lost R3s at a full buffer pool, R3_BUFFERS 1 and 16
  // =========================================================================
  // The serializer stalls while R3s keep coming, so every buffer is held
  // and later R3s are lost. The pending LOST flag must reach the next R3
  // that takes a buffer, which the watch checks through the numbers. A
  // CMD.CLEAR between a loss and that R3 leaves the flag waiting.
  task automatic test_r3_lost();
    int settings[2] = '{1, 16};
    r3_begin(2_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    l1a_mean = 30;
    foreach (settings[k]) begin
      longint lost;
      r3_commit(100, settings[k]);
      for (int round = 0; round < 3; round++) begin
        lost = model.r3_lost_total;
        ready_mode = READY_STALL;
        l1a_enable = 1;
        r3_enable = 1;
        r3_mean = 2;
        wait_crossings(40 + 4 * settings[k]);
        r3_enable = 0;
        l1a_enable = 0;
        if (round == 2) begin
          // Clear while the flag waits, then an R3 after the buffers free
          wait_crossings(20);
          if (!model.r3_pending_lost) fail("no LOST flag waiting before the clear");
          i2c_write(A_CMD, '{16'h0008});
          i2c_check(A_R3_LOST_CNT, 1);
          i2c_check(A_READOUT_STATUS, 1);
        end
        ready_mode = READY_ALWAYS;
        wait_crossings(300);
        r3_enable = 1;
        wait_crossings(100);
        r3_enable = 0;
        wait_crossings(300);
        r3_check_regs();
        $display("R3 buffers=%0d round %0d: %0d R3s lost so far, %0d LOST flags seen, most buffers held %0d",
                 settings[k], round, model.r3_lost_total, r3_lost_flags_seen, model.r3_held_max);
        if (model.r3_lost_total == lost) fail($sformatf("no R3 lost with %0d buffers", settings[k]));
      end
    end
    r3_end(100);
    require(r3_cov.count(ctc_r3_coverage::LOST_DELIVERED) >= 6, "a LOST flag delivered after each round");
    if (r3_watch_gaps == 0) fail("no gap in the request numbers");
    if (model.r3_held_max != 16) fail($sformatf("at most %0d buffers held with 16 allowed", model.r3_held_max));
  endtask

  // =========================================================================
  // Mask 0 inside and outside an addressed write
  // =========================================================================
  task automatic test_r3_mask0();
    bit [15:0] write_errors, mask_errors, number_lo, old, value;
    int broken, outside;
    r3_begin(1_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;
    l1a_enable = 1;
    l1a_mean = 30;
    r3_commit(150, 8);
    r3_read_one(A_WRITE_ERR_CNT, write_errors);
    r3_read_one(A_R3_MASK_ERR_CNT, mask_errors);
    r3_read_one(A_R3_NUM_LO, number_lo);
    old = 16'd150;

    // Outside a write, alone and with other commands
    for (int i = 0; i < 12; i++) begin
      longint x;
      x = model.xing + $urandom_range(5, 30);
      schedule_r3(x, 4'h0, (i % 3 == 0) ? 11'(1 << FC_L1A) : 11'h0);
      wait_past(x + 2);
      outside++;
    end
    wait_crossings(10);
    r3_read_expect(A_R3_MASK_ERR_CNT, '{16'(mask_errors + outside)}, "mask errors outside writes");
    r3_read_expect(A_WRITE_ERR_CNT, '{write_errors}, "write errors after mask-0 frames outside writes");
    r3_read_expect(A_R3_NUM_LO, '{number_lo}, "request number after mask-0 frames");
    i2c_check(A_TIMING_STATUS, 1);

    // Inside a write: the write is broken and counted
    for (int after = 1; after <= 7; after++) begin
      bit [15:0] data;
      data = 16'($urandom_range(16, 480));
      if (after % 2 == 0) fc_write_r3(A_R3_LATENCY, data, after, 4'h0);
      else begin
        longint x;
        x = model.xing + 20;
        schedule_write_r3(x, A_R3_LATENCY, data, after, 4'h0);
        wait_past(x + 10);
      end
      fc_flush();
      wait_crossings(2);
      broken++;
      r3_read_expect(A_R3_LATENCY, '{old}, $sformatf("write broken by mask 0 after frame %0d", after));
    end
    // The write frames left after the break are counted too, so only the
    // least is checked here and the model gives the value
    r3_read_one(A_WRITE_ERR_CNT, value);
    if (value < write_errors + broken)
      fail($sformatf("WRITE_ERR_CNT %0d after %0d broken writes, %0d before", value, broken, write_errors));
    i2c_check(A_WRITE_ERR_CNT, 1);
    write_errors = value;
    r3_read_expect(A_R3_MASK_ERR_CNT, '{16'(mask_errors + outside + broken)}, "mask errors in all");

    // Just before and just after a write, which completes
    for (int after = 0; after <= 8; after += 8) begin
      bit [15:0] data;
      data = 16'($urandom_range(16, 480));
      fc_write_r3(A_R3_LATENCY, data, after, 4'h0);
      fc_flush();
      wait_crossings(2);
      outside++;
      old = data;
      r3_read_expect(A_R3_LATENCY, '{data}, $sformatf("write with a mask-0 frame at position %0d", after));
    end
    r3_read_expect(A_WRITE_ERR_CNT, '{write_errors}, "write errors after the completed writes");
    r3_read_expect(A_R3_MASK_ERR_CNT, '{16'(mask_errors + outside + broken)}, "mask errors in all");
    i2c_check(A_TIMING_STATUS, 6);

    // Random mask-0 frames among R3s
    r3_enable = 1;
    r3_mean = 5;
    r3_mask0_ppm = 200000;
    wait_crossings(2000);
    r3_mask0_ppm = 0;
    r3_end(200);
    if (model.r3_mask0_total < outside + broken + 50)
      fail($sformatf("only %0d mask-0 frames in the model", model.r3_mask0_total));
  endtask

  // =========================================================================
  // R3s reading no-data, truncated and double-error records
  // =========================================================================
  task automatic test_r3_records();
    int sizes[3] = '{33, 48, 64};
    int words;
    r3_begin(1_500_000);
    words = (n_ch + 439 + 63) / 64;
    k0 = 8;
    latency = 24;
    ready_mode = READY_ALWAYS;
    aligned_setup(1, 16'h0013, latency);
    r3_commit(30, 16);
    hits.enable = 1;
    quiet(0);

    // Truncated records, read with random masks and with every region
    foreach (sizes[k])
      for (int i = 0; i < 3; i++) begin
        longint d;
        int channels[$];
        quiet(1);
        d = next_reachable();
        pick_channels(sizes[k], channels);
        foreach (channels[j]) hits.add_aligned(channels[j], bunch_for(d), 6);
        schedule_r3(r3_decode_for(d), (i == 0) ? 4'hF : any_region_mask());
        wait_past(d + 6);
        quiet(0);
        wait_crossings(40);
      end

    // Double-error records, some with a corrected word as well, and
    // records with a corrected word only
    for (int i = 0; i < 24; i++) begin
      longint x;
      int word;
      x = model.xing - 8;
      if (model.record[x].dbe || model.record[x].sbe_words > 0) begin
        wait_crossings(3);
        continue;
      end
      word = $urandom_range(0, words - 1);
      if (i % 3 != 2) begin
        int a, b;
        a = $urandom_range(0, 71);
        b = (a + $urandom_range(1, 71)) % 72;
        flip(x % 512, 72 * word + a);
        flip(x % 512, 72 * word + b);
        model.record[x].dbe = 1;
        model.record[x].dbe_words++;
        if (i % 2 == 0) begin
          flip(x % 512, 72 * ((word + 1) % words) + $urandom_range(0, 71));
          model.record[x].sbe_words++;
        end
      end else begin
        flip(x % 512, 72 * word + $urandom_range(0, 71));
        model.record[x].sbe_words++;
      end
      schedule_r3(r3_decode_for(x), any_region_mask());
      wait_crossings($urandom_range(8, 14));
    end

    // No-data records: after reset R3_LATENCY is 400 again, so an R3 soon
    // after reads a crossing before the time base started
    for (int i = 0; i < 3; i++) begin
      reset_now();
      wait_crossings(5);
      for (int j = 0; j < 4; j++) schedule_r3(model.xing + 4 + 3 * j, any_region_mask());
      wait_crossings(60);
    end
    r3_end(40);
    require(r3_cov.count(ctc_r3_coverage::PKT_TRUNC) >= 6, "packets of truncated records");
    require(r3_cov.count(ctc_r3_coverage::PKT_DBE) >= 10, "packets of double-error records");
    require(r3_cov.count(ctc_r3_coverage::PKT_SBE) > 0, "packets of records with a corrected word");
    require(r3_cov.count(ctc_r3_coverage::PKT_NODATA) >= 12, "packets of no-data records");
  endtask

  // =========================================================================
  // R3_LATENCY at 16 and at 480, and its clamp
  // =========================================================================
  task automatic test_r3_latency_ends();
    int ends[2] = '{16, 480};
    int raw[4] = '{0, 15, 481, 511};
    int clamped[4] = '{16, 16, 480, 480};
    r3_begin(2_000_000);
    hits.noise_ppm = 30000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALTERNATE;
    foreach (raw[i]) begin
      fc_write(A_R3_LATENCY, 16'(raw[i]));
      fc_flush();
      r3_read_expect(A_R3_LATENCY, '{16'(clamped[i])}, $sformatf("R3_LATENCY written %0d", raw[i]));
    end
    foreach (ends[k]) begin
      int start_packets;
      r3_commit(ends[k], 8);
      if (model.cfg.at(model.xing).r3_latency() != ends[k]) fail($sformatf("R3_LATENCY %0d not committed", ends[k]));
      start_packets = packets_checked;
      l1a_enable = 1;
      l1a_mean = 30;
      r3_enable = 1;
      r3_mean = 4;
      wait_crossings(2000);
      r3_enable = 0;
      wait_crossings(600);
      i2c_check(A_ACTIVE | A_R3_LATENCY, 2);
      $display("R3 latency %0d: %0d packets", ends[k], packets_checked - start_packets);
      if (packets_checked - start_packets < 200) fail($sformatf("few packets with R3_LATENCY %0d", ends[k]));
    end
    r3_end(400);
  endtask

  // =========================================================================
  // Commits of R3_LATENCY and R3_BUFFERS with R3s waiting
  // =========================================================================
  int r3_queued_at_commit[$];
  int r3_held_at_commit[$];

  // The commit's boundary, with the R3s still in the release queue then
  task automatic r3_commit_watched(int latency_value, int buffers);
    int commits;
    commits = model.cfg.commit_cnt;
    fork
      begin
        while (model.cfg.commit_cnt == commits) @(posedge vif.clk);
        r3_queued_at_commit.push_back(model.r3_queue.size());
        r3_held_at_commit.push_back(model.r3_held);
      end
    join_none
    r3_commit(latency_value, buffers);
    if (model.cfg.commit_cnt == commits) fail("commit not taken");
  endtask

  task automatic test_r3_commit();
    int queued, lost;
    r3_begin(2_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;

    // R3s wait 15 crossings in their release queue across latency commits
    fc_write(A_L1A_DELAY, 16'd15);
    r3_commit(100, 16);
    l1a_enable = 1;
    l1a_mean = 20;
    r3_enable = 1;
    r3_mean = 2;
    for (int i = 0; i < 8; i++) begin
      r3_commit_watched($urandom_range(16, 480), 16);
      wait_crossings($urandom_range(50, 200));
    end
    foreach (r3_queued_at_commit[i]) if (r3_queued_at_commit[i] > 0) queued++;
    $display("R3 commit: R3s queued at the latency commits: %p", r3_queued_at_commit);
    if (queued < 4) fail($sformatf("only %0d latency commits met queued R3s", queued));

    // R3_BUFFERS lowered while packets hold more, then raised
    r3_queued_at_commit.delete();
    r3_held_at_commit.delete();
    ready_mode = READY_STALL;
    wait_crossings(60);
    r3_commit_watched(100, 3);
    lost = model.r3_lost_total;
    wait_crossings(40);
    if (model.r3_lost_total == lost) fail("no R3 lost after R3_BUFFERS was lowered");
    ready_mode = READY_ALWAYS;
    wait_crossings(300);
    ready_mode = READY_STALL;
    r3_commit_watched(100, 12);
    wait_crossings(40);
    ready_mode = READY_ALWAYS;
    wait_crossings(200);
    $display("R3 commit: buffers held at the buffer commits: %p", r3_held_at_commit);
    if (r3_held_at_commit.size() != 2 || r3_held_at_commit[0] <= 3)
      fail("R3_BUFFERS not lowered below the buffers held");
    r3_end(300);
  endtask

  // =========================================================================
  // R3s in the crossing of a BCR and of an ECR
  // =========================================================================
  task automatic test_r3_bcr_ecr();
    r3_begin(1_500_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    ready_mode = READY_ALTERNATE;
    fc_write(A_ECR_RESET_LO, 16'($urandom));
    fc_write(A_ECR_RESET_HI, 16'($urandom_range(0, 255)));
    r3_commit($urandom_range(16, 100), 8);
    l1a_enable = 1;
    l1a_mean = 20;
    r3_enable = 1;
    r3_mean = 12;
    for (int i = 0; i < 40; i++) begin
      longint x;
      bit [10:0] other;
      x = model.xing + $urandom_range(20, 120);
      other = '0;
      other[(i % 2 == 0) ? FC_BCR : FC_ECR] = 1'b1;
      if (i % 4 == 3) other[FC_L1A] = 1'b1;
      schedule_r3(x, any_region_mask(), other);
      wait_past(x + 4);
      if (i % 10 == 9) r3_check_regs();
    end
    r3_end(200);
    if (model.orbit_err_cnt == 0) fail("no BCR at a wrong count");
    if (r3_watch_gaps != 0) fail("request numbers skipped across BCRs and ECRs");
  endtask

  // =========================================================================
  // Wrong-phase and missing strobes with R3s in flight
  // =========================================================================
  task automatic test_r3_strobe();
    r3_begin(2_000_000);
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    ready_mode = READY_ALWAYS;
    fc_write(A_L1_LATENCY, 16'd40);
    r3_commit(40, 16);
    l1a_enable = 1;
    l1a_mean = 12;
    r3_enable = 1;
    r3_mean = 4;
    for (int i = 0; i < 12; i++) begin
      longint at, x;
      bit quiet_strobe;
      wait_crossings($urandom_range(100, 160));
      // Half of the strobes fall in quiet crossings. Around the others no
      // L1A window and no record T may reach the crossings the strobe
      // leaves open.
      quiet_strobe = (i % 4 < 2);
      l1a_enable = 0;
      if (quiet_strobe) hits.enable = 0;
      else r3_enable = 0;
      wait_crossings(80);
      at = 10 * (clock.cycle / 10 + 6);
      x  = model.xing + (at - model.xing_cycle) / 10;
      if (i % 2 == 0) strobe_drop_cycle = at;
      else strobe_extra_cycle = at + $urandom_range(1, 9);
      // R3s released around the strobe; after a strobe at a wrong phase the
      // frame meant for x+1 reaches x+2
      for (longint d = x - 2; d <= x + 3; d++)
        if (strobe_drop_cycle == at || d <= x || d > x + 2) schedule_r3(d, any_region_mask());
      // In quiet rounds, R3s whose record T lies from x-12 to x+24
      if (quiet_strobe)
        for (longint t = x - 12; t <= x + 24; t += 3) schedule_r3(t + 40, any_region_mask());
      wait_crossings(30);
      hits.enable = 1;
      wait_crossings(60);
      l1a_enable = 1;
      r3_enable = 1;
      i2c_check(A_TIMING_STATUS, 6);
    end
    wait_crossings(200);
    r3_end(300);
    if (model.strobe_err_cnt == 0) fail("no strobe error stimulated");
    if (model.r3_lost_total != 0) fail("R3s lost with 16 buffers and the serializer always ready");
    if (r3_watch_gaps != 0) fail("request numbers skipped across the strobes");
  endtask

  // =========================================================================
  // Targets at 16 boards: 2% occupancy, 1 MHz Poisson L1As, R3s
  // =========================================================================
  task automatic r3_target_traffic();
    hits.noise_ppm = 20000;
    hits.track_ppm = 20000;
    l1a_min_spacing = 2;
    l1a_mean = 40;
  endtask

  // Serializer at one word every two cycles, no streaming: no loss at all,
  // and every trailer within 64 crossings of its release
  task automatic test_r3_target_half();
    longint lost_events;
    int target_events;
    target_events = 20000;
    r3_begin(64'd12_000_000);
    r3_target_traffic();
    ready_mode = READY_ALTERNATE;
    l1a_enable = 1;
    r3_enable = 1;
    r3_mean = 10;
    while (model.events_total < target_events) begin
      wait_crossings(100);
      if (model.xing % 50_000 < 100) r3_check_regs();
    end
    r3_end(1000);
    lost_events = longint'(l1a_sent) - events_checked;
    $display("TARGET r3_target_half events=%0d lost_events=%0d busy=%0d packets=%0d lost_packets=%0d latency_max=%0.1f latency_mean=%0.2f over64=%0d",
             events_checked, lost_events, busy_events_seen, packets_checked, model.r3_lost_total,
             pkt_latency_max, pkt_latency_mean(), pkt_latency_over(64));
    if (events_checked < target_events) fail($sformatf("only %0d events", events_checked));
    if (lost_events != 0) fail("events lost");
    if (busy_events_seen != 0) fail("busy events under the target load");
    if (model.r3_lost_total != 0 || r3_watch_gaps != 0) fail("packets lost under the target load");
    if (pkt_latency_over(64) != 0)
      fail($sformatf("%0d packets left more than 64 crossings after their release", pkt_latency_over(64)));
  endtask

  // Streaming on, serializer at one word per cycle
  task automatic test_r3_target_stream();
    longint crossings;
    r3_begin(64'd3_000_000);
    r3_target_traffic();
    ready_mode = READY_ALWAYS;
    stream_start(8);
    l1a_enable = 1;
    r3_enable = 1;
    r3_mean = 10;
    while (model.stream_first_xing < 0 || model.xing - model.stream_first_xing < 20_000) begin
      wait_crossings(100);
      if (model.xing % 5000 < 100) check_stream_counters();
    end
    r3_end(1000);
    crossings = model.stream_last_xing - model.stream_first_xing + 1;
    $display("TARGET r3_target_stream crossings=%0d frames=%0d lost_frames=%0d events=%0d busy=%0d packets=%0d lost_packets=%0d latency_max=%0.1f latency_mean=%0.2f",
             crossings, frames_checked, model.frames_lost, events_checked, busy_events_seen, packets_checked,
             model.r3_lost_total, pkt_latency_max, pkt_latency_mean());
    if (crossings < 20_000) fail($sformatf("only %0d crossings streamed", crossings));
    if (model.frames_lost != 0) fail("frames lost under the target load");
    if (model.r3_lost_total != 0 || r3_watch_gaps != 0) fail("packets lost under the target load");
    if (busy_events_seen != 0) fail("busy events under the target load");
  endtask

  // An R3 in every crossing with mask 0xF at one word every two cycles:
  // packets are lost as the model predicts, events are never busy
  task automatic test_r3_target_every();
    longint start, lost_events;
    r3_begin(64'd3_000_000);
    r3_target_traffic();
    ready_mode = READY_ALTERNATE;
    l1a_enable = 1;
    r3_mask = 4'hF;
    r3_mean = 1;
    r3_enable = 1;
    start = model.xing;
    while (model.xing - start < 20_000) begin
      wait_crossings(100);
      if (model.xing % 5000 < 100) r3_check_regs();
    end
    r3_end(1000);
    lost_events = longint'(l1a_sent) - events_checked;
    $display("TARGET r3_target_every crossings=%0d events=%0d lost_events=%0d busy=%0d packets=%0d lost_packets=%0d boundaries=%0d",
             model.xing - start, events_checked, lost_events, busy_events_seen, packets_checked,
             model.r3_lost_total, boundaries_checked);
    if (busy_events_seen != 0) fail("busy events with an R3 in every crossing");
    if (lost_events != 0) fail("events lost with an R3 in every crossing");
    require(model.r3_lost_total > 0, "an R3 lost at the full buffer pool");
    require(r3_cov.count(ctc_r3_coverage::ALTERNATION) > 0, "packets alternating with events");
  endtask
