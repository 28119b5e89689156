// =============================================================================
// ctc_fv_r3_derand.sv : derandomizer proof harness of regional readout
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_r3_derand #(
    parameter N_BOARDS = 4
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               l1a_valid,
    input wire [            `CTC_L1ID_W-1:0] l1a_l1id,
    input wire                               str_valid,
    input wire [       `CTC_FRAME_NUM_W-1:0] str_num,
    input wire                               r3_valid,
    input wire [         `CTC_R3_MASK_W-1:0] r3_mask,
    input wire                               r3_floss,
    input wire [          `CTC_R3_NUM_W-1:0] r3_first,
    input wire [      `CTC_R3_BUFFERS_W-1:0] r3_buffers,
    input wire [    `CTC_STREAM_SLOTS_W-1:0] stream_slots,
    input wire [        `CTC_BUSY_THR_W-1:0] busy_threshold,
    input wire [          `CTC_PHASE_W-1:0] phase_first,
    input wire                               rec_valid,
    input wire [        `CTC_REC_FLAG_W-1:0] rec_flags,
    input wire                               rec_last,
    input wire [            `CTC_BCID_W-1:0] rec_bcid,
    input wire                               rec_bcid_na,
    input wire                               desc_ready,
    input wire                               pkt_ready,
    input wire                               drd_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] drd_slot,
    input wire [                        2:0] drd_pos,
    input wire                               drd_buf,
    input wire                               free_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] free_slot,
    input wire                               pfree_valid,
    input wire [          `CTC_R3_BUF_W-1:0] pfree_buf,
    input wire                               start_valid,
    input wire                               pick
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam NUM_W = `CTC_R3_NUM_W;
  localparam SLOTS = `CTC_SLOTS;
  localparam BUFFERS = `CTC_R3_BUFFERS;
  localparam COUNT_W = `CTC_RUN_CNT_W;

  // The phase input reads 0 in the release cycle of a stream request and 2
  // in that of an L1A and an R3
  localparam [`CTC_PHASE_W-1:0] STREAM_PHASE = 4'd0;
  localparam [`CTC_PHASE_W-1:0] RELEASE_PHASE = 4'd2;
  localparam [`CTC_PHASE_W-1:0] LAST_PHASE = 4'd9;

  // An R3 that arrives in cycle c is decided in c+6, and its record is taken
  // from c+7 on as soon as it is offered. Its step of the lost
  // count must be read back by c+10, the arrival of the next R3 at the
  // earliest, so the count read in cycles c+1 to c+10 belongs to it.
  localparam [3:0] WINDOW = 4'd10;
  localparam [3:0] TAKE_AGE = 4'd7;

  // The descriptor of an R3 with a buffer is offered from the second cycle
  // after its enqueue, which comes COUNT_LAG cycles after its record is taken
  localparam [3:0] OFFER_LAG = `CTC_R3_COUNT_LAG + 2;

  // Requests waiting for records in the matcher, by kind
  localparam [1:0] K_STREAM = 2'd1;
  localparam [1:0] K_L1A = 2'd2;
  localparam [1:0] K_R3 = 2'd3;
  localparam QUEUE_W = 3;
  localparam QUEUE_DEPTH = 1 << QUEUE_W;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  reg                    init_reg = 1'b1;
  reg [`CTC_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) phase_reg <= phase_first;
    else phase_reg <= (phase_reg == LAST_PHASE) ? {`CTC_PHASE_W{1'b0}} : phase_reg + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Request numbers
  // ---------------------------------------------------------------------------
  reg [NUM_W-1:0] r3_num_reg;
  reg [NUM_W-1:0] r3_first_reg;
  reg [NUM_W-1:0] accepted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_num_reg   <= r3_first;
      r3_first_reg <= r3_first;
      accepted_reg <= {NUM_W{1'b0}};
    end else if (r3_valid) begin
      r3_num_reg   <= r3_num_reg + 1'b1;
      accepted_reg <= accepted_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                        rec_ready;
  wire                        desc_valid;
  wire [     `CTC_L1ID_W-1:0] desc_l1id;
  wire [     `CTC_BCID_W-1:0] desc_bcid;
  wire [      `CTC_EVF_W-1:0] desc_flags;
  wire [                 2:0] desc_len;
  wire [  `CTC_SLOT_ID_W-1:0] desc_slot;
  wire [    `CTC_WIN_MAX-1:0] desc_keep;
  wire [    `CTC_WIN_MAX-1:0] desc_xing_only;
  wire [         COUNT_W-1:0] desc_count;
  wire                        desc_frame;
  wire                        pkt_valid;
  wire [           NUM_W-1:0] pkt_num;
  wire [  `CTC_R3_MASK_W-1:0] pkt_mask;
  wire [     `CTC_BCID_W-1:0] pkt_bcid;
  wire [      `CTC_PKF_W-1:0] pkt_flags;
  wire [    `CTC_COUNT_W-1:0] pkt_count;
  wire [   `CTC_R3_BUF_W-1:0] pkt_buf;
  wire                        drsp_valid;
  wire [           REC_W-1:0] drsp_rec;
  wire [ `CTC_REC_FLAG_W-1:0] drsp_flags;
  wire                        busy;
  wire                        reg_ack;
  wire [     `CTC_REG_DW-1:0] reg_rdata;

