// ===========================================================================
// ctc_env.svh : drivers, monitors and scoreboard around the block
// ===========================================================================
typedef enum int {LINK_CLEAN, LINK_STUCK0, LINK_STUCK1, LINK_DEAD} ctc_link_state_e;

class ctc_env;
  virtual ctc_tb_if vif;
  int               n_boards;
  int               n_ch;
  string            test_name;
  ctc_model         model;
  ctc_hit_gen       hits;
  ctc_clock_count   clock;
  ctc_i2c_master    i2c;
  ctc_coverage      cov;
  ctc_scan_coverage scan_cov;
  ctc_stream_coverage stream_cov;
  bit               sweep_with_traffic;
  bit               storm_on;

  // -------------------------------------------------------------------------
  // Fast-command knobs
  // -------------------------------------------------------------------------
  bit               l1a_enable;
  int               l1a_mean;
  int               l1a_min_spacing;
  longint           last_l1a_g;
  bit               bcr_enable;
  int               sbe_ppm;
  int               dbe_ppm;
  bit [10:0]        extra_bits;
  longint           scheduled_xing[$];
  bit [10:0]        scheduled_bits[$];
  bit [15:0]        write_address[$];
  bit [15:0]        write_data[$];
  int               write_pos;
  bit [31:0]        write_word;
  int               frames_sent;
  int               l1a_sent;
  int               sbe_injected;
  int               dbe_injected;

  // -------------------------------------------------------------------------
  // Regional readout requests: random ones, frames sent with a fault in a
  // chosen crossing (1 double error, 2 missing), and an R3 placed inside a
  // queued addressed write after its write frame r3_after
  // -------------------------------------------------------------------------
  bit               r3_enable;
  int               r3_mean = 10;
  bit [3:0]         r3_mask;
  int               r3_mask0_ppm;
  int               r3_dbe_ppm;
  longint           fault_xing[$];
  int               fault_kind[$];
  int               write_r3_after[$];
  bit [3:0]         write_r3_mask[$];
  int               cur_r3_after = -1;
  bit [3:0]         cur_r3_mask;
  int               write_pauses;
  bit               r3_after_write;
  int               r3_frames_sent;
  int               r3_mask0_sent;
  int               r3_dbe_sent;
  localparam int    WRITE_PAUSES = 3;

  // -------------------------------------------------------------------------
  // Input B and the faults of each input (0 A, 1 B)
  // -------------------------------------------------------------------------
  bit               b_enable = 0;
  bit               frame_every_crossing = 0;
  int               b_offset = 0;
  int               link_miss_ppm[2];
  int               link_sbe_ppm[2];
  int               link_dbe_ppm[2];
  int               link_tbe_ppm[2];
  int               link_sent[2];
  int               link_missed[2];
  int               link_sbe_sent[2];
  int               link_dbe_sent[2];
  int               link_tbe_sent[2];
  int               link_window_xings[2];
  int               failover_reads_checked;

  // The clean stream by generator crossing, A's frames after sbe_ppm and
  // dbe_ppm, and the fault windows
  bit               stream_valid[longint];
  bit [15:0]        stream_frame[longint];
  bit               a_valid_of[longint];
  bit [15:0]        a_frame_of[longint];
  longint           stream_last_g = -1;
  int               window_link[$];
  longint           window_first[$];
  longint           window_last[$];
  ctc_link_state_e  window_state[$];

  // -------------------------------------------------------------------------
  // Serializer sink and reset knobs
  // -------------------------------------------------------------------------
  typedef enum int {READY_ALTERNATE, READY_RANDOM, READY_ALWAYS, READY_STALL, READY_AIM, READY_TRAILER,
                    READY_EVENTS} ready_mode_t;
  ready_mode_t      ready_mode;
  int               ready_pct;
  int               ready_events;
  longint           aim_cycle;
  int               aim_offset;
  longint           reset_start[$];
  int               reset_length[$];
  bit               directed_after_reset;
  longint           max_cycles;
  longint           i2c_cycles;
  bit               i2c_waiting;

  // -------------------------------------------------------------------------
  // Monitor and scoreboard state
  // -------------------------------------------------------------------------
  bit               prev_rst_n;
  bit               prev_valid;
  bit               prev_ready;
  bit [31:0]        prev_data;
  bit               prev_last;
  bit               prev_unknown;
  bit [31:0]        words[$];
  ctc_primitive     exp_prim[$];
  longint           exp_prim_cycle[$];
  bit               busy_hist[$];
  bit               prev_event_busy;
  int               prev_event_l1id;
  longint           last_event_cycle;
  bit               released_from_reset;
  int               errors;
  int               prims_checked;
  int               events_checked;
  int               busy_events_seen;
  int               run_events_seen;
  int               words_checked;
  int               reads_checked;
  int               k_min;
  int               k_max;
  int               resets_done;
  int               tp_errors;
  int               tp_words_checked;
  int               tp_open_words;

  // -------------------------------------------------------------------------
  // Test-pulse feedback, irregular strobes, captured events
  // -------------------------------------------------------------------------
  typedef bit [31:0] word_list_t[$];
  bit               tp_feedback;
  longint           strobe_extra_cycle;
  longint           strobe_drop_cycle;
  longint           extra_strobe_seen;
  longint           strobe_noted;
  bit               irregular_xing[longint];

  // Wrong-phase strobes with regular strobes from each, in order, and the
  // cycle that is phase 0 of generator crossing 0
  longint           strobe_cuts[$];
  longint           cut_noted = -1;
  longint           grid_base;
  int               cuts_done;

  // A pulse at bin 20, 2 bins wide, in every crossing A on channel A mod N_CH
  bit               pulse_every_crossing;
  bit [BINS-1:0]    zero_vec[];
  bit               keep_events;
  word_list_t       seen_events[$];
  bit               trailer_open;
  int               hist_words_checked;
  int               open_events_checked;
  int               open_blocks_checked;
  int               open_prims_seen;
  longint           bank_sum[int];

  // -------------------------------------------------------------------------
  // Streaming: frames compared and the word-rate check
  // -------------------------------------------------------------------------
  int               frames_checked;
  int               open_frames_checked;
  int               lost_flags_seen;
  int               frame_blocks_trunc[4];
  int               frame_blocks_dbe[4];
  localparam int    DUE_CYCLES = 35;
  bit               word_rate_check;
  longint           last_trailer_cycle;
  int               word_rate_drops;
  int               word_rate_cycles;

  // Packets compared, their latency from the release crossing to the
  // trailer transfer, and the packer's choices checked
  int               packets_checked;
  int               packets_since_reset;
  int               r3_gaps_seen;
  int               r3_lost_flags_seen;
  int               r3_floss_flags_seen;
  int               prev_packet_number = -1;
  real              pkt_latency_max;
  real              pkt_latency_sum;
  real              pkt_latencies[$];
  bit               unit_packet;
  int               boundaries_checked;
  int               packets_after_packet;
  int               handshakes_checked;
  bit               last_unit_packet;
  longint           strobe_loose_until = -1;
  localparam int    STROBE_LOOSE = 1000;

  // Drift tracking reads compared
  int               drift_reads_checked;

  // Noise monitor reads compared, and the settings version whose offsets
  // the hit generator holds
  int               noise_reads_checked;
  ctc_settings      offsets_seen;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    this.vif       = vif;
    this.n_boards  = n_boards;
    this.n_ch      = 16 * n_boards;
    this.test_name = test_name;
    model  = new(n_boards);
    hits   = new(n_ch);
    clock  = new();
    i2c    = new(vif, clock, model);
    cov    = new();
    scan_cov = new();
    stream_cov = new();
    last_trailer_cycle = -1000;
    l1a_enable      = 0;
    l1a_mean        = 40;
    l1a_min_spacing = 2;
    last_l1a_g      = -1000;
    bcr_enable      = 0;
    sbe_ppm         = 0;
    dbe_ppm         = 0;
    ready_mode      = READY_ALTERNATE;
    ready_pct       = 50;
    max_cycles      = 2_000_000;
    i2c_cycles      = 0;
    k_min           = 1000;
    k_max           = -1000;
    strobe_extra_cycle = -1;
    strobe_drop_cycle  = -1;
    extra_strobe_seen  = -1;
    zero_vec        = new[n_ch];
    prev_rst_n      = 0;
    reset_start.push_back(1);
    reset_length.push_back(8);
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", clock.cycle, message);
    if (errors == 30) $display("further errors are counted but not printed");
  endfunction

  // =========================================================================
  // Clock loop: sample at the rising edge, drive at the falling edge
  // =========================================================================
  task automatic clock_loop();
    drive(1);
    forever begin
      @(posedge vif.clk);
      clock.cycle++;
      sample(clock.cycle);
      // Cycles of I2C transactions and of the waits for their windows run at
      // the bus's pace and are left out, so max_cycles covers the rest
      if (i2c.busy || i2c_waiting) i2c_cycles++;
      if (clock.cycle - i2c_cycles >= max_cycles) begin
        fail($sformatf("cycle watchdog: %0d cycles besides %0d of I2C", max_cycles, i2c_cycles));
        finish();
        $finish;
      end
      @(negedge vif.clk);
      drive(clock.cycle + 1);
    end
  endtask

  function bit [63:0] tp_mask();
    return (64'd1 << (4 * n_boards)) - 1;
  endfunction

  function bit reset_in(longint n);
    foreach (reset_start[i])
      if (n >= reset_start[i] && n < reset_start[i] + reset_length[i]) return 1;
    return 0;
  endfunction

  // -------------------------------------------------------------------------
  // Drivers, for cycle n
  // -------------------------------------------------------------------------
  function void drive(longint n);
    bit rst_n;
    int ph;
    rst_n = !reset_in(n);
    if (!rst_n && (prev_rst_n || n == 1)) begin
      model.reset();
      exp_prim.delete();
      exp_prim_cycle.delete();
      words.delete();
      busy_hist.delete();
      prev_event_busy = 0;
      trailer_open = 0;
      last_trailer_cycle = -1000;
      unit_packet = 0;
      last_unit_packet = 0;
      packets_since_reset = 0;
      prev_packet_number = -1;
      released_from_reset = 0;
      resets_done++;
    end
    vif.rst_n = rst_n;
    ph = int'((n - grid_base) % 10);
    if (strobe_cuts.size() > 0 && strobe_cuts[0] <= n) begin
      longint c;
      c = strobe_cuts.pop_front();
      if (c == n && ph != 0) begin
        take_cut(n, rst_n, ph);
        ph = 0;
      end
    end
    vif.bc_strobe = (ph == 0);
    if (ph == 0) begin
      longint g;
      bit fv, bv;
      bit [15:0] fr, bf;
      g = (n - grid_base) / 10;
      foreach (hits.active_ch[i]) vif.samples[4 * hits.active_ch[i] +: 4] = 4'h0;
      hits.generate_for(g);
      if (pulse_every_crossing && rst_n && model.running)
        hits.add_pulse(int'((model.xing + 1) % n_ch), 40 * g + 20, 2);
      if (rst_n && !released_from_reset && directed_after_reset) begin
        // A hit and an L1A in the first crossing after reset
        hits.add_pulse($urandom_range(0, n_ch - 1), 40 * g + $urandom_range(0, 39), 4);
        extra_bits[FC_L1A] = 1;
      end
      hits.render(g);
      next_frames(g, fv, fr, bv, bf);
      vif.fcmd_valid   = fv;
      vif.fcmd_frame   = fr;
      vif.fcmd_b_valid = bv;
      vif.fcmd_b_frame = bf;
      // The crossing that an early strobe inserted, with no frame and no hit
      // Edges up to 16 cycles before the strobe are open, so the model
      // learns of it two crossings ahead
      if (rst_n && model.running && strobe_extra_cycle > n && strobe_extra_cycle < n + 30 &&
          strobe_extra_cycle != strobe_noted) begin
        model.strobe_between(model.xing + 2 + (strobe_extra_cycle - n) / 10, int'((strobe_extra_cycle - n) % 10));
        strobe_noted = strobe_extra_cycle;
      end
      if (rst_n && model.running) note_cut(n);
      // The extra strobe is two at a wrong phase, in the inserted crossing
      // and the one after it
      if (rst_n && extra_strobe_seen >= 0) begin
        model.note_strobe_error(model.xing + 1);
        model.note_strobe_error(model.xing + 2);
        model.step_crossing(zero_vec, 1'b0, 16'h0, extra_strobe_seen);
        take_failover_step();
        model.cycle0 -= 10;
        take_primitives(extra_strobe_seen);
        irregular_xing[model.xing - 1] = 1;
        irregular_xing[model.xing] = 1;
        irregular_xing[model.xing - 2] = 1;
        extra_strobe_seen = -1;
      end
      if (rst_n && n == strobe_drop_cycle) model.note_strobe_error(model.xing + 1, 1'b0);
      if (rst_n) begin
        released_from_reset = 1;
        model.step_crossing(hits.vec, fv, fr, n, bv, bf);
        take_failover_step();
        take_noise_step(g);
        // Aim only with every slot held, alternating one and two cycles early
        if (ready_mode == READY_AIM && model.released.size() > 0) begin
          if (model.free_slots(n) == 0) begin
            aim_cycle  = n + 9 - aim_offset;
            aim_offset = 3 - aim_offset;
          end else aim_cycle = -1;
        end
        take_primitives(n);
        while (model.hit_log.size() > 0) cov.sample_hit(model.hit_log.pop_front());
        take_scan_events();
      end
    end else begin
      vif.fcmd_valid = 1'($urandom_range(0, 1));
      vif.fcmd_frame = 16'($urandom);
      if (b_enable) begin
        vif.fcmd_b_valid = 1'($urandom_range(0, 1));
        vif.fcmd_b_frame = 16'($urandom);
      end
      stuck_between(0, (n - grid_base) / 10);
      stuck_between(1, (n - grid_base) / 10);
    end
    if (n == strobe_drop_cycle || n == strobe_extra_cycle) strobe_loose_until = n + STROBE_LOOSE;
    if (n == strobe_drop_cycle) vif.bc_strobe = 1'b0;
    if (n == strobe_extra_cycle && ph != 0) begin
      vif.bc_strobe    = 1'b1;
      vif.fcmd_valid   = 1'b0;
      vif.fcmd_b_valid = 1'b0;
      if (rst_n) extra_strobe_seen = n;
    end
    foreach (hits.active_ch[i]) begin
      int c;
      c = hits.active_ch[i];
      vif.samples[4 * c +: 4] = hits.vec[c][4 * ph +: 4];
    end
    case (ready_mode)
      READY_ALTERNATE: vif.data_ready = n[0];
      READY_RANDOM:    vif.data_ready = ($urandom_range(0, 99) < ready_pct);
      READY_ALWAYS:    vif.data_ready = 1'b1;
      READY_AIM:       vif.data_ready = aimed_ready(n);
      READY_TRAILER:   vif.data_ready = aimed_ready(n);
      READY_EVENTS:    vif.data_ready = (events_checked < ready_events);
      default:         vif.data_ready = 1'b0;
    endcase
  endfunction

  // The model learns of a cut two crossings ahead, because edges up to 16
  // cycles before the strobe are open. In cycle n, phase 0 of the crossing
  // about to be stepped, a cut at cycle c lies in crossing
  // model.xing + 1 + (c - n) / 10, counted from the last cut before it.
  function void note_cut(longint n);
    longint start, x;
    start = n;
    x = model.xing + 1;
    foreach (strobe_cuts[i]) begin
      longint c;
      int cut;
      c = strobe_cuts[i];
      cut = int'((c - start) % 10);
      if (c < start || cut == 0) continue;
      x += (c - start) / 10 + 1;
      start = c;
      if (x > model.xing + 4) return;
      if (c > cut_noted) begin
        if (x < model.xing + 3) return;
        model.strobe_cut(x, cut);
        irregular_xing[x - 2] = 1;
        irregular_xing[x - 1] = 1;
        cut_noted = c;
      end
    end
  endfunction

  // A strobe in phase cut of the crossing in progress starts the next
  // crossing in cycle n, and the crossings after it start 10 - cut cycles
  // earlier than they would have
  function void take_cut(longint n, bit rst_n, int cut);
    grid_base += cut - 10;
    if (!rst_n || !model.running) return;
    if (cut_noted < n) fail($sformatf("cut in cycle %0d not known to the model in time", n));
    model.note_strobe_error(model.xing + 1);
    model.cycle0 -= 10 - cut;
    strobe_loose_until = n + STROBE_LOOSE;
    cuts_done++;
  endfunction

  // Primitives of the crossings the model has just stepped, whose phase 0
  // was cycle n
  function void take_primitives(longint n);
    while (model.prim_queue.size() > 0) begin
      ctc_primitive p;
      p = model.prim_queue.pop_front();
      exp_prim.push_back(p);
      exp_prim_cycle.push_back(n + 10 * (p.xing - model.xing) + TRIG_LATENCY);
      cov.sample_primitive(p, model.cfg.at(p.xing).road_width());
    end
  endfunction

  // Scan-monitor events of the model; waiting swaps are sampled where
  // SWAP_PENDING is read
  function void take_scan_events();
    while (model.scan.cover_log.size() > 0) begin
      int e;
      e = model.scan.cover_log.pop_front();
      case (e)
        SCAN_ARMED:        scan_cov.sample(ctc_scan_coverage::ARMED);
        SCAN_IGNORED:      scan_cov.sample(ctc_scan_coverage::IGNORED);
        SCAN_RELEASE: begin
          scan_cov.sample(ctc_scan_coverage::RELEASE);
          sweep_with_traffic = hits_flowing();
        end
        SCAN_TAKEN: begin
          if (model.bcid(model.scan.swap_xing - 1) == BCID_LAST) scan_cov.sample(ctc_scan_coverage::TAKEN_WRAP);
          else scan_cov.sample(ctc_scan_coverage::TAKEN_BCR);
        end
        SCAN_SPLIT_BEFORE: scan_cov.sample(ctc_scan_coverage::SPLIT_BEFORE);
        SCAN_SPLIT_AT:     scan_cov.sample(ctc_scan_coverage::SPLIT_AT);
        SCAN_SPLIT_AFTER:  scan_cov.sample(ctc_scan_coverage::SPLIT_AFTER);
        default: ;
      endcase
    end
    if (model.scan.sweeping && !hits_flowing()) sweep_with_traffic = 0;
  endfunction

  function bit hits_flowing();
    return (hits.enable && hits.noise_ppm > 0) || storm_on;
  endfunction

  // SCAN_STATUS read and found as the specification gives it
  function void sample_scan_read(bit [15:0] value);
    if (value[2] && value[1]) begin
      scan_cov.sample(ctc_scan_coverage::WAIT_FROZEN);
      if (model.scan.wait_from == SCAN_WAIT_DRAIN) scan_cov.sample(ctc_scan_coverage::WAIT_DRAIN);
    end
    if (value[2] && value[3]) scan_cov.sample(ctc_scan_coverage::WAIT_SWEEP);
    if (!value[2] && model.scan.swap_armed && model.scan.swap_direct) scan_cov.sample(ctc_scan_coverage::ARMED_READ);
  endfunction

  // Holds the trailer of a slot-holding event until the aimed cycle, which
  // READY_AIM sets itself and READY_TRAILER leaves to the test
  function bit aimed_ready(longint n);
    int remaining;
    if (model.event_queue.size() == 0) return 1'b0;
    if (model.event_queue[0].busy) return 1'b1;
    remaining = model.event_queue[0].words.size() - words.size();
    if (remaining > 1) return 1'b1;
    return n == aim_cycle;
  endfunction

  // Crossings to the next orbit boundary of the stream the model has seen
  function int crossings_to_boundary();
    return 3564 - model.bcid_next;
  endfunction

  // Frame of generator crossing g, made ahead crossings before it is sent:
  // its clean form and A's form after sbe_ppm and dbe_ppm
  function void make_frame(longint g, int ahead, output bit valid, output bit [15:0] frame,
                           output bit [15:0] clean);
    bit [10:0] d;
    bit writing;
    bit r3_random;
    bit [3:0] r3_random_mask;
    int fault;
    d = '0;
    fault = 0;
    if (l1a_enable && g - last_l1a_g >= l1a_min_spacing &&
        $urandom_range(0, l1a_mean - l1a_min_spacing) == 0) begin
      d[FC_L1A] = 1;
      last_l1a_g = g;
    end
    if (bcr_enable && model.running) begin
      int skew;
      skew = model.cfg.at(model.xing).cmd_delay(CMD_BCR);
      if ((model.bcid_next + ahead + skew) % 3564 == 3563) d[FC_BCR] = 1;
    end
    // Commands aimed at a crossing index of the block
    if (model.running)
      for (int i = 0; i < scheduled_xing.size(); i++) begin
        if (scheduled_xing[i] == model.xing + 1 + ahead) extra_bits |= scheduled_bits[i];
        if (scheduled_xing[i] <= model.xing + 1 + ahead) begin
          if (scheduled_xing[i] < model.xing + 1 + ahead)
            fail($sformatf("command for crossing %0d scheduled too late", scheduled_xing[i]));
          scheduled_xing.delete(i);
          scheduled_bits.delete(i);
          i--;
        end
      end
    if (extra_bits[FC_L1A]) last_l1a_g = g;
    d |= extra_bits;
    extra_bits = '0;
    if (model.running)
      for (int i = 0; i < fault_xing.size(); i++) begin
        if (fault_xing[i] == model.xing + 1 + ahead) fault = fault_kind[i];
        if (fault_xing[i] <= model.xing + 1 + ahead) begin
          if (fault_xing[i] < model.xing + 1 + ahead)
            fail($sformatf("frame fault for crossing %0d scheduled too late", fault_xing[i]));
          fault_xing.delete(i);
          fault_kind.delete(i);
          i--;
        end
      end

    // Random R3s, never in a frame that carries a write nibble
    r3_random = 0;
    r3_random_mask = r3_mask;
    if (r3_enable && model.running && !d[FC_WR_VALID] && !d[FC_WR_FIRST] &&
        (r3_mean <= 1 || $urandom_range(0, r3_mean - 1) == 0)) begin
      r3_random = 1;
      if (r3_random_mask == 0) r3_random_mask = 4'($urandom_range(1, 15));
      if (r3_mask0_ppm > 0 && $urandom_range(0, 999999) < r3_mask0_ppm) r3_random_mask = 0;
      if (r3_dbe_ppm > 0 && fault == 0 && $urandom_range(0, 999999) < r3_dbe_ppm) fault = 1;
    end

    // Addressed writes, never completing near an orbit boundary. An R3
    // frame pauses a write in progress; a mask-0 one would break it, so a
    // random one waits for the write to end.
    writing = 0;
    if (write_pos == 0 && write_address.size() > 0 && model.running && !r3_after_write) begin
      int to_b;
      to_b = crossings_to_boundary() - ahead;
      if (to_b > 12 || to_b < 0) begin
        write_word = {write_address.pop_front(), write_data.pop_front()};
        cur_r3_after = write_r3_after.pop_front();
        cur_r3_mask  = write_r3_mask.pop_front();
        write_pauses = 0;
        write_pos = 1;
      end
    end
    if (write_pos > 0) begin
      writing = 1;
      if (cur_r3_after == write_pos - 1) begin
        d[FC_WR_FIRST] = 1;
        d[10:7] = cur_r3_mask;
        cur_r3_after = -1;
      end else if (d[FC_WR_FIRST] && !d[FC_WR_VALID]) begin
        write_pauses++;
      end else if (r3_random && r3_random_mask != 0 && write_pauses < WRITE_PAUSES) begin
        d[FC_WR_FIRST] = 1;
        d[10:7] = r3_random_mask;
        write_pauses++;
      end else begin
        if (fault == 1 && r3_random) fault = 0;
        d[FC_WR_VALID] = 1;
        d[FC_WR_FIRST] = (write_pos == 1);
        d[10:7] = write_word[31 - 4 * (write_pos - 1) -: 4];
        if (write_pos == 8 && cur_r3_after == 8) r3_after_write = 1;
        write_pos = (write_pos == 8) ? 0 : write_pos + 1;
      end
    end else if (r3_after_write) begin
      d[FC_WR_FIRST] = 1;
      d[10:7] = cur_r3_mask;
      cur_r3_after = -1;
      r3_after_write = 0;
    end else if (r3_random) begin
      d[FC_WR_FIRST] = 1;
      d[10:7] = r3_random_mask;
    end
    if (d[FC_L1A]) l1a_sent++;
    if (d[FC_WR_FIRST] && !d[FC_WR_VALID]) begin
      if (fault == 1) r3_dbe_sent++;
      else if (fault == 2) ;
      else if (d[10:7] == 0) r3_mask0_sent++;
      else r3_frames_sent++;
    end

    valid = (d != 0) || frame_every_crossing || ($urandom_range(0, 3) == 0);
    frame = ctc_frame_code::encode(d);
    clean = frame;
    if (fault == 1) begin
      int a, b;
      valid = 1;
      a = $urandom_range(0, 15);
      b = (a + $urandom_range(1, 15)) % 16;
      frame[a] ^= 1'b1;
      frame[b] ^= 1'b1;
    end else if (fault == 2) begin
      valid = 0;
    end else if (valid && $urandom_range(0, 999999) < sbe_ppm) begin
      frame[$urandom_range(0, 15)] ^= 1'b1;
      sbe_injected++;
    end else if (valid && !writing && $urandom_range(0, 999999) < dbe_ppm) begin
      int a, b;
      a = $urandom_range(0, 15);
      b = (a + $urandom_range(1, 15)) % 16;
      frame[a] ^= 1'b1;
      frame[b] ^= 1'b1;
      dbe_injected++;
    end
    if (valid) frames_sent++;
  endfunction

  // Frames of both inputs for generator crossing g. With B early the
  // stream is made a crossing ahead.
  function void next_frames(longint g, output bit a_valid, output bit [15:0] a_frame, output bit b_valid,
                            output bit [15:0] b_frame);
    longint need, from;
    need = g + ((b_enable && b_offset < 0) ? 1 : 0);
    if (stream_last_g < g - 1) stream_last_g = g - 1;
    while (stream_last_g < need) begin
      bit v;
      bit [15:0] f, c;
      stream_last_g++;
      make_frame(stream_last_g, int'(stream_last_g - g), v, f, c);
      a_valid_of[stream_last_g]   = v;
      a_frame_of[stream_last_g]   = f;
      stream_valid[stream_last_g] = v;
      stream_frame[stream_last_g] = c;
    end
    a_valid = a_valid_of[g];
    a_frame = a_frame_of[g];
    link_faults(0, g, a_valid, a_frame);
    b_valid = 1'b0;
    b_frame = 16'h0;
    if (b_enable) begin
      from = g - b_offset;
      if (stream_valid.exists(from)) begin
        b_valid = stream_valid[from];
        b_frame = stream_frame[from];
      end
      link_faults(1, g, b_valid, b_frame);
    end
    if (a_valid) link_sent[0]++;
    if (b_valid) link_sent[1]++;
    if (stream_valid.exists(g - 16)) begin
      stream_valid.delete(g - 16);
      stream_frame.delete(g - 16);
      a_valid_of.delete(g - 16);
      a_frame_of.delete(g - 16);
    end
  endfunction

  // The latest window of the input that covers crossing g
  function bit window_at(int link, longint g, output ctc_link_state_e state);
    for (int i = window_link.size() - 1; i >= 0; i--)
      if (window_link[i] == link && g >= window_first[i] && g <= window_last[i]) begin
        state = window_state[i];
        return 1;
      end
    return 0;
  endfunction

  function void link_window(int link, longint first_g, longint last_g, ctc_link_state_e state);
    window_link.push_back(link);
    window_first.push_back(first_g);
    window_last.push_back(last_g);
    window_state.push_back(state);
  endfunction

  function void clear_link_windows();
    window_link.delete();
    window_first.delete();
    window_last.delete();
    window_state.delete();
  endfunction

  // A window, or else the random faults, on the frame sent in crossing g
  function void link_faults(int link, longint g, inout bit valid, inout bit [15:0] frame);
    ctc_link_state_e state;
    if (window_at(link, g, state)) begin
      if (state != LINK_CLEAN) link_window_xings[link]++;
      case (state)
        LINK_STUCK0: begin valid = 1'b1; frame = 16'h0000; end
        LINK_STUCK1: begin valid = 1'b1; frame = 16'hFFFF; end
        LINK_DEAD:   valid = 1'b0;
        default: ;
      endcase
      return;
    end
    if (!valid) return;
    if (link_miss_ppm[link] > 0 && $urandom_range(0, 999999) < link_miss_ppm[link]) begin
      valid = 1'b0;
      link_missed[link]++;
    end else if (link_sbe_ppm[link] > 0 && $urandom_range(0, 999999) < link_sbe_ppm[link]) begin
      frame ^= flip_mask(1);
      link_sbe_sent[link]++;
    end else if (link_dbe_ppm[link] > 0 && $urandom_range(0, 999999) < link_dbe_ppm[link]) begin
      frame ^= flip_mask(2);
      link_dbe_sent[link]++;
    end else if (link_tbe_ppm[link] > 0 && $urandom_range(0, 999999) < link_tbe_ppm[link]) begin
      frame ^= flip_mask(3);
      link_tbe_sent[link]++;
    end
  endfunction

  function bit [15:0] flip_mask(int count);
    bit [15:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(0, 15)] = 1'b1;
    return mask;
  endfunction

  // A stuck or dead input holds its level between the phase-0 samples
  function void stuck_between(int link, longint g);
    ctc_link_state_e state;
    if (link == 1 && !b_enable) return;
    if (!window_at(link, g, state) || state == LINK_CLEAN) return;
    if (link == 0) begin
      vif.fcmd_valid = (state != LINK_DEAD);
      vif.fcmd_frame = (state == LINK_STUCK1) ? 16'hFFFF : 16'h0000;
    end else begin
      vif.fcmd_b_valid = (state != LINK_DEAD);
      vif.fcmd_b_frame = (state == LINK_STUCK1) ? 16'hFFFF : 16'h0000;
    end
  endfunction

  function longint g_now();
    return (clock.cycle - grid_base) / 10;
  endfunction

  function longint g_to_xing(longint g);
    return (10 * g + grid_base - model.cycle0) / 10;
  endfunction

  function longint xing_to_g(longint x);
    return (model.cycle0 - grid_base + 10 * x) / 10;
  endfunction

  // The model's step of the crossing just stepped
  // Noise monitor events of the model, and what the hit generator needs to
  // place colliding bunches
  function void take_noise_step(longint g);
    ctc_settings s;
    while (model.noise.cover_log.size() > 0) cov.sample_noise(model.noise.cover_log.pop_front());
    hits.bcid_ref_g = g;
    hits.bcid_ref   = model.bcid(model.xing);
    s = model.cfg.at(model.xing);
    if (s != offsets_seen) begin
      offsets_seen = s;
      for (int c = 0; c < n_ch; c++) hits.offset_bins[c] = BINS * s.coarse_off(c) + s.fine_off(c) + s.phase();
    end
  endfunction

  function void take_failover_step();
    if (model.fo_steps.size() > 0) cov.sample_failover(model.fo_steps[model.fo_steps.size() - 1]);
  endfunction

  // -------------------------------------------------------------------------
  // Monitors and checks, for cycle n
  // -------------------------------------------------------------------------
  function void sample(longint n);
    bit rst_n;
    rst_n = vif.rst_n;
    if (!rst_n) begin
      if (!prev_rst_n && n > 2) begin
        if (vif.data_valid !== 1'b0 || vif.trig_valid !== 1'b0 || vif.busy !== 1'b0 ||
            (vif.tp_samples & tp_mask()) !== '0)
          fail("outputs not idle during reset");
      end
      prev_rst_n = 0;
      prev_valid = 0;
      return;
    end
    if ($isunknown({vif.data_valid, vif.trig_valid, vif.busy, vif.sda_oe})) begin
      if (!prev_unknown)
        fail($sformatf("control output unknown: valid=%b trig_valid=%b busy=%b sda_oe=%b",
                       vif.data_valid, vif.trig_valid, vif.busy, vif.sda_oe));
      prev_unknown = 1;
    end else prev_unknown = 0;

    // Readout stream
    if (prev_rst_n && prev_valid && !prev_ready) begin
      if (!vif.data_valid) fail("m_data_valid dropped before the transfer");
      else if (vif.data !== prev_data || vif.data_last !== prev_last)
        fail("m_data changed while waiting for ready");
    end
    if (vif.data_valid && vif.data_ready) take_word(n, vif.data, vif.data_last);
    if (word_rate_check) check_word_rate(n);
    prev_valid = vif.data_valid;
    prev_ready = vif.data_ready;
    prev_data  = vif.data;
    prev_last  = vif.data_last;

    // Trigger primitives and test-pulse samples
    check_primitive(n);
    check_tp(n);
    if (tp_feedback) feed_back_tp(n);

    // Slot decisions of the requests due, then the busy output
    if (model.running) begin
      longint x;
      int     p;
      block_phase(n, x, p);
      model.decide_due(n, x, p);

      // Trailer offers, the packer's choice, then the reads, record takes
      // and queue entries
      if (vif.data_valid === 1'b1 && vif.data_last === 1'b1 && !trailer_open) begin
        model.unit_trailer_offered(n, unit_packet);
        trailer_open = 1;
      end
      if (vif.data_valid === 1'b1 && vif.data_ready === 1'b1 && vif.data_last === 1'b1) trailer_open = 0;
      model.arbitrate(n);
      check_handshakes(n);
      model.intake_cycle(n, x, p);
    end
    while (model.stream_cover.size() > 0) stream_cov.sample_decision(model.stream_cover.pop_front());
    check_busy(n);
    prev_rst_n = 1;
  endfunction

  // Crossing and phase of the block in cycle n. From a strobe at a wrong
  // phase to the next regular one the block runs the inserted crossing,
  // which the model steps only at that regular strobe. A stream request
  // released in the inserted crossing is therefore decided by the model a
  // crossing late.
  function void block_phase(longint n, output longint x, output int p);
    x = (n - model.cycle0) / 10;
    p = int'((n - model.cycle0) % 10);
    if (extra_strobe_seen >= 0 && n >= extra_strobe_seen) begin
      x++;
      p = int'(n - extra_strobe_seen);
    end
  endfunction

  // The strobe words of cycle n hold testbench bins 4n to 4n+3
  function void feed_back_tp(longint n);
    for (int b = 0; b < n_boards; b++) begin
      bit [3:0] w;
      int j;
      w = vif.tp_samples[4 * b +: 4];
      if ($isunknown(w) || w == 0) continue;
      j = 0;
      while (j < 4) begin
        int e;
        if (!w[j]) begin
          j++;
          continue;
        end
        e = j;
        while (e < 4 && w[e]) e++;
        hits.add_strobe(b, 4 * n + j, 4 * n + e);
        j = e;
      end
    end
  endfunction

  function void take_word(longint n, bit [31:0] word, bit last);
    if (words.size() == 0) begin
      unit_packet = (word[31:28] == WT_PKT0);
      if (!unit_packet) model.header_transferred(n);
      check_choice(n, unit_packet);
    end
    words.push_back(word);
    words_checked++;
    if (!last) begin
      if (words.size() > 4096) begin
        fail("event without a trailer after 4096 words");
        words.delete();
      end
      return;
    end
    if (unit_packet) check_packet(n);
    else check_event(n);
    words.delete();
    last_trailer_cycle = n;
    last_unit_packet = unit_packet;
  endfunction

  // Whether the model's choices may trail the block's near an irregular
  // strobe, around which the model knows the decision and enqueue cycles
  // only roughly
  function bit choice_loose(longint n);
    bit near;
    near = (strobe_extra_cycle >= n && strobe_extra_cycle < n + 50) ||
           (strobe_drop_cycle >= n && strobe_drop_cycle < n + 50);
    return near || n < strobe_loose_until || n < model.loose_until;
  endfunction

  // The unit whose header 0 transferred now must be the packer's oldest
  // choice not yet seen, of the same kind. Near a wrong-phase strobe the
  // model follows the block.
  function void check_choice(longint n, bit packet);
    ctc_choice c;
    if (model.choices.size() == 0) begin
      if (!choice_loose(n))
        fail($sformatf("%s starts on m_data with no choice of the packer due (header %08h)",
                       packet ? "packet" : "event or frame", vif.data));
      model.force_choice(n - 1, packet);
    end
    c = model.choices.pop_front();
    if (c.packet != packet) begin
      if (!choice_loose(n))
        fail($sformatf("priority: %s sent where the rule of the boundary gives %s (chosen in cycle %0d, the unit before a %s)",
                       packet ? "packet" : "event or frame", c.packet ? "a packet" : "an event or frame", c.cycle,
                       last_unit_packet ? "packet" : "event or frame"));
      model.swap_choice(c, packet);
      return;
    end
    if (n <= c.cycle) fail($sformatf("header 0 transferred in cycle %0d, not after the choice in %0d", n, c.cycle));
    boundaries_checked++;
    if (packet && last_unit_packet) packets_after_packet++;
  endfunction

  // Descriptor takes inside the top, in the cycle of each choice that
  // takes a descriptor and in no other, with the other kind presented when
  // the model holds it waiting
  function void check_handshakes(longint n);
    bit desc_take, pkt_take, want_desc, want_pkt, chose;
    ctc_choice c;
    if (vif.handshakes_wired !== 1'b1 || choice_loose(n)) return;
    desc_take = (vif.desc_valid === 1'b1 && vif.desc_ready === 1'b1);
    pkt_take  = (vif.pkt_valid === 1'b1 && vif.pkt_ready === 1'b1);
    chose = model.choices.size() > 0 && model.choices[model.choices.size() - 1].cycle == n;
    want_desc = 0;
    want_pkt  = 0;
    if (chose) begin
      c = model.choices[model.choices.size() - 1];
      want_pkt  = c.packet;
      want_desc = !c.packet && c.takes;
    end
    if (desc_take !== want_desc)
      fail($sformatf("descriptor of an event or frame %s in this cycle, model %s", desc_take ? "taken" : "not taken",
                     want_desc ? "chooses one" : "chooses none"));
    if (pkt_take !== want_pkt)
      fail($sformatf("packet descriptor %s in this cycle, model %s", pkt_take ? "taken" : "not taken",
                     want_pkt ? "chooses one" : "chooses none"));
    if (chose && c.other_waiting) begin
      if (!c.packet && vif.pkt_valid !== 1'b1)
        fail("an event or frame is chosen while the model holds a packet waiting and m_pkt_valid is low");
      if (c.packet && c.other_takes && vif.desc_valid !== 1'b1)
        fail("a packet is chosen while the model holds an event or frame waiting and its descriptor is not valid");
    end
    if (want_desc || want_pkt) handshakes_checked++;
  endfunction

  // Packets in request order, word for word, with the latency from phase 0
  // of the release crossing to the trailer transfer
  function void check_packet(longint n);
    ctc_event e;
    bit ok;
    real latency;
    if (model.packet_queue.size() == 0) begin
      fail($sformatf("packet with no expected packet: %0d words, first %08h", words.size(), words[0]));
      return;
    end
    e = model.packet_queue.pop_front();
    model.packet_trailer_transferred(n);
    if (e.enqueue_cycle < 0 || n < e.enqueue_cycle + PACKER_TAKE + 1)
      fail($sformatf("packet %06h ends in cycle %0d, before it can leave its queue (enqueue cycle %0d)", e.l1id,
                     n, e.enqueue_cycle));
    ok = (words.size() == e.words.size());
    if (ok) foreach (words[i]) if (words[i] !== e.words[i]) ok = 0;
    if (!ok) begin
      string seen;
      seen = "";
      foreach (words[i]) if (i < 48) seen = {seen, $sformatf(" %08h", words[i])};
      fail($sformatf("packet mismatch\n  expected %s\n  seen     %0d words:%s", e.sprint(), words.size(), seen));
    end
    if (prev_packet_number >= 0) r3_gaps_seen += (e.l1id - prev_packet_number - 1 + L1ID_MOD) % L1ID_MOD;
    else r3_gaps_seen += e.l1id;
    prev_packet_number = e.l1id;
    if (e.lost_flag_r3) r3_lost_flags_seen++;
    if (e.floss_flag) r3_floss_flags_seen++;
    latency = real'(n - (model.cycle0 + PHASES * e.release_xing)) / PHASES;
    pkt_latencies.push_back(latency);
    pkt_latency_sum += latency;
    if (latency > pkt_latency_max) pkt_latency_max = latency;
    packets_checked++;
    packets_since_reset++;
  endfunction

  // With m_data_ready high, m_data_valid must not drop while the oldest
  // expected event or frame is due: from its release crossing r, once its
  // last record is surely written at (r+3, 5), and not before the cycle
  // after the previous trailer. Once its header has left it stays due.
  function longint due_cycle(ctc_event e);
    longint due;
    due = model.cycle0 + PHASES * e.release_xing + DUE_CYCLES;
    if (due < last_trailer_cycle + 1) due = last_trailer_cycle + 1;
    return due;
  endfunction

  function void check_word_rate(longint n);
    ctc_event e;
    longint due;
    if (!vif.data_ready || model.event_queue.size() == 0) return;
    e = model.event_queue[0];
    due = (words.size() > 0) ? -1 : due_cycle(e);
    if (n < due) return;
    word_rate_cycles++;
    if (vif.data_valid) return;
    word_rate_drops++;
    if (word_rate_drops <= 200)
      $display("DROP cycle %0d: m_data_valid low, %s %06h due since cycle %0d, %0d of %0d words sent",
               n, e.frame ? "frame" : "event", e.l1id, (due < 0) ? last_trailer_cycle + 1 : due,
               words.size(), e.words.size());
    fail($sformatf("m_data_valid dropped while %s %06h was due", e.frame ? "frame" : "event", e.l1id));
  endfunction

  function void check_event(longint n);
    ctc_event e;
    bit ok;
    bit run_form;
    last_event_cycle = n;
    if (model.event_queue.size() == 0) begin
      fail($sformatf("event with no expected event: %0d words, first %08h", words.size(), words[0]));
      return;
    end
    e = model.event_queue.pop_front();
    if (e.enqueue_cycle < 0 || n < e.enqueue_cycle + PACKER_TAKE + 1)
      fail($sformatf("%s %06h ends in cycle %0d, before it can leave the queue (enqueue cycle %0d)",
                     e.frame ? "frame" : "event", e.l1id, n, e.enqueue_cycle));
    if (!e.busy) model.trailer_transferred(n, e.frame);
    if (keep_events) seen_events.push_back(words);
    if (e.open_pos.size() > 0) begin
      check_open_event(e);
      return;
    end

    // The model's run member must follow a busy event of the previous L1ID,
    // unless it is sent without one
    run_form = (e.run_form == 1);
    if (run_form && !e.l1id_na && !(prev_event_busy && e.l1id == (prev_event_l1id + 1) % L1ID_MOD))
      fail($sformatf("model puts L1ID %06h in a run after %s %06h", e.l1id,
                     prev_event_busy ? "busy event" : "event", prev_event_l1id));
    ok = (words.size() == e.words.size());
    if (ok) foreach (words[i]) if (words[i] !== e.words[i]) ok = 0;
    if (!ok) begin
      string seen;
      seen = "";
      foreach (words[i]) if (i < 48) seen = {seen, $sformatf(" %08h", words[i])};
      fail($sformatf("event mismatch\n  expected %s\n  seen     %0d words:%s", e.sprint(),
                     words.size(), seen));
    end
    if (e.frame) begin
      frame_checked(e);
      return;
    end
    events_checked++;
    if (e.busy) busy_events_seen++;
    if (run_form) run_events_seen++;
    prev_event_busy = e.busy;
    prev_event_l1id = e.l1id;
    cov.sample_event(e, run_form);
  endfunction

  // A frame ends any busy run, so the busy event after it carries its BCID
  function void frame_checked(ctc_event e);
    frames_checked++;
    if (e.lost_flag) lost_flags_seen++;
    for (int p = 0; p < e.length; p++) begin
      bit [31:0] w;
      if (e.pos_first[p + 1] == e.pos_first[p]) continue;
      w = e.words[2 + e.pos_first[p]];
      if (w[22]) frame_blocks_trunc[p]++;
      if (w[23]) frame_blocks_dbe[p]++;
    end
    prev_event_busy = 0;
    stream_cov.sample_frame(e);
  endfunction

  // -------------------------------------------------------------------------
  // Events whose windows hold hits that a strobe at a wrong phase leaves open
  // -------------------------------------------------------------------------
  // In a record of such a crossing the hits of the open channels are free,
  // and every other hit and field equals the model's. TRUNC of the header
  // and the word count follow the blocks seen.
  function void check_open_event(ctc_event e);
    int i, win_len, size;
    bit trunc;
    string why;
    size    = words.size();
    why     = "";
    win_len = int'(e.words[1][14:12]);
    trunc   = 0;
    if (words[0] !== e.words[0]) why = "header 0";
    i = 2;
    for (int p = 0; p < win_len && why == ""; p++) begin
      longint x;
      int lo, hi, len;
      bit open;
      x  = e.first + p;
      lo = 2 + e.pos_first[p];
      hi = 2 + e.pos_first[p + 1];
      len = 0;
      if (i < size - 1 && words[i][31:28] == WT_XING && words[i][27:25] == p) begin
        len = 1;
        if (!words[i][23]) len += (words[i][20:12] > REC_SLOTS) ? REC_SLOTS : int'(words[i][20:12]);
        if (words[i][22]) len += n_ch / 32;
        if (i + len > size - 1) begin
          why = $sformatf("block of position %0d runs into the trailer", p);
          break;
        end
        trunc |= words[i][22];
      end
      open = 0;
      foreach (e.open_pos[k]) if (e.open_pos[k] == p) open = 1;
      if (!open) begin
        if (len != hi - lo) why = $sformatf("block of crossing %0d: %0d words, expected %0d", x, len, hi - lo);
        else for (int j = 0; j < len; j++)
          if (words[i + j] !== e.words[lo + j]) why = $sformatf("block of crossing %0d, word %0d", x, j);
      end else begin
        why = open_block_fault(e, i, len, lo, hi, x);
        open_blocks_checked++;
      end
      i += len;
    end
    if (why == "" && i != size - 1) why = $sformatf("%0d words after the last block", size - 1 - i);
    if (why == "" && words[1] !== {e.words[1][31:23], trunc, e.words[1][21:0]})
      why = $sformatf("header 1, expected %08h", {e.words[1][31:23], trunc, e.words[1][21:0]});
    if (why == "" && words[size - 1] !== {WT_TRAILER, e.words[0][11:0], 16'(size)})
      why = "trailer";
    if (why != "") begin
      string seen;
      seen = "";
      foreach (words[k]) if (k < 48) seen = {seen, $sformatf(" %08h", words[k])};
      fail($sformatf("event with open hits: %s\n  expected %s\n  seen     %0d words:%s", why,
                     e.sprint(), size, seen));
    end
    open_events_checked++;
    if (e.frame) begin
      open_frames_checked++;
      frame_checked(e);
      return;
    end
    events_checked++;
    prev_event_busy = e.busy;
    prev_event_l1id = e.l1id;
    cov.sample_event(e, 0);
  endfunction

  // Seen block at words[i], len words (0 when suppressed), against the
  // model's block at e.words[lo] to e.words[hi-1], for crossing x
  function string open_block_fault(ctc_event e, int i, int len, int lo, int hi, longint x);
    bit [MAX_CH-1:0] open;
    bit [31:0] seen_hits[$], model_hits[$];
    bit [31:0] seen_word, model_word;
    int previous, seen_open, model_open;
    open = model.open_ch[x];
    seen_word  = (len > 0) ? words[i] : {WT_XING, 3'(x - e.first), 13'd0, 12'(model.bcid(x))};
    model_word = (hi > lo) ? e.words[lo] : {WT_XING, 3'(x - e.first), 13'd0, 12'(model.bcid(x))};
    if ((len > 0 && seen_word[22]) || (hi > lo && model_word[22]))
      return $sformatf("truncated record of crossing %0d with open hits, which the check does not cover", x);
    if (seen_word[31:21] !== model_word[31:21] || seen_word[11:0] !== model_word[11:0])
      return $sformatf("crossing word of crossing %0d: %08h, expected %08h", x, seen_word, model_word);
    previous = -1;
    seen_open = 0;
    for (int j = 1; j < len; j++) begin
      bit [31:0] w;
      w = words[i + j];
      if (w[31:28] != WT_HIT || w[27:25] != 0 || w[15:14] != 0 || w[7:6] != 0 || w[13:8] >= BINS ||
          int'(w[23:16]) >= n_ch || int'(w[23:16]) <= previous)
        return $sformatf("crossing %0d, hit word %08h", x, w);
      previous = int'(w[23:16]);
      if (open[w[23:16]]) seen_open++;
      else seen_hits.push_back(w);
    end
    model_open = 0;
    for (int j = lo + 1; j < hi; j++) begin
      if (open[e.words[j][23:16]]) model_open++;
      else model_hits.push_back(e.words[j]);
    end
    if (seen_hits != model_hits)
      return $sformatf("crossing %0d: hits of channels outside the open ones differ", x);
    if (int'(seen_word[20:12]) - seen_open != int'(model_word[20:12]) - model_open)
      return $sformatf("crossing %0d: COUNT %0d with %0d open hits, expected %0d with %0d", x,
                       seen_word[20:12], seen_open, model_word[20:12], model_open);
    return "";
  endfunction

  function void check_primitive(longint n);
    while (exp_prim.size() > 0 && exp_prim_cycle[0] + 10 < n) begin
      fail($sformatf("primitive missing: %s", exp_prim[0].sprint()));
      void'(exp_prim.pop_front());
      void'(exp_prim_cycle.pop_front());
    end
    if (vif.trig_valid) begin
      ctc_primitive p;
      int k;
      if (exp_prim.size() == 0) begin
        fail("primitive with none expected");
        return;
      end
      p = exp_prim.pop_front();
      k = int'(n - (exp_prim_cycle.pop_front() - TRIG_LATENCY));
      // Crossings shortened by an early strobe have no specified timing
      if (!irregular_xing.exists(p.xing)) begin
        if (k < k_min) k_min = k;
        if (k > k_max) k_max = k;
        if (k != TRIG_LATENCY) fail($sformatf("primitive of crossing %0d after %0d cycles", p.xing, k));
      end
      // Candidates of a crossing that an irregular strobe leaves open are free
      if (model.open_prim.exists(p.xing)) open_prims_seen++;
      else if (vif.trig_bcid !== p.bcid || vif.trig_count !== p.count || vif.trig_strip !== p.strip ||
          vif.trig_layers !== p.layers || vif.trig_overflow !== p.overflow)
        fail($sformatf("primitive mismatch\n  expected %s\n  seen     bcid=%0d count=%0d strip=%06h layers=%04h ovf=%0d",
                       p.sprint(), vif.trig_bcid, vif.trig_count, vif.trig_strip, vif.trig_layers,
                       vif.trig_overflow));
      prims_checked++;
    end
  endfunction

  // Words that a strobe at a wrong phase leaves open are not compared
  function void check_tp(longint n);
    bit [63:0] expected;
    expected = '0;
    if (model.running && n >= model.cycle0) begin
      if (model.tp_open((n - model.cycle0) / 10, int'((n - model.cycle0) % 10))) begin
        tp_open_words++;
        return;
      end
      for (int b = 0; b < n_boards; b++)
        expected[4 * b +: 4] = model.tp_word(b, (n - model.cycle0) / 10, int'((n - model.cycle0) % 10));
    end
    if ((vif.tp_samples & tp_mask()) !== expected) begin
      if (tp_errors < 10)
        fail($sformatf("m_tp_samples %h, expected %h", vif.tp_samples & tp_mask(), expected));
      tp_errors++;
    end else if (expected != 0) tp_words_checked++;
  endfunction

  // m_busy follows the free-slot count within two cycles; a freed slot may
  // count from the cycle after the trailer or the one after that
  function void check_busy(longint n);
    bit ok;
    int thr;
    thr = model.cfg.at(model.xing).busy_threshold();
    busy_hist.push_back(model.free_slots(n) <= thr);
    busy_hist.push_back(model.free_slots(n + 1) <= thr);
    while (busy_hist.size() > 8) void'(busy_hist.pop_front());
    ok = 0;
    foreach (busy_hist[i]) if (busy_hist[i] === vif.busy) ok = 1;
    // An unknown output is reported once by the sampler
    if ($isunknown(vif.busy)) ok = 1;
    if (!ok) fail($sformatf("m_busy=%0d against %0d free slots, threshold %0d", vif.busy,
                            model.free_slots(n), thr));
  endfunction

  // =========================================================================
  // Test helpers
  // =========================================================================
  task automatic wait_crossings(int count);
    repeat (10 * count) @(posedge vif.clk);
  endtask

  // Frame bits decoded in crossing x of the block
  function void schedule(longint x, int bit_no);
    bit [10:0] d;
    d = '0;
    d[bit_no] = 1'b1;
    scheduled_xing.push_back(x);
    scheduled_bits.push_back(d);
  endfunction

  // An addressed write whose eighth frame is decoded in crossing x
  function void schedule_write(longint x, bit [15:0] address, bit [15:0] data);
    bit [31:0] word;
    word = {address, data};
    for (int i = 0; i < 8; i++) begin
      bit [10:0] d;
      d = '0;
      d[FC_WR_VALID] = 1'b1;
      d[FC_WR_FIRST] = (i == 0);
      d[10:7] = word[31 - 4 * i -: 4];
      scheduled_xing.push_back(x - 7 + i);
      scheduled_bits.push_back(d);
    end
  endfunction

  task automatic fc_write(bit [15:0] address, bit [15:0] data);
    write_address.push_back(address);
    write_data.push_back(data);
    write_r3_after.push_back(-1);
    write_r3_mask.push_back(4'h0);
  endtask

  task automatic fc_flush();
    while (write_address.size() > 0 || write_pos != 0 || r3_after_write) @(posedge vif.clk);
    wait_crossings(2);
  endtask

  // -------------------------------------------------------------------------
  // Regional readout requests
  // -------------------------------------------------------------------------
  // R3 frame decoded in crossing x, sharing the frame with the other bits
  function void schedule_r3(longint x, bit [3:0] mask, bit [10:0] other = '0);
    bit [10:0] d;
    d = other;
    d[FC_WR_VALID] = 1'b0;
    d[FC_WR_FIRST] = 1'b1;
    d[10:7] = mask;
    scheduled_xing.push_back(x);
    scheduled_bits.push_back(d);
  endfunction

  // R3 frame in crossing x sent with a double error
  function void schedule_r3_dbe(longint x, bit [3:0] mask);
    schedule_r3(x, mask);
    fault_xing.push_back(x);
    fault_kind.push_back(1);
  endfunction

  // No frame in crossing x
  function void schedule_missing(longint x);
    fault_xing.push_back(x);
    fault_kind.push_back(2);
  endfunction

  // Addressed write with an R3 frame in crossing x after its write frame
  // number after (0 to 8); the write frames take the crossings around it
  function void schedule_write_r3(longint x, bit [15:0] address, bit [15:0] data, int after, bit [3:0] mask);
    bit [31:0] word;
    word = {address, data};
    for (int i = 0; i < 8; i++) begin
      bit [10:0] d;
      d = '0;
      d[FC_WR_VALID] = 1'b1;
      d[FC_WR_FIRST] = (i == 0);
      d[10:7] = word[31 - 4 * i -: 4];
      scheduled_xing.push_back((i < after) ? x - after + i : x - after + i + 1);
      scheduled_bits.push_back(d);
    end
    schedule_r3(x, mask);
  endfunction

  // The same through the queue of fc_write
  task automatic fc_write_r3(bit [15:0] address, bit [15:0] data, int after, bit [3:0] mask);
    write_address.push_back(address);
    write_data.push_back(data);
    write_r3_after.push_back(after);
    write_r3_mask.push_back(mask);
  endtask

  task automatic r3_settings(int latency, int buffers);
    fc_write(A_R3_LATENCY, 16'(latency));
    fc_write(A_R3_BUFFERS, 16'(buffers));
    fc_flush();
  endtask

  task automatic r3_commit(int latency, int buffers);
    r3_settings(latency, buffers);
    fc_commit_now();
  endtask

  // R3 registers read by I2C. The moving ones must show a value the model
  // held while the read ran, allowing the block ten cycles to show it.
  task automatic r3_check_regs();
    bit [15:0] data[$];
    longint lo, hi;
    lo = clock.cycle;
    i2c_read(A_R3_NUM_LO, 3, data);
    hi = clock.cycle;
    if (data.size() == 3) begin
      bit found;
      found = 0;
      foreach (model.r3_num_history_value[i]) begin
        int v;
        v = model.r3_num_history_value[i];
        if (model.held_between(model.r3_num_history_cycle, model.r3_num_history_value, v, lo - 10, hi) &&
            v[15:0] == data[0] && v[23:16] == data[1][7:0])
          found = 1;
      end
      if (!found || data[1][15:8] != 0)
        fail($sformatf("R3_NUM read %02h%04h, not held in cycles %0d to %0d (now %06h)", data[1], data[0], lo,
                       hi, model.r3_counter));
      else reads_checked += 2;
      if (!model.held_between(model.r3_mask_history_cycle, model.r3_mask_history_value, data[2], lo - 10, hi))
        fail($sformatf("R3_MASK_ERR_CNT read %0d, not held in cycles %0d to %0d (now %0d)", data[2], lo, hi,
                       model.r3_mask_err_cnt));
      else reads_checked++;
    end
    lo = clock.cycle;
    i2c_read(A_R3_LOST_CNT, 1, data);
    hi = clock.cycle;
    if (data.size() == 1) begin
      if (!model.held_between(model.r3_lost_history_cycle, model.r3_lost_history_value, data[0], lo - 10, hi))
        fail($sformatf("R3_LOST_CNT read %0d, not held in cycles %0d to %0d (now %0d)", data[0], lo, hi,
                       model.r3_lost_cnt));
      else reads_checked++;
    end
    i2c_read(A_TIMING_STATUS, 1, data);
    if (data.size() == 1) begin
      if (data[0][6] !== model.r3_mask_err)
        fail($sformatf("TIMING_STATUS read %04h, R3_MASK_ERR expected %0d", data[0], model.r3_mask_err));
      else reads_checked++;
    end
    i2c_read(A_READOUT_STATUS, 1, data);
    if (data.size() == 1 && !model.r3_pending()) begin
      if (data[0][3] !== model.r3_lost)
        fail($sformatf("READOUT_STATUS read %04h, R3_LOST expected %0d", data[0], model.r3_lost));
      else reads_checked++;
    end
  endtask

  function real pkt_latency_mean();
    return (pkt_latencies.size() > 0) ? pkt_latency_sum / pkt_latencies.size() : 0.0;
  endfunction

  function int pkt_latency_over(int limit);
    int over;
    over = 0;
    foreach (pkt_latencies[i]) if (pkt_latencies[i] > limit) over++;
    return over;
  endfunction

  // Commit through a fast-command write, then a BCR to reach a boundary
  task automatic fc_commit_now();
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    wait_crossings(4);
    extra_bits[FC_BCR] = 1;
    wait_crossings(20);
  endtask

  // An I2C transaction of about the given length that meets no boundary
  task automatic wait_i2c_window(int cycles);
    while (!model.running || crossings_to_boundary() * 10 < cycles + 400) begin
      i2c_waiting = model.running;
      @(posedge vif.clk);
    end
    i2c_waiting = 0;
  endtask

  // A write too long to fit between two boundaries goes as several
  // transactions, each in a window of its own
  task automatic i2c_write(bit [15:0] pointer, bit [15:0] data[$]);
    bit ok;
    int words;
    words = data.size();
    while (words > 1 && i2c.write_cycles(words) + 400 > BCID_BINS * PHASES) words--;
    for (int first = 0; first < data.size(); first += words) begin
      bit [15:0] piece[$];
      for (int i = first; i < first + words && i < data.size(); i++) piece.push_back(data[i]);
      wait_i2c_window(i2c.write_cycles(piece.size()));
      i2c.write(pointer + first, piece, ok);
      if (!ok) fail($sformatf("I2C write to %04h not acknowledged", pointer + first));
    end
  endtask

  // Reads words and predicts each from the model in the port cycle that
  // takes it (F + 8 of the SCL fall that starts the acknowledge ahead of the
  // word). A read of several words lasts thousands of cycles, so a register
  // that moves while it runs, such as the busy bit of TP_STATUS, cannot be
  // predicted after the STOP.
  task automatic i2c_read_taken(bit [15:0] pointer, int count, output bit [15:0] data[$], output bit ok,
                                output bit [15:0] expected[$], output bit known[$]);
    const int first_fall = 3 * 9 + 1 + 8;
    const int word_falls = 2 * 9;
    const int take_delay = 8;
    bit finished;
    int falls;
    expected.delete();
    known.delete();
    finished = 0;
    falls    = -1;
    fork
      begin
        i2c.read(pointer, count, data, ok);
        finished = 1;
      end

      // SCL falls counted from the START's, each at the first rising edge
      // that samples SCL low
      begin
        bit scl_before;
        longint take_cycle;
        scl_before = 1'b1;
        take_cycle = -1;
        while (!finished) begin
          bit scl_now;
          @(posedge vif.clk);
          scl_now = vif.scl;
          #1;
          if (scl_before && !scl_now) begin
            falls++;
            if (falls >= first_fall && (falls - first_fall) % word_falls == 0 &&
                (falls - first_fall) / word_falls < count)
              take_cycle = clock.cycle + take_delay;
          end
          scl_before = scl_now;
          if (clock.cycle == take_cycle) begin
            bit [15:0] value;
            known.push_back(model.read_register(pointer + expected.size(), value));
            expected.push_back(value);
            take_cycle = -1;
          end
        end
      end
    join

    // The last fall ends the NACK of the last word
    if (ok && falls != first_fall + 1 + word_falls * count)
      fail($sformatf("I2C read of %04h: %0d SCL falls counted, %0d expected", pointer, falls + 1,
                     first_fall + 2 + word_falls * count));
  endtask

  // Reads registers and compares each against the model
  task automatic i2c_check(bit [15:0] pointer, int count);
    bit ok;
    bit [15:0] data[$];
    bit [15:0] expected[$];
    bit known[$];
    i2c_read_taken(pointer, count, data, ok, expected, known);
    if (!ok) begin
      fail($sformatf("I2C read of %04h not acknowledged", pointer));
      return;
    end
    if (expected.size() != data.size()) begin
      fail($sformatf("I2C read of %04h: %0d words taken of %0d read", pointer, expected.size(), data.size()));
      return;
    end
    foreach (data[i]) begin
      if (known[i]) begin
        reads_checked++;
        if (data[i] !== expected[i])
          fail($sformatf("register %04h read %04h, expected %04h", pointer + i, data[i], expected[i]));
        else if (pointer + i == A_SCAN_STATUS) sample_scan_read(data[i]);
      end
    end
  endtask

  task automatic i2c_read(bit [15:0] pointer, int count, output bit [15:0] data[$]);
    bit ok;
    i2c.read(pointer, count, data, ok);
    if (!ok) fail($sformatf("I2C read of %04h not acknowledged", pointer));
  endtask

  // Compares words read from the pointer on; unknown model values are skipped
  // and counted
  function int compare_reads(bit [15:0] pointer, bit [15:0] data[$], string what);
    int bad;
    bad = 0;
    foreach (data[i]) begin
      bit [15:0] expected;
      if (!model.read_register(pointer + i, expected)) begin
        fail($sformatf("%s: register %04h read while the model does not know it", what, pointer + i));
        continue;
      end
      hist_words_checked++;
      reads_checked++;
      if (data[i] !== expected) begin
        bad++;
        if (bad <= 8)
          fail($sformatf("%s: register %04h read %04h, expected %04h", what, pointer + i, data[i], expected));
      end
    end
    if (bad > 8) fail($sformatf("%s: %0d mismatches in all", what, bad));
    return bad;
  endfunction

  // BCID and XING move during the read: the value read must be one that the
  // model held while the transaction ran
  task automatic check_time_registers();
    bit [15:0] data[$];
    longint lo, hi, x_lo, x_hi;
    bit found;
    lo = clock.cycle;
    i2c_read(A_BCID, 1, data);
    hi = clock.cycle;
    x_lo = (lo - model.cycle0) / 10;
    x_hi = (hi - model.cycle0) / 10;
    found = 0;
    for (longint x = x_lo; x <= x_hi; x++) if (model.bcid(x) == data[0]) found = 1;
    if (!found) fail($sformatf("BCID read %0d, not held in crossings %0d to %0d", data[0], x_lo, x_hi));
    else reads_checked++;
    lo = clock.cycle;
    i2c_read(A_XING, 1, data);
    hi = clock.cycle;
    x_lo = (lo - model.cycle0) / 10;
    x_hi = (hi - model.cycle0) / 10;
    if (16'(data[0] - 16'(x_lo)) > 16'(x_hi - x_lo))
      fail($sformatf("XING read %0d, not in crossings %0d to %0d", data[0], x_lo, x_hi));
    else reads_checked++;
  endtask

  // -------------------------------------------------------------------------
  // Scan monitor control
  // -------------------------------------------------------------------------
  task automatic read_scan_status(output bit [15:0] status);
    bit [15:0] data[$];
    i2c_read(A_SCAN_STATUS, 1, data);
    status = data.size() > 0 ? data[0] : 16'hFFFF;
  endtask

  // Polls until the sweep after reset or release has ended
  task automatic wait_sweep_done(string what);
    bit [15:0] status;
    longint start;
    start = clock.cycle;
    forever begin
      read_scan_status(status);
      if (status[0] && !status[3]) break;
      if (clock.cycle - start > 600_000) begin
        fail($sformatf("%s: sweep not finished after %0d cycles, SCAN_STATUS %04h", what,
                       clock.cycle - start, status));
        break;
      end
    end
    $display("SWEEP %s ended within %0d cycles of the request", what, clock.cycle - start);
    if (model.scan.sweeping && model.scan.sweep_release && sweep_with_traffic)
      scan_cov.sample(ctc_scan_coverage::SWEEP_TRAFFIC);
    model.scan.sweep_seen_done(clock.cycle);
  endtask

  // Polls until the frozen bank is valid; it must not be so before the
  // model has closed S+512
  task automatic wait_frozen();
    bit [15:0] status;
    longint start;
    start = clock.cycle;
    forever begin
      read_scan_status(status);
      if (status[1]) begin
        if (!model.scan.frozen_valid)
          fail($sformatf("FROZEN_VALID set before the close of crossing S+512 (S=%0d, crossing %0d)",
                         model.scan.swap_xing, model.xing));
        break;
      end
      if (clock.cycle - start > 600_000) begin
        fail($sformatf("FROZEN_VALID not set after %0d cycles, SCAN_STATUS %04h", clock.cycle - start,
                       status));
        break;
      end
    end
    // Later reads of the status are predictable once the drain margin passed
    while (clock.cycle < model.scan.frozen_cycle + 400) @(posedge vif.clk);
  endtask

  // Swap and release requests through I2C, placed away from boundaries
  task automatic i2c_command(bit [15:0] value);
    i2c_write(A_CMD, '{value});
  endtask

  // A command by I2C aimed to complete in port cycle target. The master
  // reports it to the model in that cycle.
  task automatic i2c_command_at(bit [15:0] value, longint target);
    bit ok;
    longint call;
    call = target - i2c.done_delay();
    if (clock.cycle >= call || i2c.busy) begin
      fail($sformatf("command %04h aimed at cycle %0d asked for in cycle %0d, too late", value, target, clock.cycle));
      return;
    end
    while (clock.cycle < call) @(negedge vif.clk);
    i2c.write(A_CMD, '{value}, ok);
    if (!ok) fail($sformatf("command %04h not acknowledged", value));
    if (i2c.done_cycle != target)
      fail($sformatf("command %04h completed in cycle %0d, aimed at %0d", value, i2c.done_cycle, target));
  endtask

  // Port cycle (B,0) of the next orbit boundary by counter wrap that an
  // I2C command started now can still be aimed after
  function longint next_boundary_cycle();
    longint b;
    b = model.cycle0 + PHASES * (model.xing + 1 + crossings_to_boundary());
    if (b < clock.cycle + i2c.done_delay() + 400) b += BCID_BINS * PHASES;
    return b;
  endfunction

  // A BCR whose boundary closes well after every request so far
  task automatic bcr_boundary();
    extra_bits[FC_BCR] = 1;
    wait_crossings(8);
  endtask

  // Reads the whole frozen fine-time histogram of the given channels
  task automatic compare_fine(int channels[$], string what);
    foreach (channels[i]) begin
      bit [15:0] data[$];
      bit [15:0] pointer;
      pointer = A_FINE_HIST + 64 * channels[i];
      i2c_read(pointer, BINS, data);
      void'(compare_reads(pointer, data, what));
      if (!bank_sum.exists(channels[i])) bank_sum[channels[i]] = 0;
      foreach (data[f]) bank_sum[channels[i]] += data[f];
    end
  endtask

  task automatic compare_bcid(int first, int count, string what);
    bit [15:0] data[$];
    i2c_read(A_BCID_HIST + first, count, data);
    void'(compare_reads(A_BCID_HIST + first, data, what));
  endtask

  task automatic compare_triple(string what);
    bit [15:0] data[$];
    i2c_read(A_TRIPLE, 8 * n_boards, data);
    void'(compare_reads(A_TRIPLE, data, what));
  endtask

  // Deskew settings that line every channel up on one crossing
  function bit [15:0] aligned_ch_cfg(int c, int k0);
    int total;
    total = 40 * k0 + 20 - hits.cable[c];
    return {4'd0, 4'(total / 40), 2'd0, 6'(total % 40)};
  endfunction

  task automatic calibrate(int k0);
    for (int c = 0; c < n_ch; c++) fc_write(A_CH_CFG + c, aligned_ch_cfg(c, k0));
  endtask

  // Stops new L1As and hits and waits for every expected event
  task automatic drain();
    longint start;
    l1a_enable = 0;
    r3_enable = 0;
    hits.enable = 0;
    sbe_ppm = 0;
    dbe_ppm = 0;
    for (int i = 0; i < 2; i++) begin
      link_miss_ppm[i] = 0;
      link_sbe_ppm[i]  = 0;
      link_dbe_ppm[i]  = 0;
      link_tbe_ppm[i]  = 0;
    end
    if (model.cfg.shadow.get(A_STREAM_EN) != 0 || model.cfg.at(model.xing).stream_en()) stream_stop();
    wait_crossings(520);
    start = clock.cycle;
    while (model.event_queue.size() > 0 || model.released.size() > 0 || model.cmd_queue[CMD_L1A].size() > 0 ||
           model.stream_pending() || model.r3_pending() || model.packet_queue.size() > 0) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 400_000) begin
        fail($sformatf("drain watchdog: %0d events and %0d packets still expected", model.event_queue.size(),
                       model.packet_queue.size()));
        break;
      end
    end
    wait_crossings(4);
  endtask

  // HIST_LOST_CNT equals the losses known, plus at most every increment
  // that the model let the monitor lose
  task automatic check_hist_lost();
    bit [15:0] data[$];
    int low, high;
    i2c_read(A_HIST_LOST_CNT, 1, data);
    if (data.size() != 1) return;
    if (!model.scan.lost_range(low, high)) return;
    $display("HIST_LOST_CNT %0d read, %0d to %0d allowed, at most %0d increments in %0d record closes against %0d",
             data[0], low, high, model.scan.load_most, ctc_scan::LOAD_XINGS, model.scan.load_limit);
    if (data[0] < low || data[0] > high)
      fail($sformatf("HIST_LOST_CNT read %0d, expected %0d to %0d", data[0], low, high));
    else reads_checked++;
  endtask

  task automatic final_reads();
    i2c_check(A_CHIP_ID, 8);
    i2c_check(A_TIMING_STATUS, 6);
    i2c_check(A_EVCNT_LO, 2);
    i2c_check(A_DROP_CNT, n_boards);
    i2c_check(A_L1_SBE_CNT, 2);
    i2c_check(A_L1_STALE_CNT, 1);
    i2c_check(A_BUSY_EVENT_CNT, 1);
    i2c_check(A_TP_IGNORED_CNT, 2);
    i2c_check(A_READOUT_STATUS, 1);
    check_hist_lost();
    i2c_check(A_FRAME_NUM_LO, 2);
    i2c_check(A_STREAM_LOST_CNT, 1);
    r3_check_regs();
    check_time_registers();
  endtask

  // -------------------------------------------------------------------------
  // Streaming control and moving stream counters
  // -------------------------------------------------------------------------
  // Both settings committed at a BCR boundary
  task automatic stream_start(int slots);
    fc_write(A_STREAM_SLOTS, 16'(slots));
    fc_write(A_STREAM_EN, 16'h0001);
    fc_flush();
    fc_commit_now();
  endtask

  task automatic stream_stop();
    fc_write(A_STREAM_EN, 16'h0000);
    fc_flush();
    fc_commit_now();
  endtask

  // STREAM_LOST_CNT and FRAME_NUM move while streaming: each value read
  // must be one the model held while the read ran, allowing the block ten
  // cycles to show a change
  task automatic check_stream_counters();
    bit [15:0] data[$];
    longint lo, hi;
    lo = clock.cycle;
    i2c_read(A_STREAM_LOST_CNT, 1, data);
    hi = clock.cycle;
    if (data.size() == 1) begin
      if (!model.held_between(model.lost_history_cycle, model.lost_history_value, data[0], lo - 10, hi))
        fail($sformatf("STREAM_LOST_CNT read %0d, not held in cycles %0d to %0d (now %0d)", data[0], lo, hi,
                       model.stream_lost_cnt));
      else reads_checked++;
    end
    lo = clock.cycle;
    i2c_read(A_FRAME_NUM_LO, 2, data);
    hi = clock.cycle;
    if (data.size() == 2) begin
      bit found;
      found = 0;
      foreach (model.number_history_value[i]) begin
        int v;
        v = model.number_history_value[i];
        if (model.held_between(model.number_history_cycle, model.number_history_value, v, lo - 10, hi) &&
            v[15:0] == data[0] && v[23:16] == data[1][7:0])
          found = 1;
      end
      if (!found || data[1][15:8] != 0)
        fail($sformatf("FRAME_NUM read %02h%04h, not held in cycles %0d to %0d (now %06h)", data[1], data[0],
                       lo, hi, model.frame_counter));
      else reads_checked += 2;
    end
  endtask

  // -------------------------------------------------------------------------
  // Failover settings and registers
  // -------------------------------------------------------------------------
  task automatic failover_config(bit enable, bit primary, int limit);
    fc_write(A_FAILOVER_EN, 16'(enable));
    fc_write(A_FCMD_PRIMARY, 16'(primary));
    fc_write(A_FAILOVER_LIMIT, 16'(limit));
    fc_flush();
  endtask

  task automatic failover_commit(bit enable, bit primary, int limit);
    failover_config(enable, primary, limit);
    fc_commit_now();
  endtask

  // Each word must be a value that the register showed while the read ran.
  // Every word takes at least read_word_cycles on the bus, so word i is
  // sampled after the i words before it have moved and before the words
  // after it do.
  task automatic failover_read(bit [15:0] pointer, int count);
    bit [15:0] data[$];
    longint lo, hi, word;
    word = i2c.read_word_cycles();
    lo = clock.cycle;
    i2c_read(pointer, count, data);
    hi = clock.cycle;
    if (data.size() != count) begin
      fail($sformatf("failover registers at %04h: %0d words read of %0d", pointer, data.size(), count));
      return;
    end
    foreach (data[i]) begin
      int shown;
      longint first, last;
      first = lo + i * word;
      last  = hi - (count - 1 - i) * word;
      if (model.fo_reg_held(pointer + i, data[i], first, last, shown)) begin
        failover_reads_checked++;
        reads_checked++;
      end else
        fail($sformatf("register %04h read %04h, expected %04h (word sampled in cycles %0d to %0d)",
                       pointer + i, data[i], 16'(shown), first, last));
    end
  endtask

  task automatic check_failover_regs();
    failover_read(A_FAILOVER_STATUS, 10);
    failover_read(A_FRAME_SBE_CNT, 3);
  endtask

  // -------------------------------------------------------------------------
  // Drift tracking control, cable drift and model views
  // -------------------------------------------------------------------------
  // Settings by fast command, without DRIFT_EN and without a commit
  task automatic drift_settings(int gap_bcid = 3500, int period = 1, int xing = 10, int target = 0,
                                int avg = 2, int threshold = 1, int capture = 4);
    fc_write(A_GAP_BCID, 16'(gap_bcid));
    fc_write(A_DRIFT_PERIOD, 16'(period));
    fc_write(A_DRIFT_XING, 16'(xing));
    fc_write(A_DRIFT_TARGET, 16'(target));
    fc_write(A_DRIFT_AVG, 16'(avg));
    fc_write(A_DRIFT_THRESHOLD, 16'(threshold));
    fc_write(A_DRIFT_CAPTURE, 16'(capture));
  endtask

  // The enabling commit latches the test-pulse mask, delays and width
  // written before it, so those ride in the same commit
  task automatic drift_enable(int gap_bcid = 3500, int period = 1, int xing = 10, int target = 0,
                              int avg = 2, int threshold = 1, int capture = 4);
    int enables;
    enables = model.drift.enables;
    drift_settings(gap_bcid, period, xing, target, avg, threshold, capture);
    fc_write(A_DRIFT_EN, 16'h0001);
    tp_feedback = 1;
    fc_flush();
    fc_commit_now();
    if (model.drift.enables == enables) fail("drift tracking not enabled by the commit");
  endtask

  task automatic drift_disable();
    fc_write(A_DRIFT_EN, 16'h0000);
    fc_flush();
    fc_commit_now();
    if (model.cfg.at(model.xing).drift_en()) fail("drift tracking still enabled after the commit");
  endtask

  function void set_board_drift(int b, int amount);
    hits.drift[b] = amount;
  endfunction

  // Waits for orbit boundaries that the model steps, by wrap or BCR
  task automatic run_orbits(int count);
    longint last;
    int seen;
    last = model.xing;
    seen = 0;
    while (seen < count) begin
      @(posedge vif.clk);
      if (model.xing != last) begin
        last = model.xing;
        if (model.running && model.bcid(model.xing) == 0) seen++;
      end
    end
  endtask

  task automatic wait_bcid(int bcid);
    longint last;
    last = model.xing;
    forever begin
      @(posedge vif.clk);
      if (model.xing != last) begin
        last = model.xing;
        if (model.running && model.bcid(model.xing) == bcid) break;
      end
    end
  endtask

  function int model_fine(int c);
    return model.cfg.at(model.xing).fine_off(c);
  endfunction

  function int model_coarse(int c);
    return model.cfg.at(model.xing).coarse_off(c);
  endfunction

  function int model_offset(int c);
    return BINS * model_coarse(c) + model_fine(c);
  endfunction

  function int model_net(int c);
    return model.drift.net[c];
  endfunction

  // Bins by which channel c misses the common time of aligned_ch_cfg(c, k0)
  function int alignment_error(int c, int k0);
    return hits.delay(c) + model_offset(c) - (BINS * k0 + 20);
  endfunction

  // Error the tracker measures for the gap hit of channel c, without noise
  function int gap_error(int c);
    ctc_settings s;
    int b;
    s = model.cfg.at(model.xing);
    b = c / 16;
    return BINS * (1 + model.drift.gap_coarse[b]) + model.drift.gap_fine[b] + hits.delay(c) + model_offset(c) -
           BINS * s.drift_xing() - s.drift_target();
  endfunction

  // TP_DELAY for which the gap error equals the alignment error of every
  // channel, so that tracking holds the calibration of crossing k0
  function bit [15:0] drift_gap_delay(int k0, int xing, int target);
    int total;
    total = BINS * xing + target - BINS * k0 - 20;
    if (total < BINS || total > BINS * 9 - 1) begin
      fail($sformatf("no test-pulse delay aligns D=%0d and target %0d with k0=%0d", xing, target, k0));
      return 16'd0;
    end
    return {5'd0, 3'(total / BINS - 1), 2'd0, 6'(total % BINS)};
  endfunction

  // Reads words from the pointer on; each must be a value the model held
  // while the transaction ran
  task automatic drift_check(bit [15:0] pointer, int count);
    bit [15:0] data[$];
    longint lo, hi;
    lo = clock.cycle;
    i2c_read(pointer, count, data);
    hi = clock.cycle;
    foreach (data[i]) begin
      bit [15:0] expected;
      if (model.drift_read_ok(pointer + i, data[i], lo, hi, expected)) begin
        drift_reads_checked++;
        reads_checked++;
      end else
        fail($sformatf("register %04h read %04h, expected %04h (read in cycles %0d to %0d)", pointer + i,
                       data[i], expected, lo, hi));
    end
  endtask

  task automatic drift_check_status();
    drift_check(A_DRIFT_STATUS, 8);
  endtask

  task automatic drift_check_net(int first, int count);
    drift_check(A_DRIFT_NET + first, count);
  endtask

  task automatic drift_check_offsets(int first, int count);
    drift_check(A_CH_CFG + first, count);
    drift_check(A_ACTIVE | (A_CH_CFG + first), count);
  endtask

  task automatic drift_check_settings();
    drift_check(A_DRIFT_EN, 8);
    drift_check(A_ACTIVE | A_DRIFT_EN, 8);
  endtask

  // Active copy A of the configuration as it stands now
  task automatic read_copy_a(output bit [4095:0] value);
    vif.cfg_copy_request = 1'b1;
    wait (vif.cfg_copy_request === 1'b0);
    value = vif.cfg_copy_a;
  endtask

  // Position of one register bit in the active copy vector. The register
  // is committed with the bit toggled and then restored, each at a BCR
  // boundary, so nothing else may be pending.
  task automatic locate_copy_bit(bit [15:0] address, int bit_no, output int position);
    bit [4095:0] was, now;
    bit [15:0] original;
    original = model.cfg.shadow.get(address);
    read_copy_a(was);
    fc_write(address, original ^ (16'd1 << bit_no));
    fc_flush();
    fc_commit_now();
    read_copy_a(now);
    position = -1;
    if ($countones(was ^ now) == 1) begin
      for (int i = 0; i < vif.cfg_copy_width; i++) if (was[i] != now[i]) position = i;
    end else
      fail($sformatf("register %04h bit %0d: %0d copy bits changed", address, bit_no, $countones(was ^ now)));
    fc_write(address, original);
    fc_flush();
    fc_commit_now();
  endtask

  // -------------------------------------------------------------------------
  // Noise monitor control and checks
  // -------------------------------------------------------------------------
  task automatic noise_config(int first = 3444, int last = 3546, int period = 4, int threshold = 100,
                              bit automask = 0, int limit = 16);
    fc_write(A_NOISE_FIRST, 16'(first));
    fc_write(A_NOISE_LAST, 16'(last));
    fc_write(A_NOISE_PERIOD, 16'(period));
    fc_write(A_NOISE_THRESHOLD, 16'(threshold));
    fc_write(A_NOISE_AUTOMASK, 16'(automask));
    fc_write(A_NOISE_LIMIT, 16'(limit));
    fc_flush();
  endtask

  task automatic noise_commit_now(int first = 3444, int last = 3546, int period = 4, int threshold = 100,
                                  bit automask = 0, int limit = 16);
    noise_config(first, last, period, threshold, automask, limit);
    fc_commit_now();
  endtask

  // A commit taken at the next boundary by counter wrap, no BCR
  task automatic commit_at_wrap();
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    run_orbits(1);
    wait_crossings(20);
  endtask

  task automatic noise_commit_at_wrap(int first = 3444, int last = 3546, int period = 4, int threshold = 100,
                                      bit automask = 0, int limit = 16);
    noise_config(first, last, period, threshold, automask, limit);
    commit_at_wrap();
  endtask

  task automatic noise_release(bit by_i2c = 0);
    bit [15:0] value;
    value = 16'd1 << CMD_BIT_NOISE_RELEASE;
    if (by_i2c) i2c_write(A_CMD, '{value});
    else begin
      fc_write(A_CMD, value);
      fc_flush();
    end
  endtask

  task automatic automask_clear(int w, bit [15:0] bits, bit by_i2c = 1);
    if (by_i2c) i2c_write(A_AUTO_MASK + w, '{bits});
    else begin
      fc_write(A_AUTO_MASK + w, bits);
      fc_flush();
    end
  endtask

  // Returns in crossing E + 1 of the count-th interval end from now
  task automatic wait_interval_end(int count = 1);
    int seen;
    int number;
    longint last;
    seen   = 0;
    number = model.noise.interval;
    last   = model.xing;
    while (seen < count) begin
      @(posedge vif.clk);
      if (model.xing != last) begin
        last = model.xing;
        if (model.noise.interval != number) begin
          number = model.noise.interval;
          seen++;
        end
      end
    end
    wait_crossings(1);
  endtask

  task automatic wait_decision_applied();
    ctc_noise_decision d;
    longint start;
    d = model.noise.waiting;
    if (d == null) begin
      fail("no noise decision is waiting");
      return;
    end
    start = clock.cycle;
    while (d.apply_xing < 0) begin
      @(posedge vif.clk);
      if (clock.cycle - start > 3 * 35640) begin
        fail($sformatf("noise decision of interval %0d not applied within 3 orbits", d.interval));
        return;
      end
    end
    wait_crossings(1);
  endtask

  // Hits of channel c arrive early enough that aligned_ch_cfg(c, k0) gives
  // it the COARSE_OFF coarse
  function void make_early(int c, int k0, int coarse);
    int most;
    if (coarse < 0 || coarse > 15 || k0 < coarse) begin
      fail($sformatf("make_early: no cable gives COARSE_OFF %0d with k0=%0d", coarse, k0));
      return;
    end
    most = BINS * (k0 - coarse) + 19;
    if (most > BINS - 1) most = BINS - 1;
    hits.cable[c] = BINS * k0 + 20 - BINS * coarse - $urandom_range(0, most);
  endfunction

  // Reads words from the pointer on; each must be a value the model's
  // register showed while the transaction ran
  task automatic noise_check(bit [15:0] pointer, int count, string what);
    bit [15:0] data[$];
    longint lo, hi;
    int bad;
    lo = clock.cycle;
    i2c_read(pointer, count, data);
    hi = clock.cycle;
    bad = 0;
    foreach (data[i]) begin
      bit [15:0] expected;
      if (model.drift_read_ok(pointer + i, data[i], lo, hi, expected)) begin
        noise_reads_checked++;
        reads_checked++;
      end else begin
        bad++;
        if (bad <= 8)
          fail($sformatf("%s: register %04h read %04h, expected %04h (read in cycles %0d to %0d)", what,
                         pointer + i, data[i], expected, lo, hi));
      end
    end
    if (bad > 8) fail($sformatf("%s: %0d mismatches in all", what, bad));
  endtask

  task automatic noise_check_status();
    noise_check(A_NOISE_STATUS, 7, "noise status");
  endtask

  task automatic noise_check_flagged();
    noise_check(A_NOISE_FLAGGED, n_boards, "NOISE_FLAGGED");
  endtask

  task automatic noise_check_automask();
    noise_check(A_AUTO_MASK, n_boards, "AUTO_MASK");
  endtask

  task automatic noise_check_settings();
    noise_check(A_NOISE_FIRST, 6, "noise settings");
    noise_check(A_ACTIVE | A_NOISE_FIRST, 6, "active noise settings");
  endtask

  task automatic noise_check_regs();
    noise_check_status();
    noise_check_flagged();
    noise_check_automask();
    noise_check_settings();
  endtask

  task automatic noise_check_counts();
    noise_check(A_NOISE_COUNT, n_ch, "NOISE_COUNT");
  endtask

  // Runs of consecutive channels are read in one transaction
  task automatic noise_check_count_list(int channels[$]);
    int sorted[$];
    int first, length;
    sorted = channels;
    sorted.sort();
    first  = -1;
    length = 0;
    foreach (sorted[i]) begin
      if (first >= 0 && sorted[i] == first + length) length++;
      else if (first >= 0 && sorted[i] < first + length) continue;
      else begin
        if (first >= 0) noise_check(A_NOISE_COUNT + first, length, "NOISE_COUNT");
        first  = sorted[i];
        length = 1;
      end
    end
    if (first >= 0) noise_check(A_NOISE_COUNT + first, length, "NOISE_COUNT");
  endtask

  function void report();
    foreach (model.warnings[i]) fail({"stimulus in an unspecified case: ", model.warnings[i]});
    foreach (model.cfg.warnings[i]) fail({"stimulus in an unspecified case: ", model.cfg.warnings[i]});
    foreach (model.scan.warnings[i]) fail({"stimulus in an unspecified case: ", model.scan.warnings[i]});
    model.warnings.delete();
    model.cfg.warnings.delete();
    model.scan.warnings.delete();
    $display("SUMMARY %s cycles=%0d events=%0d busy=%0d run=%0d words=%0d primitives=%0d reads=%0d",
             test_name, clock.cycle, events_checked, busy_events_seen, run_events_seen, words_checked,
             prims_checked, reads_checked);
    $display("SUMMARY %s test pulses=%0d ignored=%0d nonzero sample words=%0d open words=%0d", test_name,
             model.tp_fired, model.tp_ignored_cnt, tp_words_checked, tp_open_words);
    $display("SUMMARY %s most descriptor entries in use=%0d L1As demoted=%0d run members=%0d RUN_LOST=%0d",
             test_name, model.most_entries, model.demoted, model.run_members, model.run_lost);
    $display("SUMMARY %s swaps=%0d histogram words=%0d fine increments=%0d three-bunch updates=%0d strobe errors=%0d",
             test_name, model.scan.swaps, hist_words_checked, model.scan.fine_total, model.scan.l1a_total,
             model.strobe_err_cnt);
    $display("SUMMARY %s hits pushed=%0d merged=%0d dropped=%0d tracks=%0d noise=%0d l1a=%0d frames=%0d sbe=%0d dbe=%0d resets=%0d",
             test_name, model.hits_pushed, model.hits_merged, model.hits_dropped, hits.tracks,
             hits.noise_pulses, l1a_sent, frames_sent, sbe_injected, dbe_injected, resets_done);
    if (model.strobe_err_cnt > 0)
      $display("SUMMARY %s open events=%0d open blocks=%0d open primitives=%0d void records=%0d",
               test_name, open_events_checked, open_blocks_checked, open_prims_seen, model.void_xing.size());
    if (model.frames_total + model.frames_lost > 0)
      $display("SUMMARY %s frames=%0d lost=%0d lost at cap=%0d no slot=%0d at limit=%0d lost flags=%0d max frames held=%0d",
               test_name, frames_checked, model.frames_lost, model.lost_at_cap, model.lost_at_full,
               model.lost_at_limit, lost_flags_seen, model.max_frames_held);
    if (model.drift.enables > 0)
      $display("SUMMARY %s drift fired=%0d skipped=%0d/%0d/%0d voided=%0d samples=%0d rejected=%0d decisions=%0d moves up/down=%0d/%0d applied=%0d refused=%0d dropped=%0d commit meets=%0d drift reads=%0d",
               test_name, model.drift.fired, model.drift.skipped_late, model.drift.skipped_busy,
               model.drift.skipped_waiting, model.drift.voided, model.drift.samples, model.drift.rejected,
               model.drift.decisions, model.drift.moves_up, model.drift.moves_dn, model.drift.applied,
               model.drift.refused, model.drift.dropped, model.drift.commit_meets, drift_reads_checked);
    if (b_enable || frame_every_crossing)
      $display("SUMMARY %s failover choices=%0d/%0d/%0d/%0d none=%0d changes=%0d substitutions=%0d mismatches=%0d sent=%0d/%0d missed=%0d/%0d sbe=%0d/%0d dbe=%0d/%0d tbe=%0d/%0d window crossings=%0d/%0d failover reads=%0d",
               test_name, model.fo_choice_total[CHOICE_CLEAN_ACTIVE], model.fo_choice_total[CHOICE_CLEAN_STANDBY],
               model.fo_choice_total[CHOICE_CORR_ACTIVE], model.fo_choice_total[CHOICE_CORR_STANDBY],
               model.fo_choice_total[CHOICE_NONE], model.fo_changes.size(), model.fo_subst_xing.size(),
               model.fo_mismatch_xing.size(), link_sent[0], link_sent[1], link_missed[0], link_missed[1],
               link_sbe_sent[0], link_sbe_sent[1], link_dbe_sent[0], link_dbe_sent[1], link_tbe_sent[0],
               link_tbe_sent[1], link_window_xings[0], link_window_xings[1], failover_reads_checked);
    if (noise_reads_checked > 0 || model.noise.decisions.size() > 0 || hits.floor_pulses + hits.noisy_pulses > 0)
      $display("SUMMARY %s noise intervals=%0d decisions=%0d quiet crossings=%0d floor pulses=%0d noisy pulses=%0d AUTO_MASK bits=%0d noise reads=%0d",
               test_name, model.noise.intervals.size(), model.noise.decisions.size(), model.noise.quiet_xings,
               hits.floor_pulses, hits.noisy_pulses, model.noise.mask_bits(n_ch), noise_reads_checked);
    if (model.r3_accepted + r3_mask0_sent + r3_dbe_sent > 0)
      $display("SUMMARY %s packets=%0d R3 frames=%0d mask0=%0d dbe=%0d accepted=%0d lost predicted=%0d gaps seen=%0d LOST flags=%0d FRAME_LOSS flags=%0d most buffers held=%0d latency max=%0.1f mean=%0.1f crossings boundaries=%0d packets after packets=%0d handshakes=%0d",
               test_name, packets_checked, r3_frames_sent, r3_mask0_sent, r3_dbe_sent, model.r3_accepted,
               model.r3_lost_total, r3_gaps_seen, r3_lost_flags_seen, r3_floss_flags_seen, model.r3_held_max,
               pkt_latency_max, pkt_latency_mean(), boundaries_checked, packets_after_packet, handshakes_checked);
    if (word_rate_check)
      $display("SUMMARY %s word rate: %0d cycles with a word due, %0d drops", test_name, word_rate_cycles,
               word_rate_drops);
    cov.report();
    scan_cov.report();
    stream_cov.report();
  endfunction

  function void finish();
    if (exp_prim.size() > 3) fail($sformatf("%0d primitives still expected", exp_prim.size()));
    if (model.event_queue.size() > 0) fail($sformatf("%0d events still expected", model.event_queue.size()));
    if (model.packet_queue.size() > 0) fail($sformatf("%0d packets still expected", model.packet_queue.size()));
    if (model.r3_pending())
      fail($sformatf("%0d R3s still wait for their release and %0d for their decision", model.r3_queue.size(),
                     model.r3_released.size()));
    // Every R3 numbered since the last reset ends as one packet or one loss
    if (model.r3_numbered != packets_since_reset + model.r3_lost_since_reset + model.packet_queue.size())
      fail($sformatf("%0d R3s numbered since reset, %0d packets seen and %0d losses predicted", model.r3_numbered,
                     packets_since_reset, model.r3_lost_since_reset));
    if (prims_checked == 0) fail("no primitive was checked");
    report();
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s errors=%0d", test_name, errors);
  endfunction
endclass
