// =============================================================================
// ctc_cfg_sva.sv : checker bound into ctc_cfg
// =============================================================================
`include "ctc_defs.vh"

module ctc_cfg_sva #(
    parameter N_BOARDS = 16,
    parameter CFG_W    = 8
) (
    input wire clk,
    input wire rst_n,
    input wire i_run,
    input wire i_orbit,
    input wire i_scl,
    input wire o_sda_oe,

    // Active outputs
    input wire [        16*N_BOARDS-1:0] o_ch_mask,
    input wire [      6*16*N_BOARDS-1:0] o_ch_fine,
    input wire [      4*16*N_BOARDS-1:0] o_ch_coarse,
    input wire [                    5:0] o_phase,
    input wire [                    5:0] o_dead_time,
    input wire [                    3:0] o_l1a_delay,
    input wire [                    3:0] o_skew_a,
    input wire [                    3:0] o_skew_b,
    input wire [                    3:0] o_skew_sel,
    input wire [         `CTC_LAT_W-1:0] o_l1_latency,
    input wire [                    2:0] o_win_len,
    input wire [                    2:0] o_win_pre,
    input wire [        `CTC_L1ID_W-1:0] o_ecr_reset,
    input wire [                    1:0] o_road_width,
    input wire [                    4:0] o_busy_threshold,
    input wire [           N_BOARDS-1:0] o_tp_board_mask,
    input wire [         6*N_BOARDS-1:0] o_tp_fine,
    input wire [         3*N_BOARDS-1:0] o_tp_coarse,
    input wire [                    5:0] o_tp_width,
    input wire [                    7:0] o_cal_count,
    input wire [                    7:0] o_cal_spacing,
    input wire [                    3:0] o_hist_board,
    input wire                           o_stream_en,
    input wire [`CTC_STREAM_SLOTS_W-1:0] o_stream_slots,
    input wire                           o_drift_en,
    input wire [        `CTC_BCID_W-1:0] o_gap_bcid,
    input wire [`CTC_DRIFT_PERIOD_W-1:0] o_drift_period,
    input wire [         `CTC_BIN_W-1:0] o_drift_target,
    input wire [   `CTC_DRIFT_AVG_W-1:0] o_drift_avg,
    input wire [   `CTC_DRIFT_THR_W-1:0] o_drift_thr,
    input wire                           o_failover_en,
    input wire                           o_fcmd_primary,
    input wire [                    7:0] o_failover_limit,
    input wire [        `CTC_BCID_W-1:0] o_noise_first,
    input wire [        `CTC_BCID_W-1:0] o_noise_last,
    input wire [`CTC_NOISE_PERIOD_W-1:0] o_noise_period,
    input wire [   `CTC_NOISE_CNT_W-1:0] o_noise_threshold,
    input wire                           o_noise_automask,
    input wire [ `CTC_NOISE_LIMIT_W-1:0] o_noise_limit,
    input wire [         `CTC_LAT_W-1:0] o_r3_latency,
    input wire [  `CTC_R3_BUFFERS_W-1:0] o_r3_buffers,
    input wire                           o_move_take,
    input wire                           o_swap,
    input wire                           o_release,
    input wire                           o_clear,

    // Read bus
    input wire        m_reg_rd,
    input wire [15:0] m_reg_addr,
    input wire        s_reg_ack,
    input wire [15:0] s_reg_rdata,

    // Internals
    input wire [CFG_W-1:0] copy_a,
    input wire [CFG_W-1:0] copy_b,
    input wire [CFG_W-1:0] copy_c,
    input wire [CFG_W-1:0] differ,
    input wire             accept,
    input wire             load_edge,
    input wire             load_deskew,
    input wire             load_coinc,
    input wire             load_scan,
    input wire             load_now,
    input wire             load_move,
    input wire             load_bad,
    input wire             bus_wait,
    input wire             read_busy,
    input wire             i2c_rd_valid,
    input wire             i2c_tx_load,
    input wire             i2c_overflow,
    input wire             fc_overflow,
    input wire             clr_late,
    input wire             clr_new
);

  localparam N_CH = 16 * N_BOARDS;
  localparam DELAY_EDGE = `CTC_CDLY_EDGE;
  localparam DELAY_DESKEW = `CTC_CDLY_DESKEW;
  localparam DELAY_COINC = `CTC_CDLY_COINC;
  localparam DELAY_SCAN = `CTC_CDLY_SCAN;
  localparam DELAY_MAX_12 = DELAY_EDGE > DELAY_DESKEW ? DELAY_EDGE : DELAY_DESKEW;
  localparam DELAY_MAX_34 = DELAY_COINC > DELAY_SCAN ? DELAY_COINC : DELAY_SCAN;
  localparam DELAY_MAX = DELAY_MAX_12 > DELAY_MAX_34 ? DELAY_MAX_12 : DELAY_MAX_34;
  localparam HISTORY = DELAY_MAX + 1;

  // ---------------------------------------------------------------------------
  // Boundary history
  // ---------------------------------------------------------------------------
  // orbit_history[d] is high in the cycle 1 + d after a boundary cycle
  logic [HISTORY-1:0] orbit_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orbit_history <= '0;
    end else begin
      orbit_history <= {orbit_history[HISTORY-2:0], i_run && i_orbit};
    end
  end

  function automatic logic fine_legal(input logic [6*N_CH-1:0] fine, input int count);
    fine_legal = 1'b1;
    for (int index = 0; index < count; index++) begin
      if (fine[6*index+:6] > `CTC_FINE_LAST) fine_legal = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs move only in their group's switch cycle
  // ---------------------------------------------------------------------------
  a_edge_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {o_ch_mask, o_dead_time}
  ) |-> orbit_history[`CTC_CDLY_EDGE] || $past(
      !rst_n
  ))
  else $error("ctc_cfg: edge group changed outside its switch cycle");

  a_deskew_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {o_ch_fine, o_ch_coarse, o_phase}
  ) |-> orbit_history[`CTC_CDLY_DESKEW] || $past(
      !rst_n
  ))
  else $error("ctc_cfg: deskew group changed outside its switch cycle");

  a_coinc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      o_road_width
  ) |-> orbit_history[`CTC_CDLY_COINC] || $past(
      !rst_n
  ))
  else $error("ctc_cfg: coincidence group changed outside its switch cycle");

  a_scan_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      o_hist_board
  ) |-> orbit_history[`CTC_CDLY_SCAN] || $past(
      !rst_n
  ))
  else $error("ctc_cfg: scan group changed outside its switch cycle");

  a_now_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {
        o_l1a_delay,
        o_skew_a,
        o_skew_b,
        o_skew_sel,
        o_l1_latency,
        o_win_len,
        o_win_pre,
        o_ecr_reset,
        o_busy_threshold,
        o_tp_board_mask,
        o_tp_fine,
        o_tp_coarse,
        o_tp_width,
        o_cal_count,
        o_cal_spacing,
        o_stream_en,
        o_stream_slots,
        o_drift_en,
        o_gap_bcid,
        o_drift_period,
        o_drift_target,
        o_drift_avg,
        o_drift_thr,
        o_failover_en,
        o_fcmd_primary,
        o_failover_limit,
        o_noise_first,
        o_noise_last,
        o_noise_period,
        o_noise_threshold,
        o_noise_automask,
        o_noise_limit,
        o_r3_latency,
        o_r3_buffers
      }
  ) |-> orbit_history[0] || $past(
      !rst_n
  ))
  else $error("ctc_cfg: group without delay changed outside its switch cycle");

  // ---------------------------------------------------------------------------
  // Group switch sequence
  // ---------------------------------------------------------------------------
  a_load_edge :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##`CTC_CDLY_EDGE load_edge)
  else $error("ctc_cfg: edge group not switched on time");

  a_load_deskew :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##`CTC_CDLY_DESKEW load_deskew)
  else $error("ctc_cfg: deskew group not switched on time");

  a_load_coinc :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##`CTC_CDLY_COINC load_coinc)
  else $error("ctc_cfg: coincidence group not switched on time");

  a_load_scan :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##`CTC_CDLY_SCAN load_scan)
  else $error("ctc_cfg: scan group not switched on time");

  a_load_now :
  assert property (@(posedge clk) disable iff (!rst_n) load_now |-> accept)
  else $error("ctc_cfg: immediate group switched without a commit");

  a_load_checked :
  assert property (@(posedge clk) disable iff (!rst_n) !load_bad)
  else $error("ctc_cfg: group loaded from a shadow with a parity error");

  a_move_take_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) o_move_take |-> i_orbit && i_run)
  else $error("ctc_cfg: moves taken away from a boundary");

  a_accept_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> i_orbit && i_run)
  else $error("ctc_cfg: commit taken away from a boundary");

  // ---------------------------------------------------------------------------
  // Active values are legal
  // ---------------------------------------------------------------------------
  a_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_phase <= `CTC_FINE_LAST && o_l1_latency >= `CTC_LAT_MIN &&
      o_l1_latency <= `CTC_LAT_MAX && o_win_len >= 3'd1 && o_win_len <= `CTC_WIN_MAX &&
      o_win_pre < o_win_len && o_road_width <= 2'd2 && o_busy_threshold <= 5'd16 &&
      o_tp_width != 6'd0 && o_cal_count != 8'd0 && o_cal_spacing != 8'd0 &&
      o_stream_slots <= `CTC_SLOTS && o_gap_bcid >= `CTC_GAP_BCID_MIN &&
      o_gap_bcid <= `CTC_BCID_LAST && o_drift_period != 8'd0 && o_drift_target <= `CTC_FINE_LAST &&
      o_drift_avg <= `CTC_DRIFT_AVG_MAX && o_drift_thr != 4'd0 && o_failover_limit != 8'd0 &&
      o_noise_first <= `CTC_NOISE_BCID_MAX && o_noise_last <= `CTC_NOISE_BCID_MAX &&
      o_noise_period <= `CTC_NOISE_PERIOD_MAX && o_noise_limit <= 9'd256 &&
      o_r3_latency >= `CTC_LAT_MIN && o_r3_latency <= `CTC_LAT_MAX && o_r3_buffers >= 5'd1 &&
      o_r3_buffers <= `CTC_R3_BUFFERS)
  else $error("ctc_cfg: illegal active value");

  a_legal_fine :
  assert property (@(posedge clk) disable iff (!rst_n) fine_legal(
      o_ch_fine, N_CH
  ) && fine_legal(
      {{(6 * (N_CH - N_BOARDS)) {1'b0}}, o_tp_fine}, N_BOARDS
  ))
  else $error("ctc_cfg: illegal active fine offset");

  // ---------------------------------------------------------------------------
  // Triplication
  // ---------------------------------------------------------------------------
  a_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|differ) |=> (copy_a == copy_b) && (copy_b == copy_c))
  else $error("ctc_cfg: copies still differ after a scrub cycle");

  a_scrub_keeps_vote :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|differ) && !(load_edge || load_deskew || load_coinc || load_scan || load_now || load_move)
      |=> copy_a == $past(
      (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c)
  ))
  else $error("ctc_cfg: scrub did not restore the voted value");

  // ---------------------------------------------------------------------------
  // Write holding
  // ---------------------------------------------------------------------------
  a_i2c_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) !i2c_overflow)
  else $error("ctc_cfg: second I2C write during one commit window");

  a_fc_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) !fc_overflow)
  else $error("ctc_cfg: second fast-command write during one commit window");

  // An AUTO_MASK clear delayed behind one of the other source has the clear
  // port to itself
  a_clr_late_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clr_late |-> !clr_new)
  else $error("ctc_cfg: AUTO_MASK clear in the cycle of a delayed one");

  // ---------------------------------------------------------------------------
  // Read bus
  // ---------------------------------------------------------------------------
  a_rd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_reg_rd |=> !m_reg_rd)
  else $error("ctc_cfg: m_reg_rd longer than one cycle");

  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n) bus_wait |-> !m_reg_rd)
  else $error("ctc_cfg: second read issued while one is outstanding");

  a_rd_remote :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_reg_rd |-> m_reg_addr >= `CTC_A_TIMING_STATUS && !m_reg_addr[15])
  else $error("ctc_cfg: read bus used for a local address 0x%h", m_reg_addr);

  a_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_reg_ack |-> bus_wait)
  else $error("ctc_cfg: read acknowledge with no read outstanding");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !s_reg_ack |-> s_reg_rdata == 16'd0)
  else $error("ctc_cfg: read data not zero without an acknowledge");

  // ---------------------------------------------------------------------------
  // I2C target
  // ---------------------------------------------------------------------------
  a_sda_reset :
  assert property (@(posedge clk) !rst_n |=> !o_sda_oe)
  else $error("ctc_cfg: SDA driven after reset");

  // SCL as the target's filter takes it, straight from the pin: a fall is
  // four low samples after four high ones, and fall_age counts the cycles
  // since the first of those low samples
  localparam int FILTER_SAMPLES = 4;
  localparam int SDA_HOLD_FIRST = 121;
  localparam int SDA_VALID_LAST = 180;
  localparam int AGE_LAST = 511;

  logic       scl_last;
  logic [2:0] scl_run;
  logic       scl_filtered;
  logic       fall_seen;
  logic [8:0] fall_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scl_last     <= 1'b0;
      scl_run      <= 3'd0;
      scl_filtered <= 1'b0;
      fall_seen    <= 1'b0;
      fall_age     <= 9'd0;
    end else begin
      logic [2:0] run;
      if (scl_run == 3'd0 || i_scl != scl_last) run = 3'd1;
      else if (scl_run == FILTER_SAMPLES[2:0]) run = scl_run;
      else run = scl_run + 3'd1;
      scl_last <= i_scl;
      scl_run  <= run;
      if (fall_age != AGE_LAST[8:0]) fall_age <= fall_age + 9'd1;
      if (run == FILTER_SAMPLES[2:0] && i_scl != scl_filtered) begin
        scl_filtered <= i_scl;
        if (!i_scl) begin
          fall_seen <= 1'b1;
          fall_age  <= 9'(FILTER_SAMPLES - 1);
        end
      end
    end
  end

  // Output hold and valid time of SDA after an SCL fall
  a_sda_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      o_sda_oe
  ) && $past(
      rst_n
  ) |-> fall_seen && fall_age + 9'd1 >= SDA_HOLD_FIRST[8:0] &&
      fall_age + 9'd1 <= SDA_VALID_LAST[8:0])
  else $error("ctc_cfg: SDA moved %0d cycles after SCL was sampled low", $sampled(fall_age) + 9'd1);

  a_i2c_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) i2c_rd_valid |-> !read_busy)
  else $error("ctc_cfg: I2C read issued while one is in flight");

  a_prefetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i2c_tx_load |-> !read_busy)
  else $error("ctc_cfg: I2C data sent before its read returned");

  a_commands_reset :
  assert property (@(posedge clk) !rst_n |=> !(o_swap || o_release || o_clear))
  else $error("ctc_cfg: command pulse out of reset");

