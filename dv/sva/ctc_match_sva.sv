// =============================================================================
// ctc_match_sva.sv : checker bound into ctc_match
// =============================================================================
`include "ctc_defs.vh"

module ctc_match_sva #(
    parameter N_BOARDS    = 16,
    parameter QUEUE_DEPTH = 16,
    parameter READ_LATENCY = 3,
    parameter OUT_DEPTH   = 4,
    parameter READ_BOUND  = 150,
    parameter QUEUE_BOUND = 1,
    parameter REC_WAIT_BOUND = 1
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_l1a_valid,
    input wire [                `CTC_XING_W-1:0] s_l1a_trig,
    input wire [                `CTC_XING_W-1:0] s_l1a_first,
    input wire [             `CTC_WIN_LEN_W-1:0] s_l1a_len,
    input wire                                   m_rd_valid,
    input wire                                   m_rd_ready,
    input wire [                `CTC_XING_W-1:0] m_rd_xing,
    input wire                                   s_rd_valid,
    input wire                                   resp_window,
    input wire                                   m_rec_valid,
    input wire                                   m_rec_ready,
    input wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] m_rec,
    input wire [            `CTC_REC_FLAG_W-1:0] m_rec_flags,
    input wire                                   m_rec_last,
    input wire [                `CTC_BCID_W-1:0] m_rec_bcid,
    input wire                                   m_rec_bcid_na,
    input wire                                   m_tb_valid,
    input wire [                            4:0] queue_count_reg,
    input wire                                   queue_pop,
    input wire [                            2:0] out_count_reg,
    input wire [                            2:0] reserved_reg
);

  localparam XING_W = `CTC_XING_W;
  localparam [XING_W-1:0] PRE_MAX = `CTC_WIN_MAX - 1;

  wire [XING_W-1:0] l1a_pre = s_l1a_trig - s_l1a_first;
  wire              out_push = s_rd_valid && resp_window;

  // ---------------------------------------------------------------------------
  // L1A input
  // ---------------------------------------------------------------------------
  a_l1a_window_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_l1a_valid |-> s_l1a_len >= 3'd1 && s_l1a_len <= `CTC_WIN_MAX &&
      l1a_pre <= PRE_MAX && l1a_pre < {{(XING_W - 3) {1'b0}}, s_l1a_len})
  else $error("ctc_match: L1A window outside the legal settings");

  a_l1a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_l1a_valid |-> queue_count_reg < QUEUE_DEPTH)
  else $error("ctc_match: L1A queue overflow");

  a_l1a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= QUEUE_DEPTH)
  else $error("ctc_match: L1A queue count beyond its depth");

  // The next two hold with the derandomizer as the record consumer. A
  // testbench that stalls m_rec_ready at random turns them off.
  a_l1a_queue_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= QUEUE_BOUND)
  else $error("ctc_match: %0d L1As queued, more than %0d", queue_count_reg, QUEUE_BOUND);

  int unsigned rec_wait;

  always @(posedge clk) begin
    if (!rst_n || !(m_rec_valid && !m_rec_ready)) rec_wait <= 0;
    else rec_wait <= rec_wait + 1;
  end

  a_rec_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_ready |-> rec_wait < REC_WAIT_BOUND)
  else $error("ctc_match: window record waiting more than %0d cycles", REC_WAIT_BOUND);

  a_l1a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_reg != 5'd0)
  else $error("ctc_match: L1A queue underflow");

  // ---------------------------------------------------------------------------
  // Read requests and responses
  // ---------------------------------------------------------------------------
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_xing
  ))
  else $error("ctc_match: read request dropped or changed before acceptance");

  a_response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid == $past(
      m_rd_valid && m_rd_ready, READ_LATENCY
  ))
  else $error("ctc_match: buffer response not %0d cycles after its read", READ_LATENCY);

  // ---------------------------------------------------------------------------
  // Window record output
  // ---------------------------------------------------------------------------
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_ready |=> m_rec_valid &&
      $stable(
      {m_rec, m_rec_flags, m_rec_last, m_rec_bcid, m_rec_bcid_na}
  ))
  else $error("ctc_match: window record dropped or changed before transfer");

  a_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> !$isunknown(
      {m_rec_flags, m_rec_last, m_rec_bcid, m_rec_bcid_na}
  ))
  else $error("ctc_match: unknown window record fields");

  a_bcid_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_last |-> m_rec_bcid == 12'd0 && !m_rec_bcid_na)
  else $error("ctc_match: BCID fields on a record that is not the last");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push |-> out_count_reg < OUT_DEPTH || (m_rec_valid && m_rec_ready))
  else $error("ctc_match: output queue overflow");

  a_out_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count_reg <= reserved_reg && reserved_reg <= OUT_DEPTH)
  else $error("ctc_match: output entries beyond the reservation");

  // ---------------------------------------------------------------------------
  // Events out never outnumber L1As in
  // ---------------------------------------------------------------------------
  reg [31:0] l1a_total_reg;
  reg [31:0] last_total_reg;
  reg [31:0] tb_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_total_reg  <= 32'd0;
      last_total_reg <= 32'd0;
      tb_total_reg   <= 32'd0;
    end else begin
      l1a_total_reg  <= l1a_total_reg + {31'd0, s_l1a_valid};
      last_total_reg <= last_total_reg + {31'd0, m_rec_valid && m_rec_ready && m_rec_last};
      tb_total_reg   <= tb_total_reg + {31'd0, m_tb_valid};
    end
  end

  a_events_follow_l1as :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_total_reg <= l1a_total_reg && tb_total_reg <= l1a_total_reg)
  else $error("ctc_match: more events than L1As");

  // ---------------------------------------------------------------------------
  // Read bound
  // ---------------------------------------------------------------------------
  // Every record of an L1A is requested within READ_BOUND cycles of its
  // arrival, which keeps the oldest window record ahead of the ring's write
  // pointer at every legal latency.
  reg [31:0] now_reg;
  reg [31:0] arrival_mem    [0:QUEUE_DEPTH-1];
  reg [ 3:0] arrival_wr_reg;
  reg [ 3:0] arrival_rd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg        <= 32'd0;
      arrival_wr_reg <= 4'd0;
      arrival_rd_reg <= 4'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
      if (s_l1a_valid) begin
        arrival_mem[arrival_wr_reg] <= now_reg;
        arrival_wr_reg              <= arrival_wr_reg + 4'd1;
      end
      if (queue_pop) arrival_rd_reg <= arrival_rd_reg + 4'd1;
    end
  end

  a_read_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count_reg != 5'd0 |-> now_reg - arrival_mem[arrival_rd_reg] <= READ_BOUND)
  else $error("ctc_match: L1A waiting more than %0d cycles for its reads", READ_BOUND);

endmodule

bind ctc_match ctc_match_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_match_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_l1a_valid    (s_l1a_valid),
    .s_l1a_trig     (s_l1a_trig),
    .s_l1a_first    (s_l1a_first),
    .s_l1a_len      (s_l1a_len),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .m_rd_xing      (m_rd_xing),
    .s_rd_valid     (s_rd_valid),
    .resp_window    (resp_window),
    .m_rec_valid    (m_rec_valid),
    .m_rec_ready    (m_rec_ready),
    .m_rec          (m_rec),
    .m_rec_flags    (m_rec_flags),
    .m_rec_last     (m_rec_last),
    .m_rec_bcid     (m_rec_bcid),
    .m_rec_bcid_na  (m_rec_bcid_na),
    .m_tb_valid     (m_tb_valid),
    .queue_count_reg(queue_count_reg),
    .queue_pop      (queue_pop),
    .out_count_reg  (out_count_reg),
    .reserved_reg   (reserved_reg)
);
