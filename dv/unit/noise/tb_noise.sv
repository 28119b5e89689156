// =============================================================================
// tb_noise.sv : noise monitor against a reference of its specification
// =============================================================================
`include "ctc_defs.vh"

module tb_noise #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam WORDS = N_CH / 16;
  localparam DECIDE = `CTC_NOISE_DECIDE;
  localparam GUARD = `CTC_NOISE_GUARD;
  localparam END_READ = 8;
  localparam CNT_MAX = 65535;
  localparam BCID_LAST = 3563;
  localparam NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  localparam [15:0] A_STATUS = `CTC_A_NOISE_STATUS;
  localparam [15:0] A_BANK_NUM = `CTC_A_NOISE_BANK_NUM;
  localparam [15:0] A_INTERVAL = `CTC_A_NOISE_INTERVAL;
  localparam [15:0] A_SKIP_CNT = `CTC_A_NOISE_SKIP_CNT;
  localparam [15:0] A_CUT_CNT = `CTC_A_NOISE_CUT_CNT;
  localparam [15:0] A_MASK_CNT = `CTC_A_NOISE_MASK_CNT;
  localparam [15:0] A_FLAG_CNT = `CTC_A_NOISE_FLAG_CNT;
  localparam [15:0] A_FLAGGED = `CTC_A_NOISE_FLAGGED;
  localparam [15:0] A_COUNT = `CTC_A_NOISE_COUNT;
  localparam [15:0] A_AUTO_MASK = `CTC_A_AUTO_MASK;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n;
  logic [4*N_CH-1:0] samples;
  logic              run;
  logic [       3:0] phase;
  logic [      11:0] bcid;
  logic              orbit;
  logic              tp_busy;
  logic [      11:0] noise_first;
  logic [      11:0] noise_last;
  logic [       3:0] noise_period;
  logic [      15:0] noise_thr;
  logic              noise_automask;
  logic [       8:0] noise_limit;
  logic [  N_CH-1:0] auto_mask;
  logic              mask_ready;
  logic [  N_CH-1:0] mask_new;
  logic              mask_take;
  logic              release_cmd;
  logic              clear_cmd;
  logic              reg_rd;
  logic [      15:0] reg_addr;
  logic              reg_ack;
  logic [      15:0] reg_rdata;

  always #5 clk = ~clk;

  ctc_noise #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_samples        (samples),
      .i_run            (run),
      .i_phase          (phase),
      .i_bcid           (bcid),
      .i_orbit          (orbit),
      .i_tp_busy        (tp_busy),
      .i_noise_first    (noise_first),
      .i_noise_last     (noise_last),
      .i_noise_period   (noise_period),
      .i_noise_threshold(noise_thr),
      .i_noise_automask (noise_automask),
      .i_noise_limit    (noise_limit),
      .i_auto_mask      (auto_mask),
      .o_mask_ready     (mask_ready),
      .o_mask_new       (mask_new),
      .i_mask_take      (mask_take),
      .i_release        (release_cmd),
      .i_clear          (clear_cmd),
      .i_reg_rd         (reg_rd),
      .i_reg_addr       (reg_addr),
      .o_reg_ack        (reg_ack),
      .o_reg_rdata      (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  typedef struct {
    int first;
    int last;
    int period;
    int thr;
    bit automask;
    int limit;
  } settings_t;

  function automatic settings_t reset_settings();
    settings_t s;
    s.first    = 3444;
    s.last     = 3546;
    s.period   = 4;
    s.thr      = 100;
    s.automask = 1'b0;
    s.limit    = 16;
    return s;
  endfunction

  function automatic bit same_settings(settings_t a, settings_t b);
    return a.first == b.first && a.last == b.last && a.period == b.period &&
           a.thr == b.thr && a.automask == b.automask && a.limit == b.limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  string     test;
  int        n_boundaries;           // boundaries to run after the first
  int        orbit_min;              // orbit length in crossings
  int        orbit_max;
  int        short_ppm;              // wrong-phase strobes per crossing
  int        short_boundary_pct;     // boundary crossings of 1 or 2 cycles
  int        busy_ppm;               // busy window starts per cycle
  int        read_ppm;               // random reads per cycle
  int        release_ppm;            // random releases per cycle
  int        clear_ppm;              // random CMD.CLEAR per cycle
  int        am_clear_ppm;           // random AUTO_MASK clear writes per cycle
  int        reset_ppm;              // random resets per cycle
  int        commit_pct;             // boundaries that take a commit
  int        rate_ppm      [N_CH];   // busy words per cycle, per channel
  bit        saturating    [N_CH];   // 0101 in every word
  settings_t start_settings;

  // ---------------------------------------------------------------------------
  // Checks and goals
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     errors = 0;
  int     goals   [string];

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic void hit(input string name);
    if (goals.exists(name)) goals[name]++;
    else goals[name] = 1;
  endfunction

  function automatic int popcount(input logic [N_CH-1:0] bits);
    int n = 0;
    for (int c = 0; c < N_CH; c++) n += bits[c];
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Port time base
  // ---------------------------------------------------------------------------
  // p_* describe the port cycle being driven, q_* the previous one, which the
  // timing unit's outputs show.
  bit     p_run;
  int     p_phase;
  int     p_xing;
  int     p_bcid;
  int     p_len;
  int     orbit_xings;
  int     orbit_last_len;
  int     orbit_k;
  longint start_cycle;
  bit     q_run;
  int     q_phase;
  int     q_bcid;
  bit     q_orbit;

  // Orbit plan: crossings of the orbit and length of its last one
  int     plan_xings[$];
  int     plan_last [$];

  function automatic void next_orbit_plan();
    if (plan_xings.size() > 0) begin
      orbit_xings    = plan_xings.pop_front();
      orbit_last_len = plan_last.pop_front();
    end else begin
      orbit_xings    = $urandom_range(orbit_max, orbit_min);
      orbit_last_len = 10;
    end
    orbit_k = 0;
  endfunction

  function automatic int crossing_length();
    if (orbit_k == orbit_xings - 1) return orbit_last_len;
    // The boundary crossing cut short, so the next one starts before the
    // interval's settings are taken
    if (orbit_k == 0 && $urandom_range(99) < short_boundary_pct) begin
      hit("boundary_crossing_short");
      return $urandom_range(2, 1);
    end
    if (short_ppm > 0 && $urandom_range(999999) < short_ppm) return $urandom_range(9, 1);
    return 10;
  endfunction

  // Advances the port time base into the cycle being driven
  function automatic void advance_time_base();
    q_run   = p_run;
    q_phase = p_phase;
    q_bcid  = p_bcid;
    q_orbit = p_run && p_phase == 0 && p_bcid == 0;
    if (!p_run) begin
      if (cycle >= start_cycle) begin
        p_run   = 1'b1;
        p_phase = 0;
        p_xing  = 0;
        p_bcid  = 0;
        next_orbit_plan();
        p_len = crossing_length();
      end
    end else if (p_phase + 1 >= p_len) begin
      p_phase = 0;
      p_xing++;
      orbit_k++;
      if (orbit_k >= orbit_xings || p_bcid == BCID_LAST) begin
        if (orbit_k < orbit_xings) hit("natural_wrap");
        p_bcid = 0;
        next_orbit_plan();
      end else begin
        p_bcid++;
      end
      p_len = crossing_length();
    end else begin
      p_phase++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference: visible registers
  // ---------------------------------------------------------------------------
  bit            v_valid;
  bit            v_cut;
  bit            v_limit_hit;
  bit            v_waiting;
  int            v_bank_num;
  int            v_interval;
  int            v_skip;
  int            v_cutcnt;
  int            v_maskcnt;
  int            v_flagcnt;
  bit [N_CH-1:0] v_flagged;
  int            v_bank       [N_CH];
  bit [N_CH-1:0] v_am;

  function automatic int sat_add(input int value, input int amount);
    return (value + amount > CNT_MAX) ? CNT_MAX : value + amount;
  endfunction

  // Changes that become visible in a later cycle
  typedef enum {
    EV_END,
    EV_DECIDE,
    EV_PUBLISH,
    EV_TAKEN,
    EV_AM,
    EV_VALID_CLEAR,
    EV_SETTINGS
  } ev_kind_t;

  class ev_t;
    ev_kind_t      kind;
    longint        when;
    bit            take;
    bit            cut;
    int            num;
    int            n;
    int            counts[N_CH];
    bit [N_CH-1:0] bits;
    settings_t     settings;
  endclass

  ev_t events[$];

  function automatic void schedule(ev_t ev);
    events.push_back(ev);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference: counting and intervals
  // ---------------------------------------------------------------------------
  bit        m_last      [N_CH];
  int        m_count     [N_CH];
  bit        m_started;
  int        m_orbits;
  int        m_num;
  settings_t m_int;
  settings_t m_act;
  settings_t drive_settings;
  bit        busy_hist[GUARD+1];
  bit        m_quiet;
  bit        m_quiet_window;
  bit        m_quiet_busy;
  int        m_xing_bcid;

  // Commit planned for the next boundary
  bit        commit_armed;
  settings_t commit_value;

  // Interval end waiting for its bank decision in the next cycle
  ev_t       pending_end;

  // Decisions
  bit            dec_active;
  longint        dec_end;
  int            dec_counts[N_CH];
  int            dec_thr;
  int            dec_limit;
  bit            dec_done;
  bit [N_CH-1:0] dec_new;
  int            dec_nnew;
  longint        ready_from;
  longint        ready_to;
  bit [N_CH-1:0] ready_new;
  int            ready_nnew;
  longint        take_cycle;

  // Software AUTO_MASK clears and the decision of the last interval end
  bit [N_CH-1:0] am_marks;
  longint        last_end;
  longint        next_boundary;

  // Channel words of the driven cycle
  logic [3:0] word[N_CH];

  function automatic void model_reset();
    v_valid     = 0;
    v_cut       = 0;
    v_limit_hit = 0;
    v_waiting   = 0;
    v_bank_num  = 0;
    v_interval  = 0;
    v_skip      = 0;
    v_cutcnt    = 0;
    v_maskcnt   = 0;
    v_flagcnt   = 0;
    v_flagged   = '0;
    v_am        = '0;
    for (int c = 0; c < N_CH; c++) begin
      v_bank[c]  = 0;
      m_last[c]  = 0;
      m_count[c] = 0;
    end
    m_started   = 0;
    m_orbits    = 0;
    m_num       = 0;
    m_act       = reset_settings();
    m_int       = m_act;
    drive_settings = m_act;
    foreach (busy_hist[i]) busy_hist[i] = 0;
    m_quiet     = 0;
    events.delete();
    commit_armed = 0;
    pending_end = null;
    dec_active  = 0;
    dec_done    = 0;
    ready_from  = NEVER;
    ready_to    = NEVER;
    take_cycle  = NEVER;
    am_marks    = '0;
    last_end    = -1;
    next_boundary = NEVER;
    p_run       = 0;
    p_phase     = 0;
    p_bcid      = 0;
    p_xing      = 0;
    p_len       = 10;
  endfunction

  // Decision of an interval that ended uncut, from AUTO_MASK at (E, 0) + 4
  function automatic void decide(input bit [N_CH-1:0] am);
    int room;
    int n;
    bit [N_CH-1:0] flags;
    int nflag;
    ev_t ev;
    n     = popcount(am);
    room  = (dec_limit > n) ? dec_limit - n : 0;
    dec_new  = '0;
    dec_nnew = 0;
    flags = '0;
    nflag = 0;
    if (n >= dec_limit) hit("room_zero");
    for (int c = 0; c < N_CH; c++) begin
      if (dec_counts[c] > dec_thr) begin
        if (am[c]) begin
          hit("noisy_already_masked");
        end else if (dec_nnew < room) begin
          dec_new[c] = 1'b1;
          dec_nnew++;
        end else begin
          flags[c] = 1'b1;
          nflag++;
        end
      end
    end
    if (dec_nnew > 0) hit("decision_new_bits");
    if (nflag > 0) hit("decision_flags");
    if (dec_nnew > 0 && nflag > 0) hit("decision_room_split");
    dec_done = 1;
    ev = new();
    ev.kind = EV_PUBLISH;
    ev.when = dec_end + DECIDE;
    ev.bits = flags;
    ev.n    = nflag;
    schedule(ev);
    ready_from = dec_end + DECIDE + 1;
    ready_to   = NEVER;
    ready_new  = dec_new;
    ready_nnew = dec_nnew;
  endfunction

  // Boundary at port cycle (X, 0)
  function automatic void boundary();
    bit length_end;
    bit changed;
    bit cut;
    ev_t ev;
    if (commit_armed) begin
      commit_armed = 0;
      m_act = commit_value;
      ev = new();
      ev.kind     = EV_SETTINGS;
      ev.when     = cycle + 2;
      ev.settings = m_act;
      schedule(ev);
    end
    if (!m_started) begin
      m_started = 1;
      m_orbits  = 0;
      m_int     = m_act;
      for (int c = 0; c < N_CH; c++) m_count[c] = 0;
      return;
    end

    // A decision due at this boundary applies before the interval is judged
    if (dec_active && cycle >= dec_end + DECIDE) begin
      dec_active = 0;
      take_cycle = cycle + 1;
      ready_to   = cycle + 1;
      if (cycle == dec_end + DECIDE) hit("apply_at_1024");
      ev = new();
      ev.kind = EV_TAKEN;
      ev.when = cycle + 2;
      ev.n    = dec_nnew;
      ev.bits = dec_new;
      schedule(ev);
    end else if (dec_active && cycle == dec_end + DECIDE - 1) begin
      hit("no_apply_at_1023");
    end

    m_orbits++;
    length_end = m_orbits >= (1 << ((m_int.period > 12) ? 12 : m_int.period));
    changed    = !same_settings(m_act, m_int);
    if (!length_end && !changed) begin
      hit("boundary_inside_interval");
      return;
    end

    cut = (changed && !length_end) || dec_active;
    if (length_end) hit("end_by_length");
    if (changed && !length_end) hit("cut_by_change");
    if (changed && length_end) hit("change_at_length_end");
    if (dec_active) hit("cut_by_waiting");
    if (dec_active && changed) hit("cut_by_waiting_and_change");
    if (take_cycle == cycle + 1 && m_int.automask && !cut) hit("decide_at_apply_boundary");
    if (take_cycle == cycle + 1 && changed && !length_end) hit("change_cuts_at_apply_boundary");
    if (take_cycle == cycle + 1 && changed) hit("change_at_apply_boundary");

    pending_end = new();
    pending_end.kind = EV_END;
    pending_end.when = cycle + END_READ;
    pending_end.cut  = cut;
    pending_end.num  = m_num;
    for (int c = 0; c < N_CH; c++) begin
      pending_end.counts[c] = m_count[c];
      if (m_count[c] == CNT_MAX) hit("count_saturated");
    end

    if (!cut && m_int.automask) begin
      if (m_act.thr != m_int.thr) hit("decide_with_old_threshold");
      dec_active = 1;
      dec_done   = 0;
      dec_end    = cycle;
      dec_thr    = m_int.thr;
      dec_limit  = m_int.limit;
      for (int c = 0; c < N_CH; c++) dec_counts[c] = m_count[c];
      ev = new();
      ev.kind = EV_DECIDE;
      ev.when = cycle + 4;
      schedule(ev);
    end

    last_end = cycle;
    m_int    = m_act;
    m_orbits = 0;
    m_num    = (m_num + 1) % 65536;
    for (int c = 0; c < N_CH; c++) m_count[c] = 0;
  endfunction

  // The word of the driven port cycle
  function automatic void count_word();
    bit busy_any;
    if (!p_run) return;
    if (p_phase == 0) begin
      if (p_bcid == 0) boundary();
      // busy_hist[i] holds the busy state in phase 0 of crossing R-1-i
      busy_any = tp_busy;
      for (int i = 0; i < GUARD; i++) busy_any |= busy_hist[i];
      m_quiet_window = (p_bcid >= m_int.first) && (p_bcid <= m_int.last);
      m_quiet_busy   = !busy_any;
      m_quiet        = m_quiet_window && m_quiet_busy;
      m_xing_bcid    = p_bcid;
      if (m_quiet_window && busy_hist[GUARD-1] && busy_any) begin
        bit only = !tp_busy;
        for (int i = 0; i < GUARD - 1; i++) if (busy_hist[i]) only = 0;
        if (only) hit("busy_at_r_minus_8");
      end
      if (m_quiet && busy_hist[GUARD]) hit("busy_at_r_minus_9");
      for (int i = GUARD; i > 0; i--) busy_hist[i] = busy_hist[i-1];
      busy_hist[0] = tp_busy;
      if (m_quiet && p_bcid == m_int.first) hit("window_first");
      if (m_quiet && p_bcid == m_int.last) hit("window_last");
      if (m_int.first > m_int.last) hit("window_empty");
      if (m_quiet && p_bcid == 0) hit("boundary_crossing_quiet");
      if (p_bcid == 1 && last_end == cycle - 1 && m_int.first <= 1) hit("window_next_after_short");
    end
    for (int c = 0; c < N_CH; c++) begin
      int  edges;
      bit  last;
      edges = 0;
      last  = m_last[c];
      for (int b = 0; b < 4; b++) begin
        if (word[c][b] && !last) edges++;
        last = word[c][b];
      end
      if (m_quiet) begin
        if (edges == 2) hit("word_two_edges");
        if (m_last[c] && word[c][0]) hit("word_joins_previous");
        if (!m_last[c] && word[c][0]) hit("word_edge_at_bit0");
        if (m_count[c] + edges > CNT_MAX && m_count[c] < CNT_MAX) hit("saturate_step");
        m_count[c] = sat_add(m_count[c], edges);
      end else if (edges > 0) begin
        if (m_quiet_window && !m_quiet_busy) hit("edge_in_busy_margin");
        if (m_quiet_busy && m_xing_bcid == m_int.first - 1) hit("edge_before_first");
        if (m_quiet_busy && m_xing_bcid == m_int.last + 1) hit("edge_after_last");
      end
      m_last[c] = word[c][3];
    end
  endfunction

  // Changes visible from this cycle, after a clear of the previous cycle
  bit clear_prev;

  function automatic void apply_events();
    ev_t due[$];
    if (clear_prev) begin
      v_skip      = 0;
      v_cutcnt    = 0;
      v_maskcnt   = 0;
      v_flagcnt   = 0;
      v_limit_hit = 0;
      v_flagged   = '0;
    end
    due = events;
    events.delete();
    foreach (due[i]) begin
      ev_t ev = due[i];
      if (ev.when != cycle) begin
        events.push_back(ev);
        continue;
      end
      case (ev.kind)
        EV_END: begin
          if (ev.take) begin
            v_valid    = 1;
            v_cut      = ev.cut;
            v_bank_num = ev.num;
            foreach (v_bank[c]) v_bank[c] = ev.counts[c];
          end else begin
            v_skip = sat_add(v_skip, 1);
          end
          if (ev.cut) v_cutcnt = sat_add(v_cutcnt, 1);
          v_interval = (ev.num + 1) % 65536;
        end
        EV_DECIDE: decide(v_am);
        EV_PUBLISH: begin
          v_flagged |= ev.bits;
          v_flagcnt = sat_add(v_flagcnt, ev.n);
          if (ev.n > 0) v_limit_hit = 1;
          v_waiting = 1;
        end
        EV_TAKEN: begin
          v_maskcnt = sat_add(v_maskcnt, ev.n);
          v_waiting = 0;
        end
        EV_AM: v_am = ev.bits;
        EV_VALID_CLEAR: v_valid = 0;
        EV_SETTINGS: drive_settings = ev.settings;
        default: ;
      endcase
    end
  endfunction

  // Value a read issued in this cycle returns, and whether it is answered
  function automatic bit expected_read(input logic [15:0] addr, output logic [15:0] data);
    data = 16'd0;
    if (addr == A_STATUS) data = {12'd0, v_waiting, v_limit_hit, v_cut, v_valid};
    else if (addr == A_BANK_NUM) data = v_bank_num[15:0];
    else if (addr == A_INTERVAL) data = v_interval[15:0];
    else if (addr == A_SKIP_CNT) data = v_skip[15:0];
    else if (addr == A_CUT_CNT) data = v_cutcnt[15:0];
    else if (addr == A_MASK_CNT) data = v_maskcnt[15:0];
    else if (addr == A_FLAG_CNT) data = v_flagcnt[15:0];
    else if (addr >= A_FLAGGED && addr < A_FLAGGED + WORDS) data = v_flagged[16*(addr-A_FLAGGED)+:16];
    else if (addr >= A_COUNT && addr < A_COUNT + N_CH) data = v_valid ? v_bank[addr-A_COUNT][15:0] : 16'd0;
    else return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [15:0] random_address();
    int pick = $urandom_range(99);
    if (pick < 40) return A_STATUS + $urandom_range(7);
    if (pick < 55) return A_FLAGGED + $urandom_range(WORDS);
    if (pick < 85) return A_COUNT + $urandom_range(N_CH);
    if (pick < 90) return A_AUTO_MASK + $urandom_range(WORDS - 1);
    if (pick < 95) return A_STATUS - 1;
    return 16'($urandom);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic [15:0] read_at     [longint];
  logic [15:0] read_fifo   [$];
  bit          release_at  [longint];
  bit          clear_at    [longint];
  bit          reset_at    [longint];
  int          busy_left;
  bit          read_prev;
  logic [15:0] read_addr_prev;
  logic [15:0] read_data_prev;
  bit          read_ack_prev;
  int          reset_hold;

  function automatic void read_exact(input longint when, input logic [15:0] addr);
    longint t = when;
    while (read_at.exists(t)) t++;
    read_at[t] = addr;
  endfunction

  function automatic void dump_bank();
    read_fifo.push_back(A_STATUS);
    read_fifo.push_back(A_BANK_NUM);
    read_fifo.push_back(A_INTERVAL);
    read_fifo.push_back(A_SKIP_CNT);
    read_fifo.push_back(A_CUT_CNT);
    for (int c = 0; c < N_CH; c++) read_fifo.push_back(A_COUNT + c);
  endfunction

  function automatic void dump_decision();
    read_fifo.push_back(A_STATUS);
    read_fifo.push_back(A_FLAG_CNT);
    read_fifo.push_back(A_MASK_CNT);
    for (int w = 0; w < WORDS; w++) read_fifo.push_back(A_FLAGGED + w);
  endfunction

  // Test hook: called at every boundary with the next boundary's cycle, when
  // the orbit has no wrong-phase strobes, else NEVER
  int release_offsets[$];

  function automatic settings_t random_settings();
    settings_t s;
    int pick;
    s = m_act;
    if (test == "timing") begin
      s.period = $urandom_range(1);
      s.thr    = $urandom_range(40, 10);
      s.limit  = $urandom_range(40, 10);
      return s;
    end
    if (test == "threshold") begin
      s.thr = $urandom_range(60, 5);
      return s;
    end
    if (test == "decide") begin
      case ($urandom_range(4))
        0: s.thr = $urandom_range(40, 5);
        1: s.limit = $urandom_range(24);
        2: s.period = $urandom_range(1);
        3: s.automask = $urandom_range(9) != 0;
        default: s.limit = $urandom_range(s.limit);
      endcase
      return s;
    end
    if (test == "window") begin
      case ($urandom_range(3))
        0: s.first = 0;
        1: s.first = $urandom_range(2, 1);
        default: s.first = $urandom_range(orbit_min);
      endcase
      s.last   = ($urandom_range(3) == 0) ? $urandom_range(1) : $urandom_range(orbit_min);
      s.period = ($urandom_range(3) == 0) ? 1 : 0;
      return s;
    end
    pick = $urandom_range(5);
    case (pick)
      0: begin
        s.first = $urandom_range(orbit_min);
        s.last  = $urandom_range(orbit_min);
      end
      1: s.period = $urandom_range(2);
      2: s.thr = $urandom_range(40, 5);
      3: s.automask = $urandom_range(3) != 0;
      4: s.limit = $urandom_range(N_CH / 2);
      default: ;
    endcase
    return s;
  endfunction

  function automatic void plan_boundary(input longint next_b);
    int k;
    // Reads of the effects of this boundary, exact around their first cycle
    if (m_started) begin
      logic [15:0] probe;
      case ($urandom_range(5))
        0: probe = A_STATUS;
        1: probe = A_INTERVAL;
        2: probe = A_SKIP_CNT;
        3: probe = A_CUT_CNT;
        4: probe = A_BANK_NUM;
        default: probe = A_COUNT + $urandom_range(N_CH - 1);
      endcase
      read_exact(cycle + END_READ - 1, probe);
      read_exact(cycle + END_READ, probe);
      probe = $urandom_range(1) ? A_MASK_CNT : A_STATUS;
      read_exact(cycle + 1, probe);
      read_exact(cycle + 2, probe);
      case ($urandom_range(2))
        0: probe = A_STATUS;
        1: probe = A_FLAG_CNT;
        default: probe = A_FLAGGED + $urandom_range(WORDS - 1);
      endcase
      read_exact(cycle + DECIDE - 1, probe);
      read_exact(cycle + DECIDE, probe);
    end
    if (commit_pct > 0 && $urandom_range(99) < commit_pct) begin
      commit_armed = 1;
      commit_value = random_settings();
    end
    if (next_b == NEVER) return;
    if (release_offsets.size() > 0) begin
      k = release_offsets[$urandom_range(release_offsets.size() - 1)];
      // k is the completion cycle relative to (E, 0), the strobe follows it
      release_at[next_b + k + 1] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test setup
  // ---------------------------------------------------------------------------
  string required[$];

  task automatic setup();
    if (!$value$plusargs("TEST=%s", test)) test = "edges";
    n_boundaries   = 40;
    orbit_min      = 40;
    orbit_max      = 120;
    short_ppm      = 0;
    short_boundary_pct = 0;
    busy_ppm       = 0;
    read_ppm       = 20000;
    release_ppm    = 0;
    clear_ppm      = 0;
    am_clear_ppm   = 0;
    reset_ppm      = 0;
    commit_pct     = 0;
    start_settings = reset_settings();
    start_settings.first  = 10;
    start_settings.last   = 30;
    start_settings.period = 0;
    start_settings.thr    = 20;
    for (int c = 0; c < N_CH; c++) begin
      rate_ppm[c]   = 20000;
      saturating[c] = 0;
    end
    case (test)
      "edges": begin
        // Every word pattern, busy windows and wrong-phase strobes
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = 300000 + 10000 * (c % 50);
        busy_ppm    = 8000;
        short_ppm   = 20000;
        short_boundary_pct = 20;
        release_ppm = 3000;
        start_settings.period = 1;
        required = '{"word_two_edges", "word_joins_previous", "word_edge_at_bit0",
                     "window_first", "window_last", "edge_before_first", "edge_after_last",
                     "busy_at_r_minus_8", "busy_at_r_minus_9", "edge_in_busy_margin",
                     "boundary_crossing_short",
                     "end_by_length",
                     "boundary_inside_interval"};
      end
      "window": begin
        // A new window at most boundaries, FIRST above LAST among them
        n_boundaries = 100;
        busy_ppm     = 3000;
        commit_pct   = 80;
        short_boundary_pct = 40;
        release_ppm  = 5000;
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = 200000;
        required = '{"window_first", "window_last", "window_empty", "edge_before_first",
                     "edge_after_last", "boundary_crossing_quiet", "cut_by_change",
                     "boundary_crossing_short", "window_next_after_short",
                     "change_at_length_end"};
      end
      "saturate": begin
        n_boundaries = 10;
        orbit_min    = 500;
        orbit_max    = 600;
        start_settings.first  = 0;
        start_settings.last   = 3546;
        start_settings.period = 3;
        start_settings.thr    = 65534;
        start_settings.automask = 1;
        start_settings.limit  = 3;
        for (int c = 0; c < N_CH; c++) begin
          saturating[c] = (c % 3 == 0);
          rate_ppm[c]   = 500000;
        end
        release_ppm = 2000;
        required = '{"count_saturated", "saturate_step", "decision_new_bits", "decision_flags"};
      end
      "interval": begin
        // Lengths by boundary count, commits that change or keep the settings
        n_boundaries = 80;
        orbit_min    = 20;
        orbit_max    = 60;
        commit_pct   = 35;
        busy_ppm     = 2000;
        release_ppm  = 5000;
        clear_ppm    = 200;
        start_settings.period = 2;
        // One natural orbit of 3564 crossings among the short ones
        plan_xings = '{30, 3570, 25};
        plan_last  = '{10, 10, 10};
        required = '{"end_by_length", "cut_by_change", "change_at_length_end",
                     "boundary_inside_interval", "natural_wrap"};
      end
      "bank": begin
        // Releases completed around each interval end
        n_boundaries    = 120;
        orbit_min       = 20;
        orbit_max       = 30;
        read_ppm        = 10000;
        release_offsets = '{-3, -1, 0, 1, 2, 5, 6, 7, 8, 12};
        required = '{"release_frees", "release_too_late", "release_ignored", "bank_skip",
                     "release_new_bank", "release_taking_bank"};
      end
      "decide": begin
        // Limits, rooms, flags, masked channels and software clears
        n_boundaries = 60;
        orbit_min    = 110;
        orbit_max    = 160;
        commit_pct   = 30;
        clear_ppm    = 300;
        am_clear_ppm = 600;
        release_ppm  = 3000;
        start_settings.automask = 1;
        start_settings.limit    = 12;
        // Rates spread out, so counts fall on both sides of every threshold
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = $urandom_range(400000);
        required = '{"decision_new_bits", "decision_flags", "decision_room_split",
                     "noisy_already_masked", "room_zero", "am_clear_applied"};
      end
      "threshold": begin
        // A new threshold at every interval end, which must not judge the
        // interval that ends there
        n_boundaries = 40;
        orbit_min    = 110;
        orbit_max    = 130;
        commit_pct   = 100;
        am_clear_ppm = 4000;
        start_settings.automask = 1;
        start_settings.limit    = N_CH;
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = $urandom_range(400000);
        required = '{"decide_with_old_threshold", "decision_new_bits", "am_clear_applied"};
      end
      "timing": begin
        // Boundaries 1,023, 1,024 and 1,025 cycles after a decision, and
        // closer ones that cut the interval
        n_boundaries = 96;
        release_ppm  = 3000;
        start_settings.automask = 1;
        start_settings.limit    = 40;
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = ($urandom_range(99) < 30) ? 400000 : 5000;
        for (int i = 0; i < 24; i++) begin
          plan_xings.push_back(103); plan_last.push_back(4);   // 1,024 cycles
          plan_xings.push_back(103); plan_last.push_back(3);   // 1,023 cycles
          plan_xings.push_back(40);  plan_last.push_back(10);  // waiting decision
          plan_xings.push_back(103); plan_last.push_back(5);   // 1,025 cycles
        end
        commit_pct = 50;
        required = '{"apply_at_1024", "no_apply_at_1023", "cut_by_waiting",
                     "decide_at_apply_boundary", "change_at_apply_boundary",
                     "change_cuts_at_apply_boundary",
                     "decision_new_bits"};
      end
      "reset": begin
        // Resets in mid-interval and with a decision in any state
        n_boundaries = 60;
        orbit_min    = 100;
        orbit_max    = 160;
        reset_ppm    = 150;
        busy_ppm     = 2000;
        release_ppm  = 3000;
        am_clear_ppm = 500;
        start_settings.automask = 1;
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = ($urandom_range(99) < 30) ? 400000 : 5000;
        required = '{"reset_mid_interval", "reset_with_decision", "decision_new_bits"};
      end
      "random": begin
        n_boundaries = 80;
        orbit_min    = 60;
        orbit_max    = 200;
        short_ppm    = 5000;
        short_boundary_pct = 20;
        busy_ppm     = 3000;
        commit_pct   = 40;
        release_ppm  = 3000;
        clear_ppm    = 200;
        am_clear_ppm = 800;
        start_settings.automask = 1;
        start_settings.limit    = 20;
        for (int c = 0; c < N_CH; c++) rate_ppm[c] = ($urandom_range(99) < 25) ? 350000 : 8000;
        required = '{"decision_new_bits", "cut_by_change", "end_by_length"};
      end
      default: begin
        $error("TEST FAILED tb_noise: unknown test %s", test);
        $fatal(1);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  int boundaries_seen;

  function automatic void drive_idle();
    rst_n          = 1'b1;
    samples        = '0;
    run            = 1'b0;
    phase          = 4'd0;
    bcid           = 12'd0;
    orbit          = 1'b0;
    tp_busy        = 1'b0;
    auto_mask      = '0;
    mask_take      = 1'b0;
    release_cmd    = 1'b0;
    clear_cmd      = 1'b0;
    reg_rd         = 1'b0;
    reg_addr       = 16'd0;
  endfunction

  function automatic void drive_settings_now();
    noise_first    = 12'(drive_settings.first);
    noise_last     = 12'(drive_settings.last);
    noise_period   = 4'(drive_settings.period);
    noise_thr      = 16'(drive_settings.thr);
    noise_automask = drive_settings.automask;
    noise_limit    = 9'(drive_settings.limit);
  endfunction

  // Commits the starting settings at the first boundary after reset
  function automatic void restart(input longint first_strobe);
    model_reset();
    start_cycle  = first_strobe;
    commit_armed = 1;
    commit_value = start_settings;
  endfunction

  // Outputs of the cycle just begun, against the reference
  task automatic check_outputs();
    bit exp_ready;
    exp_ready = (cycle >= ready_from) && (cycle <= ready_to);
    if (mask_ready !== exp_ready)
      fail($sformatf("o_mask_ready %b, expected %b (ready from %0d to %0d)", mask_ready,
                     exp_ready, ready_from, ready_to));
    if (exp_ready && mask_new !== ready_new)
      fail($sformatf("o_mask_new %h, expected %h", mask_new, ready_new));
    if (read_prev) begin
      if (reg_ack !== read_ack_prev)
        fail($sformatf("read of 0x%04h: ack %b, expected %b", read_addr_prev, reg_ack,
                       read_ack_prev));
      else if (reg_ack && reg_rdata !== read_data_prev)
        fail($sformatf("read of 0x%04h: 0x%04h, expected 0x%04h", read_addr_prev, reg_rdata,
                       read_data_prev));
    end else if (reg_ack !== 1'b0 || reg_rdata !== 16'd0) begin
      fail($sformatf("ack %b data 0x%04h without a read", reg_ack, reg_rdata));
    end
  endtask

  task automatic step();
    bit          do_release;
    bit          do_clear;
    bit          load;
    logic [15:0] addr;
    logic [15:0] data;
    bit          answered;
    ev_t         ev;

    check_outputs();

    // Reset
    if (reset_hold > 0) begin
      reset_hold--;
      drive_idle();
      rst_n = 1'b0;
      drive_settings_now();
      read_prev  = 0;
      clear_prev = 0;
      if (reset_hold == 0) restart(cycle + 1 + $urandom_range(30));
      return;
    end
    if (reset_at.exists(cycle) ||
        (reset_ppm > 0 && p_run && $urandom_range(999999) < reset_ppm)) begin
      if (dec_active) hit("reset_with_decision");
      if (m_started) hit("reset_mid_interval");
      reset_hold = $urandom_range(4, 1);
      busy_left  = 0;
      model_reset();
      reset_hold--;
      drive_idle();
      rst_n = 1'b0;
      read_prev  = 0;
      clear_prev = 0;
      if (reset_hold == 0) restart(cycle + 1 + $urandom_range(30));
      return;
    end
    rst_n = 1'b1;

    apply_events();
    clear_prev = 0;

    // Time base, samples and busy of this port cycle
    advance_time_base();
    run   = q_run;
    phase = 4'(q_phase);
    bcid  = 12'(q_bcid);
    orbit = q_orbit;
    if (busy_left > 0) begin
      busy_left--;
      tp_busy = 1'b1;
    end else begin
      tp_busy = 1'b0;
      if (busy_ppm > 0 && $urandom_range(999999) < busy_ppm) busy_left = $urandom_range(140, 1);
    end
    for (int c = 0; c < N_CH; c++) begin
      if (saturating[c]) word[c] = 4'b0101;
      else if ($urandom_range(999999) < rate_ppm[c]) word[c] = 4'($urandom);
      else word[c] = 4'b0000;
      samples[4*c+:4] = word[c];
    end

    // Reference count, then the plan for the next boundary
    if (p_run && p_phase == 0 && p_bcid == 0 && m_started) boundaries_seen++;
    count_word();
    if (p_run && p_phase == 0 && p_bcid == 0) begin
      next_boundary = (short_ppm == 0) ?
          cycle + p_len + 10 * (orbit_xings - 2) + orbit_last_len : NEVER;
      if (orbit_xings > BCID_LAST + 1) next_boundary = NEVER;
      plan_boundary(next_boundary);
    end

    // Configuration unit: the load cycle takes the decision and the clears
    load = q_orbit;
    mask_take = load && mask_ready;
    if (load) begin
      if (take_cycle == cycle) begin
        if (!mask_ready) fail("no decision to take at its boundary");
      end
      ev = new();
      ev.kind = EV_AM;
      ev.when = cycle + 1;
      ev.bits = (v_am & ~am_marks) | ((take_cycle == cycle) ? ready_new : '0);
      if ((v_am & am_marks) != '0) hit("am_clear_applied");
      schedule(ev);
      am_marks = '0;
    end
    if (take_cycle == cycle) begin
      take_cycle = NEVER;
      dump_decision();
    end
    if (am_clear_ppm > 0 && $urandom_range(999999) < am_clear_ppm) begin
      for (int c = 0; c < N_CH; c++) if (v_am[c] && $urandom_range(2) == 0) am_marks[c] = 1'b1;
    end
    auto_mask = v_am;
    drive_settings_now();

    // Bank decision of the interval that ended in the previous cycle, which
    // sees a release completed at (E, 0)
    do_release = release_at.exists(cycle) ||
                 (release_ppm > 0 && $urandom_range(999999) < release_ppm);
    if (release_at.exists(cycle)) release_at.delete(cycle);
    release_cmd = do_release;
    if (pending_end != null && cycle == pending_end.when - END_READ + 1) begin
      pending_end.take = !(v_valid && !do_release);
      if (do_release && v_valid) hit("release_frees");
      if (!pending_end.take) hit("bank_skip");
      schedule(pending_end);
      if (pending_end.take) dump_bank();
      pending_end = null;
    end else if (do_release && v_valid && last_end >= 0 && cycle == last_end + 2) begin
      hit("release_too_late");
    end
    if (do_release) begin
      if (v_valid) begin
        ev = new();
        ev.kind = EV_VALID_CLEAR;
        ev.when = cycle + 1;
        schedule(ev);
        if (last_end >= 0 && cycle == last_end + END_READ) hit("release_new_bank");
      end else begin
        hit("release_ignored");
        foreach (events[i])
          if (events[i].kind == EV_END && events[i].take) hit("release_taking_bank");
      end
    end

    do_clear  = clear_at.exists(cycle) || (clear_ppm > 0 && $urandom_range(999999) < clear_ppm);
    clear_cmd = do_clear;
    clear_prev = do_clear;

    // Register read
    addr = 16'd0;
    if (read_at.exists(cycle)) begin
      addr = read_at[cycle];
      read_at.delete(cycle);
      reg_rd = 1'b1;
    end else if (read_fifo.size() > 0) begin
      addr = read_fifo.pop_front();
      reg_rd = 1'b1;
    end else if ($urandom_range(999999) < read_ppm) begin
      addr = random_address();
      reg_rd = 1'b1;
    end else begin
      reg_rd = 1'b0;
    end
    reg_addr = addr;
    read_prev = reg_rd;
    if (reg_rd) begin
      answered       = expected_read(addr, data);
      read_addr_prev = addr;
      read_ack_prev  = answered;
      read_data_prev = answered ? data : 16'd0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint watchdog;
    setup();
    drive_idle();
    rst_n = 1'b0;
    model_reset();
    drive_settings_now();
    read_prev  = 0;
    clear_prev = 0;
    busy_left  = 0;
    reset_hold = 0;
    boundaries_seen = 0;
    repeat (3) @(posedge clk);
    #1;
    restart(cycle + 5);
    watchdog = longint'(n_boundaries) * (orbit_max * 10 + 40000) + 100000;
    while (boundaries_seen < n_boundaries) begin
      @(posedge clk);
      #1;
      cycle++;
      step();
      if (cycle > watchdog) begin
        fail("watchdog: boundaries did not come");
        break;
      end
    end
    // Let the last decision and bank dumps finish
    repeat (DECIDE + 2 * N_CH + 40) begin
      @(posedge clk);
      #1;
      cycle++;
      step();
    end
    foreach (required[i]) begin
      if (!goals.exists(required[i])) fail($sformatf("goal %s not reached", required[i]));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_noise %s: %0d cycles, %0d boundaries", test, cycle,
               boundaries_seen);
    end else begin
      $error("TEST FAILED tb_noise %s: %0d errors", test, errors);
    end
    foreach (goals[name]) $display("goal %s %0d", name, goals[name]);
    $finish;
  end

endmodule
