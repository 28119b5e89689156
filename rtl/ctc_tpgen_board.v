// =============================================================================
// ctc_tpgen_board.v : strobe samples of one board
// =============================================================================
`include "ctc_defs.vh"

module ctc_tpgen_board (
    input wire clk,
    input wire rst_n,

    // Word timing and pulse start
    input wire                       i_run,
    input wire [   `CTC_PHASE_W-1:0] i_next_phase,
    input wire                       i_start,
    input wire [     `CTC_BIN_W-1:0] i_fine,
    input wire [`CTC_TP_WIDTH_W-1:0] i_width,

    // Four samples, bit 0 earliest
    output wire [3:0] o_samples
);

  // Bins since the last rising edge, held at IDLE once past any width
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] IDLE = 7'd64;

  reg  [AGE_W-1:0] age_reg;
  reg  [      3:0] samples_reg;
  reg  [AGE_W-1:0] age_next;
  reg  [      3:0] samples_next;
  reg  [AGE_W-1:0] bin_age;
  wire             rise;
  wire [      1:0] rise_bin;

  // ---------------------------------------------------------------------------
  // Next word
  // ---------------------------------------------------------------------------
  // Overlapping pulses of a burst merge: the later rise restarts the age, and
  // every pulse has the same width, so the union ends with the later pulse.
  assign rise     = i_start & (i_fine[`CTC_BIN_W-1:2] == i_next_phase);
  assign rise_bin = i_fine[1:0];

  integer bin;

  always @* begin
    for (bin = 0; bin < 4; bin = bin + 1) begin
      if (rise && bin[1:0] >= rise_bin) begin
        bin_age = bin[AGE_W-1:0] - {5'd0, rise_bin};
      end else begin
        bin_age = age_reg + bin[AGE_W-1:0];
      end
      samples_next[bin] = (bin_age < {1'b0, i_width});
    end

    if (rise) begin
      age_next = 7'd4 - {5'd0, rise_bin};
    end else if (age_reg >= IDLE - 7'd4) begin
      age_next = IDLE;
    end else begin
      age_next = age_reg + 7'd4;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg     <= IDLE;
      samples_reg <= 4'd0;
    end else if (i_run) begin
      age_reg     <= age_next;
      samples_reg <= samples_next;
    end else begin
      samples_reg <= 4'd0;
    end
  end

  assign o_samples = samples_reg;

endmodule
