// ===========================================================================
// ctc_edge.v : channel edge extraction, fine time and ToT
// ===========================================================================
`include "ctc_defs.vh"

module ctc_edge #(
    parameter N_CH = 256
) (
    input wire clk,
    input wire rst_n,

    // Samples and time base
    input wire [      4*N_CH-1:0] i_samples,
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire [ `CTC_XING_W-1:0] i_xing,

    // Configuration, group EDGE
    input wire [       N_CH-1:0] i_ch_mask,
    input wire [`CTC_DEAD_W-1:0] i_dead_time,

    // Leading edges and completions
    output wire [            N_CH-1:0] o_hit,
    output wire [`CTC_FINE_W*N_CH-1:0] o_hit_fine,
    output reg  [     `CTC_XING_W-1:0] o_xing,
    output wire [            N_CH-1:0] o_done,
    output wire [ `CTC_TOT_W*N_CH-1:0] o_done_tot,
    output wire [            N_CH-1:0] o_done_double
);

  // -------------------------------------------------------------------------
  // Input and configuration stages
  // -------------------------------------------------------------------------
  // The word is held one more cycle so that the mask and dead time of a
  // committed orbit meet its first word.
  reg [      4*N_CH-1:0] samples_reg;
  reg [      4*N_CH-1:0] word_reg;
  reg                    run_reg;
  reg [`CTC_PHASE_W-1:0] phase_reg;
  reg [`CTC_PHASE_W-1:0] out_phase_reg;
  reg [ `CTC_XING_W-1:0] xing_reg;

  always @(posedge clk) begin
    samples_reg <= i_samples;
    word_reg    <= samples_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg       <= 1'b0;
      phase_reg     <= {`CTC_PHASE_W{1'b0}};
      xing_reg      <= {`CTC_XING_W{1'b0}};
      out_phase_reg <= {`CTC_PHASE_W{1'b0}};
      o_xing        <= {`CTC_XING_W{1'b0}};
    end else begin
      run_reg       <= i_run;
      phase_reg     <= i_phase;
      xing_reg      <= i_xing;
      out_phase_reg <= phase_reg;
      o_xing        <= xing_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Channels
  // -------------------------------------------------------------------------
  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_ch
      wire [1:0] hit_bin;

      ctc_edge_ch u_ch (
          .clk          (clk),
          .rst_n        (rst_n),
          .i_valid      (run_reg),
          .i_word       (word_reg[4*ch+:4]),
          .i_mask       (i_ch_mask[ch]),
          .i_dead_time  (i_dead_time),
          .o_hit        (o_hit[ch]),
          .o_hit_bin    (hit_bin),
          .o_done       (o_done[ch]),
          .o_done_tot   (o_done_tot[`CTC_TOT_W*ch+:`CTC_TOT_W]),
          .o_done_double(o_done_double[ch])
      );

      // Fine time 4k + i is the phase above the bin within the word
      assign o_hit_fine[`CTC_FINE_W*ch+:`CTC_FINE_W] = {out_phase_reg, hit_bin};
    end
  endgenerate

endmodule
