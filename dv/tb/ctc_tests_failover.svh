// ===========================================================================
// ctc_tests_failover.svh : redundant fast-command input tests
// ===========================================================================
class ctc_tests_failover extends ctc_tests_target;

  // -------------------------------------------------------------------------
  // Tallies of the per-crossing scans
  // -------------------------------------------------------------------------
  int     scan_crossings;
  int     scan_used;
  int     scan_subst;
  int     scan_corrected;
  int     scan_neither;
  int     scan_lost_idle;
  int     scan_lost_command;
  int     scan_lost_untrusted;
  int     scan_lost_down;
  longint scan_last;

  // Background ECRs and writes
  bit     background_stop;
  bit     background_busy;
  int     background_ecrs;
  int     background_writes;

  // Failover delays measured from the log
  int     worst_delay;
  int     delays_measured;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
    if (found) return;
    found = 1;
    case (name)
      "failover_clean":        test_failover_clean();
      "failover_a_faults":     test_failover_a_faults();
      "failover_stuck":        test_failover_stuck();
      "failover_dead":         test_failover_dead();
      "failover_both_faults":  test_failover_both_faults(0);
      "failover_both_triple":  test_failover_both_faults(1);
      "failover_b_late":       test_failover_offset(1);
      "failover_b_early":      test_failover_offset(-1);
      "failover_late_switch":  test_failover_late_switch();
      "failover_write":        test_failover_write();
      "failover_commits":      test_failover_commits();
      "failover_reset":        test_failover_reset();
      "failover_target":       test_failover_target();
      default: found = 0;
    endcase
  endtask

  // =========================================================================
  // Helpers
  // =========================================================================
  // Both inputs with a frame in every crossing, light hits
  task automatic failover_traffic(int noise_ppm = 5000);
    b_enable = 1;
    frame_every_crossing = 1;
    hits.noise_ppm = noise_ppm;
    hits.track_ppm = 20000;
    ready_mode = READY_ALWAYS;
    l1a_mean = 40;
    l1a_min_spacing = 2;
  endtask

  function string kind_name(int kind);
    case (kind)
      FRAME_CLEAN:   return "clean";
      FRAME_CORR:    return "corrected";
      FRAME_DOUBLE:  return "double";
      FRAME_MISSING: return "missing";
      default:       return "?";
    endcase
  endfunction

  function bit usable(int kind);
    return kind == FRAME_CLEAN || kind == FRAME_CORR;
  endfunction

  function int fo_limit();
    return model.cfg.at(model.xing).failover_limit();
  endfunction

  task automatic wait_g(longint g);
    while (g_now() < g) @(posedge vif.clk);
  endtask

  // The standby may be used once two command frames agree
  task automatic wait_trusted(int most, string what);
    for (int i = 0; i < most; i++) begin
      if (model.fo_trusted) return;
      wait_crossings(1);
    end
    fail($sformatf("%s: standby not trusted after %0d crossings", what, most));
  endtask

  task automatic wait_up(int link, int most, string what);
    for (int i = 0; i < most; i++) begin
      if (model.fo_up[link]) return;
      wait_crossings(1);
    end
    fail($sformatf("%s: input %s not up after %0d crossings", what, link ? "B" : "A", most));
  endtask

  // Commit of the failover settings, sent again when link faults broke a
  // write or the commit's BCR
  task automatic failover_commit_checked(bit enable, bit primary, int limit, string what);
    for (int attempt = 0; attempt < 3; attempt++) begin
      ctc_settings s;
      failover_commit(enable, primary, limit);
      s = model.cfg.at(model.xing);
      if (s.failover_en() == enable && s.fcmd_primary() == primary && s.failover_limit() == limit) return;
      $display("FAILOVER commit of %s not taken at attempt %0d, sent again", what, attempt);
    end
    fail($sformatf("%s: failover settings not committed after three attempts", what));
  endtask

  // A cleared FAILOVER_EN moves the active input to FCMD_PRIMARY (A), and
  // the second commit enables failover again without a move
  task automatic back_to_a(string what);
    int limit;
    limit = fo_limit();
    wait_up(0, 4000, what);
    failover_commit_checked(0, 0, limit, {what, ", back to A"});
    if (model.fo_active != 0) fail($sformatf("%s: active input not moved back to A by the commit", what));
    failover_commit_checked(1, 0, limit, {what, ", failover enabled again"});
  endtask

  // Cover-point bins that a directed test must reach
  function void expect_bins(string names[$]);
    foreach (names[i])
      if (cov.failover_count(names[i]) == 0) fail($sformatf("failover bin %s not reached", names[i]));
  endfunction

  // -------------------------------------------------------------------------
  // Per-crossing scan of the model's log
  // -------------------------------------------------------------------------
  function void scan_clear();
    scan_crossings      = 0;
    scan_used           = 0;
    scan_subst          = 0;
    scan_corrected      = 0;
    scan_neither        = 0;
    scan_lost_idle      = 0;
    scan_lost_command   = 0;
    scan_lost_untrusted = 0;
    scan_lost_down      = 0;
    scan_last           = -1;
  endfunction

  // Crossings first to last: a crossing without a used frame must have
  // no usable frame on either input. Every other one is printed.
  function void scan_losses(longint first, longint last, string what);
    longint mismatch_before;
    mismatch_before = -1;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step s;
      int standby;
      s = model.fo_steps[i];
      if (s.mismatch) mismatch_before = s.xing;
      if (s.xing < first || s.xing > last || s.xing <= scan_last) continue;
      scan_last = s.xing;
      scan_crossings++;
      if (s.used) begin
        scan_used++;
        if (s.subst) scan_subst++;
        if (s.used_corr) scan_corrected++;
        continue;
      end
      if (!usable(s.kind[0]) && !usable(s.kind[1])) begin
        scan_neither++;
        continue;
      end
      standby = s.active ? 0 : 1;
      if (!s.up[standby]) scan_lost_down++;
      else if (!s.trusted) scan_lost_untrusted++;
      if (s.data[standby] == 0) scan_lost_idle++;
      else scan_lost_command++;
      $display("FAILOVER LOSS %s crossing %0d: A %s, B %s, active %s, standby up %0d trusted %0d, data %03h, last mismatch at crossing %0d",
               what, s.xing, kind_name(s.kind[0]), kind_name(s.kind[1]), s.active ? "B" : "A", s.up[standby],
               s.trusted, s.data[standby], mismatch_before);
    end
  endfunction

  function void scan_report(string what);
    $display("FAILOVER SCAN %s crossings=%0d used=%0d substitutions=%0d corrected=%0d neither usable=%0d lost with a usable standby: command=%0d idle=%0d (untrusted %0d, down %0d)",
             what, scan_crossings, scan_used, scan_subst, scan_corrected, scan_neither, scan_lost_command,
             scan_lost_idle, scan_lost_untrusted, scan_lost_down);
  endfunction

  // -------------------------------------------------------------------------
  // Failover delay of a switch: from the first crossing of the bad run that
  // took the old active input down to the first crossing on the new one
  // -------------------------------------------------------------------------
  function int failover_delay(ctc_fo_change c, output longint bad_start);
    ctc_fo_step s;
    longint x;
    x = c.xing;
    while (model.fo_step_at(x, s) && s.kind[c.from_input] != FRAME_CLEAN) x--;
    bad_start = x + 1;
    return int'(c.xing + 1 - bad_start);
  endfunction

  // The one switch of rule 2 away from A at or after crossing first, which
  // must come within FAILOVER_LIMIT + 1 crossings of the bad run's start
  function void measure_switch(longint first, string what);
    bit found;
    found = 0;
    foreach (model.fo_changes[i]) begin
      ctc_fo_change c;
      ctc_fo_step s;
      longint bad_start;
      int delay, limit;
      c = model.fo_changes[i];
      if (c.xing < first || c.by_commit || c.from_input != 0) continue;
      found = 1;
      delay = failover_delay(c, bad_start);
      limit = model.fo_step_at(c.xing, s) ? s.limit : -1;
      $display("FAILOVER SWITCH %s: A without a clean frame from crossing %0d, B active from crossing %0d, delay %0d crossings, limit %0d",
               what, bad_start, c.xing + 1, delay, limit);
      if (delay > limit + 1)
        fail($sformatf("%s: failover %0d crossings after A went bad, more than FAILOVER_LIMIT + 1 = %0d", what,
                       delay, limit + 1));
      if (delay > worst_delay) worst_delay = delay;
      delays_measured++;
      break;
    end
    if (!found) fail($sformatf("%s: no failover to B from crossing %0d on", what, first));
  endfunction

  // -------------------------------------------------------------------------
  // ECRs and addressed writes of static registers that no test here uses
  // -------------------------------------------------------------------------
  task automatic background_commands(int ecr_every, int write_every);
    background_stop = 0;
    background_busy = 1;
    fork
      begin
        int since_write;
        since_write = 0;
        while (!background_stop) begin
          wait_crossings(ecr_every / 2 + $urandom_range(0, ecr_every));
          if (background_stop) break;
          extra_bits[FC_ECR] = 1;
          background_ecrs++;
          since_write += ecr_every;
          if (since_write >= write_every) begin
            since_write = 0;
            case ($urandom_range(0, 3))
              0: fc_write(A_TP_WIDTH, 16'($urandom_range(1, 63)));
              1: fc_write(A_CAL_COUNT, 16'($urandom_range(1, 255)));
              2: fc_write(A_CAL_SPACING, 16'($urandom_range(1, 255)));
              default: fc_write(A_DRIFT_PERIOD, 16'($urandom_range(1, 255)));
            endcase
            background_writes++;
          end
        end
        background_busy = 0;
      end
    join_none
  endtask

  task automatic stop_background_commands();
    background_stop = 1;
    while (background_busy) @(posedge vif.clk);
  endtask

  // Shadow registers written by the background, read against the model
  task automatic check_background_registers();
    i2c_check(A_TP_WIDTH, 3);
    i2c_check(A_DRIFT_PERIOD, 1);
  endtask

  // L1As of the used frames in crossing order, with the ECRs between them,
  // give the L1ID of every event, with no L1A delay or ECR skew
  function void check_l1ids(string what, output int l1as);
    int expected[$];
    int counter, reset_value, seen, bad;
    ctc_settings s;
    s = model.cfg.at(model.xing);
    if (s.l1a_delay() != 0 || s.cmd_delay(CMD_ECR) != 0)
      fail($sformatf("%s: the L1ID check needs no L1A delay and no ECR skew", what));
    reset_value = s.ecr_reset();
    counter = 0;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step step;
      step = model.fo_steps[i];
      if (!step.used) continue;
      if (step.used_data[FC_ECR]) counter = reset_value;
      if (step.used_data[FC_L1A]) begin
        expected.push_back(counter);
        counter = (counter + 1) % L1ID_MOD;
      end
    end
    l1as = expected.size();
    seen = 0;
    bad = 0;
    foreach (seen_events[i]) begin
      bit [31:0] header;
      header = seen_events[i][0];
      if (header[31:28] != 4'hA) continue;
      if (seen < expected.size() && int'(header[23:0]) != expected[seen]) begin
        bad++;
        if (bad <= 5)
          fail($sformatf("%s: event %0d has L1ID %06h, the used frames give %06h", what, seen, header[23:0],
                         expected[seen]));
      end
      seen++;
    end
    if (seen != expected.size())
      fail($sformatf("%s: %0d events for %0d L1As in used frames", what, seen, expected.size()));
    $display("FAILOVER L1ID %s: %0d events, %0d L1As in used frames, %0d L1IDs out of sequence", what, seen,
             expected.size(), bad);
  endfunction

  // =========================================================================
  // Both inputs clean
  // =========================================================================
  task automatic test_failover_clean();
    int agreements;
    max_cycles = 400_000;
    failover_traffic(10000);
    keep_events = 1;
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "clean");
    background_commands(300, 300);
    wait_crossings(3000);
    check_failover_regs();
    fc_write(A_CAL_SPACING, 16'd77);
    fc_flush();
    fc_commit_now();
    wait_crossings(3000);
    stop_background_commands();
    fc_flush();
    check_background_registers();
    i2c_check(A_ACTIVE | A_CAL_SPACING, 1);
    drain();

    // Clean aligned inputs never differ, so nothing moves
    scan_clear();
    scan_losses(0, model.xing, "clean");
    scan_report("clean");
    agreements = 0;
    foreach (model.fo_steps[i]) if (model.fo_steps[i].agree) agreements++;
    if (model.fo_switch_cnt != 0 || model.fo_subst_cnt != 0 || model.fo_mismatch_cnt != 0)
      fail($sformatf("clean inputs: %0d switches, %0d substitutions, %0d mismatches", model.fo_switch_cnt,
                     model.fo_subst_cnt, model.fo_mismatch_cnt));
    if (scan_used != scan_crossings) fail($sformatf("clean inputs: %0d of %0d crossings without a used frame",
                                                    scan_crossings - scan_used, scan_crossings));
    if (events_checked != l1a_sent) fail($sformatf("clean inputs: %0d events for %0d L1As sent", events_checked,
                                                   l1a_sent));
    if (background_ecrs == 0 || background_writes == 0) fail("clean inputs: no ECR or no write sent");
    begin
      int l1as;
      check_l1ids("clean", l1as);
    end
    $display("FEATURE failover_clean crossings=%0d agreements=%0d l1a=%0d events=%0d ecrs=%0d writes=%0d",
             scan_crossings, agreements, l1a_sent, events_checked, background_ecrs, background_writes);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Random faults on A, B clean
  // =========================================================================
  task automatic test_failover_a_faults();
    max_cycles = 600_000;
    failover_traffic();
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "A faults");
    background_commands(400, 400);
    link_miss_ppm[0] = 20000;
    link_sbe_ppm[0]  = 30000;
    link_dbe_ppm[0]  = 20000;
    link_tbe_ppm[0]  = 3000;
    wait_crossings(4000);
    check_failover_regs();

    // Bad enough for A to drop below the limit of 4 now and then
    failover_commit_checked(1, 0, 4, "A faults, limit 4");
    link_miss_ppm[0] = 100000;
    link_sbe_ppm[0]  = 100000;
    link_dbe_ppm[0]  = 100000;
    wait_crossings(3000);
    stop_background_commands();
    link_miss_ppm[0] = 0;
    link_sbe_ppm[0]  = 0;
    link_dbe_ppm[0]  = 0;
    link_tbe_ppm[0]  = 0;
    drain();

    scan_clear();
    scan_losses(0, model.xing, "A faults");
    scan_report("A faults");
    if (link_missed[0] == 0 || link_sbe_sent[0] == 0 || link_dbe_sent[0] == 0 || link_tbe_sent[0] == 0)
      fail("A faults: some fault kind was never sent on A");
    if (model.fo_subst_cnt == 0) fail("A faults: no substitution");
    expect_bins('{"mismatch", "trust_regained", "a_down", "a_up", "switch_active"});
    $display("FEATURE failover_a_faults missing=%0d single=%0d double=%0d triple=%0d substitutions=%0d mismatches=%0d switches=%0d l1a=%0d events=%0d",
             link_missed[0], link_sbe_sent[0], link_dbe_sent[0], link_tbe_sent[0], model.fo_subst_cnt,
             model.fo_mismatch_cnt, model.fo_switch_cnt, l1a_sent, events_checked);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // A stuck at 0x0000 and at 0xFFFF with its valid high
  // =========================================================================
  task automatic stuck_window(ctc_link_state_e state, int length, string what);
    longint first, x_first, x_last;
    first = g_now() + 10;
    link_window(0, first, first + length - 1, state);
    wait_g(first + length + 40);
    x_first = g_to_xing(first);
    x_last  = g_to_xing(first + length - 1);
    for (longint x = x_first; x <= x_last; x++) begin
      ctc_fo_step s;
      if (!model.fo_step_at(x, s)) fail($sformatf("%s: crossing %0d not in the log", what, x));
      else if (s.kind[0] != FRAME_DOUBLE) begin
        fail($sformatf("%s: crossing %0d, input A %s, not a double error", what, x, kind_name(s.kind[0])));
        break;
      end
    end
  endtask

  task automatic test_failover_stuck();
    int switches;
    max_cycles = 500_000;
    failover_traffic();
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "stuck");

    // Stuck at zero on the active input
    stuck_window(LINK_STUCK0, 400, "stuck at 0x0000");
    measure_switch(g_to_xing(g_now() - 450), "stuck at 0x0000");
    check_failover_regs();

    // Stuck at ones on the active input, after the move back
    back_to_a("stuck at 0x0000");
    stuck_window(LINK_STUCK1, 400, "stuck at 0xFFFF");
    measure_switch(g_to_xing(g_now() - 450), "stuck at 0xFFFF");
    check_failover_regs();

    // Stuck at zero on the standby: A goes down, nothing moves
    wait_up(0, 2000, "standby stuck");
    switches = model.fo_switch_cnt;
    stuck_window(LINK_STUCK0, 200, "standby stuck at 0x0000");
    if (model.fo_switch_cnt != switches) fail("standby stuck at 0x0000: the active input changed");
    wait_up(0, 2000, "standby stuck");
    drain();
    scan_clear();
    scan_losses(0, model.xing, "stuck");
    scan_report("stuck");
    if (scan_lost_command > 0) fail($sformatf("stuck: %0d command frames lost with B usable", scan_lost_command));
    if (events_checked != l1a_sent) fail($sformatf("stuck: %0d events for %0d L1As sent", events_checked, l1a_sent));
    $display("FEATURE failover_stuck switches=%0d a_dbe=%0d worst delay=%0d l1a=%0d events=%0d",
             model.fo_switch_cnt, model.fo_dbe_cnt[0], worst_delay, l1a_sent, events_checked);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // A dead for 1,000 crossings and back
  // =========================================================================
  task automatic test_failover_dead();
    longint first, x_first, x_last, x_up;
    int limit;
    max_cycles = 500_000;
    failover_traffic();
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "dead");
    limit = fo_limit();

    first = g_now() + 10;
    link_window(0, first, first + 999, LINK_DEAD);
    wait_g(first + 500);
    check_failover_regs();
    wait_g(first + 999 + limit + 60);
    x_first = g_to_xing(first);
    x_last  = g_to_xing(first + 999);

    // A was clean before the dead period, so the switch comes exactly
    // FAILOVER_LIMIT crossings after its start
    measure_switch(x_first, "dead");
    if (model.fo_changes.size() != 1 || model.fo_changes[0].xing != x_first + limit - 1)
      fail($sformatf("dead: %0d changes of the active input, the first after crossing %0d, expected one after %0d",
                     model.fo_changes.size(), model.fo_changes.size() ? model.fo_changes[0].xing : -1,
                     x_first + limit - 1));

    // A up again after FAILOVER_LIMIT clean frames
    x_up = -1;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step s;
      s = model.fo_steps[i];
      if (s.xing > x_last && !s.up[0] && s.next_up[0] && x_up < 0) x_up = s.xing;
    end
    $display("FAILOVER RETURN dead: A sends again from crossing %0d, up from crossing %0d", x_last + 1, x_up + 1);
    if (x_up != x_last + limit)
      fail($sformatf("dead: A up after the step of crossing %0d, expected %0d", x_up, x_last + limit));
    if (model.fo_active != 1) fail("dead: the active input left B without a commit");
    check_failover_regs();
    drain();

    scan_clear();
    scan_losses(0, model.xing, "dead");
    scan_report("dead");
    if (scan_used != scan_crossings)
      fail($sformatf("dead: %0d crossings without a used frame", scan_crossings - scan_used));
    if (events_checked != l1a_sent) fail($sformatf("dead: %0d events for %0d L1As sent", events_checked, l1a_sent));
    $display("FEATURE failover_dead delay=%0d a_missing=%0d substitutions=%0d l1a=%0d events=%0d", worst_delay,
             model.fo_miss_cnt[0], model.fo_subst_cnt, l1a_sent, events_checked);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Faults on both inputs, with and without triple errors
  // =========================================================================
  task automatic test_failover_both_faults(bit triple);
    string what;
    longint from;
    what = triple ? "both inputs with triple errors" : "both inputs";
    max_cycles = 600_000;
    failover_traffic();
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, what);
    from = model.xing + 1;
    background_commands(300, 300);
    for (int link = 0; link < 2; link++) begin
      link_miss_ppm[link] = 20000;
      link_sbe_ppm[link]  = 30000;
      link_dbe_ppm[link]  = 20000;
      link_tbe_ppm[link]  = triple ? 5000 : 0;
    end
    wait_crossings(4000);
    check_failover_regs();
    wait_crossings(4000);
    stop_background_commands();
    drain();

    scan_clear();
    scan_losses(from, model.xing, what);
    scan_report(what);
    if (scan_neither == 0) fail($sformatf("%s: no crossing without a usable frame", what));
    if (scan_subst == 0) fail($sformatf("%s: no substitution", what));
    if (triple && link_tbe_sent[0] + link_tbe_sent[1] == 0) fail($sformatf("%s: no triple error sent", what));
    expect_bins('{"choice_clean_standby", "choice_corr_active", "choice_corr_standby", "choice_none", "substitution"});
    if (scan_lost_command > 0)
      fail($sformatf("%s: %0d crossings lost their commands while an input had a usable frame (%0d untrusted, %0d down), and %0d idle frames were lost so",
                     what, scan_lost_command, scan_lost_untrusted, scan_lost_down, scan_lost_idle));
    $display("FEATURE %s tbe=%0d/%0d mismatches=%0d substitutions=%0d neither usable=%0d lost with a usable standby=%0d (command %0d) l1a=%0d events=%0d",
             test_name, link_tbe_sent[0], link_tbe_sent[1], model.fo_mismatch_cnt, model.fo_subst_cnt, scan_neither,
             scan_lost_command + scan_lost_idle, scan_lost_command, l1a_sent, events_checked);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // B one crossing late or early, faults on A
  // =========================================================================
  // Writes of repeated nibbles put equal frames in adjacent crossings, the
  // one case in which two inputs a crossing apart show equal frames
  task automatic test_failover_offset(int offset);
    string what;
    int used_b, l1as_a, offset_steps;
    what = (offset > 0) ? "B late" : "B early";
    max_cycles = 500_000;
    failover_traffic();
    b_offset = offset;
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(200);
    link_miss_ppm[0] = 20000;
    link_sbe_ppm[0]  = 30000;
    link_dbe_ppm[0]  = 20000;
    for (int i = 0; i < 60; i++) begin
      wait_crossings(50);
      case (i % 3)
        0: fc_write(A_CAL_COUNT, 16'h0011);
        1: fc_write(A_CAL_SPACING, 16'h0000);
        default: fc_write(A_TP_WIDTH, 16'h0033);
      endcase
      if (i % 7 == 3) extra_bits[FC_ECR] = 1;
      if (i == 30) begin
        if (!model.fo_offset) fail($sformatf("%s: OFFSET not set", what));
        check_failover_regs();
      end
    end
    link_miss_ppm[0] = 0;
    link_sbe_ppm[0]  = 0;
    link_dbe_ppm[0]  = 0;
    drain();

    // Every used frame is A's, and every L1A of a usable A frame acted once
    used_b = 0;
    l1as_a = 0;
    offset_steps = 0;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step s;
      s = model.fo_steps[i];
      if (s.used && s.used_b) used_b++;
      if (usable(s.kind[0]) && s.data[0][FC_L1A]) l1as_a++;
      if (s.offset) offset_steps++;
      if (s.agree || s.trusted) begin
        fail($sformatf("%s: inputs a crossing apart agreed in crossing %0d", what, s.xing));
        break;
      end
    end
    if (used_b > 0) fail($sformatf("%s: %0d frames used from B", what, used_b));
    if (events_checked != l1as_a)
      fail($sformatf("%s: %0d events for %0d L1As in usable frames of A", what, events_checked, l1as_a));
    if (offset_steps == 0) fail($sformatf("%s: OFFSET never set", what));
    expect_bins('{"offset_set", "mismatch"});
    $display("FEATURE %s offset crossings=%0d mismatches=%0d used from B=%0d l1a sent=%0d usable on A=%0d events=%0d A missing/single/double=%0d/%0d/%0d",
             test_name, offset_steps, model.fo_mismatch_cnt, used_b, l1a_sent, l1as_a, events_checked,
             link_missed[0], link_sbe_sent[0], link_dbe_sent[0]);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // A down with B one crossing late
  // =========================================================================
  // A sends only corrected frames, which are used but count as bad, so it
  // goes down while it still delivers. OFFSET is set, so the late B must
  // not become active: it would repeat the frame of the step in which A
  // went down. L1As in every crossing around that step make it an L1A.
  task automatic test_failover_late_switch();
    longint x, down_x;
    int limit, l1as_used;
    max_cycles = 300_000;
    failover_traffic();
    b_offset = 1;
    l1a_enable = 1;
    wait_crossings(300);
    if (!model.fo_offset) fail("late switch: OFFSET not set before A degrades");
    limit = fo_limit();
    x = model.xing + 60;
    for (longint i = x - 8; i <= x + 8; i++) schedule(i, FC_L1A);
    wait_g(xing_to_g(x - limit + 1) - 1);
    link_sbe_ppm[0] = 1000000;
    wait_g(xing_to_g(x + 200));
    check_failover_regs();
    link_sbe_ppm[0] = 0;
    wait_crossings(200);
    drain();

    down_x = -1;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step s;
      s = model.fo_steps[i];
      if (s.up[0] && !s.next_up[0] && down_x < 0) down_x = s.xing;
    end
    l1as_used = 0;
    foreach (model.fo_steps[i]) if (model.fo_steps[i].used && model.fo_steps[i].used_data[FC_L1A]) l1as_used++;
    $display("FEATURE failover_late_switch A down after crossing %0d, OFFSET %0d, changes=%0d, l1a sent=%0d acted=%0d events=%0d",
             down_x, model.fo_offset, model.fo_changes.size(), l1a_sent, l1as_used, events_checked);
    if (down_x < 0) fail("late switch: A never went down");
    if (model.fo_changes.size() != 0)
      fail($sformatf("late switch: the active input changed after crossing %0d with OFFSET set",
                     model.fo_changes[0].xing));
    if (l1as_used != l1a_sent || events_checked != l1a_sent)
      fail($sformatf("late switch: %0d L1As sent, %0d acted and %0d events", l1a_sent, l1as_used, events_checked));
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Addressed writes across a dying input
  // =========================================================================
  // Three writes back to back, the first frame of the second in crossing
  // w. A stops at frame k of the second write, so the switch comes
  // FAILOVER_LIMIT crossings later inside the fourth. With degrade set, A
  // sends random corrected and double frames for 20 crossings before.
  task automatic dying_write(int k, bit degrade);
    bit [15:0] address[4], data[4];
    longint w, dead_first;
    int errors_before, limit;
    string what;
    what = $sformatf("write, A dead from frame %0d%s", k, degrade ? " after degrading" : "");
    limit = fo_limit();
    address = '{A_TP_WIDTH, A_CAL_COUNT, A_CAL_SPACING, A_DRIFT_PERIOD};
    for (int i = 0; i < 4; i++) data[i] = 16'($urandom_range(1, 63));
    w = model.xing + 80;
    for (int i = 0; i < 4; i++) schedule_write(w + 8 * (i - 1) + 7, address[i], data[i]);
    errors_before = model.write_err_cnt;
    dead_first = xing_to_g(w + k - 1);
    link_window(0, dead_first, dead_first + 99, LINK_DEAD);
    if (degrade) begin
      wait_g(dead_first - 20);
      link_sbe_ppm[0] = 300000;
      link_dbe_ppm[0] = 300000;
      wait_g(dead_first);
      link_sbe_ppm[0] = 0;
      link_dbe_ppm[0] = 0;
    end
    wait_g(dead_first + 100 + 20);
    measure_switch(w - 30, what);
    if (model.write_err_cnt != errors_before)
      fail($sformatf("%s: %0d writes broken although B was usable and trusted", what,
                     model.write_err_cnt - errors_before));
    for (int i = 0; i < 4; i++) begin
      if (model.cfg.shadow.get(address[i]) != data[i])
        fail($sformatf("%s: write %0d of %04h to %04h not applied", what, i, data[i], address[i]));
      i2c_check(address[i], 1);
    end
    back_to_a(what);
    wait_trusted(400, what);
  endtask

  task automatic test_failover_write();
    max_cycles = 1_500_000;
    failover_traffic();
    l1a_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "write");
    for (int k = 1; k <= 8; k++) dying_write(k, 0);
    for (int k = 1; k <= 8; k += 3) dying_write(k, 1);
    drain();
    scan_clear();
    scan_losses(0, model.xing, "write");
    scan_report("write");
    if (scan_lost_command > 0) fail($sformatf("write: %0d command frames lost with B usable", scan_lost_command));
    $display("FEATURE failover_write switches=%0d worst delay=%0d substitutions=%0d write errors=%0d", model.fo_switch_cnt,
             worst_delay, model.fo_subst_cnt, model.write_err_cnt);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Commits of FCMD_PRIMARY and FAILOVER_EN while failed over
  // =========================================================================
  // The boundary of the last commit, the latest crossing with BCID 0
  function longint last_boundary();
    for (longint x = model.xing; x > model.xing - 1000 && x >= 0; x--)
      if (model.bcid(x) == 0) return x;
    return -1;
  endfunction

  function void expect_step(longint x, bit commit, bit moved, bit refused, bit blocked, bit switched,
                            string what);
    ctc_fo_step s;
    if (!model.fo_step_at(x, s)) begin
      fail($sformatf("%s: crossing %0d not in the log", what, x));
      return;
    end
    $display("FAILOVER COMMIT %s: boundary %0d commit=%0d moved=%0d refused=%0d blocked=%0d switched=%0d active %s to %s",
             what, x, s.commit, s.commit_moved, s.commit_refused, s.switch_blocked, s.switched,
             s.active ? "B" : "A", s.next_active ? "B" : "A");
    if (s.commit != commit || s.commit_moved != moved || s.commit_refused != refused || s.switch_blocked != blocked ||
        s.switched != switched) begin
      for (longint y = x - 18; y <= x + 1; y++) begin
        ctc_fo_step t;
        if (model.fo_step_at(y, t))
          $display("FAILOVER STEP %0d: A %s B %s active %s up %0d%0d bad runs %0d/%0d enable %0d primary %0d limit %0d",
                   y, kind_name(t.kind[0]), kind_name(t.kind[1]), t.active ? "B" : "A", t.up[0], t.up[1],
                   t.bad_run[0], t.bad_run[1], t.failover_en, t.primary, t.limit);
      end
      fail($sformatf("%s: boundary step %0d commit/moved/refused/blocked/switched %0d%0d%0d%0d%0d, expected %0d%0d%0d%0d%0d",
                     what, x, s.commit, s.commit_moved, s.commit_refused, s.switch_blocked, s.switched, commit,
                     moved, refused, blocked, switched));
    end
  endfunction

  task automatic dead_until_switch(longint first, longint last, string what);
    link_window(0, first, last, LINK_DEAD);
    while (model.fo_active != 1) begin
      if (g_now() > first + 300) begin
        fail($sformatf("%s: no switch to B", what));
        return;
      end
      @(posedge vif.clk);
    end
  endtask

  // A commit armed now and taken at a BCR sent in crossing x, so at
  // boundary x + 1. A goes dead so that its bad run reaches the limit in
  // the step of the boundary.
  task automatic aimed_commit(bit enable, bit primary, string what, output longint boundary);
    longint x;
    int limit;
    limit = fo_limit();
    failover_config(enable, primary, limit);
    while (crossings_to_boundary() < 300) wait_crossings(50);
    fc_write(A_CMD, 16'h0001);
    fc_flush();
    x = model.xing + 40;
    boundary = x + 1;
    schedule(x, FC_BCR);
    link_window(0, xing_to_g(boundary - limit + 1), xing_to_g(boundary + 200), LINK_DEAD);
    while (model.xing < boundary + 5) @(posedge vif.clk);
    if (last_boundary() != boundary)
      fail($sformatf("%s: commit boundary at crossing %0d, aimed at %0d", what, last_boundary(), boundary));
  endtask

  task automatic test_failover_commits();
    longint first, boundary;
    int limit, switches;
    max_cycles = 1_500_000;
    failover_traffic();
    l1a_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "commits");
    limit = fo_limit();

    // Failed over, A back: FCMD_PRIMARY to B moves nothing, back to A
    // moves to A
    first = g_now() + 10;
    dead_until_switch(first, first + 99, "commits, first failover");
    wait_g(first + 100);
    wait_up(0, 400, "commits");
    failover_commit_checked(1, 1, limit, "primary B");
    expect_step(last_boundary(), 1, 0, 0, 0, 0, "primary B while on B");
    failover_commit_checked(1, 1, limit, "primary B again");
    expect_step(last_boundary(), 0, 0, 0, 0, 0, "primary B written with its old value");
    failover_commit_checked(1, 0, limit, "primary A");
    expect_step(last_boundary(), 1, 1, 0, 0, 0, "primary A with A up");
    if (model.fo_active != 0) fail("commits: not back on A");

    // Failed over with A still dead: moves onto A are refused
    first = g_now() + 10;
    dead_until_switch(first, first + 1999, "commits, second failover");
    failover_commit_checked(1, 1, limit, "primary B, A dead");
    failover_commit_checked(1, 0, limit, "primary A, A dead");
    expect_step(last_boundary(), 1, 0, 1, 0, 0, "primary A with A down");
    failover_commit_checked(0, 0, limit, "failover off, A dead");
    expect_step(last_boundary(), 1, 0, 1, 0, 0, "failover cleared with A down");
    if (model.fo_active != 1) fail("commits: moved onto a down A");

    // A back while failover is off: nothing moves until the clearing
    // commit after the enabling one
    wait_g(first + 2000);
    wait_up(0, 400, "commits, failover off");
    wait_crossings(100);
    if (model.fo_active != 1) fail("commits: the active input moved with failover off");
    failover_commit_checked(1, 0, limit, "failover on, A up");
    expect_step(last_boundary(), 0, 0, 0, 0, 0, "failover set");
    failover_commit_checked(0, 0, limit, "failover off, A up");
    expect_step(last_boundary(), 1, 1, 0, 0, 0, "failover cleared with A up");

    // Failover off and A dead: A stays active and down, B substitutes.
    // The enabling commit lets rule 2 switch in its own boundary step.
    first = g_now() + 10;
    switches = model.fo_switch_cnt;
    link_window(0, first, first + 599, LINK_DEAD);
    wait_g(first + 200);
    if (model.fo_switch_cnt != switches || model.fo_up[0]) fail("commits: switched with failover off, or A not down");
    failover_commit_checked(1, 0, limit, "failover on, A down");
    expect_step(last_boundary(), 0, 0, 0, 0, 1, "failover set with A down");
    check_failover_regs();
    wait_g(first + 600);
    back_to_a("failover set with A down");

    // A smaller limit acts in its boundary step
    failover_commit_checked(1, 0, 255, "limit 255");
    first = g_now() + 10;
    link_window(0, first, first + 499, LINK_DEAD);
    wait_g(first + 100);
    if (model.fo_active != 0) fail("commits: switched before the limit of 255");
    failover_commit_checked(1, 0, limit, "limit back to 16");
    expect_step(last_boundary(), 0, 0, 0, 0, 1, "smaller limit with A bad for longer");
    wait_g(first + 500);
    back_to_a("smaller limit");

    // Commit and switch aimed at one crossing: a change of FCMD_PRIMARY
    // takes the move itself, a cleared FAILOVER_EN keeps the down A
    wait_trusted(400, "commits, aimed");
    aimed_commit(1, 1, "aimed, primary B", boundary);
    expect_step(boundary, 1, 1, 0, 1, 0, "aimed, primary B");
    wait_crossings(250);
    failover_commit_checked(1, 0, limit, "primary A after the aimed commit");
    wait_trusted(400, "commits, aimed");
    aimed_commit(0, 0, "aimed, failover cleared", boundary);
    expect_step(boundary, 1, 0, 0, 0, 0, "aimed, failover cleared");
    if (model.fo_active != 0) fail("commits: aimed clearing commit lost A");
    wait_crossings(250);
    failover_commit_checked(1, 0, limit, "failover on after the aimed commit");

    drain();
    scan_clear();
    scan_losses(0, model.xing, "commits");
    scan_report("commits");
    expect_bins('{"commit_move", "commit_refused_down", "commit_and_switch", "switch_active"});
    $display("FEATURE failover_commits changes=%0d switches=%0d substitutions=%0d commits=%0d", model.fo_changes.size(),
             model.fo_switch_cnt, model.fo_subst_cnt, model.cfg.commit_cnt);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Reset under traffic with either input down
  // =========================================================================
  task automatic reset_now(string what);
    longint at;
    at = clock.cycle + 3 + $urandom_range(0, 9);
    reset_start.push_back(at);
    reset_length.push_back($urandom_range(2, 25));
    while (!reset_in(clock.cycle + 1)) @(posedge vif.clk);
    while (reset_in(clock.cycle + 1)) @(negedge vif.clk);
    // First cycle after reset
    check_failover_regs();
    $display("FAILOVER RESET %s at cycle %0d", what, at);
  endtask

  task automatic test_failover_reset();
    longint first;
    max_cycles = 800_000;
    failover_traffic();
    l1a_enable = 1;
    l1a_mean = 10;
    directed_after_reset = 1;
    wait_crossings(100);
    wait_trusted(400, "reset");

    // A dead and B active at reset; A dead on after it, so the block fails
    // over again from the reset values
    first = g_now() + 10;
    link_window(0, first, first + 599, LINK_DEAD);
    wait_g(first + 100);
    if (model.fo_active != 1) fail("reset: no failover before the first reset");
    reset_now("A down, B active");
    wait_g(first + 300);
    measure_switch(0, "after the reset with A dead");
    wait_g(first + 700);

    // B active with both inputs up
    wait_up(0, 400, "reset");
    if (model.fo_active != 1) fail("reset: B not active before the second reset");
    reset_now("both up, B active");
    wait_crossings(300);

    // B dead, A active
    first = g_now() + 10;
    link_window(1, first, first + 599, LINK_DEAD);
    wait_g(first + 100);
    if (model.fo_up[1]) fail("reset: B not down before the third reset");
    reset_now("B down, A active");
    wait_g(first + 700);
    wait_trusted(400, "reset, B back");
    wait_crossings(300);
    drain();
    expect_bins('{"b_down", "b_up", "a_down", "a_up", "switch_active"});
    $display("FEATURE failover_reset resets=%0d", resets_done);
    check_failover_regs();
    final_reads();
  endtask

  // =========================================================================
  // Target: A faulty, stuck and dead, B clean, under traffic
  // =========================================================================
  task automatic target_faults(bit on);
    link_miss_ppm[0] = on ? 20000 : 0;
    link_sbe_ppm[0]  = on ? 20000 : 0;
    link_dbe_ppm[0]  = on ? 10000 : 0;
    link_tbe_ppm[0]  = on ? 1000 : 0;
  endtask

  task automatic test_failover_target();
    longint first;
    int l1as, limit, switches, l1as_lost, l1as_spurious, differing;
    max_cycles = 1_500_000;
    failover_traffic();
    keep_events = 1;
    l1a_enable = 1;
    bcr_enable = 1;
    wait_crossings(100);
    wait_trusted(400, "target");
    limit = fo_limit();
    background_commands(300, 300);
    target_faults(1);
    wait_crossings(2000);

    // Stuck at zero, then back to A
    first = g_now() + 10;
    link_window(0, first, first + 299, LINK_STUCK0);
    wait_g(first + 300 + 20);
    measure_switch(g_to_xing(first) - 2 * limit, "target, stuck at 0x0000");
    check_failover_regs();
    back_to_a("target, stuck at 0x0000");
    wait_crossings(1500);

    // One dead period of 1,000 crossings
    first = g_now() + 10;
    link_window(0, first, first + 999, LINK_DEAD);
    wait_g(first + 500);
    measure_switch(g_to_xing(first) - 2 * limit, "target, dead");
    check_failover_regs();
    wait_g(first + 1000 + 1500);
    stop_background_commands();
    target_faults(0);
    drain();

    scan_clear();
    scan_losses(0, model.xing, "target");
    scan_report("target");
    check_l1ids("target", l1as);

    // B is clean and aligned, so its frame is the frame sent: every L1A
    // sent must act, and a crossing acting other data is counted
    l1as_lost = 0;
    l1as_spurious = 0;
    differing = 0;
    foreach (model.fo_steps[i]) begin
      ctc_fo_step step;
      bit [10:0] acted;
      step = model.fo_steps[i];
      if (step.kind[1] != FRAME_CLEAN) begin
        fail($sformatf("target: input B %s in crossing %0d", kind_name(step.kind[1]), step.xing));
        break;
      end
      acted = step.used ? step.used_data : 11'd0;
      if (acted != step.data[1]) differing++;
      if (step.data[1][FC_L1A] && !acted[FC_L1A]) begin
        l1as_lost++;
        fail($sformatf("target: the L1A sent in crossing %0d did not act (A %s, trusted %0d)", step.xing,
                       kind_name(step.kind[0]), step.trusted));
      end
      if (!step.data[1][FC_L1A] && acted[FC_L1A]) l1as_spurious++;
    end
    switches = 0;
    foreach (model.fo_changes[i]) if (!model.fo_changes[i].by_commit) switches++;
    if (delays_measured != 2) fail($sformatf("target: %0d failovers measured, expected 2", delays_measured));
    $display("FAILOVER TARGET crossings=%0d l1as sent=%0d acted=%0d lost=%0d spurious=%0d events=%0d substitutions=%0d switches=%0d worst failover delay=%0d crossings (limit %0d, required at most %0d) crossings acting other than the frame sent=%0d lost with a usable standby=%0d (command %0d) mismatches=%0d A missing/single/double/triple=%0d/%0d/%0d/%0d",
             scan_crossings, l1a_sent, l1as, l1as_lost, l1as_spurious, events_checked, model.fo_subst_cnt, switches,
             worst_delay, limit, limit + 1, differing, scan_lost_command + scan_lost_idle, scan_lost_command,
             model.fo_mismatch_cnt, link_missed[0], link_sbe_sent[0], link_dbe_sent[0], link_tbe_sent[0]);
    check_failover_regs();
    final_reads();
  endtask
endclass