endmodule

bind ctc_cfg ctc_cfg_sva #(
    .N_BOARDS(N_BOARDS),
    .CFG_W   (CFG_W)
) u_ctc_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .i_run(i_run),
    .i_orbit(i_orbit),
    .i_scl(i_scl),
    .o_sda_oe(o_sda_oe),
    .o_ch_mask(o_ch_mask),
    .o_ch_fine(o_ch_fine),
    .o_ch_coarse(o_ch_coarse),
    .o_phase(o_phase),
    .o_dead_time(o_dead_time),
    .o_l1a_delay(o_l1a_delay),
    .o_skew_a(o_skew_a),
    .o_skew_b(o_skew_b),
    .o_skew_sel(o_skew_sel),
    .o_l1_latency(o_l1_latency),
    .o_win_len(o_win_len),
    .o_win_pre(o_win_pre),
    .o_ecr_reset(o_ecr_reset),
    .o_road_width(o_road_width),
    .o_busy_threshold(o_busy_threshold),
    .o_tp_board_mask(o_tp_board_mask),
    .o_tp_fine(o_tp_fine),
    .o_tp_coarse(o_tp_coarse),
    .o_tp_width(o_tp_width),
    .o_cal_count(o_cal_count),
    .o_cal_spacing(o_cal_spacing),
    .o_hist_board(o_hist_board),
    .o_stream_en(o_stream_en),
    .o_stream_slots(o_stream_slots),
    .o_drift_en(o_drift_en),
    .o_gap_bcid(o_gap_bcid),
    .o_drift_period(o_drift_period),
    .o_drift_target(o_drift_target),
    .o_drift_avg(o_drift_avg),
    .o_drift_thr(o_drift_thr),
    .o_failover_en(o_failover_en),
    .o_fcmd_primary(o_fcmd_primary),
    .o_failover_limit(o_failover_limit),
    .o_noise_first(o_noise_first),
    .o_noise_last(o_noise_last),
    .o_noise_period(o_noise_period),
    .o_noise_threshold(o_noise_threshold),
    .o_noise_automask(o_noise_automask),
    .o_noise_limit(o_noise_limit),
    .o_r3_latency(o_r3_latency),
    .o_r3_buffers(o_r3_buffers),
    .o_move_take(o_move_take),
    .o_swap(o_swap),
    .o_release(o_release),
    .o_clear(o_clear),
    .m_reg_rd(m_reg_rd),
    .m_reg_addr(m_reg_addr),
    .s_reg_ack(s_reg_ack),
    .s_reg_rdata(s_reg_rdata),
    .copy_a(copy_a),
    .copy_b(copy_b),
    .copy_c(copy_c),
    .differ(differ),
    .accept(u_commit.accept),
    .load_edge(u_commit.due_edge),
    .load_deskew(u_commit.due_deskew),
    .load_coinc(u_commit.due_coinc),
    .load_scan(u_commit.due_scan),
    .load_now(load_now),
    .load_move(|move_apply_ch),
    .load_bad((load_edge && edge_err) || (load_deskew && deskew_err) ||
              (load_coinc && parity_err[u_regs.R_ROAD_WIDTH]) ||
              (load_scan && parity_err[u_regs.R_HIST_BOARD]) || (load_now && any_err)),
    .bus_wait(u_read.bus_wait_reg),
    .read_busy(u_read.local_reg || u_read.stage_reg || u_read.bus_rd_reg || u_read.bus_wait_reg),
    .i2c_rd_valid(i2c_rd_valid),
    .i2c_tx_load     (u_i2c.scl_fall && !u_i2c.bus_start && !u_i2c.bus_stop &&
                      ((u_i2c.state_reg == 3'd2 && u_i2c.read_mode_reg) ||
                       (u_i2c.state_reg == 3'd5 && u_i2c.master_ack_reg && u_i2c.tx_low_reg))),
    .i2c_overflow(u_regs.i2c_park && u_regs.i2c_held_reg && !u_regs.i2c_drain),
    .fc_overflow(u_regs.fc_park && u_regs.fc_held_reg && !u_regs.fc_drain),
    .clr_late(u_regs.clr_late_reg),
    .clr_new(u_regs.first_clr || u_regs.second_clr)
);
