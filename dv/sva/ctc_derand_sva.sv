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
    input wire                           s_r3_valid,
    input wire [                    2:0] o_admit,
    input wire                           run_ready,
    input wire                           next_refused,
    input wire                           r3_from_ref,
    input wire                           ref_pair_ok,
    input wire                           ref_head_same,
    input wire                           ref_second_same,
    input wire                           dec_head_same,
    input wire                           dec_second_same,
    input wire [                    4:0] pend_dec_ptr_reg,
    input wire [                    4:0] pend_wr_ptr_reg,
    input wire [                    4:0] pend_rd_ptr_reg,
    input wire [                    4:0] ref_tag,
    input wire [                    4:0] ref_count_reg,
    input wire [                    1:0] ref_arrive,
    input wire                           ref_drop,
    input wire [                    1:0] ref_decided,
    input wire [                    5:0] run_q_count_reg,
    input wire                           run_open,
    input wire                           run_open_follow,
    input wire                           run_join_named,
    input wire                           run_join_nameless,
    input wire                           run_lost_event,
    input wire                           run_s_valid,
    input wire [                    4:0] run_anchor,
    input wire [                    3:0] follow_count_reg,
    input wire [                   15:0] run_head_count,
    input wire [                   15:0] run_head_named,
    input wire                           run_head_na,
    input wire                           desc_leave,
    input wire                           out_split,
    input wire                           out_rest_reg,
    input wire                           r3_refused,
    input wire [      `CTC_R3_NUM_W-1:0] s_r3_num,
    input wire [`CTC_STREAM_SLOTS_W-1:0] i_stream_slots,
    input wire [  `CTC_R3_BUFFERS_W-1:0] i_r3_buffers,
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
    input wire                           s_drd_buf,
    input wire                           m_pkt_valid,
    input wire                           m_pkt_ready,
    input wire [      `CTC_R3_NUM_W-1:0] m_pkt_num,
    input wire [     `CTC_R3_MASK_W-1:0] m_pkt_mask,
    input wire [        `CTC_BCID_W-1:0] m_pkt_bcid,
    input wire [         `CTC_PKF_W-1:0] m_pkt_flags,
    input wire [       `CTC_COUNT_W-1:0] m_pkt_count,
    input wire [      `CTC_R3_BUF_W-1:0] m_pkt_buf,
    input wire                           s_pfree_valid,
    input wire [      `CTC_R3_BUF_W-1:0] s_pfree_buf,
    input wire                           s_free_valid,
    input wire [     `CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                           s_start_valid,
    input wire                           i_clear,
    input wire                           o_reg_ack,
    input wire [        `CTC_REG_DW-1:0] o_reg_rdata,
    input wire [                    5:0] pend_count_reg,
    input wire [                    5:0] pend_wait_count_reg,
    input wire [                    1:0] arrive_count,
    input wire                           r3_decide,
    input wire                           r3_take,
    input wire [      `CTC_R3_BUF_W-1:0] r3_buf,
    input wire                           r3_lost_event,
    input wire [     `CTC_R3_BUFFERS-1:0] buf_held_mask_reg,
    input wire [  `CTC_R3_BUFFERS_W-1:0] buf_held_count_reg,
    input wire [        `CTC_REG_DW-1:0] r3_lost_count_reg,
    input wire                           r3_lost_reg,
    input wire                           head_r3,
    input wire                           pkt_rec_valid,
    input wire                           pkt_push,
    input wire                           pkt_pop,
    input wire [                    4:0] pkt_count_reg,
    input wire                           pkt_out_valid_reg,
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
    input wire [                    7:0] store_read_addr,
    input wire [                    7:0] store_write_addr,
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
    input wire                           run_lost,
    input wire                           enq_l1id_na_reg,
    input wire [     `CTC_RUN_CNT_W-1:0] tail_named_reg
);

  localparam [`CTC_PHASE_W-1:0] PHASE_ZERO = 4'd0;

  longint model_cycle;
  localparam [`CTC_PHASE_W-1:0] L1A_DECIDE_PHASE = 4'd8;
  localparam [`CTC_PHASE_W-1:0] FRAME_DECIDE_PHASE = 4'd1;
  localparam [7:0] FRAME_ENTRIES = `CTC_DESC_SINGLE;
  localparam [7:0] RUN_ENTRIES = `CTC_DESC_SINGLE;
  localparam [7:0] ALL_ENTRIES = `CTC_DESC_DEPTH;

  // ---------------------------------------------------------------------------
  // Requests and decisions
  // ---------------------------------------------------------------------------
  // The phase input shows the port cycle before, so an L1A or R3 that
  // arrives three cycles after (r,0) sees phase 0 two cycles earlier, and a
  // stream request one cycle after (r,0) sees it in its own cycle. The first
  // two cycles after reset have no phase history.
  a_l1a_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_l1a_valid && model_cycle >= 2 |-> $past(i_phase, 2) == PHASE_ZERO)
  else $error("ctc_derand: L1A not three cycles after the start of a crossing");

  a_str_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) s_str_valid |-> i_phase == PHASE_ZERO)
  else $error("ctc_derand: stream request not one cycle after the start of a crossing");

  a_r3_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_r3_valid && model_cycle >= 2 |-> $past(i_phase, 2) == PHASE_ZERO)
  else $error("ctc_derand: regional request not three cycles after the start of a crossing");

  // Decision model. Each request is tagged with its release crossing, counted
  // from the phase input, and with the cycle from which it is queued. It is
  // due from the cycle after phase 8 (L1A, R3) or phase 1 (frame) of its
  // crossing, or once a later crossing has started when its own ended before
  // that phase. The oldest undecided request goes in the first cycle it is
  // due, an R3 in the cycle of the L1A it arrived with.
  localparam MODEL_DEPTH = 64;

  longint xing_count;
  longint xing_past[0:1];
  bit     model_frame [0:MODEL_DEPTH-1];
  bit     model_r3    [0:MODEL_DEPTH-1];
  bit     model_pair  [0:MODEL_DEPTH-1];
  longint model_xing  [0:MODEL_DEPTH-1];
  longint model_from  [0:MODEL_DEPTH-1];
  int     model_in;
  int     model_out;

  wire    [1:0] decided_now = {1'b0, decide} + {1'b0, r3_decide};
  wire    [3:0] head_phase = model_frame[model_out%MODEL_DEPTH] ? FRAME_DECIDE_PHASE : L1A_DECIDE_PHASE;
  wire          xing_now_start = (i_phase == PHASE_ZERO);
  longint       xing_prev_cycle;
  bit           head_known;
  bit           head_due;
  bit           next_paired;

  always_comb begin
    xing_prev_cycle = xing_count + (xing_now_start ? 1 : 0);
    head_known = model_out < model_in;
    head_due = head_known && model_cycle >= model_from[model_out%MODEL_DEPTH] &&
        (xing_prev_cycle > model_xing[model_out%MODEL_DEPTH] ||
         (xing_prev_cycle == model_xing[model_out%MODEL_DEPTH] && i_phase >= head_phase));
    next_paired = model_out + 1 < model_in && !model_frame[model_out%MODEL_DEPTH] &&
        !model_r3[model_out%MODEL_DEPTH] && model_pair[(model_out+1)%MODEL_DEPTH];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_cycle  <= 0;
      xing_count   <= 0;
      xing_past[0] <= 0;
      xing_past[1] <= 0;
      model_in     <= 0;
      model_out    <= 0;
    end else begin
      int place;
      model_cycle  <= model_cycle + 1;
      xing_count   <= xing_prev_cycle;
      xing_past[0] <= xing_prev_cycle;
      xing_past[1] <= xing_past[0];
      place = model_in;
      if (s_str_valid) begin
        model_frame[place%MODEL_DEPTH] <= 1'b1;
        model_r3[place%MODEL_DEPTH]    <= 1'b0;
        model_pair[place%MODEL_DEPTH]  <= 1'b0;
        model_xing[place%MODEL_DEPTH]  <= xing_prev_cycle;
        model_from[place%MODEL_DEPTH]  <= model_cycle + 1;
        place++;
      end
      if (s_l1a_valid) begin
        model_frame[place%MODEL_DEPTH] <= 1'b0;
        model_r3[place%MODEL_DEPTH]    <= 1'b0;
        model_pair[place%MODEL_DEPTH]  <= 1'b0;
        model_xing[place%MODEL_DEPTH]  <= xing_past[1];
        model_from[place%MODEL_DEPTH]  <= model_cycle + 1;
        place++;
      end
      if (s_r3_valid) begin
        model_frame[place%MODEL_DEPTH] <= 1'b0;
        model_r3[place%MODEL_DEPTH]    <= 1'b1;
        model_pair[place%MODEL_DEPTH]  <= s_l1a_valid;
        model_xing[place%MODEL_DEPTH]  <= xing_past[1];
        model_from[place%MODEL_DEPTH]  <= model_cycle + 1;
        place++;
      end
      model_in  <= place;
      model_out <= model_out + int'(decided_now);
    end
  end

  a_l1a_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_known && !model_frame[model_out%MODEL_DEPTH] && !model_r3[model_out%MODEL_DEPTH] |->
      decide == head_due && r3_decide == (head_due && next_paired))
  else $error("ctc_derand: L1A decision %0d, due %0d, at phase %0d", decide, head_due, i_phase);

  a_str_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_known && model_frame[model_out%MODEL_DEPTH] |-> decide == head_due && !r3_decide)
  else $error("ctc_derand: frame decision %0d, due %0d, at phase %0d", decide, head_due, i_phase);

  a_r3_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_known && model_r3[model_out%MODEL_DEPTH] |-> r3_decide == head_due && !decide)
  else $error("ctc_derand: regional request decision %0d, due %0d, at phase %0d", r3_decide,
              head_due, i_phase);

  a_no_decision_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !head_known |-> decided_now == 2'd0)
  else $error("ctc_derand: decision with no request in the model");

  // The request queue holds admitted requests only, at most 16
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      {4'd0, arrive_count} + pend_count_reg <= 6'd16 + {5'd0, rec_done})
  else $error("ctc_derand: request queue overflow");

  // ---------------------------------------------------------------------------
  // Refused requests and refused runs
  // ---------------------------------------------------------------------------
  localparam [4:0] REFUSED_DEPTH = `CTC_REFUSED_DEPTH;
  localparam [5:0] RUNQ_DEPTH = `CTC_RUNQ_DEPTH;
  localparam [3:0] FOLLOW_LIMIT = `CTC_RUNQ_FOLLOW;

  a_refused_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      {3'd0, ref_arrive} + ref_count_reg <= REFUSED_DEPTH + {3'd0, ref_decided})
  else $error("ctc_derand: refused queue overflow, %0d held and %0d arriving", ref_count_reg,
               ref_arrive);

  // A full refused queue drops the request and sets RUN_LOST. That needs
  // crossings of one cycle in a row, which no test drives.
  a_refused_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_drop)
  else $error("ctc_derand: refused queue full, a refused request dropped");

  a_refused_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) {3'd0, ref_decided} <= ref_count_reg)
  else $error("ctc_derand: refused request decided from an empty queue");

  // The head registers hold the queue's own entries at the read pointer
  a_refused_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count_reg != 5'd0 |-> ref_head_same)
  else $error("ctc_derand: refused queue head register differs from its entry");

  a_refused_second_held :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count_reg > 5'd1 |-> ref_second_same)
  else $error("ctc_derand: refused queue second floss register differs from its entry");

  // The decision registers hold the request queue's own entries, and the
  // floss bits of regional requests
  a_dec_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wait_count_reg != 6'd0 |-> dec_head_same)
  else $error("ctc_derand: decision register differs from the entry at the decision pointer");

  a_dec_second_held :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wait_count_reg > 6'd1 |-> dec_second_same)
  else $error("ctc_derand: second floss register differs from the entry after the decision pointer");

  // A refused request lies between the decision pointer and the write pointer
  a_refused_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_count_reg != 5'd0 |-> 5'(ref_tag - pend_dec_ptr_reg) <= 5'(pend_wr_ptr_reg - pend_dec_ptr_reg))
  else $error("ctc_derand: refused request tagged %0d outside %0d to %0d", ref_tag, pend_dec_ptr_reg,
               pend_wr_ptr_reg);

  // An R3 decided with a refused L1A is the next refused request
  a_refused_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_decide && decide && next_refused |-> r3_from_ref && ref_pair_ok)
  else $error("ctc_derand: R3 of a refused L1A is not next in the refused queue");

  a_run_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q_count_reg <= RUNQ_DEPTH && !(run_open && run_q_count_reg == RUNQ_DEPTH && !run_ready))
  else $error("ctc_derand: refused run queue overflow at %0d runs", run_q_count_reg);

  // At most one run per anchor and 15 follow-on runs are held, so 32 entries
  // always suffice: 17 anchors, 16 admitted requests and the queue's end
  a_run_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q_count_reg <= 6'd17 + {2'd0, follow_count_reg} && follow_count_reg <= FOLLOW_LIMIT)
  else $error("ctc_derand: %0d runs with %0d follow-on runs", run_q_count_reg, follow_count_reg);

  a_run_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_s_valid |-> ($countones({run_open, run_join_named, run_join_nameless}) == 1) ||
      (run_lost_event && !run_join_nameless && !run_open && !run_join_named))
  else $error("ctc_derand: refused L1A with no single run outcome");

  a_run_lost_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_lost_event |-> run_s_valid && !run_open_follow && !run_join_named)
  else $error("ctc_derand: RUN_LOST from a refused L1A that had room");

  a_run_leaves_at_anchor :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_ready |-> run_anchor == pend_rd_ptr_reg && !s_rec_ready)
  else $error("ctc_derand: run anchored at %0d leaves at %0d", run_anchor, pend_rd_ptr_reg);

  // Counts of the L1As after the first
  a_run_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_ready |-> run_head_named <= run_head_count &&
      (run_head_na ? run_head_named < run_head_count : run_head_named == run_head_count))
  else $error("ctc_derand: run of %0d L1As with %0d named, L1ID_NA %0d", run_head_count,
               run_head_named, run_head_na);

  // Admission. The checker counts admitted requests whose last record has
  // not been taken. A request is admitted exactly when that count and the
  // requests admitted ahead of it in the same cycle are below 16.
  localparam ADMIT_LIMIT = 16;

  int  admit_held;
  int  admit_ahead;
  bit  str_admit_model;
  bit  l1a_admit_model;
  bit  r3_admit_model;
  wire admit_last_taken = s_rec_valid && s_rec_ready && s_rec_last;

  always_comb begin
    admit_ahead     = 0;
    str_admit_model = admit_held < ADMIT_LIMIT;
    if (s_str_valid && str_admit_model) admit_ahead++;
    l1a_admit_model = admit_held + admit_ahead < ADMIT_LIMIT;
    if (s_l1a_valid && l1a_admit_model) admit_ahead++;
    r3_admit_model = admit_held + admit_ahead < ADMIT_LIMIT;
    if (s_r3_valid && r3_admit_model) admit_ahead++;
  end

  always @(posedge clk) begin
    if (!rst_n) admit_held <= 0;
    else admit_held <= admit_held + admit_ahead - int'(admit_last_taken);
  end

  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_str_valid || o_admit[0] == str_admit_model) &&
      (!s_l1a_valid || o_admit[1] == l1a_admit_model) &&
      (!s_r3_valid || o_admit[2] == r3_admit_model))
  else $error("ctc_derand: admission %b against %0d admitted requests", o_admit, admit_held);

  a_admit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_held <= ADMIT_LIMIT && admit_held >= 0 && (admit_held > 0 || !admit_last_taken))
  else $error("ctc_derand: %0d admitted requests wait for records", admit_held);

  a_pend_order :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wait_count_reg <= pend_count_reg)
  else $error("ctc_derand: more undecided requests than requests");

  a_decide_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      {5'd0, decide} + {5'd0, r3_decide} <= pend_wait_count_reg + {1'b0, ref_count_reg})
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
      s_rec_valid && pend_count_reg != pend_wait_count_reg && !run_ready |-> s_rec_ready)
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
      s_drd_valid && rec_write |-> store_read_addr != store_write_addr)
  else $error("ctc_derand: store row %0d read while written", store_read_addr);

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

  // A run with and without L1IDs is offered twice, its named part first
  a_desc_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop && out_split && !out_rest_reg |-> !desc_leave ##1 m_desc_valid && out_rest_reg &&
      m_desc_flags[`CTC_EVF_L1ID_NA] && m_desc_flags[`CTC_EVF_BCID_NA])
  else $error("ctc_derand: second part of a run with L1ID_NA not offered");

  a_desc_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_leave == (desc_pop && !(out_split && !out_rest_reg)))
  else $error("ctc_derand: descriptor entry left at the wrong take");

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

  // A run loses L1IDs only to a join out of sequence at 128 entries, or to a
  // refused run that brings L1As without them
  a_l1id_na_at_full_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid_reg && event_busy && queue_full && !tail_joinable && !(&tail_count_reg) |=>
      tail_flags_reg[`CTC_EVF_L1ID_NA])
  else $error("ctc_derand: run joined out of sequence without L1ID_NA");

  a_l1id_na_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_run_reg && tail_flags_reg[`CTC_EVF_L1ID_NA] |->
      $past(tail_run_reg && tail_flags_reg[`CTC_EVF_L1ID_NA]) ||
      $past(enq_valid_reg && event_busy && queue_full && !tail_joinable) ||
      $past(enq_valid_reg && enq_l1id_na_reg))
  else $error("ctc_derand: L1ID_NA set on a run below 128 entries");

  // The L1As that keep their L1ID are the first of the run, all of them
  // unless the run has L1ID_NA
  a_tail_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_run_reg |-> (tail_flags_reg[`CTC_EVF_L1ID_NA] ? tail_named_reg < tail_count_reg :
                        tail_named_reg == tail_count_reg))
  else $error("ctc_derand: tail run of %0d L1As with %0d named, flags %h", tail_count_reg,
               tail_named_reg, tail_flags_reg);

  a_l1id_na_not_joinable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_flags_reg[`CTC_EVF_L1ID_NA] |-> !tail_joinable)
  else $error("ctc_derand: run without L1IDs joined in sequence");

  a_l1id_na_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_flags[`CTC_EVF_L1ID_NA] |-> m_desc_flags[`CTC_EVF_BUSY] &&
      !m_desc_frame && m_desc_len == 3'd0)
  else $error("ctc_derand: L1ID_NA on a descriptor that is not a busy run");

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
      if (desc_leave) taken <= taken + 1;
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
  // Regional request buffers
  // ---------------------------------------------------------------------------
  a_r3_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_decide |-> r3_take != r3_lost_event)
  else $error("ctc_derand: regional request both taken and lost, or neither");

  a_r3_outcome_only_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_take || r3_lost_event |-> r3_decide)
  else $error("ctc_derand: buffer outcome without a decision");

  a_buf_limit_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_decide |-> r3_take == ($countones(buf_held_mask_reg) < i_r3_buffers && !r3_refused))
  else $error("ctc_derand: buffer outcome %0d with %0d held against a limit of %0d", r3_take,
               $countones(buf_held_mask_reg), i_r3_buffers);

  a_buf_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_take |=> $countones(buf_held_mask_reg) <= $past(i_r3_buffers))
  else $error("ctc_derand: more buffers held than R3_BUFFERS");

  a_buf_not_given_twice :
  assert property (@(posedge clk) disable iff (!rst_n) r3_take |-> !buf_held_mask_reg[r3_buf])
  else $error("ctc_derand: buffer %0d given while held", r3_buf);

  a_buf_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pfree_valid |-> buf_held_mask_reg[s_pfree_buf])
  else $error("ctc_derand: buffer %0d returned while not held", s_pfree_buf);

  a_buf_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_held_count_reg == $countones(buf_held_mask_reg))
  else $error("ctc_derand: %0d buffers counted, mask %b", buf_held_count_reg, buf_held_mask_reg);

  a_r3_lost_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      i_clear
  ) |-> r3_lost_count_reg == $past(
      r3_lost_count_reg
  ) + {15'd0, $past(
      r3_lost_event
  ) && $past(
      r3_lost_count_reg
  ) != 16'hFFFF})
  else $error("ctc_derand: R3_LOST_CNT moved without a lost regional request");

  a_r3_lost_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) r3_lost_event |=> r3_lost_reg)
  else $error("ctc_derand: R3_LOST not set by a lost regional request");

  a_r3_single_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take && head_r3 |-> s_rec_last)
  else $error("ctc_derand: regional request with more than one record");

  // Every regional request is decided exactly once, into a buffer or lost,
  // and every one that took a buffer yields one descriptor
  longint r3_arrived = 0;
  longint r3_decided = 0;
  longint r3_taken = 0;
  longint r3_lost_total = 0;
  longint r3_records = 0;
  longint r3_pushed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_arrived    <= 0;
      r3_decided    <= 0;
      r3_taken      <= 0;
      r3_lost_total <= 0;
      r3_records    <= 0;
      r3_pushed     <= 0;
    end else begin
      r3_arrived    <= r3_arrived + (s_r3_valid ? 1 : 0);
      r3_decided    <= r3_decided + (r3_decide ? 1 : 0);
      r3_taken      <= r3_taken + (r3_take ? 1 : 0);
      r3_lost_total <= r3_lost_total + (r3_lost_event ? 1 : 0);
      r3_records    <= r3_records + (pkt_rec_valid ? 1 : 0);
      r3_pushed     <= r3_pushed + (pkt_push ? 1 : 0);
    end
  end

  a_r3_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_decided == r3_taken + r3_lost_total && r3_decided <= r3_arrived)
  else $error("ctc_derand: %0d regional requests, %0d decided, %0d taken, %0d lost", r3_arrived,
               r3_decided, r3_taken, r3_lost_total);

  a_r3_record_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) r3_pushed <= r3_records && r3_records <= r3_taken)
  else $error("ctc_derand: %0d buffers, %0d records and %0d descriptors", r3_taken, r3_records,
               r3_pushed);

  // ---------------------------------------------------------------------------
  // Packet queue
  // ---------------------------------------------------------------------------
  a_pkt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, pkt_count_reg} + {5'd0, pkt_out_valid_reg} <= 6'd16)
  else $error("ctc_derand: packet queue holds more than 16 descriptors");

  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
      m_pkt_num
  ) && $stable(
      m_pkt_mask
  ) && $stable(
      m_pkt_bcid
  ) && $stable(
      m_pkt_flags
  ) && $stable(
      m_pkt_count
  ) && $stable(
      m_pkt_buf
  ))
  else $error("ctc_derand: packet descriptor changed while stalled");

  a_pkt_buf_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_pkt_valid |-> buf_held_mask_reg[m_pkt_buf])
  else $error("ctc_derand: packet descriptor names buffer %0d, which is not held", m_pkt_buf);

  a_pkt_bcid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid && (m_pkt_flags[`CTC_PKF_NODATA] || m_pkt_flags[`CTC_PKF_DBE]) |->
      m_pkt_bcid == 12'd0)
  else $error("ctc_derand: packet BCID %0d with NODATA or DBE", m_pkt_bcid);

  a_pkt_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid |-> m_pkt_count <= 9'(16 * N_BOARDS))
  else $error("ctc_derand: region count %0d", m_pkt_count);

  // Packets leave in request order. The numbers of the arrivals are kept in
  // order, each decision takes the oldest, and those given a buffer must be
  // the numbers of the descriptors in the order the packer takes them.
  localparam ORDER_DEPTH = 64;

  logic [`CTC_R3_NUM_W-1:0] arrived_num[0:ORDER_DEPTH-1];
  logic [`CTC_R3_NUM_W-1:0] buffered_num[0:ORDER_DEPTH-1];
  longint arrived_in = 0;
  longint arrived_out = 0;
  longint buffered_in = 0;
  longint buffered_out = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_in   <= 0;
      arrived_out  <= 0;
      buffered_in  <= 0;
      buffered_out <= 0;
    end else begin
      if (s_r3_valid) begin
        arrived_num[arrived_in%ORDER_DEPTH] <= s_r3_num;
        arrived_in <= arrived_in + 1;
      end
      if (r3_decide) begin
        arrived_out <= arrived_out + 1;
        if (r3_take) begin
          buffered_num[buffered_in%ORDER_DEPTH] <= arrived_num[arrived_out%ORDER_DEPTH];
          buffered_in <= buffered_in + 1;
        end
      end
      if (m_pkt_valid && m_pkt_ready) buffered_out <= buffered_out + 1;
    end
  end

  a_pkt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pkt_valid && m_pkt_ready |-> buffered_out < buffered_in &&
      m_pkt_num == buffered_num[buffered_out%ORDER_DEPTH])
  else $error("ctc_derand: packet %0d left out of request order", m_pkt_num);

  a_pkt_one_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_in == r3_taken && buffered_out <= r3_pushed)
  else $error("ctc_derand: %0d buffers given, %0d descriptors taken", buffered_in, buffered_out);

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
    .s_r3_valid         (s_r3_valid),
    .s_r3_num           (s_r3_num),
    .i_stream_slots     (i_stream_slots),
    .i_r3_buffers       (i_r3_buffers),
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
    .s_drd_buf          (s_drd_buf),
    .m_pkt_valid        (m_pkt_valid),
    .m_pkt_ready        (m_pkt_ready),
    .m_pkt_num          (m_pkt_num),
    .m_pkt_mask         (m_pkt_mask),
    .m_pkt_bcid         (m_pkt_bcid),
    .m_pkt_flags        (m_pkt_flags),
    .m_pkt_count        (m_pkt_count),
    .m_pkt_buf          (m_pkt_buf),
    .s_pfree_valid      (s_pfree_valid),
    .s_pfree_buf        (s_pfree_buf),
    .s_free_valid       (s_free_valid),
    .s_free_slot        (s_free_slot),
    .s_start_valid      (s_start_valid),
    .i_clear            (i_clear),
    .o_reg_ack          (o_reg_ack),
    .o_reg_rdata        (o_reg_rdata),
    .pend_count_reg     (pend_count_reg),
    .pend_wait_count_reg(pend_wait_count_reg),
    .arrive_count       (arrive_count),
    .o_admit            (o_admit),
    .run_ready          (run_ready),
    .next_refused       (next_refused),
    .r3_from_ref        (r3_from_ref),
    .ref_pair_ok        (u_refused.ref_count_reg > 5'd1 &&
                         u_refused.ref_r3_reg[u_refused.peek_ptr[1]] &&
                         u_refused.ref_tag_mem[u_refused.peek_ptr[1]] == ref_tag),
    .ref_head_same      (u_refused.head_id_reg == u_refused.ref_id_mem[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_tag_reg == u_refused.ref_tag_mem[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_frame_reg == u_refused.ref_frame_reg[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_r3_reg == u_refused.ref_r3_reg[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_pair_reg == u_refused.ref_pair_reg[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_floss_reg == u_refused.ref_floss_reg[u_refused.ref_rd_ptr_reg] &&
                         u_refused.head_due_reg == u_refused.ref_due_reg[u_refused.ref_rd_ptr_reg]),
    .ref_second_same    (u_refused.second_floss_reg ==
                         u_refused.ref_floss_reg[u_refused.peek_ptr[1]]),
    .dec_head_same      (dec_frame_reg == pend_frame_reg[pend_dec_ptr_reg] &&
                         dec_r3_reg == pend_r3_reg[pend_dec_ptr_reg] &&
                         dec_pair_reg == pend_pair_reg[pend_dec_ptr_reg] &&
                         dec_due_reg == pend_due_reg[pend_dec_ptr_reg] &&
                         (!pend_r3_reg[pend_dec_ptr_reg] ||
                          dec_floss_reg == pend_floss_reg[pend_dec_ptr_reg])),
    .dec_second_same    (!pend_r3_reg[peek_ptr[1]] ||
                         dec_second_floss_reg == pend_floss_reg[peek_ptr[1]]),
    .pend_dec_ptr_reg   (pend_dec_ptr_reg),
    .pend_wr_ptr_reg    (pend_wr_ptr_reg),
    .pend_rd_ptr_reg    (pend_rd_ptr_reg),
    .ref_tag            (ref_tag),
    .ref_count_reg      (u_refused.ref_count_reg),
    .ref_arrive         (u_refused.refused_count),
    .ref_drop           (u_refused.ref_drop),
    .ref_decided        (ref_decided),
    .run_q_count_reg    (u_refused.run_q_count_reg),
    .run_open           (u_refused.open_run),
    .run_open_follow    (u_refused.open_follow),
    .run_join_named     (u_refused.join_named),
    .run_join_nameless  (u_refused.join_nameless),
    .run_lost_event     (u_refused.run_lost_event),
    .run_s_valid        (u_refused.s_run_valid),
    .run_anchor         (u_refused.head_anchor),
    .follow_count_reg   (u_refused.follow_count_reg),
    .run_head_count     (u_refused.o_run_more),
    .run_head_named     (u_refused.o_run_named_more),
    .run_head_na        (u_refused.run_na_reg[u_refused.run_rd_ptr_reg]),
    .desc_leave         (u_queue.desc_leave),
    .out_split          (u_queue.out_split),
    .out_rest_reg       (u_queue.out_rest_reg),
    .r3_refused         (r3_refused),
    .r3_decide          (r3_decide),
    .r3_take            (r3_take),
    .r3_buf             (r3_buf),
    .r3_lost_event      (r3_lost_event),
    .buf_held_mask_reg  (buf_held_mask_reg),
    .buf_held_count_reg (buf_held_count_reg),
    .r3_lost_count_reg  (r3_lost_count),
    .r3_lost_reg        (r3_lost_reg),
    .head_r3            (head_r3),
    .pkt_rec_valid      (pkt_rec_valid),
    .pkt_push           (pkt_push),
    .pkt_pop            (pkt_pop),
    .pkt_count_reg      (pkt_count_reg),
    .pkt_out_valid_reg  (pkt_out_valid_reg),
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
    .store_read_addr    (read_addr),
    .store_write_addr   (write_addr),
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
    .run_lost           (run_lost),
    .enq_l1id_na_reg    (u_queue.enq_l1id_na_reg),
    .tail_named_reg     (u_queue.tail_named_reg)
);
