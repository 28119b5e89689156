// =============================================================================
// ctc_drift_sva.sv : checker bound into ctc_drift
// =============================================================================
`include "ctc_defs.vh"

module ctc_drift_sva #(
    parameter N_BOARDS = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   i_gap_fire,
    input wire                   i_move_take,
    input wire                   i_clear,
    input wire                   i_reg_rd,
    input wire [`CTC_REG_AW-1:0] i_reg_addr,
    input wire                   o_reg_ack,
    input wire [`CTC_REG_DW-1:0] o_reg_rdata,
    input wire                   o_move_ready,
    input wire [16*N_BOARDS-1:0] o_move_up,
    input wire [16*N_BOARDS-1:0] o_move_dn,
    input wire                   close_now,
    input wire                   finish,
    input wire                   avg_change,
    input wire                   sums_clear,
    input wire                   clear_pending_reg,
    input wire [16*N_BOARDS*`CTC_DRIFT_CNT_W-1:0] count_reg,
    input wire [`CTC_REG_DW-1:0] void_cnt_reg,
    input wire [`CTC_REG_DW-1:0] reject_cnt_reg
);

  wire own_read = i_reg_rd && (i_reg_addr == `CTC_A_GAP_VOID_CNT ||
                               i_reg_addr == `CTC_A_DRIFT_REJ_CNT);

  // ---------------------------------------------------------------------------
  // Move hand-over
  // ---------------------------------------------------------------------------
  a_ready_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(o_move_ready) |-> $past(close_now, `CTC_DRIFT_READY))
  else $error("ctc_drift: moves ready without a close %0d cycles before", `CTC_DRIFT_READY);

  a_up_down_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (o_move_up & o_move_dn) == '0)
  else $error("ctc_drift: move up and down on one channel");

  a_moves_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_move_ready && !i_move_take |=> o_move_ready && $stable(o_move_up) && $stable(o_move_dn))
  else $error("ctc_drift: moves changed or withdrawn while ready");

  a_take_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_move_take |=> !o_move_ready && o_move_up == '0 && o_move_dn == '0)
  else $error("ctc_drift: moves kept after the take");

  a_take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i_move_take |-> o_move_ready)
  else $error("ctc_drift: take without moves ready");

  a_fire_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) i_gap_fire |-> !o_move_ready)
  else $error("ctc_drift: gap pulse fired while moves wait");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !o_move_ready && !o_reg_ack)
  else $error("ctc_drift: active in the cycle after reset");

  // ---------------------------------------------------------------------------
  // Averaging change
  // ---------------------------------------------------------------------------
  a_avg_change_acted :
  assert property (@(posedge clk) disable iff (!rst_n)
      avg_change && !sums_clear |=> clear_pending_reg || count_reg == '0)
  else $error("ctc_drift: averaging change neither cleared nor held");

  a_pending_until_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_pending_reg |-> ##[0:`CTC_DRIFT_READY] sums_clear)
  else $error("ctc_drift: held averaging clear not applied by the finish");

  a_pending_at_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_pending_reg && finish |-> sums_clear)
  else $error("ctc_drift: held averaging clear missed the finish");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sums_clear |=> count_reg == '0)
  else $error("ctc_drift: channel counts kept after an averaging clear");

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  a_void_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear |=> void_cnt_reg >= $past(void_cnt_reg))
  else $error("ctc_drift: GAP_VOID_CNT went down without a clear");

  a_reject_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear |=> reject_cnt_reg >= $past(reject_cnt_reg))
  else $error("ctc_drift: DRIFT_REJ_CNT went down without a clear");

  a_reject_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear |=> {1'b0, reject_cnt_reg} <= {1'b0, $past(reject_cnt_reg)} + 17'(64 * N_BOARDS))
  else $error("ctc_drift: DRIFT_REJ_CNT moved by more than four entries a channel");

  a_void_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_clear && void_cnt_reg != 16'hFFFF |=> void_cnt_reg <= $past(void_cnt_reg) + 16'd1)
  else $error("ctc_drift: GAP_VOID_CNT moved by more than one");

  // ---------------------------------------------------------------------------
  // Register read bus
  // ---------------------------------------------------------------------------
  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == '0)
  else $error("ctc_drift: read data without an acknowledge");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) own_read |=> o_reg_ack)
  else $error("ctc_drift: own register read not acknowledged");

  a_ack_for_own :
  assert property (@(posedge clk) disable iff (!rst_n) o_reg_ack |-> $past(own_read))
  else $error("ctc_drift: acknowledge without a read of its own address");

endmodule

bind ctc_drift ctc_drift_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_drift_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_gap_fire    (i_gap_fire),
    .i_move_take   (i_move_take),
    .i_clear       (i_clear),
    .i_reg_rd      (i_reg_rd),
    .i_reg_addr    (i_reg_addr),
    .o_reg_ack     (o_reg_ack),
    .o_reg_rdata   (o_reg_rdata),
    .o_move_ready  (o_move_ready),
    .o_move_up     (o_move_up),
    .o_move_dn     (o_move_dn),
    .close_now     (close_now),
    .finish        (finish),
    .avg_change    (avg_change),
    .sums_clear    (sums_clear),
    .clear_pending_reg(clear_pending_reg),
    .count_reg     (count_reg),
    .void_cnt_reg  (void_cnt_reg),
    .reject_cnt_reg(reject_cnt_reg)
);
