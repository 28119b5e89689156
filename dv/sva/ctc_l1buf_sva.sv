// =============================================================================
// ctc_l1buf_sva.sv : checker bound into ctc_l1buf
// =============================================================================
`include "ctc_defs.vh"

module ctc_l1buf_sva #(
    parameter N_BOARDS = 16
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_rec_valid,
    input wire [                `CTC_XING_W-1:0] s_rec_xing,
    input wire                                   s_rd_valid,
    input wire                                   s_rd_ready,
    input wire [                `CTC_XING_W-1:0] s_rd_xing,
    input wire                                   m_rd_valid,
    input wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] m_rd_rec,
    input wire [            `CTC_REC_FLAG_W-1:0] m_rd_flags,
    input wire                                   i_clear,
    input wire                                   o_reg_ack,
    input wire [                `CTC_REG_DW-1:0] o_reg_rdata,
    input wire                                   store_valid_reg,
    input wire [               `CTC_L1_ADDR_W:0] fill_reg,
    input wire [                `CTC_REG_DW-1:0] stale_count_reg
);

  localparam REC_W = `CTC_REC_W(16 * N_BOARDS);
  localparam READ_LATENCY = 3;
  localparam XING_W = `CTC_XING_W;
  localparam ADDR_W = `CTC_L1_ADDR_W;
  localparam DEPTH = `CTC_L1_DEPTH;
  localparam WRITE_DELAY = 2;

  wire read_accept = s_rd_valid && s_rd_ready;
  wire nodata = m_rd_flags[`CTC_REC_FLAG_NODATA];
  wire sbe = m_rd_flags[`CTC_REC_FLAG_SBE];
  wire dbe = m_rd_flags[`CTC_REC_FLAG_DBE];

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rd_ready)
  else $error("ctc_l1buf: s_rd_ready high in reset");

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_rd_valid && !o_reg_ack)
  else $error("ctc_l1buf: response in the cycle after reset");

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  a_no_read_in_write :
  assert property (@(posedge clk) store_valid_reg |-> !s_rd_ready)
  else $error("ctc_l1buf: read accepted in the write cycle");

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_valid && !s_rd_ready |=> s_rd_valid && $stable(
      s_rd_xing
  ))
  else $error("ctc_l1buf: read request dropped or changed before acceptance");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid |-> !$isunknown(s_rd_xing))
  else $error("ctc_l1buf: unknown read crossing");

  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_accept |-> ##READ_LATENCY m_rd_valid)
  else $error("ctc_l1buf: response missing %0d cycles after a read", READ_LATENCY);

  // A read accepted before reset is never answered, however short the reset
  int unsigned run_cycles;

  always @(posedge clk) begin
    if (!rst_n) run_cycles <= 0;
    else if (run_cycles < READ_LATENCY) run_cycles <= run_cycles + 1;
  end

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid |-> $past(read_accept, READ_LATENCY) && run_cycles >= READ_LATENCY)
  else $error("ctc_l1buf: response without a request since reset");

  // ---------------------------------------------------------------------------
  // Response contents
  // ---------------------------------------------------------------------------
  a_empty_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && (nodata || dbe) |-> m_rd_rec == {REC_W{1'b0}})
  else $error("ctc_l1buf: no-data or uncorrectable record not empty");

  a_nodata_no_errors :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid && nodata |-> !sbe && !dbe)
  else $error("ctc_l1buf: no-data record with error flags");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> !$isunknown(
      {m_rd_flags, m_rd_rec}
  ))
  else $error("ctc_l1buf: unknown bits in a response");

  // ---------------------------------------------------------------------------
  // Record stream and ring fill
  // ---------------------------------------------------------------------------
  // A testbench that drops a record on purpose clears order_check around it.
  // The buffer needs the order only while the ring fills; afterwards the tag
  // turns a slot a write missed into a no-data read.
  bit                   order_check = 1'b1;
  reg                   seen_reg;
  reg [`CTC_XING_W-1:0] prev_xing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (s_rec_valid) begin
      seen_reg      <= 1'b1;
      prev_xing_reg <= s_rec_xing;
    end
  end

  a_records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !order_check)
      s_rec_valid && seen_reg |-> s_rec_xing == prev_xing_reg + 1'b1)
  else $error("ctc_l1buf: record %0d out of crossing order", s_rec_xing);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg <= `CTC_L1_DEPTH)
  else $error("ctc_l1buf: fill count beyond the ring");

  // ---------------------------------------------------------------------------
  // Crossing of each slot and the no-data rule
  // ---------------------------------------------------------------------------
  // The checker keeps, apart from the design, the crossing last written to
  // each slot and the crossings written since reset, and predicts each read.
  reg  [      XING_W-1:0] slot_xing      [0:DEPTH-1];
  reg  [ WRITE_DELAY-1:0] wr_pipe;
  reg  [      XING_W-1:0] wr_xing_pipe   [0:WRITE_DELAY-1];
  reg  [      XING_W-1:0] chk_last;
  reg  [        ADDR_W:0] chk_fill;
  reg  [READ_LATENCY-1:0] rd_in_ring;
  reg  [READ_LATENCY-1:0] rd_gone;
  reg  [READ_LATENCY-1:0] rd_own;
  wire [      XING_W-1:0] rd_age = chk_last - s_rd_xing;
  wire                    now_in_ring = ({1'b0, rd_age} < {{(XING_W - ADDR_W) {1'b0}}, chk_fill});
  wire                    now_gone = !now_in_ring && !rd_age[XING_W-1] && (chk_fill == DEPTH);
  wire                    now_own = slot_xing[s_rd_xing[ADDR_W-1:0]] == s_rd_xing;
  wire                    e_in_ring = rd_in_ring[READ_LATENCY-1];
  wire                    e_gone = rd_gone[READ_LATENCY-1];
  wire                    e_own = rd_own[READ_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pipe  <= '0;
      chk_last <= '0;
      chk_fill <= '0;
    end else begin
      wr_pipe         <= {wr_pipe[WRITE_DELAY-2:0], s_rec_valid};
      wr_xing_pipe[0] <= s_rec_xing;
      for (int i = 1; i < WRITE_DELAY; i++) wr_xing_pipe[i] <= wr_xing_pipe[i-1];
      if (wr_pipe[WRITE_DELAY-1]) begin
        slot_xing[wr_xing_pipe[WRITE_DELAY-1][ADDR_W-1:0]] <= wr_xing_pipe[WRITE_DELAY-1];
        chk_last <= wr_xing_pipe[WRITE_DELAY-1];
        if (chk_fill != DEPTH) chk_fill <= chk_fill + 1'b1;
      end
    end
    rd_in_ring <= {rd_in_ring[READ_LATENCY-2:0], now_in_ring};
    rd_gone    <= {rd_gone[READ_LATENCY-2:0], now_gone};
    rd_own     <= {rd_own[READ_LATENCY-2:0], now_own};
  end

  a_fill_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg == chk_fill)
  else $error("ctc_l1buf: fill %0d, checker counts %0d", fill_reg, chk_fill);

  a_nodata_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !e_in_ring |-> nodata && !sbe && !dbe)
  else $error("ctc_l1buf: crossing outside the ring read as a record");

  // Never another crossing's record: a slot last written for another
  // crossing reads as no-data, or as a double error when a word is lost
  a_other_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && e_in_ring && !e_own |-> nodata || dbe)
  else $error("ctc_l1buf: record of another crossing delivered as data");

  a_own_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && e_in_ring && e_own && nodata |-> !sbe && !dbe)
  else $error("ctc_l1buf: no-data record of its own slot with error flags");

  // L1_STALE_CNT: one per no-data read of an overwritten crossing or of a slot
  // holding another crossing, after a tally cycle, saturating, cleared
  wire     stale_read = m_rd_valid && (e_gone || (e_in_ring && nodata));
  reg      stale_tally;
  reg [`CTC_REG_DW-1:0] stale_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_tally <= 1'b0;
      stale_model <= '0;
    end else begin
      stale_tally <= stale_read;
      if (i_clear) stale_model <= '0;
      else if (stale_tally && stale_model != {`CTC_REG_DW{1'b1}}) stale_model <= stale_model + 1'b1;
    end
  end

  a_stale_count :
  assert property (@(posedge clk) disable iff (!rst_n) stale_count_reg == stale_model)
  else $error("ctc_l1buf: L1_STALE_CNT %0d, checker counts %0d", stale_count_reg, stale_model);

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == {`CTC_REG_DW{1'b0}})
  else $error("ctc_l1buf: o_reg_rdata not 0 without an acknowledge");

endmodule

bind ctc_l1buf ctc_l1buf_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_l1buf_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_rec_valid    (s_rec_valid),
    .s_rec_xing     (s_rec_xing),
    .s_rd_valid     (s_rd_valid),
    .s_rd_ready     (s_rd_ready),
    .s_rd_xing      (s_rd_xing),
    .m_rd_valid     (m_rd_valid),
    .m_rd_rec       (m_rd_rec),
    .m_rd_flags     (m_rd_flags),
    .i_clear        (i_clear),
    .o_reg_ack      (o_reg_ack),
    .o_reg_rdata    (o_reg_rdata),
    .store_valid_reg(store_valid_reg),
    .fill_reg       (fill_reg),
    .stale_count_reg(stale_count_reg)
);
