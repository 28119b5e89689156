// =============================================================================
// ctc_timing_fcdec.v : redundant fast-command decode and write assembly
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_fcdec (
    input wire clk,
    input wire rst_n,

    // Frame slot, one per crossing, on both inputs
    input wire                    i_slot,
    input wire                    s_fcmd_valid,
    input wire [`CTC_FRAME_W-1:0] s_fcmd_frame,
    input wire                    s_fcmd_b_valid,
    input wire [`CTC_FRAME_W-1:0] s_fcmd_b_frame,
    input wire [ `CTC_XING_W-1:0] i_xing,

    // Failover settings
    input wire       i_failover_en,
    input wire       i_fcmd_primary,
    input wire [7:0] i_failover_limit,

    // Decoded slot
    output wire                   o_step,
    output wire [`CTC_XING_W-1:0] o_step_xing,
    output wire                   o_l1a,
    output wire                   o_bcr,
    output wire                   o_ecr,
    output wire                   o_tp,
    output wire                   o_cal,
    output wire                   o_sbe,
    output wire                   o_dbe,
    output wire                   o_write_err,
    output wire                   o_no_frame,

    // Regional readout request
    output wire                      o_r3,
    output wire [`CTC_R3_MASK_W-1:0] o_r3_mask,
    output wire                      o_r3_mask_err,

    // Input events and failover state of the step
    output wire [1:0] o_in_miss,
    output wire [1:0] o_in_sbe,
    output wire [1:0] o_in_dbe,
    output wire       o_subst,
    output wire       o_mismatch,
    output wire       o_switch,
    output wire       o_active,
    output wire [1:0] o_up,
    output wire       o_trusted,
    output wire       o_offset,

    // Completed addressed write
    output reg                   m_wr_valid,
    output reg [`CTC_REG_AW-1:0] m_wr_addr,
    output reg [`CTC_REG_DW-1:0] m_wr_data
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam DATA_W = `CTC_FC_DATA_W;
  localparam NIBBLE_W = `CTC_FC_NIBBLE_W;
  localparam WR_FRAMES = `CTC_WR_FRAMES;
  localparam WR_COUNT_W = 3;
  localparam SHIFT_W = (WR_FRAMES - 1) * NIBBLE_W;

  // ---------------------------------------------------------------------------
  // Step timing
  // ---------------------------------------------------------------------------
  reg                   slot1_reg;
  reg                   slot2_reg;
  reg [`CTC_XING_W-1:0] xing2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot1_reg <= 1'b0;
      slot2_reg <= 1'b0;
      xing2_reg <= {`CTC_XING_W{1'b0}};
    end else begin
      slot1_reg <= i_slot;
      slot2_reg <= slot1_reg;
      if (slot1_reg) xing2_reg <= i_xing;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame check per input
  // ---------------------------------------------------------------------------
  wire [         1:0] clean;
  wire [         1:0] corr;
  wire [         1:0] dbe;
  wire [         1:0] miss;
  wire [2*DATA_W-1:0] checked;

  ctc_timing_fcheck u_check_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_slot (i_slot),
      .i_check(slot1_reg),
      .s_valid(s_fcmd_valid),
      .s_frame(s_fcmd_frame),
      .o_clean(clean[0]),
      .o_corr (corr[0]),
      .o_dbe  (dbe[0]),
      .o_miss (miss[0]),
      .o_data (checked[0+:DATA_W])
  );

  ctc_timing_fcheck u_check_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_slot (i_slot),
      .i_check(slot1_reg),
      .s_valid(s_fcmd_b_valid),
      .s_frame(s_fcmd_b_frame),
      .o_clean(clean[1]),
      .o_corr (corr[1]),
      .o_dbe  (dbe[1]),
      .o_miss (miss[1]),
      .o_data (checked[DATA_W+:DATA_W])
  );

  // ---------------------------------------------------------------------------
  // Frame choice
  // ---------------------------------------------------------------------------
  wire              used;
  wire              used_corr;
  wire [DATA_W-1:0] data;

  /* verilator lint_off PINCONNECTEMPTY */
  ctc_timing_fsel u_fsel (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_step       (slot2_reg),
      .i_clean      (clean),
      .i_corr       (corr),
      .i_dbe        (dbe),
      .i_data       (checked),
      .i_failover_en(i_failover_en),
      .i_primary    (i_fcmd_primary),
      .i_limit      (i_failover_limit),
      .o_used       (used),
      .o_used_b     (),
      .o_used_corr  (used_corr),
      .o_data       (data),
      .o_none_dbe   (o_dbe),
      .o_subst      (o_subst),
      .o_mismatch   (o_mismatch),
      .o_change     (o_switch),
      .o_active     (o_active),
      .o_up         (o_up),
      .o_trusted    (o_trusted),
      .o_offset     (o_offset)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The checker classes are high in the step cycle only, so the commands
  // need no further gating by the step.
  assign o_step      = slot2_reg;
  assign o_step_xing = xing2_reg;
  assign o_l1a       = used & data[`CTC_FC_L1A];
  assign o_bcr       = used & data[`CTC_FC_BCR];
  assign o_ecr       = used & data[`CTC_FC_ECR];
  assign o_tp        = used & data[`CTC_FC_TP];
  assign o_cal       = used & data[`CTC_FC_CAL];
  assign o_sbe       = used_corr;
  assign o_in_miss   = miss;
  assign o_in_sbe    = corr;
  assign o_in_dbe    = dbe;
  assign o_no_frame  = slot2_reg & !used;

  // ---------------------------------------------------------------------------
  // Regional readout request
  // ---------------------------------------------------------------------------
  wire [NIBBLE_W-1:0] nibble;
  wire                r3_frame;
  wire                r3_accept;

  assign nibble        = data[`CTC_FC_NIBBLE_LSB+:NIBBLE_W];
  assign r3_frame      = used & data[`CTC_FC_WR_FIRST] & !data[`CTC_FC_WR_VALID];
  assign r3_accept     = r3_frame & (nibble != {NIBBLE_W{1'b0}});
  assign o_r3          = r3_accept;
  assign o_r3_mask     = nibble;
  assign o_r3_mask_err = r3_frame & !r3_accept;

  // ---------------------------------------------------------------------------
  // Addressed write assembly
  // ---------------------------------------------------------------------------
  // The used frames form one stream whichever input gave them. A crossing
  // without a used frame carries no nibble, so it breaks a sequence like a
  // frame without WR_VALID. An accepted R3 holds the sequence where it is,
  // while an R3 with mask 0 breaks it like any other frame without WR_VALID.
  reg                   wr_active_reg;
  reg  [WR_COUNT_W-1:0] wr_count_reg;
  reg  [   SHIFT_W-1:0] wr_shift_reg;

  wire                  wr_frame;
  wire                  wr_first;
  wire                  wr_next;
  wire                  wr_last;
  wire                  wr_break;
  wire                  wr_stray;

  assign wr_frame = used & data[`CTC_FC_WR_VALID];
  assign wr_first = wr_frame & data[`CTC_FC_WR_FIRST];
  assign wr_next = wr_frame & !data[`CTC_FC_WR_FIRST];
  assign wr_last = wr_active_reg & wr_next & (wr_count_reg == WR_FRAMES[WR_COUNT_W-1:0] - 1'b1);
  assign wr_break = slot2_reg & wr_active_reg & !wr_next & !r3_accept;
  assign wr_stray = !wr_active_reg & wr_next;

  assign o_write_err = wr_break | wr_stray;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active_reg <= 1'b0;
      wr_count_reg  <= {WR_COUNT_W{1'b0}};
      wr_shift_reg  <= {SHIFT_W{1'b0}};
    end else if (slot2_reg) begin
      if (wr_first) begin
        wr_active_reg <= 1'b1;
        wr_count_reg  <= {{(WR_COUNT_W - 1) {1'b0}}, 1'b1};
        wr_shift_reg  <= {{(SHIFT_W - NIBBLE_W) {1'b0}}, nibble};
      end else if (wr_active_reg && wr_next) begin
        wr_active_reg <= !wr_last;
        wr_count_reg  <= wr_count_reg + 1'b1;
        wr_shift_reg  <= {wr_shift_reg[SHIFT_W-NIBBLE_W-1:0], nibble};
      end else if (!r3_accept) begin
        wr_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_wr_valid <= 1'b0;
      m_wr_addr  <= {`CTC_REG_AW{1'b0}};
      m_wr_data  <= {`CTC_REG_DW{1'b0}};
    end else begin
      m_wr_valid <= wr_last;
      if (wr_last) begin
        m_wr_addr <= wr_shift_reg[SHIFT_W-1-:`CTC_REG_AW];
        m_wr_data <= {wr_shift_reg[SHIFT_W-`CTC_REG_AW-1:0], nibble};
      end
    end
  end

endmodule
