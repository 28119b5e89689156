// =============================================================================
// ctc_fv_stream.sv : streaming readout proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_stream #(
    parameter N_BOARDS = 4
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               str_request,
    input wire [       `CTC_FRAME_LEN_W-1:0] str_len_raw,
    input wire [            `CTC_BCID_W-1:0] str_bcid,
    input wire                               l1a_request,
    input wire [            `CTC_XING_W-1:0] l1a_trig,
    input wire [         `CTC_WIN_LEN_W-1:0] l1a_len_raw,
    input wire [         `CTC_WIN_LEN_W-1:0] l1a_pre_raw,
    input wire [           `CTC_PHASE_W-1:0] write_phase,
    input wire                               rd_ready_raw,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] rd_rec,
    input wire [        `CTC_REC_FLAG_W-1:0] rd_flags,
    input wire [        `CTC_BUSY_THR_W-1:0] busy_threshold_raw,
    input wire [    `CTC_STREAM_SLOTS_W-1:0] stream_slots_raw,
    input wire                               data_ready,
    input wire                               pick
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam PHASE_W = `CTC_PHASE_W;
  localparam XING_W = `CTC_XING_W;
  localparam LEN_W = `CTC_FRAME_LEN_W;
  localparam WIN_W = `CTC_WIN_LEN_W;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam NUM_W = `CTC_FRAME_NUM_W;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam FLAG_W = `CTC_REC_FLAG_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam THR_W = `CTC_BUSY_THR_W;
  localparam SLOTS_W = `CTC_STREAM_SLOTS_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;

  // Port phases of the releases, and the level-1 answer delay
  localparam [PHASE_W-1:0] STREAM_PHASE = 4'd1;
  localparam [PHASE_W-1:0] L1A_PHASE = 4'd3;
  localparam [PHASE_W-1:0] LAST_PHASE = 4'd9;
  localparam READ_LATENCY = 3;

  // Admission bits of the derandomizer
  localparam ADMIT_STR = 0;
  localparam ADMIT_L1A = 1;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  // The phase input of the derandomizer runs one cycle behind the port phase
  // kept here, as the timing unit's does.
  reg               init_reg = 1'b1;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] write_phase_reg;

  wire [PHASE_W-1:0] unit_phase = (phase_reg == 4'd0) ? LAST_PHASE : phase_reg - 1'b1;

  always @(posedge clk) begin
    init_reg  <= 1'b0;
    phase_reg <= (!rst_n || phase_reg == LAST_PHASE) ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
    if (!rst_n) write_phase_reg <= (write_phase > LAST_PHASE) ? LAST_PHASE : write_phase;
  end

  // ---------------------------------------------------------------------------
  // Request source
  // ---------------------------------------------------------------------------
  // At most one stream request and one L1A per crossing, the stream request
  // at (r,1) and the L1A at (r,3). Lengths and window offsets are folded
  // into their legal ranges, so every free value is a legal request.
  // Frames tile the crossings, so a frame is no longer than the crossings
  // since the last stream request, and it ends CTC_STREAM_LAG crossings
  // before its release. Without this the reads outrun the level-1 buffer
  // and the matcher queue fills.
  reg [NUM_W-1:0]  frame_num_reg;
  reg [L1ID_W-1:0] l1id_reg;
  reg [XING_W-1:0] xing_reg;
  reg [LEN_W-1:0]  since_reg;

  wire             str_valid = rst_n && str_request && phase_reg == STREAM_PHASE &&
      since_reg != 3'd0;
  wire [LEN_W-1:0] str_wanted = (str_len_raw == 3'd0) ? 3'd1 :
      (str_len_raw > `CTC_FRAME_XINGS) ? `CTC_FRAME_XINGS : str_len_raw;
  wire [LEN_W-1:0] str_len = (str_wanted > since_reg) ? since_reg : str_wanted;
  wire [XING_W-1:0] str_first = xing_reg - `CTC_STREAM_LAG -
      {{(XING_W - LEN_W) {1'b0}}, str_len} + 1'b1;

  wire             l1a_valid = rst_n && l1a_request && phase_reg == L1A_PHASE;
  wire [WIN_W-1:0] l1a_len = (l1a_len_raw == 3'd0) ? 3'd1 :
      (l1a_len_raw > `CTC_WIN_MAX) ? `CTC_WIN_MAX : l1a_len_raw;
  wire [WIN_W-1:0] l1a_pre = (l1a_pre_raw >= l1a_len) ? l1a_len - 1'b1 : l1a_pre_raw;
  wire [XING_W-1:0] l1a_first = l1a_trig - {{(XING_W - WIN_W) {1'b0}}, l1a_pre};

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_num_reg <= {NUM_W{1'b0}};
      l1id_reg      <= {L1ID_W{1'b0}};
      xing_reg      <= {XING_W{1'b0}};
      since_reg     <= `CTC_FRAME_XINGS;
    end else begin
      if (str_valid) frame_num_reg <= frame_num_reg + 1'b1;
      if (l1a_valid) l1id_reg <= l1id_reg + 1'b1;
      if (phase_reg == LAST_PHASE) xing_reg <= xing_reg + 1'b1;
      if (str_valid) since_reg <= 3'd0;
      else if (phase_reg == LAST_PHASE && since_reg != `CTC_FRAME_XINGS) since_reg <= since_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  wire [  THR_W-1:0] busy_threshold = (busy_threshold_raw > 5'd16) ? 5'd16 : busy_threshold_raw;
  wire [SLOTS_W-1:0] stream_slots = (stream_slots_raw > 5'd16) ? 5'd16 : stream_slots_raw;

  // ---------------------------------------------------------------------------
  // Level-1 buffer
  // ---------------------------------------------------------------------------
  // Reads are refused at most in the write phase, and each accepted read is
  // answered READ_LATENCY cycles later with free contents.
  wire                    rd_valid;
  wire [      XING_W-1:0] rd_xing;
  wire                    rd_ready = rd_ready_raw || phase_reg != write_phase_reg;
  reg  [READ_LATENCY-1:0] answer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_reg <= {READ_LATENCY{1'b0}};
    end else begin
      answer_reg <= {answer_reg[READ_LATENCY-2:0], rd_valid & rd_ready};
    end
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  wire                   rec_valid;
  wire                   rec_ready;
  wire [      REC_W-1:0] rec_data;
  wire [     FLAG_W-1:0] rec_flags;
  wire                   rec_last;
  wire [     BCID_W-1:0] rec_bcid;
  wire                   rec_bcid_na;
  wire                   tb_valid;
  wire [     XING_W-1:0] tb_trig;
  wire [15*N_BOARDS-1:0] tb_counts;
  wire [            2:0] admit;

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
      .s_r3_valid   (1'b0),
      .s_r3_trig    ({XING_W{1'b0}}),
      .i_admit      (admit),
      .m_rd_valid   (rd_valid),
      .m_rd_ready   (rd_ready),
      .m_rd_xing    (rd_xing),
      .s_rd_valid   (answer_reg[READ_LATENCY-1]),
      .s_rd_rec     (rd_rec),
      .s_rd_flags   (rd_flags),
      .m_rec_valid  (rec_valid),
      .m_rec_ready  (rec_ready),
      .m_rec        (rec_data),
      .m_rec_flags  (rec_flags),
      .m_rec_last   (rec_last),
      .m_rec_bcid   (rec_bcid),
      .m_rec_bcid_na(rec_bcid_na),
      .m_tb_valid   (tb_valid),
      .m_tb_trig    (tb_trig),
      .m_tb_counts  (tb_counts)
  );

  wire                    desc_valid;
  wire                    desc_ready;
  wire [      L1ID_W-1:0] desc_l1id;
  wire [      BCID_W-1:0] desc_bcid;
  wire [  `CTC_EVF_W-1:0] desc_flags;
  wire [             2:0] desc_len;
  wire [      SLOT_W-1:0] desc_slot;
  wire [`CTC_WIN_MAX-1:0] desc_keep;
  wire [`CTC_WIN_MAX-1:0] desc_xing_only;
  wire [     COUNT_W-1:0] desc_count;
  wire                    desc_frame;
  wire                    drd_valid;
  wire [      SLOT_W-1:0] drd_slot;
  wire [             2:0] drd_pos;
  wire                    drsp_valid;
  wire [       REC_W-1:0] drsp_rec;
  wire [      FLAG_W-1:0] drsp_flags;
  wire                    free_valid;
  wire [      SLOT_W-1:0] free_slot;
  wire                    start_valid;
  wire                    busy;
  wire                    reg_ack;
  wire [ `CTC_REG_DW-1:0] reg_rdata;
  wire                    pkt_valid;
  wire                    pkt_ready;
  wire [`CTC_R3_NUM_W-1:0] pkt_num;
  wire [`CTC_R3_MASK_W-1:0] pkt_mask;
  wire [      BCID_W-1:0] pkt_bcid;
  wire [  `CTC_PKF_W-1:0] pkt_flags;
  wire [`CTC_COUNT_W-1:0] pkt_count;
  wire [`CTC_R3_BUF_W-1:0] pkt_buf;
  wire                    drd_buf;
  wire                    pfree_valid;
  wire [`CTC_R3_BUF_W-1:0] pfree_buf;

  // The lost-frame count is read in every cycle. CMD.CLEAR is never given,
  // because it would reset the count that the properties follow.
  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (unit_phase),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1id_reg),
      .s_str_valid     (str_valid),
      .s_str_num       (frame_num_reg),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           (rec_data),
      .s_rec_flags     (rec_flags),
      .s_rec_last      (rec_last),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (rec_bcid_na),
      .i_busy_threshold(busy_threshold),
      .i_stream_slots  (stream_slots),
      .s_r3_valid      (1'b0),
      .s_r3_num        ({`CTC_R3_NUM_W{1'b0}}),
      .s_r3_mask       ({`CTC_R3_MASK_W{1'b0}}),
      .s_r3_floss      (1'b0),
      .o_admit         (admit),
      .i_r3_buffers    (5'd8),
      .m_pkt_valid     (pkt_valid),
      .m_pkt_ready     (pkt_ready),
      .m_pkt_num       (pkt_num),
      .m_pkt_mask      (pkt_mask),
      .m_pkt_bcid      (pkt_bcid),
      .m_pkt_flags     (pkt_flags),
      .m_pkt_count     (pkt_count),
      .m_pkt_buf       (pkt_buf),
      .s_drd_buf       (drd_buf),
      .s_pfree_valid   (pfree_valid),
      .s_pfree_buf     (pfree_buf),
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
      .s_drd_valid     (drd_valid),
      .s_drd_slot      (drd_slot),
      .s_drd_pos       (drd_pos),
      .m_drd_valid     (drsp_valid),
      .m_drd_rec       (drsp_rec),
      .m_drd_flags     (drsp_flags),
      .s_free_valid    (free_valid),
      .s_free_slot     (free_slot),
      .s_start_valid   (start_valid),
      .o_busy          (busy),
      .i_clear         (1'b0),
      .i_reg_rd        (1'b1),
      .i_reg_addr      (`CTC_A_STREAM_LOST_CNT),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata)
  );

  wire [`CTC_WORD_W-1:0] data;
  wire                   data_valid;
  wire                   data_last;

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
      .m_drd_buf       (drd_buf),
      .m_pfree_valid   (pfree_valid),
      .m_pfree_buf     (pfree_buf),
      .m_drd_valid     (drd_valid),
      .m_drd_slot      (drd_slot),
      .m_drd_pos       (drd_pos),
      .s_drd_valid     (drsp_valid),
      .s_drd_rec       (drsp_rec),
      .s_drd_flags     (drsp_flags),
      .m_free_valid    (free_valid),
      .m_free_slot     (free_slot),
      .m_start_valid   (start_valid),
      .m_data          (data),
      .m_data_valid    (data_valid),
      .m_data_last     (data_last),
      .m_data_ready    (data_ready)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Proofs start in reset. Everything else is legal by construction above,
  // so the harness runs unchanged in the simulator.
  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) begin
      assert (phase_reg <= LAST_PHASE);
      assert (write_phase_reg <= LAST_PHASE);
    end
  end

  // Crossings here are never cut short, so no request is refused
  a_fv_stream_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(str_valid && !admit[ADMIT_STR]) && !(l1a_valid && !admit[ADMIT_L1A]))
  else $error("stream: request refused in a crossing of full length");

endmodule
