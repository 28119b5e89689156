// =============================================================================
// ctc_pack_sva.sv : checker bound into ctc_pack
// =============================================================================
`include "ctc_defs.vh"

module ctc_pack_sva #(
    parameter N_BOARDS = 16
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_desc_valid,
    input wire                      s_desc_ready,
    input wire [  `CTC_WIN_MAX-1:0] s_desc_keep,
    input wire [    `CTC_EVF_W-1:0] s_desc_flags,
    input wire [`CTC_RUN_CNT_W-1:0] s_desc_count,
    input wire                      s_desc_frame,
    input wire                      m_drd_valid,
    input wire                      s_drd_valid,
    input wire                      m_free_valid,
    input wire                      m_start_valid,
    input wire [   `CTC_WORD_W-1:0] m_data,
    input wire                      m_data_valid,
    input wire                      m_data_last,
    input wire                      m_data_ready,
    input wire [               2:0] state_reg,
    input wire [               1:0] fifo_count_reg,
    input wire                      fifo_push,
    input wire                      fifo_pop,
    input wire                      rec_here_reg,
    input wire [              31:0] enc_lowest
);

  localparam [2:0] S_XING = 3'd2;

  // The first word after a trailer is a header 0; map words can look like one
  logic in_header_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_header_slot <= 1'b1;
    end else if (m_data_valid && m_data_ready) begin
      in_header_slot <= m_data_last;
    end
  end
  localparam [2:0] S_HIT = 3'd3;
  localparam [2:0] S_MAP = 3'd4;

  // ---------------------------------------------------------------------------
  // Readout stream
  // ---------------------------------------------------------------------------
  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && !m_data_ready |=> m_data_valid && $stable(
      m_data
  ) && $stable(
      m_data_last
  ))
  else $error("ctc_pack: readout word dropped or changed while stalled");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_data_valid |-> !$isunknown(
      {m_data, m_data_last}
  ))
  else $error("ctc_pack: unknown readout word");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_data_valid && !s_desc_ready)
  else $error("ctc_pack: port active in reset");

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_count_reg != 2'd2)
  else $error("ctc_pack: output queue overflow");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count_reg != 2'd0)
  else $error("ctc_pack: output queue underflow");

  a_fifo_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_reg <= 2'd2)
  else $error("ctc_pack: output queue count %0d", fifo_count_reg);

  // ---------------------------------------------------------------------------
  // Slot reads and release
  // ---------------------------------------------------------------------------
  // The slot store serves every read in its own cycle
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) m_drd_valid |=> s_drd_valid)
  else $error("ctc_pack: slot read not answered in the next cycle");

  // A record is read in the cycle of the word before its crossing word, so
  // the crossing word never waits for it
  a_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_XING |-> rec_here_reg || s_drd_valid)
  else $error("ctc_pack: crossing word due before its record");

  a_record_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_HIT || state_reg == S_MAP |-> rec_here_reg)
  else $error("ctc_pack: hit or map word without its record");

  a_no_read_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == S_XING && !rec_here_reg && !s_drd_valid |-> !m_drd_valid)
  else $error("ctc_pack: new read before the record arrived");

  a_hit_has_channel :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == S_HIT |-> enc_lowest != 32'd0)
  else $error("ctc_pack: hit word with no map bit left");

  a_free_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) m_free_valid |-> $past(
      m_data_valid && m_data_ready && m_data_last
  ))
  else $error("ctc_pack: slot released without a trailer transfer");

  a_busy_no_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_valid && s_desc_ready && s_desc_flags[`CTC_EVF_BUSY] && !s_desc_frame |->
      s_desc_keep == 5'd0)
  else $error("ctc_pack: busy descriptor with records");

  a_frame_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_valid && s_desc_frame |-> s_desc_count == 32'd1)
  else $error("ctc_pack: frame descriptor with a count of %0d", s_desc_count);

  // ---------------------------------------------------------------------------
  // Header-0 transfers
  // ---------------------------------------------------------------------------
  a_start_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) m_start_valid == $past(
      m_data_valid && m_data_ready && (m_data[31:28] == `CTC_WT_HDR0 ||
      m_data[31:28] == `CTC_WT_FRAME_HDR0) && in_header_slot
  ))
  else $error("ctc_pack: start pulse does not follow a header 0");

  a_reset_no_start :
  assert property (@(posedge clk) !rst_n |=> !m_start_valid)
  else $error("ctc_pack: start pulse after reset");

  // ---------------------------------------------------------------------------
  // Descriptor take
  // ---------------------------------------------------------------------------
  // A descriptor is due from the first cycle in which the trailer of the last
  // event of the one before is offered on m_data, and from reset. It is taken
  // in the first cycle in which it is due and waiting, and never otherwise.
  logic                      desc_owed;
  logic                      trailer_waiting;
  logic [`CTC_RUN_CNT_W-1:0] events_left;

  wire                       desc_take = s_desc_valid && s_desc_ready;
  wire                       trailer_offer = m_data_valid && m_data_last && !trailer_waiting;
  wire                       desc_due = desc_owed || (trailer_offer && events_left == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_owed       <= 1'b1;
      trailer_waiting <= 1'b0;
      events_left     <= '0;
    end else begin
      trailer_waiting <= m_data_valid && m_data_last && !m_data_ready;
      if (desc_take) begin
        desc_owed   <= 1'b0;
        events_left <= s_desc_count - 1'b1;
      end else if (trailer_offer) begin
        if (events_left == '0) desc_owed <= 1'b1;
        else events_left <= events_left - 1'b1;
      end
    end
  end

  a_take_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take == (desc_due && s_desc_valid))
  else $error("ctc_pack: descriptor take %0d, due %0d, waiting %0d", desc_take, desc_due, s_desc_valid);

endmodule

bind ctc_pack ctc_pack_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_pack_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_desc_valid  (s_desc_valid),
    .s_desc_ready  (s_desc_ready),
    .s_desc_keep   (s_desc_keep),
    .s_desc_flags  (s_desc_flags),
    .s_desc_count  (s_desc_count),
    .s_desc_frame  (s_desc_frame),
    .m_drd_valid   (m_drd_valid),
    .s_drd_valid   (s_drd_valid),
    .m_free_valid  (m_free_valid),
    .m_start_valid (m_start_valid),
    .m_data        (m_data),
    .m_data_valid  (m_data_valid),
    .m_data_last   (m_data_last),
    .m_data_ready  (m_data_ready),
    .state_reg     (state_reg),
    .fifo_count_reg(fifo_count_reg),
    .fifo_push     (fifo_push),
    .fifo_pop      (fifo_pop),
    .rec_here_reg  (rec_here_reg),
    .enc_lowest    (enc_lowest)
);
