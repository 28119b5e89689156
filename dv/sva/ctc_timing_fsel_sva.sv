// =============================================================================
// ctc_timing_fsel_sva.sv : checker bound into ctc_timing_fsel
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_fsel_sva (
    input wire clk,
    input wire rst_n,

    // Checked frames and settings of the step
    input wire        i_step,
    input wire [ 1:0] i_clean,
    input wire [ 1:0] i_corr,
    input wire [ 1:0] i_dbe,
    input wire [21:0] i_data,
    input wire        i_failover_en,
    input wire        i_primary,
    input wire [ 7:0] i_limit,

    // Used frame and events of the step
    input wire        o_used,
    input wire        o_used_b,
    input wire        o_used_corr,
    input wire [10:0] o_data,
    input wire        o_none_dbe,
    input wire        o_subst,
    input wire        o_mismatch,
    input wire        o_change,

    // State in force
    input wire       o_active,
    input wire [1:0] o_up,
    input wire       o_trusted,
    input wire       o_offset
);

  localparam RUN_W = `CTC_RUN_W;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Frames of the step
  // ---------------------------------------------------------------------------
  wire [10:0] data_a = i_data[10:0];
  wire [10:0] data_b = i_data[21:11];
  wire [ 1:0] usable = i_clean | i_corr;
  wire [ 1:0] command = usable & {data_b != 11'd0, data_a != 11'd0};
  wire        data_equal = data_a == data_b;

  function automatic [10:0] data_of(input input_b, input [21:0] data);
    data_of = input_b ? data[21:11] : data[10:0];
  endfunction

  wire [10:0] used_input_data = data_of(o_used_b, i_data);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // The state of the specification, updated in every step from the
  // checker's own reading of the rules. The settings of the previous step
  // start at the reset values of FCMD_PRIMARY and FAILOVER_EN, so reset is
  // never taken for a commit.
  logic             active_ref;
  logic [      1:0] up_ref;
  logic [RUN_W-1:0] clean_run_ref  [2];
  logic [RUN_W-1:0] bad_run_ref    [2];
  logic             trusted_ref;
  logic             offset_ref;
  logic [      1:0] prev_valid_ref;
  logic [     10:0] prev_data_ref  [2];
  logic             primary_last;
  logic             enable_last;

  // Port values of the previous step
  logic             step_seen;
  logic             active_last;
  logic             change_last;
  logic             commit_last;

  // ---------------------------------------------------------------------------
  // Reference step
  // ---------------------------------------------------------------------------
  logic             standby_ref;
  logic             standby_ok;
  logic             used_exp;
  logic             used_b_exp;
  logic             used_corr_exp;
  logic [     10:0] data_exp;
  logic             subst_exp;
  logic             none_dbe_exp;
  logic             mismatch_exp;
  logic             agreement;
  logic             offset_seen;
  logic             trusted_next;
  logic             offset_next;
  logic [RUN_W-1:0] clean_run_next [2];
  logic [RUN_W-1:0] bad_run_next   [2];
  logic [      1:0] up_next;
  logic             commit;
  logic             active_next;
  logic             change_exp;

  always_comb begin
    // Frame choice in the order of the specification
    standby_ref   = !active_ref;
    standby_ok    = up_ref[standby_ref] && trusted_ref;
    used_exp      = 1'b1;
    used_b_exp    = active_ref;
    used_corr_exp = 1'b0;
    if (i_clean[active_ref]) used_b_exp = active_ref;
    else if (i_clean[standby_ref] && standby_ok) used_b_exp = standby_ref;
    else if (i_corr[active_ref]) begin
      used_b_exp    = active_ref;
      used_corr_exp = 1'b1;
    end else if (i_corr[standby_ref] && standby_ok) begin
      used_b_exp    = standby_ref;
      used_corr_exp = 1'b1;
    end else used_exp = 1'b0;
    data_exp = data_of(used_b_exp, i_data);
    subst_exp = used_exp && used_b_exp == standby_ref;
    none_dbe_exp = !used_exp && i_dbe != 2'b00;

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
    for (int link = 0; link < 2; link++) begin
      up_next[link] = up_ref[link];
      if (i_clean[link]) begin
        bad_run_next[link] = '0;
        clean_run_next[link] = clean_run_ref[link] == RUN_MAX ? RUN_MAX :
                                                                 clean_run_ref[link] + 1'b1;
        if (clean_run_next[link] >= i_limit) up_next[link] = 1'b1;
      end else begin
        clean_run_next[link] = '0;
        bad_run_next[link]   = bad_run_ref[link] == RUN_MAX ? RUN_MAX : bad_run_ref[link] + 1'b1;
        if (bad_run_next[link] >= i_limit) up_next[link] = 1'b0;
      end
    end

    // Active input, the commit first, on UP and OFFSET as the step leaves them
    commit      = i_primary != primary_last || (enable_last && !i_failover_en);
    active_next = active_ref;
    if (commit) begin
      if (up_next[i_primary]) active_next = i_primary;
    end else if (i_failover_en && !up_next[active_ref] && up_next[standby_ref] &&
                 !offset_next) begin
      active_next = standby_ref;
    end
    change_exp = active_next != active_ref;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_ref       <= 1'b0;
      up_ref           <= 2'b11;
      clean_run_ref[0] <= '0;
      clean_run_ref[1] <= '0;
      bad_run_ref[0]   <= '0;
      bad_run_ref[1]   <= '0;
      trusted_ref      <= 1'b0;
      offset_ref       <= 1'b0;
      prev_valid_ref   <= 2'b00;
      prev_data_ref[0] <= '0;
      prev_data_ref[1] <= '0;
      primary_last     <= `CTC_RST_FCMD_PRIMARY;
      enable_last      <= `CTC_RST_FAILOVER_EN;
    end else if (i_step) begin
      active_ref     <= active_next;
      up_ref         <= up_next;
      trusted_ref    <= trusted_next;
      offset_ref     <= offset_next;
      prev_valid_ref <= usable;
      primary_last   <= i_primary;
      enable_last    <= i_failover_en;
      for (int link = 0; link < 2; link++) begin
        clean_run_ref[link] <= change_exp ? '0 : clean_run_next[link];
        bad_run_ref[link]   <= change_exp ? '0 : bad_run_next[link];
        if (usable[link]) prev_data_ref[link] <= data_of(link[0], i_data);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_seen   <= 1'b0;
      active_last <= 1'b0;
      change_last <= 1'b0;
      commit_last <= 1'b0;
    end else if (i_step) begin
      step_seen   <= 1'b1;
      active_last <= o_active;
      change_last <= o_change;
      commit_last <= commit;
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs of the step
  // ---------------------------------------------------------------------------
  a_frame_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step |-> (i_clean & i_corr) == 2'b00 && (i_clean & i_dbe) == 2'b00 &&
      (i_corr & i_dbe) == 2'b00)
  else $error("ctc_timing_fsel: frame in two classes, clean %b corr %b dbe %b",
              $sampled(i_clean), $sampled(i_corr), $sampled(i_dbe));

  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> i_limit != 8'd0)
  else $error("ctc_timing_fsel: FAILOVER_LIMIT 0 in force");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> !$isunknown(
      {
        o_used,
        o_used_corr,
        o_none_dbe,
        o_subst,
        o_mismatch,
        o_change,
        o_active,
        o_up,
        o_trusted,
        o_offset
      }
  ))
  else $error("ctc_timing_fsel: unknown output in a step");

  a_known_used :
  assert property (@(posedge clk) disable iff (!rst_n) i_step && o_used |-> !$isunknown(
      {o_used_b, o_data}
  ))
  else $error("ctc_timing_fsel: unknown used input or data");

  // ---------------------------------------------------------------------------
  // State in force
  // ---------------------------------------------------------------------------
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && !step_seen |-> !o_active && o_up == 2'b11 && !o_trusted && !o_offset)
  else $error("ctc_timing_fsel: after reset active %0d up %b trusted %0d offset %0d",
              $sampled(o_active), $sampled(o_up), $sampled(o_trusted), $sampled(o_offset));

  a_active :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_active == active_ref)
  else $error("ctc_timing_fsel: active input %0d where %0d is in force",
              $sampled(o_active), $sampled(active_ref));

  a_up :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_up == up_ref)
  else $error("ctc_timing_fsel: up %b where %b is in force (clean runs %0d %0d, bad runs %0d %0d)",
              $sampled(o_up), $sampled(up_ref), $sampled(clean_run_ref[0]),
              $sampled(clean_run_ref[1]), $sampled(bad_run_ref[0]), $sampled(bad_run_ref[1]));

  a_trusted :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_trusted == trusted_ref)
  else $error("ctc_timing_fsel: trusted %0d where %0d is in force",
              $sampled(o_trusted), $sampled(trusted_ref));

  a_offset :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_offset == offset_ref)
  else $error("ctc_timing_fsel: offset %0d where %0d is in force",
              $sampled(o_offset), $sampled(offset_ref));

  // ---------------------------------------------------------------------------
  // Used frame and events
  // ---------------------------------------------------------------------------
  a_used :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_used == used_exp)
  else $error("ctc_timing_fsel: used %0d where the choice gives %0d",
              $sampled(o_used), $sampled(used_exp));

  a_used_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && used_exp |-> o_used_b == used_b_exp)
  else $error("ctc_timing_fsel: frame of input %0d used where input %0d comes first",
              $sampled(o_used_b), $sampled(used_b_exp));

  a_used_corr :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step |-> o_used_corr == (used_exp && used_corr_exp))
  else $error("ctc_timing_fsel: corrected flag %0d where %0d",
              $sampled(o_used_corr), $sampled(used_exp && used_corr_exp));

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n) i_step && used_exp |-> o_data == data_exp)
  else $error("ctc_timing_fsel: used data %03h where %03h", $sampled(o_data), $sampled(data_exp));

  a_subst :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_subst == subst_exp)
  else $error("ctc_timing_fsel: substitution %0d where %0d",
              $sampled(o_subst), $sampled(subst_exp));

  a_none_dbe :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_none_dbe == none_dbe_exp)
  else $error("ctc_timing_fsel: no-frame double error %0d where %0d",
              $sampled(o_none_dbe), $sampled(none_dbe_exp));

  a_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_mismatch == mismatch_exp)
  else $error("ctc_timing_fsel: mismatch %0d where %0d",
              $sampled(o_mismatch), $sampled(mismatch_exp));

  a_change :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_change == change_exp)
  else $error("ctc_timing_fsel: change %0d where %0d (commit %0d, up next %b, offset next %0d)",
              $sampled(o_change), $sampled(change_exp), $sampled(commit), $sampled(up_next),
              $sampled(offset_next));

  // ---------------------------------------------------------------------------
  // Invariants at the ports
  // ---------------------------------------------------------------------------
  // These use the unit's own state outputs, as the proofs do
  a_one_usable_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && o_used |-> usable[o_used_b] && o_data == used_input_data &&
      (o_used_corr ? i_corr[o_used_b] : i_clean[o_used_b]))
  else $error("ctc_timing_fsel: used frame of input %0d is not its usable frame",
              $sampled(o_used_b));

  a_usable_is_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && (usable[o_active] || (usable[!o_active] && o_up[!o_active] && o_trusted))
      |-> o_used)
  else $error("ctc_timing_fsel: no used frame with a usable frame on hand");

  a_active_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && step_seen && o_active != active_last |->
      (commit_last && o_active == primary_last && o_up[primary_last]) ||
      (!commit_last && enable_last && !o_up[active_last] && o_up[o_active] && !o_offset))
  else $error("ctc_timing_fsel: active input moved to %0d by no rule", $sampled(o_active));

  a_change_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_step && step_seen |-> change_last == (o_active != active_last))
  else $error("ctc_timing_fsel: change flag %0d of the previous step, active %0d after %0d",
              $sampled(change_last), $sampled(o_active), $sampled(active_last));

endmodule

bind ctc_timing_fsel ctc_timing_fsel_sva u_ctc_timing_fsel_sva (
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
