// =============================================================================
// tb_edge.sv : edge extraction alone against a rule model
// =============================================================================
`include "ctc_defs.vh"

module tb_edge;

  localparam N_CH = 16;
  localparam XINGS = 3000;
  localparam N_BINS = 40 * XINGS;
  // Events of the word in port cycle P leave in cycle P + 3. A hit that
  // starts and completes in one word reports its completion a word later.
  localparam EVENT_DELAY = 3;
  localparam MAX_CYCLES = 100_000;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic [4*N_CH-1:0] samples = '0;
  logic                tb_run = 1'b0;
  logic [         3:0] tb_phase = '0;
  logic [        15:0] tb_xing = '0;
  logic [  N_CH-1:0] cfg_mask = '0;
  logic [         5:0] cfg_dead = 6'd4;

  wire  [  N_CH-1:0] hit;
  wire  [6*N_CH-1:0] hit_fine;
  wire  [        15:0] xing;
  wire  [  N_CH-1:0] done;
  wire  [6*N_CH-1:0] done_tot;
  wire  [  N_CH-1:0] done_double;

  always #5 clk = ~clk;

  ctc_edge #(
      .N_CH(N_CH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_samples    (samples),
      .i_run        (tb_run),
      .i_phase      (tb_phase),
      .i_xing       (tb_xing),
      .i_ch_mask    (cfg_mask),
      .i_dead_time  (cfg_dead),
      .o_hit        (hit),
      .o_hit_fine   (hit_fine),
      .o_xing       (xing),
      .o_done       (done),
      .o_done_tot   (done_tot),
      .o_done_double(done_double)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and configuration by crossing
  // ---------------------------------------------------------------------------
  bit stream   [N_CH][N_BINS];
  int dead_of  [XINGS];
  bit mask_of  [XINGS][N_CH];

  // ---------------------------------------------------------------------------
  // Model and expected events by cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       hit;
    int       fine;
    bit       done;
    int       tot;
    bit       dbl;
  } event_t;

  event_t exp_ev [longint][N_CH];
  bit     last   [N_CH];
  bit     act    [N_CH];
  int     t0     [N_CH];
  int     te     [N_CH];
  bit     dbl    [N_CH];

  int     errors = 0;
  int     checks = 0;
  int     n_hits = 0;
  int     n_late_done = 0;
  int     n_dbl = 0;
  int     n_sat = 0;
  longint cyc = 0;
  longint run_start = 20;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%0d: %s", cyc, msg);
  endfunction

  function automatic void expect_done(longint at, int c, int tot, bit d);
    if (exp_ev.exists(at) && exp_ev[at][c].done) fail("model: two completions in one cycle");
    exp_ev[at][c].done = 1;
    exp_ev[at][c].tot  = tot;
    exp_ev[at][c].dbl  = d;
    if (tot == 63) n_sat++;
    if (d) n_dbl++;
  endfunction

  function automatic void model_word(int x, int p, longint port_cycle);
    int D = dead_of[x];
    int b_last = 40 * x + 4 * p + 3;
    longint at = port_cycle + EVENT_DELAY;
    for (int c = 0; c < N_CH; c++) begin
      bit old_act = act[c];
      bit started = 0;
      int n_t0 = 0;
      int n_te = -1;
      bit n_dbl = 0;
      bit prev = last[c];
      for (int i = 0; i < 4; i++) begin
        int t = 40 * x + 4 * p + i;
        bit b = mask_of[x][c] ? 1'b0 : stream[c][t];
        if (old_act && te[c] < 0 && !b) te[c] = t;
        if (started && n_te < 0 && !b) n_te = t;
        if (b && !prev) begin
          if (started) n_dbl = 1;
          else if (old_act && t > t0[c] && t <= t0[c] + D) dbl[c] = 1;
          else begin
            started = 1;
            n_t0    = t;
          end
        end
        prev = b;
      end
      last[c] = prev;
      if (old_act) begin
        int lim = (te[c] >= 0 && te[c] < t0[c] + 63) ? te[c] : t0[c] + 63;
        if (b_last >= lim && b_last >= t0[c] + D) begin
          expect_done(at, c, lim - t0[c], dbl[c]);
          act[c] = 0;
        end
      end
      if (started) begin
        int lim = (n_te >= 0 && n_te < n_t0 + 63) ? n_te : n_t0 + 63;
        exp_ev[at][c].hit  = 1;
        exp_ev[at][c].fine = n_t0 - 40 * x;
        n_hits++;
        act[c] = 1;
        t0[c]  = n_t0;
        te[c]  = n_te;
        dbl[c] = n_dbl;
        if (b_last >= lim && b_last >= n_t0 + D) begin
          expect_done(at + 1, c, lim - n_t0, n_dbl);
          n_late_done++;
          act[c] = 0;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and drive
  // ---------------------------------------------------------------------------
  task automatic check();
    for (int c = 0; c < N_CH; c++) begin
      event_t e = '{default: 0};
      if (exp_ev.exists(cyc)) e = exp_ev[cyc][c];
      if (hit[c] !== e.hit || (e.hit && hit_fine[6*c+:6] !== 6'(e.fine)))
        fail($sformatf("channel %0d hit %b fine %0d, expected %b %0d", c, hit[c],
                       hit_fine[6*c+:6], e.hit, e.fine));
      if (done[c] !== e.done ||
          (e.done && (done_tot[6*c+:6] !== 6'(e.tot) || done_double[c] !== e.dbl)))
        fail($sformatf("channel %0d done %b tot %0d double %b, expected %b %0d %b", c, done[c],
                       done_tot[6*c+:6], done_double[c], e.done, e.tot, e.dbl));
      checks++;
    end
    if (cyc >= run_start + EVENT_DELAY && xing !== 16'((cyc - EVENT_DELAY - run_start) / 10))
      fail($sformatf("o_xing %0d", xing));
    exp_ev.delete(cyc);
  endtask

  task automatic step();
    longint pc;
    @(posedge clk);
    #1;
    cyc++;
    if (cyc > MAX_CYCLES) begin
      $error("TEST FAILED tb_edge: cycle watchdog");
      $fatal(1);
    end
    check();
    rst_n = cyc >= 5;
    pc = cyc - 1 - run_start;
    tb_run   = pc >= 0;
    tb_phase = pc >= 0 ? 4'(pc % 10) : 4'd0;
    tb_xing  = pc >= 0 ? 16'(pc / 10) : 16'd0;
    // Mask and dead time switch in cycle (B, 0) + 2 + the group delay
    pc = cyc - run_start - 2 - `CTC_CDLY_EDGE;
    if (pc >= 0 && pc / 10 < XINGS) begin
      cfg_dead = 6'(dead_of[pc/10]);
      for (int c = 0; c < N_CH; c++) cfg_mask[c] = mask_of[pc/10][c];
    end
    pc = cyc - run_start;
    if (pc >= 0 && pc / 10 < XINGS) begin
      int x = int'(pc / 10);
      int p = int'(pc % 10);
      for (int c = 0; c < N_CH; c++)
        for (int i = 0; i < 4; i++) samples[4*c+i] = stream[c][40*x+4*p+i];
      model_word(x, p, cyc);
    end else begin
      samples = (pc < 0) ? {N_CH{4'($urandom)}} : '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    automatic int D = 4;
    $display("TEST STARTED tb_edge");
    // Dead time and mask change every 20 crossings, as commits at boundaries
    for (int x = 0; x < XINGS; x++) begin
      if (x % 20 == 0 && x > 0) begin
        case ($urandom_range(4))
          0: D = 0;
          1: D = 63;
          2: D = $urandom_range(1, 4);
          default: D = $urandom_range(63);
        endcase
      end
      dead_of[x] = D;
      for (int c = 0; c < N_CH; c++) mask_of[x][c] = (x % 20 == 0) ? ($urandom_range(9) == 0) :
                                                      (x > 0 ? mask_of[x-1][c] : 1'b0);
    end
    // Random levels: channels differ in density and pulse length
    for (int c = 0; c < N_CH; c++) begin
      automatic int t = $urandom_range(10);
      while (t < N_BINS - 200) begin
        automatic int width = (c % 4 == 0) ? $urandom_range(50, 80) : $urandom_range(1, 6);
        for (int k = 0; k < width; k++) stream[c][t+k] = 1;
        t += width + ((c % 2) ? $urandom_range(1, 6) : $urandom_range(1, 100));
      end
    end
    for (int c = 0; c < N_CH; c++) begin
      last[c] = 0;
      act[c]  = 0;
    end
    while (cyc < run_start + 10 * XINGS + 10) step();

    $display("tb_edge: checks %0d hits %0d same-word completions %0d doubles %0d saturated %0d",
             checks, n_hits, n_late_done, n_dbl, n_sat);
    if (n_hits < 1000 || n_late_done == 0 || n_dbl == 0 || n_sat == 0) fail("cases not reached");
    if (errors == 0) $display("TEST PASSED tb_edge");
    else $error("TEST FAILED tb_edge errors=%0d", errors);
    $finish;
  end

endmodule
