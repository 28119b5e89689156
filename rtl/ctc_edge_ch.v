// ===========================================================================
// ctc_edge_ch.v : one channel's leading edge and ToT logic
// ===========================================================================
`include "ctc_defs.vh"

module ctc_edge_ch (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   i_valid,
    input  wire [            3:0] i_word,
    input  wire                   i_mask,
    input  wire [`CTC_DEAD_W-1:0] i_dead_time,
    output reg                    o_hit,
    output reg  [            1:0] o_hit_bin,
    output reg                    o_done,
    output reg  [ `CTC_TOT_W-1:0] o_done_tot,
    output reg                    o_done_double
);

  localparam WORD_BINS = 4;
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] TOT_LIMIT = 7'd63;

  // -------------------------------------------------------------------------
  // Channel state
  // -------------------------------------------------------------------------
  reg                      last_reg;
  reg                      active_reg;
  reg     [           5:0] age_reg;
  reg                      trail_reg;
  reg     [`CTC_TOT_W-1:0] tot_reg;
  reg                      double_reg;
  reg                      pending_reg;

  // -------------------------------------------------------------------------
  // Edges and trailing zeros of the word
  // -------------------------------------------------------------------------
  wire    [           3:0] word = i_mask ? 4'b0000 : i_word;
  wire    [           3:0] leading = word & ~{word[2:0], last_reg};
  wire    [           3:0] zeros = ~word;
  wire    [     AGE_W-1:0] dead = {1'b0, i_dead_time};

  // Bin i of this word lies age_reg + 1 + i bins after the active start
  reg     [     AGE_W-1:0] bin_age                                 [0:WORD_BINS-1];
  reg     [           3:0] inside_dead;
  reg     [           3:0] starts;
  integer                  bin;

  always @* begin
    for (bin = 0; bin < WORD_BINS; bin = bin + 1) begin
      bin_age[bin]     = {1'b0, age_reg} + bin[AGE_W-1:0] + 7'd1;
      inside_dead[bin] = active_reg && (bin_age[bin] <= dead);
    end
    starts = leading & ~inside_dead;
  end

  // First edge outside the dead time starts the new hit
  reg       start;
  reg [1:0] start_bin;

  always @* begin
    start     = |starts;
    start_bin = 2'd0;
    if (starts[0]) start_bin = 2'd0;
    else if (starts[1]) start_bin = 2'd1;
    else if (starts[2]) start_bin = 2'd2;
    else if (starts[3]) start_bin = 2'd3;
  end

  // -------------------------------------------------------------------------
  // Active hit
  // -------------------------------------------------------------------------
  reg  [     AGE_W-1:0] trail_age;
  reg  [`CTC_TOT_W-1:0] old_tot;
  reg                   old_trail;
  reg                   old_double;
  reg                   old_done;
  wire [     AGE_W-1:0] last_age = {1'b0, age_reg} + 7'd4;

  always @* begin
    trail_age = bin_age[3];
    if (zeros[0]) trail_age = bin_age[0];
    else if (zeros[1]) trail_age = bin_age[1];
    else if (zeros[2]) trail_age = bin_age[2];

    old_trail = trail_reg | (|zeros);
    if (trail_reg) old_tot = tot_reg;
    else if ((|zeros) && trail_age < TOT_LIMIT) old_tot = trail_age[`CTC_TOT_W-1:0];
    else old_tot = `CTC_TOT_MAX;

    old_double = double_reg | (|(leading & inside_dead));
    old_done   = active_reg && (last_age >= dead) &&
                 (old_trail ? (last_age >= {1'b0, old_tot}) : (last_age >= TOT_LIMIT));
  end

  // -------------------------------------------------------------------------
  // Hit started in this word
  // -------------------------------------------------------------------------
  // Bins after the start bin, shifted down to bit 0
  wire [           2:0] later_edges = leading[3:1] >> start_bin;
  wire [           2:0] later_zeros = zeros[3:1] >> start_bin;
  wire [           1:0] tail_bins = 2'd3 - start_bin;

  reg  [`CTC_TOT_W-1:0] new_tot;
  reg                   new_trail;
  reg                   new_double;
  reg                   new_done;

  always @* begin
    new_double = |later_edges;
    new_trail  = |later_zeros;
    if (later_zeros[0]) new_tot = 6'd1;
    else if (later_zeros[1]) new_tot = 6'd2;
    else new_tot = 6'd3;
    new_done = new_trail && (dead <= {5'd0, tail_bins});
  end

  // -------------------------------------------------------------------------
  // State update
  // -------------------------------------------------------------------------
  // A hit that starts and completes in one word reports its completion with
  // the next word, so that the old hit's completion keeps this cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg    <= 1'b0;
      active_reg  <= 1'b0;
      age_reg     <= 6'd0;
      trail_reg   <= 1'b0;
      tot_reg     <= 6'd0;
      double_reg  <= 1'b0;
      pending_reg <= 1'b0;
    end else if (i_valid) begin
      last_reg    <= word[3];
      pending_reg <= start && new_done;
      if (start) begin
        active_reg <= !new_done;
        age_reg    <= {4'd0, tail_bins};
        trail_reg  <= new_trail;
        tot_reg    <= new_tot;
        double_reg <= new_double;
      end else if (old_done) begin
        active_reg <= 1'b0;
      end else if (active_reg) begin
        age_reg    <= last_age[5:0];
        trail_reg  <= old_trail;
        tot_reg    <= old_tot;
        double_reg <= old_double;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      o_hit         <= 1'b0;
      o_hit_bin     <= 2'd0;
      o_done        <= 1'b0;
      o_done_tot    <= 6'd0;
      o_done_double <= 1'b0;
    end else begin
      o_hit         <= i_valid && start;
      o_hit_bin     <= start_bin;
      o_done        <= i_valid && (pending_reg || old_done);
      o_done_tot    <= pending_reg ? tot_reg : old_tot;
      o_done_double <= pending_reg ? double_reg : old_double;
    end
  end

endmodule
