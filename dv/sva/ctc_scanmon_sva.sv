// =============================================================================
// ctc_scanmon_sva.sv : checker bound into ctc_scanmon
// =============================================================================

module ctc_scanmon_sva #(
    parameter N_BOARDS = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   ready_reg,
    input wire                   frozen_reg,
    input wire                   draining_reg,
    input wire                   armed_reg,
    input wire                   rel_sweep_reg,
    input wire                   s_pop_valid,
    input wire [16*N_BOARDS-1:0] s_pop_hit,
    input wire                   pop_known,
    input wire                   pend_valid_reg,
    input wire                   resolve,
    input wire                   o_reg_ack,
    input wire [           15:0] o_reg_rdata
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

  // At most one crossing whose pops carry hits waits for its record. A
  // wrong-phase strobe brings the pops of X-2 ahead of the record of X-3 and
  // replaces X-3 as the pending crossing, which is safe only because the
  // record of X-3 is void and its pops carry no hits.
  logic pending_hits;

  always_ff @(posedge clk) begin
    if (!rst_n) pending_hits <= 1'b0;
    else if (ready_reg && s_pop_valid && !pop_known) pending_hits <= |s_pop_hit;
    else if (resolve) pending_hits <= 1'b0;
  end

  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ready_reg && s_pop_valid && pend_valid_reg && !resolve |-> !pending_hits)
  else $error("ctc_scanmon: pops with hits of two crossings wait for their records");

endmodule

bind ctc_scanmon ctc_scanmon_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_scanmon_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready_reg     (ready_reg),
    .frozen_reg    (frozen_reg),
    .draining_reg  (draining_reg),
    .armed_reg     (armed_reg),
    .rel_sweep_reg (rel_sweep_reg),
    .s_pop_valid   (s_pop_valid),
    .s_pop_hit     (s_pop_hit),
    .pop_known     (pop_known),
    .pend_valid_reg(pend_valid_reg),
    .resolve       (resolve),
    .o_reg_ack     (o_reg_ack),
    .o_reg_rdata   (o_reg_rdata)
);
