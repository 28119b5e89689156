// ===========================================================================
// ctc_cfg.v : configuration unit
// ===========================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_cfg #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // I2C target
    input  wire [6:0] i_i2c_addr,
    input  wire       i_scl,
    input  wire       i_sda,
    output wire       o_sda_oe,

    // Fast-command writes
    input wire        s_wr_valid,
    input wire [15:0] s_wr_addr,
    input wire [15:0] s_wr_data,

    // Time base
    input wire i_run,
    input wire i_orbit,

    // Active configuration
    output wire [        16*N_BOARDS-1:0] o_ch_mask,
    output wire [      6*16*N_BOARDS-1:0] o_ch_fine,
    output wire [      4*16*N_BOARDS-1:0] o_ch_coarse,
    output wire [                    5:0] o_phase,
    output wire [                    5:0] o_dead_time,
    output wire [                    3:0] o_l1a_delay,
    output wire [                    3:0] o_skew_a,
    output wire [                    3:0] o_skew_b,
    output wire [                    3:0] o_skew_sel,
    output wire [         `CTC_LAT_W-1:0] o_l1_latency,
    output wire [                    2:0] o_win_len,
    output wire [                    2:0] o_win_pre,
    output wire [        `CTC_L1ID_W-1:0] o_ecr_reset,
    output wire [                    1:0] o_road_width,
    output wire [                    4:0] o_busy_threshold,
    output wire [           N_BOARDS-1:0] o_tp_board_mask,
    output wire [         6*N_BOARDS-1:0] o_tp_fine,
    output wire [         3*N_BOARDS-1:0] o_tp_coarse,
    output wire [                    5:0] o_tp_width,
    output wire [                    7:0] o_cal_count,
    output wire [                    7:0] o_cal_spacing,
    output wire [                    3:0] o_hist_board,
    output wire                           o_stream_en,
    output wire [`CTC_STREAM_SLOTS_W-1:0] o_stream_slots,
    output wire                           o_drift_en,
    output wire [        `CTC_BCID_W-1:0] o_gap_bcid,
    output wire [`CTC_DRIFT_PERIOD_W-1:0] o_drift_period,
    output wire [  `CTC_DRIFT_XING_W-1:0] o_drift_xing,
    output wire [         `CTC_BIN_W-1:0] o_drift_target,
    output wire [   `CTC_DRIFT_AVG_W-1:0] o_drift_avg,
    output wire [   `CTC_DRIFT_THR_W-1:0] o_drift_thr,
    output wire [   `CTC_DRIFT_CAP_W-1:0] o_drift_capture,
    output wire                           o_failover_en,
    output wire                           o_fcmd_primary,
    output wire [                    7:0] o_failover_limit,
    output wire [        `CTC_BCID_W-1:0] o_noise_first,
    output wire [        `CTC_BCID_W-1:0] o_noise_last,
    output wire [`CTC_NOISE_PERIOD_W-1:0] o_noise_period,
    output wire [   `CTC_NOISE_CNT_W-1:0] o_noise_threshold,
    output wire                           o_noise_automask,
    output wire [ `CTC_NOISE_LIMIT_W-1:0] o_noise_limit,
    output wire [         `CTC_LAT_W-1:0] o_r3_latency,
    output wire [  `CTC_R3_BUFFERS_W-1:0] o_r3_buffers,

    // Automatic mask
    input  wire                   i_mask_ready,
    input  wire [16*N_BOARDS-1:0] i_mask_new,
    output wire                   o_mask_take,
    output wire [16*N_BOARDS-1:0] o_auto_mask,

    // Drift moves
    input  wire                   i_move_ready,
    input  wire [16*N_BOARDS-1:0] i_move_up,
    input  wire [16*N_BOARDS-1:0] i_move_dn,
    output wire                   o_move_take,

    // Commands
    output wire o_swap,
    output wire o_release,
    output wire o_clear,
    output wire o_noise_release,

    // Register read bus
    output wire        m_reg_rd,
    output wire [15:0] m_reg_addr,
    input  wire        s_reg_ack,
    input  wire [15:0] s_reg_rdata
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  // -------------------------------------------------------------------------
  // Nets shared by the commit, the moves and the copies
  // -------------------------------------------------------------------------
  wire [  CFG_W-1:0] active;
  wire [  CFG_W-1:0] load_value;
  wire [   N_CH-1:0] written;
  wire               commit_hold;
  wire               load_deskew;
  wire               move_take;
  wire [   N_CH-1:0] move_apply_ch;
  wire [   N_CH-1:0] move_shadow_write;
  wire [16*N_CH-1:0] move_shadow_words;
  wire [   N_CH-1:0] move_shadow_parity;

  // -------------------------------------------------------------------------
  // I2C target
  // -------------------------------------------------------------------------
  wire        i2c_wr_valid;
  wire [15:0] i2c_wr_addr;
  wire [15:0] i2c_wr_data;
  wire        i2c_rd_valid;
  wire [15:0] i2c_rd_addr;
  wire        rd_valid;
  wire [15:0] rd_data;

  ctc_cfg_i2c u_i2c (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_addr    (i_i2c_addr),
      .i_scl     (i_scl),
      .i_sda     (i_sda),
      .o_sda_oe  (o_sda_oe),
      .m_wr_valid(i2c_wr_valid),
      .m_wr_addr (i2c_wr_addr),
      .m_wr_data (i2c_wr_data),
      .m_rd_valid(i2c_rd_valid),
      .m_rd_addr (i2c_rd_addr),
      .s_rd_valid(rd_valid),
      .s_rd_data (rd_data)
  );

  // -------------------------------------------------------------------------
  // Shadow registers
  // -------------------------------------------------------------------------
  wire [    CFG_W-1:0] shadow;
  wire [16*N_REGS-1:0] shadow_words;
  wire [   N_REGS-1:0] parity_err;
  wire                 hold;
  wire                 commit;
  wire                 clear;
  wire                 range_err;
  wire [         15:0] range_err_cnt;
  wire                 clr_valid;
  wire [          3:0] clr_word;
  wire [         15:0] clr_data;

  ctc_cfg_regs #(
      .N_BOARDS(N_BOARDS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_i2c_valid    (i2c_wr_valid),
      .s_i2c_addr     (i2c_wr_addr),
      .s_i2c_data     (i2c_wr_data),
      .s_fc_valid     (s_wr_valid),
      .s_fc_addr      (s_wr_addr),
      .s_fc_data      (s_wr_data),
      .i_hold         (hold),
      .i_deskew_load  (load_deskew),
      .i_move_write   (move_shadow_write),
      .i_move_words   (move_shadow_words),
      .i_move_parity  (move_shadow_parity),
      .o_written      (written),
      .o_shadow       (shadow),
      .o_shadow_words (shadow_words),
      .o_parity_err   (parity_err),
      .o_commit       (commit),
      .o_swap         (o_swap),
      .o_release      (o_release),
      .o_clear        (clear),
      .o_noise_release(o_noise_release),
      .o_clr_valid    (clr_valid),
      .o_clr_word     (clr_word),
      .o_clr_data     (clr_data),
      .o_range_err    (range_err),
      .o_range_err_cnt(range_err_cnt)
  );

  assign o_clear = clear;

  // -------------------------------------------------------------------------
  // Commit
  // -------------------------------------------------------------------------
  wire        load_edge;
  wire        load_coinc;
  wire        load_scan;
  wire        load_now;
  wire        commit_pending;
  wire        commit_refused;
  wire        load_err;
  wire [15:0] commit_cnt;
  wire [15:0] refused_cnt;
  wire [15:0] load_err_cnt;
  wire        any_err;
  wire        channel_err;
  wire        edge_err;
  wire        deskew_err;

  // Group checks over the registers that hold the group's fields
  assign any_err     = |parity_err;
  assign channel_err = |parity_err[R_CH_CFG+:N_CH];
  assign edge_err    = channel_err || parity_err[R_DEAD_TIME];
  assign deskew_err  = channel_err || parity_err[R_PHASE];

  ctc_cfg_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_run         (i_run),
      .i_orbit       (i_orbit),
      .i_commit      (commit),
      .i_clear       (clear),
      .i_parity_err  (any_err),
      .i_edge_err    (edge_err),
      .i_deskew_err  (deskew_err),
      .i_coinc_err   (parity_err[R_ROAD_WIDTH]),
      .i_scan_err    (parity_err[R_HIST_BOARD]),
      .o_load_edge   (load_edge),
      .o_load_deskew (load_deskew),
      .o_load_coinc  (load_coinc),
      .o_load_scan   (load_scan),
      .o_load_now    (load_now),
      .o_hold        (commit_hold),
      .o_pending     (commit_pending),
      .o_refused     (commit_refused),
      .o_load_err    (load_err),
      .o_commit_cnt  (commit_cnt),
      .o_refused_cnt (refused_cnt),
      .o_load_err_cnt(load_err_cnt)
  );

  // Writes are also held in the boundary cycle that takes moves, so that a
  // write landing there is applied after the move rather than under it.
  assign hold = commit_hold || move_take;

  // Per-bit load enables from the group of each field
  wire [CFG_W-1:0] load;

  assign load[F_PHASE+:6]              = {6{load_deskew}};
  assign load[F_DEAD_TIME+:6]          = {6{load_edge}};
  assign load[F_L1A_DELAY+:4]          = {4{load_now}};
  assign load[F_SKEW_A+:4]             = {4{load_now}};
  assign load[F_SKEW_B+:4]             = {4{load_now}};
  assign load[F_SKEW_SEL+:4]           = {4{load_now}};
  assign load[F_L1_LATENCY+:9]         = {9{load_now}};
  assign load[F_WIN_LEN+:3]            = {3{load_now}};
  assign load[F_WIN_PRE+:3]            = {3{load_now}};
  assign load[F_ECR_LO+:16]            = {16{load_now}};
  assign load[F_ECR_HI+:8]             = {8{load_now}};
  assign load[F_ROAD_WIDTH+:2]         = {2{load_coinc}};
  assign load[F_BUSY_THR+:5]           = {5{load_now}};
  assign load[F_TP_WIDTH+:6]           = {6{load_now}};
  assign load[F_CAL_COUNT+:8]          = {8{load_now}};
  assign load[F_CAL_SPACING+:8]        = {8{load_now}};
  assign load[F_HIST_BOARD+:4]         = {4{load_scan}};
  assign load[F_STREAM_EN]             = load_now;
  assign load[F_STREAM_SLOTS+:5]       = {5{load_now}};
  assign load[F_DRIFT_EN]              = load_now;
  assign load[F_GAP_BCID+:12]          = {12{load_now}};
  assign load[F_DRIFT_PERIOD+:8]       = {8{load_now}};
  assign load[F_DRIFT_XING+:5]         = {5{load_now}};
  assign load[F_DRIFT_TARGET+:6]       = {6{load_now}};
  assign load[F_DRIFT_AVG+:3]          = {3{load_now}};
  assign load[F_DRIFT_THR+:4]          = {4{load_now}};
  assign load[F_DRIFT_CAP+:4]          = {4{load_now}};
  assign load[F_FAILOVER_EN]           = load_now;
  assign load[F_FCMD_PRIMARY]          = load_now;
  assign load[F_FAILOVER_LIMIT+:8]     = {8{load_now}};
  assign load[F_NOISE_FIRST+:12]       = {12{load_now}};
  assign load[F_NOISE_LAST+:12]        = {12{load_now}};
  assign load[F_NOISE_PERIOD+:4]       = {4{load_now}};
  assign load[F_NOISE_THR+:16]         = {16{load_now}};
  assign load[F_NOISE_AUTOMASK]        = load_now;
  assign load[F_NOISE_LIMIT+:9]        = {9{load_now}};
  assign load[F_R3_LATENCY+:9]         = {9{load_now}};
  assign load[F_R3_BUFFERS+:5]         = {5{load_now}};
  assign load[F_TP_MASK+:N_BOARDS]     = {N_BOARDS{load_now}};
  assign load[F_TP_FINE+:6*N_BOARDS]   = {6 * N_BOARDS{load_now}};
  assign load[F_TP_COARSE+:3*N_BOARDS] = {3 * N_BOARDS{load_now}};
  assign load[F_CH_MASK+:N_CH]         = {N_CH{load_edge}};

  // Offsets load with the deskew group or with an applied move
  genvar channel;
  generate
    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_offset_load
      assign load[F_CH_FINE+6*channel+:6]   = {6{load_deskew || move_apply_ch[channel]}};
      assign load[F_CH_COARSE+4*channel+:4] = {4{load_deskew || move_apply_ch[channel]}};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Drift moves
  // -------------------------------------------------------------------------
  // Taken in (B, 0) + 1 with the written bits as they stand after every write
  // completed at or before (B, 0), applied in (B, 0) + 2. A channel whose
  // shadow fails its parity check drops its move, so the upset stays for the
  // next commit to refuse.
  reg             move_apply;
  reg  [N_CH-1:0] move_up_reg;
  reg  [N_CH-1:0] move_dn_reg;
  reg  [N_CH-1:0] move_drop_reg;
  wire [N_CH-1:0] move_keep;

  assign move_take   = i_run && i_orbit && i_move_ready;
  assign move_keep   = ~(written | parity_err[R_CH_CFG+:N_CH]);
  assign o_move_take = move_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      move_apply    <= 1'b0;
      move_up_reg   <= {N_CH{1'b0}};
      move_dn_reg   <= {N_CH{1'b0}};
      move_drop_reg <= {N_CH{1'b0}};
    end else begin
      move_apply <= move_take;
      if (move_take) begin
        move_up_reg   <= i_move_up & move_keep;
        move_dn_reg   <= i_move_dn & move_keep;
        move_drop_reg <= (i_move_up | i_move_dn) & ~move_keep;
      end else begin
        move_up_reg   <= {N_CH{1'b0}};
        move_dn_reg   <= {N_CH{1'b0}};
        move_drop_reg <= {N_CH{1'b0}};
      end
    end
  end

  // Per channel: base, step and limit
  wire [     N_CH-1:0] move_refuse_ch;
  wire [     N_CH-1:0] move_drop_ch;
  wire [  16*N_CH-1:0] net_words;
  wire                 enabling;
  reg  [   8*N_CH-1:0] net_reg;

  // DRIFT_EN still holds the old value in the cycle its commit loads
  assign enabling = load_now && shadow[F_DRIFT_EN] && !active[F_DRIFT_EN];

  // Moves leave CH_MASK to the edge group
  assign load_value[F_CH_MASK-1:0]   = shadow[F_CH_MASK-1:0];
  assign load_value[F_CH_MASK+:N_CH] = shadow[F_CH_MASK+:N_CH];

  // One bin up or down, with the fine wrap into coarse. Bit 10 flags a step
  // past coarse 0 or 15.
  function automatic [10:0] step_offsets;
    input       up;
    input [3:0] coarse;
    input [5:0] fine;
    begin
      if (up) begin
        step_offsets = (fine == `CTC_FINE_LAST) ?
            {coarse == 4'd15, coarse + 4'd1, 6'd0} : {1'b0, coarse, fine + 6'd1};
      end else begin
        step_offsets = (fine == 6'd0) ?
            {coarse == 4'd0, coarse - 4'd1, `CTC_FINE_LAST} : {1'b0, coarse, fine - 6'd1};
      end
    end
  endfunction

  generate
    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_move
      wire [10:0] from_shadow;
      wire [10:0] from_vote;
      wire [ 5:0] moved_fine;
      wire [ 3:0] moved_coarse;
      wire        shadow_parity;
      wire        vote_parity;
      wire        step;
      wire        at_limit;
      wire [ 7:0] net;

      // Both bases are stepped ahead of the deskew check, which only selects
      assign from_shadow = step_offsets(
          move_up_reg[channel], shadow[F_CH_COARSE+4*channel+:4], shadow[F_CH_FINE+6*channel+:6]
      );
      assign from_vote = step_offsets(
          move_up_reg[channel], active[F_CH_COARSE+4*channel+:4], active[F_CH_FINE+6*channel+:6]
      );

      assign at_limit     = load_deskew ? from_shadow[10] : from_vote[10];
      assign moved_coarse = load_deskew ? from_shadow[9:6] : from_vote[9:6];
      assign moved_fine   = load_deskew ? from_shadow[5:0] : from_vote[5:0];

      assign step = move_apply && (move_up_reg[channel] || move_dn_reg[channel]);
      assign move_apply_ch[channel]  = step && !at_limit;
      assign move_refuse_ch[channel] = step && at_limit;
      assign move_drop_ch[channel]   = move_apply && move_drop_reg[channel];

      assign move_shadow_write[channel] = move_apply_ch[channel];
      assign move_shadow_words[16*channel+:16] = {
        load_deskew ? shadow[F_CH_MASK+channel] : active[F_CH_MASK+channel],
        3'd0,
        moved_coarse,
        2'd0,
        moved_fine
      };

      // Both bases carry their own parity, so the deskew check selects it too
      assign shadow_parity = ^{shadow[F_CH_MASK+channel], from_shadow[9:0]};
      assign vote_parity = ^{active[F_CH_MASK+channel], from_vote[9:0]};
      assign move_shadow_parity[channel] = load_deskew ? shadow_parity : vote_parity;

      assign load_value[F_CH_FINE+6*channel+:6] = move_apply_ch[channel] ? moved_fine :
          shadow[F_CH_FINE+6*channel+:6];
      assign load_value[F_CH_COARSE+4*channel+:4] = move_apply_ch[channel] ? moved_coarse :
          shadow[F_CH_COARSE+4*channel+:4];

      // Net moves since the enable, saturating
      assign net = net_reg[8*channel+:8];

      always @(posedge clk) begin
        if (!rst_n || enabling) begin
          net_reg[8*channel+:8] <= 8'd0;
        end else if (move_apply_ch[channel]) begin
          if (move_up_reg[channel] && (net != 8'h7F)) begin
            net_reg[8*channel+:8] <= net + 8'd1;
          end else if (!move_up_reg[channel] && (net != 8'h80)) begin
            net_reg[8*channel+:8] <= net - 8'd1;
          end
        end
      end

      assign net_words[16*channel+:16] = {{8{net[7]}}, net};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Move counts
  // -------------------------------------------------------------------------
  // Applied, refused and dropped moves, each counted per group of 16
  // channels, then across the groups, then added to its counter.
  localparam TOTAL_W = $clog2(N_CH + 1);

  wire [ 3*N_CH-1:0] move_events;
  reg  [ 3*N_CH-1:0] move_events_reg;
  wire [       15:0] move_counts     [0:2];
  wire [TOTAL_W-1:0] move_totals     [0:2];

  assign move_events = {move_drop_ch, move_refuse_ch, move_apply_ch};

  always @(posedge clk) begin
    if (!rst_n) begin
      move_events_reg <= {3 * N_CH{1'b0}};
    end else begin
      move_events_reg <= move_events;
    end
  end

  genvar kind;
  generate
    for (kind = 0; kind < 3; kind = kind + 1) begin : g_move_count
      reg  [5*N_BOARDS-1:0] group_count_reg;
      reg  [5*N_BOARDS-1:0] group_count_next;
      reg  [   TOTAL_W-1:0] total_reg;
      reg  [   TOTAL_W-1:0] total_next;
      reg  [          15:0] count_reg;
      wire [          16:0] count_sum;

      integer group;
      integer bit_index;

      always @* begin
        for (group = 0; group < N_BOARDS; group = group + 1) begin
          group_count_next[5*group+:5] = 5'd0;
          for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
            group_count_next[5*group+:5] = group_count_next[5*group+:5] +
                {4'd0, move_events_reg[N_CH*kind+16*group+bit_index]};
          end
        end
      end

      always @* begin
        total_next = {TOTAL_W{1'b0}};
        for (group = 0; group < N_BOARDS; group = group + 1) begin
          total_next = total_next + {{(TOTAL_W - 5) {1'b0}}, group_count_reg[5*group+:5]};
        end
      end

      // A clear keeps the moves still in the pipeline, so they count after it
      assign count_sum = {1'b0, count_reg & {16{~clear}}} +
                         {{(17 - TOTAL_W) {1'b0}}, total_reg};

      always @(posedge clk) begin
        if (!rst_n) begin
          group_count_reg <= {5 * N_BOARDS{1'b0}};
          total_reg       <= {TOTAL_W{1'b0}};
          count_reg       <= 16'd0;
        end else begin
          group_count_reg <= group_count_next;
          total_reg       <= total_next;
          count_reg       <= count_sum[16] ? 16'hFFFF : count_sum[15:0];
        end
      end

      assign move_counts[kind] = count_reg;
      assign move_totals[kind] = total_reg;
    end
  endgenerate

  reg move_refused_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      move_refused_reg <= 1'b0;
    end else begin
      move_refused_reg <= (move_refused_reg && !clear) || (move_totals[1] != {TOTAL_W{1'b0}});
    end
  end

  wire [16*8-1:0] drift_words;

  assign drift_words = {
    move_counts[2], move_counts[1], move_counts[0], 64'd0, {15'd0, move_refused_reg}
  };

  // -------------------------------------------------------------------------
  // Triplicated active registers
  // -------------------------------------------------------------------------
  wire [CFG_W-1:0] copy_a;
  wire [CFG_W-1:0] copy_b;
  wire [CFG_W-1:0] copy_c;
  wire [CFG_W-1:0] differ;

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(CFG_RESET)
  ) u_copy_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_b),
      .i_other_b(copy_c),
      .i_load   (load),
      .i_shadow (load_value),
      .o_copy   (copy_a)
  );

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(CFG_RESET)
  ) u_copy_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_c),
      .i_other_b(copy_a),
      .i_load   (load),
      .i_shadow (load_value),
      .o_copy   (copy_b)
  );

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(CFG_RESET)
  ) u_copy_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_a),
      .i_other_b(copy_b),
      .i_load   (load),
      .i_shadow (load_value),
      .o_copy   (copy_c)
  );

  ctc_cfg_vote #(
      .WIDTH(CFG_W)
  ) u_vote (
      .i_copy_a(copy_a),
      .i_copy_b(copy_b),
      .i_copy_c(copy_c),
      .o_vote  (active),
      .o_differ(differ)
  );

  // -------------------------------------------------------------------------
  // Automatic mask
  // -------------------------------------------------------------------------
  // Loaded with the edge group at every boundary, with or without a commit
  wire [    N_CH-1:0] auto_mask;
  wire [N_BOARDS-1:0] mask_repair;

  ctc_cfg_automask #(
      .N_CH(N_CH)
  ) u_automask (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_load      (i_run && i_orbit),
      .i_clr_valid (clr_valid),
      .i_clr_word  (clr_word),
      .i_clr_data  (clr_data),
      .i_mask_ready(i_mask_ready),
      .i_mask_new  (i_mask_new),
      .o_mask_take (o_mask_take),
      .o_auto_mask (auto_mask),
      .o_repair    (mask_repair)
  );

  assign o_auto_mask = auto_mask;

  // -------------------------------------------------------------------------
  // Scrub count
  // -------------------------------------------------------------------------
  wire [15:0] scrub_cnt;

  ctc_cfg_scrub #(
      .N_BOARDS(N_BOARDS)
  ) u_scrub (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_differ     (differ),
      .i_mask_repair(mask_repair),
      .i_clear      (clear),
      .o_scrub_cnt  (scrub_cnt)
  );

  // -------------------------------------------------------------------------
  // Register reads
  // -------------------------------------------------------------------------
  wire [16*N_REGS-1:0] active_words;
  wire [    16*16-1:0] status_words;

  ctc_cfg_view #(
      .N_BOARDS(N_BOARDS)
  ) u_active_view (
      .i_cfg  (active),
      .o_words(active_words)
  );

  assign status_words = {
    112'd0,
    load_err_cnt,
    refused_cnt,
    commit_cnt,
    range_err_cnt,
    scrub_cnt,
    {12'd0, load_err, range_err, commit_refused, commit_pending},
    16'd0,
    `CTC_VERSION,
    `CTC_CHIP_ID
  };

  ctc_cfg_read #(
      .N_BOARDS(N_BOARDS)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rd_valid    (i2c_rd_valid),
      .s_rd_addr     (i2c_rd_addr),
      .m_rd_valid    (rd_valid),
      .m_rd_data     (rd_data),
      .i_shadow_words(shadow_words),
      .i_active_words(active_words),
      .i_status_words(status_words),
      .i_drift_words (drift_words),
      .i_net_words   (net_words),
      .i_auto_mask   (auto_mask),
      .m_reg_rd      (m_reg_rd),
      .m_reg_addr    (m_reg_addr),
      .s_reg_ack     (s_reg_ack),
      .s_reg_rdata   (s_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Active outputs
  // -------------------------------------------------------------------------
  assign o_ch_mask        = active[F_CH_MASK+:N_CH] | auto_mask;
  assign o_ch_fine        = active[F_CH_FINE+:6*N_CH];
  assign o_ch_coarse      = active[F_CH_COARSE+:4*N_CH];
  assign o_phase          = active[F_PHASE+:6];
  assign o_dead_time      = active[F_DEAD_TIME+:6];
  assign o_l1a_delay      = active[F_L1A_DELAY+:4];
  assign o_skew_a         = active[F_SKEW_A+:4];
  assign o_skew_b         = active[F_SKEW_B+:4];
  assign o_skew_sel       = active[F_SKEW_SEL+:4];
  assign o_l1_latency     = active[F_L1_LATENCY+:9];
  assign o_win_len        = active[F_WIN_LEN+:3];
  assign o_win_pre        = active[F_WIN_PRE+:3];
  assign o_ecr_reset      = {active[F_ECR_HI+:8], active[F_ECR_LO+:16]};
  assign o_road_width     = active[F_ROAD_WIDTH+:2];
  assign o_busy_threshold = active[F_BUSY_THR+:5];
  assign o_tp_board_mask  = active[F_TP_MASK+:N_BOARDS];
  assign o_tp_fine        = active[F_TP_FINE+:6*N_BOARDS];
  assign o_tp_coarse      = active[F_TP_COARSE+:3*N_BOARDS];
  assign o_tp_width       = active[F_TP_WIDTH+:6];
  assign o_cal_count      = active[F_CAL_COUNT+:8];
  assign o_cal_spacing    = active[F_CAL_SPACING+:8];
  assign o_hist_board     = active[F_HIST_BOARD+:4];
  assign o_stream_en      = active[F_STREAM_EN];
  assign o_stream_slots   = active[F_STREAM_SLOTS+:`CTC_STREAM_SLOTS_W];
  assign o_drift_en       = active[F_DRIFT_EN];
  assign o_gap_bcid       = active[F_GAP_BCID+:12];
  assign o_drift_period   = active[F_DRIFT_PERIOD+:8];
  assign o_drift_xing     = active[F_DRIFT_XING+:5];
  assign o_drift_target   = active[F_DRIFT_TARGET+:6];
  assign o_drift_avg      = active[F_DRIFT_AVG+:3];
  assign o_drift_thr      = active[F_DRIFT_THR+:4];
  assign o_drift_capture  = active[F_DRIFT_CAP+:4];
  assign o_failover_en    = active[F_FAILOVER_EN];
  assign o_fcmd_primary   = active[F_FCMD_PRIMARY];
  assign o_failover_limit = active[F_FAILOVER_LIMIT+:8];
  assign o_noise_first    = active[F_NOISE_FIRST+:12];
  assign o_noise_last     = active[F_NOISE_LAST+:12];
  assign o_noise_period   = active[F_NOISE_PERIOD+:4];
  assign o_noise_threshold = active[F_NOISE_THR+:16];
  assign o_noise_automask = active[F_NOISE_AUTOMASK];
  assign o_noise_limit    = active[F_NOISE_LIMIT+:9];
  assign o_r3_latency     = active[F_R3_LATENCY+:9];
  assign o_r3_buffers     = active[F_R3_BUFFERS+:5];

endmodule
