// =============================================================================
// ctc_deskew_sva.sv : checkers bound into ctc_deskew and its queues
// =============================================================================
`include "ctc_defs.vh"

module ctc_deskew_sva #(
    parameter N_BOARDS = 16
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               i_run,
    input wire [                        3:0] i_phase,
    input wire                               m_map_valid,
    input wire [                       15:0] m_map_xing,
    input wire                               m_rec_valid,
    input wire [                       15:0] m_rec_xing,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] m_rec,
    input wire                               m_pop_valid,
    input wire [                       15:0] m_pop_xing,
    input wire                               i_reg_rd,
    input wire                               o_reg_ack,
    input wire [                       15:0] o_reg_rdata
);

  localparam N_CH = 16 * N_BOARDS;

  // Phase 0 of each crossing, and how many cycles ago
  localparam HISTORY = 20;

  logic [HISTORY-1:0] mark_history;

  always_ff @(posedge clk) begin
    if (!rst_n) mark_history <= '0;
    else mark_history <= {mark_history[HISTORY-2:0], i_run && i_phase == 4'd0};
  end

  // Fixed delays from phase 0 of the crossing: map 5 cycles, pop 10 and
  // record 20, which are (A+1, 6), (A+3, 1) and (A+4, 1) while the strobe is
  // regular. A wrong-phase strobe moves the phase but never the delay.
  a_map_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_map_valid |-> mark_history[4])
  else $error("ctc_deskew: map not 5 cycles after a phase 0");

  a_pop_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_pop_valid |-> mark_history[9])
  else $error("ctc_deskew: pop not 10 cycles after a phase 0");

  a_rec_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> mark_history[19])
  else $error("ctc_deskew: record not 20 cycles after a phase 0");

  // One pulse per crossing, so two in a row only from a crossing cut to one
  // cycle
  a_map_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_valid && !mark_history[3] |=> !m_map_valid)
  else $error("ctc_deskew: map valid for two cycles");

  a_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pop_valid && !mark_history[8] |=> !m_pop_valid)
  else $error("ctc_deskew: pop valid for two cycles");

  a_rec_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !mark_history[18] |=> !m_rec_valid)
  else $error("ctc_deskew: record valid for two cycles");

  // Crossing order
  logic        map_seen;
  logic [15:0] map_xing_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_seen      <= 1'b0;
      map_xing_last <= '0;
    end else if (m_map_valid) begin
      map_seen      <= 1'b1;
      map_xing_last <= m_map_xing;
    end
  end

  a_map_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_valid && map_seen |-> m_map_xing == map_xing_last + 16'd1)
  else $error("ctc_deskew: map of crossing %0d out of order", m_map_xing);

  a_rec_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> $past(
      m_pop_valid, 10
  ) && m_rec_xing == $past(
      m_pop_xing, 10
  ))
  else $error("ctc_deskew: record of crossing %0d without its pop", m_rec_xing);

  // Record fields agree
  logic [8:0] map_count;

  always_comb begin
    map_count = '0;
    for (int c = 0; c < N_CH; c++) map_count += 9'(m_rec[c]);
  end

  a_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> m_rec[
  `CTC_REC_COUNT_LSB(N_CH)
  +:9] == map_count && m_rec[
  `CTC_REC_TRUNC(N_CH)
  ] == (map_count > 9'd32))
  else $error("ctc_deskew: record count or truncation disagrees with its map");

  // Register read bus
  a_ack_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) o_reg_ack |-> $past(i_reg_rd))
  else $error("ctc_deskew: acknowledge without a read");

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == 16'd0)
  else $error("ctc_deskew: read data while no acknowledge");

endmodule

module ctc_deskew_queue_sva #(
    parameter DEPTH = 6
) (
    input wire               clk,
    input wire               rst_n,
    input wire [  DEPTH-1:0] valid_reg,
    input wire [5*DEPTH-1:0] tag_reg,
    input wire [  DEPTH-1:0] valid_held,
    input wire [  DEPTH-1:0] read_match,
    input wire [  DEPTH-1:0] complete,
    input wire [  DEPTH-1:0] push_sel,
    input wire               push,
    input wire               merge,
    input wire               i_hit,
    input wire               i_close,
    input wire               o_drop
);

  // Completion of each entry, kept here because the queue does not hold it
  logic [DEPTH-1:0] done;

  always_ff @(posedge clk) begin
    if (!rst_n) done <= '0;
    else done <= (done | complete) & ~(push ? push_sel : '0);
  end

  // Closes arrive every ten cycles while the strobe is regular. Completion at
  // the close is checked once the last three crossings were regular.
  int unsigned since_close;
  logic [2:0] regular_gaps;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_close  <= 0;
      regular_gaps <= '0;
    end else if (i_close) begin
      since_close  <= 1;
      regular_gaps <= {regular_gaps[1:0], since_close == 10};
    end else if (since_close < 100) begin
      since_close <= since_close + 1;
    end
  end

  // Queue invariants
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    for (genvar f = e + 1; f < DEPTH; f++) begin : g_other
      a_unique_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(valid_reg[e] && valid_reg[f] && tag_reg[5*e+:5] == tag_reg[5*f+:5]))
      else $error("ctc_deskew_queue: entries %0d and %0d share tag %0d", e, f, tag_reg[5*e+:5]);
    end

    a_closed_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_close && read_match[e] && regular_gaps == 3'b111 |-> done[e] || complete[e])
    else $error("ctc_deskew_queue: entry %0d removed before its completion", e);
  end

  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (push_sel & valid_held) == '0 && $onehot(
      push_sel
  ))
  else $error("ctc_deskew_queue: push onto a held entry");

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) o_drop |-> valid_held == '1 && !merge)
  else $error("ctc_deskew_queue: drop with a free entry");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) i_hit |-> $onehot({push, merge, o_drop}))
  else $error("ctc_deskew_queue: hit with no single outcome");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(complete))
  else $error("ctc_deskew_queue: completion of two entries");

endmodule

bind ctc_deskew ctc_deskew_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_deskew_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_run      (i_run),
    .i_phase    (i_phase),
    .m_map_valid(m_map_valid),
    .m_map_xing (m_map_xing),
    .m_rec_valid(m_rec_valid),
    .m_rec_xing (m_rec_xing),
    .m_rec      (m_rec),
    .m_pop_valid(m_pop_valid),
    .m_pop_xing (m_pop_xing),
    .i_reg_rd   (i_reg_rd),
    .o_reg_ack  (o_reg_ack),
    .o_reg_rdata(o_reg_rdata)
);

bind ctc_deskew_queue ctc_deskew_queue_sva #(
    .DEPTH(DEPTH)
) u_ctc_deskew_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_reg (valid_reg),
    .tag_reg   (tag_reg),
    .valid_held(valid_reg),
    .read_match(read_match),
    .complete  (complete),
    .push_sel  (push_sel),
    .push      (push),
    .merge     (merge),
    .i_hit     (i_hit),
    .i_close   (i_close),
    .o_drop    (o_drop)
);
