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
  integer   stage;
  integer   entry;

  // Oldest first: output entries, answers, then the read being issued. The
  // window items after the last end of window belong to the queue head.
  always @(*) begin
    out_last = 3'd0;
    window_open = 1'b0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if (entry[2:0] < out_count) begin
        window_open = !u_match.out_mem[out_rd+entry[1:0]][OUT_LAST];
        if (u_match.out_mem[out_rd+entry[1:0]][OUT_LAST]) out_last = out_last + 3'd1;
      end
    end
    flight_window = 3'd0;
    flight_last = 3'd0;
    window_timing_ok = 1'b1;
    for (stage = READ_LATENCY - 1; stage >= 0; stage = stage - 1) begin
      if (answer_reg[stage] && u_match.tag_reg[stage][TAG_WINDOW]) begin
        flight_window = flight_window + 3'd1;
        window_open = !u_match.tag_reg[stage][TAG_WIN_LAST];
        if (phase_reg < 4'd5 + stage[3:0]) window_timing_ok = 1'b0;
        if (u_match.tag_reg[stage][TAG_WIN_LAST]) flight_last = flight_last + 3'd1;
      end
    end
    if (issue_valid && issue_window) begin
      flight_window = flight_window + 3'd1;
      window_open = !issue_win_last;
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
  wire       str_now = (frame_gap_reg == 3'd0);
  wire [4:0] new_count = {4'd0, l1a_now_reg} + {4'd0, str_now};
  wire [4:0] older_count = (queue_count > new_count) ? queue_count - new_count : 5'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_now_reg <= 1'b0;
    end else if (l1a_valid) begin
      l1a_now_reg <= 1'b1;
    end else if (phase_reg == LAST_PHASE) begin
      l1a_now_reg <= 1'b0;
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
  end

  always @(*) begin
    if (checking) begin
      assert (older_reads <= older_bound);
      assert (queue_count <= count_bound);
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
      always @(*) begin
        if (checking && {1'b0, OFFSET} < queue_count) begin
          assert (stream == u_derand.pend_frame_reg[index]);
          if (stream) begin
            assert (win_first == 3'd0 && win_last <= 3'd3 && read_last == win_last);
          end else begin
            assert (win_first <= 3'd1 && win_first <= win_last && win_last - win_first <= 3'd4);
            assert (read_last == win_last || read_last == win_last + 3'd1);
            assert (read_last <= 3'd5);
          end
        end
      end
    end
  endgenerate

endmodule
