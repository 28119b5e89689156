// =============================================================================
// ctc_edge_sva.sv : checker bound into ctc_edge
// =============================================================================
`include "ctc_defs.vh"

module ctc_edge_sva #(
    parameter N_CH = 256
) (
    input wire              clk,
    input wire              rst_n,
    input wire              run_reg,
    input wire [  N_CH-1:0] o_hit,
    input wire [6*N_CH-1:0] o_hit_fine,
    input wire [  N_CH-1:0] o_done,
    input wire [6*N_CH-1:0] o_done_tot
);

  // Hits started and not yet reported complete, per channel
  logic [N_CH-1:0] open_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) open_hit <= '0;
    else open_hit <= (open_hit & ~o_done) | o_hit;
  end

  // No event without a processed word
  a_quiet_without_run :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      run_reg
  ) |-> (o_hit == '0 && o_done == '0))
  else $error("ctc_edge: event without a word");

  for (genvar c = 0; c < N_CH; c++) begin : g_ch
    a_fine_range :
    assert property (@(posedge clk) disable iff (!rst_n) o_hit[c] |-> o_hit_fine[6*c+:6] <= 6'd39)
    else $error("ctc_edge: channel %0d fine time %0d", c, o_hit_fine[6*c+:6]);

    a_done_follows_hit :
    assert property (@(posedge clk) disable iff (!rst_n) o_done[c] |-> open_hit[c])
    else $error("ctc_edge: channel %0d completion without a hit", c);

    a_one_open_hit :
    assert property (@(posedge clk) disable iff (!rst_n) o_hit[c] && open_hit[c] |-> o_done[c])
    else $error("ctc_edge: channel %0d second hit before the first completed", c);

    a_tot_range :
    assert property (@(posedge clk) disable iff (!rst_n) o_done[c] |-> o_done_tot[6*c+:6] != 6'd0)
    else $error("ctc_edge: channel %0d ToT of zero", c);
  end

endmodule

bind ctc_edge ctc_edge_sva #(
    .N_CH(N_CH)
) u_ctc_edge_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .run_reg   (run_reg),
    .o_hit     (o_hit),
    .o_hit_fine(o_hit_fine),
    .o_done    (o_done),
    .o_done_tot(o_done_tot)
);
