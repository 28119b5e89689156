// =============================================================================
// ctc_derand_sva.sv : checker bound into ctc_derand
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand_sva #(
    parameter N_BOARDS = 16
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [   `CTC_PHASE_W-1:0] i_phase,
    input wire                       s_l1a_valid,
    input wire                       s_rec_valid,
    input wire                       s_rec_ready,
    input wire                       s_rec_last,
    input wire [`CTC_REC_FLAG_W-1:0] s_rec_flags,
    input wire [    `CTC_BCID_W-1:0] s_rec_bcid,
    input wire                       s_rec_bcid_na,
    input wire                       m_desc_valid,
    input wire                       m_desc_ready,
    input wire [    `CTC_L1ID_W-1:0] m_desc_l1id,
    input wire [    `CTC_BCID_W-1:0] m_desc_bcid,
    input wire [     `CTC_EVF_W-1:0] m_desc_flags,
    input wire [                2:0] m_desc_len,
    input wire [ `CTC_SLOT_ID_W-1:0] m_desc_slot,
    input wire [   `CTC_WIN_MAX-1:0] m_desc_keep,
    input wire [ `CTC_RUN_CNT_W-1:0] m_desc_count,
    input wire                       s_drd_valid,
    input wire                       m_drd_valid,
    input wire                       s_free_valid,
    input wire [ `CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                       o_reg_ack,
    input wire [    `CTC_REG_DW-1:0] o_reg_rdata,
    input wire                       l1a_wait_reg,
    input wire                       decide,
    input wire                       take_slot,
    input wire [ `CTC_SLOT_ID_W-1:0] alloc_slot,
    input wire                       demote,
    input wire [ `CTC_SLOT_ID_W-1:0] head_slot,
    input wire [     `CTC_SLOTS-1:0] free_mask_reg,
    input wire [   `CTC_SLOT_ID_W:0] free_count_reg,
    input wire [                5:0] pend_count_reg,
    input wire                       rec_take,
    input wire                       rec_done,
    input wire                       enq_valid_reg,
    input wire [                2:0] rec_pos_reg,
    input wire                       rec_write,
    input wire                       read_now,
    input wire                       hold_valid_reg,
    input wire [                7:0] desc_count_reg,
    input wire [                7:0] ram_count_reg,
    input wire                       desc_push,
    input wire                       desc_pop,
    input wire                       desc_re,
    input wire                       join_run,
    input wire                       push_run,
    input wire                       event_busy,
    input wire                       queue_full,
    input wire                       tail_run_reg
);

  localparam [`CTC_PHASE_W-1:0] RELEASE_PHASE = 4'd2;

  // ---------------------------------------------------------------------------
  // L1A release and decision
  // ---------------------------------------------------------------------------
  a_l1a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) s_l1a_valid |-> i_phase == RELEASE_PHASE)
  else $error("ctc_derand: L1A outside phase (r,3)");

  a_l1a_decided :
  assert property (@(posedge clk) disable iff (!rst_n) s_l1a_valid |-> !l1a_wait_reg)
  else $error("ctc_derand: L1A released before the previous one was decided");

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take_slot |-> free_mask_reg[alloc_slot])
  else $error("ctc_derand: slot %0d allocated while in use", alloc_slot);

  a_release_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_free_valid |-> !free_mask_reg[s_free_slot])
  else $error("ctc_derand: slot %0d released while free", s_free_slot);

  a_demote_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) demote |-> !free_mask_reg[head_slot])
  else $error("ctc_derand: demoted slot %0d is free", head_slot);

  a_one_release_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_free_valid && demote |-> s_free_slot != head_slot)
  else $error("ctc_derand: slot %0d released twice in one cycle", head_slot);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_reg == $countones(free_mask_reg))
  else $error("ctc_derand: free count %0d disagrees with mask %b", free_count_reg, free_mask_reg);

  // ---------------------------------------------------------------------------
  // Decided L1A queue
  // ---------------------------------------------------------------------------
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> pend_count_reg < 6'd32 || rec_done)
  else $error("ctc_derand: decided L1A queue overflow");

  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> pend_count_reg != 6'd0)
  else $error("ctc_derand: record taken with no decided L1A");

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> rec_pos_reg < 3'd5)
  else $error("ctc_derand: more than 5 records for one L1A");

  // ---------------------------------------------------------------------------
  // Records from the matcher
  // ---------------------------------------------------------------------------
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rec_valid && !s_rec_ready |=> s_rec_valid && $stable(
      s_rec_last
  ) && $stable(
      s_rec_flags
  ) && $stable(
      s_rec_bcid
  ) && $stable(
      s_rec_bcid_na
  ))
  else $error("ctc_derand: matcher record changed while stalled");

  a_rec_taken_when_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rec_valid && pend_count_reg != 6'd0 |-> s_rec_ready)
  else $error("ctc_derand: record held back after the slot decision of its L1A");

  // ---------------------------------------------------------------------------
  // Slot store port
  // ---------------------------------------------------------------------------
  a_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_now && rec_write))
  else $error("ctc_derand: slot store read and written in one cycle");

  a_read_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_reg |-> !s_drd_valid)
  else $error("ctc_derand: slot read issued while another is held");

  a_held_read_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_drd_valid || hold_valid_reg) && !rec_write |-> read_now)
  else $error("ctc_derand: slot read held with the port free");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_drd_valid && !rec_write |=> m_drd_valid)
  else $error("ctc_derand: slot read with the port free not answered in one cycle");

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  a_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_count_reg < 8'd128)
  else $error("ctc_derand: descriptor queue overflow");

  a_desc_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count_reg <= 8'd128)
  else $error("ctc_derand: descriptor count %0d", desc_count_reg);

  a_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_re |-> ram_count_reg != 8'd0)
  else $error("ctc_derand: descriptor read from an empty queue");

  a_desc_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_count_reg != 8'd0)
  else $error("ctc_derand: descriptor taken from an empty queue");

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(
      m_desc_l1id
  ) && $stable(
      m_desc_bcid
  ) && $stable(
      m_desc_flags
  ) && $stable(
      m_desc_len
  ) && $stable(
      m_desc_slot
  ) && $stable(
      m_desc_keep
  ) && $stable(
      m_desc_count
  ))
  else $error("ctc_derand: descriptor changed while stalled");

  a_desc_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> m_desc_count != 32'd0)
  else $error("ctc_derand: descriptor with no event");

  a_run_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) join_run || push_run |-> event_busy)
  else $error("ctc_derand: slotted event merged into a run");

  a_full_tail_is_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy && queue_full |-> tail_run_reg)
  else $error("ctc_derand: queue full with no run at the tail");

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == 16'd0)
  else $error("ctc_derand: o_reg_rdata not zero without ack");

