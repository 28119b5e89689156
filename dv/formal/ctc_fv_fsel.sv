// =============================================================================
// ctc_fv_fsel.sv : frame choice and active input proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_fsel (
    input wire clk,

    // Free inputs of the proof
    input wire        rst_n,
    input wire        i_step,
    input wire [ 1:0] i_clean,
    input wire [ 1:0] i_corr,
    input wire [ 1:0] i_dbe,
    input wire [21:0] i_data,
    input wire        i_failover_en,
    input wire        i_primary,
    input wire [ 7:0] i_limit
);

  localparam RUN_W = `CTC_RUN_W;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire        o_used;
  wire        o_used_b;
  wire        o_used_corr;
  wire [10:0] o_data;
  wire        o_none_dbe;
  wire        o_subst;
  wire        o_mismatch;
  wire        o_change;
  wire        o_active;
  wire [ 1:0] o_up;
  wire        o_trusted;
  wire        o_offset;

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
  // Environment
  // ---------------------------------------------------------------------------
  // The unit starts in reset, the frame check gives each frame one outcome,
  // and the configuration unit clamps FAILOVER_LIMIT to 1 to 255. Data,
  // settings, reset and the step are otherwise free, so any commit may fall
  // on any step and the data of a missing or double frame take any value.
  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (i_step) begin
      assume ((i_clean & i_corr) == 2'b00);
      assume ((i_clean & i_dbe) == 2'b00);
      assume ((i_corr & i_dbe) == 2'b00);
      assume (i_limit != 8'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Frames of the step
  // ---------------------------------------------------------------------------
  wire [10:0] data_a = i_data[10:0];
  wire [10:0] data_b = i_data[21:11];
  wire [ 1:0] usable = i_clean | i_corr;
  wire [ 1:0] command = usable & {data_b != 11'd0, data_a != 11'd0};
  wire        data_equal = data_a == data_b;
  wire [10:0] used_input_data = o_used_b ? data_b : data_a;
  wire        checking = !init_reg && rst_n && i_step;

  // ---------------------------------------------------------------------------
  // Settings and ports of the previous step
  // ---------------------------------------------------------------------------
  // The settings start at the reset values of FCMD_PRIMARY and FAILOVER_EN,
  // so reset is never taken for a commit
  reg         primary_last_reg;
  reg         enable_last_reg;
  reg         step_seen_reg;
  reg         active_last_reg;
  reg         change_last_reg;
  reg         commit_last_reg;

  wire        commit = i_primary != primary_last_reg || (enable_last_reg && !i_failover_en);

  always @(posedge clk) begin
    if (!rst_n) begin
      primary_last_reg <= `CTC_RST_FCMD_PRIMARY;
      enable_last_reg  <= `CTC_RST_FAILOVER_EN;
      step_seen_reg    <= 1'b0;
      active_last_reg  <= 1'b0;
      change_last_reg  <= 1'b0;
      commit_last_reg  <= 1'b0;
    end else if (i_step) begin
      primary_last_reg <= i_primary;
      enable_last_reg  <= i_failover_en;
      step_seen_reg    <= 1'b1;
      active_last_reg  <= o_active;
      change_last_reg  <= o_change;
      commit_last_reg  <= commit;
    end
  end

  // Frame choice of the specification, 4.8.2: {used, from B, corrected}
  function [2:0] choice;
    input       active;
    input       standby_ok;
    input [1:0] clean;
    input [1:0] corr;
    begin
      if (clean[active]) choice = {1'b1, active, 1'b0};
      else if (clean[!active] && standby_ok) choice = {1'b1, !active, 1'b0};
      else if (corr[active]) choice = {1'b1, active, 1'b1};
      else if (corr[!active] && standby_ok) choice = {1'b1, !active, 1'b1};
      else choice = {1'b0, active, 1'b0};
    end
  endfunction

`ifdef FV_USED
  // ---------------------------------------------------------------------------
  // At most one frame, a usable frame of its own input
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking && o_used) begin
      assert (usable[o_used_b]);
      assert (o_data == used_input_data);
      assert (o_used_corr ? i_corr[o_used_b] : i_clean[o_used_b]);
    end
  end
