// =============================================================================
// ctc_fv_match.sv : matcher queue and record-wait proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_match #(
    parameter       N_BOARDS       = 4,
    parameter [4:0] QUEUE_BOUND    = 5'd4,
    parameter [3:0] REC_WAIT_BOUND = 4'd1,
    parameter [2:0] WIN_LIMIT      = 3'd3
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               l1a_valid,
    input wire [            `CTC_XING_W-1:0] l1a_trig,
    input wire [            `CTC_XING_W-1:0] l1a_first,
    input wire [         `CTC_WIN_LEN_W-1:0] l1a_len,
    input wire                               str_valid,
    input wire [            `CTC_XING_W-1:0] str_first,
    input wire [       `CTC_FRAME_LEN_W-1:0] str_len,
    input wire [            `CTC_BCID_W-1:0] str_bcid,
    input wire                               r3_valid,
    input wire [            `CTC_XING_W-1:0] r3_trig,
    input wire [           `CTC_PHASE_W-1:0] write_phase,
    input wire                               rd_ready,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] rd_rec,
    input wire [        `CTC_REC_FLAG_W-1:0] rd_flags
);

  // ---------------------------------------------------------------------------
  // Sizes and phases
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam XING_W = `CTC_XING_W;
  localparam PHASE_W = `CTC_PHASE_W;
  localparam FLAG_W = `CTC_REC_FLAG_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam READ_LATENCY = 3;
  localparam FRAME_XINGS = `CTC_FRAME_XINGS;
  localparam QUEUE_DEPTH = 16;

  // Port phases: arrival and slot decision of each kind of request
  localparam [PHASE_W-1:0] STREAM_PHASE = 4'd1;
  localparam [PHASE_W-1:0] STREAM_DECIDE = 4'd2;
  localparam [PHASE_W-1:0] RELEASE_PHASE = 4'd3;
  localparam [PHASE_W-1:0] L1A_DECIDE = 4'd9;
  localparam [PHASE_W-1:0] LAST_PHASE = 4'd9;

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

  wire [PHASE_W-1:0] phase = phase_reg;

  // ---------------------------------------------------------------------------
  // Level-1 buffer
  // ---------------------------------------------------------------------------
  // Reads are refused at most in the write phase, and each accepted read is
  // answered READ_LATENCY cycles later with free contents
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
  // Admission
  // ---------------------------------------------------------------------------
  // As in the derandomizer: fewer than 16 admitted requests with records
  // still to take, counting the requests ahead in the same cycle
  localparam [5:0] ADMIT_LIMIT = 6'd16;

  reg  [5:0] held_reg;
  wire       str_admit = held_reg < ADMIT_LIMIT;
  wire       l1a_admit = held_reg + {5'd0, str_valid} < ADMIT_LIMIT;
  wire       r3_admit = held_reg + {5'd0, str_valid} + {5'd0, l1a_valid} < ADMIT_LIMIT;
  wire [2:0] admit = {r3_admit, l1a_admit, str_admit};
  wire       str_in = str_valid && str_admit;
  wire       l1a_in = l1a_valid && l1a_admit;
  wire       r3_in = r3_valid && r3_admit;

  // ---------------------------------------------------------------------------
  // Unit under proof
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
      .s_r3_valid   (r3_valid),
      .s_r3_trig    (r3_trig),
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

  // ---------------------------------------------------------------------------
  // Record consumer
  // ---------------------------------------------------------------------------
  // Records are taken in every cycle after the slot decision of their
  // request, in release order, as the derandomizer takes them. The requests
  // waiting for a decision all belong to one crossing and one phase: a frame
  // to phase 2, an L1A and the regional request behind it to phase 9.
  wire [1:0] arrivals = {1'b0, str_in} + {1'b0, l1a_in} + {1'b0, r3_in};
  reg  [5:0] undecided_reg;
  reg        newest_frame_reg;
  wire       decide = (undecided_reg != 6'd0) &&
      (newest_frame_reg ? (phase == STREAM_DECIDE) : (phase == L1A_DECIDE));
  wire       take_last = rec_valid && rec_ready && rec_last;

  assign rec_ready = (held_reg != undecided_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg         <= 6'd0;
      undecided_reg    <= 6'd0;
      newest_frame_reg <= 1'b0;
    end else begin
      held_reg      <= held_reg + {4'd0, arrivals} - {5'd0, take_last};
      undecided_reg <= (decide ? 6'd0 : undecided_reg) + {4'd0, arrivals};
      if (arrivals != 2'd0) newest_frame_reg <= !(l1a_in || r3_in);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One L1A and one regional request per crossing at most, both in the
  // release phase, the L1A with a legal window of at most WIN_LIMIT
  // crossings. One stream request per crossing at most, in its own phase,
  // for a frame of 1 to 4 crossings. Frames tile the crossings, so a request
  // comes at least its frame length in crossings after the previous one.
  wire [XING_W-1:0] l1a_pre = l1a_trig - l1a_first;
  reg  [       2:0] frame_gap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_gap_reg <= FRAME_XINGS[2:0];
    end else if (str_valid) begin
      frame_gap_reg <= 3'd0;
    end else if (phase == LAST_PHASE && frame_gap_reg != FRAME_XINGS[2:0]) begin
      frame_gap_reg <= frame_gap_reg + 3'd1;
    end
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (phase <= LAST_PHASE);
    assume (write_phase <= LAST_PHASE);
    if (!init_reg) assume (write_phase == write_phase_reg);
    if (phase != write_phase) assume (rd_ready);
    if (l1a_valid) begin
      assume (rst_n && phase == RELEASE_PHASE);
      assume (l1a_len >= 3'd1 && l1a_len <= WIN_LIMIT);
      assume (l1a_pre < {{(XING_W - 3) {1'b0}}, l1a_len});
    end
    if (r3_valid) assume (rst_n && phase == RELEASE_PHASE);
    if (str_valid) begin
      assume (rst_n && phase == STREAM_PHASE);
      assume (str_len >= 3'd1 && str_len <= FRAME_XINGS[2:0]);
      assume (str_len <= frame_gap_reg);
    end
  end

  wire checking = !init_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Record wait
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
  wire [4:0] queue_count = u_match.queue_count_reg;

  always @(*) begin
    if (checking) begin
`ifdef FV_QUEUE
      assert (queue_count <= QUEUE_BOUND);
      assert ({3'd0, arrivals} + queue_count <= QUEUE_DEPTH);
`endif
`ifdef FV_WAIT
      if (rec_valid && !rec_ready) assert (rec_wait_reg < REC_WAIT_BOUND);
`endif
    end
  end

endmodule
