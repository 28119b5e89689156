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

  function new();
    cg_hit       = new();
    cg_event     = new();
    cg_primitive = new();
  endfunction

  function void sample_hit(ctc_hit_info info);
    carry   = info.carry;
    coarse  = info.coarse;
    outcome = info.outcome;
    cg_hit.sample();
  endfunction

  function void sample_event(ctc_event e, bit run_form);
    bit [31:0] h;
    h = e.words[1];
    ev_busy     = h[27];
    ev_run      = run_form;
    ev_bcid_na  = h[26];
    ev_nodata   = h[25];
    ev_sbe      = h[23];
    ev_trunc    = h[22];
    ev_overflow = h[21];
    ev_win_len  = h[14:12];
    ev_words    = e.words.size();
    cg_event.sample();
  endfunction

  function void sample_primitive(ctc_primitive p, int width);
    pr_count    = p.count;
    pr_overflow = p.overflow;
    pr_width    = width;
    cg_primitive.sample();
  endfunction

  function void report();
    $display("COVERAGE hit=%0.1f event=%0.1f primitive=%0.1f", cg_hit.get_coverage(),
             cg_event.get_coverage(), cg_primitive.get_coverage());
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
