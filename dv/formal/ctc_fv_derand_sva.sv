// =============================================================================
// ctc_fv_derand_sva.sv : proof properties of ctc_derand for simulation
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_derand_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_l1a_valid,
    input wire [   `CTC_L1ID_W-1:0] s_l1a_l1id,
    input wire                      s_str_valid,
    input wire [   `CTC_L1ID_W-1:0] s_str_num,
    input wire                      m_desc_valid,
    input wire                      m_desc_ready,
    input wire [   `CTC_L1ID_W-1:0] m_desc_l1id,
    input wire [    `CTC_EVF_W-1:0] m_desc_flags,
    input wire [`CTC_SLOT_ID_W-1:0] m_desc_slot,
    input wire [`CTC_RUN_CNT_W-1:0] m_desc_count,
    input wire                      m_desc_frame,
    input wire                      s_free_valid,
    input wire [`CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                      take_slot,
    input wire [`CTC_SLOT_ID_W-1:0] alloc_slot,
    input wire [    `CTC_SLOTS-1:0] free_mask_reg,
    input wire [  `CTC_SLOT_ID_W:0] free_count_reg,
    input wire                      desc_push,
    input wire [               7:0] desc_count_reg,
    input wire [               5:0] pend_count_reg,
    input wire                      arrive,
    input wire                      rec_done,
    input wire                      join_run,
    input wire                      tail_joinable,
    input wire                      decide_frame,
    input wire                      frame_lost,
    input wire                      i_clear,
    input wire [   `CTC_REG_DW-1:0] lost_count_reg
);

  // ---------------------------------------------------------------------------
  // Accepted requests in order
  // ---------------------------------------------------------------------------
  // Each entry is a frame bit and an L1ID or frame number. A lost frame is
  // removed at its decision, which comes before any later request arrives.
  // Checking stops for good after a join that loses events (RUN_LOST).
  logic [`CTC_L1ID_W:0] accepted[$];
  bit lost = 1'b0;
  bit order_ok;
  logic [`CTC_SLOTS-1:0] held;

  wire desc_pop = m_desc_valid && m_desc_ready;
  wire slotted_pop = desc_pop && (m_desc_frame || !m_desc_flags[`CTC_EVF_BUSY]);

  always @(*) begin
    order_ok = m_desc_count != 0 && m_desc_count <= accepted.size();
    if (order_ok) begin
      for (int unsigned i = 0; i < m_desc_count; i++) begin
        if (accepted[i] != {m_desc_frame, m_desc_l1id + i[`CTC_L1ID_W-1:0]}) order_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
      held <= '0;
    end else begin
      if (join_run && !tail_joinable) lost = 1'b1;
      if (desc_pop && order_ok) begin
        for (int unsigned i = 0; i < m_desc_count; i++) void'(accepted.pop_front());
      end
      if (frame_lost && accepted.size() != 0) void'(accepted.pop_back());
      if (s_l1a_valid) accepted.push_back({1'b0, s_l1a_l1id});
      if (s_str_valid) accepted.push_back({1'b1, s_str_num});
      held <= (held & ~(s_free_valid ? `CTC_SLOTS'(1) << s_free_slot : '0)) |
          (slotted_pop ? `CTC_SLOTS'(1) << m_desc_slot : '0);
    end
  end

  // The lost count steps by one for each lost decision and stops at its top
  logic [`CTC_REG_DW-1:0] lost_from;
  logic [`CTC_REG_DW-1:0] lost_expect;
  bit lost_known = 1'b0;

  assign lost_from = i_clear ? '0 : lost_count_reg;

  always @(posedge clk) begin
    lost_known  <= rst_n;
    lost_expect <= lost_from + `CTC_REG_DW'(frame_lost && !(&lost_from));
  end

  // ---------------------------------------------------------------------------
  // Ordering and completeness of the descriptor stream
  // ---------------------------------------------------------------------------
  // Frames and L1As leave in request order, lost frames left out
  a_fv_order :
  assert property (@(posedge clk) disable iff (!rst_n || lost) desc_pop |-> order_ok)
  else
    $error(
        "ctc_derand: descriptor %s %h count %0d out of order",
        m_desc_frame ? "frame" : "L1ID",
        m_desc_l1id,
        m_desc_count
    );

  // A stream request gets a slot or one count in STREAM_LOST_CNT
  a_fv_frame_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) decide_frame |-> take_slot != frame_lost)
  else $error("ctc_derand: stream request both or neither taken and lost");

  a_fv_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n) lost_known |-> lost_count_reg == lost_expect)
  else $error("ctc_derand: STREAM_LOST_CNT %0d where %0d was due", lost_count_reg, lost_expect);

  // ---------------------------------------------------------------------------
  // Slots and queues
  // ---------------------------------------------------------------------------
  a_fv_slot_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) slotted_pop |-> !held[m_desc_slot])
  else $error("ctc_derand: slot %0d handed out twice", m_desc_slot);

  a_fv_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_slot |-> free_mask_reg[alloc_slot])
  else $error("ctc_derand: slot %0d allocated while in use", alloc_slot);

  a_fv_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_reg == $countones(free_mask_reg))
  else $error("ctc_derand: free count disagrees with the mask");

  a_fv_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_count_reg <= 8'd128 && !(desc_push && desc_count_reg == 8'd128))
  else $error("ctc_derand: descriptor queue overflow");

  a_fv_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_count_reg <= 6'd32 && !(arrive && pend_count_reg == 6'd32 && !rec_done))
  else $error("ctc_derand: request queue overflow");

endmodule

bind ctc_derand ctc_fv_derand_sva u_ctc_fv_derand_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_l1a_valid   (s_l1a_valid),
    .s_l1a_l1id    (s_l1a_l1id),
    .s_str_valid   (s_str_valid),
    .s_str_num     (s_str_num),
    .m_desc_valid  (m_desc_valid),
    .m_desc_ready  (m_desc_ready),
    .m_desc_l1id   (m_desc_l1id),
    .m_desc_flags  (m_desc_flags),
    .m_desc_slot   (m_desc_slot),
    .m_desc_count  (m_desc_count),
    .m_desc_frame  (m_desc_frame),
    .s_free_valid  (s_free_valid),
    .s_free_slot   (s_free_slot),
    .take_slot     (take_slot),
    .alloc_slot    (alloc_slot),
    .free_mask_reg (u_slots.free_mask_reg),
    .free_count_reg(u_slots.free_count_reg),
    .desc_push     (u_queue.desc_push),
    .desc_count_reg(u_queue.desc_count_reg),
    .pend_count_reg(pend_count_reg),
    .arrive        (arrive),
    .rec_done      (rec_done),
    .join_run      (u_queue.join_run),
    .tail_joinable (u_queue.tail_joinable),
    .decide_frame  (u_slots.decide_frame),
    .frame_lost    (u_slots.frame_lost),
    .i_clear       (i_clear),
    .lost_count_reg(u_slots.lost_count_reg)
);
