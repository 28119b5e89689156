// ===========================================================================
// ctc_deskew_calc.v : one channel's corrected time and crossing tag
// ===========================================================================
`include "ctc_defs.vh"

module ctc_deskew_calc (
    input wire clk,
    input wire rst_n,

    // Edge events of the channel
    input wire                   i_hit,
    input wire [`CTC_FINE_W-1:0] i_hit_fine,
    input wire [ `CTC_TAG_W-1:0] i_hit_xing,
    input wire                   i_done,
    input wire [ `CTC_TOT_W-1:0] i_done_tot,
    input wire                   i_done_double,

    // Configuration, group DESKEW
    input wire [  `CTC_FINE_W-1:0] i_fine_off,
    input wire [`CTC_COARSE_W-1:0] i_coarse_off,
    input wire [  `CTC_FINE_W-1:0] i_phase_off,

    // Queue operation
    output reg                   o_hit,
    output reg [ `CTC_TAG_W-1:0] o_hit_tag,
    output reg [`CTC_FINE_W-1:0] o_hit_fine,
    output reg                   o_done,
    output reg [ `CTC_TOT_W-1:0] o_done_tot,
    output reg                   o_done_double
);

  localparam SUM_W = 7;
  localparam [SUM_W-1:0] ONE_XING = 7'd40;
  localparam [SUM_W-1:0] TWO_XINGS = 7'd80;

  // -------------------------------------------------------------------------
  // Carry by comparison
  // -------------------------------------------------------------------------
  wire [      SUM_W-1:0] sum = {1'b0, i_hit_fine} + {1'b0, i_fine_off} + {1'b0, i_phase_off};
  wire                   carry_two = sum >= TWO_XINGS;
  wire                   carry_one = !carry_two && sum >= ONE_XING;

  // The corrected time is below 40, so six bits of the difference suffice
  reg  [`CTC_FINE_W-1:0] fine_corr;
  reg  [ `CTC_TAG_W-1:0] carry;

  always @* begin
    if (carry_two) begin
      fine_corr = sum[`CTC_FINE_W-1:0] - TWO_XINGS[`CTC_FINE_W-1:0];
      carry     = 5'd2;
    end else if (carry_one) begin
      fine_corr = sum[`CTC_FINE_W-1:0] - ONE_XING[`CTC_FINE_W-1:0];
      carry     = 5'd1;
    end else begin
      fine_corr = sum[`CTC_FINE_W-1:0];
      carry     = 5'd0;
    end
  end

  wire [`CTC_TAG_W-1:0] tag = i_hit_xing + {1'b0, i_coarse_off} + carry;

  // -------------------------------------------------------------------------
  // Stage register
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      o_hit  <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_hit  <= i_hit;
      o_done <= i_done;
    end
  end

  always @(posedge clk) begin
    o_hit_tag     <= tag;
    o_hit_fine    <= fine_corr;
    o_done_tot    <= i_done_tot;
    o_done_double <= i_done_double;
  end

endmodule
