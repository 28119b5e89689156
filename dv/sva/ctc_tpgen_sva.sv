// =============================================================================
// ctc_tpgen_sva.sv : checker bound into ctc_tpgen
// =============================================================================
`include "ctc_defs.vh"

module ctc_tpgen_sva #(
    parameter N_BOARDS = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire                    i_tp,
    input wire                    i_cal,
    input wire [ `CTC_BCID_W-1:0] i_bcid,
    input wire                    i_drift_en,
    input wire [ `CTC_BCID_W-1:0] i_gap_bcid,
    input wire [`CTC_DRIFT_XING_W-1:0] i_drift_xing,
    input wire                    i_moves_waiting,
    input wire                    o_gap_fire,
    input wire [    N_BOARDS-1:0] o_gap_mask,
    input wire                    i_clear,
    input wire                    i_reg_rd,
    input wire [ `CTC_REG_AW-1:0] i_reg_addr,
    input wire                    o_reg_ack,
    input wire [ `CTC_REG_DW-1:0] o_reg_rdata,
    input wire [  4*N_BOARDS-1:0] m_tp_samples,
    input wire                    busy_reg,
    input wire [  `CTC_CAL_W-1:0] pending_reg,
    input wire [             3:0] tail_reg,
    input wire [ `CTC_REG_DW-1:0] ignored_cnt_reg,
    input wire                    gap_skip,
    input wire [ `CTC_REG_DW-1:0] gap_sent_cnt_reg,
    input wire [ `CTC_REG_DW-1:0] gap_skip_cnt_reg
);

  wire own_read = i_reg_rd && (i_reg_addr == `CTC_A_TP_IGNORED_CNT ||
                               i_reg_addr == `CTC_A_TP_STATUS ||
                               i_reg_addr == `CTC_A_GAP_SENT_CNT ||
                               i_reg_addr == `CTC_A_GAP_SKIP_CNT);

  // ---------------------------------------------------------------------------
  // Release pulses
  // ---------------------------------------------------------------------------
  // Two cycles after phase 0, which is phase 2 while the strobe is regular
  a_tp_phase :
  assert property (@(posedge clk) disable iff (!rst_n) i_tp |-> $past(i_run && i_phase == 4'd0, 2))
  else $error("ctc_tpgen: TP released at phase %0d", i_phase);

  a_cal_phase :
  assert property (@(posedge clk) disable iff (!rst_n) i_cal |-> $past(i_run && i_phase == 4'd0, 2))
  else $error("ctc_tpgen: CAL released at phase %0d", i_phase);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {i_run, i_tp, i_cal, i_clear, i_reg_rd}
  ))
  else $error("ctc_tpgen: unknown control input");

  // ---------------------------------------------------------------------------
  // Generator state
  // ---------------------------------------------------------------------------
  a_samples_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_tp_samples))
  else $error("ctc_tpgen: unknown strobe samples");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_reg |-> m_tp_samples == '0)
  else $error("ctc_tpgen: strobe high while the generator is idle");

  a_burst_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg != '0 |-> busy_reg)
  else $error("ctc_tpgen: burst pulses pending while idle");

  a_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) tail_reg <= `CTC_TP_BUSY_XINGS)
  else $error("ctc_tpgen: busy tail %0d", tail_reg);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> m_tp_samples == '0 && !busy_reg && !o_reg_ack)
  else $error("ctc_tpgen: active in the cycle after reset");

  // ---------------------------------------------------------------------------
  // Gap pulses
  // ---------------------------------------------------------------------------
  a_gap_when :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_gap_fire |-> i_run && i_phase == 4'd1 && i_drift_en && i_bcid == i_gap_bcid)
  else $error("ctc_tpgen: gap pulse outside phase 1 of the gap crossing");

  a_gap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_gap_fire |-> !busy_reg && !i_moves_waiting)
  else $error("ctc_tpgen: gap pulse fired while busy or with moves waiting");

  a_gap_busy :
  assert property (@(posedge clk) disable iff (!rst_n) o_gap_fire |=> busy_reg && tail_reg != '0)
  else $error("ctc_tpgen: gap pulse left the generator idle");

  a_gap_walk_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_gap_fire |-> 32'(i_bcid) + 32'(i_drift_xing) + 5 + `CTC_DRIFT_PROC <= `CTC_BCID_LAST)
  else $error("ctc_tpgen: gap pulse fired too late for the drift walk");

  a_gap_hits_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_gap_fire |-> 32'(i_bcid) + 25 <= `CTC_BCID_LAST)
  else $error("ctc_tpgen: gap pulse fired whose hits can pass the last BCID");

  a_gap_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_gap_fire && gap_skip))
  else $error("ctc_tpgen: gap pulse both fired and skipped");

  a_gap_sent_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear && gap_sent_cnt_reg != 16'hFFFF |=>
      gap_sent_cnt_reg == $past(gap_sent_cnt_reg) + 16'($past(o_gap_fire)))
  else $error("ctc_tpgen: GAP_SENT_CNT did not follow the fired pulses");

  a_gap_skip_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear && gap_skip_cnt_reg != 16'hFFFF |=>
      gap_skip_cnt_reg == $past(gap_skip_cnt_reg) + 16'($past(gap_skip)))
  else $error("ctc_tpgen: GAP_SKIP_CNT did not follow the skipped pulses");

  a_gap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({o_gap_fire, o_gap_mask}))
  else $error("ctc_tpgen: unknown gap output");

  a_gap_mask_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(i_drift_en) && $past(i_drift_en, 2) |-> $stable(o_gap_mask))
  else $error("ctc_tpgen: gap mask moved while drift tracking stayed enabled");

  a_gap_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear |=> gap_sent_cnt_reg >= $past(gap_sent_cnt_reg) &&
                   gap_skip_cnt_reg >= $past(gap_skip_cnt_reg))
  else $error("ctc_tpgen: gap counter went down without a clear");

  // ---------------------------------------------------------------------------
  // Ignored-command counter
  // ---------------------------------------------------------------------------
  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !i_clear |=> ignored_cnt_reg >= $past(
      ignored_cnt_reg
  ))
  else $error("ctc_tpgen: TP_IGNORED_CNT went down without a clear");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear && ignored_cnt_reg < 16'hFFFE |=> ignored_cnt_reg <= $past(
      ignored_cnt_reg
  ) + 16'd2)
  else $error("ctc_tpgen: TP_IGNORED_CNT moved by more than two");

  // ---------------------------------------------------------------------------
  // Register read bus
  // ---------------------------------------------------------------------------
  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == '0)
  else $error("ctc_tpgen: read data without an acknowledge");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) own_read |=> o_reg_ack)
  else $error("ctc_tpgen: own register read not acknowledged");

  a_ack_for_own :
  assert property (@(posedge clk) disable iff (!rst_n) o_reg_ack |-> $past(own_read))
  else $error("ctc_tpgen: acknowledge without a read of its own address");

endmodule

bind ctc_tpgen ctc_tpgen_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_tpgen_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_run          (i_run),
    .i_phase        (i_phase),
    .i_tp           (i_tp),
    .i_cal          (i_cal),
    .i_bcid         (i_bcid),
    .i_drift_en     (i_drift_en),
    .i_gap_bcid     (i_gap_bcid),
    .i_drift_xing   (i_drift_xing),
    .i_moves_waiting(i_moves_waiting),
    .o_gap_fire     (o_gap_fire),
    .o_gap_mask     (o_gap_mask),
    .i_clear        (i_clear),
    .i_reg_rd       (i_reg_rd),
    .i_reg_addr     (i_reg_addr),
    .o_reg_ack      (o_reg_ack),
    .o_reg_rdata    (o_reg_rdata),
    .m_tp_samples   (m_tp_samples),
    .busy_reg       (busy_reg),
    .pending_reg    (pending_reg),
    .tail_reg       (tail_reg),
    .ignored_cnt_reg(ignored_cnt_reg),
    .gap_skip       (gap_skip),
    .gap_sent_cnt_reg(gap_sent_cnt_reg),
    .gap_skip_cnt_reg(gap_skip_cnt_reg)
);
