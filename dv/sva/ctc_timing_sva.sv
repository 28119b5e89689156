// =============================================================================
// ctc_timing_sva.sv : checker bound into ctc_timing
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_sva #(
    parameter TYPES   = 5,
    parameter COUNT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire                    o_run,
    input wire [`CTC_PHASE_W-1:0] o_phase,
    input wire [ `CTC_XING_W-1:0] o_xing,
    input wire [ `CTC_BCID_W-1:0] o_bcid,
    input wire                    o_orbit,
    input wire                    o_strobe_err,
    input wire                    slot,

    // Bunch counter lock and orbit check
    input wire bc_locked,
    input wire bcr_pending,
    input wire orbit_error,

    // Releases
    input wire                   step,
    input wire [`CTC_XING_W-1:0] step_xing,
    input wire [      TYPES-1:0] release_now,
    input wire                   m_l1a_valid,
    input wire [`CTC_L1ID_W-1:0] m_l1a_l1id,
    input wire [`CTC_L1ID_W-1:0] i_ecr_reset,
    input wire                   o_tp,
    input wire                   o_cal,
    input wire                   m_wr_valid,
    input wire                   strobe_err_flag,

    // Stream requests
    input wire                        i_stream_en,
    input wire [     `CTC_BCID_W-1:0] step_bcid,
    input wire                        m_str_valid,
    input wire [     `CTC_XING_W-1:0] m_str_first,
    input wire [`CTC_FRAME_LEN_W-1:0] m_str_len,
    input wire [     `CTC_BCID_W-1:0] m_str_bcid,
    input wire [`CTC_FRAME_NUM_W-1:0] m_str_num,

    // Regional readout requests
    input wire                      r3_push,
    input wire [`CTC_XING_W+4:0]    r3_payload,
    input wire                      r3_release,
    input wire                      m_r3_valid,
    input wire [   `CTC_XING_W-1:0] m_r3_trig,
    input wire [`CTC_R3_MASK_W-1:0] m_r3_mask,
    input wire [ `CTC_R3_NUM_W-1:0] m_r3_num,
    input wire                      m_r3_floss,
    input wire [       COUNT_W-1:0] r3_queue_count,

    // Release queues
    input wire [TYPES*COUNT_W-1:0] queue_count,
    input wire [        TYPES-1:0] queue_store,
    input wire [        TYPES-1:0] queue_pop,

    // Register bus
    input wire                   i_reg_rd,
    input wire [`CTC_REG_AW-1:0] i_reg_addr,
    input wire                   o_reg_ack,
    input wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam DEPTH = `CTC_CMD_QUEUE_DEPTH;

  // Implications that look one cycle ahead carry rst_n in the antecedent, so
  // an attempt started in a reset cycle is vacuous in every simulator.
  localparam TYPE_BCR = 0;
  localparam TYPE_ECR = 1;
  localparam [`CTC_L1ID_W-1:0] L1ID_ONE = 1;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) o_run |-> o_phase < `CTC_PHASES)
  else $error("ctc_timing: phase %0d out of range", o_phase);

  a_bcid_range :
  assert property (@(posedge clk) disable iff (!rst_n) o_bcid <= `CTC_BCID_LAST)
  else $error("ctc_timing: BCID %0d out of range", o_bcid);

  a_orbit_marks_bcid0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_orbit |-> o_run && o_phase == 0 && o_bcid == 0)
  else $error("ctc_timing: orbit strobe away from phase 0 of BCID 0");

  a_strobe_err_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n) o_strobe_err |-> o_run && o_phase == 0)
  else $error("ctc_timing: irregular strobe flagged away from phase 0");

  a_strobe_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) o_strobe_err |-> strobe_err_flag)
  else $error("ctc_timing: irregular strobe flagged without STROBE_ERR");

  a_run_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_run |=> o_run)
  else $error("ctc_timing: o_run dropped without reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        o_run,
        o_phase,
        o_xing,
        o_bcid,
        o_orbit,
        o_strobe_err,
        m_l1a_valid,
        o_tp,
        o_cal,
        m_wr_valid,
        m_str_valid,
        m_r3_valid,
        o_reg_ack
      }
  ))
  else $error("ctc_timing: unknown control output");

  // ---------------------------------------------------------------------------
  // Orbit check
  // ---------------------------------------------------------------------------
  // The checker records each BCR's verdict at its release and judges it at
  // the slot that makes a crossing 0, where o_bcid still shows the crossing
  // before. A BCR released in that slot's own cycle is judged at the next.
  reg bcr_wait_reg;
  reg bcr_judged_reg;
  reg bcr_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bcr_wait_reg   <= 1'b0;
      bcr_judged_reg <= 1'b0;
      bcr_error_reg  <= 1'b0;
    end else if (release_now[TYPE_BCR]) begin
      bcr_wait_reg   <= 1'b1;
      bcr_judged_reg <= bc_locked;
      bcr_error_reg  <= orbit_error;
    end else if (slot) begin
      bcr_wait_reg <= 1'b0;
    end
  end

  a_orbit_error_at_bcr :
  assert property (@(posedge clk) disable iff (!rst_n) orbit_error |-> release_now[TYPE_BCR])
  else $error("ctc_timing: orbit error without a BCR");

  a_orbit_first_bcr :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_now[TYPE_BCR] && !bc_locked |-> !orbit_error)
  else $error("ctc_timing: orbit error on the BCR that locks the counter");

  a_bcr_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bcr_pending == bcr_wait_reg)
  else $error("ctc_timing: BCR pending %b where %b", $sampled(bcr_pending), $sampled(bcr_wait_reg));

  a_orbit_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot && bcr_wait_reg && bcr_judged_reg |-> bcr_error_reg == (o_bcid != `CTC_BCID_LAST))
  else $error("ctc_timing: orbit error %b for a BCR after BCID %0d", $sampled(bcr_error_reg),
              $sampled(o_bcid));

  // ---------------------------------------------------------------------------
  // One step per crossing
  // ---------------------------------------------------------------------------
  // Releases happen only at steps, and successive steps name successive
  // crossings, so no type releases twice in one crossing.
  reg                   step_seen_reg;
  reg [`CTC_XING_W-1:0] step_xing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_seen_reg <= 1'b0;
      step_xing_reg <= {`CTC_XING_W{1'b0}};
    end else if (step) begin
      step_seen_reg <= 1'b1;
      step_xing_reg <= step_xing;
    end
  end

  a_release_at_step :
  assert property (@(posedge clk) disable iff (!rst_n) release_now != 0 |-> step)
  else $error("ctc_timing: release outside a step");

  a_step_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && step_seen_reg |-> step_xing == step_xing_reg + 1'b1)
  else $error("ctc_timing: step crossing %0d after %0d", step_xing, step_xing_reg);

  a_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) step && !step_seen_reg |-> step_xing == 0)
  else $error("ctc_timing: first step after reset is crossing %0d", step_xing);

  // Pulses land two cycles after the time base reports phase 0, which is
  // phase 2 while the strobe is regular. A wrong-phase strobe in between
  // moves the phase but not the delay.
  a_pulse_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_l1a_valid || m_r3_valid || o_tp || o_cal || m_wr_valid) |-> $past(
      o_run && o_phase == 0, 2
  ))
  else $error("ctc_timing: release or write pulse at time-base phase %0d", o_phase);

  // ---------------------------------------------------------------------------
  // Release queues
  // ---------------------------------------------------------------------------
  genvar type_index;
  generate
    for (type_index = 0; type_index < TYPES; type_index = type_index + 1) begin : g_queue
      wire [COUNT_W-1:0] count = queue_count[type_index*COUNT_W+:COUNT_W];

      // A release crossing is never more than 15 crossings ahead, so at
      // most 15 entries wait after a step and one entry is always spare.
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) count < DEPTH)
      else $error("ctc_timing: queue %0d holds %0d entries", type_index, $sampled(count));

      a_no_store_when_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_store[type_index] |-> count < DEPTH)
      else $error("ctc_timing: store into full queue %0d", type_index);

      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) queue_pop[type_index] |-> count != 0)
      else $error("ctc_timing: pop from empty queue %0d", type_index);

      a_pop_releases :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_pop[type_index] |-> release_now[type_index])
      else $error("ctc_timing: queue %0d popped without a release", type_index);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // L1ID order
  // ---------------------------------------------------------------------------
  // L1IDs are consecutive in release order except across an ECR, after
  // which the first L1A carries the reset value in force at that ECR.
  reg                   l1a_seen_reg;
  reg                   ecr_seen_reg;
  reg [`CTC_L1ID_W-1:0] l1id_expect_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_seen_reg    <= 1'b0;
      ecr_seen_reg    <= 1'b0;
      l1id_expect_reg <= {`CTC_L1ID_W{1'b0}};
    end else begin
      if (release_now[TYPE_ECR]) begin
        ecr_seen_reg    <= 1'b1;
        l1id_expect_reg <= i_ecr_reset;
      end else if (m_l1a_valid) begin
        l1a_seen_reg    <= 1'b1;
        ecr_seen_reg    <= 1'b0;
        l1id_expect_reg <= m_l1a_l1id + L1ID_ONE;
      end
    end
  end

  a_l1id_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l1a_valid && !l1a_seen_reg && !ecr_seen_reg |-> m_l1a_l1id == 0)
  else $error("ctc_timing: first L1ID after reset is %0d", m_l1a_l1id);

  a_l1id_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l1a_valid && (l1a_seen_reg || ecr_seen_reg) |-> m_l1a_l1id == l1id_expect_reg)
  else $error("ctc_timing: L1ID %0h where %0h follows", m_l1a_l1id, l1id_expect_reg);

  // ---------------------------------------------------------------------------
  // Regional readout requests
  // ---------------------------------------------------------------------------
  // A shadow queue in decode order holds each accepted R3's payload and
  // decode crossing. Every release must match its head, so no R3 is
  // reordered or repeated, and the head must leave within 15 crossings of
  // its decode, so none is lost. Numbers follow on from 0 after reset.
  localparam R3_PAYLOAD_W = `CTC_XING_W + 5;
  localparam [`CTC_R3_NUM_W-1:0] R3_NUM_ONE = 1;

  reg  [      R3_PAYLOAD_W-1:0] r3_shadow_payload  [0:DEPTH-1];
  reg  [       `CTC_XING_W-1:0] r3_shadow_xing     [0:DEPTH-1];
  reg  [                   3:0] r3_shadow_wr_reg;
  reg  [                   3:0] r3_shadow_rd_reg;
  reg  [           COUNT_W-1:0] r3_shadow_count_reg;
  reg                           r3_seen_reg;
  reg  [     `CTC_R3_NUM_W-1:0] r3_num_expect_reg;
  reg  [      R3_PAYLOAD_W-1:0] r3_out_expect_reg;

  wire                          r3_shadow_empty = (r3_shadow_count_reg == 0);
  wire                          r3_shadow_push = r3_push && !(r3_release && r3_shadow_empty);
  wire                          r3_shadow_pop = r3_release && !r3_shadow_empty;
  wire [      R3_PAYLOAD_W-1:0] r3_head =
      r3_shadow_empty ? r3_payload : r3_shadow_payload[r3_shadow_rd_reg];
  wire [       `CTC_XING_W-1:0] r3_head_age = step_xing - r3_shadow_xing[r3_shadow_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_shadow_wr_reg    <= 4'd0;
      r3_shadow_rd_reg    <= 4'd0;
      r3_shadow_count_reg <= {COUNT_W{1'b0}};
      r3_seen_reg         <= 1'b0;
      r3_num_expect_reg   <= {`CTC_R3_NUM_W{1'b0}};
      r3_out_expect_reg   <= {R3_PAYLOAD_W{1'b0}};
    end else begin
      if (r3_shadow_push) begin
        r3_shadow_payload[r3_shadow_wr_reg] <= r3_payload;
        r3_shadow_xing[r3_shadow_wr_reg]    <= step_xing;
        r3_shadow_wr_reg                    <= r3_shadow_wr_reg + 1'b1;
      end
      if (r3_shadow_pop) r3_shadow_rd_reg <= r3_shadow_rd_reg + 1'b1;
      if (r3_shadow_push && !r3_shadow_pop) r3_shadow_count_reg <= r3_shadow_count_reg + 1'b1;
      else if (r3_shadow_pop && !r3_shadow_push) r3_shadow_count_reg <= r3_shadow_count_reg - 1'b1;
      if (r3_release) r3_out_expect_reg <= r3_head;
      if (m_r3_valid) begin
        r3_seen_reg       <= 1'b1;
        r3_num_expect_reg <= m_r3_num + R3_NUM_ONE;
      end
    end
  end

  a_r3_release_at_step :
  assert property (@(posedge clk) disable iff (!rst_n) (r3_release || r3_push) |-> step)
  else $error("ctc_timing: R3 pushed or released outside a step");

  a_r3_release_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      r3_release |-> !r3_shadow_empty || r3_push)
  else $error("ctc_timing: R3 released with none waiting");

  a_r3_queue_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) r3_queue_count == r3_shadow_count_reg)
  else $error("ctc_timing: R3 queue holds %0d, %0d waiting", r3_queue_count, r3_shadow_count_reg);

  a_r3_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !r3_shadow_empty |-> r3_head_age < 16 && (r3_head_age < 15 || r3_release))
  else $error("ctc_timing: R3 of crossing %0d still waits in crossing %0d",
              r3_shadow_xing[r3_shadow_rd_reg], step_xing);

  a_r3_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && r3_release |=> m_r3_valid)
  else $error("ctc_timing: R3 release without its pulse");

  a_r3_pulse_released :
  assert property (@(posedge clk) disable iff (!rst_n) m_r3_valid |-> $past(r3_release))
  else $error("ctc_timing: R3 pulse without a release");

  a_r3_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_r3_valid |-> {m_r3_floss, m_r3_mask, m_r3_trig} == r3_out_expect_reg)
  else $error("ctc_timing: R3 T %0d mask %h out of decode order", m_r3_trig, m_r3_mask);

  a_r3_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) m_r3_valid |-> m_r3_mask != 0)
  else $error("ctc_timing: R3 released with mask 0");

  wire [`CTC_R3_NUM_W-1:0] r3_num_next = r3_seen_reg ? r3_num_expect_reg : {`CTC_R3_NUM_W{1'b0}};

  a_r3_num :
  assert property (@(posedge clk) disable iff (!rst_n) m_r3_valid |-> m_r3_num == r3_num_next)
  else $error("ctc_timing: R3 number %0d where %0d follows", m_r3_num, r3_num_next);

  // ---------------------------------------------------------------------------
  // Stream requests
  // ---------------------------------------------------------------------------
  // The checker keeps its own record of the frames opened in the steps. A
  // frame follows its predecessor without a gap when the previous boundary
  // step also had STREAM_EN set. Flags are indexed by the low bits of F,
  // which leaves within LAG + 3 crossings of it.
  localparam XING_W = `CTC_XING_W;
  localparam LAG = `CTC_STREAM_LAG;
  localparam OPEN_W = 5;
  localparam OPEN_DEPTH = 1 << OPEN_W;
  localparam [`CTC_FRAME_LEN_W-1:0] LEN_MAX = `CTC_FRAME_XINGS;
  localparam [`CTC_FRAME_NUM_W-1:0] NUM_ONE = 1;

  wire                        boundary_step = step && (step_bcid[1:0] == 2'b00);
  wire [          OPEN_W-1:0] str_index = m_str_first[OPEN_W-1:0];

  reg                         boundary_en_reg;
  reg  [      OPEN_DEPTH-1:0] opened_reg;
  reg  [      OPEN_DEPTH-1:0] joined_reg;
  reg                         str_seen_reg;
  reg  [          XING_W-1:0] str_xing_reg;
  reg  [          XING_W-1:0] str_end_reg;
  reg  [`CTC_FRAME_NUM_W-1:0] str_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      boundary_en_reg <= 1'b0;
      opened_reg      <= {OPEN_DEPTH{1'b0}};
      joined_reg      <= {OPEN_DEPTH{1'b0}};
      str_seen_reg    <= 1'b0;
      str_xing_reg    <= {XING_W{1'b0}};
      str_end_reg     <= {XING_W{1'b0}};
      str_num_reg     <= {`CTC_FRAME_NUM_W{1'b0}};
    end else begin
      if (m_str_valid) begin
        opened_reg[str_index] <= 1'b0;
        str_seen_reg          <= 1'b1;
        str_xing_reg          <= o_xing;
        str_end_reg           <= m_str_first + m_str_len;
        str_num_reg           <= m_str_num + NUM_ONE;
      end
      if (boundary_step) begin
        boundary_en_reg                   <= i_stream_en;
        opened_reg[step_xing[OPEN_W-1:0]] <= i_stream_en;
        joined_reg[step_xing[OPEN_W-1:0]] <= boundary_en_reg;
      end
    end
  end

  // The pulse of crossing r is seen while the time base reports (r, 0)
  a_str_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_str_valid |-> o_phase == 0)
  else $error("ctc_timing: stream request at time-base phase %0d", o_phase);

  a_str_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid && str_seen_reg |-> o_xing != str_xing_reg)
  else $error("ctc_timing: second stream request in crossing %0d", o_xing);

  a_str_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid |-> m_str_len != 0 && m_str_len <= LEN_MAX)
  else $error("ctc_timing: stream request of %0d crossings", m_str_len);

  a_str_bcid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid |-> m_str_bcid[1:0] == 2'b00 && m_str_bcid <= `CTC_BCID_LAST)
  else $error("ctc_timing: stream request from BCID %0d", m_str_bcid);

  a_str_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid |-> o_xing == m_str_first + m_str_len - 1'b1 + LAG[XING_W-1:0])
  else
    $error("ctc_timing: stream request of %0d+%0d in crossing %0d", m_str_first, m_str_len, o_xing);

  a_str_opened :
  assert property (@(posedge clk) disable iff (!rst_n) m_str_valid |-> opened_reg[str_index])
  else $error("ctc_timing: stream request from %0d, where no frame opened", m_str_first);

  a_str_num_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid && !str_seen_reg |-> m_str_num == 0)
  else $error("ctc_timing: first frame number after reset is %0d", m_str_num);

  a_str_num_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid && str_seen_reg |-> m_str_num == str_num_reg)
  else $error("ctc_timing: frame number %0d where %0d follows", m_str_num, str_num_reg);

  a_str_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_str_valid && str_seen_reg && joined_reg[str_index] |-> m_str_first == str_end_reg)
  else
    $error(
        "ctc_timing: frame from %0d does not follow the one ending before %0d",
        m_str_first,
        str_end_reg
    );

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  wire owned = ((i_reg_addr >= `CTC_A_TIMING_STATUS) && (i_reg_addr <= `CTC_A_R3_MASK_ERR_CNT)) ||
               ((i_reg_addr >= `CTC_A_FAILOVER_STATUS) && (i_reg_addr <= `CTC_A_MISMATCH_CNT));

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == 0)
  else $error("ctc_timing: read data %0h without an acknowledge", o_reg_rdata);

  a_ack_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_reg_rd && owned |=> o_reg_ack)
  else $error("ctc_timing: no acknowledge for address %0h", $past(i_reg_addr));

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) o_reg_ack |-> $past(
      i_reg_rd
  ) && $past(
      owned
  ))
  else $error("ctc_timing: acknowledge without a request for an owned address");