`endif

`ifdef FV_PROGRESS
  // ---------------------------------------------------------------------------
  // A usable frame on hand is used
  // ---------------------------------------------------------------------------
  wire standby_port = !o_active;

  always @(*) begin
    if (checking && (usable[o_active] || (usable[standby_port] && o_up[standby_port] && o_trusted)))
      assert (o_used);
  end
`endif

`ifdef FV_ACTIVE
  // ---------------------------------------------------------------------------
  // The active input moves by the commit or the switch rule alone
  // ---------------------------------------------------------------------------
  // UP and OFFSET of the present step are those in force after the previous
  // step, which the rules of that step read
  wire rule_commit = commit_last_reg && o_active == primary_last_reg && o_up[primary_last_reg];
  wire rule_switch = !commit_last_reg && enable_last_reg && !o_up[active_last_reg] &&
                     o_up[o_active] && !o_offset;
  reg active_by_rules;

  always @(*) begin
    active_by_rules = active_last_reg;
    if (commit_last_reg) begin
      if (o_up[primary_last_reg]) active_by_rules = primary_last_reg;
    end else if (enable_last_reg && !o_up[active_last_reg] && o_up[!active_last_reg] &&
                 !o_offset) begin
      active_by_rules = !active_last_reg;
    end
  end

  always @(*) begin
    if (checking && !step_seen_reg) assert (!o_active);
    if (checking && step_seen_reg) begin
      if (o_active != active_last_reg) assert (rule_commit || rule_switch);
      assert (o_active == active_by_rules);
      assert (change_last_reg == (o_active != active_last_reg));
    end
  end
