// =============================================================================
// ctc_timing_fsel.v : redundant frame choice, link health and active input
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_fsel (
    input wire clk,
    input wire rst_n,

    // Checked frames of both inputs, A at index 0
    input wire        i_step,
    input wire [ 1:0] i_clean,
    input wire [ 1:0] i_corr,
    input wire [ 1:0] i_dbe,
    input wire [21:0] i_data,

    // Settings in force in the step
    input wire       i_failover_en,
    input wire       i_primary,
    input wire [7:0] i_limit,

    // Used frame and events of the step
    output wire        o_used,
    output wire        o_used_b,
    output wire        o_used_corr,
    output wire [10:0] o_data,
    output wire        o_none_dbe,
    output wire        o_subst,
    output wire        o_mismatch,
    output wire        o_change,

    // State in force
    output wire       o_active,
    output wire [1:0] o_up,
    output wire       o_trusted,
    output wire       o_offset
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam DATA_W = `CTC_FC_DATA_W;
  localparam RUN_W = `CTC_RUN_W;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg               active_reg;
  reg  [       1:0] up_reg;
  reg  [ RUN_W-1:0] clean_run_reg    [0:1];
  reg  [ RUN_W-1:0] bad_run_reg      [0:1];
  reg               trusted_reg;
  reg               offset_reg;
  reg  [       1:0] prev_valid_reg;
  reg  [DATA_W-1:0] prev_data_reg    [0:1];
  reg               primary_seen_reg;
  reg               enable_seen_reg;

  // ---------------------------------------------------------------------------
  // Frame classes
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] data_a;
  wire [DATA_W-1:0] data_b;
  wire [       1:0] usable;
  wire [       1:0] command;

  assign data_a  = i_data[DATA_W-1:0];
  assign data_b  = i_data[2*DATA_W-1:DATA_W];
  assign usable  = i_clean | i_corr;
  assign command = usable & {data_b != {DATA_W{1'b0}}, data_a != {DATA_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Frame choice
  // ---------------------------------------------------------------------------
  wire standby;
  wire standby_ok;
  wire pick_clean_active;
  wire pick_clean_standby;
  wire pick_corr_active;
  wire pick_corr_standby;

  assign standby            = !active_reg;
  assign standby_ok         = up_reg[standby] & trusted_reg;
  assign pick_clean_active  = i_clean[active_reg];
  assign pick_clean_standby = !pick_clean_active & standby_ok & i_clean[standby];
  assign pick_corr_active   = !pick_clean_active & !pick_clean_standby & i_corr[active_reg];
  assign pick_corr_standby  = !pick_clean_active & !pick_clean_standby & !pick_corr_active &
                              standby_ok & i_corr[standby];

  assign o_subst     = pick_clean_standby | pick_corr_standby;
  assign o_used      = pick_clean_active | pick_corr_active | o_subst;
  assign o_used_b    = o_subst ? standby : active_reg;
  assign o_used_corr = pick_corr_active | pick_corr_standby;
  assign o_data      = o_used_b ? data_b : data_a;
  assign o_none_dbe  = !o_used & (i_dbe != 2'b00);

  // ---------------------------------------------------------------------------
  // Agreement and trust
  // ---------------------------------------------------------------------------
  wire same_data;
  wire offset_seen;
  wire agreement;
  wire offset_next;

  assign same_data   = (data_a == data_b);
  assign o_mismatch  = (usable == 2'b11) & !same_data;
  assign offset_seen = (command[0] & prev_valid_reg[1] & (data_a == prev_data_reg[1])) |
                       (command[1] & prev_valid_reg[0] & (data_b == prev_data_reg[0]));
  assign agreement   = (i_clean == 2'b11) & same_data & command[0] & (prev_valid_reg == 2'b11) &
                       (prev_data_reg[0] != data_a) & (prev_data_reg[1] != data_a);
  assign offset_next = o_mismatch ? (offset_reg | offset_seen) : (offset_reg & !agreement);

  always @(posedge clk) begin
    if (!rst_n) begin
      trusted_reg      <= 1'b0;
      offset_reg       <= 1'b0;
      prev_valid_reg   <= 2'b00;
      prev_data_reg[0] <= {DATA_W{1'b0}};
      prev_data_reg[1] <= {DATA_W{1'b0}};
    end else if (i_step) begin
      if (o_mismatch) trusted_reg <= 1'b0;
      else if (agreement) trusted_reg <= 1'b1;
      offset_reg       <= offset_next;
      prev_valid_reg   <= usable;
      prev_data_reg[0] <= data_a;
      prev_data_reg[1] <= data_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Health runs
  // ---------------------------------------------------------------------------
  wire [RUN_W-1:0] clean_run_next[0:1];
  wire [RUN_W-1:0] bad_run_next  [0:1];
  wire [      1:0] up_next;

  genvar input_index;
  generate
    for (input_index = 0; input_index < 2; input_index = input_index + 1) begin : g_health
      wire [RUN_W-1:0] clean_run;
      wire [RUN_W-1:0] bad_run;

      assign clean_run = clean_run_reg[input_index];
      assign bad_run   = bad_run_reg[input_index];

      assign clean_run_next[input_index] = !i_clean[input_index] ? {RUN_W{1'b0}} :
                                           (clean_run == RUN_MAX) ? RUN_MAX : clean_run + 1'b1;
      assign bad_run_next[input_index]   = i_clean[input_index] ? {RUN_W{1'b0}} :
                                           (bad_run == RUN_MAX) ? RUN_MAX : bad_run + 1'b1;

      assign up_next[input_index] =
          i_clean[input_index] ? (up_reg[input_index] | (clean_run_next[input_index] >= i_limit)) :
                                 (up_reg[input_index] & (bad_run_next[input_index] < i_limit));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Active input
  // ---------------------------------------------------------------------------
  // The previous step's settings reset to the registers' reset values, so the
  // first step after reset sees no commit. A switch reads OFFSET as updated
  // by this step, so the crossing that first shows the inputs one apart
  // already blocks it.
  wire commit;
  wire switch_ok;
  wire active_next;

  assign commit      = (i_primary != primary_seen_reg) | (enable_seen_reg & !i_failover_en);
  assign switch_ok   = i_failover_en & !up_next[active_reg] & up_next[standby] & !offset_next;
  assign active_next = commit ? (up_next[i_primary] ? i_primary : active_reg) :
                       switch_ok ? standby : active_reg;
  assign o_change    = (active_next != active_reg);

  // Runs restart on both inputs at every change of the active input
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= `CTC_RST_FCMD_PRIMARY;
      up_reg           <= 2'b11;
      clean_run_reg[0] <= {RUN_W{1'b0}};
      clean_run_reg[1] <= {RUN_W{1'b0}};
      bad_run_reg[0]   <= {RUN_W{1'b0}};
      bad_run_reg[1]   <= {RUN_W{1'b0}};
      primary_seen_reg <= `CTC_RST_FCMD_PRIMARY;
      enable_seen_reg  <= `CTC_RST_FAILOVER_EN;
    end else if (i_step) begin
      active_reg       <= active_next;
      up_reg           <= up_next;
      clean_run_reg[0] <= o_change ? {RUN_W{1'b0}} : clean_run_next[0];
      clean_run_reg[1] <= o_change ? {RUN_W{1'b0}} : clean_run_next[1];
      bad_run_reg[0]   <= o_change ? {RUN_W{1'b0}} : bad_run_next[0];
      bad_run_reg[1]   <= o_change ? {RUN_W{1'b0}} : bad_run_next[1];
      primary_seen_reg <= i_primary;
      enable_seen_reg  <= i_failover_en;
    end
  end

  assign o_active  = active_reg;
  assign o_up      = up_reg;
  assign o_trusted = trusted_reg;
  assign o_offset  = offset_reg;

endmodule
