// =============================================================================
// ctc_fv_cfg_move.sv : drift move proof harness
// =============================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_fv_cfg_move #(
    parameter N_BOARDS = 4
) (
    input wire clk,

    // Free inputs of the proof
    input wire                             rst_n,
    input wire [                      6:0] i2c_addr,
    input wire                             scl,
    input wire                             sda,
    input wire                             wr_valid,
    input wire [                     15:0] wr_addr,
    input wire [                     15:0] wr_data,
    input wire                             run,
    input wire                             orbit,
    input wire                             move_ready,
    input wire [          16*N_BOARDS-1:0] move_up,
    input wire [          16*N_BOARDS-1:0] move_dn,
    input wire                             mask_ready,
    input wire [          16*N_BOARDS-1:0] mask_new,
    input wire                             reg_ack,
    input wire [                     15:0] reg_rdata,
    input wire [  $clog2(16*N_BOARDS)-1:0] watch
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The watched channel is free and constant, so the proof holds for each
  // channel.
  reg [$clog2(N_CH)-1:0] watch_reg;

  always @(posedge clk) watch_reg <= watch;

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (watch == watch_reg);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [  N_CH-1:0] ch_mask;
  wire [6*N_CH-1:0] ch_fine;
  wire [4*N_CH-1:0] ch_coarse;
  wire              move_take;

  ctc_cfg #(
      .N_BOARDS(N_BOARDS)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_i2c_addr       (i2c_addr),
      .i_scl            (scl),
      .i_sda            (sda),
      .o_sda_oe         (),
      .s_wr_valid       (wr_valid),
      .s_wr_addr        (wr_addr),
      .s_wr_data        (wr_data),
      .i_run            (run),
      .i_orbit          (orbit),
      .o_ch_mask        (ch_mask),
      .o_ch_fine        (ch_fine),
      .o_ch_coarse      (ch_coarse),
      .o_phase          (),
      .o_dead_time      (),
      .o_l1a_delay      (),
      .o_skew_a         (),
      .o_skew_b         (),
      .o_skew_sel       (),
      .o_l1_latency     (),
      .o_win_len        (),
      .o_win_pre        (),
      .o_ecr_reset      (),
      .o_road_width     (),
      .o_busy_threshold (),
      .o_tp_board_mask  (),
      .o_tp_fine        (),
      .o_tp_coarse      (),
      .o_tp_width       (),
      .o_cal_count      (),
      .o_cal_spacing    (),
      .o_hist_board     (),
      .o_stream_en      (),
      .o_stream_slots   (),
      .o_drift_en       (),
      .o_gap_bcid       (),
      .o_drift_period   (),
      .o_drift_xing     (),
      .o_drift_target   (),
      .o_drift_avg      (),
      .o_drift_thr      (),
      .o_drift_capture  (),
      .o_failover_en    (),
      .o_fcmd_primary   (),
      .o_failover_limit (),
      .o_noise_first    (),
      .o_noise_last     (),
      .o_noise_period   (),
      .o_noise_threshold(),
      .o_noise_automask (),
      .o_noise_limit    (),
      .i_mask_ready     (mask_ready),
      .i_mask_new       (mask_new),
      .o_mask_take      (),
      .o_auto_mask      (),
      .i_move_ready     (move_ready),
      .i_move_up        (move_up),
      .i_move_dn        (move_dn),
      .o_move_take      (move_take),
      .o_swap           (),
      .o_release        (),
      .o_clear          (),
      .o_noise_release  (),
      .m_reg_rd         (),
      .m_reg_addr       (),
      .s_reg_ack        (reg_ack),
      .s_reg_rdata      (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Strobes of the unit
  // ---------------------------------------------------------------------------
  // The deskew group's load enable is high in (B, 0) + 2 of a boundary B
  // that accepted a commit whose deskew group passes its check, and the
  // shadow offsets are then the values that the group loads. The active
  // offsets show a load from the next cycle on.
  wire              deskew_load = u_cfg.load_deskew;
  wire [6*N_CH-1:0] shadow_fine = u_cfg.shadow[F_CH_FINE+:6*N_CH];
  wire [4*N_CH-1:0] shadow_coarse = u_cfg.shadow[F_CH_COARSE+:4*N_CH];

  // ---------------------------------------------------------------------------
  // Taken moves
  // ---------------------------------------------------------------------------
  // The take port is high in the cycle that marks boundary B on i_orbit,
  // (B, 0) + 1 in port cycles, when the unit takes the move vectors. The
  // moves apply in the next cycle, (B, 0) + 2. Reset drops a taken move.
  reg            take_reg;
  reg [N_CH-1:0] up_reg;
  reg [N_CH-1:0] dn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg <= 1'b0;
    end else begin
      take_reg <= move_take;
    end
    up_reg <= move_up;
    dn_reg <= move_dn;
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  reg              checking_reg = 1'b0;
  reg              load_prev_reg;
  reg              apply_prev_reg;
  reg [  N_CH-1:0] up_prev_reg;
  reg [  N_CH-1:0] dn_prev_reg;
  reg [6*N_CH-1:0] fine_prev_reg;
  reg [4*N_CH-1:0] coarse_prev_reg;
  reg [6*N_CH-1:0] loaded_fine_reg;
  reg [4*N_CH-1:0] loaded_coarse_reg;

  always @(posedge clk) begin
    checking_reg      <= rst_n && !init_reg;
    load_prev_reg     <= deskew_load;
    apply_prev_reg    <= take_reg;
    up_prev_reg       <= up_reg;
    dn_prev_reg       <= dn_reg;
    fine_prev_reg     <= ch_fine;
    coarse_prev_reg   <= ch_coarse;
    loaded_fine_reg   <= shadow_fine;
    loaded_coarse_reg <= shadow_coarse;
  end

  // ---------------------------------------------------------------------------
  // Offsets as bins
  // ---------------------------------------------------------------------------
  function automatic [10:0] offset_bins;
    input [5:0] fine;
    input [3:0] coarse;
    begin
      offset_bins = 11'd40 * {7'd0, coarse} + {5'd0, fine};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  // Between two cycles the watched channel's voted active offsets change only
  // when the first cycle loads the deskew group of an accepted commit, or
  // applies the moves taken in the cycle before it. A move alone steps the
  // channel by one bin in its own direction. A move with a load gives the
  // loaded value, moved by at most one bin in that direction.
  wire [ 9:0] now_offset = {ch_coarse[4*watch+:4], ch_fine[6*watch+:6]};
  wire [ 9:0] prev_offset = {coarse_prev_reg[4*watch+:4], fine_prev_reg[6*watch+:6]};
  wire [ 9:0] loaded_offset = {loaded_coarse_reg[4*watch+:4], loaded_fine_reg[6*watch+:6]};
  wire [10:0] now_bins = offset_bins(now_offset[5:0], now_offset[9:6]);
  wire [10:0] prev_bins = offset_bins(prev_offset[5:0], prev_offset[9:6]);
  wire [10:0] loaded_bins = offset_bins(loaded_offset[5:0], loaded_offset[9:6]);
  wire        up_taken = apply_prev_reg && up_prev_reg[watch];
  wire        dn_taken = apply_prev_reg && dn_prev_reg[watch];
  wire        changed = now_offset != prev_offset;
  wire        step_ok = (up_taken && now_bins == prev_bins + 11'd1) ||
                        (dn_taken && now_bins == prev_bins - 11'd1);
  wire        load_ok = now_offset == loaded_offset ||
                        (up_taken && now_bins == loaded_bins + 11'd1) ||
                        (dn_taken && now_bins == loaded_bins - 11'd1);

  always @(*) begin
    if (rst_n && move_take) assert (run && orbit && move_ready);
    if (checking_reg && changed) begin
      assert (load_prev_reg || apply_prev_reg);
      if (!load_prev_reg) assert (step_ok);
      if (load_prev_reg) assert (load_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // No upset is injected, so the three copies of the offsets agree and every
  // fine offset, active or shadow, stays legal. The other fields are left out
  // to keep them out of the proof.
  wire [10*N_CH-1:0] offsets_a = {u_cfg.copy_a[F_CH_COARSE+:4*N_CH], u_cfg.copy_a[F_CH_FINE+:6*N_CH]};
  wire [10*N_CH-1:0] offsets_b = {u_cfg.copy_b[F_CH_COARSE+:4*N_CH], u_cfg.copy_b[F_CH_FINE+:6*N_CH]};
  wire [10*N_CH-1:0] offsets_c = {u_cfg.copy_c[F_CH_COARSE+:4*N_CH], u_cfg.copy_c[F_CH_FINE+:6*N_CH]};

  integer channel;

  always @(*) begin
    if (!init_reg) begin
      assert (offsets_a == offsets_b && offsets_b == offsets_c);
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        assert (ch_fine[6*channel+:6] <= `CTC_FINE_LAST);
        assert (shadow_fine[6*channel+:6] <= `CTC_FINE_LAST);
      end
    end
  end

endmodule
