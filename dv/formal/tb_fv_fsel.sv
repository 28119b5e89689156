// =============================================================================
// tb_fv_fsel.sv : random link faults through the frame choice
// =============================================================================
`include "ctc_defs.vh"

module tb_fv_fsel;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string        mode;
  int           steps;  // steps of the run
  int           bad_pct_max;  // largest per-input fault rate of a period
  int           period_steps;  // steps between new fault rates
  int           outage_pct;  // chance per step of a long outage of one input
  int           outage_max;  // longest outage in steps
  int           setting_pct;  // chance per step of a new FCMD_PRIMARY or FAILOVER_EN
  int           limit_max;  // largest FAILOVER_LIMIT of the run, most limits are small
  int           skew_pct;  // chance per period of B one crossing late or early
  int           cut_pct;  // chance per step of a crossing cut short
  int           reset_pct;  // chance per step of a reset, in thousandths
  int           idle;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         i_step = 1'b0;
  logic  [ 1:0] i_clean = '0;
  logic  [ 1:0] i_corr = '0;
  logic  [ 1:0] i_dbe = '0;
  logic  [21:0] i_data = '0;
  logic         i_failover_en = `CTC_RST_FAILOVER_EN;
  logic         i_primary = `CTC_RST_FCMD_PRIMARY;
  logic  [ 7:0] i_limit = `CTC_RST_FAILOVER_LIM;

  wire          o_used;
  wire          o_used_b;
  wire          o_used_corr;
  wire   [10:0] o_data;
  wire          o_none_dbe;
  wire          o_subst;
  wire          o_mismatch;
  wire          o_change;
  wire          o_active;
  wire   [ 1:0] o_up;
  wire          o_trusted;
  wire          o_offset;

  always #1 clk = ~clk;

  ctc_timing_fsel u_fsel (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_step       (i_step),
      .i_clean      (i_clean),
      .i_corr       (i_corr),
      .i_dbe        (i_dbe),
      .i_data       (i_data),
      .i_failover_en(i_failover_en),
      .i_primary    (i_primary),
      .i_limit      (i_limit),
      .o_used       (o_used),
      .o_used_b     (o_used_b),
      .o_used_corr  (o_used_corr),
      .o_data       (o_data),
      .o_none_dbe   (o_none_dbe),
      .o_subst      (o_subst),
      .o_mismatch   (o_mismatch),
      .o_change     (o_change),
      .o_active     (o_active),
      .o_up         (o_up),
      .o_trusted    (o_trusted),
      .o_offset     (o_offset)
  );

  // ---------------------------------------------------------------------------
  // Frame stream and link faults
  // ---------------------------------------------------------------------------
  localparam CLASS_CLEAN = 0;
  localparam CLASS_CORR = 1;
  localparam CLASS_DOUBLE = 2;
  localparam CLASS_MISSING = 3;

  // The last three frames of the stream, newest first. Commands come from a
  // small set so that repeats, agreements and one-crossing slips are common.
  // B carries stream[b_index]: 1 aligned with A, 0 one crossing early, 2 late.
  logic [10:0] stream      [3];
  int          b_index;
  int          bad_pct     [2];
  int          outage_left [2];
  int          outage_class[2];

  function automatic logic [10:0] next_frame();
    if ($urandom_range(0, 99) < 45) return 11'd0;
    return 11'($urandom_range(1, 6));
  endfunction

  function automatic int frame_class(int link);
    int draw;
    if (outage_left[link] > 0) return outage_class[link];
    if ($urandom_range(0, 99) >= bad_pct[link]) return CLASS_CLEAN;
    draw = $urandom_range(0, 99);
    if (draw < 40) return CLASS_CORR;
    if (draw < 70) return CLASS_DOUBLE;
    return CLASS_MISSING;
  endfunction

  // A wrongly corrected frame (three bit errors) carries other data
  task automatic drive_input(int link, logic [10:0] sent);
    int          kind = frame_class(link);
    logic [10:0] data = sent;
    i_clean[link] = kind == CLASS_CLEAN;
    i_corr[link]  = kind == CLASS_CORR;
    i_dbe[link]   = kind == CLASS_DOUBLE;
    if (kind == CLASS_CORR && $urandom_range(0, 9) == 0) data = 11'($urandom);
    if (kind == CLASS_DOUBLE || kind == CLASS_MISSING) data = 11'($urandom);
    i_data[11*link+:11] = data;
  endtask

  task automatic new_period();
    for (int link = 0; link < 2; link++) begin
      bad_pct[link] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, bad_pct_max);
    end
    if ($urandom_range(0, 99) < skew_pct) b_index = $urandom_range(0, 2);
    else b_index = 1;
  endtask

  task automatic new_outage();
    int link = $urandom_range(0, 1);
    outage_left[link] = $urandom_range(1, outage_max);
    outage_class[link] = $urandom_range(0, 2) == 0 ?
        CLASS_MISSING : ($urandom_range(0, 3) == 0 ? CLASS_CORR : CLASS_DOUBLE);
  endtask

  // Settings in force from the next step on
  logic       enable_setting = `CTC_RST_FAILOVER_EN;
  logic       primary_setting = `CTC_RST_FCMD_PRIMARY;
  logic [7:0] limit_setting = `CTC_RST_FAILOVER_LIM;

  task automatic new_settings();
    if ($urandom_range(0, 99) < setting_pct) primary_setting = $urandom_range(0, 1);
    if ($urandom_range(0, 99) < setting_pct) enable_setting = $urandom_range(0, 1);
    if ($urandom_range(0, 99) < setting_pct) begin
      if ($urandom_range(0, 4) == 0) limit_setting = 8'($urandom_range(1, limit_max));
      else limit_setting = 8'($urandom_range(1, 4));
    end
    i_primary     = primary_setting;
    i_failover_en = enable_setting;
    i_limit       = limit_setting;
  endtask

  // ---------------------------------------------------------------------------
  // Events seen by the checker
  // ---------------------------------------------------------------------------
  int switches = 0;
  int commit_moves = 0;
  int commit_wins = 0;
  int offset_holds = 0;
  int substitutions = 0;
  int trusted_steps = 0;
  int offset_sets = 0;
  int down_steps = 0;
  int none_steps = 0;
  int resets = 0;

  // A switch that the rules would make without a commit, and one that OFFSET holds back
  wire switch_ready = i_failover_en && !u_fsel.u_ctc_timing_fsel_sva.up_next[o_active] &&
                      u_fsel.u_ctc_timing_fsel_sva.up_next[!o_active];
  wire switch_due = switch_ready && !u_fsel.u_ctc_timing_fsel_sva.offset_next;
  wire switch_held = switch_ready && u_fsel.u_ctc_timing_fsel_sva.offset_next;

  always @(posedge clk) begin
    if (rst_n && i_step) begin
      if (o_change && !u_fsel.u_ctc_timing_fsel_sva.commit) switches++;
      if (o_change && u_fsel.u_ctc_timing_fsel_sva.commit) commit_moves++;
      if (u_fsel.u_ctc_timing_fsel_sva.commit && switch_due) commit_wins++;
      if (!u_fsel.u_ctc_timing_fsel_sva.commit && switch_held) offset_holds++;
      if (o_subst) substitutions++;
      if (o_trusted) trusted_steps++;
      if (!o_offset && u_fsel.u_ctc_timing_fsel_sva.offset_next) offset_sets++;
      if (o_up != 2'b11) down_steps++;
      if (!o_used) none_steps++;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    steps        = 100000;
    bad_pct_max  = 30;
    period_steps = 200;
    outage_pct   = 0;
    outage_max   = 1;
    setting_pct  = 1;
    limit_max    = 255;
    skew_pct     = 20;
    cut_pct      = 0;
    reset_pct    = 0;
    case (mode)
      "random": begin
      end
      "links": begin
        bad_pct_max = 5;
        outage_pct  = 2;
        outage_max  = 60;
        limit_max   = 40;
      end
      "commits": begin
        setting_pct = 8;
        outage_pct  = 2;
        outage_max  = 10;
      end
      "spacing": begin
        outage_pct = 1;
        outage_max = 20;
        cut_pct    = 10;
        reset_pct  = 2;
      end
      default: begin
        $display("TEST FAILED tb_fv_fsel: unknown mode %s", mode);
        $finish;
      end
    endcase
    void'($value$plusargs("STEPS=%d", steps));

    $display("TEST STARTED tb_fv_fsel mode=%s", mode);
    stream[0] = 11'd0;
    stream[1] = 11'd0;
    stream[2] = 11'd0;
    outage_left[0] = 0;
    outage_left[1] = 0;
    new_period();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int step = 0; step < steps; step++) begin
      // Idle cycles of the crossing carry garbage on every input, the
      // settings included
      idle = $urandom_range(0, 99) < cut_pct ? $urandom_range(0, 8) : 9;
      for (int cycle = 0; cycle < idle; cycle++) begin
        @(negedge clk);
        i_step = 1'b0;
        i_clean = 2'($urandom);
        i_corr = 2'($urandom);
        i_dbe = 2'($urandom);
        i_data = 22'($urandom);
        i_primary = $urandom_range(0, 1);
        i_failover_en = $urandom_range(0, 1);
        i_limit = 8'($urandom);
      end

      @(negedge clk);
      rst_n = $urandom_range(0, 999) >= reset_pct;
      if (!rst_n) resets++;
      if (step % period_steps == 0) new_period();
      if ($urandom_range(0, 99) < outage_pct) new_outage();
      new_settings();
      stream[2] = stream[1];
      stream[1] = stream[0];
      stream[0] = next_frame();
      drive_input(0, stream[1]);
      drive_input(1, stream[b_index]);
      for (int link = 0; link < 2; link++) if (outage_left[link] > 0) outage_left[link]--;
      i_step = 1'b1;
    end
    @(negedge clk);
    i_step = 1'b0;
    repeat (4) @(posedge clk);

    $display("tb_fv_fsel %s: %0d switches, %0d commit moves, %0d commits over a switch,", mode,
             switches, commit_moves, commit_wins);
    $display("tb_fv_fsel %s: %0d substitutions, %0d trusted steps, %0d offsets set,", mode,
             substitutions, trusted_steps, offset_sets);
    $display("tb_fv_fsel %s: %0d switches held by OFFSET,", mode, offset_holds);
    $display("tb_fv_fsel %s: %0d steps with an input down, %0d without a used frame, %0d resets",
             mode, down_steps, none_steps, resets);
    if (switches < 5 || commit_moves < 5 || substitutions < 20 || trusted_steps < 100 ||
        offset_sets < 5 || down_steps < 100 || none_steps < 20)
      $display("TEST FAILED tb_fv_fsel %s: too few failover events", mode);
    else if (mode == "commits" && commit_wins < 3)
      $display("TEST FAILED tb_fv_fsel %s: too few commits in a switch step", mode);
    else if (mode == "links" && offset_holds < 3)
      $display("TEST FAILED tb_fv_fsel %s: too few switches held by OFFSET", mode);
    else $display("TEST PASSED tb_fv_fsel %s", mode);
    $finish;
  end

endmodule
