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
    input wire                                   o_reg_ack,
    input wire [                `CTC_REG_DW-1:0] o_reg_rdata,
    input wire                                   store_valid_reg,
    input wire [               `CTC_L1_ADDR_W:0] fill_reg
);

  localparam REC_W = `CTC_REC_W(16 * N_BOARDS);
  localparam READ_LATENCY = 3;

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

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> $past(
      read_accept, READ_LATENCY
  ))
  else $error("ctc_l1buf: response without a request");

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
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rec_valid && seen_reg |-> s_rec_xing == prev_xing_reg + 1'b1)
  else $error("ctc_l1buf: record %0d out of crossing order", s_rec_xing);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg <= `CTC_L1_DEPTH)
  else $error("ctc_l1buf: fill count beyond the ring");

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
    .o_reg_ack      (o_reg_ack),
    .o_reg_rdata    (o_reg_rdata),
    .store_valid_reg(store_valid_reg),
    .fill_reg       (fill_reg)
);
