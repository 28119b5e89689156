// ===========================================================================
// ctc_coverage.svh : cover points of the test plan
// ===========================================================================
class ctc_coverage;
  int carry;
  int coarse;
  int outcome;
  bit ev_busy;
  bit ev_run;
  bit ev_bcid_na;
  bit ev_nodata;
  bit ev_sbe;
  bit ev_trunc;
  bit ev_overflow;
  int ev_win_len;
  int ev_words;
  int pr_count;
  bit pr_overflow;
  int pr_width;

  // Bin counts, kept in every simulator for the log and the tests' checks
  int n_carry[3];
  int n_coarse[16];
  int n_outcome[3];
  int n_flag[7][2];
  int n_win_len[6];
  int n_words[4];
  int n_count_width[5][3];
  int n_overflow[2];
  int n_overflow_width[3];

  // Failover cases, one bin each, in the order of fo_names
  localparam int FO_BINS = 17;
  int fo_case;
  int n_fo[FO_BINS];
  string fo_names[FO_BINS] = '{"choice_clean_active", "choice_clean_standby", "choice_corr_active",
                               "choice_corr_standby", "choice_none", "substitution", "mismatch",
                               "offset_set", "trust_regained", "switch_active", "commit_move",
                               "commit_refused_down", "commit_and_switch", "a_down", "a_up", "b_down",
                               "b_up"};

  // Noise monitor cases, one bin each, in the order of the model's
  // NOISE_COV_* events
  int noise_case;
  int n_noise[NOISE_COV_BINS];
  string noise_names[NOISE_COV_BINS] = '{"end_length", "cut_commit", "cut_waiting", "bank_taken",
                                         "bank_skipped", "decision_room", "decision_limit", "clear_and_set",
                                         "release_at_end", "mask_mid_pulse", "unmask_mid_pulse",
                                         "commit_at_length_end"};

  covergroup cg_hit;
    cp_carry: coverpoint carry {
      bins value[] = {[0:2]};
    }
    cp_coarse: coverpoint coarse {
      bins value[] = {[0:15]};
    }
    cp_outcome: coverpoint outcome {
      bins pushed  = {0};
      bins merged  = {1};
      bins dropped = {2};
    }
  endgroup

  covergroup cg_event;
    cp_busy: coverpoint ev_busy;
    cp_run: coverpoint ev_run;
    cp_bcid_na: coverpoint ev_bcid_na;
    cp_nodata: coverpoint ev_nodata;
    cp_sbe: coverpoint ev_sbe;
    cp_trunc: coverpoint ev_trunc;
    cp_overflow: coverpoint ev_overflow;
    cp_win_len: coverpoint ev_win_len {
      bins value[] = {[0:5]};
    }
    cp_words: coverpoint ev_words {
      bins header_only = {3};
      bins few         = {[4:10]};
      bins several     = {[11:40]};
      bins many        = {[41:$]};
    }
  endgroup

  covergroup cg_primitive;
    cp_count: coverpoint pr_count {
      bins value[] = {[0:4]};
    }
    cp_overflow: coverpoint pr_overflow;
    cp_width: coverpoint pr_width {
      bins value[] = {[0:2]};
    }
    x_count_width: cross cp_count, cp_width;
  endgroup

  covergroup cg_failover;
    cp_case: coverpoint fo_case {
      bins choice_clean_active  = {0};
      bins choice_clean_standby = {1};
      bins choice_corr_active   = {2};
      bins choice_corr_standby  = {3};
      bins choice_none          = {4};
      bins substitution         = {5};
      bins mismatch             = {6};
      bins offset_set           = {7};
      bins trust_regained       = {8};
      bins switch_active        = {9};
      bins commit_move          = {10};
      bins commit_refused_down  = {11};
      bins commit_and_switch    = {12};
      bins a_down               = {13};
      bins a_up                 = {14};
      bins b_down               = {15};
      bins b_up                 = {16};
    }
  endgroup

  covergroup cg_noise;
    cp_case: coverpoint noise_case {
      bins end_length           = {NOISE_COV_END_LENGTH};
      bins cut_commit           = {NOISE_COV_CUT_COMMIT};
      bins cut_waiting          = {NOISE_COV_CUT_WAITING};
      bins bank_taken           = {NOISE_COV_BANK_TAKEN};
      bins bank_skipped         = {NOISE_COV_BANK_SKIPPED};
      bins decision_room        = {NOISE_COV_DECISION_ROOM};
      bins decision_limit       = {NOISE_COV_DECISION_LIMIT};
      bins clear_and_set        = {NOISE_COV_CLEAR_AND_SET};
      bins release_at_end       = {NOISE_COV_RELEASE_AT_END};
      bins mask_mid_pulse       = {NOISE_COV_MASK_MID_PULSE};
      bins unmask_mid_pulse     = {NOISE_COV_UNMASK_MID_PULSE};
      bins commit_at_length_end = {NOISE_COV_COMMIT_AT_LENGTH_END};
    }
  endgroup

  function new();
    cg_hit       = new();
    cg_event     = new();
    cg_primitive = new();
    cg_failover  = new();
    cg_noise     = new();
  endfunction

  // One noise monitor event of the model
  function void sample_noise(int event_code);
    if (event_code < 0 || event_code >= NOISE_COV_BINS) return;
    noise_case = event_code;
    cg_noise.sample();
    n_noise[event_code]++;
  endfunction

  function int noise_count(string name);
    foreach (noise_names[k]) if (noise_names[k] == name) return n_noise[k];
    return -1;
  endfunction

  function void sample_hit(ctc_hit_info info);
    carry   = info.carry;
    coarse  = info.coarse;
    outcome = info.outcome;
    cg_hit.sample();
    if (carry >= 0 && carry < 3) n_carry[carry]++;
    if (coarse >= 0 && coarse < 16) n_coarse[coarse]++;
    if (outcome >= 0 && outcome < 3) n_outcome[outcome]++;
  endfunction

  function void sample_event(ctc_event e, bit run_form);
    bit [31:0] h;
    h = e.words[1];
    ev_busy     = h[27];
    ev_run      = run_form;
    // A run's later events carry BCID_NA where the model's header does not
    ev_bcid_na  = h[26] | run_form;
    ev_nodata   = h[25];
    ev_sbe      = h[23];
    ev_trunc    = h[22];
    ev_overflow = h[21];
    ev_win_len  = h[14:12];
    ev_words    = e.words.size();
    cg_event.sample();
    n_flag[0][ev_busy]++;
    n_flag[1][ev_run]++;
    n_flag[2][ev_bcid_na]++;
    n_flag[3][ev_nodata]++;
    n_flag[4][ev_sbe]++;
    n_flag[5][ev_trunc]++;
    n_flag[6][ev_overflow]++;
    if (ev_win_len < 6) n_win_len[ev_win_len]++;
    if (ev_words == 3) n_words[0]++;
    else if (ev_words >= 4 && ev_words <= 10) n_words[1]++;
    else if (ev_words >= 11 && ev_words <= 40) n_words[2]++;
    else if (ev_words >= 41) n_words[3]++;
  endfunction

  function void sample_primitive(ctc_primitive p, int width);
    pr_count    = p.count;
    pr_overflow = p.overflow;
    pr_width    = width;
    cg_primitive.sample();
    if (pr_count < 5 && pr_width < 3) n_count_width[pr_count][pr_width]++;
    n_overflow[pr_overflow]++;
    if (pr_overflow && pr_width < 3) n_overflow_width[pr_width]++;
  endfunction

  // One failover step of the model
  function void sample_failover(ctc_fo_step st);
    bit hit[FO_BINS];
    hit[st.choice == CHOICE_NONE ? 4 : st.choice - 1] = 1;
    hit[5]  = st.subst;
    hit[6]  = st.mismatch;
    hit[7]  = st.offset_set;
    hit[8]  = st.agree && !st.trusted;
    hit[9]  = st.switched;
    hit[10] = st.commit_moved;
    hit[11] = st.commit_refused;
    hit[12] = st.switch_blocked;
    hit[13] = st.up[0] && !st.next_up[0];
    hit[14] = !st.up[0] && st.next_up[0];
    hit[15] = st.up[1] && !st.next_up[1];
    hit[16] = !st.up[1] && st.next_up[1];
    for (int k = 0; k < FO_BINS; k++)
      if (hit[k]) begin
        fo_case = k;
        cg_failover.sample();
        n_fo[k]++;
      end
  endfunction

  function int failover_count(string name);
    foreach (fo_names[k]) if (fo_names[k] == name) return n_fo[k];
    return -1;
  endfunction

  function void report();
    $display("COVERAGE hit=%0.1f event=%0.1f primitive=%0.1f failover=%0.1f noise=%0.1f", cg_hit.get_coverage(),
             cg_event.get_coverage(), cg_primitive.get_coverage(), cg_failover.get_coverage(),
             cg_noise.get_coverage());
    report_bins();
  endfunction

  // -------------------------------------------------------------------------
  // Bin counts of the test plan, one line per cover point
  // -------------------------------------------------------------------------
  function string counts(int values[$]);
    string s;
    s = "";
    foreach (values[i]) s = {s, $sformatf(" %0d", values[i])};
    return s;
  endfunction

  function int flag_count(int flag, int value);
    return n_flag[flag][value];
  endfunction

  function int width_count(int count, int width);
    return n_count_width[count][width];
  endfunction

  // Names of the bins with no sample
  function void missed_bins(output string names[$]);
    string flags[7] = '{"busy", "run", "bcid_na", "nodata", "sbe", "trunc", "overflow"};
    string sizes[4] = '{"header_only", "few", "several", "many"};
    string outcomes[3] = '{"pushed", "merged", "dropped"};
    int count_total[5];
    int width_total[3];
    names.delete();
    foreach (n_carry[i]) if (n_carry[i] == 0) names.push_back($sformatf("carry=%0d", i));
    foreach (n_coarse[i]) if (n_coarse[i] == 0) names.push_back($sformatf("coarse=%0d", i));
    foreach (n_outcome[i]) if (n_outcome[i] == 0) names.push_back(outcomes[i]);
    for (int f = 0; f < 7; f++)
      for (int v = 0; v < 2; v++) if (n_flag[f][v] == 0) names.push_back($sformatf("%s=%0d", flags[f], v));
    foreach (n_win_len[i]) if (n_win_len[i] == 0) names.push_back($sformatf("win_len=%0d", i));
    foreach (n_words[i]) if (n_words[i] == 0) names.push_back(sizes[i]);
    count_total = '{0, 0, 0, 0, 0};
    width_total = '{0, 0, 0};
    for (int c = 0; c < 5; c++)
      for (int w = 0; w < 3; w++) begin
        count_total[c] += n_count_width[c][w];
        width_total[w] += n_count_width[c][w];
      end
    foreach (count_total[c]) if (count_total[c] == 0) names.push_back($sformatf("candidates=%0d", c));
    foreach (n_overflow[v]) if (n_overflow[v] == 0) names.push_back($sformatf("primitive_overflow=%0d", v));
    foreach (width_total[w]) if (width_total[w] == 0) names.push_back($sformatf("road_width=%0d", w));
    for (int c = 0; c < 5; c++)
      for (int w = 0; w < 3; w++)
        if (n_count_width[c][w] == 0) names.push_back($sformatf("candidates=%0d/width=%0d", c, w));
    foreach (n_fo[k]) if (n_fo[k] == 0) names.push_back(fo_names[k]);
    foreach (n_noise[k]) if (n_noise[k] == 0) names.push_back({"noise_", noise_names[k]});
  endfunction

  function void report_bins();
    string names[$];
    string list;
    int    values[$];
    values.delete();
    foreach (n_carry[i]) values.push_back(n_carry[i]);
    $display("BINS carry%s", counts(values));
    values.delete();
    foreach (n_coarse[i]) values.push_back(n_coarse[i]);
    $display("BINS coarse%s", counts(values));
    values.delete();
    foreach (n_outcome[i]) values.push_back(n_outcome[i]);
    $display("BINS outcome pushed/merged/dropped%s", counts(values));
    $display("BINS flags 0/1 busy %0d %0d run %0d %0d bcid_na %0d %0d nodata %0d %0d sbe %0d %0d trunc %0d %0d overflow %0d %0d",
             n_flag[0][0], n_flag[0][1], n_flag[1][0], n_flag[1][1], n_flag[2][0], n_flag[2][1],
             n_flag[3][0], n_flag[3][1], n_flag[4][0], n_flag[4][1], n_flag[5][0], n_flag[5][1],
             n_flag[6][0], n_flag[6][1]);
    values.delete();
    foreach (n_win_len[i]) values.push_back(n_win_len[i]);
    $display("BINS win_len 0-5%s", counts(values));
    values.delete();
    foreach (n_words[i]) values.push_back(n_words[i]);
    $display("BINS words header_only/few/several/many%s", counts(values));
    for (int w = 0; w < 3; w++) begin
      values.delete();
      for (int c = 0; c < 5; c++) values.push_back(n_count_width[c][w]);
      $display("BINS candidates 0-4 at width %0d:%s, overflow %0d", w, counts(values),
               n_overflow_width[w]);
    end
    list = "";
    foreach (n_fo[k]) list = {list, $sformatf(" %s %0d", fo_names[k], n_fo[k])};
    $display("BINS failover%s", list);
    list = "";
    foreach (n_noise[k]) list = {list, $sformatf(" %s %0d", noise_names[k], n_noise[k])};
    $display("BINS noise%s", list);
    missed_bins(names);
    list = "";
    foreach (names[i]) list = {list, " ", names[i]};
    $display("BINS missed %0d of %0d:%s", names.size(), 71 + FO_BINS + NOISE_COV_BINS, list);
  endfunction
