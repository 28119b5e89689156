// ===========================================================================
// ctc_tests_readout_i2c.svh : busy-run L1IDs and I2C SDA hold
// ===========================================================================
class ctc_tests_readout_i2c extends ctc_tests_noise_corner;

  // Port cycle after the sampled SCL fall F in which o_sda_oe takes its
  // new value, for pins that change cleanly with clk
  localparam int SDA_NEW_AT = 128;

  // L1IDs taken at release, in release order
  int        release_l1id[$];
  longint    release_seen_xing = -1;
  bit        l1id_in_event;
  bit        l1id_checking;
  bit [23:0] l1id_trailer;
  int        l1id_events;
  int        l1id_na_events;
  int        l1id_errors;

  // SDA changes against the last sampled SCL fall and rise
  longint    scl_fall = -1;
  longint    scl_rise = -1;
  int        sda_changes;
  int        sda_errors;
  int        sda_delay_min = 1 << 30;
  int        sda_delay_max = -1;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
    if (found) return;
    found = 1;
    case (name)
      "busy_run_ecr":    test_busy_run_ecr();
      "busy_run_random": test_busy_run_random();
      "i2c_sda_hold":    test_i2c_sda_hold();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // L1IDs of events against their release
  // =========================================================================
  task automatic watch_l1ids();
    forever begin
      bit valid, ready, last;
      bit [31:0] word;
      @(posedge vif.clk);
      valid = vif.data_valid;
      ready = vif.data_ready;
      last  = vif.data_last;
      word  = vif.data;
      foreach (model.released[i])
        if (model.released[i].release_xing > release_seen_xing) begin
          release_l1id.push_back(model.released[i].l1id);
          release_seen_xing = model.released[i].release_xing;
        end
      if (vif.rst_n !== 1'b1) continue;
      if (valid === 1'b1 && ready === 1'b1) begin
        if (!l1id_in_event) begin
          l1id_checking = (word[31:28] == WT_HDR0);
          if (l1id_checking) check_l1id(word);
        end
        if (last && l1id_checking && word[27:16] != l1id_trailer[11:0]) begin
          l1id_errors++;
          fail($sformatf("event %0d: trailer %08h, expected L1ID[11:0] %03h", l1id_events, word,
                         l1id_trailer[11:0]));
        end
        l1id_in_event = !last;
      end
    end
  endtask

  // Header 0 carries the L1ID of its own L1A, or L1ID_NA (bit 27) with 0,
  // and the trailer the same L1ID's low bits
  function void check_l1id(bit [31:0] word);
    int expected;
    if (release_l1id.size() == 0) begin
      fail($sformatf("event header 0 %08h with no L1A released before it", word));
      return;
    end
    expected = release_l1id.pop_front();
    l1id_events++;
    l1id_trailer = word[27] ? 24'd0 : 24'(expected);
    if (word[27]) begin
      l1id_na_events++;
      if (word[23:0] != 0) begin
        l1id_errors++;
        fail($sformatf("event %0d: L1ID_NA with L1ID %06h, expected 0", l1id_events, word[23:0]));
      end
    end else if (word[23:0] != 24'(expected)) begin
      l1id_errors++;
      fail($sformatf("event %0d: L1ID %06h (header 0 %08h), its L1A took %06h at release", l1id_events,
                     word[23:0], word, expected));
    end
  endfunction

  function void l1id_summary();
    if (release_l1id.size() > 0) fail($sformatf("%0d released L1As without an event", release_l1id.size()));
    $display("SUMMARY %s L1IDs checked=%0d L1ID_NA=%0d wrong=%0d", test_name, l1id_events, l1id_na_events,
             l1id_errors);
  endfunction

  task automatic set_ecr_reset(bit [23:0] value);
    fc_write(A_ECR_RESET_LO, value[15:0]);
    fc_write(A_ECR_RESET_HI, 16'(value[23:16]));
  endtask

  // -------------------------------------------------------------------------
  // One stall: 120 L1As fill the slots and entries, then 17 ECRs each in a
  // frame with an L1A and followed by another L1A
  // -------------------------------------------------------------------------
  task automatic test_busy_run_ecr();
    max_cycles = 400_000;
    fork
      watch_l1ids();
    join_none
    hits.noise_ppm = 20000;
    fc_write(A_L1_LATENCY, 16'd20);
    set_ecr_reset(24'h6303bb);
    fc_flush();
    fc_commit_now();
    ready_mode = READY_STALL;
    repeat (120) send_l1a(1);
    repeat (17) begin
      extra_bits[FC_ECR] = 1;
      send_l1a(1);
      send_l1a(1);
    end

    // Every L1A released and entered before the serializer resumes
    wait_crossings(60);
    if (!model.run_lost) fail("the model finds a descriptor entry for every busy L1A of the stall");
    ready_mode = READY_ALWAYS;
    drain();
    final_reads();
    l1id_summary();
    if (l1id_events != 154) fail($sformatf("%0d events, 154 L1As sent", l1id_events));
    if (l1id_na_events == 0) fail("no event sent with L1ID_NA");
  endtask

  // -------------------------------------------------------------------------
  // Stalls of random length with random L1As and ECRs, each followed by a
  // partial release. One stall has an ECR in most crossings.
  // -------------------------------------------------------------------------
  task automatic test_busy_run_random();
    int rounds;
    int many_at;
    bit [23:0] ecr_reset;
    max_cycles = 1_500_000;
    fork
      watch_l1ids();
    join_none
    hits.noise_ppm = 20000;
    ecr_reset = 24'($urandom);
    if ($urandom_range(0, 1)) ecr_reset = 24'hFFFFFF - 24'($urandom_range(0, 300));
    fc_write(A_L1_LATENCY, 16'($urandom_range(16, 60)));
    set_ecr_reset(ecr_reset);
    fc_flush();
    fc_commit_now();
    rounds  = $urandom_range(4, 6);
    many_at = $urandom_range(0, rounds - 1);
    for (int r = 0; r < rounds; r++) begin
      int stall, l1a_pct, ecr_pct, release_length;
      stall   = $urandom_range(150, 700);
      l1a_pct = $urandom_range(30, 100);
      case ($urandom_range(0, 3))
        0:       ecr_pct = 1;
        1:       ecr_pct = 10;
        2:       ecr_pct = 40;
        default: ecr_pct = 90;
      endcase
      if (r == many_at) begin
        stall   = $urandom_range(300, 700);
        l1a_pct = 100;
        ecr_pct = 90;
      end
      $display("STALL %0d: %0d crossings, L1As in %0d%% and ECRs in %0d%% of them, ECR_RESET %06h", r, stall,
               l1a_pct, ecr_pct, ecr_reset);
      ready_mode = READY_STALL;
      for (int i = 0; i < stall; i++) begin
        if ($urandom_range(0, 99) < l1a_pct) extra_bits[FC_L1A] = 1;
        if ($urandom_range(0, 99) < ecr_pct) extra_bits[FC_ECR] = 1;
        wait_crossings(1);
      end

      // Partial release under sparse L1As and ECRs. A short one lets a few
      // slotted events out, so that L1As of the next stall find a free slot
      // at the last entries and are demoted.
      ready_mode = ($urandom_range(0, 1)) ? READY_ALWAYS : READY_RANDOM;
      ready_pct = $urandom_range(20, 80);
      release_length = ($urandom_range(0, 1)) ? $urandom_range(1, 4) : $urandom_range(20, 400);
      for (int i = 0; i < release_length; i++) begin
        if ($urandom_range(0, 99) < 10) extra_bits[FC_L1A] = 1;
        if ($urandom_range(0, 99) < 3) extra_bits[FC_ECR] = 1;
        wait_crossings(1);
      end
    end
    ready_mode = READY_ALWAYS;
    drain();
    final_reads();
    l1id_summary();
    if (l1id_na_events == 0) fail("no busy L1A found every descriptor entry in use");
  endtask

  // =========================================================================
  // SDA hold after the sampled SCL fall
  // =========================================================================
  // The pins are read at the rising edge that closes cycle n, which samples
  // the values held during n, and the cycle count after that edge
  task automatic watch_sda_hold();
    bit scl_before, oe_before, started;
    started = 0;
    forever begin
      bit scl_now, oe_now, rst_now;
      longint n;
      @(posedge vif.clk);
      scl_now = vif.scl;
      oe_now  = vif.sda_oe;
      rst_now = vif.rst_n;
      #1;
      n = clock.cycle;
      if (rst_now !== 1'b1 || $isunknown(oe_now)) begin
        started = 0;
        continue;
      end
      if (started) begin
        if (scl_before && !scl_now) scl_fall = n;
        if (!scl_before && scl_now) scl_rise = n;
        if (oe_now != oe_before) check_sda_change(n, oe_now);
      end
      scl_before = scl_now;
      oe_before  = oe_now;
      started    = 1;
    end
  endtask

  // o_sda_oe holds a new value from cycle n on
  function void check_sda_change(longint n, bit value);
    longint delay;
    sda_changes++;
    if (scl_fall < 0) begin
      sda_errors++;
      fail($sformatf("o_sda_oe changed to %0d before any SCL fall", value));
      return;
    end
    delay = n - scl_fall;
    if (delay < sda_delay_min) sda_delay_min = int'(delay);
    if (delay > sda_delay_max) sda_delay_max = int'(delay);
    if (scl_rise > scl_fall && n > scl_rise) begin
      sda_errors++;
      fail($sformatf("o_sda_oe took %0d in cycle F + %0d (F = cycle %0d), after SCL rose in cycle %0d", value,
                     delay, scl_fall, scl_rise));
    end else if (delay != SDA_NEW_AT) begin
      sda_errors++;
      fail($sformatf("o_sda_oe took %0d in cycle F + %0d (F = cycle %0d), expected F + %0d", value, delay,
                     scl_fall, SDA_NEW_AT));
    end
  endfunction

  // Writes and reads under traffic at the master's bus timing: a write of
  // BUSY_THRESHOLD alone and with TP_BOARD_MASK, reads of one and of several
  // words, and the final reads
  task automatic test_i2c_sda_hold();
    bit ok;
    bit [15:0] threshold, mask;
    max_cycles = 1_500_000;
    fork
      watch_sda_hold();
    join_none
    hits.noise_ppm = 20000;
    hits.track_ppm = 30000;
    l1a_enable = 1;
    wait_crossings(20);

    threshold = 16'($urandom_range(0, 16));
    i2c.write(A_BUSY_THRESHOLD, '{threshold}, ok);
    if (!ok) fail("BUSY_THRESHOLD write not acknowledged");
    i2c_check(A_BUSY_THRESHOLD, 1);
    i2c_check(A_CHIP_ID, 4);

    threshold = 16'($urandom_range(0, 16));
    mask = 16'($urandom);
    i2c.write(A_BUSY_THRESHOLD, '{threshold, mask}, ok);
    if (!ok) fail("BUSY_THRESHOLD and TP_BOARD_MASK write not acknowledged");
    i2c_check(A_BUSY_THRESHOLD, 2);

    drain();
    final_reads();
    $display("SUMMARY %s SDA changes=%0d new value from F+%0d to F+%0d, not at F+%0d=%0d", test_name,
             sda_changes, sda_delay_min, sda_delay_max, SDA_NEW_AT, sda_errors);
    if (sda_changes < 100) fail($sformatf("only %0d changes of o_sda_oe measured", sda_changes));
  endtask
endclass