endmodule

bind ctc_derand ctc_derand_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_derand_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_phase       (i_phase),
    .s_l1a_valid   (s_l1a_valid),
    .s_rec_valid   (s_rec_valid),
    .s_rec_ready   (s_rec_ready),
    .s_rec_last    (s_rec_last),
    .s_rec_flags   (s_rec_flags),
    .s_rec_bcid    (s_rec_bcid),
    .s_rec_bcid_na (s_rec_bcid_na),
    .m_desc_valid  (m_desc_valid),
    .m_desc_ready  (m_desc_ready),
    .m_desc_l1id   (m_desc_l1id),
    .m_desc_bcid   (m_desc_bcid),
    .m_desc_flags  (m_desc_flags),
    .m_desc_len    (m_desc_len),
    .m_desc_slot   (m_desc_slot),
    .m_desc_keep   (m_desc_keep),
    .m_desc_count  (m_desc_count),
    .s_drd_valid   (s_drd_valid),
    .m_drd_valid   (m_drd_valid),
    .s_free_valid  (s_free_valid),
    .s_free_slot   (s_free_slot),
    .o_reg_ack     (o_reg_ack),
    .o_reg_rdata   (o_reg_rdata),
    .l1a_wait_reg  (l1a_wait_reg),
    .decide        (decide),
    .take_slot     (take_slot),
    .alloc_slot    (alloc_slot),
    .demote        (demote),
    .head_slot     (demote_slot),
    .free_mask_reg (free_mask_reg),
    .free_count_reg(free_count_reg),
    .pend_count_reg(pend_count_reg),
    .rec_take      (rec_take),
    .rec_done      (rec_done),
    .enq_valid_reg (enq_valid_reg),
    .rec_pos_reg   (rec_pos_reg),
    .rec_write     (rec_write),
    .read_now      (read_now),
    .hold_valid_reg(hold_valid_reg),
    .desc_count_reg(desc_count_reg),
    .ram_count_reg (ram_count_reg),
    .desc_push     (desc_push),
    .desc_pop      (desc_pop),
    .desc_re       (desc_re),
    .join_run      (join_run),
    .push_run      (push_run),
    .event_busy    (event_busy),
    .queue_full    (queue_full),
    .tail_run_reg  (tail_run_reg)
);