`ifdef FV_FAULT
  ctc_fv_r3_derand_fault #(
      .N_BOARDS(N_BOARDS),
      .FAULT   (`FV_FAULT)
  ) u_derand (
`else
  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase_reg),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (str_valid),
      .s_str_num       (str_num),
      .s_r3_valid      (r3_valid),
      .s_r3_num        (r3_num_reg),
      .s_r3_mask       (r3_mask),
      .s_r3_floss      (r3_floss),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           ({REC_W{1'b0}}),
      .s_rec_flags     (rec_flags),
      .s_rec_last      (rec_last),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (rec_bcid_na),
      .i_busy_threshold(busy_threshold),
      .i_stream_slots  (stream_slots),
      .i_r3_buffers    (r3_buffers),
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
      .o_busy          (busy),
      .i_clear         (1'b0),
      .i_reg_rd        (1'b1),
      .i_reg_addr      (`CTC_A_R3_LOST_CNT),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Matcher
  // ---------------------------------------------------------------------------
  // No property depends on a record's contents, so the records are empty.
  // The matcher holds the requests in release order, stream request, L1A and
  // R3 within a crossing, and sends 1 to 5 records for an L1A, 1 to 4 for a
  // stream request and 1 for an R3. It holds an offered record until it is
  // taken, and leaves at most 8 requests waiting for their records.
  reg  [          1:0] kind_reg             [0:QUEUE_DEPTH-1];
  reg  [  QUEUE_W-1:0] kind_rd_reg;
  reg  [  QUEUE_W-1:0] kind_wr_reg;
  reg  [    QUEUE_W:0] kind_count_reg;
  reg  [          2:0] rec_pos_reg;
  reg                  rec_held_reg;
  reg                  rec_last_reg;
  reg  [          2:0] rec_flags_reg;
  reg  [`CTC_BCID_W-1:0] rec_bcid_reg;
  reg                  rec_bcid_na_reg;

  wire [          1:0] head_kind = kind_reg[kind_rd_reg];
  wire                 rec_take = rec_valid && rec_ready;
  wire                 rec_done = rec_take && rec_last;
  wire [          1:0] pushes = {1'b0, str_valid} + {1'b0, l1a_valid} + {1'b0, r3_valid};
  wire                 r3_rec_take = rec_take && head_kind == K_R3;

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_rd_reg    <= {QUEUE_W{1'b0}};
      kind_wr_reg    <= {QUEUE_W{1'b0}};
      kind_count_reg <= {(QUEUE_W + 1) {1'b0}};
      rec_pos_reg    <= 3'd0;
      rec_held_reg   <= 1'b0;
    end else begin
      if (str_valid) kind_reg[kind_wr_reg] <= K_STREAM;
      if (l1a_valid) kind_reg[kind_wr_reg] <= K_L1A;
      if (r3_valid) kind_reg[kind_wr_reg+{2'd0, l1a_valid}] <= K_R3;
      kind_wr_reg    <= kind_wr_reg + {1'b0, pushes};
      kind_count_reg <= kind_count_reg + {2'd0, pushes} - {3'd0, rec_done};
      if (rec_done) begin
        kind_rd_reg <= kind_rd_reg + 1'b1;
        rec_pos_reg <= 3'd0;
      end else if (rec_take) begin
        rec_pos_reg <= rec_pos_reg + 1'b1;
      end
      rec_held_reg <= rec_valid && !rec_ready;
    end
    rec_last_reg    <= rec_last;
    rec_flags_reg   <= rec_flags;
    rec_bcid_reg    <= rec_bcid;
    rec_bcid_na_reg <= rec_bcid_na;
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  // The packer frees only slots and buffers that it holds, and reports at
  // most one header-0 transfer per event it has taken.
  wire                 desc_take = desc_valid && desc_ready;
  wire                 pkt_take = pkt_valid && pkt_ready;
  reg  [    SLOTS-1:0] slots_held_reg;
  reg  [  BUFFERS-1:0] bufs_held_reg;
  reg  [  COUNT_W:0]   starts_owed_reg;

  wire [    SLOTS-1:0] slot_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << desc_slot;
  wire [    SLOTS-1:0] free_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << free_slot;
  wire [  BUFFERS-1:0] buf_bit = {{(BUFFERS - 1) {1'b0}}, 1'b1} << pkt_buf;
  wire [  BUFFERS-1:0] pfree_bit = {{(BUFFERS - 1) {1'b0}}, 1'b1} << pfree_buf;
  wire                 desc_slotted = desc_frame || !desc_flags[`CTC_EVF_BUSY];

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_held_reg  <= {SLOTS{1'b0}};
      bufs_held_reg   <= {BUFFERS{1'b0}};
      starts_owed_reg <= {(COUNT_W + 1) {1'b0}};
    end else begin
      slots_held_reg <= (slots_held_reg & ~(free_valid ? free_bit : {SLOTS{1'b0}})) |
          ((desc_take && desc_slotted) ? slot_bit : {SLOTS{1'b0}});
      bufs_held_reg <= (bufs_held_reg & ~(pfree_valid ? pfree_bit : {BUFFERS{1'b0}})) |
          (pkt_take ? buf_bit : {BUFFERS{1'b0}});
      starts_owed_reg <= starts_owed_reg + (desc_take ? {1'b0, desc_count} : {(COUNT_W + 1) {1'b0}}) -
          {{COUNT_W{1'b0}}, start_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (init_reg) assume (!rst_n);
    else assume (rst_n);
    assume (phase_first <= LAST_PHASE);
    if (str_valid) assume (phase_reg == STREAM_PHASE);
    if (l1a_valid || r3_valid) assume (phase_reg == RELEASE_PHASE);
    if (r3_valid) assume (r3_mask != {`CTC_R3_MASK_W{1'b0}});
`ifdef FV_R3_ONLY
    assume (!l1a_valid && !str_valid);
`endif
    assume (r3_buffers >= 5'd1 && r3_buffers <= 5'd16);
    assume (stream_slots <= 5'd16);
    assume ({1'b0, kind_count_reg} + {3'd0, pushes} <= QUEUE_DEPTH);
    if (rst_n) begin
      if (rec_valid) begin
        assume (kind_count_reg != {(QUEUE_W + 1) {1'b0}});
        if (head_kind == K_R3) assume (rec_last);
        if (head_kind == K_L1A && rec_pos_reg == 3'd4) assume (rec_last);
        if (head_kind == K_STREAM && rec_pos_reg == 3'd3) assume (rec_last);
      end
      if (rec_held_reg) begin
        assume (rec_valid && rec_last == rec_last_reg && rec_flags == rec_flags_reg);
        assume (rec_bcid == rec_bcid_reg && rec_bcid_na == rec_bcid_na_reg);
      end
      if (free_valid) assume (slots_held_reg[free_slot]);
      if (pfree_valid) assume (bufs_held_reg[pfree_buf]);
      if (start_valid) assume (starts_owed_reg != {(COUNT_W + 1) {1'b0}});
    end
  end

  wire checking = !init_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Lost count at the register port
  // ---------------------------------------------------------------------------
  // The count is read in every cycle. Each R3 opens a window of WINDOW
  // cycles, in which the count may step once at most. Outside the windows
  // it never moves.
  reg [`CTC_REG_DW-1:0] lost_seen_reg;
  reg [`CTC_REG_DW-1:0] lost_closed_reg;
  reg                   win_open_reg;
  reg [            3:0] win_age_reg;
  reg                   win_floss_reg;
  reg                   win_watch_reg;
  reg                   pend_lost_reg;
  reg                   pend_floss_reg;

  wire                  win_close = win_open_reg && win_age_reg == WINDOW;
  wire                  win_lost = lost_seen_reg != lost_closed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_seen_reg   <= {`CTC_REG_DW{1'b0}};
      lost_closed_reg <= {`CTC_REG_DW{1'b0}};
      win_open_reg    <= 1'b0;
      win_age_reg     <= 4'd0;
      pend_lost_reg   <= 1'b0;
      pend_floss_reg  <= 1'b0;
    end else begin
      if (reg_ack) lost_seen_reg <= reg_rdata;
      if (win_close) begin
        lost_closed_reg <= lost_seen_reg;
        win_open_reg    <= 1'b0;
        if (win_lost) begin
          pend_lost_reg  <= 1'b1;
          pend_floss_reg <= pend_floss_reg || win_floss_reg;
        end else begin
          pend_lost_reg  <= 1'b0;
          pend_floss_reg <= 1'b0;
        end
      end
      if (r3_valid) begin
        win_open_reg  <= 1'b1;
        win_age_reg   <= 4'd1;
        win_floss_reg <= r3_floss;
      end else if (win_open_reg && !win_close) begin
        win_age_reg <= win_age_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched R3
  // ---------------------------------------------------------------------------
  // The watched R3 is any accepted R3 (pick), so the properties below hold
  // for every one of them.
  reg              w_armed_reg;
  reg [NUM_W-1:0]  w_index_reg;
  reg [`CTC_R3_MASK_W-1:0] w_mask_reg;
  reg              w_closed_reg;
  reg              w_lost_reg;
  reg              w_exp_lost_reg;
  reg              w_exp_floss_reg;
  reg              w_taken_reg;
  reg [NUM_W-1:0]  r3_recs_reg;
  reg              w_rec_reg;
  reg [3:0]        w_rec_age_reg;
  reg [3:0]        w_age_reg;

  wire             w_pick = r3_valid && pick && !w_armed_reg;
  wire [NUM_W-1:0] take_index = pkt_num - r3_first_reg;
  wire             w_take = w_armed_reg && pkt_take && take_index == w_index_reg;
  wire             w_rec_offer = w_armed_reg && rec_valid && head_kind == K_R3 && r3_recs_reg == w_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_armed_reg   <= 1'b0;
      w_closed_reg  <= 1'b0;
      w_taken_reg   <= 1'b0;
      w_rec_reg     <= 1'b0;
      w_rec_age_reg <= 4'd0;
      r3_recs_reg   <= {NUM_W{1'b0}};
      w_age_reg     <= 4'd0;
    end else begin
      if (w_pick) w_age_reg <= 4'd1;
      else if (w_armed_reg && w_age_reg != 4'd15) w_age_reg <= w_age_reg + 1'b1;
      if (w_pick) begin
        w_armed_reg <= 1'b1;
        w_index_reg <= accepted_reg;
        w_mask_reg  <= r3_mask;
      end
      if (win_close && win_watch_reg) begin
        w_closed_reg    <= 1'b1;
        w_lost_reg      <= win_lost;
        w_exp_lost_reg  <= pend_lost_reg;
        w_exp_floss_reg <= pend_floss_reg || win_floss_reg;
      end
      if (w_take) w_taken_reg <= 1'b1;
      if (r3_rec_take) r3_recs_reg <= r3_recs_reg + 1'b1;
      if (r3_rec_take && w_armed_reg && r3_recs_reg == w_index_reg) w_rec_reg <= 1'b1;
      if (w_rec_reg && w_rec_age_reg != OFFER_LAG) w_rec_age_reg <= w_rec_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) win_watch_reg <= 1'b0;
    else if (r3_valid) win_watch_reg <= w_pick;
  end

  // ---------------------------------------------------------------------------
  // Descriptor order
  // ---------------------------------------------------------------------------
  reg             took_any_reg;
  reg [NUM_W-1:0] took_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      took_any_reg <= 1'b0;
    end else if (pkt_take) begin
      took_any_reg   <= 1'b1;
      took_index_reg <= take_index;
    end
  end

  // A descriptor held for the packer keeps its fields
  reg                      pkt_held_reg;
  reg [NUM_W-1:0]          held_num_reg;
  reg [`CTC_R3_MASK_W-1:0] held_mask_reg;
  reg [`CTC_PKF_W-1:0]     held_flags_reg;
  reg [`CTC_R3_BUF_W-1:0]  held_buf_reg;
  reg [`CTC_BCID_W-1:0]    held_bcid_reg;
  reg [`CTC_COUNT_W-1:0]   held_count_reg;

  always @(posedge clk) begin
    if (!rst_n) pkt_held_reg <= 1'b0;
    else pkt_held_reg <= pkt_valid && !pkt_ready;
    held_num_reg   <= pkt_num;
    held_mask_reg  <= pkt_mask;
    held_flags_reg <= pkt_flags;
    held_buf_reg   <= pkt_buf;
    held_bcid_reg  <= pkt_bcid;
    held_count_reg <= pkt_count;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking) begin
`ifdef FV_OUTCOME
      // The lost count steps at most once per R3, and only for an R3
      if (win_open_reg) assert (lost_seen_reg == lost_closed_reg || lost_seen_reg == lost_closed_reg + 1'b1);
      else assert (lost_seen_reg == lost_closed_reg);

      // A lost R3 sends no descriptor, and every other one sends its own
      // once, with the flags of the R3s lost before it
      if (w_take) begin
        assert (w_closed_reg && !w_lost_reg && !w_taken_reg);
        assert (pkt_mask == w_mask_reg);
        assert (pkt_flags[`CTC_PKF_LOST] == w_exp_lost_reg);
        assert (pkt_flags[`CTC_PKF_FLOSS] == w_exp_floss_reg);
      end

      // The record of the watched R3 is taken as soon as it is offered after
      // the decision
      if (w_rec_offer && w_age_reg >= TAKE_AGE) assert (rec_ready);

      // From the offer cycle after its record is taken, the descriptor of
      // an R3 with a buffer is offered until the packer takes it
      if (w_closed_reg && !w_lost_reg && !w_taken_reg && w_rec_age_reg == OFFER_LAG) assert (pkt_valid);
`endif

`ifdef FV_ORDER
      // Descriptors name accepted R3s in request order, each once, and an R3
      // with a buffer is never passed over
      if (pkt_take) begin
        assert (take_index < accepted_reg);
        if (took_any_reg) assert (take_index > took_index_reg);
        if (w_armed_reg && w_closed_reg && !w_lost_reg && !w_taken_reg) assert (take_index <= w_index_reg);
      end

      // A buffer is never handed out twice
      if (pkt_take) assert (!bufs_held_reg[pkt_buf]);

      // An offered descriptor holds until it is taken
      if (pkt_held_reg) begin
        assert (pkt_valid && pkt_num == held_num_reg && pkt_mask == held_mask_reg);
        assert (pkt_flags == held_flags_reg && pkt_buf == held_buf_reg);
        assert (pkt_bcid == held_bcid_reg && pkt_count == held_count_reg);
      end
`endif

`ifdef FV_COVER
      cover (w_take && pkt_flags[`CTC_PKF_LOST]);
      cover (w_closed_reg && w_lost_reg);
      cover (w_take && pkt_flags[`CTC_PKF_FLOSS] && !pkt_flags[`CTC_PKF_LOST]);
      cover (pkt_take && l1a_valid);
`endif
    end
  end

endmodule
