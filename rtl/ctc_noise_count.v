// ===========================================================================
// ctc_noise_count.v : one channel's quiet edge count and bank word
// ===========================================================================
`include "ctc_defs.vh"

module ctc_noise_count (
    input wire clk,
    input wire rst_n,

    // Word stage
    input wire       i_valid,
    input wire       i_quiet,
    input wire       i_restart,
    input wire [3:0] i_word,

    // Interval end
    input  wire                        i_bank_load,
    input  wire [`CTC_NOISE_CNT_W-1:0] i_threshold,
    output wire                        o_over,
    output wire [`CTC_NOISE_CNT_W-1:0] o_bank
);

  localparam CNT_W = `CTC_NOISE_CNT_W;

  // -------------------------------------------------------------------------
  // Leading edges of the word
  // -------------------------------------------------------------------------
  reg        last_reg;
  wire [3:0] rising;
  wire [1:0] edges;
  wire [1:0] add;

  assign rising = i_word & ~{i_word[2:0], last_reg};
  assign edges  = {1'b0, rising[0]} + {1'b0, rising[1]} + {1'b0, rising[2]} + {1'b0, rising[3]};
  assign add    = i_quiet ? edges : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= 1'b0;
    end else if (i_valid) begin
      last_reg <= i_word[3];
    end
  end

  // -------------------------------------------------------------------------
  // Saturating count
  // -------------------------------------------------------------------------
  // The count needs no reset, as the first word after reset restarts it,
  // and no enable, as a word outside the run adds 0.
  reg  [CNT_W-1:0] count_reg;
  wire [  CNT_W:0] sum;

  assign sum = {1'b0, count_reg} + {{(CNT_W - 1) {1'b0}}, add};

  always @(posedge clk) begin
    if (i_restart) begin
      count_reg <= {{(CNT_W - 2) {1'b0}}, add};
    end else begin
      count_reg <= sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  end

  assign o_over = count_reg > i_threshold;

  // -------------------------------------------------------------------------
  // Bank word
  // -------------------------------------------------------------------------
  reg [CNT_W-1:0] bank_reg;

  always @(posedge clk) begin
    if (i_bank_load) begin
      bank_reg <= count_reg;
    end
  end

  assign o_bank = bank_reg;

endmodule