endclass

// ===========================================================================
// Scan monitor
// ===========================================================================
class ctc_scan_coverage;
  typedef enum int {
    ARMED,
    ARMED_READ,
    IGNORED,
    WAIT_FROZEN,
    WAIT_SWEEP,
    WAIT_DRAIN,
    TAKEN_WRAP,
    TAKEN_BCR,
    RELEASE,
    SWEEP_TRAFFIC,
    HIST_LOST,
    SPLIT_BEFORE,
    SPLIT_AT,
    SPLIT_AFTER
  } scan_bin_t;

  scan_bin_t kind;
  int        reached[int];

  covergroup cg_scan;
    cp_kind: coverpoint kind {
      bins armed         = {ARMED};
      bins armed_read    = {ARMED_READ};
      bins ignored       = {IGNORED};
      bins wait_frozen   = {WAIT_FROZEN};
      bins wait_sweep    = {WAIT_SWEEP};
      bins wait_drain    = {WAIT_DRAIN};
      bins taken_wrap    = {TAKEN_WRAP};
      bins taken_bcr     = {TAKEN_BCR};
      bins released      = {RELEASE};
      bins sweep_traffic = {SWEEP_TRAFFIC};
      bins hist_lost     = {HIST_LOST};
      bins split_before  = {SPLIT_BEFORE};
      bins split_at      = {SPLIT_AT};
      bins split_after   = {SPLIT_AFTER};
    }
  endgroup

  function new();
    cg_scan = new();
  endfunction

  function void sample(scan_bin_t k);
    kind = k;
    if (!reached.exists(int'(k))) reached[int'(k)] = 0;
    reached[int'(k)]++;
    cg_scan.sample();
  endfunction

  function int count(scan_bin_t k);
    return reached.exists(int'(k)) ? reached[int'(k)] : 0;
  endfunction

  function void report();
    string line;
    scan_bin_t k;
    line = "";
    k = k.first();
    forever begin
      line = {line, $sformatf(" %s=%0d", k.name(), count(k))};
      if (k == k.last()) break;
      k = k.next();
    end
    $display("COVERAGE scan=%0.1f%s", cg_scan.get_coverage(), line);
  endfunction
endclass

// ===========================================================================
// Streaming
// ===========================================================================
class ctc_stream_coverage;
  typedef enum int {
    LOST_CAP,
    LOST_LIMIT,
    LOST_FLAG,
    SHORT_1,
    SHORT_2,
    SHORT_3,
    FRAME_TRUNC,
    FRAME_DBE,
    SAME_XING,
    SLOTS_0,
    SLOTS_16
  } stream_bin_t;

  stream_bin_t kind;
  int          reached[int];

  covergroup cg_stream;
    cp_kind: coverpoint kind {
      bins lost_cap    = {LOST_CAP};
      bins lost_limit  = {LOST_LIMIT};
      bins lost_flag   = {LOST_FLAG};
      bins short_1     = {SHORT_1};
      bins short_2     = {SHORT_2};
      bins short_3     = {SHORT_3};
      bins frame_trunc = {FRAME_TRUNC};
      bins frame_dbe   = {FRAME_DBE};
      bins same_xing   = {SAME_XING};
      bins slots_0     = {SLOTS_0};
      bins slots_16    = {SLOTS_16};
    }
  endgroup

  function new();
    cg_stream = new();
  endfunction

  function void sample(stream_bin_t k);
    kind = k;
    if (!reached.exists(int'(k))) reached[int'(k)] = 0;
    reached[int'(k)]++;
    cg_stream.sample();
  endfunction

  function int count(stream_bin_t k);
    return reached.exists(int'(k)) ? reached[int'(k)] : 0;
  endfunction

  // Decisions of the model, each compared later through the frames and
  // counters they produce
  function void sample_decision(int kind_of_model);
    case (kind_of_model)
      STREAM_LOST_CAP:   sample(LOST_CAP);
      STREAM_LOST_LIMIT: sample(LOST_LIMIT);
      STREAM_SAME_XING:  sample(SAME_XING);
      STREAM_SLOTS_NONE: sample(SLOTS_0);
      STREAM_SLOTS_ALL:  sample(SLOTS_16);
      default: ;
    endcase
  endfunction

  // A frame that the scoreboard has compared
  function void sample_frame(ctc_event e);
    if (e.lost_flag) sample(LOST_FLAG);
    if (e.length == 1) sample(SHORT_1);
    if (e.length == 2) sample(SHORT_2);
    if (e.length == 3) sample(SHORT_3);
    if (e.words[1][22]) sample(FRAME_TRUNC);
    if (e.words[1][24]) sample(FRAME_DBE);
  endfunction

  function void report();
    string line, missed;
    int    hits;
    stream_bin_t k;
    line   = "";
    missed = "";
    hits   = 0;
    k = k.first();
    forever begin
      line = {line, $sformatf(" %s=%0d", k.name(), count(k))};
      if (count(k) == 0) missed = {missed, " ", k.name()};
      else hits++;
      if (k == k.last()) break;
      k = k.next();
    end
    $display("COVERAGE stream=%0.1f%s", cg_stream.get_coverage(), line);
    $display("BINS stream missed %0d of %0d:%s", k.num() - hits, k.num(), missed);
  endfunction
endclass

// ===========================================================================
// Regional readout requests
// ===========================================================================
class ctc_r3_coverage;
  typedef enum int {
    PKT_LOST,
    PKT_FRAME_LOSS,
    PKT_NODATA,
    PKT_DBE,
    PKT_SBE,
    PKT_TRUNC,
    PKT_OVERFLOW,
    LOST_DELIVERED,
    ALTERNATION,
    WITH_L1A,
    PAUSE_1,
    PAUSE_2,
    PAUSE_3,
    PAUSE_4,
    PAUSE_5,
    PAUSE_6,
    PAUSE_7
  } r3_bin_t;

  r3_bin_t kind;
  int      reached[int];

  covergroup cg_r3;
    cp_kind: coverpoint kind {
      bins pkt_lost       = {PKT_LOST};
      bins pkt_frame_loss = {PKT_FRAME_LOSS};
      bins pkt_nodata     = {PKT_NODATA};
      bins pkt_dbe        = {PKT_DBE};
      bins pkt_sbe        = {PKT_SBE};
      bins pkt_trunc      = {PKT_TRUNC};
      bins pkt_overflow   = {PKT_OVERFLOW};
      bins lost_delivered = {LOST_DELIVERED};
      bins alternation    = {ALTERNATION};
      bins with_l1a       = {WITH_L1A};
      bins pause[]        = {[PAUSE_1:PAUSE_7]};
    }
  endgroup

  function new();
    cg_r3 = new();
  endfunction

  function void sample(r3_bin_t k);
    kind = k;
    if (!reached.exists(int'(k))) reached[int'(k)] = 0;
    reached[int'(k)]++;
    cg_r3.sample();
  endfunction

  function int count(r3_bin_t k);
    return reached.exists(int'(k)) ? reached[int'(k)] : 0;
  endfunction

  // Header 1 flags of a packet seen on m_data
  function void sample_packet(bit [31:0] header1, bit gap);
    if (header1[27]) sample(PKT_LOST);
    if (header1[26]) sample(PKT_FRAME_LOSS);
    if (header1[25]) sample(PKT_NODATA);
    if (header1[24]) sample(PKT_DBE);
    if (header1[23]) sample(PKT_SBE);
    if (header1[22]) sample(PKT_TRUNC);
    if (header1[21]) sample(PKT_OVERFLOW);
    if (header1[27] && gap) sample(LOST_DELIVERED);
  endfunction

  // An R3 frame with a nonzero mask after write frame position of an
  // active sequence (1 to 7)
  function void sample_pause(int position);
    if (position >= 1 && position <= 7) sample(r3_bin_t'(int'(PAUSE_1) + position - 1));
  endfunction

  function void report();
    string line, missed;
    int    hits;
    r3_bin_t k;
    line   = "";
    missed = "";
    hits   = 0;
    k = k.first();
    forever begin
      line = {line, $sformatf(" %s=%0d", k.name(), count(k))};
      if (count(k) == 0) missed = {missed, " ", k.name()};
      else hits++;
      if (k == k.last()) break;
      k = k.next();
    end
    $display("COVERAGE r3=%0.1f%s", cg_r3.get_coverage(), line);
    $display("BINS r3 missed %0d of %0d:%s", k.num() - hits, k.num(), missed);
  endfunction
endclass
