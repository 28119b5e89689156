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
    input wire                      s_pkt_valid,
    input wire                      s_pkt_ready,
    input wire [ `CTC_R3_NUM_W-1:0] s_pkt_num,
    input wire                      m_drd_valid,
    input wire                      m_drd_buf,
    input wire                      s_drd_valid,
    input wire                      m_free_valid,
    input wire                      m_pfree_valid,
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
    input wire [              31:0] enc_lowest,
    input wire [              31:0] pkt_lowest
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
  localparam [2:0] S_PKT_HIT = 3'd6;
  localparam [2:0] S_PKT_MAP = 3'd7;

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
      state_reg == S_HIT || state_reg == S_MAP || state_reg == S_PKT_HIT ||
      state_reg == S_PKT_MAP |-> rec_here_reg)
  else $error("ctc_pack: hit or map word without its record");

  a_no_read_in_record :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == S_XING && !rec_here_reg && !s_drd_valid |-> !m_drd_valid)
  else $error("ctc_pack: new read before the record arrived");

  a_hit_has_channel :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == S_HIT |-> enc_lowest != 32'd0)
  else $error("ctc_pack: hit word with no map bit left");

  a_packet_hit_has_channel :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == S_PKT_HIT |-> pkt_lowest != 32'd0)
  else $error("ctc_pack: packet hit word with no region map bit left");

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
  // Unit choice
  // ---------------------------------------------------------------------------
  // A unit is due from reset and from the first cycle in which the trailer
  // of the unit before is offered. The next event of a run held since its
  // descriptor's take waits from the cycle after its previous event's trailer
  // is first offered, and a descriptor or a packet waits while its valid is
  // high. A take is a push of header 0, so a run's later events are seen
  // without a handshake.
  logic                      unit_owed;
  logic                      trailer_waiting;
  logic                      prev_packet;
  logic                      run_waiting;
  logic [`CTC_RUN_CNT_W-1:0] run_left;
  logic                      trailer_packet;
  logic                      took_since_offer;

  wire                       desc_take = s_desc_valid && s_desc_ready;
  wire                       pkt_take = s_pkt_valid && s_pkt_ready;
  wire                       unit_take = fifo_push && state_reg == 3'd0;
  wire                       run_take = unit_take && !desc_take && !pkt_take;
  wire                       trailer_offer = m_data_valid && m_data_last && !trailer_waiting;
  wire                       unit_due = unit_owed || trailer_offer;
  wire                       event_waiting = (run_left != '0) ? run_waiting : s_desc_valid;
  wire                       packet_turn = s_pkt_valid && !(prev_packet && event_waiting);
  wire                       trailer_is_packet = trailer_offer ? prev_packet : trailer_packet;
  wire                       took_now = (took_since_offer && !trailer_offer) || unit_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_owed        <= 1'b1;
      trailer_waiting  <= 1'b0;
      prev_packet      <= 1'b0;
      run_waiting      <= 1'b0;
      run_left         <= '0;
      trailer_packet   <= 1'b0;
      took_since_offer <= 1'b0;
    end else begin
      trailer_waiting <= m_data_valid && m_data_last && !m_data_ready;
      trailer_packet  <= trailer_is_packet;
      unit_owed       <= unit_due && !unit_take;
      took_since_offer <= took_now;
      if (unit_take) prev_packet <= pkt_take;
      if (desc_take) begin
        run_left <= s_desc_count - 1'b1;
      end else if (run_take) begin
        run_left <= run_left - 1'b1;
      end
      if (unit_take && !pkt_take) begin
        run_waiting <= 1'b0;
      end else if (trailer_offer && !prev_packet && run_left != '0) begin
        run_waiting <= 1'b1;
      end
    end
  end

  a_take_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) unit_take |-> unit_due)
  else $error("ctc_pack: unit started before the trailer of the unit before was offered");

  a_packet_first :
  assert property (@(posedge clk) disable iff (!rst_n) unit_due && packet_turn |-> pkt_take)
  else $error("ctc_pack: waiting packet passed over (previous unit packet %0d, event waiting %0d)",
              prev_packet, event_waiting);

  a_event_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_due && event_waiting && !packet_turn |-> unit_take && !pkt_take)
  else $error("ctc_pack: waiting event or frame not started (packet waiting %0d)", s_pkt_valid);

  a_take_only_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_take |-> (pkt_take && packet_turn) || (!pkt_take && event_waiting && !packet_turn))
  else $error("ctc_pack: unit started that was not the one due");

  a_no_packet_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take && prev_packet |-> !event_waiting)
  else $error("ctc_pack: second packet in a row while an event or frame waited");

  a_desc_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take |-> run_left == '0)
  else $error("ctc_pack: descriptor taken with %0d events of a busy run left", run_left);

  // ---------------------------------------------------------------------------
  // Packet order and release
  // ---------------------------------------------------------------------------
  // Lost requests leave gaps in the numbers, so order is checked as a step
  // forward of less than half the number space.
  logic [`CTC_R3_NUM_W-1:0] last_num;
  logic                     num_seen;
  logic [`CTC_R3_NUM_W-1:0] num_step;

  assign num_step = s_pkt_num - last_num;

  always @(posedge clk) begin
    if (!rst_n) begin
      num_seen <= 1'b0;
      last_num <= '0;
    end else if (pkt_take) begin
      num_seen <= 1'b1;
      last_num <= s_pkt_num;
    end
  end

  a_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_take && num_seen |-> num_step != '0 && !num_step[`CTC_R3_NUM_W-1])
  else $error("ctc_pack: packet %0d taken after packet %0d", s_pkt_num, last_num);

  a_packet_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && in_header_slot && m_data[31:28] == `CTC_WT_PKT_HDR0 |->
      m_data[23:0] == last_num && prev_packet)
  else $error("ctc_pack: packet header 0 %h, last packet taken %0d", m_data, last_num);

  a_packet_read :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take |-> m_drd_valid && m_drd_buf)
  else $error("ctc_pack: packet taken without its buffer read");

  a_pfree_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) m_pfree_valid == $past(
      m_data_valid && m_data_ready && m_data_last && trailer_is_packet
  ))
  else $error("ctc_pack: buffer release does not follow a packet trailer transfer");

  a_free_not_packet :
  assert property (@(posedge clk) disable iff (!rst_n) m_free_valid |-> !m_pfree_valid)
  else $error("ctc_pack: slot and buffer released by one trailer");

  // ---------------------------------------------------------------------------
  // Runs without L1IDs
  // ---------------------------------------------------------------------------
  // The flag is taken with the run's descriptor and sent on each of its
  // events. At most one header 0 waits in the output queue, because the next
  // unit starts only after the trailer before it is pushed.
  logic run_l1id_na;
  logic header_l1id_na;
  logic event_l1id_na;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_l1id_na    <= 1'b0;
      header_l1id_na <= 1'b0;
      event_l1id_na  <= 1'b0;
    end else begin
      if (desc_take) run_l1id_na <= s_desc_flags[`CTC_EVF_L1ID_NA];
      if (unit_take && !pkt_take)
        header_l1id_na <= desc_take ? s_desc_flags[`CTC_EVF_L1ID_NA] : run_l1id_na;
      if (m_data_valid && m_data_ready && in_header_slot)
        event_l1id_na <= m_data[31:28] == `CTC_WT_HDR0 && m_data[27];
    end
  end

  a_l1id_na_busy_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_valid && s_desc_flags[`CTC_EVF_L1ID_NA] |-> s_desc_flags[`CTC_EVF_BUSY] && !s_desc_frame)
  else $error("ctc_pack: L1ID_NA on a descriptor that is not a busy run");

  a_l1id_na_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && in_header_slot && m_data[31:28] == `CTC_WT_HDR0 |->
      m_data[27] == header_l1id_na && m_data[26:24] == 3'd0 && (!m_data[27] || m_data[23:0] == 24'd0))
  else $error("ctc_pack: header 0 %h, run flag L1ID_NA %0d", m_data, header_l1id_na);

  a_l1id_na_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && m_data_last && event_l1id_na |-> m_data[27:16] == 12'd0)
  else $error("ctc_pack: trailer %h of an event without L1ID", m_data);

  // ---------------------------------------------------------------------------
  // Word rate
  // ---------------------------------------------------------------------------
  // Inside a unit, and after a trailer whose next unit has started, a word
  // follows every transfer.
  a_word_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && m_data_ready && (!m_data_last || took_now) |=> m_data_valid)
  else $error("ctc_pack: no word in the cycle after a transfer");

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
    .s_pkt_valid   (s_pkt_valid),
    .s_pkt_ready   (s_pkt_ready),
    .s_pkt_num     (s_pkt_num),
    .m_drd_valid   (m_drd_valid),
    .m_drd_buf     (m_drd_buf),
    .s_drd_valid   (s_drd_valid),
    .m_free_valid  (m_free_valid),
    .m_pfree_valid (m_pfree_valid),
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
    .enc_lowest    (enc_lowest),
    .pkt_lowest    (pkt_lowest)
);
