// =============================================================================
// ctc_derand_sva.sv : checker bound into ctc_derand
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand_sva #(
    parameter N_BOARDS = 16
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [       `CTC_PHASE_W-1:0] i_phase,
    input wire                           s_l1a_valid,
    input wire                           s_str_valid,
    input wire [`CTC_STREAM_SLOTS_W-1:0] i_stream_slots,
    input wire                           s_rec_valid,
    input wire                           s_rec_ready,
    input wire                           s_rec_last,
    input wire [    `CTC_REC_FLAG_W-1:0] s_rec_flags,
    input wire [        `CTC_BCID_W-1:0] s_rec_bcid,
    input wire                           s_rec_bcid_na,
    input wire                           m_desc_valid,
    input wire                           m_desc_ready,
    input wire [        `CTC_L1ID_W-1:0] m_desc_l1id,
    input wire [        `CTC_BCID_W-1:0] m_desc_bcid,
    input wire [         `CTC_EVF_W-1:0] m_desc_flags,
    input wire [                    2:0] m_desc_len,
    input wire [     `CTC_SLOT_ID_W-1:0] m_desc_slot,
    input wire [       `CTC_WIN_MAX-1:0] m_desc_keep,
    input wire [     `CTC_RUN_CNT_W-1:0] m_desc_count,
    input wire                           m_desc_frame,
    input wire                           s_drd_valid,
    input wire [     `CTC_SLOT_ID_W-1:0] s_drd_slot,
    input wire [                    2:0] s_drd_pos,
    input wire                           m_drd_valid,
    input wire                           s_free_valid,
    input wire [     `CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                           s_start_valid,
    input wire                           i_clear,
    input wire                           o_reg_ack,
    input wire [        `CTC_REG_DW-1:0] o_reg_rdata,
    input wire [                    5:0] pend_count_reg,
    input wire [                    5:0] pend_wait_count_reg,
    input wire                           arrive,
    input wire                           decide,
    input wire                           decide_frame,
    input wire                           take_slot,
    input wire                           take_frame,
    input wire                           frame_lost,
    input wire [     `CTC_SLOT_ID_W-1:0] alloc_slot,
    input wire                           demote,
    input wire [     `CTC_SLOT_ID_W-1:0] demote_slot,
    input wire [         `CTC_SLOTS-1:0] free_mask_reg,
    input wire [       `CTC_SLOT_ID_W:0] free_count_reg,
    input wire [         `CTC_SLOTS-1:0] frame_mask_reg,
    input wire [`CTC_STREAM_SLOTS_W-1:0] frames_held_reg,
    input wire [        `CTC_REG_DW-1:0] lost_count_reg,
    input wire                           rec_take,
    input wire                           rec_done,
    input wire [                    2:0] rec_pos_reg,
    input wire                           rec_write,
    input wire [     `CTC_SLOT_ID_W-1:0] head_slot,
    input wire [                    1:0] store_bank_read,
    input wire [                    1:0] store_bank_write,
    input wire                           enq_valid_reg,
    input wire                           enq_frame_reg,
    input wire                           enq_busy_reg,
    input wire [     `CTC_SLOT_ID_W-1:0] enq_slot_reg,
    input wire [                    7:0] desc_count_reg,
    input wire [                    7:0] ram_count_reg,
    input wire                           desc_push,
    input wire                           desc_pop,
    input wire                           desc_re,
    input wire                           push_single,
    input wire                           join_run,
    input wire                           push_run,
    input wire                           event_busy,
    input wire                           queue_full,
    input wire                           tail_run_reg,
    input wire [         `CTC_EVF_W-1:0] tail_flags_reg,
    input wire [     `CTC_RUN_CNT_W-1:0] tail_count_reg,
    input wire                           tail_joinable,
    input wire                           run_lost
);

  localparam [`CTC_PHASE_W-1:0] L1A_PHASE = 4'd2;
  localparam [`CTC_PHASE_W-1:0] STREAM_PHASE = 4'd0;
  localparam [7:0] FRAME_ENTRIES = `CTC_DESC_SINGLE;
  localparam [7:0] RUN_ENTRIES = `CTC_DESC_SINGLE;
  localparam [7:0] ALL_ENTRIES = `CTC_DESC_DEPTH;

  // ---------------------------------------------------------------------------
  // Requests and decisions
  // ---------------------------------------------------------------------------
  a_l1a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) s_l1a_valid |-> i_phase == L1A_PHASE)
  else $error("ctc_derand: L1A outside phase (r,3)");

  a_str_phase :
  assert property (@(posedge clk) disable iff (!rst_n) s_str_valid |-> i_phase == STREAM_PHASE)
  else $error("ctc_derand: stream request outside phase (r,1)");

  a_one_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_l1a_valid && s_str_valid))
  else $error("ctc_derand: L1A and stream request in one cycle");

  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> pend_count_reg < 6'd32 || rec_done)
  else $error("ctc_derand: request queue overflow");

  a_pend_order :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wait_count_reg <= pend_count_reg)
  else $error("ctc_derand: more undecided requests than requests");

  a_decide_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> pend_wait_count_reg != 6'd0)
  else $error("ctc_derand: decision with no request");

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
  assert property (@(posedge clk) disable iff (!rst_n) demote |-> !free_mask_reg[demote_slot])
  else $error("ctc_derand: demoted slot %0d is free", demote_slot);

  a_one_release_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_free_valid && demote |-> s_free_slot != demote_slot)
  else $error("ctc_derand: slot %0d released twice in one cycle", demote_slot);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_reg == $countones(free_mask_reg))
  else $error("ctc_derand: free count %0d disagrees with mask %b", free_count_reg, free_mask_reg);

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  a_frames_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) frames_held_reg == $countones(
      frame_mask_reg
  ))
  else $error("ctc_derand: %0d frames counted, mask %b", frames_held_reg, frame_mask_reg);

  a_frame_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_mask_reg & free_mask_reg) == '0)
  else $error("ctc_derand: frame slot counted free");

  a_frames_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) take_frame |=> $countones(
      frame_mask_reg
  ) <= $past(
      i_stream_slots
  ))
  else $error("ctc_derand: frames hold more slots than STREAM_SLOTS");

  a_lost_only_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_lost |-> decide && decide_frame && !take_slot)
  else $error("ctc_derand: lost frame without a stream decision");

  a_lost_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      i_clear
  ) |-> lost_count_reg == $past(
      lost_count_reg
  ) + {15'd0, $past(
      frame_lost
  ) && $past(
      lost_count_reg
  ) != 16'hFFFF})
  else $error("ctc_derand: STREAM_LOST_CNT moved without a lost frame");

  a_frame_entry_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && enq_frame_reg |-> push_single && !event_busy && !demote &&
      desc_count_reg < FRAME_ENTRIES)
  else $error("ctc_derand: frame entry at %0d or in a run", desc_count_reg);

  a_enq_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && !enq_busy_reg |-> !free_mask_reg[enq_slot_reg] &&
      frame_mask_reg[enq_slot_reg] == enq_frame_reg)
  else $error("ctc_derand: slot %0d at the enqueue stage is free or of the wrong kind", enq_slot_reg);

  // Header-0 transfers never outnumber the decisions that produce them
  longint decisions = 0;
  longint starts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      decisions <= 0;
      starts    <= 0;
    end else begin
      decisions <= decisions + ((decide && !frame_lost) ? 1 : 0);
      starts    <= starts + (s_start_valid ? 1 : 0);
    end
  end

  a_start_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) starts <= decisions)
  else $error("ctc_derand: %0d header-0 transfers for %0d decisions", starts, decisions);

  // ---------------------------------------------------------------------------
  // Record intake
  // ---------------------------------------------------------------------------
  a_no_record_undecided :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> pend_count_reg != pend_wait_count_reg)
  else $error("ctc_derand: record taken before its decision");

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> rec_pos_reg < 3'd5)
  else $error("ctc_derand: more than 5 records for one request");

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
      s_rec_valid && pend_count_reg != pend_wait_count_reg |-> s_rec_ready)
  else $error("ctc_derand: record held back after the slot decision of its request");

  // ---------------------------------------------------------------------------
  // Slot store ports
  // ---------------------------------------------------------------------------
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) s_drd_valid |=> m_drd_valid)
  else $error("ctc_derand: slot read not answered in the next cycle");

  a_answer_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_drd_valid |-> $past(s_drd_valid))
  else $error("ctc_derand: slot answer without a read");

  // Writes first, and the write takes the bank the read leaves, so neither
  // ever waits
  a_store_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) s_drd_valid |-> store_bank_read != 2'b00)
  else $error("ctc_derand: slot read refused by the store");

  a_store_write_served :
  assert property (@(posedge clk) disable iff (!rst_n) rec_write |-> store_bank_write != 2'b00)
  else $error("ctc_derand: record write refused by the store");

  a_store_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (store_bank_read & store_bank_write) == 2'b00)
  else $error("ctc_derand: store bank read and written in one cycle");

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_drd_valid && rec_write |-> {s_drd_slot, s_drd_pos} != {head_slot, rec_pos_reg})
  else $error("ctc_derand: slot %0d read while written", s_drd_slot);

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
  ) && $stable(
      m_desc_frame
  ))
  else $error("ctc_derand: descriptor changed while stalled");

  a_desc_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> m_desc_count != 32'd0)
  else $error("ctc_derand: descriptor with no event");

  a_frame_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_frame |-> m_desc_count == 32'd1 && m_desc_len != 3'd0 &&
      !m_desc_flags[`CTC_EVF_BCID_NA])
  else $error("ctc_derand: frame descriptor count %0d length %0d", m_desc_count, m_desc_len);

  a_run_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) join_run || push_run |-> event_busy)
  else $error("ctc_derand: slotted event merged into a run");

  a_full_tail_is_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy && queue_full |-> tail_run_reg)
  else $error("ctc_derand: queue full with no run at the tail");

  a_tail_run_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_run_reg |-> tail_flags_reg[`CTC_EVF_BUSY] && tail_count_reg != 32'd0)
  else $error("ctc_derand: run at the tail with flags %h count %0d", tail_flags_reg, tail_count_reg);

  // Outcome at the enqueue cycle, by the entries in use then
  a_demote_at_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && !enq_busy_reg && !enq_frame_reg |-> demote == (desc_count_reg >= ALL_ENTRIES - 8'd1))
  else $error("ctc_derand: demotion %0d at %0d entries in use", demote, desc_count_reg);

  a_busy_single_below_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy |-> push_single == (desc_count_reg < RUN_ENTRIES))
  else $error("ctc_derand: busy single entry %0d at %0d entries in use", push_single, desc_count_reg);

  a_busy_run_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy && desc_count_reg >= RUN_ENTRIES |->
      join_run == (tail_joinable || desc_count_reg == ALL_ENTRIES) && push_run == !join_run)
  else $error("ctc_derand: run join %0d open %0d at %0d entries in use", join_run, push_run, desc_count_reg);

  a_run_lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy && desc_count_reg == ALL_ENTRIES && !tail_joinable |=> run_lost)
  else $error("ctc_derand: L1A joined a full queue's tail run without RUN_LOST");

  // An entry reaches the packer two cycles after it enters the queue, or as
  // soon as the packer takes the one before it
  longint cycle_count;
  longint enqueue_cycle[0:255];
  int     enqueued;
  int     taken;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (!rst_n) begin
      enqueued <= 0;
      taken    <= 0;
    end else begin
      if (desc_push) begin
        enqueue_cycle[enqueued%256] <= cycle_count;
        enqueued <= enqueued + 1;
      end
      if (desc_pop) taken <= taken + 1;
    end
  end

  initial cycle_count = 0;

  a_in_use_count :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count_reg == enqueued - taken)
  else $error("ctc_derand: %0d entries in use, %0d entered and %0d taken", desc_count_reg, enqueued, taken);

  a_offer_after_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid == (enqueued != taken && cycle_count >= enqueue_cycle[taken%256] + 2))
  else $error("ctc_derand: descriptor offer %0d two cycles after its enqueue", m_desc_valid);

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
    .clk                (clk),
    .rst_n              (rst_n),
    .i_phase            (i_phase),
    .s_l1a_valid        (s_l1a_valid),
    .s_str_valid        (s_str_valid),
    .i_stream_slots     (i_stream_slots),
    .s_rec_valid        (s_rec_valid),
    .s_rec_ready        (s_rec_ready),
    .s_rec_last         (s_rec_last),
    .s_rec_flags        (s_rec_flags),
    .s_rec_bcid         (s_rec_bcid),
    .s_rec_bcid_na      (s_rec_bcid_na),
    .m_desc_valid       (m_desc_valid),
    .m_desc_ready       (m_desc_ready),
    .m_desc_l1id        (m_desc_l1id),
    .m_desc_bcid        (m_desc_bcid),
    .m_desc_flags       (m_desc_flags),
    .m_desc_len         (m_desc_len),
    .m_desc_slot        (m_desc_slot),
    .m_desc_keep        (m_desc_keep),
    .m_desc_count       (m_desc_count),
    .m_desc_frame       (m_desc_frame),
    .s_drd_valid        (s_drd_valid),
    .s_drd_slot         (s_drd_slot),
    .s_drd_pos          (s_drd_pos),
    .m_drd_valid        (m_drd_valid),
    .s_free_valid       (s_free_valid),
    .s_free_slot        (s_free_slot),
    .s_start_valid      (s_start_valid),
    .i_clear            (i_clear),
    .o_reg_ack          (o_reg_ack),
    .o_reg_rdata        (o_reg_rdata),
    .pend_count_reg     (pend_count_reg),
    .pend_wait_count_reg(pend_wait_count_reg),
    .arrive             (arrive),
    .decide             (decide),
    .decide_frame       (u_slots.decide_frame),
    .take_slot          (take_slot),
    .take_frame         (u_slots.take_frame),
    .frame_lost         (u_slots.frame_lost),
    .alloc_slot         (alloc_slot),
    .demote             (demote),
    .demote_slot        (demote_slot),
    .free_mask_reg      (u_slots.free_mask_reg),
    .free_count_reg     (u_slots.free_count_reg),
    .frame_mask_reg     (u_slots.frame_mask_reg),
    .frames_held_reg    (u_slots.frames_held_reg),
    .lost_count_reg     (u_slots.lost_count_reg),
    .rec_take           (rec_take),
    .rec_done           (rec_done),
    .rec_pos_reg        (rec_pos_reg),
    .rec_write          (rec_write),
    .head_slot          (head_slot),
    .store_bank_read    (u_store.bank_read),
    .store_bank_write   (u_store.bank_write),
    .enq_valid_reg      (u_queue.enq_valid_reg),
    .enq_frame_reg      (u_queue.enq_frame_reg),
    .enq_busy_reg       (u_queue.enq_busy_reg),
    .enq_slot_reg       (u_queue.enq_slot_reg),
    .desc_count_reg     (u_queue.desc_count_reg),
    .ram_count_reg      (u_queue.ram_count_reg),
    .desc_push          (u_queue.desc_push),
    .desc_pop           (u_queue.desc_pop),
    .desc_re            (u_queue.desc_re),
    .push_single        (u_queue.push_single),
    .join_run           (u_queue.join_run),
    .push_run           (u_queue.push_run),
    .event_busy         (u_queue.event_busy),
    .queue_full         (u_queue.queue_full),
    .tail_run_reg       (u_queue.tail_run_reg),
    .tail_flags_reg     (u_queue.tail_flags_reg),
    .tail_count_reg     (u_queue.tail_count_reg),
    .tail_joinable      (u_queue.tail_joinable),
    .run_lost           (u_queue.run_lost_reg)
);