endmodule

bind ctc_timing ctc_timing_sva #(
    .TYPES  (5),
    .COUNT_W(5)
) u_ctc_timing_sva (
    .clk(clk),
    .rst_n(rst_n),
    .o_run(o_run),
    .o_phase(o_phase),
    .o_xing(o_xing),
    .o_bcid(o_bcid),
    .o_orbit(o_orbit),
    .o_strobe_err(o_strobe_err),
    .slot(slot),
    .bc_locked(bc_locked_reg),
    .bcr_pending(bcr_pending_reg),
    .orbit_error(orbit_error),
    .step(step),
    .step_xing(step_xing),
    .release_now(release_now),
    .m_l1a_valid(m_l1a_valid),
    .m_l1a_l1id(m_l1a_l1id),
    .i_ecr_reset(i_ecr_reset),
    .o_tp(o_tp),
    .o_cal(o_cal),
    .m_wr_valid(m_wr_valid),
    .strobe_err_flag(strobe_err_flag_reg),
    .i_stream_en(i_stream_en),
    .step_bcid(u_stream.step_bcid_reg),
    .m_str_valid(m_str_valid),
    .m_str_first(m_str_first),
    .m_str_len(m_str_len),
    .m_str_bcid(m_str_bcid),
    .m_str_num(m_str_num),
    .r3_push(cmd_r3),
    .r3_payload(r3_payload),
    .r3_release(r3_release),
    .m_r3_valid(m_r3_valid),
    .m_r3_trig(m_r3_trig),
    .m_r3_mask(m_r3_mask),
    .m_r3_num(m_r3_num),
    .m_r3_floss(m_r3_floss),
    .r3_queue_count(u_r3q.g_type[0].count_reg),
    .queue_count({
      u_relq.g_type[4].count_reg,
      u_relq.g_type[3].count_reg,
      u_relq.g_type[2].count_reg,
      u_relq.g_type[1].count_reg,
      u_relq.g_type[0].count_reg
    }),
    .queue_store({
      u_relq.g_type[4].store,
      u_relq.g_type[3].store,
      u_relq.g_type[2].store,
      u_relq.g_type[1].store,
      u_relq.g_type[0].store
    }),
    .queue_pop({
      u_relq.g_type[4].pop,
      u_relq.g_type[3].pop,
      u_relq.g_type[2].pop,
      u_relq.g_type[1].pop,
      u_relq.g_type[0].pop
    }),
    .i_reg_rd(i_reg_rd),
    .i_reg_addr(i_reg_addr),
    .o_reg_ack(o_reg_ack),
    .o_reg_rdata(o_reg_rdata)
);
