// =============================================================================
// ctc_match_sva.sv : checker bound into ctc_match
// =============================================================================
`include "ctc_defs.vh"

module ctc_match_sva #(
    parameter N_BOARDS    = 16,
    parameter QUEUE_DEPTH = 16,
    parameter READ_LATENCY = 3,
    parameter OUT_DEPTH   = 6,
    parameter READ_BOUND  = 150,
    parameter QUEUE_BOUND = 4,
    parameter REC_WAIT_BOUND = 1
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [               `CTC_PHASE_W-1:0] i_phase,
    input wire                                   s_l1a_valid,
    input wire [                `CTC_XING_W-1:0] s_l1a_trig,
    input wire [                `CTC_XING_W-1:0] s_l1a_first,
    input wire [             `CTC_WIN_LEN_W-1:0] s_l1a_len,
    input wire                                   s_str_valid,
    input wire [                `CTC_XING_W-1:0] s_str_first,
    input wire [           `CTC_FRAME_LEN_W-1:0] s_str_len,
    input wire [                `CTC_BCID_W-1:0] s_str_bcid,
    input wire                                   s_r3_valid,
    input wire [                `CTC_XING_W-1:0] s_r3_trig,
    input wire [                              2:0] i_admit,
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
  // Admitted requests, in the order stream, L1A, regional
  wire              str_in = s_str_valid && i_admit[0];
  wire              l1a_in = s_l1a_valid && i_admit[1];
  wire              r3_in = s_r3_valid && i_admit[2];
  wire              request = l1a_in || str_in || r3_in;
  wire [       1:0] requests = {1'b0, str_in} + {1'b0, l1a_in} + {1'b0, r3_in};

  // ---------------------------------------------------------------------------
  // Requests in
  // ---------------------------------------------------------------------------
  a_l1a_window_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_l1a_valid |-> s_l1a_len >= 3'd1 && s_l1a_len <= `CTC_WIN_MAX &&
      l1a_pre <= PRE_MAX && l1a_pre < {{(XING_W - 3) {1'b0}}, s_l1a_len})
  else $error("ctc_match: L1A window outside the legal settings");

  a_str_frame_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_str_valid |-> s_str_len >= 3'd1 && s_str_len <= `CTC_FRAME_XINGS)
  else $error("ctc_match: stream request with frame length %0d", s_str_len);

  // Admitted requests of one cycle all find room, and refused ones form the
  // tail of the cycle's requests
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> queue_count_reg + requests <= QUEUE_DEPTH)
  else $error("ctc_match: request queue overflow");

  a_queue_push_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> queue_count_reg == $past(queue_count_reg) + $past(requests) - $past(queue_pop))
  else $error("ctc_match: admitted request not queued");

  a_refused_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_str_valid && !str_in && (l1a_in || r3_in)) && !(s_l1a_valid && !l1a_in && r3_in))
  else $error("ctc_match: request admitted behind a refused one of the same cycle");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= QUEUE_DEPTH)
  else $error("ctc_match: request queue count beyond its depth");

  // The wait bound and the occupancy bound hold with the derandomizer as
  // the record consumer. A testbench that stalls m_rec_ready at random turns
  // them off.
  int unsigned rec_wait;
  int          rec_wait_extra;

  always @(posedge clk) begin
    if (!rst_n || !(m_rec_valid && !m_rec_ready)) rec_wait <= 0;
    else rec_wait <= rec_wait + 1;
  end

  // The derandomizer retires each refused request ahead of a request in a
  // cycle of its own, so the first record of a request may wait that much
  // longer (order list below)
  a_rec_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_ready |-> rec_wait < REC_WAIT_BOUND + rec_wait_extra)
  else $error("ctc_match: window record waiting more than %0d cycles", REC_WAIT_BOUND +
                rec_wait_extra);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_reg != 5'd0)
  else $error("ctc_match: request queue underflow");

  // ---------------------------------------------------------------------------
  // Read requests and responses
  // ---------------------------------------------------------------------------
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_xing
  ))
  else $error("ctc_match: read request dropped or changed before acceptance");

  // An answer is due only for a read with no reset after it, because reset
  // abandons the reads in flight even when it is shorter than the latency.
  int unsigned run_cycles;

  always @(posedge clk) begin
    if (!rst_n) run_cycles <= 0;
    else if (run_cycles < READ_LATENCY) run_cycles <= run_cycles + 1;
  end

  a_response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_valid == ($past(m_rd_valid && m_rd_ready, READ_LATENCY) && run_cycles >= READ_LATENCY))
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
  // Events and frames out follow requests in
  // ---------------------------------------------------------------------------
  reg [31:0] l1a_total_reg;
  reg [31:0] str_total_reg;
  reg [31:0] r3_total_reg;
  reg [31:0] last_total_reg;
  reg [31:0] tb_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_total_reg  <= 32'd0;
      str_total_reg  <= 32'd0;
      r3_total_reg   <= 32'd0;
      last_total_reg <= 32'd0;
      tb_total_reg   <= 32'd0;
    end else begin
      l1a_total_reg  <= l1a_total_reg + {31'd0, l1a_in};
      str_total_reg  <= str_total_reg + {31'd0, str_in};
      r3_total_reg   <= r3_total_reg + {31'd0, r3_in};
      last_total_reg <= last_total_reg + {31'd0, m_rec_valid && m_rec_ready && m_rec_last};
      tb_total_reg   <= tb_total_reg + {31'd0, m_tb_valid};
    end
  end

  a_events_follow_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_total_reg <= l1a_total_reg + str_total_reg + r3_total_reg &&
      tb_total_reg <= l1a_total_reg)
  else $error("ctc_match: more events than requests");

  // Requests in release order (stream, L1A, regional within one cycle),
  // until the last record of each has transferred. A frame has exactly its
  // length in records and ends with the BCID of its request. A regional
  // request has one record, which carries its own BCID.
  localparam ORDER_DEPTH = 32;

  reg         order_stream_mem [0:ORDER_DEPTH-1];
  reg         order_r3_mem     [0:ORDER_DEPTH-1];
  reg  [ 2:0] order_len_mem    [0:ORDER_DEPTH-1];
  reg  [11:0] order_bcid_mem   [0:ORDER_DEPTH-1];
  reg  [ 4:0] order_wr_reg;
  reg  [ 4:0] order_rd_reg;
  reg  [ 5:0] order_count_reg;
  reg  [ 2:0] order_seen_reg;
  reg  [ 7:0] order_refused_mem[0:ORDER_DEPTH-1];
  reg  [ 7:0] refused_run_reg;
  wire [ 1:0] refused_now = {1'b0, s_str_valid && !str_in} + {1'b0, s_l1a_valid && !l1a_in} +
      {1'b0, s_r3_valid && !r3_in};
  wire        rec_take = m_rec_valid && m_rec_ready;
  wire        order_stream = order_stream_mem[order_rd_reg];
  wire        order_r3 = order_r3_mem[order_rd_reg];
  wire [ 4:0] l1a_place = order_wr_reg + {4'd0, str_in};
  wire [ 4:0] r3_place = l1a_place + {4'd0, l1a_in};
  wire        order_known = order_count_reg != 6'd0;

  always_comb
    rec_wait_extra = (order_known && order_seen_reg == 3'd0) ? int'(order_refused_mem[order_rd_reg]) : 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_wr_reg    <= 5'd0;
      order_rd_reg    <= 5'd0;
      order_count_reg <= 6'd0;
      order_seen_reg  <= 3'd0;
      refused_run_reg <= 8'd0;
    end else begin
      // Refused requests are always the last of their cycle
      if (request) refused_run_reg <= {6'd0, refused_now};
      else refused_run_reg <= refused_run_reg + {6'd0, refused_now};
      if (str_in) order_refused_mem[order_wr_reg] <= refused_run_reg;
      if (l1a_in) order_refused_mem[l1a_place] <= str_in ? 8'd0 : refused_run_reg;
      if (r3_in) order_refused_mem[r3_place] <= (str_in || l1a_in) ? 8'd0 : refused_run_reg;
      if (str_in) begin
        order_stream_mem[order_wr_reg] <= 1'b1;
        order_r3_mem[order_wr_reg]     <= 1'b0;
        order_len_mem[order_wr_reg]    <= s_str_len;
        order_bcid_mem[order_wr_reg]   <= s_str_bcid;
      end
      if (l1a_in) begin
        order_stream_mem[l1a_place] <= 1'b0;
        order_r3_mem[l1a_place]     <= 1'b0;
        order_len_mem[l1a_place]    <= s_l1a_len;
        order_bcid_mem[l1a_place]   <= 12'd0;
      end
      if (r3_in) begin
        order_stream_mem[r3_place] <= 1'b0;
        order_r3_mem[r3_place]     <= 1'b1;
        order_len_mem[r3_place]    <= 3'd1;
        order_bcid_mem[r3_place]   <= 12'd0;
      end
      order_wr_reg <= order_wr_reg + {3'd0, requests};
      if (rec_take && m_rec_last) begin
        order_rd_reg   <= order_rd_reg + 5'd1;
        order_seen_reg <= 3'd0;
      end else if (rec_take) begin
        order_seen_reg <= order_seen_reg + 3'd1;
      end
      order_count_reg <= order_count_reg + {4'd0, requests} - {5'd0, rec_take && m_rec_last};
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_reg < ORDER_DEPTH)
  else $error("ctc_match: checker's request order overflow");

  a_rec_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> order_known)
  else $error("ctc_match: window record with no request waiting");

  a_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> m_rec_last == (order_seen_reg + 3'd1 == order_len_mem[order_rd_reg]))
  else $error("ctc_match: %0d records where the request asks for %0d", order_seen_reg + 3'd1,
                order_len_mem[order_rd_reg]);

  a_frame_bcid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && m_rec_last && order_stream |->
      m_rec_bcid == order_bcid_mem[order_rd_reg] && !m_rec_bcid_na)
  else $error("ctc_match: frame ends with BCID %h/%b", m_rec_bcid, m_rec_bcid_na);

  a_r3_bcid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && order_known && order_r3 |->
      m_rec_last && m_rec_bcid == m_rec[`CTC_REC_BCID_LSB(16 * N_BOARDS)+:12] &&
      m_rec_bcid_na == (m_rec_flags[`CTC_REC_FLAG_NODATA] || m_rec_flags[`CTC_REC_FLAG_DBE]))
  else $error("ctc_match: regional record with last %b and BCID %h/%b", m_rec_last, m_rec_bcid,
                m_rec_bcid_na);

  // ---------------------------------------------------------------------------
  // Queue occupancy bound
  // ---------------------------------------------------------------------------
  // The occupancy bound holds in crossings of full length. A crossing cut
  // short lets requests accumulate, so each cut lifts the bound. It returns
  // from the fourth crossing after the one cut short, in the first cycle in
  // which the queue is empty and every refused request lies ahead of a
  // request that has had a record taken, since a refused request still in
  // the derandomizer delays the records behind it.
  localparam [1:0] SETTLE_XINGS = 2'd3;

  reg [`CTC_PHASE_W-1:0] phase_before_reg;
  reg [             1:0] cut_age_reg;
  reg                    refused_wait_reg;
  reg [             4:0] refused_next_reg;
  reg                    bound_armed_reg;
  wire                   crossing_cut = i_phase == {`CTC_PHASE_W{1'b0}} &&
                                        phase_before_reg != `CTC_PHASE_W'(9);
  wire                   crossing_start = i_phase == {`CTC_PHASE_W{1'b0}} && !crossing_cut;
  wire                   refused_any = s_str_valid && !str_in || s_l1a_valid && !l1a_in ||
                                       s_r3_valid && !r3_in;
  wire                   refused_clear = refused_wait_reg && rec_take && order_known &&
                                         order_rd_reg == refused_next_reg;
  wire                   cut_settled = cut_age_reg == SETTLE_XINGS ||
                                       crossing_start && cut_age_reg == SETTLE_XINGS - 2'd1;
  wire                   bound_settled = cut_settled && !crossing_cut &&
                                         queue_count_reg == 5'd0 && !refused_any &&
                                         (!refused_wait_reg || refused_clear);

  // A refused request is retired before the next admitted request gives a
  // record
  always @(posedge clk) begin
    if (!rst_n) begin
      refused_wait_reg <= 1'b0;
      refused_next_reg <= 5'd0;
    end else if (refused_any) begin
      refused_wait_reg <= 1'b1;
      refused_next_reg <= order_wr_reg + {3'd0, requests};
    end else if (refused_clear) begin
      refused_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    phase_before_reg <= i_phase;
    if (!rst_n) cut_age_reg <= SETTLE_XINGS;
    else if (crossing_cut) cut_age_reg <= 2'd0;
    else if (crossing_start && cut_age_reg != SETTLE_XINGS) cut_age_reg <= cut_age_reg + 2'd1;
    if (!rst_n || bound_settled) bound_armed_reg <= 1'b1;
    else if (crossing_cut) bound_armed_reg <= 1'b0;
  end

  a_queue_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_armed_reg |-> queue_count_reg <= QUEUE_BOUND)
  else $error("ctc_match: %0d requests queued, more than %0d", queue_count_reg, QUEUE_BOUND);

  // ---------------------------------------------------------------------------
  // Read bound
  // ---------------------------------------------------------------------------
  // Every record of a request is asked for within READ_BOUND cycles of its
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
      if (requests > 2'd0) arrival_mem[arrival_wr_reg] <= now_reg;
      if (requests > 2'd1) arrival_mem[arrival_wr_reg+4'd1] <= now_reg;
      if (requests > 2'd2) arrival_mem[arrival_wr_reg+4'd2] <= now_reg;
      arrival_wr_reg <= arrival_wr_reg + {2'd0, requests};
      if (queue_pop) arrival_rd_reg <= arrival_rd_reg + 4'd1;
    end
  end

  a_read_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count_reg != 5'd0 |-> now_reg - arrival_mem[arrival_rd_reg] <= READ_BOUND)
  else $error("ctc_match: request waiting more than %0d cycles for its reads", READ_BOUND);

endmodule
