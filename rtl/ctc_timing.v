// =============================================================================
// ctc_timing.v : fast-command decoder and timing generator
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing (
    input wire clk,
    input wire rst_n,

    // Strobe and fast commands
    input wire                    i_bc_strobe,
    input wire                    s_fcmd_valid,
    input wire [`CTC_FRAME_W-1:0] s_fcmd_frame,
    input wire                    s_fcmd_b_valid,
    input wire [`CTC_FRAME_W-1:0] s_fcmd_b_frame,

    // Active configuration
    input wire [            3:0] i_l1a_delay,
    input wire [            3:0] i_skew_a,
    input wire [            3:0] i_skew_b,
    input wire [            3:0] i_skew_sel,
    input wire [ `CTC_LAT_W-1:0] i_l1_latency,
    input wire [            2:0] i_win_len,
    input wire [            2:0] i_win_pre,
    input wire [`CTC_L1ID_W-1:0] i_ecr_reset,
    input wire                   i_stream_en,
    input wire                   i_failover_en,
    input wire                   i_fcmd_primary,
    input wire [            7:0] i_failover_limit,
    input wire [ `CTC_LAT_W-1:0] i_r3_latency,

    // Time base
    output wire                    o_run,
    output wire [`CTC_PHASE_W-1:0] o_phase,
    output wire [ `CTC_XING_W-1:0] o_xing,
    output wire [ `CTC_BCID_W-1:0] o_bcid,
    output wire                    o_orbit,
    output reg                     o_strobe_err,

    // BCID history
    // Only the low bits of the crossing index address the ring.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CTC_XING_W-1:0] i_hist_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`CTC_BCID_W-1:0] o_hist_bcid,

    // Level-1 accepts and test pulses
    output reg                   m_l1a_valid,
    output reg [`CTC_L1ID_W-1:0] m_l1a_l1id,
    output reg [`CTC_XING_W-1:0] m_l1a_trig,
    output reg [`CTC_XING_W-1:0] m_l1a_first,
    output reg [            2:0] m_l1a_len,
    output reg                   o_tp,
    output reg                   o_cal,

    // Regional readout requests
    output reg                      m_r3_valid,
    output reg  [   `CTC_XING_W-1:0] m_r3_trig,
    output reg  [`CTC_R3_MASK_W-1:0] m_r3_mask,
    output reg  [ `CTC_R3_NUM_W-1:0] m_r3_num,
    output reg                       m_r3_floss,

    // Stream requests
    output wire                        m_str_valid,
    output wire [     `CTC_XING_W-1:0] m_str_first,
    output wire [`CTC_FRAME_LEN_W-1:0] m_str_len,
    output wire [     `CTC_BCID_W-1:0] m_str_bcid,
    output wire [`CTC_FRAME_NUM_W-1:0] m_str_num,

    // Addressed writes
    output wire                   m_wr_valid,
    output wire [`CTC_REG_AW-1:0] m_wr_addr,
    output wire [`CTC_REG_DW-1:0] m_wr_data,

    // Status registers
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output reg                    o_reg_ack,
    output reg  [`CTC_REG_DW-1:0] o_reg_rdata
);

  // ---------------------------------------------------------------------------
  // Sizes and codes
  // ---------------------------------------------------------------------------
  localparam PHASE_W = `CTC_PHASE_W;
  localparam XING_W = `CTC_XING_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam DELAY_W = 4;
  localparam WIN_W = `CTC_WIN_LEN_W;
  localparam CNT_W = `CTC_REG_DW;
  localparam HIST_DEPTH = `CTC_BCID_HIST_DEPTH;
  localparam HIST_ADDR_W = 5;
  localparam NUM_W = `CTC_FRAME_NUM_W;
  localparam MASK_W = `CTC_R3_MASK_W;
  localparam R3_NUM_W = `CTC_R3_NUM_W;
  localparam R3_PAYLOAD_W = 1 + MASK_W + XING_W;

  localparam [PHASE_W-1:0] PHASE_LAST = `CTC_PHASES - 1;
  localparam [BCID_W-1:0] BCID_BEFORE_LAST = `CTC_BCID_LAST - 1;
  localparam [`CTC_REG_AW-1:0] REG_BASE = `CTC_A_TIMING_STATUS;
  localparam [`CTC_REG_AW-1:0] FAILOVER_BASE = `CTC_A_FAILOVER_STATUS;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Release queue types, in the order they act within one crossing
  localparam TYPES = 5;
  localparam TYPE_BCR = 0;
  localparam TYPE_ECR = 1;
  localparam TYPE_L1A = 2;
  localparam TYPE_TP = 3;
  localparam TYPE_CAL = 4;
  localparam PAYLOAD_W = WIN_W + 2 * XING_W;

  // SKEW_SEL bits
  localparam SEL_BCR = 0;
  localparam SEL_ECR = 1;
  localparam SEL_TP = 2;
  localparam SEL_CAL = 3;

  // Status register offsets from TIMING_STATUS
  localparam [3:0] REG_STATUS = 4'h0;
  localparam [3:0] REG_SBE_CNT = 4'h1;
  localparam [3:0] REG_DBE_CNT = 4'h2;
  localparam [3:0] REG_WRITE_ERR_CNT = 4'h3;
  localparam [3:0] REG_ORBIT_ERR_CNT = 4'h4;
  localparam [3:0] REG_STROBE_ERR_CNT = 4'h5;
  localparam [3:0] REG_BCID = 4'h6;
  localparam [3:0] REG_EVCNT_LO = 4'h7;
  localparam [3:0] REG_EVCNT_HI = 4'h8;
  localparam [3:0] REG_XING = 4'h9;
  localparam [3:0] REG_FRAME_NUM_LO = 4'hA;
  localparam [3:0] REG_FRAME_NUM_HI = 4'hB;
  localparam [3:0] REG_R3_NUM_LO = 4'hC;
  localparam [3:0] REG_R3_NUM_HI = 4'hD;
  localparam [3:0] REG_R3_MASK_ERR_CNT = 4'hE;

  // Failover register offsets from FAILOVER_STATUS
  localparam [3:0] REG_FAILOVER_STATUS = 4'h0;
  localparam [3:0] REG_A_MISS_CNT = 4'h1;
  localparam [3:0] REG_A_SBE_CNT = 4'h2;
  localparam [3:0] REG_A_DBE_CNT = 4'h3;
  localparam [3:0] REG_B_MISS_CNT = 4'h4;
  localparam [3:0] REG_B_SBE_CNT = 4'h5;
  localparam [3:0] REG_B_DBE_CNT = 4'h6;
  localparam [3:0] REG_SWITCH_CNT = 4'h7;
  localparam [3:0] REG_SUBST_CNT = 4'h8;
  localparam [3:0] REG_MISMATCH_CNT = 4'h9;

  // Saturating counter step, applied after a clear in the same cycle
  function [CNT_W-1:0] count_next;
    input [CNT_W-1:0] value;
    input clear;
    input increment;
    reg [CNT_W-1:0] base;
    begin
      base       = clear ? {CNT_W{1'b0}} : value;
      count_next = (increment && base != CNT_MAX) ? base + 1'b1 : base;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phase counter
  // ---------------------------------------------------------------------------
  // The registers describe the previous port cycle, the one whose samples sit
  // in the edge unit's input register.
  reg                run_reg;
  reg  [PHASE_W-1:0] phase_reg;
  reg  [ XING_W-1:0] xing_reg;
  reg  [ BCID_W-1:0] bcid_reg;
  reg                orbit_reg;
  reg                bcr_pending_reg;
  reg                bc_locked_reg;

  wire               phase_last;
  wire               slot;
  wire               strobe_error;
  wire [ BCID_W-1:0] bcid_next;

  assign phase_last = (phase_reg == PHASE_LAST);
  assign slot = run_reg ? (i_bc_strobe | phase_last) : i_bc_strobe;
  assign strobe_error = run_reg & (i_bc_strobe ^ phase_last);

  assign bcid_next = (!run_reg || bcr_pending_reg || bcid_reg == `CTC_BCID_LAST) ?
                     {BCID_W{1'b0}} : bcid_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
      xing_reg  <= {XING_W{1'b0}};
      bcid_reg  <= {BCID_W{1'b0}};
      orbit_reg <= 1'b0;
    end else begin
      orbit_reg <= slot && (bcid_next == {BCID_W{1'b0}});
      if (slot) begin
        run_reg   <= 1'b1;
        phase_reg <= {PHASE_W{1'b0}};
        xing_reg  <= run_reg ? xing_reg + 1'b1 : {XING_W{1'b0}};
        bcid_reg  <= bcid_next;
      end else if (run_reg) begin
        phase_reg <= phase_reg + 1'b1;
      end
    end
  end

  // Flags the irregular strobe in the cycle the registers show its phase 0
  always @(posedge clk) begin
    if (!rst_n) begin
      o_strobe_err <= 1'b0;
    end else begin
      o_strobe_err <= strobe_error;
    end
  end

  assign o_run   = run_reg;
  assign o_phase = phase_reg;
  assign o_xing  = xing_reg;
  assign o_bcid  = bcid_reg;
  assign o_orbit = orbit_reg;

  // ---------------------------------------------------------------------------
  // BCID history ring
  // ---------------------------------------------------------------------------
  reg  [     BCID_W-1:0] hist_mem   [0:HIST_DEPTH-1];
  wire [HIST_ADDR_W-1:0] hist_waddr;

  assign hist_waddr = run_reg ? xing_reg[HIST_ADDR_W-1:0] + 1'b1 : {HIST_ADDR_W{1'b0}};

  integer hist_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (hist_index = 0; hist_index < HIST_DEPTH; hist_index = hist_index + 1) begin
        hist_mem[hist_index] <= {BCID_W{1'b0}};
      end
    end else if (slot) begin
      hist_mem[hist_waddr] <= bcid_next;
    end
  end

  assign o_hist_bcid = hist_mem[i_hist_xing[HIST_ADDR_W-1:0]];

  // ---------------------------------------------------------------------------
  // Frame check and decode
  // ---------------------------------------------------------------------------
  wire              step;
  wire [XING_W-1:0] step_xing;
  wire              cmd_l1a;
  wire              cmd_bcr;
  wire              cmd_ecr;
  wire              cmd_tp;
  wire              cmd_cal;
  wire              frame_sbe;
  wire              frame_dbe;
  wire              write_err;
  wire              no_frame;
  wire              cmd_r3;
  wire [MASK_W-1:0] r3_mask;
  wire              r3_mask_err;
  wire [       1:0] in_miss;
  wire [       1:0] in_sbe;
  wire [       1:0] in_dbe;
  wire              subst;
  wire              mismatch;
  wire              switch_active;
  wire              active;
  wire [       1:0] up;
  wire              trusted;
  wire              offset;

  ctc_timing_fcdec u_fcdec (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_slot          (slot),
      .s_fcmd_valid    (s_fcmd_valid),
      .s_fcmd_frame    (s_fcmd_frame),
      .s_fcmd_b_valid  (s_fcmd_b_valid),
      .s_fcmd_b_frame  (s_fcmd_b_frame),
      .i_xing          (xing_reg),
      .i_failover_en   (i_failover_en),
      .i_fcmd_primary  (i_fcmd_primary),
      .i_failover_limit(i_failover_limit),
      .o_step          (step),
      .o_step_xing     (step_xing),
      .o_l1a           (cmd_l1a),
      .o_bcr           (cmd_bcr),
      .o_ecr           (cmd_ecr),
      .o_tp            (cmd_tp),
      .o_cal           (cmd_cal),
      .o_sbe           (frame_sbe),
      .o_dbe           (frame_dbe),
      .o_write_err     (write_err),
      .o_no_frame      (no_frame),
      .o_r3            (cmd_r3),
      .o_r3_mask       (r3_mask),
      .o_r3_mask_err   (r3_mask_err),
      .o_in_miss       (in_miss),
      .o_in_sbe        (in_sbe),
      .o_in_dbe        (in_dbe),
      .o_subst         (subst),
      .o_mismatch      (mismatch),
      .o_switch        (switch_active),
      .o_active        (active),
      .o_up            (up),
      .o_trusted       (trusted),
      .o_offset        (offset),
      .m_wr_valid      (m_wr_valid),
      .m_wr_addr       (m_wr_addr),
      .m_wr_data       (m_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Stamps
  // ---------------------------------------------------------------------------
  // The step runs in phase 2 of the decode crossing, after the configuration
  // switch of a commit boundary, so a frame decoded in B sees the new values.
  wire [        TYPES-1:0] push;
  wire [TYPES*DELAY_W-1:0] delay;
  wire [       XING_W-1:0] trig_xing;
  wire [       XING_W-1:0] first_xing;
  wire [    PAYLOAD_W-1:0] l1a_payload;

  assign push[TYPE_BCR] = cmd_bcr;
  assign push[TYPE_ECR] = cmd_ecr;
  assign push[TYPE_L1A] = cmd_l1a;
  assign push[TYPE_TP] = cmd_tp;
  assign push[TYPE_CAL] = cmd_cal;

  assign delay[TYPE_BCR*DELAY_W+:DELAY_W] = i_skew_sel[SEL_BCR] ? i_skew_b : i_skew_a;
  assign delay[TYPE_ECR*DELAY_W+:DELAY_W] = i_skew_sel[SEL_ECR] ? i_skew_b : i_skew_a;
  assign delay[TYPE_L1A*DELAY_W+:DELAY_W] = i_l1a_delay;
  assign delay[TYPE_TP*DELAY_W+:DELAY_W] = i_skew_sel[SEL_TP] ? i_skew_b : i_skew_a;
  assign delay[TYPE_CAL*DELAY_W+:DELAY_W] = i_skew_sel[SEL_CAL] ? i_skew_b : i_skew_a;

  assign trig_xing   = step_xing + {{(XING_W - DELAY_W) {1'b0}}, i_l1a_delay} -
                       {{(XING_W - `CTC_LAT_W) {1'b0}}, i_l1_latency};
  assign first_xing  = step_xing + {{(XING_W - DELAY_W) {1'b0}}, i_l1a_delay} -
                       {{(XING_W - `CTC_LAT_W) {1'b0}}, i_l1_latency} -
                       {{(XING_W - WIN_W) {1'b0}}, i_win_pre};
  assign l1a_payload = {i_win_len, first_xing, trig_xing};

  // ---------------------------------------------------------------------------
  // Release queues
  // ---------------------------------------------------------------------------
  wire [    TYPES-1:0] release_now;
  wire [PAYLOAD_W-1:0] release_payload;

  ctc_timing_relq #(
      .TYPES       (TYPES),
      .DELAY_W     (DELAY_W),
      .PAYLOAD_TYPE(TYPE_L1A),
      .PAYLOAD_W   (PAYLOAD_W)
  ) u_relq (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_step   (step),
      .i_xing   (step_xing[DELAY_W-1:0]),
      .i_push   (push),
      .i_delay  (delay),
      .i_payload(l1a_payload),
      .o_release(release_now),
      .o_payload(release_payload)
  );

  // ---------------------------------------------------------------------------
  // Release actions
  // ---------------------------------------------------------------------------
  // BCR, ECR, L1A, TP, CAL all act in one cycle. The ECR reloads the counter
  // ahead of the L1A, so an L1A released with it takes ECR_RESET. Both
  // increments are formed ahead of the releases, which only select one, to
  // keep the 24-bit carry off the step's path.
  reg  [L1ID_W-1:0] evcnt_reg;
  wire [L1ID_W-1:0] evcnt_plus_one;
  wire [L1ID_W-1:0] ecr_reset_plus_one;
  wire [L1ID_W-1:0] l1id_now;
  wire [L1ID_W-1:0] evcnt_next;
  wire              bcid_last_now;
  wire              bcid_last_next;
  wire              crossing_last;
  wire              orbit_error;

  assign evcnt_plus_one     = evcnt_reg + 1'b1;
  assign ecr_reset_plus_one = i_ecr_reset + 1'b1;
  assign l1id_now           = release_now[TYPE_ECR] ? i_ecr_reset : evcnt_reg;
  assign evcnt_next         = !release_now[TYPE_L1A] ? l1id_now :
                              release_now[TYPE_ECR] ? ecr_reset_plus_one : evcnt_plus_one;

  // The orbit check takes the crossing in progress in the step, which comes
  // before the one the BCR makes 0. A step in a slot cycle belongs to the
  // crossing the slot starts, not yet in bcid_reg, so its 3563 is decoded
  // from bcid_reg and the pending BCR rather than from the increment.
  assign bcid_last_now  = (bcid_reg == `CTC_BCID_LAST);
  assign bcid_last_next = run_reg & !bcr_pending_reg & (bcid_reg == BCID_BEFORE_LAST);
  assign crossing_last  = slot ? bcid_last_next : bcid_last_now;
  assign orbit_error    = release_now[TYPE_BCR] & bc_locked_reg & !crossing_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      evcnt_reg       <= {L1ID_W{1'b0}};
      bcr_pending_reg <= 1'b0;
      bc_locked_reg   <= 1'b0;
      m_l1a_valid     <= 1'b0;
      m_l1a_l1id      <= {L1ID_W{1'b0}};
      m_l1a_trig      <= {XING_W{1'b0}};
      m_l1a_first     <= {XING_W{1'b0}};
      m_l1a_len       <= {WIN_W{1'b0}};
      o_tp            <= 1'b0;
      o_cal           <= 1'b0;
    end else begin
      evcnt_reg   <= evcnt_next;
      m_l1a_valid <= release_now[TYPE_L1A];
      o_tp        <= release_now[TYPE_TP];
      o_cal       <= release_now[TYPE_CAL];
      if (release_now[TYPE_BCR]) begin
        bcr_pending_reg <= 1'b1;
        bc_locked_reg   <= 1'b1;
      end else if (slot) begin
        bcr_pending_reg <= 1'b0;
      end
      if (release_now[TYPE_L1A]) begin
        m_l1a_l1id  <= l1id_now;
        m_l1a_trig  <= release_payload[0+:XING_W];
        m_l1a_first <= release_payload[XING_W+:XING_W];
        m_l1a_len   <= release_payload[2*XING_W+:WIN_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Regional readout requests
  // ---------------------------------------------------------------------------
  // The R3 queue is a second instance, one type wide, stamped with the L1A
  // delay. Its release sits in the same step as the L1A's, so the register
  // stage below puts both pulses in the same port cycle.
  reg                     frame_loss_reg;
  reg  [    R3_NUM_W-1:0] r3_count_reg;
  wire [      XING_W-1:0] r3_trig_xing;
  wire [R3_PAYLOAD_W-1:0] r3_payload;
  wire                    r3_release;
  wire [R3_PAYLOAD_W-1:0] r3_release_payload;

  assign r3_trig_xing = step_xing + {{(XING_W - DELAY_W) {1'b0}}, i_l1a_delay} -
                        {{(XING_W - `CTC_LAT_W) {1'b0}}, i_r3_latency};
  assign r3_payload   = {frame_loss_reg, r3_mask, r3_trig_xing};

  ctc_timing_relq #(
      .TYPES       (1),
      .DELAY_W     (DELAY_W),
      .PAYLOAD_TYPE(0),
      .PAYLOAD_W   (R3_PAYLOAD_W)
  ) u_r3q (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_step   (step),
      .i_xing   (step_xing[DELAY_W-1:0]),
      .i_push   (cmd_r3),
      .i_delay  (i_l1a_delay),
      .i_payload(r3_payload),
      .o_release(r3_release),
      .o_payload(r3_release_payload)
  );

  // Frame loss since the previous accepted R3
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_loss_reg <= 1'b0;
    end else if (step) begin
      frame_loss_reg <= no_frame | (frame_loss_reg & !cmd_r3);
    end
  end

  // Release and numbering
  always @(posedge clk) begin
    if (!rst_n) begin
      r3_count_reg <= {R3_NUM_W{1'b0}};
      m_r3_valid   <= 1'b0;
      m_r3_trig    <= {XING_W{1'b0}};
      m_r3_mask    <= {MASK_W{1'b0}};
      m_r3_num     <= {R3_NUM_W{1'b0}};
      m_r3_floss   <= 1'b0;
    end else begin
      m_r3_valid <= r3_release;
      if (r3_release) begin
        r3_count_reg <= r3_count_reg + 1'b1;
        m_r3_num     <= r3_count_reg;
        m_r3_trig    <= r3_release_payload[0+:XING_W];
        m_r3_mask    <= r3_release_payload[XING_W+:MASK_W];
        m_r3_floss   <= r3_release_payload[XING_W+MASK_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream requests
  // ---------------------------------------------------------------------------
  // STREAM_EN is taken in the step, like L1A_DELAY, so a frame of the commit
  // boundary already sees the new value.
  wire [NUM_W-1:0] frame_num;

  ctc_timing_stream u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_run      (run_reg),
      .i_slot     (slot),
      .i_xing     (xing_reg),
      .i_bcid     (bcid_reg),
      .i_step     (step),
      .i_step_xing(step_xing),
      .i_stream_en(i_stream_en),
      .m_str_valid(m_str_valid),
      .m_str_first(m_str_first),
      .m_str_len  (m_str_len),
      .m_str_bcid (m_str_bcid),
      .m_str_num  (m_str_num),
      .o_frame_num(frame_num)
  );

  // ---------------------------------------------------------------------------
  // Error counters and sticky flags
  // ---------------------------------------------------------------------------
  reg [CNT_W-1:0] sbe_cnt_reg;
  reg [CNT_W-1:0] dbe_cnt_reg;
  reg [CNT_W-1:0] write_err_cnt_reg;
  reg [CNT_W-1:0] orbit_err_cnt_reg;
  reg [CNT_W-1:0] strobe_err_cnt_reg;
  reg [CNT_W-1:0] r3_mask_err_cnt_reg;
  reg             frame_dbe_flag_reg;
  reg             write_err_flag_reg;
  reg             orbit_err_flag_reg;
  reg             strobe_err_flag_reg;
  reg             r3_mask_err_flag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sbe_cnt_reg          <= {CNT_W{1'b0}};
      dbe_cnt_reg          <= {CNT_W{1'b0}};
      write_err_cnt_reg    <= {CNT_W{1'b0}};
      orbit_err_cnt_reg    <= {CNT_W{1'b0}};
      strobe_err_cnt_reg   <= {CNT_W{1'b0}};
      r3_mask_err_cnt_reg  <= {CNT_W{1'b0}};
      frame_dbe_flag_reg   <= 1'b0;
      write_err_flag_reg   <= 1'b0;
      orbit_err_flag_reg   <= 1'b0;
      strobe_err_flag_reg  <= 1'b0;
      r3_mask_err_flag_reg <= 1'b0;
    end else begin
      sbe_cnt_reg          <= count_next(sbe_cnt_reg, i_clear, frame_sbe);
      dbe_cnt_reg          <= count_next(dbe_cnt_reg, i_clear, frame_dbe);
      write_err_cnt_reg    <= count_next(write_err_cnt_reg, i_clear, write_err);
      orbit_err_cnt_reg    <= count_next(orbit_err_cnt_reg, i_clear, orbit_error);
      strobe_err_cnt_reg   <= count_next(strobe_err_cnt_reg, i_clear, strobe_error);
      r3_mask_err_cnt_reg  <= count_next(r3_mask_err_cnt_reg, i_clear, r3_mask_err);
      frame_dbe_flag_reg   <= (frame_dbe_flag_reg & !i_clear) | frame_dbe;
      write_err_flag_reg   <= (write_err_flag_reg & !i_clear) | write_err;
      orbit_err_flag_reg   <= (orbit_err_flag_reg & !i_clear) | orbit_error;
      strobe_err_flag_reg  <= (strobe_err_flag_reg & !i_clear) | strobe_error;
      r3_mask_err_flag_reg <= (r3_mask_err_flag_reg & !i_clear) | r3_mask_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Failover counters
  // ---------------------------------------------------------------------------
  // The events are qualified by the step inside the decoder, so nothing is
  // counted before the time base runs.
  reg [CNT_W-1:0] a_miss_cnt_reg;
  reg [CNT_W-1:0] a_sbe_cnt_reg;
  reg [CNT_W-1:0] a_dbe_cnt_reg;
  reg [CNT_W-1:0] b_miss_cnt_reg;
  reg [CNT_W-1:0] b_sbe_cnt_reg;
  reg [CNT_W-1:0] b_dbe_cnt_reg;
  reg [CNT_W-1:0] switch_cnt_reg;
  reg [CNT_W-1:0] subst_cnt_reg;
  reg [CNT_W-1:0] mismatch_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_miss_cnt_reg   <= {CNT_W{1'b0}};
      a_sbe_cnt_reg    <= {CNT_W{1'b0}};
      a_dbe_cnt_reg    <= {CNT_W{1'b0}};
      b_miss_cnt_reg   <= {CNT_W{1'b0}};
      b_sbe_cnt_reg    <= {CNT_W{1'b0}};
      b_dbe_cnt_reg    <= {CNT_W{1'b0}};
      switch_cnt_reg   <= {CNT_W{1'b0}};
      subst_cnt_reg    <= {CNT_W{1'b0}};
      mismatch_cnt_reg <= {CNT_W{1'b0}};
    end else begin
      a_miss_cnt_reg   <= count_next(a_miss_cnt_reg, i_clear, in_miss[0]);
      a_sbe_cnt_reg    <= count_next(a_sbe_cnt_reg, i_clear, in_sbe[0]);
      a_dbe_cnt_reg    <= count_next(a_dbe_cnt_reg, i_clear, in_dbe[0]);
      b_miss_cnt_reg   <= count_next(b_miss_cnt_reg, i_clear, in_miss[1]);
      b_sbe_cnt_reg    <= count_next(b_sbe_cnt_reg, i_clear, in_sbe[1]);
      b_dbe_cnt_reg    <= count_next(b_dbe_cnt_reg, i_clear, in_dbe[1]);
      switch_cnt_reg   <= count_next(switch_cnt_reg, i_clear, step & switch_active);
      subst_cnt_reg    <= count_next(subst_cnt_reg, i_clear, subst);
      mismatch_cnt_reg <= count_next(mismatch_cnt_reg, i_clear, step & mismatch);
    end
  end

  // ---------------------------------------------------------------------------
  // Status register reads
  // ---------------------------------------------------------------------------
  // Two blocks answer: TIMING_STATUS to R3_MASK_ERR_CNT and FAILOVER_STATUS to
  // MISMATCH_CNT. The active input always reads trusted.
  wire             timing_hit;
  wire             failover_hit;
  wire             reg_hit;
  reg  [CNT_W-1:0] timing_value;
  reg  [CNT_W-1:0] failover_value;
  wire [CNT_W-1:0] reg_value;

  assign timing_hit   = (i_reg_addr[`CTC_REG_AW-1:4] == REG_BASE[`CTC_REG_AW-1:4]) &&
                        (i_reg_addr[3:0] <= REG_R3_MASK_ERR_CNT);
  assign failover_hit = (i_reg_addr[`CTC_REG_AW-1:4] == FAILOVER_BASE[`CTC_REG_AW-1:4]) &&
                        (i_reg_addr[3:0] <= REG_MISMATCH_CNT);
  assign reg_hit      = timing_hit | failover_hit;
  assign reg_value    = failover_hit ? failover_value : timing_value;

  always @(*) begin
    case (i_reg_addr[3:0])
      REG_FAILOVER_STATUS: begin
        failover_value = {
          {(CNT_W - 6) {1'b0}},
          offset,
          trusted | active,
          trusted | !active,
          up,
          active
        };
      end
      REG_A_MISS_CNT:   failover_value = a_miss_cnt_reg;
      REG_A_SBE_CNT:    failover_value = a_sbe_cnt_reg;
      REG_A_DBE_CNT:    failover_value = a_dbe_cnt_reg;
      REG_B_MISS_CNT:   failover_value = b_miss_cnt_reg;
      REG_B_SBE_CNT:    failover_value = b_sbe_cnt_reg;
      REG_B_DBE_CNT:    failover_value = b_dbe_cnt_reg;
      REG_SWITCH_CNT:   failover_value = switch_cnt_reg;
      REG_SUBST_CNT:    failover_value = subst_cnt_reg;
      REG_MISMATCH_CNT: failover_value = mismatch_cnt_reg;
      default:          failover_value = {CNT_W{1'b0}};
    endcase
  end

  always @(*) begin
    case (i_reg_addr[3:0])
      REG_STATUS: begin
        timing_value = {
          {(CNT_W - 7) {1'b0}},
          r3_mask_err_flag_reg,
          write_err_flag_reg,
          frame_dbe_flag_reg,
          orbit_err_flag_reg,
          strobe_err_flag_reg,
          bc_locked_reg,
          run_reg
        };
      end
      REG_SBE_CNT:         timing_value = sbe_cnt_reg;
      REG_DBE_CNT:         timing_value = dbe_cnt_reg;
      REG_WRITE_ERR_CNT:   timing_value = write_err_cnt_reg;
      REG_ORBIT_ERR_CNT:   timing_value = orbit_err_cnt_reg;
      REG_STROBE_ERR_CNT:  timing_value = strobe_err_cnt_reg;
      REG_BCID:            timing_value = {{(CNT_W - BCID_W) {1'b0}}, bcid_reg};
      REG_EVCNT_LO:        timing_value = evcnt_reg[CNT_W-1:0];
      REG_EVCNT_HI:        timing_value = {{(2 * CNT_W - L1ID_W) {1'b0}}, evcnt_reg[L1ID_W-1:CNT_W]};
      REG_XING:            timing_value = xing_reg;
      REG_FRAME_NUM_LO:    timing_value = frame_num[CNT_W-1:0];
      REG_FRAME_NUM_HI:    timing_value = {{(2 * CNT_W - NUM_W) {1'b0}}, frame_num[NUM_W-1:CNT_W]};
      REG_R3_NUM_LO:       timing_value = r3_count_reg[CNT_W-1:0];
      REG_R3_NUM_HI:       timing_value = {{(2 * CNT_W - R3_NUM_W) {1'b0}}, r3_count_reg[R3_NUM_W-1:CNT_W]};
      REG_R3_MASK_ERR_CNT: timing_value = r3_mask_err_cnt_reg;
      default:             timing_value = {CNT_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      o_reg_ack   <= 1'b0;
      o_reg_rdata <= {CNT_W{1'b0}};
    end else begin
      o_reg_ack   <= i_reg_rd & reg_hit;
      o_reg_rdata <= (i_reg_rd & reg_hit) ? reg_value : {CNT_W{1'b0}};
    end
  end

endmodule
