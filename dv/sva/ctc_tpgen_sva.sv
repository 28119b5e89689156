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
    input wire                    i_clear,
    input wire                    i_reg_rd,
    input wire [ `CTC_REG_AW-1:0] i_reg_addr,
    input wire                    o_reg_ack,
    input wire [ `CTC_REG_DW-1:0] o_reg_rdata,
    input wire [  4*N_BOARDS-1:0] m_tp_samples,
    input wire                    busy_reg,
    input wire [  `CTC_CAL_W-1:0] pending_reg,
    input wire [             3:0] tail_reg,
    input wire [ `CTC_REG_DW-1:0] ignored_cnt_reg
);

  wire own_read = i_reg_rd && (i_reg_addr == `CTC_A_TP_IGNORED_CNT ||
                               i_reg_addr == `CTC_A_TP_STATUS);

  // ---------------------------------------------------------------------------
  // Release pulses
  // ---------------------------------------------------------------------------
  a_tp_phase :
  assert property (@(posedge clk) disable iff (!rst_n) i_tp |-> i_run && i_phase == 4'd2)
  else $error("ctc_tpgen: TP released at phase %0d", i_phase);

  a_cal_phase :
  assert property (@(posedge clk) disable iff (!rst_n) i_cal |-> i_run && i_phase == 4'd2)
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
    .i_clear        (i_clear),
    .i_reg_rd       (i_reg_rd),
    .i_reg_addr     (i_reg_addr),
    .o_reg_ack      (o_reg_ack),
    .o_reg_rdata    (o_reg_rdata),
    .m_tp_samples   (m_tp_samples),
    .busy_reg       (busy_reg),
    .pending_reg    (pending_reg),
    .tail_reg       (tail_reg),
    .ignored_cnt_reg(ignored_cnt_reg)
);
