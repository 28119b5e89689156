// =============================================================================
// tb_tpgen.sv : pulse, burst, gap pulse and status test of ctc_tpgen
// =============================================================================
`include "ctc_defs.vh"

module tb_tpgen #(
    parameter N_BOARDS = 4,
    parameter N_RANDOM = 150
);

  localparam BINS = `CTC_BINS;
  localparam PHASES = `CTC_PHASES;
  localparam BUSY_XINGS = `CTC_TP_BUSY_XINGS;
  localparam WATCHDOG_CYCLES = 900000;
  localparam BCID_LAST = 3563;
  localparam GAP_BCID_MIN = 3444;
  localparam DRIFT_PROC = `CTC_DRIFT_PROC;
  localparam GAP_HIT_XINGS = 1 + 7 + 15 + 2;

  // The testbench jumps the bunch counter from SHORT_FROM to SHORT_TO, so
  // that an orbit lasts about 150 crossings and many gap pulses fit in.
  localparam SHORT_FROM = 3;
  localparam SHORT_TO = 3420;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  run;
  logic [           3:0] phase;
  logic                  tp;
  logic                  cal;
  logic [  N_BOARDS-1:0] board_mask;
  logic [6*N_BOARDS-1:0] fine;
  logic [3*N_BOARDS-1:0] coarse;
  logic [           5:0] width;
  logic [           7:0] cal_count;
  logic [           7:0] cal_spacing;
  logic [4*N_BOARDS-1:0] samples;
  logic                  clear;
  logic                  reg_rd;
  logic [          15:0] reg_addr;
  logic                  reg_ack;
  logic [          15:0] reg_rdata;
  logic [          11:0] bcid;
  logic                  orbit;
  logic                  drift_en;
  logic [          11:0] gap_bcid;
  logic [           7:0] drift_period;
  logic [           4:0] drift_xing;
  logic                  moves_waiting;
  logic                  gap_fire;
  logic [  N_BOARDS-1:0] gap_mask;

  always #5 clk = ~clk;

  ctc_tpgen #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_run          (run),
      .i_phase        (phase),
      .i_tp           (tp),
      .i_cal          (cal),
      .i_bcid         (bcid),
      .i_orbit        (orbit),
      .i_drift_en     (drift_en),
      .i_gap_bcid     (gap_bcid),
      .i_drift_period (drift_period),
      .i_drift_xing   (drift_xing),
      .i_moves_waiting(moves_waiting),
      .o_gap_fire     (gap_fire),
      .o_gap_mask     (gap_mask),
      .i_tp_board_mask(board_mask),
      .i_tp_fine      (fine),
      .i_tp_coarse    (coarse),
      .i_tp_width     (width),
      .i_cal_count    (cal_count),
      .i_cal_spacing  (cal_spacing),
      .m_tp_samples   (samples),
      .i_clear        (clear),
      .i_reg_rd       (reg_rd),
      .i_reg_addr     (reg_addr),
      .o_reg_ack      (reg_ack),
      .o_reg_rdata    (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  int                    checks = 0;
  int                    high_checks = 0;
  int                    errors = 0;
  int                    accepted = 0;
  int                    bursts = 0;
  int                    ignored_total = 0;
  int                    resets = 0;
  int                    reads_checked = 0;
  int                    busy_reads = 0;
  int                    clears = 0;
  int                    rise_seen          [N_BOARDS] [BINS];
  int                    coarse_seen        [       8];
  int                    width_one_seen = 0;
  int                    width_max_seen = 0;
  int                    word_span_seen = 0;
  int                    xing_span_seen = 0;
  logic [4*N_BOARDS-1:0] last_expected;
  int                    gap_fired_seen = 0;
  int                    gap_late_seen = 0;
  int                    gap_hits_seen = 0;
  int                    gap_both_seen = 0;
  int                    gap_edge_fired = 0;
  longint                skip_cycle = -10;
  int                    skip_at_reads = 0;
  int                    skip_after_reads = 0;
  int                    gap_busy_seen = 0;
  int                    gap_moves_seen = 0;
  int                    gap_ignored_seen = 0;
  int                    gap_period_seen = 0;
  int                    gap_reads = 0;
  int                    enables = 0;
  int                    upsets = 0;

  // ---------------------------------------------------------------------------
  // Reference model (interface specification, test pulses)
  // ---------------------------------------------------------------------------
  // Pulses are kept per board as intervals of absolute bins [first, last),
  // in start order.
  typedef struct {
    longint first;
    longint last;
  } interval_t;

  interval_t pulses              [N_BOARDS][$];
  bit        burst_known = 1'b0;
  longint    burst_accept_cycle;
  longint    busy_last_xing;
  int        ignored_count = 0;
  bit        ignored_flag = 1'b0;

  // Gap pulses (interface specification, drift tracking, gap pulses)
  logic [  N_BOARDS-1:0] gap_mask_model = '0;
  logic [6*N_BOARDS-1:0] gap_fine_model = '0;
  logic [3*N_BOARDS-1:0] gap_coarse_model = '0;
  logic [           5:0] gap_width_model = '0;
  bit                    drift_en_seen = 1'b0;
  bit                    orbit_seen = 1'b0;
  int                    orbit_count = 0;
  int                    gap_sent_count = 0;
  int                    gap_skip_count = 0;
  bit                    gap_expected;
  bit                    gap_in_xing = 1'b0;

  // Release of crossing r with the settings presented in the release cycle
  task automatic model_release(input bit is_tp, input bit is_cal, input longint xing,
                               input longint at_cycle);
    bit busy = burst_known && xing <= busy_last_xing;
    int events = 0;

    if (busy && gap_in_xing) gap_ignored_seen += int'(is_tp) + int'(is_cal);
    if (is_tp) begin
      if (busy) events++;
      else model_accept(1, xing, at_cycle);
      busy = 1'b1;
    end
    if (is_cal) begin
      if (busy) events++;
      else model_accept(int'(cal_count), xing, at_cycle);
    end
    model_count(events);
  endtask

  task automatic model_accept(input int count, input longint xing, input longint at_cycle);
    gap_in_xing = 1'b0;
    model_schedule(count, xing, at_cycle, board_mask, fine, coarse, width);
  endtask

  task automatic model_schedule(input int count, input longint xing, input longint at_cycle,
                                input logic [N_BOARDS-1:0] use_mask,
                                input logic [6*N_BOARDS-1:0] use_fine,
                                input logic [3*N_BOARDS-1:0] use_coarse,
                                input logic [5:0] use_width);
    burst_known        = 1'b1;
    burst_accept_cycle = at_cycle;
    busy_last_xing     = xing + BUSY_XINGS + longint'(count - 1) * longint'(cal_spacing);
    accepted++;
    if (count > 1) bursts++;
    for (int n = 0; n < count; n++) begin
      longint scheduled = xing + longint'(n) * longint'(cal_spacing);
      for (int board = 0; board < N_BOARDS; board++) begin
        if (use_mask[board]) begin
          interval_t pulse;
          pulse.first = BINS * (scheduled + 1 + longint'(use_coarse[3*board+:3])) +
                        longint'(use_fine[6*board+:6]);
          pulse.last = pulse.first + longint'(use_width);
          pulses[board].push_back(pulse);
          if (pulse.first % 4 + longint'(width) > 4) word_span_seen++;
          if (pulse.first % BINS + longint'(width) > BINS) xing_span_seen++;
          coarse_seen[use_coarse[3*board+:3]]++;
        end
      end
    end
  endtask

  // The clear acts first, so commands ignored in its cycle still count
  task automatic model_count(input int events);
    if (clear) begin
      ignored_count = 0;
      ignored_flag  = 1'b0;
    end
    ignored_count += events;
    if (ignored_count > 16'hFFFF) ignored_count = 16'hFFFF;
    if (events > 0) ignored_flag = 1'b1;
    ignored_total += events;
  endtask

  task automatic model_reset();
    for (int board = 0; board < N_BOARDS; board++) pulses[board].delete();
    burst_known      = 1'b0;
    ignored_count    = 0;
    ignored_flag     = 1'b0;
    gap_mask_model   = '0;
    gap_fine_model   = '0;
    gap_coarse_model = '0;
    gap_width_model  = '0;
    drift_en_seen    = 1'b0;
    orbit_seen       = 1'b0;
    orbit_count      = 0;
    gap_sent_count   = 0;
    gap_skip_count   = 0;
    gap_in_xing      = 1'b0;
  endtask

  // Enabling commit, orbit count and the gap decision, from the inputs of
  // one cycle in the timing view. The commit's values show in the cycle
  // after the orbit pulse, so the count steps there with the new period.
  task automatic model_gap(input longint xing, input longint at_cycle);
    gap_expected = 1'b0;
    if (drift_en && !drift_en_seen) begin
      gap_mask_model   = board_mask;
      gap_fine_model   = fine;
      gap_coarse_model = coarse;
      gap_width_model  = width;
      orbit_count      = 0;
      enables++;
    end else if (orbit_seen) begin
      orbit_count++;
      if (orbit_count >= int'(drift_period)) orbit_count = 0;
    end
    drift_en_seen = drift_en;
    orbit_seen    = orbit;

    if (run && phase == 4'd1 && drift_en && bcid == gap_bcid && orbit_count == 0) begin
      bit late = int'(bcid) + int'(drift_xing) + 5 + DRIFT_PROC > BCID_LAST;
      bit hits_out = int'(bcid) + GAP_HIT_XINGS > BCID_LAST;
      bit busy = burst_known && xing <= busy_last_xing;
      if (drift_period > 1) gap_period_seen++;
      if (late || hits_out || busy || moves_waiting) begin
        gap_skip_count = (gap_skip_count >= 16'hFFFF) ? 16'hFFFF : gap_skip_count + 1;
        skip_cycle     = at_cycle;
        if (late && hits_out) gap_both_seen++;
        if (late) gap_late_seen++;
        else if (hits_out) gap_hits_seen++;
        else if (busy) gap_busy_seen++;
        else gap_moves_seen++;
      end else begin
        if (int'(bcid) + int'(drift_xing) + 5 + DRIFT_PROC == BCID_LAST ||
            int'(bcid) + GAP_HIT_XINGS == BCID_LAST) begin
          gap_edge_fired++;
        end
        gap_expected   = 1'b1;
        gap_sent_count = (gap_sent_count >= 16'hFFFF) ? 16'hFFFF : gap_sent_count + 1;
        gap_fired_seen++;
        model_schedule(1, xing, at_cycle, gap_mask_model, gap_fine_model, gap_coarse_model,
                       gap_width_model);
        gap_in_xing = 1'b1;
      end
    end
  endtask

  function automatic logic [4*N_BOARDS-1:0] model_samples(input longint xing, input int k);
    logic [4*N_BOARDS-1:0] word = '0;
    for (int board = 0; board < N_BOARDS; board++) begin
      for (int bin = 0; bin < 4; bin++) begin
        longint t = BINS * xing + 4 * k + bin;
        for (int index = 0; index < pulses[board].size(); index++) begin
          if (pulses[board][index].first > t) break;
          if (t < pulses[board][index].last) word[4*board+bin] = 1'b1;
        end
      end
    end
    return word;
  endfunction

  // Intervals that ended before the word are dropped
  task automatic model_retire(input longint xing, input int k);
    longint t = BINS * xing + 4 * k;
    for (int board = 0; board < N_BOARDS; board++) begin
      while (pulses[board].size() > 0 && pulses[board][0].last <= t)
      void'(pulses[board].pop_front());
    end
  endtask

  function automatic bit model_busy(input longint xing, input longint at_cycle);
    return burst_known && at_cycle > burst_accept_cycle && xing <= busy_last_xing;
  endfunction

  // ---------------------------------------------------------------------------
  // Time base and per-cycle checks
  // ---------------------------------------------------------------------------
  // The testbench drives cycle C + 1 right after the edge that ends cycle C,
  // so at that edge it checks the outputs of C and moves the model on by the
  // inputs of C. port_xing/port_k describe the port cycle being driven.
  longint        cycle = 0;
  bit            reset_seen = 1'b0;
  bit            base_running = 1'b0;
  bit            strobe_request = 1'b0;
  longint        port_xing;
  int            port_k;
  bit            prev_running;
  int            prev_k;
  int            port_bcid = 0;
  int            prev_bcid = 0;

  // Drift settings of the next commit, taken at the next orbit boundary
  bit            commit_pending = 1'b0;
  bit            next_drift_en;
  logic   [11:0] next_gap_bcid;
  logic   [ 7:0] next_drift_period;
  logic   [ 4:0] next_drift_xing;
  bit            moves_hold = 1'b0;
  bit            moves_random = 1'b0;

  bit            tp_next = 1'b0;
  bit            cal_next = 1'b0;
  bit            clear_next = 1'b0;
  bit            read_next = 1'b0;
  logic   [15:0] read_addr_next;
  bit            read_pending = 1'b0;
  logic   [15:0] read_expect;
  bit            read_own;
  bit            random_reads = 1'b1;


  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // Checks and model update at the edge that ends the current cycle
  task automatic check_cycle();
    logic   [4*N_BOARDS-1:0] want;
    longint                  this_xing = port_xing;
    int                      this_k = port_k;
    bit                      this_running = base_running;

    cycle++;
    if (!reset_seen) begin
      if (rst_n === 1'b0) reset_seen = 1'b1;
      return;
    end

    // Strobe samples of this cycle
    want = this_running ? model_samples(this_xing, this_k) : '0;
    checks++;
    if (samples !== want) begin
      fail($sformatf("samples %h expected %h at (%0d,%0d)", samples, want, this_xing, this_k));
    end
    if (want != '0) high_checks++;
    for (int board = 0; board < N_BOARDS; board++) begin
      for (int bin = 0; bin < 4; bin++) begin
        bit earlier = (bin == 0) ? last_expected[4*board+3] : want[4*board+bin-1];
        if (want[4*board+bin] && !earlier) rise_seen[board][(4*this_k+bin)%BINS]++;
      end
    end
    last_expected = want;
    if (this_running) model_retire(this_xing, this_k);

    // Gap mask of the latched values, and the clear ahead of the gap counters
    if (gap_mask !== gap_mask_model) begin
      fail($sformatf("gap mask %h expected %h", gap_mask, gap_mask_model));
    end

    // Register answer to the read of the previous cycle
    if (read_pending) begin
      reads_checked++;
      if (read_own) begin
        if (reg_ack !== 1'b1) fail($sformatf("no acknowledge for read of %h", read_addr_next));
        else if (reg_rdata !== read_expect) begin
          fail($sformatf("read %h gave %h expected %h", read_addr_next, reg_rdata, read_expect));
        end
      end else if (reg_ack !== 1'b0) begin
        fail($sformatf("acknowledge for foreign address %h", read_addr_next));
      end
      read_pending = 1'b0;
    end else if (reg_ack !== 1'b0 || reg_rdata !== '0) begin
      fail("acknowledge or read data without a read");
    end

    // Model moves on by the inputs of this cycle
    if (rst_n !== 1'b1) begin
      if (gap_fire !== 1'b0) fail("gap fire in reset");
      model_reset();
      return;
    end
    if (reg_rd) begin
      read_pending = 1'b1;
      read_own     = (reg_addr == `CTC_A_TP_IGNORED_CNT || reg_addr == `CTC_A_TP_STATUS ||
                      reg_addr == `CTC_A_GAP_SENT_CNT || reg_addr == `CTC_A_GAP_SKIP_CNT);
      if (reg_addr == `CTC_A_TP_IGNORED_CNT) read_expect = 16'(ignored_count);
      else if (reg_addr == `CTC_A_GAP_SENT_CNT) begin
        read_expect = 16'(gap_sent_count);
        if (gap_sent_count > 0) gap_reads++;
      end else if (reg_addr == `CTC_A_GAP_SKIP_CNT) begin
        read_expect = 16'(gap_skip_count);
        if (gap_skip_count > 0) gap_reads++;
        if (cycle == skip_cycle + 1) skip_after_reads++;
      end else begin
        read_expect = {14'd0, ignored_flag, model_busy(this_xing, cycle)};
        if (read_expect[0]) busy_reads++;
      end
    end
    if (clear) begin
      gap_sent_count = 0;
      gap_skip_count = 0;
    end
    model_gap(this_xing, cycle);
    if (reg_rd && reg_addr == `CTC_A_GAP_SKIP_CNT && skip_cycle == cycle) skip_at_reads++;
    if (gap_fire !== gap_expected) begin
      fail($sformatf("gap fire %b expected %b at (%0d,%0d)", gap_fire, gap_expected, this_xing,
                     this_k));
    end
    if (tp || cal) model_release(tp, cal, this_xing, cycle);
    else model_count(0);
    if (clear) clears++;
  endtask

  // Inputs of the next cycle
  task automatic drive_cycle();
    // The time base restarts after reset and waits for a new strobe
    if (rst_n !== 1'b1) begin
      base_running   = 1'b0;
      strobe_request = 1'b0;
    end
    prev_running = base_running;
    prev_k       = port_k;
    prev_bcid    = port_bcid;
    if (base_running) begin
      if (port_k == PHASES - 1) begin
        port_k = 0;
        port_xing++;
        if (port_bcid == BCID_LAST) port_bcid = 0;
        else if (port_bcid == SHORT_FROM) port_bcid = SHORT_TO;
        else port_bcid++;
      end else begin
        port_k++;
      end
    end else if (strobe_request) begin
      base_running   = 1'b1;
      strobe_request = 1'b0;
      port_xing      = 0;
      port_k         = 0;
      port_bcid      = 0;
    end

    // A commit's values show in the cycle after the orbit pulse
    if (rst_n !== 1'b1) begin
      commit_pending = 1'b0;
      drift_en       = 1'b0;
      gap_bcid       = `CTC_RST_GAP_BCID;
      drift_period   = `CTC_RST_DRIFT_PERIOD;
      drift_xing     = `CTC_RST_DRIFT_XING;
    end else if (orbit && commit_pending) begin
      commit_pending = 1'b0;
      drift_en       = next_drift_en;
      gap_bcid       = next_gap_bcid;
      drift_period   = next_drift_period;
      drift_xing     = next_drift_xing;
    end

    run   = prev_running;
    phase = prev_running ? 4'(prev_k) : 4'($urandom_range(PHASES - 1));
    bcid  = prev_running ? 12'(prev_bcid) : 12'd0;
    orbit = prev_running && prev_k == 0 && prev_bcid == 0;
    moves_waiting = moves_hold || (moves_random && $urandom_range(2) == 0);

    tp    = 1'b0;
    cal   = 1'b0;
    clear = 1'b0;
    if (base_running && port_k == 3) begin
      tp         = tp_next;
      cal        = cal_next;
      clear      = clear_next;
      tp_next    = 1'b0;
      cal_next   = 1'b0;
      clear_next = 1'b0;
    end else begin
      clear = ($urandom_range(499) == 0);
    end

    // At most one read outstanding, as from the configuration unit
    reg_rd = 1'b0;
    if (!read_pending && (read_next || (random_reads && $urandom_range(6) == 0))) begin
      reg_rd = 1'b1;
      reg_addr = read_next ? read_addr_next : random_address();
      read_addr_next = reg_addr;
      read_next = 1'b0;
    end
  endtask

  function automatic logic [15:0] random_address();
    case ($urandom_range(
        4
    ))
      0, 1: return `CTC_A_TP_STATUS;
      2: return `CTC_A_TP_IGNORED_CNT;
      3: return `CTC_A_GAP_SENT_CNT + 16'($urandom_range(2));
      default: return 16'($urandom);
    endcase
  endfunction

  task automatic step();
    @(posedge clk);
    check_cycle();
    #1;
    drive_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic randomize_settings();
    for (int board = 0; board < N_BOARDS; board++) begin
      fine[6*board+:6]   = 6'($urandom_range(BINS - 1));
      coarse[3*board+:3] = 3'($urandom_range(7));
    end
    board_mask = N_BOARDS'($urandom);
    width      = 6'($urandom_range(1, 63));
    // Long bursts stay rare so the test keeps its length
    case ($urandom_range(
        19
    ))
      0: begin
        cal_count   = 8'($urandom_range(1, 255));
        cal_spacing = 8'($urandom_range(1, 2));
      end
      1: begin
        cal_count   = 8'($urandom_range(1, 3));
        cal_spacing = 8'($urandom_range(1, 255));
      end
      default: begin
        cal_count   = 8'($urandom_range(1, 6));
        cal_spacing = 8'($urandom_range(1, 12));
      end
    endcase
  endtask

  // Release in the crossing after the next phase 3, then scramble the
  // settings so that only latched values can give the right pulses
  task automatic release_command(input bit with_tp, input bit with_cal);
    while (!(base_running && port_k == 2)) step();
    tp_next  = with_tp;
    cal_next = with_cal;
    step();
    step();
    randomize_settings();
  endtask

  task automatic commit_drift(input bit enable, input int at_bcid, input int period,
                              input int xing);
    next_drift_en     = enable;
    next_gap_bcid     = 12'(at_bcid);
    next_drift_period = 8'(period);
    next_drift_xing   = 5'(xing);
    commit_pending    = 1'b1;
    while (commit_pending) step();
  endtask

  task automatic wait_orbits(input int orbits);
    repeat (orbits) begin
      step();
      while (!orbit) step();
    end
  endtask

  // Stops in the cycle that drives phase k of the crossing with that BCID
  task automatic wait_bcid(input int at_bcid, input int k);
    while (!(base_running && port_bcid == at_bcid && port_k == k)) step();
  endtask

  // One flipped bit in one copy of the gap settings, which the next cycle
  // must repair from the vote without any output noticing
  task automatic upset_gap_copy();
    localparam GAP_W = 10 * N_BOARDS + 6;
    int bit_index;
    int copy;
    bit_index = $urandom_range(GAP_W - 1);
    copy = $urandom_range(2);
    case (copy)
      0: dut.u_gap_copy_a.copy_reg[bit_index] = ~dut.u_gap_copy_a.copy_reg[bit_index];
      1: dut.u_gap_copy_b.copy_reg[bit_index] = ~dut.u_gap_copy_b.copy_reg[bit_index];
      default: dut.u_gap_copy_c.copy_reg[bit_index] = ~dut.u_gap_copy_c.copy_reg[bit_index];
    endcase
    upsets++;
    step();
    if (dut.u_gap_copy_a.copy_reg !== dut.u_gap_copy_b.copy_reg ||
        dut.u_gap_copy_a.copy_reg !== dut.u_gap_copy_c.copy_reg) begin
      fail($sformatf("gap copy %0d bit %0d not repaired", copy, bit_index));
    end
  endtask

  task automatic wait_xings(input int xings);
    repeat (xings * PHASES) step();
  endtask

  task automatic wait_idle();
    while (burst_known && !(base_running && port_xing > busy_last_xing)) step();
  endtask

  task automatic start_time_base();
    repeat ($urandom_range(0, 5)) step();
    strobe_request = 1'b1;
    step();
  endtask

  task automatic pulse_reset(input int cycles);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) step();
    rst_n          = 1'b1;

    // A register read in the first cycle after reset
    reg_rd         = 1'b1;
    reg_addr       = ($urandom_range(1) == 0) ? `CTC_A_TP_STATUS : `CTC_A_TP_IGNORED_CNT;
    read_addr_next = reg_addr;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_tpgen: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_tpgen N_BOARDS=%0d", N_BOARDS);
    rst_n         = 1'b0;
    run           = 1'b0;
    phase         = '0;
    tp            = 1'b0;
    cal           = 1'b0;
    clear         = 1'b0;
    reg_rd        = 1'b0;
    reg_addr      = '0;
    last_expected = '0;
    bcid          = '0;
    orbit         = 1'b0;
    drift_en      = 1'b0;
    gap_bcid      = `CTC_RST_GAP_BCID;
    drift_period  = `CTC_RST_DRIFT_PERIOD;
    drift_xing    = `CTC_RST_DRIFT_XING;
    moves_waiting = 1'b0;
    randomize_settings();
    repeat (3) step();
    pulse_reset(1);
    start_time_base();

    // Every fine value on every board, with straight and mixed coarse delays
    for (int base = 0; base < BINS; base++) begin
      wait_idle();
      wait_xings($urandom_range(0, 2));
      for (int board = 0; board < N_BOARDS; board++) begin
        fine[6*board+:6] = 6'((base + 7 * board) % BINS);
        case (base % 4)
          0: coarse[3*board+:3] = 3'd0;
          1: coarse[3*board+:3] = 3'd7;
          default: coarse[3*board+:3] = 3'($urandom_range(7));
        endcase
      end
      board_mask = '1;
      case (base % 5)
        0: width = 6'd1;
        1: width = 6'd63;
        2: width = 6'($urandom_range(1, 4));
        default: width = 6'($urandom_range(1, 63));
      endcase
      if (width == 1) width_one_seen++;
      if (width == 63) width_max_seen++;
      release_command(1, 0);
    end

    // Bursts: overlapping pulses at spacing 1, short and long spacings
    for (int index = 0; index < 8; index++) begin
      wait_idle();
      randomize_settings();
      board_mask = '1;
      case (index)
        0: begin
          cal_count = 8'd3;
          cal_spacing = 8'd1;
          width = 6'd63;
        end
        1: begin
          cal_count = 8'd2;
          cal_spacing = 8'd1;
          width = 6'd41;
        end
        2: begin
          cal_count   = 8'd5;
          cal_spacing = 8'd3;
        end
        3: begin
          cal_count   = 8'd4;
          cal_spacing = 8'd12;
        end
        4: begin
          cal_count = 8'd255;
          cal_spacing = 8'd1;
          width = 6'd20;
        end
        5: begin
          cal_count   = 8'd2;
          cal_spacing = 8'd255;
        end
        6: begin
          cal_count   = 8'd1;
          cal_spacing = 8'd100;
        end
        default: begin
          cal_count = 8'd6;
          cal_spacing = 8'd2;
          width = 6'd1;
        end
      endcase
      release_command(0, 1);
    end

    // Commands during a burst, at its last busy crossing and just after it
    wait_idle();
    cal_count   = 8'd6;
    cal_spacing = 8'd4;
    release_command(0, 1);
    wait_xings(3);
    release_command(1, 0);
    wait_xings(5);
    release_command(0, 1);
    clear_next = 1'b1;
    release_command(1, 1);
    while (!(base_running && port_xing == busy_last_xing)) step();
    release_command(1, 0);
    release_command(0, 1);

    // TP and CAL in one crossing: TP wins
    wait_idle();
    release_command(1, 1);

    // Reset in the middle of a burst
    wait_idle();
    cal_count   = 8'd20;
    cal_spacing = 8'd2;
    board_mask  = '1;
    release_command(0, 1);
    wait_xings(7);
    repeat ($urandom_range(0, 9)) step();
    pulse_reset($urandom_range(1, 3));
    step();
    start_time_base();

    // Gap pulses keep the values latched by the enabling commit
    wait_idle();
    randomize_settings();
    board_mask = '1;
    commit_drift(1, $urandom_range(GAP_BCID_MIN, 3520), 1, $urandom_range(0, 31));
    repeat (4) begin
      randomize_settings();
      wait_bcid(gap_bcid - 2, $urandom_range(0, 9));
      repeat (3) begin
        upset_gap_copy();
        repeat ($urandom_range(0, 12)) step();
      end
      wait_orbits(1);
    end

    // Longer periods, and period changes at any count
    commit_drift(1, gap_bcid, 3, drift_xing);
    randomize_settings();
    wait_orbits(7);
    commit_drift(1, gap_bcid, 2, drift_xing);
    wait_orbits(5);
    commit_drift(1, gap_bcid, 5, drift_xing);
    wait_orbits(3);
    commit_drift(1, gap_bcid, 1, drift_xing);
    wait_orbits(2);

    // Late gap pulses, at the limit and one crossing past it
    begin
      int xing;
      xing = $urandom_range(17, 31);
      commit_drift(1, BCID_LAST - 5 - DRIFT_PROC - xing, 1, xing);
      wait_orbits(2);
      commit_drift(1, BCID_LAST - 4 - DRIFT_PROC - xing, 1, xing);
      wait_orbits(2);
      commit_drift(1, BCID_LAST, 1, 0);
      wait_orbits(1);
    end

    // Gap pulses whose hits could pass the last BCID, with the counters read
    // around the decision
    begin
      int xing;
      xing = $urandom_range(0, 15);
      commit_drift(1, BCID_LAST - GAP_HIT_XINGS, 1, xing);
      wait_orbits(2);
      commit_drift(1, BCID_LAST - GAP_HIT_XINGS + 1, 1, xing);
      random_reads = 1'b0;
      for (int start = 0; start < 3; start++) begin
        wait_bcid(gap_bcid, start);
        repeat (6) begin
          read_next      = 1'b1;
          read_addr_next = `CTC_A_GAP_SKIP_CNT;
          step();
        end
        wait_orbits(1);
      end
      random_reads = 1'b1;
    end

    // Busy from an earlier burst or TP, up to its last busy crossing
    commit_drift(1, 3500, 1, $urandom_range(0, 31));
    wait_bcid(3494, 1);
    cal_count   = 8'd2;
    cal_spacing = 8'd3;
    release_command(0, 1);
    wait_bcid(3490, 1);
    release_command(1, 0);
    wait_bcid(3489, 1);
    release_command(1, 0);

    // TP and CAL in G and in the gap busy window
    wait_bcid(3500, 1);
    release_command(1, 1);
    wait_bcid(3500 + 5, 1);
    release_command(0, 1);
    wait_bcid(3500 + BUSY_XINGS, 1);
    release_command(1, 0);
    wait_bcid(3500 + BUSY_XINGS + 1, 1);
    release_command(0, 1);
    wait_bcid(3500, 1);
    clear_next = 1'b1;
    release_command(1, 0);

    // Moves still waiting
    moves_hold = 1'b1;
    wait_orbits(2);
    moves_hold   = 1'b0;
    moves_random = 1'b1;
    wait_orbits(4);
    moves_random = 1'b0;

    // Disable, then enable again with other values
    commit_drift(0, 3450, 1, 3);
    wait_orbits(2);
    randomize_settings();
    board_mask = N_BOARDS'($urandom) | 1;
    commit_drift(1, 3450, 2, 3);
    randomize_settings();
    wait_orbits(4);

    // Reset while drift tracking runs
    wait_bcid(3450, 5);
    pulse_reset($urandom_range(1, 3));
    step();
    start_time_base();
    wait_orbits(1);
    commit_drift(1, $urandom_range(GAP_BCID_MIN, 3555), $urandom_range(1, 2),
                 $urandom_range(0, 31));
    moves_random = 1'b1;

    // Random traffic, often inside the busy window
    for (int index = 0; index < N_RANDOM; index++) begin
      if ($urandom_range(14) == 0) begin
        moves_random = ($urandom_range(3) == 0);
        commit_drift($urandom_range(5) != 0, $urandom_range(GAP_BCID_MIN, BCID_LAST),
                     $urandom_range(1, 3), $urandom_range(0, 31));
      end
      if ($urandom_range(2) == 0) wait_idle();
      if ($urandom_range(3) == 0) begin
        cal_count   = 8'($urandom_range(1, 6));
        cal_spacing = 8'($urandom_range(1, 12));
      end
      case ($urandom_range(
          3
      ))
        0: release_command(1, 0);
        1: release_command(0, 1);
        2: release_command(1, 1);
        default: wait_xings($urandom_range(1, 12));
      endcase
      if (index == N_RANDOM / 2) begin
        wait_xings($urandom_range(0, 12));
        repeat ($urandom_range(0, 9)) step();
        pulse_reset($urandom_range(1, 3));
        step();
        start_time_base();
      end
    end
    wait_idle();
    wait_xings(2);
    read_next      = 1'b1;
    read_addr_next = `CTC_A_TP_IGNORED_CNT;
    step();
    step();
    step();

    begin
      int rises_missing;
      int coarse_missing;
      rises_missing  = 0;
      coarse_missing = 0;
      for (int board = 0; board < N_BOARDS; board++) begin
        for (int bin = 0; bin < BINS; bin++) if (rise_seen[board][bin] == 0) rises_missing++;
      end
      for (int value = 0; value < 8; value++) if (coarse_seen[value] == 0) coarse_missing++;

      if (errors == 0 && checks > 0 && high_checks > 1000 && rises_missing == 0 &&
          coarse_missing == 0 && width_one_seen > 0 && width_max_seen > 0 && word_span_seen > 0 && xing_span_seen > 0 && bursts >= 8 &&
          ignored_total >= 5 && resets >= 3 && busy_reads > 10 && reads_checked > 1000 &&
          gap_fired_seen >= 10 && gap_late_seen >= 2 && gap_busy_seen >= 2 &&
          gap_hits_seen >= 2 && gap_both_seen > 0 && gap_edge_fired >= 2 &&
          skip_at_reads > 0 && skip_after_reads > 0 &&
          gap_moves_seen > 0 && gap_ignored_seen >= 4 && gap_period_seen > 0 && gap_reads > 0 &&
          enables >= 3 && upsets >= 12) begin
        $display("TEST PASSED tb_tpgen N_BOARDS=%0d checks=%0d high=%0d accepted=%0d bursts=%0d",
                 N_BOARDS, checks, high_checks, accepted, bursts);
        $display("  ignored=%0d reads=%0d busy reads=%0d clears=%0d resets=%0d", ignored_total,
                 reads_checked, busy_reads, clears, resets);
        $display("  pulses over a word edge=%0d, over a crossing edge=%0d", word_span_seen,
                 xing_span_seen);
        $display("  gap fired=%0d late=%0d busy=%0d moves=%0d ignored=%0d enables=%0d",
                 gap_fired_seen, gap_late_seen, gap_busy_seen, gap_moves_seen, gap_ignored_seen,
                 enables);
        $display("  gap hits past the orbit=%0d both rows=%0d fired at a limit=%0d",
                 gap_hits_seen, gap_both_seen, gap_edge_fired);
        $display("  skip count reads in the decision cycle=%0d in the next=%0d", skip_at_reads,
                 skip_after_reads);
      end else begin
        $error("TEST FAILED tb_tpgen errors=%0d checks=%0d high=%0d rises missing=%0d", errors,
               checks, high_checks, rises_missing);
        $error("  coarse missing=%0d bursts=%0d ignored=%0d resets=%0d reads=%0d busy reads=%0d",
               coarse_missing, bursts, ignored_total, resets, reads_checked, busy_reads);
        $error("  gap fired=%0d late=%0d busy=%0d moves=%0d ignored=%0d period=%0d reads=%0d",
               gap_fired_seen, gap_late_seen, gap_busy_seen, gap_moves_seen, gap_ignored_seen,
               gap_period_seen, gap_reads);
        $error("  enables=%0d upsets=%0d", enables, upsets);
        $error("  gap hits past the orbit=%0d both rows=%0d fired at a limit=%0d",
               gap_hits_seen, gap_both_seen, gap_edge_fired);
        $error("  skip count reads in the decision cycle=%0d in the next=%0d", skip_at_reads,
               skip_after_reads);
      end
    end
    $finish;
  end

endmodule
