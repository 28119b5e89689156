// =============================================================================
// tb_tpgen.sv : pulse timing, burst and status test of ctc_tpgen
// =============================================================================
`include "ctc_defs.vh"

module tb_tpgen #(
    parameter N_BOARDS = 4,
    parameter N_RANDOM = 150
);

  localparam BINS = `CTC_BINS;
  localparam PHASES = `CTC_PHASES;
  localparam BUSY_XINGS = `CTC_TP_BUSY_XINGS;
  localparam WATCHDOG_CYCLES = 400000;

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

  // Release of crossing r with the settings presented in the release cycle
  task automatic model_release(input bit is_tp, input bit is_cal, input longint xing,
                               input longint at_cycle);
    bit busy = burst_known && xing <= busy_last_xing;
    int events = 0;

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
    burst_known        = 1'b1;
    burst_accept_cycle = at_cycle;
    busy_last_xing     = xing + BUSY_XINGS + longint'(count - 1) * longint'(cal_spacing);
    accepted++;
    if (count > 1) bursts++;
    for (int n = 0; n < count; n++) begin
      longint scheduled = xing + longint'(n) * longint'(cal_spacing);
      for (int board = 0; board < N_BOARDS; board++) begin
        if (board_mask[board]) begin
          interval_t pulse;
          pulse.first = BINS * (scheduled + 1 + longint'(coarse[3*board+:3])) +
                        longint'(fine[6*board+:6]);
          pulse.last = pulse.first + longint'(width);
          pulses[board].push_back(pulse);
          if (pulse.first % 4 + longint'(width) > 4) word_span_seen++;
          if (pulse.first % BINS + longint'(width) > BINS) xing_span_seen++;
          coarse_seen[coarse[3*board+:3]]++;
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
    burst_known   = 1'b0;
    ignored_count = 0;
    ignored_flag  = 1'b0;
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
      model_reset();
      return;
    end
    if (reg_rd) begin
      read_pending = 1'b1;
      read_own     = (reg_addr == `CTC_A_TP_IGNORED_CNT || reg_addr == `CTC_A_TP_STATUS);
      if (reg_addr == `CTC_A_TP_IGNORED_CNT) read_expect = 16'(ignored_count);
      else begin
        read_expect = {14'd0, ignored_flag, model_busy(this_xing, cycle)};
        if (read_expect[0]) busy_reads++;
      end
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
    if (base_running) begin
      if (port_k == PHASES - 1) begin
        port_k = 0;
        port_xing++;
      end else begin
        port_k++;
      end
    end else if (strobe_request) begin
      base_running   = 1'b1;
      strobe_request = 1'b0;
      port_xing      = 0;
      port_k         = 0;
    end
    run   = prev_running;
    phase = prev_running ? 4'(prev_k) : 4'($urandom_range(PHASES - 1));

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
      3: return `CTC_A_TP_STATUS + 16'd1;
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

    // Random traffic, often inside the busy window
    for (int index = 0; index < N_RANDOM; index++) begin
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
          ignored_total >= 5 && resets >= 3 && busy_reads > 10 && reads_checked > 1000) begin
        $display("TEST PASSED tb_tpgen N_BOARDS=%0d checks=%0d high=%0d accepted=%0d bursts=%0d",
                 N_BOARDS, checks, high_checks, accepted, bursts);
        $display("  ignored=%0d reads=%0d busy reads=%0d clears=%0d resets=%0d", ignored_total,
                 reads_checked, busy_reads, clears, resets);
        $display("  pulses over a word edge=%0d, over a crossing edge=%0d", word_span_seen,
                 xing_span_seen);
      end else begin
        $error("TEST FAILED tb_tpgen errors=%0d checks=%0d high=%0d rises missing=%0d", errors,
               checks, high_checks, rises_missing);
        $error("  coarse missing=%0d bursts=%0d ignored=%0d resets=%0d reads=%0d busy reads=%0d",
               coarse_missing, bursts, ignored_total, resets, reads_checked, busy_reads);
      end
    end
    $finish;
  end

endmodule
