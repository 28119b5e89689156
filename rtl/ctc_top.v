// ===========================================================================
// ctc_top.v : Clarksdale-TTC digital core top level
// ===========================================================================
`include "ctc_defs.vh"

module ctc_top #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base and channel samples
    input wire                     i_bc_strobe,
    input wire [4*16*N_BOARDS-1:0] i_samples,

    // Fast commands, inputs A and B
    input wire        s_fcmd_valid,
    input wire [15:0] s_fcmd_frame,
    input wire        s_fcmd_b_valid,
    input wire [15:0] s_fcmd_b_frame,

    // I2C target
    input  wire [6:0] i_i2c_addr,
    input  wire       i_scl,
    input  wire       i_sda,
    output wire       o_sda_oe,

    // Trigger primitives
    output wire        m_trig_valid,
    output wire [11:0] m_trig_bcid,
    output wire [ 2:0] m_trig_count,
    output wire [23:0] m_trig_strip,
    output wire [15:0] m_trig_layers,
    output wire        m_trig_overflow,

    // Readout
    output wire [31:0] m_data,
    output wire        m_data_valid,
    output wire        m_data_last,
    input  wire        m_data_ready,
    output wire        m_busy,

    // Test pulses
    output wire [4*N_BOARDS-1:0] m_tp_samples
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);

  // -------------------------------------------------------------------------
  // Time base
  // -------------------------------------------------------------------------
  wire                           tb_run;
  wire [       `CTC_PHASE_W-1:0] tb_phase;
  wire [        `CTC_XING_W-1:0] tb_xing;
  wire                           tb_orbit;
  wire [        `CTC_BCID_W-1:0] tb_bcid;
  wire                           tb_strobe_err;
  wire [        `CTC_XING_W-1:0] hist_xing;
  wire [        `CTC_BCID_W-1:0] hist_bcid;

  // -------------------------------------------------------------------------
  // Active configuration
  // -------------------------------------------------------------------------
  wire [               N_CH-1:0] cfg_ch_mask;
  wire [             6*N_CH-1:0] cfg_ch_fine;
  wire [             4*N_CH-1:0] cfg_ch_coarse;
  wire [                    5:0] cfg_phase;
  wire [                    5:0] cfg_dead_time;
  wire [                    3:0] cfg_l1a_delay;
  wire [                    3:0] cfg_skew_a;
  wire [                    3:0] cfg_skew_b;
  wire [                    3:0] cfg_skew_sel;
  wire [         `CTC_LAT_W-1:0] cfg_l1_latency;
  wire [                    2:0] cfg_win_len;
  wire [                    2:0] cfg_win_pre;
  wire [        `CTC_L1ID_W-1:0] cfg_ecr_reset;
  wire [                    1:0] cfg_road_width;
  wire [                    4:0] cfg_busy_threshold;
  wire [           N_BOARDS-1:0] cfg_tp_board_mask;
  wire [         6*N_BOARDS-1:0] cfg_tp_fine;
  wire [         3*N_BOARDS-1:0] cfg_tp_coarse;
  wire [                    5:0] cfg_tp_width;
  wire [                    7:0] cfg_cal_count;
  wire [                    7:0] cfg_cal_spacing;
  wire [                    3:0] cfg_hist_board;
  wire                           cfg_stream_en;
  wire [`CTC_STREAM_SLOTS_W-1:0] cfg_stream_slots;
  wire                           cfg_drift_en;
  wire [        `CTC_BCID_W-1:0] cfg_gap_bcid;
  wire [`CTC_DRIFT_PERIOD_W-1:0] cfg_drift_period;
  wire [  `CTC_DRIFT_XING_W-1:0] cfg_drift_xing;
  wire [         `CTC_BIN_W-1:0] cfg_drift_target;
  wire [   `CTC_DRIFT_AVG_W-1:0] cfg_drift_avg;
  wire [   `CTC_DRIFT_THR_W-1:0] cfg_drift_threshold;
  wire [   `CTC_DRIFT_CAP_W-1:0] cfg_drift_capture;
  wire                           cfg_failover_en;
  wire                           cfg_fcmd_primary;
  wire [                    7:0] cfg_failover_limit;
  wire [        `CTC_BCID_W-1:0] cfg_noise_first;
  wire [        `CTC_BCID_W-1:0] cfg_noise_last;
  wire [`CTC_NOISE_PERIOD_W-1:0] cfg_noise_period;
  wire [   `CTC_NOISE_CNT_W-1:0] cfg_noise_threshold;
  wire                           cfg_noise_automask;
  wire [ `CTC_NOISE_LIMIT_W-1:0] cfg_noise_limit;
  wire [         `CTC_LAT_W-1:0] cfg_r3_latency;
  wire [  `CTC_R3_BUFFERS_W-1:0] cfg_r3_buffers;
  wire [               N_CH-1:0] cfg_auto_mask;
  wire                           cmd_swap;
  wire                           cmd_release;
  wire                           cmd_clear;
  wire                           cmd_noise_release;

  // -------------------------------------------------------------------------
  // Register read bus
  // -------------------------------------------------------------------------
  wire                           reg_rd;
  wire [                   15:0] reg_addr;
  wire                           timing_reg_ack;
  wire [                   15:0] timing_reg_rdata;
  wire                           deskew_reg_ack;
  wire [                   15:0] deskew_reg_rdata;
  wire                           l1buf_reg_ack;
  wire [                   15:0] l1buf_reg_rdata;
  wire                           derand_reg_ack;
  wire [                   15:0] derand_reg_rdata;
  wire                           tpgen_reg_ack;
  wire [                   15:0] tpgen_reg_rdata;
  wire                           scan_reg_ack;
  wire [                   15:0] scan_reg_rdata;
  wire                           drift_reg_ack;
  wire [                   15:0] drift_reg_rdata;
  wire                           noise_reg_ack;
  wire [                   15:0] noise_reg_rdata;
  wire                           reg_ack;
  wire [                   15:0] reg_rdata;

  // -------------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------------
  wire                           wr_valid;
  wire [                   15:0] wr_addr;
  wire [                   15:0] wr_data;
  wire                           l1a_valid;
  wire [        `CTC_L1ID_W-1:0] l1a_l1id;
  wire [        `CTC_XING_W-1:0] l1a_trig;
  wire [        `CTC_XING_W-1:0] l1a_first;
  wire [                    2:0] l1a_len;
  wire                           str_valid;
  wire [        `CTC_XING_W-1:0] str_first;
  wire [   `CTC_FRAME_LEN_W-1:0] str_len;
  wire [        `CTC_BCID_W-1:0] str_bcid;
  wire [   `CTC_FRAME_NUM_W-1:0] str_num;
  wire                           r3_valid;
  wire [        `CTC_XING_W-1:0] r3_trig;
  wire [     `CTC_R3_MASK_W-1:0] r3_mask;
  wire [      `CTC_R3_NUM_W-1:0] r3_num;
  wire                           r3_floss;
  wire                           tp_fire;
  wire                           cal_fire;
  wire                           tp_busy;

  // -------------------------------------------------------------------------
  // Drift tracking
  // -------------------------------------------------------------------------
  wire                           gap_fire;
  wire [           N_BOARDS-1:0] gap_mask;
  wire                           move_ready;
  wire [               N_CH-1:0] move_up;
  wire [               N_CH-1:0] move_dn;
  wire                           move_take;

  // -------------------------------------------------------------------------
  // Noise monitor
  // -------------------------------------------------------------------------
  wire                           mask_ready;
  wire [               N_CH-1:0] mask_new;
  wire                           mask_take;

  // -------------------------------------------------------------------------
  // Hit path
  // -------------------------------------------------------------------------
  wire [               N_CH-1:0] edge_hit;
  wire [             6*N_CH-1:0] edge_hit_fine;
  wire [        `CTC_XING_W-1:0] edge_xing;
  wire [               N_CH-1:0] edge_done;
  wire [             6*N_CH-1:0] edge_done_tot;
  wire [               N_CH-1:0] edge_done_double;

  wire                           map_valid;
  wire [        `CTC_BCID_W-1:0] map_bcid;
  wire [               N_CH-1:0] map_bits;

  wire                           rec_valid;
  wire [        `CTC_XING_W-1:0] rec_xing;
  wire [              REC_W-1:0] rec_data;

  wire                           pop_valid;
  wire [        `CTC_XING_W-1:0] pop_xing;
  wire [               N_CH-1:0] pop_hit;
  wire [             6*N_CH-1:0] pop_fine;

  // -------------------------------------------------------------------------
  // Level-1 path
  // -------------------------------------------------------------------------
  wire                           l1rd_valid;
  wire                           l1rd_ready;
  wire [        `CTC_XING_W-1:0] l1rd_xing;
  wire                           l1rsp_valid;
  wire [              REC_W-1:0] l1rsp_rec;
  wire [    `CTC_REC_FLAG_W-1:0] l1rsp_flags;

  wire [                    2:0] request_admit;

  wire                           mrec_valid;
  wire                           mrec_ready;
  wire [              REC_W-1:0] mrec_data;
  wire [    `CTC_REC_FLAG_W-1:0] mrec_flags;
  wire                           mrec_last;
  wire [        `CTC_BCID_W-1:0] mrec_bcid;
  wire                           mrec_bcid_na;

  wire                           tbc_valid;
  wire [        `CTC_XING_W-1:0] tbc_trig;
  wire [        15*N_BOARDS-1:0] tbc_counts;

  wire                           desc_valid;
  wire                           desc_ready;
  wire [        `CTC_L1ID_W-1:0] desc_l1id;
  wire [        `CTC_BCID_W-1:0] desc_bcid;
  wire [         `CTC_EVF_W-1:0] desc_flags;
  wire [                    2:0] desc_len;
  wire [     `CTC_SLOT_ID_W-1:0] desc_slot;
  wire [       `CTC_WIN_MAX-1:0] desc_keep;
  wire [       `CTC_WIN_MAX-1:0] desc_xing_only;
  wire [     `CTC_RUN_CNT_W-1:0] desc_count;
  wire                           desc_frame;
  wire                           start_valid;
  wire                           drd_valid;
  wire [     `CTC_SLOT_ID_W-1:0] drd_slot;
  wire [                    2:0] drd_pos;
  wire                           drsp_valid;
  wire [              REC_W-1:0] drsp_rec;
  wire [    `CTC_REC_FLAG_W-1:0] drsp_flags;
  wire                           free_valid;
  wire [     `CTC_SLOT_ID_W-1:0] free_slot;

  // -------------------------------------------------------------------------
  // Regional readout packets
  // -------------------------------------------------------------------------
  wire                           pkt_valid;
  wire                           pkt_ready;
  wire [      `CTC_R3_NUM_W-1:0] pkt_num;
  wire [     `CTC_R3_MASK_W-1:0] pkt_mask;
  wire [        `CTC_BCID_W-1:0] pkt_bcid;
  wire [         `CTC_PKF_W-1:0] pkt_flags;
  wire [       `CTC_COUNT_W-1:0] pkt_count;
  wire [      `CTC_R3_BUF_W-1:0] pkt_buf;
  wire                           drd_buf;
  wire                           pfree_valid;
  wire [      `CTC_R3_BUF_W-1:0] pfree_buf;

  // -------------------------------------------------------------------------
  // Fast commands and timing
  // -------------------------------------------------------------------------
  ctc_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_bc_strobe     (i_bc_strobe),
      .s_fcmd_valid    (s_fcmd_valid),
      .s_fcmd_frame    (s_fcmd_frame),
      .s_fcmd_b_valid  (s_fcmd_b_valid),
      .s_fcmd_b_frame  (s_fcmd_b_frame),
      .i_failover_en   (cfg_failover_en),
      .i_fcmd_primary  (cfg_fcmd_primary),
      .i_failover_limit(cfg_failover_limit),
      .i_l1a_delay     (cfg_l1a_delay),
      .i_skew_a        (cfg_skew_a),
      .i_skew_b        (cfg_skew_b),
      .i_skew_sel      (cfg_skew_sel),
      .i_l1_latency    (cfg_l1_latency),
      .i_win_len       (cfg_win_len),
      .i_win_pre       (cfg_win_pre),
      .i_ecr_reset     (cfg_ecr_reset),
      .i_stream_en     (cfg_stream_en),
      .i_r3_latency    (cfg_r3_latency),
      .o_run           (tb_run),
      .o_phase         (tb_phase),
      .o_xing          (tb_xing),
      .o_bcid          (tb_bcid),
      .o_orbit         (tb_orbit),
      .o_strobe_err    (tb_strobe_err),
      .i_hist_xing     (hist_xing),
      .o_hist_bcid     (hist_bcid),
      .m_l1a_valid     (l1a_valid),
      .m_l1a_l1id      (l1a_l1id),
      .m_l1a_trig      (l1a_trig),
      .m_l1a_first     (l1a_first),
      .m_l1a_len       (l1a_len),
      .m_str_valid     (str_valid),
      .m_str_first     (str_first),
      .m_str_len       (str_len),
      .m_str_bcid      (str_bcid),
      .m_str_num       (str_num),
      .m_r3_valid      (r3_valid),
      .m_r3_trig       (r3_trig),
      .m_r3_mask       (r3_mask),
      .m_r3_num        (r3_num),
      .m_r3_floss      (r3_floss),
      .o_tp            (tp_fire),
      .o_cal           (cal_fire),
      .m_wr_valid      (wr_valid),
      .m_wr_addr       (wr_addr),
      .m_wr_data       (wr_data),
      .i_clear         (cmd_clear),
      .i_reg_rd        (reg_rd),
      .i_reg_addr      (reg_addr),
      .o_reg_ack       (timing_reg_ack),
      .o_reg_rdata     (timing_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------
  ctc_cfg #(
      .N_BOARDS(N_BOARDS)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_i2c_addr       (i_i2c_addr),
      .i_scl            (i_scl),
      .i_sda            (i_sda),
      .o_sda_oe         (o_sda_oe),
      .s_wr_valid       (wr_valid),
      .s_wr_addr        (wr_addr),
      .s_wr_data        (wr_data),
      .i_run            (tb_run),
      .i_orbit          (tb_orbit),
      .o_ch_mask        (cfg_ch_mask),
      .o_ch_fine        (cfg_ch_fine),
      .o_ch_coarse      (cfg_ch_coarse),
      .o_phase          (cfg_phase),
      .o_dead_time      (cfg_dead_time),
      .o_l1a_delay      (cfg_l1a_delay),
      .o_skew_a         (cfg_skew_a),
      .o_skew_b         (cfg_skew_b),
      .o_skew_sel       (cfg_skew_sel),
      .o_l1_latency     (cfg_l1_latency),
      .o_win_len        (cfg_win_len),
      .o_win_pre        (cfg_win_pre),
      .o_ecr_reset      (cfg_ecr_reset),
      .o_road_width     (cfg_road_width),
      .o_busy_threshold (cfg_busy_threshold),
      .o_tp_board_mask  (cfg_tp_board_mask),
      .o_tp_fine        (cfg_tp_fine),
      .o_tp_coarse      (cfg_tp_coarse),
      .o_tp_width       (cfg_tp_width),
      .o_cal_count      (cfg_cal_count),
      .o_cal_spacing    (cfg_cal_spacing),
      .o_hist_board     (cfg_hist_board),
      .o_stream_en      (cfg_stream_en),
      .o_stream_slots   (cfg_stream_slots),
      .o_drift_en       (cfg_drift_en),
      .o_gap_bcid       (cfg_gap_bcid),
      .o_drift_period   (cfg_drift_period),
      .o_drift_xing     (cfg_drift_xing),
      .o_drift_target   (cfg_drift_target),
      .o_drift_avg      (cfg_drift_avg),
      .o_drift_thr      (cfg_drift_threshold),
      .o_drift_capture  (cfg_drift_capture),
      .o_failover_en    (cfg_failover_en),
      .o_fcmd_primary   (cfg_fcmd_primary),
      .o_failover_limit (cfg_failover_limit),
      .o_noise_first    (cfg_noise_first),
      .o_noise_last     (cfg_noise_last),
      .o_noise_period   (cfg_noise_period),
      .o_noise_threshold(cfg_noise_threshold),
      .o_noise_automask (cfg_noise_automask),
      .o_noise_limit    (cfg_noise_limit),
      .o_r3_latency     (cfg_r3_latency),
      .o_r3_buffers     (cfg_r3_buffers),
      .i_mask_ready     (mask_ready),
      .i_mask_new       (mask_new),
      .o_mask_take      (mask_take),
      .o_auto_mask      (cfg_auto_mask),
      .i_move_ready     (move_ready),
      .i_move_up        (move_up),
      .i_move_dn        (move_dn),
      .o_move_take      (move_take),
      .o_swap           (cmd_swap),
      .o_release        (cmd_release),
      .o_clear          (cmd_clear),
      .o_noise_release  (cmd_noise_release),
      .m_reg_rd         (reg_rd),
      .m_reg_addr       (reg_addr),
      .s_reg_ack        (reg_ack),
      .s_reg_rdata      (reg_rdata)
  );

  // Units answer only their own addresses, so the read bus is an OR
  assign reg_ack   = timing_reg_ack | deskew_reg_ack | l1buf_reg_ack |
                     derand_reg_ack | tpgen_reg_ack | scan_reg_ack |
                     drift_reg_ack | noise_reg_ack;
  assign reg_rdata = timing_reg_rdata | deskew_reg_rdata | l1buf_reg_rdata |
                     derand_reg_rdata | tpgen_reg_rdata | scan_reg_rdata |
                     drift_reg_rdata | noise_reg_rdata;

  // -------------------------------------------------------------------------
  // Edge extraction
  // -------------------------------------------------------------------------
  ctc_edge #(
      .N_CH(N_CH)
  ) u_edge (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_samples    (i_samples),
      .i_run        (tb_run),
      .i_phase      (tb_phase),
      .i_xing       (tb_xing),
      .i_ch_mask    (cfg_ch_mask),
      .i_dead_time  (cfg_dead_time),
      .o_hit        (edge_hit),
      .o_hit_fine   (edge_hit_fine),
      .o_xing       (edge_xing),
      .o_done       (edge_done),
      .o_done_tot   (edge_done_tot),
      .o_done_double(edge_done_double)
  );

  // -------------------------------------------------------------------------
  // Deskew, pending queues and crossing close
  // -------------------------------------------------------------------------
  ctc_deskew #(
      .N_BOARDS(N_BOARDS)
  ) u_deskew (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_run        (tb_run),
      .i_phase      (tb_phase),
      .i_xing       (tb_xing),
      .i_hit        (edge_hit),
      .i_hit_fine   (edge_hit_fine),
      .i_hit_xing   (edge_xing),
      .i_done       (edge_done),
      .i_done_tot   (edge_done_tot),
      .i_done_double(edge_done_double),
      .i_ch_fine    (cfg_ch_fine),
      .i_ch_coarse  (cfg_ch_coarse),
      .i_phase_off  (cfg_phase),
      .o_hist_xing  (hist_xing),
      .i_hist_bcid  (hist_bcid),
      .m_map_valid  (map_valid),
      .m_map_xing   (),
      .m_map_bcid   (map_bcid),
      .m_map        (map_bits),
      .m_rec_valid  (rec_valid),
      .m_rec_xing   (rec_xing),
      .m_rec        (rec_data),
      .m_pop_valid  (pop_valid),
      .m_pop_xing   (pop_xing),
      .m_pop_hit    (pop_hit),
      .m_pop_fine   (pop_fine),
      .i_clear      (cmd_clear),
      .i_reg_rd     (reg_rd),
      .i_reg_addr   (reg_addr),
      .o_reg_ack    (deskew_reg_ack),
      .o_reg_rdata  (deskew_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Coincidence
  // -------------------------------------------------------------------------
  ctc_coinc #(
      .N_BOARDS(N_BOARDS)
  ) u_coinc (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_map_valid    (map_valid),
      .s_map_bcid     (map_bcid),
      .s_map          (map_bits),
      .i_road_width   (cfg_road_width),
      .m_trig_valid   (m_trig_valid),
      .m_trig_bcid    (m_trig_bcid),
      .m_trig_count   (m_trig_count),
      .m_trig_strip   (m_trig_strip),
      .m_trig_layers  (m_trig_layers),
      .m_trig_overflow(m_trig_overflow)
  );

  // -------------------------------------------------------------------------
  // Level-1 buffer
  // -------------------------------------------------------------------------
  ctc_l1buf #(
      .N_BOARDS(N_BOARDS)
  ) u_l1buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_xing (rec_xing),
      .s_rec      (rec_data),
      .s_rd_valid (l1rd_valid),
      .s_rd_ready (l1rd_ready),
      .s_rd_xing  (l1rd_xing),
      .m_rd_valid (l1rsp_valid),
      .m_rd_rec   (l1rsp_rec),
      .m_rd_flags (l1rsp_flags),
      .i_clear    (cmd_clear),
      .i_reg_rd   (reg_rd),
      .i_reg_addr (reg_addr),
      .o_reg_ack  (l1buf_reg_ack),
      .o_reg_rdata(l1buf_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Trigger matcher
  // -------------------------------------------------------------------------
  ctc_match #(
      .N_BOARDS(N_BOARDS)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_l1a_valid  (l1a_valid),
      .s_l1a_trig   (l1a_trig),
      .s_l1a_first  (l1a_first),
      .s_l1a_len    (l1a_len),
      .s_str_valid  (str_valid),
      .s_str_first  (str_first),
      .s_str_len    (str_len),
      .s_str_bcid   (str_bcid),
      .s_r3_valid   (r3_valid),
      .s_r3_trig    (r3_trig),
      .i_admit      (request_admit),
      .m_rd_valid   (l1rd_valid),
      .m_rd_ready   (l1rd_ready),
      .m_rd_xing    (l1rd_xing),
      .s_rd_valid   (l1rsp_valid),
      .s_rd_rec     (l1rsp_rec),
      .s_rd_flags   (l1rsp_flags),
      .m_rec_valid  (mrec_valid),
      .m_rec_ready  (mrec_ready),
      .m_rec        (mrec_data),
      .m_rec_flags  (mrec_flags),
      .m_rec_last   (mrec_last),
      .m_rec_bcid   (mrec_bcid),
      .m_rec_bcid_na(mrec_bcid_na),
      .m_tb_valid   (tbc_valid),
      .m_tb_trig    (tbc_trig),
      .m_tb_counts  (tbc_counts)
  );

  // -------------------------------------------------------------------------
  // Derandomizer
  // -------------------------------------------------------------------------
  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (tb_phase),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (str_valid),
      .s_str_num       (str_num),
      .s_r3_valid      (r3_valid),
      .s_r3_num        (r3_num),
      .s_r3_mask       (r3_mask),
      .s_r3_floss      (r3_floss),
      .o_admit         (request_admit),
      .s_rec_valid     (mrec_valid),
      .s_rec_ready     (mrec_ready),
      .s_rec           (mrec_data),
      .s_rec_flags     (mrec_flags),
      .s_rec_last      (mrec_last),
      .s_rec_bcid      (mrec_bcid),
      .s_rec_bcid_na   (mrec_bcid_na),
      .i_busy_threshold(cfg_busy_threshold),
      .i_stream_slots  (cfg_stream_slots),
      .i_r3_buffers    (cfg_r3_buffers),
      .m_desc_valid    (desc_valid),
      .m_desc_ready    (desc_ready),
      .m_desc_l1id     (desc_l1id),
      .m_desc_bcid     (desc_bcid),
      .m_desc_flags    (desc_flags),
      .m_desc_len      (desc_len),
      .m_desc_slot     (desc_slot),
      .m_desc_keep     (desc_keep),
      .m_desc_xing_only(desc_xing_only),
      .m_desc_count    (desc_count),
      .m_desc_frame    (desc_frame),
      .m_pkt_valid     (pkt_valid),
      .m_pkt_ready     (pkt_ready),
      .m_pkt_num       (pkt_num),
      .m_pkt_mask      (pkt_mask),
      .m_pkt_bcid      (pkt_bcid),
      .m_pkt_flags     (pkt_flags),
      .m_pkt_count     (pkt_count),
      .m_pkt_buf       (pkt_buf),
      .s_drd_valid     (drd_valid),
      .s_drd_slot      (drd_slot),
      .s_drd_pos       (drd_pos),
      .s_drd_buf       (drd_buf),
      .m_drd_valid     (drsp_valid),
      .m_drd_rec       (drsp_rec),
      .m_drd_flags     (drsp_flags),
      .s_free_valid    (free_valid),
      .s_free_slot     (free_slot),
      .s_pfree_valid   (pfree_valid),
      .s_pfree_buf     (pfree_buf),
      .s_start_valid   (start_valid),
      .o_busy          (m_busy),
      .i_clear         (cmd_clear),
      .i_reg_rd        (reg_rd),
      .i_reg_addr      (reg_addr),
      .o_reg_ack       (derand_reg_ack),
      .o_reg_rdata     (derand_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Readout packer
  // -------------------------------------------------------------------------
  ctc_pack #(
      .N_BOARDS(N_BOARDS)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_desc_valid    (desc_valid),
      .s_desc_ready    (desc_ready),
      .s_desc_l1id     (desc_l1id),
      .s_desc_bcid     (desc_bcid),
      .s_desc_flags    (desc_flags),
      .s_desc_len      (desc_len),
      .s_desc_slot     (desc_slot),
      .s_desc_keep     (desc_keep),
      .s_desc_xing_only(desc_xing_only),
      .s_desc_count    (desc_count),
      .s_desc_frame    (desc_frame),
      .s_pkt_valid     (pkt_valid),
      .s_pkt_ready     (pkt_ready),
      .s_pkt_num       (pkt_num),
      .s_pkt_mask      (pkt_mask),
      .s_pkt_bcid      (pkt_bcid),
      .s_pkt_flags     (pkt_flags),
      .s_pkt_count     (pkt_count),
      .s_pkt_buf       (pkt_buf),
      .m_drd_valid     (drd_valid),
      .m_drd_slot      (drd_slot),
      .m_drd_pos       (drd_pos),
      .m_drd_buf       (drd_buf),
      .s_drd_valid     (drsp_valid),
      .s_drd_rec       (drsp_rec),
      .s_drd_flags     (drsp_flags),
      .m_free_valid    (free_valid),
      .m_free_slot     (free_slot),
      .m_pfree_valid   (pfree_valid),
      .m_pfree_buf     (pfree_buf),
      .m_start_valid   (start_valid),
      .m_data          (m_data),
      .m_data_valid    (m_data_valid),
      .m_data_last     (m_data_last),
      .m_data_ready    (m_data_ready)
  );

  // -------------------------------------------------------------------------
  // Test pulses
  // -------------------------------------------------------------------------
  ctc_tpgen #(
      .N_BOARDS(N_BOARDS)
  ) u_tpgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_run          (tb_run),
      .i_phase        (tb_phase),
      .i_tp           (tp_fire),
      .i_cal          (cal_fire),
      .i_bcid         (tb_bcid),
      .i_orbit        (tb_orbit),
      .i_drift_en     (cfg_drift_en),
      .i_gap_bcid     (cfg_gap_bcid),
      .i_drift_period (cfg_drift_period),
      .i_drift_xing   (cfg_drift_xing),
      .i_moves_waiting(move_ready),
      .o_gap_fire     (gap_fire),
      .o_gap_mask     (gap_mask),
      .i_tp_board_mask(cfg_tp_board_mask),
      .i_tp_fine      (cfg_tp_fine),
      .i_tp_coarse    (cfg_tp_coarse),
      .i_tp_width     (cfg_tp_width),
      .i_cal_count    (cfg_cal_count),
      .i_cal_spacing  (cfg_cal_spacing),
      .m_tp_samples   (m_tp_samples),
      .o_busy         (tp_busy),
      .i_clear        (cmd_clear),
      .i_reg_rd       (reg_rd),
      .i_reg_addr     (reg_addr),
      .o_reg_ack      (tpgen_reg_ack),
      .o_reg_rdata    (tpgen_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Timing-scan monitor
  // -------------------------------------------------------------------------
  ctc_scanmon #(
      .N_BOARDS(N_BOARDS)
  ) u_scanmon (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_pop_valid (pop_valid),
      .s_pop_xing  (pop_xing),
      .s_pop_hit   (pop_hit),
      .s_pop_fine  (pop_fine),
      .s_rec_valid (rec_valid),
      .s_rec_xing  (rec_xing),
      .s_rec       (rec_data),
      .s_tb_valid  (tbc_valid),
      .s_tb_trig   (tbc_trig),
      .s_tb_counts (tbc_counts),
      .i_hist_board(cfg_hist_board),
      .i_swap      (cmd_swap),
      .i_release   (cmd_release),
      .i_clear     (cmd_clear),
      .i_reg_rd    (reg_rd),
      .i_reg_addr  (reg_addr),
      .o_reg_ack   (scan_reg_ack),
      .o_reg_rdata (scan_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Drift tracker
  // -------------------------------------------------------------------------
  ctc_drift #(
      .N_BOARDS(N_BOARDS)
  ) u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_run         (tb_run),
      .i_phase       (tb_phase),
      .i_xing        (tb_xing),
      .i_orbit       (tb_orbit),
      .i_strobe_err  (tb_strobe_err),
      .i_gap_fire    (gap_fire),
      .i_gap_mask    (gap_mask),
      .s_pop_valid   (pop_valid),
      .s_pop_xing    (pop_xing),
      .s_pop_hit     (pop_hit),
      .s_pop_fine    (pop_fine),
      .i_drift_en    (cfg_drift_en),
      .i_phase_off   (cfg_phase),
      .i_drift_xing  (cfg_drift_xing),
      .i_drift_target(cfg_drift_target),
      .i_drift_avg   (cfg_drift_avg),
      .i_drift_thr   (cfg_drift_threshold),
      .i_drift_cap   (cfg_drift_capture),
      .o_move_ready  (move_ready),
      .o_move_up     (move_up),
      .o_move_dn     (move_dn),
      .i_move_take   (move_take),
      .i_clear       (cmd_clear),
      .i_reg_rd      (reg_rd),
      .i_reg_addr    (reg_addr),
      .o_reg_ack     (drift_reg_ack),
      .o_reg_rdata   (drift_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // Noise monitor
  // -------------------------------------------------------------------------
  ctc_noise #(
      .N_BOARDS(N_BOARDS)
  ) u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_samples        (i_samples),
      .i_run            (tb_run),
      .i_phase          (tb_phase),
      .i_bcid           (tb_bcid),
      .i_orbit          (tb_orbit),
      .i_tp_busy        (tp_busy),
      .i_noise_first    (cfg_noise_first),
      .i_noise_last     (cfg_noise_last),
      .i_noise_period   (cfg_noise_period),
      .i_noise_threshold(cfg_noise_threshold),
      .i_noise_automask (cfg_noise_automask),
      .i_noise_limit    (cfg_noise_limit),
      .i_auto_mask      (cfg_auto_mask),
      .o_mask_ready     (mask_ready),
      .o_mask_new       (mask_new),
      .i_mask_take      (mask_take),
      .i_release        (cmd_noise_release),
      .i_clear          (cmd_clear),
      .i_reg_rd         (reg_rd),
      .i_reg_addr       (reg_addr),
      .o_reg_ack        (noise_reg_ack),
      .o_reg_rdata      (noise_reg_rdata)
  );

endmodule
