// =============================================================================
// ctc_fv_match.sv : matcher and derandomizer proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_match #(
    parameter       N_BOARDS       = 4,
    parameter [4:0] QUEUE_BOUND    = 5'd3,
    parameter [3:0] REC_WAIT_BOUND = 4'd1
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               l1a_valid,
    input wire [            `CTC_L1ID_W-1:0] l1a_l1id,
    input wire [            `CTC_XING_W-1:0] l1a_trig,
    input wire [            `CTC_XING_W-1:0] l1a_first,
    input wire [         `CTC_WIN_LEN_W-1:0] l1a_len,
    input wire                               str_valid,
    input wire [            `CTC_XING_W-1:0] str_first,
    input wire [       `CTC_FRAME_LEN_W-1:0] str_len,
    input wire [            `CTC_BCID_W-1:0] str_bcid,
    input wire [       `CTC_FRAME_NUM_W-1:0] str_num,
    input wire [           `CTC_PHASE_W-1:0] write_phase,
    input wire                               rd_ready,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] rd_rec,
    input wire [        `CTC_REC_FLAG_W-1:0] rd_flags,
    input wire [        `CTC_BUSY_THR_W-1:0] busy_threshold,
    input wire [    `CTC_STREAM_SLOTS_W-1:0] stream_slots,
    input wire                               desc_ready,
    input wire                               drd_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] drd_slot,
    input wire [                        2:0] drd_pos,
    input wire                               free_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] free_slot,
    input wire                               start_valid,
    input wire                               clear,
    input wire                               reg_rd,
    input wire [            `CTC_REG_AW-1:0] reg_addr
);

  // ---------------------------------------------------------------------------
  // Sizes and bounds
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam XING_W = `CTC_XING_W;
  localparam PHASE_W = `CTC_PHASE_W;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam FLAG_W = `CTC_REC_FLAG_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam PEND_ADDR_W = 5;

  // The phase counter runs one cycle behind the port phase: a stream request
  // arrives in phase 0 and an L1A in phase 2
  localparam [PHASE_W-1:0] STREAM_PHASE = 4'd0;
  localparam [PHASE_W-1:0] RELEASE_PHASE = 4'd2;
  localparam [PHASE_W-1:0] LAST_PHASE = 4'd9;
  localparam READ_LATENCY = 3;
  localparam FRAME_XINGS = `CTC_FRAME_XINGS;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  reg               init_reg = 1'b1;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] write_phase_reg;

  always @(posedge clk) begin
    init_reg        <= 1'b0;
    phase_reg       <= (phase_reg == LAST_PHASE) ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
    write_phase_reg <= write_phase;
  end

  // ---------------------------------------------------------------------------
  // Level-1 buffer
  // ---------------------------------------------------------------------------
  // Reads are refused at most in the write phase, and each accepted read is
  // answered READ_LATENCY cycles later with free contents.
  wire                    rd_valid;
  wire [      XING_W-1:0] rd_xing;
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

  wire                   desc_valid;
  wire [     L1ID_W-1:0] desc_l1id;
  wire [     BCID_W-1:0] desc_bcid;
  wire [ `CTC_EVF_W-1:0] desc_flags;
  wire [            2:0] desc_len;
  wire [     SLOT_W-1:0] desc_slot;
  wire [`CTC_WIN_MAX-1:0] desc_keep;
  wire [`CTC_WIN_MAX-1:0] desc_xing_only;
  wire [    COUNT_W-1:0] desc_count;
  wire                   desc_frame;
  wire                   drsp_valid;
  wire [      REC_W-1:0] drsp_rec;
  wire [     FLAG_W-1:0] drsp_flags;
  wire                   busy;
  wire                   reg_ack;
  wire [`CTC_REG_DW-1:0] reg_rdata;

  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase_reg),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (str_valid),
      .s_str_num       (str_num),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           (rec_data),
      .s_rec_flags     (rec_flags),
      .s_rec_last      (rec_last),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (rec_bcid_na),
      .i_busy_threshold(busy_threshold),
      .i_stream_slots  (stream_slots),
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
      .i_clear         (clear),
      .i_reg_rd        (reg_rd),
      .i_reg_addr      (reg_addr),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One L1A per crossing at most, in its release phase, with a legal window.
  // One stream request per crossing at most, in its own phase, for a frame
  // of 1 to 4 crossings. Frames tile the crossings, so a request comes at
  // least its frame length in crossings after the previous one. The packer
  // side is free: descriptors are taken, slots released, header 0 reported
  // and the slot store read at any time, which covers every packer.
  wire [XING_W-1:0] l1a_pre = l1a_trig - l1a_first;
  reg  [       2:0] frame_gap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_gap_reg <= FRAME_XINGS[2:0];
    end else if (str_valid) begin
      frame_gap_reg <= 3'd0;
    end else if (phase_reg == LAST_PHASE && frame_gap_reg != FRAME_XINGS[2:0]) begin
      frame_gap_reg <= frame_gap_reg + 3'd1;
    end
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (phase_reg <= LAST_PHASE);
    assume (write_phase <= LAST_PHASE);
    if (!init_reg) assume (write_phase == write_phase_reg);
    if (phase_reg != write_phase) assume (rd_ready);
    assume (stream_slots <= 5'd16);
    if (l1a_valid) begin
      assume (rst_n && phase_reg == RELEASE_PHASE);
      assume (l1a_len >= 3'd1 && l1a_len <= `CTC_WIN_MAX);
      assume (l1a_pre < {{(XING_W - 3) {1'b0}}, l1a_len});
    end
    if (str_valid) begin
      assume (rst_n && phase_reg == STREAM_PHASE);
      assume (str_len >= 3'd1 && str_len <= FRAME_XINGS[2:0]);
      assume (str_len <= frame_gap_reg);
    end
  end

  wire checking = !init_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Internal views
  // ---------------------------------------------------------------------------
  wire [             4:0] queue_count = u_match.queue_count_reg;
  wire                    queue_full = u_match.queue_full;
  wire [             2:0] reserved = u_match.reserved_reg;
  wire [             2:0] out_count = u_match.out_count_reg;
  wire [   PEND_ADDR_W:0] pend_count = u_derand.pend_count_reg;
  wire [   PEND_ADDR_W:0] wait_count = u_derand.pend_wait_count_reg;
  wire [PEND_ADDR_W-1:0] pend_wr = u_derand.pend_wr_ptr_reg;
  wire [PEND_ADDR_W-1:0] pend_dec = u_derand.pend_dec_ptr_reg;
  wire [PEND_ADDR_W-1:0] pend_rd = u_derand.pend_rd_ptr_reg;
  wire                    wait_frame = u_derand.pend_frame_reg[pend_dec];

  wire [             3:0] queue_wr = u_match.queue_wr_ptr_reg;
  wire [             3:0] queue_rd = u_match.queue_rd_ptr_reg;
  wire                    queue_empty = u_match.queue_empty;
  wire [             2:0] position = u_match.position_reg;
  wire [             2:0] head_win_last = u_match.head_win_last;
  wire [             2:0] head_read_last = u_match.head_read_last;
  wire                    issue_valid = u_match.issue_valid_reg;
  wire                    issue_window = u_match.issue_window_reg;
  wire                    issue_win_last = u_match.issue_win_last_reg;
  wire [             1:0] out_wr = u_match.out_wr_ptr_reg;
  wire [             1:0] out_rd = u_match.out_rd_ptr_reg;

  // Tag of a read in flight: crossing, window, last of window, bunch, stream,
  // BCID
  localparam TAG_WINDOW = BCID_W + 1 + 3 + 1;
  localparam TAG_WIN_LAST = BCID_W + 1 + 3;
  // Output entry: record, flags, last, BCID, BCID not available
  localparam OUT_LAST = BCID_W + 1;
  // Queue entry: start, window first and last, trigger, read last, stream,
  // BCID
  localparam Q_STREAM = BCID_W;
  localparam Q_READ_LAST = BCID_W + 1;
  localparam Q_TRIG = Q_READ_LAST + 3;
  localparam Q_WIN_LAST = Q_TRIG + 3;
  localparam Q_WIN_FIRST = Q_WIN_LAST + 3;
  localparam Q_W = Q_WIN_FIRST + 3 + XING_W;

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------
  reg [3:0] rec_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wait_reg <= 4'd0;
    end else begin
      rec_wait_reg <= (rec_valid && !rec_ready && rec_wait_reg != 4'hF) ? rec_wait_reg + 4'd1 : 4'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking) begin
`ifdef FV_QUEUE
      assert (queue_count <= QUEUE_BOUND);
      if (l1a_valid || str_valid) assert (!queue_full);
`else
      // Proved by the queue task
      assume (queue_count <= QUEUE_BOUND);
`endif
`ifdef FV_WAIT
      if (rec_valid && !rec_ready) assert (rec_wait_reg < REC_WAIT_BOUND);
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------
  // Window reads and their records in flight, and the ends of windows among
  // them. Every request released and not yet complete at the derandomizer is
  // waiting for its decision or decided, and on the matcher side it is
  // queued or has its last window record on the way.
  reg [2:0] flight_window;
  reg [2:0] flight_last;
  reg [2:0] out_last;
  reg       window_timing_ok;
  reg       window_open;
  reg       window_broken;
  reg [2:0] open_items;
  integer   stage;
  integer   entry;

  // Oldest first: output entries, answers, then the read being issued. The
  // window items after the last end of window belong to the queue head.
  always @(*) begin
    out_last = 3'd0;
    window_open = 1'b0;
    open_items = 3'd0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if (entry[2:0] < out_count) begin
        window_open = !u_match.out_mem[out_rd+entry[1:0]][OUT_LAST];
        open_items = window_open ? open_items + 3'd1 : 3'd0;
        if (u_match.out_mem[out_rd+entry[1:0]][OUT_LAST]) out_last = out_last + 3'd1;
      end
    end
    flight_window = 3'd0;
    flight_last = 3'd0;
    window_timing_ok = 1'b1;
    window_broken = 1'b0;
    for (stage = READ_LATENCY - 1; stage >= 0; stage = stage - 1) begin
      if (answer_reg[stage] && !u_match.tag_reg[stage][TAG_WINDOW] && window_open)
        window_broken = 1'b1;
      if (answer_reg[stage] && u_match.tag_reg[stage][TAG_WINDOW]) begin
        flight_window = flight_window + 3'd1;
        window_open = !u_match.tag_reg[stage][TAG_WIN_LAST];
        open_items = window_open ? open_items + 3'd1 : 3'd0;
        if (phase_reg < 4'd5 + stage[3:0]) window_timing_ok = 1'b0;
        if (u_match.tag_reg[stage][TAG_WIN_LAST]) flight_last = flight_last + 3'd1;
      end
    end
    if (issue_valid && !issue_window && window_open) window_broken = 1'b1;
    if (issue_valid && issue_window) begin
      flight_window = flight_window + 3'd1;
      window_open = !issue_win_last;
      open_items = window_open ? open_items + 3'd1 : 3'd0;
      if (phase_reg < 4'd4) window_timing_ok = 1'b0;
      if (issue_win_last) flight_last = flight_last + 3'd1;
    end
  end

  wire                   head_done = !queue_empty && position > head_win_last;
  wire [            5:0] matcher_open = {1'b0, queue_count} - {5'd0, head_done} +
      {3'd0, flight_last} + {3'd0, out_last};
  wire [PEND_ADDR_W-1:0] head_index = pend_rd + {2'd0, flight_last} + {2'd0, out_last} -
      {4'd0, head_done};
  wire                   nothing_decided = pend_count == wait_count;

  always @(*) begin
    if (checking) begin
      assert (queue_count <= 5'd16);
      assert (queue_wr == queue_rd + queue_count[3:0]);
      assert (out_count <= 3'd4);
      assert (out_wr == out_rd + out_count[1:0]);
      assert (pend_count <= 6'd32);
      assert (wait_count <= pend_count);
      assert (pend_wr == pend_rd + pend_count[PEND_ADDR_W-1:0]);
      assert (pend_wr == pend_dec + wait_count[PEND_ADDR_W-1:0]);
      assert ({1'b0, reserved} == {1'b0, out_count} + {1'b0, flight_window} && reserved <= 3'd4);
      if (queue_empty) assert (position == 3'd0);
      else assert (position <= head_read_last);
      assert (matcher_open == pend_count);
      if (out_count != 3'd0 || flight_window != 3'd0) assert (pend_count != 6'd0);
      assert (!window_broken);
      if (!queue_empty && !head_done)
        assert (open_items <= ((position > u_match.head_win_first) ?
                               position - u_match.head_win_first : 3'd0));
      if (issue_valid && issue_win_last) assert (issue_window);
      for (stage = 0; stage < READ_LATENCY; stage = stage + 1) begin
        if (answer_reg[stage] && u_match.tag_reg[stage][TAG_WIN_LAST])
          assert (u_match.tag_reg[stage][TAG_WINDOW]);
      end

      // The read being issued is the one before the head's position, or
      // the last read of the previous request
      if (issue_valid && position != 3'd0) begin
        assert (issue_window == (position - 3'd1 >= u_match.head_win_first &&
                                 position - 3'd1 <= head_win_last));
        assert (issue_win_last == (position - 3'd1 == head_win_last));
      end
      if (issue_valid && position == 3'd0 && issue_window) assert (issue_win_last);
      if (window_open)
        assert (!queue_empty && !head_done && position > u_match.head_win_first);

      // A frame waits for its decision in phase 1 only, an L1A in phases 3
      // to 8, and never both
      assert (wait_count <= 6'd1);
      if (wait_count != 6'd0) begin
        if (wait_frame) assert (phase_reg == 4'd1);
        else assert (phase_reg >= 4'd3 && phase_reg <= 4'd8);
      end

      // Before the first decision only the records of a waiting L1A can be
      // on the way, and they are early
      if (nothing_decided) begin
        if (wait_count == 6'd0 || wait_frame) assert (out_count == 3'd0 && flight_window == 3'd0);
        assert (window_timing_ok);
        if (out_count != 3'd0) assert (phase_reg == 4'd8);
      end
      if (rec_wait_reg != 4'd0) assert (phase_reg == 4'd9 && rec_wait_reg == 4'd1);
    end
  end

  // Backlog of reads not yet accepted by the buffer, plus the reads that the
  // next frame may bring. It rises with the L1A and then falls, so its limit
  // follows the phase. The limits here and below are the largest values that
  // match_timing.py finds over every reachable timing state of this harness.
  wire [5:0] entry_reads[0:15];
  wire       entry_stream[0:15];
  wire [2:0] entry_win_last[0:15];
  wire [2:0] entry_win_first[0:15];
  wire [2:0] entry_read_last[0:15];
  reg  [5:0] queued_reads;
  reg  [5:0] backlog_bound;
  wire [5:0] backlog = queued_reads - {3'd0, position} + {5'd0, issue_valid} +
      {3'd0, frame_gap_reg};

  always @(*) begin
    case (phase_reg)
      4'd0:    backlog_bound = 6'd10;
      4'd1:    backlog_bound = 6'd9;
      4'd2:    backlog_bound = 6'd8;
      4'd3:    backlog_bound = 6'd13;
      4'd4:    backlog_bound = 6'd13;
      4'd5:    backlog_bound = 6'd12;
      4'd6:    backlog_bound = 6'd11;
      4'd7:    backlog_bound = 6'd10;
      4'd8:    backlog_bound = 6'd10;
      default: backlog_bound = 6'd9;
    endcase
  end

  always @(*) begin
    if (checking) assert (backlog <= backlog_bound);
  end

  // Reads left of requests released before this crossing's own, and the
  // queue's occupancy, by phase
  reg        l1a_now_reg;
  reg  [5:0] older_reads;
  reg  [5:0] older_bound;
  reg  [4:0] count_bound;
  reg  [5:0] pend_bound;
  wire       str_now = (frame_gap_reg == 3'd0);
  wire [4:0] new_count = {4'd0, l1a_now_reg} + {4'd0, str_now};
  wire [4:0] older_count = (queue_count > new_count) ? queue_count - new_count : 5'd0;
  wire [PEND_ADDR_W-1:0] frame_now_index = pend_wr - 5'd1 - {4'd0, l1a_now_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_now_reg <= 1'b0;
    end else if (l1a_valid) begin
      l1a_now_reg <= 1'b1;
    end else if (phase_reg == LAST_PHASE) begin
      l1a_now_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Limits by refused phase
  // ---------------------------------------------------------------------------
  // match_timing.py prints these tables with the limits by phase above.
  // Reads left of requests released before this crossing. Rows are phases 9
  // down to 0, digits refused phases 9 down to 0.
  localparam [399:0] OLDER_LIMIT = {
      40'h0_0_2_1_0_0_0_0_0_0,
      40'h0_0_2_2_1_0_0_0_0_0,
      40'h0_0_3_2_2_1_0_0_0_0,
      40'h1_0_3_3_2_2_1_1_1_0,
      40'h2_1_4_3_3_2_2_2_2_1,
      40'h2_2_5_4_3_3_2_3_2_2,
      40'h3_2_6_5_4_3_3_3_3_2,
      40'h4_3_6_6_5_4_3_4_4_3,
      40'h5_4_7_6_6_5_4_4_4_4,
      40'h5_5_8_7_6_6_5_5_5_4
  };
  // A request two crossings old can still be held in these phases (rows 9
  // down to 0) and refused phases (bits 9 down to 0)
  localparam [99:0] OLD_PENDING = {
      10'b0000000000,
      10'b0000000000,
      10'b0000000000,
      10'b0000000000,
      10'b0000000000,
      10'b0010000000,
      10'b0011000000,
      10'b0011100000,
      10'b1011110100,
      10'b1111111110
  };
  // Latest completion of a request, counted from the start of its crossing,
  // by refused phase (9 down to 0)
  localparam [49:0] L1A_DEADLINE = {
      5'd22, 5'd21, 5'd25, 5'd24, 5'd23, 5'd22, 5'd21, 5'd22, 5'd21, 5'd20
  };
  localparam [49:0] FRAME_DEADLINE = {
      5'd13, 5'd12, 5'd17, 5'd16, 5'd15, 5'd14, 5'd13, 5'd14, 5'd13, 5'd12
  };

  wire [6:0] older_slot = {3'd0, phase_reg} * 7'd10 + {3'd0, write_phase_reg};

  // ---------------------------------------------------------------------------
  // Recent requests
  // ---------------------------------------------------------------------------
  // Requests of each kind released in this crossing and the two before it.
  // A request older than that is always complete, so the derandomizer holds
  // the newest of these, in release order. Each kind takes a bit of the
  // recent list in the order of its release phase within a crossing.
  localparam RECENT_XINGS = 3;
  localparam RECENT_MAX = 2 * RECENT_XINGS;

  reg [RECENT_XINGS-1:0] l1a_seen_reg;
  reg [RECENT_XINGS-1:0] frame_seen_reg;
  reg [  RECENT_MAX-1:0] recent_frame;
  reg [             2:0] recent_count;
  reg [             2:0] young_count;
  reg [             2:0] now_count;
  integer                age;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_seen_reg   <= {RECENT_XINGS{1'b0}};
      frame_seen_reg <= {RECENT_XINGS{1'b0}};
    end else if (phase_reg == LAST_PHASE) begin
      l1a_seen_reg   <= {l1a_seen_reg[RECENT_XINGS-2:0], 1'b0};
      frame_seen_reg <= {frame_seen_reg[RECENT_XINGS-2:0], 1'b0};
    end else begin
      if (l1a_valid) l1a_seen_reg[0] <= 1'b1;
      if (str_valid) frame_seen_reg[0] <= 1'b1;
    end
  end

  // Window reads of this crossing's requests follow the last window record
  // of every older request, and are no further on than their release phase
  // allows
  reg [5:0] lasts_seen;
  reg [3:0] young_base;
  reg       young_early;
  wire [5:0] older_pending = pend_count - {3'd0, now_count};

  always @(*) begin
    lasts_seen  = 6'd0;
    young_early = 1'b0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if (entry[2:0] < out_count) begin
        young_base = (lasts_seen == older_pending && str_now) ? 4'd0 : 4'd2;
        if (lasts_seen >= older_pending && phase_reg < young_base + 4'd6) young_early = 1'b1;
        if (u_match.out_mem[out_rd+entry[1:0]][OUT_LAST]) lasts_seen = lasts_seen + 6'd1;
      end
    end
    for (stage = READ_LATENCY - 1; stage >= 0; stage = stage - 1) begin
      if (answer_reg[stage] && u_match.tag_reg[stage][TAG_WINDOW]) begin
        young_base = (lasts_seen == older_pending && str_now) ? 4'd0 : 4'd2;
        if (lasts_seen >= older_pending && phase_reg < young_base + 4'd3 + stage[3:0])
          young_early = 1'b1;
        if (u_match.tag_reg[stage][TAG_WIN_LAST]) lasts_seen = lasts_seen + 6'd1;
      end
    end
    young_base = (lasts_seen == older_pending && str_now) ? 4'd0 : 4'd2;
    if (issue_valid && issue_window && lasts_seen >= older_pending && phase_reg < young_base + 4'd2)
      young_early = 1'b1;

    // A queued request of this crossing has loaded at most one read per
    // cycle since the cycle after its release
    if (!queue_empty && {1'b0, queue_count} - 6'd1 < {3'd0, now_count} &&
        phase_reg < (entry_stream[0] ? 4'd1 : 4'd3) + {1'b0, position})
      young_early = 1'b1;
  end

  // Every held request, on the way or queued, can still meet the deadline
  // of its kind, counted from the start of its crossing
  function automatic [4:0] age_at;
    input [5:0] back;
    begin
      if (back < {3'd0, now_count}) age_at = 5'd0;
      else if (back < {3'd0, young_count}) age_at = 5'd10;
      else age_at = 5'd20;
    end
  endfunction

  function automatic [5:0] deadline;
    input frame;
    begin
      deadline = {1'b0, frame ? FRAME_DEADLINE[write_phase_reg*5+:5] :
                                L1A_DEADLINE[write_phase_reg*5+:5]};
    end
  endfunction

  // Best-case schedule of every read and record still to come, with every
  // read accepted but in the refused phase and every record taken at once.
  // A window read waits for the record four places ahead of it to leave.
  // The longest frame that the next stream phase can bring is scheduled
  // after the queued requests.
  reg [5:0] pop_history [0:3];
  reg [5:0] last_pop;
  reg [5:0] next_load;
  reg [5:0] load_cycle;
  reg [5:0] held;
  reg [5:0] back;
  reg [2:0] plan_first;
  reg [2:0] plan_win_last;
  reg [2:0] plan_read_last;
  reg       plan_frame;
  reg       plan_valid;
  reg       late;
  integer   item;
  integer   place;

  // The longest frame that the next stream phase can bring
  wire [2:0] next_frame_len = (phase_reg == STREAM_PHASE) ? frame_gap_reg :
      (frame_gap_reg == FRAME_XINGS[2:0]) ? frame_gap_reg : frame_gap_reg + 3'd1;

  // Cycle in which a read on the port in the given cycle is accepted, when
  // the buffer refuses it in its refused phase
  function automatic [5:0] accepted;
    input [5:0] cycle;
    reg   [5:0] when;
    integer     turn;
    begin
      when = {2'd0, phase_reg} + cycle;
      accepted = cycle;
      for (turn = 0; turn < 6; turn = turn + 1) begin
        if (when == {2'd0, write_phase_reg} + turn[5:0] * 6'd10) accepted = cycle + 6'd1;
      end
    end
  endfunction

  task automatic add_record;
    input [5:0] ready;
    input       request_last;
    input [5:0] request_back;
    input       request_frame;
    input       released_next;
    reg   [5:0] pop;
    begin
      pop = (held != 6'd0 && last_pop + 6'd1 > ready) ? last_pop + 6'd1 : ready;
      pop_history[0] = pop_history[1];
      pop_history[1] = pop_history[2];
      pop_history[2] = pop_history[3];
      pop_history[3] = pop;
      last_pop = pop;
      held = held + 6'd1;
      if (request_last) begin
        if (released_next) begin
          if ({2'd0, phase_reg} + pop + 6'd1 > deadline(1'b1) + ((phase_reg != 4'd0) ? 6'd10 : 6'd0))
            late = 1'b1;
        end else if ({1'b0, age_at(request_back)} + {2'd0, phase_reg} + pop + 6'd1 >
                     deadline(request_frame)) begin
          late = 1'b1;
        end
      end
    end
  endtask

  always @(*) begin
    late     = 1'b0;
    held     = 6'd0;
    last_pop = 6'd0;
    for (item = 0; item < 4; item = item + 1) pop_history[item] = 6'd0;

    // Records and reads on the way, each holding an output entry
    back = pend_count - 6'd1;
    for (item = 0; item < 4; item = item + 1) begin
      if (item[2:0] < out_count) begin
        add_record(item[5:0], u_match.out_mem[out_rd+item[1:0]][OUT_LAST], back,
                   u_derand.pend_frame_reg[pend_wr-5'd1-back[4:0]], 1'b0);
        if (u_match.out_mem[out_rd+item[1:0]][OUT_LAST]) back = back - 6'd1;
      end
    end
    for (item = READ_LATENCY - 1; item >= 0; item = item - 1) begin
      if (answer_reg[item] && u_match.tag_reg[item][TAG_WINDOW]) begin
        add_record(6'd3 - item[5:0], u_match.tag_reg[item][TAG_WIN_LAST], back,
                   u_derand.pend_frame_reg[pend_wr-5'd1-back[4:0]], 1'b0);
        if (u_match.tag_reg[item][TAG_WIN_LAST]) back = back - 6'd1;
      end
    end
    next_load = 6'd0;
    if (issue_valid) next_load = accepted(6'd0);
    if (issue_valid && issue_window)
      add_record(next_load + 6'd4, issue_win_last, back,
                 u_derand.pend_frame_reg[pend_wr-5'd1-back[4:0]], 1'b0);

    // Reads still queued, then the next frame
    for (entry = 0; entry < 4; entry = entry + 1) begin
      plan_valid     = entry[4:0] < queue_count;
      plan_first     = entry_win_first[entry];
      plan_win_last  = entry_win_last[entry];
      plan_read_last = entry_read_last[entry];
      plan_frame     = entry_stream[entry];
      if (entry[4:0] == queue_count && next_frame_len != 3'd0) begin
        plan_valid     = 1'b1;
        plan_first     = 3'd0;
        plan_win_last  = next_frame_len - 3'd1;
        plan_read_last = next_frame_len - 3'd1;
        plan_frame     = 1'b1;
      end
      back = {1'b0, queue_count} - 6'd1 - entry[5:0];
      for (place = 0; place < 6; place = place + 1) begin
        if (plan_valid && place[2:0] <= plan_read_last &&
            (entry != 0 || place[2:0] >= position)) begin
          load_cycle = next_load;
          if (place[2:0] >= plan_first && place[2:0] <= plan_win_last && held >= 6'd4 &&
              pop_history[0] + 6'd1 > load_cycle)
            load_cycle = pop_history[0] + 6'd1;
          next_load = accepted(load_cycle + 6'd1);
          if (place[2:0] >= plan_first && place[2:0] <= plan_win_last)
            add_record(next_load + 6'd4, place[2:0] == plan_win_last, back, plan_frame,
                       entry[4:0] == queue_count);
        end
      end
    end
  end

  // Newest first
  always @(*) begin
    recent_frame = {RECENT_MAX{1'b0}};
    recent_count = 3'd0;
    young_count  = 3'd0;
    now_count    = 3'd0;
    for (age = 0; age < RECENT_XINGS; age = age + 1) begin
      if (l1a_seen_reg[age]) recent_count = recent_count + 3'd1;
      if (frame_seen_reg[age]) begin
        recent_frame[recent_count] = 1'b1;
        recent_count = recent_count + 3'd1;
      end
      if (age == 0) now_count = recent_count;
      if (age == 1) young_count = recent_count;
    end
  end

  genvar recent;
  generate
    for (recent = 0; recent < RECENT_MAX; recent = recent + 1) begin : g_recent
      localparam [PEND_ADDR_W-1:0] BACK = recent + 1;
      always @(*) begin
        if (checking && recent < pend_count)
          assert (u_derand.pend_frame_reg[pend_wr-BACK] == recent_frame[recent]);
      end
    end
  endgenerate

  always @(*) begin
    if (checking) begin
      assert (l1a_seen_reg[0] == l1a_now_reg);
      for (age = 0; age < RECENT_XINGS; age = age + 1) begin
        if (frame_seen_reg[age]) assert (frame_gap_reg <= age);
        if (frame_gap_reg == age) assert (frame_seen_reg[age]);
      end
      assert ({3'd0, recent_count} >= pend_count);
      assert ({3'd0, young_count} + {5'd0, OLD_PENDING[older_slot]} >= pend_count);
      assert (!young_early);
      assert (!late);

      // Only the last read of a request two crossings old can still be
      // queued, and only at the start of a crossing whose refused phase is 7
      if (queue_count > {2'd0, young_count})
        assert (phase_reg == 4'd0 && write_phase_reg == 4'd7 &&
                queue_count == {2'd0, young_count} + 5'd1 && position == head_read_last);

      // Reads left of requests released before this crossing, by phase and
      // refused phase
      assert (older_reads <= {2'd0, OLDER_LIMIT[older_slot*4+:4]});
    end
  end

  always @(*) begin
    older_reads = 6'd0;
    for (entry = 0; entry < 16; entry = entry + 1) begin
      if (entry[4:0] < older_count) older_reads = older_reads + entry_reads[entry];
    end
    if (older_count != 5'd0) older_reads = older_reads - {3'd0, position};
    case (phase_reg)
      4'd0:    older_bound = 6'd8;
      4'd1:    older_bound = 6'd7;
      4'd2:    older_bound = 6'd6;
      4'd3:    older_bound = 6'd6;
      4'd4:    older_bound = 6'd5;
      4'd5:    older_bound = 6'd4;
      4'd6:    older_bound = 6'd3;
      4'd7:    older_bound = 6'd3;
      default: older_bound = 6'd2;
    endcase
    case (phase_reg)
      4'd2:    count_bound = 5'd2;
      default: count_bound = 5'd3;
    endcase
    case (phase_reg)
      4'd0:    pend_bound = 6'd3;
      4'd1:    pend_bound = 6'd4;
      4'd2:    pend_bound = 6'd4;
      4'd3:    pend_bound = 6'd5;
      4'd4:    pend_bound = 6'd5;
      4'd5:    pend_bound = 6'd4;
      4'd6:    pend_bound = 6'd4;
      default: pend_bound = 6'd3;
    endcase
  end

  always @(*) begin
    if (checking) begin
      assert (older_reads <= older_bound);
      assert (queue_count <= count_bound);
      assert (pend_count <= pend_bound);
      if (phase_reg >= 4'd2 && phase_reg <= 4'd8) assert (out_count <= 3'd1);
      else assert (out_count <= 3'd2);
      if (phase_reg > 4'd1) assert (older_count <= 5'd1);
      else if (phase_reg == 4'd1) assert (older_count <= 5'd2);

      // Markers of this crossing's own requests
      assert (frame_gap_reg <= FRAME_XINGS[2:0]);
      if (phase_reg == STREAM_PHASE) assert (!str_now);
      if (l1a_now_reg) assert (phase_reg > RELEASE_PHASE);
      if (wait_count != 6'd0) begin
        if (wait_frame) assert (str_now);
        else assert (l1a_now_reg);
      end

      // This crossing's requests are the newest in the derandomizer. A
      // frame can be complete from phase 7, and then so is every older one.
      if (l1a_now_reg) assert (pend_count != 6'd0 && !u_derand.pend_frame_reg[pend_wr-5'd1]);
      if (str_now) begin
        if (pend_count > {5'd0, l1a_now_reg}) assert (u_derand.pend_frame_reg[frame_now_index]);
        if (phase_reg < 4'd7) assert (pend_count > {5'd0, l1a_now_reg});
      end

      // and wait for their decisions until their decision phases
      if (l1a_now_reg && phase_reg <= 4'd8) assert (wait_count == 6'd1 && !wait_frame);
      if (str_now && phase_reg == 4'd1) assert (wait_count == 6'd1 && wait_frame);
    end
  end

  // Every queued request has a legal read plan and is the same kind as the
  // derandomizer's request at the same place in release order
  always @(*) begin
    queued_reads = 6'd0;
    for (entry = 0; entry < 16; entry = entry + 1) begin
      if (entry[4:0] < queue_count) queued_reads = queued_reads + entry_reads[entry];
    end
  end

  // Requests of each kind queued in the matcher and held in the
  // derandomizer, by phase
  reg [4:0] queued_frames;
  reg [5:0] pending_frames;
  reg [4:0] frame_queue_bound;
  reg [5:0] frame_pend_bound;
  reg [4:0] l1a_queue_bound;
  reg [5:0] l1a_pend_bound;
  reg [PEND_ADDR_W-1:0] pend_place;

  always @(*) begin
    queued_frames = 5'd0;
    for (entry = 0; entry < 16; entry = entry + 1) begin
      if (entry[4:0] < queue_count && entry_stream[entry]) queued_frames = queued_frames + 5'd1;
    end
    pending_frames = 6'd0;
    for (entry = 0; entry < 32; entry = entry + 1) begin
      pend_place = entry[PEND_ADDR_W-1:0] - pend_rd;
      if ({1'b0, pend_place} < pend_count && u_derand.pend_frame_reg[entry])
        pending_frames = pending_frames + 6'd1;
    end
    case (phase_reg)
      4'd0:    {l1a_queue_bound, frame_queue_bound} = {5'd2, 5'd1};
      4'd1:    {l1a_queue_bound, frame_queue_bound} = {5'd1, 5'd2};
      4'd2:    {l1a_queue_bound, frame_queue_bound} = {5'd1, 5'd1};
      default: {l1a_queue_bound, frame_queue_bound} = {5'd2, 5'd1};
    endcase
    case (phase_reg)
      4'd0:    {l1a_pend_bound, frame_pend_bound} = {6'd2, 6'd1};
      4'd3:    {l1a_pend_bound, frame_pend_bound} = {6'd3, 6'd2};
      4'd4:    {l1a_pend_bound, frame_pend_bound} = {6'd3, 6'd2};
      4'd7:    {l1a_pend_bound, frame_pend_bound} = {6'd2, 6'd1};
      4'd8:    {l1a_pend_bound, frame_pend_bound} = {6'd2, 6'd1};
      4'd9:    {l1a_pend_bound, frame_pend_bound} = {6'd2, 6'd1};
      default: {l1a_pend_bound, frame_pend_bound} = {6'd2, 6'd2};
    endcase
  end

  always @(*) begin
    if (checking) begin
      assert (queued_frames <= frame_queue_bound);
      assert (queue_count - queued_frames <= l1a_queue_bound);
      assert (pending_frames <= frame_pend_bound);
      assert (pend_count - pending_frames <= l1a_pend_bound);
    end
  end

  genvar e;
  generate
    for (e = 0; e < 16; e = e + 1) begin : g_queue_entry
      localparam [3:0] OFFSET = e;
      wire [Q_W-1:0] plan = u_match.queue_mem[queue_rd+OFFSET];
      wire [2:0] win_first = plan[Q_WIN_FIRST+:3];
      wire [2:0] win_last = plan[Q_WIN_LAST+:3];
      wire [2:0] trig_pos = plan[Q_TRIG+:3];
      wire [2:0] read_last = plan[Q_READ_LAST+:3];
      wire stream = plan[Q_STREAM];
      wire [PEND_ADDR_W-1:0] index = head_index + {1'b0, OFFSET};
      assign entry_reads[e] = {3'd0, read_last} + 6'd1;
      assign entry_stream[e] = stream;
      assign entry_win_last[e] = win_last;
      assign entry_win_first[e] = win_first;
      assign entry_read_last[e] = read_last;
      always @(*) begin
        if (checking && {1'b0, OFFSET} < queue_count) begin
          assert (stream == u_derand.pend_frame_reg[index]);
          if (stream) begin
            assert (win_first == 3'd0 && win_last <= 3'd3 && read_last == win_last);
          end else begin
            assert (win_first <= 3'd1 && win_first <= win_last && win_last - win_first <= 3'd4);
            assert (trig_pos != 3'd0 && trig_pos <= win_last);
            if (win_first == 3'd1) assert (trig_pos == 3'd1);
            assert (read_last == win_last + {2'd0, trig_pos == win_last});
          end
        end
      end
    end
  endgenerate

endmodule
