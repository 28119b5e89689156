// =============================================================================
// ctc_scanmon_sva.sv : checker bound into ctc_scanmon
// =============================================================================

module ctc_scanmon_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        ready_reg,
    input wire        frozen_reg,
    input wire        draining_reg,
    input wire        armed_reg,
    input wire        rel_sweep_reg,
    input wire        s_pop_valid,
    input wire        pend_valid_reg,
    input wire        resolve,
    input wire        o_reg_ack,
    input wire [15:0] o_reg_rdata
);

  // Read bus is an OR of all units
  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !o_reg_ack |-> o_reg_rdata == 16'd0)
  else $error("ctc_scanmon: read data without acknowledge");

  // Bank states exclude each other
  a_frozen_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_reg && draining_reg))
  else $error("ctc_scanmon: frozen bank while draining");

  a_sweep_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_reg && rel_sweep_reg))
  else $error("ctc_scanmon: frozen bank while sweeping");

  a_armed_needs_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> !frozen_reg && !draining_reg)
  else $error("ctc_scanmon: swap armed while a bank is held");

  // At most one crossing of pops waits for its record
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_pop_valid && ready_reg && pend_valid_reg) |-> resolve)
  else $error("ctc_scanmon: pops of two crossings wait for their records");

endmodule

bind ctc_scanmon ctc_scanmon_sva u_ctc_scanmon_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready_reg     (ready_reg),
    .frozen_reg    (frozen_reg),
    .draining_reg  (draining_reg),
    .armed_reg     (armed_reg),
    .rel_sweep_reg (rel_sweep_reg),
    .s_pop_valid   (s_pop_valid),
    .pend_valid_reg(pend_valid_reg),
    .resolve       (resolve),
    .o_reg_ack     (o_reg_ack),
    .o_reg_rdata   (o_reg_rdata)
);