`endif

`ifdef FV_CHOICE
  // ---------------------------------------------------------------------------
  // Choice order and events against the state in force
  // ---------------------------------------------------------------------------
  reg standby;
  reg standby_ok;
  reg used_exp;
  reg used_b_exp;
  reg used_corr_exp;

  always @(*) begin
    standby    = !o_active;
    standby_ok = o_up[standby] && o_trusted;
    {used_exp, used_b_exp, used_corr_exp} = choice(o_active, standby_ok, i_clean, i_corr);
  end

  always @(*) begin
    if (checking) begin
      assert (o_used == used_exp);
      if (used_exp) begin
        assert (o_used_b == used_b_exp);
        assert (o_data == (used_b_exp ? data_b : data_a));
      end
      assert (o_used_corr == (used_exp && used_corr_exp));
      assert (o_subst == (used_exp && used_b_exp == standby));
      assert (o_none_dbe == (!used_exp && i_dbe != 2'b00));
      assert (o_mismatch == (usable == 2'b11 && !data_equal));
    end
  end
`endif

`ifdef FV_MODEL
  // ---------------------------------------------------------------------------
  // Whole state against the reference
  // ---------------------------------------------------------------------------
  reg                 active_ref;
  reg     [      1:0] up_ref;
  reg     [RUN_W-1:0] clean_run_ref  [0:1];
  reg     [RUN_W-1:0] bad_run_ref    [0:1];
  reg                 trusted_ref;
  reg                 offset_ref;
  reg     [      1:0] prev_valid_ref;
  reg     [     10:0] prev_data_ref  [0:1];

  reg                 standby_ref;
  reg                 standby_ok;
  reg                 used_exp;
  reg                 used_b_exp;
  reg                 used_corr_exp;
  reg                 mismatch_exp;
  reg                 agreement;
  reg                 offset_seen;
  reg                 trusted_next;
  reg                 offset_next;
  reg     [RUN_W-1:0] clean_run_next [0:1];
  reg     [RUN_W-1:0] bad_run_next   [0:1];
  reg     [      1:0] up_next;
  reg                 active_next;
  integer             link;

  always @(*) begin
    standby_ref = !active_ref;
    standby_ok  = up_ref[standby_ref] && trusted_ref;
    {used_exp, used_b_exp, used_corr_exp} = choice(active_ref, standby_ok, i_clean, i_corr);

    // Agreement and trust
    mismatch_exp = usable == 2'b11 && !data_equal;
    offset_seen  = (command[0] && prev_valid_ref[1] && data_a == prev_data_ref[1]) ||
                   (command[1] && prev_valid_ref[0] && data_b == prev_data_ref[0]);
    agreement    = i_clean == 2'b11 && data_equal && command[0] && prev_valid_ref == 2'b11 &&
                   prev_data_ref[0] != data_a && prev_data_ref[1] != data_a;
    trusted_next = trusted_ref;
    offset_next = offset_ref;
    if (mismatch_exp) begin
      trusted_next = 1'b0;
      if (offset_seen) offset_next = 1'b1;
    end else if (agreement) begin
      trusted_next = 1'b1;
      offset_next  = 1'b0;
    end

    // Health runs
    for (link = 0; link < 2; link = link + 1) begin
      up_next[link] = up_ref[link];
      if (i_clean[link]) begin
        bad_run_next[link] = {RUN_W{1'b0}};
        clean_run_next[link] = clean_run_ref[link] == RUN_MAX ? RUN_MAX :
                                                                 clean_run_ref[link] + 1'b1;
        if (clean_run_next[link] >= i_limit) up_next[link] = 1'b1;
      end else begin
        clean_run_next[link] = {RUN_W{1'b0}};
        bad_run_next[link]   = bad_run_ref[link] == RUN_MAX ? RUN_MAX : bad_run_ref[link] + 1'b1;
        if (bad_run_next[link] >= i_limit) up_next[link] = 1'b0;
      end
    end

    // Active input, the commit first, on UP and OFFSET as the step leaves them
    active_next = active_ref;
    if (commit) begin
      if (up_next[i_primary]) active_next = i_primary;
    end else if (i_failover_en && !up_next[active_ref] && up_next[standby_ref] &&
                 !offset_next) begin
      active_next = standby_ref;
    end
  end

  wire change_exp = active_next != active_ref;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_ref       <= 1'b0;
      up_ref           <= 2'b11;
      clean_run_ref[0] <= {RUN_W{1'b0}};
      clean_run_ref[1] <= {RUN_W{1'b0}};
      bad_run_ref[0]   <= {RUN_W{1'b0}};
      bad_run_ref[1]   <= {RUN_W{1'b0}};
      trusted_ref      <= 1'b0;
      offset_ref       <= 1'b0;
      prev_valid_ref   <= 2'b00;
    end else if (i_step) begin
      active_ref       <= active_next;
      up_ref           <= up_next;
      trusted_ref      <= trusted_next;
      offset_ref       <= offset_next;
      prev_valid_ref   <= usable;
      clean_run_ref[0] <= change_exp ? {RUN_W{1'b0}} : clean_run_next[0];
      clean_run_ref[1] <= change_exp ? {RUN_W{1'b0}} : clean_run_next[1];
      bad_run_ref[0]   <= change_exp ? {RUN_W{1'b0}} : bad_run_next[0];
      bad_run_ref[1]   <= change_exp ? {RUN_W{1'b0}} : bad_run_next[1];
      if (usable[0]) prev_data_ref[0] <= data_a;
      if (usable[1]) prev_data_ref[1] <= data_b;
    end
  end

  always @(*) begin
    if (checking) begin
      assert (o_active == active_ref);
      assert (o_up == up_ref);
      assert (o_trusted == trusted_ref);
      assert (o_offset == offset_ref);
      assert (o_used == used_exp);
      if (used_exp) begin
        assert (o_used_b == used_b_exp);
        assert (o_data == (used_b_exp ? data_b : data_a));
      end
      assert (o_used_corr == (used_exp && used_corr_exp));
      assert (o_subst == (used_exp && used_b_exp == standby_ref));
      assert (o_none_dbe == (!used_exp && i_dbe != 2'b00));
      assert (o_mismatch == mismatch_exp);
      assert (o_change == change_exp);
    end
  end
`endif

endmodule
