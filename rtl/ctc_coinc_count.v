// =============================================================================
// ctc_coinc_count.v : prefix levels of the candidate count
// =============================================================================

module ctc_coinc_count #(
    parameter N_STRIPS    = 64,
    parameter COUNT_W     = 5,
    parameter FIRST_LEVEL = 0,
    parameter LAST_LEVEL  = 6
) (
    input  wire [N_STRIPS*COUNT_W-1:0] i_count,
    output wire [N_STRIPS*COUNT_W-1:0] o_count
);

  localparam LEVELS = LAST_LEVEL - FIRST_LEVEL;

  // Sum of two thermometer codes (bit k: count above k), saturating
  function [COUNT_W-1:0] add;
    input [COUNT_W-1:0] lower;
    input [COUNT_W-1:0] upper;
    integer bit_index;
    integer split;
    begin
      add = lower | upper;
      for (bit_index = 1; bit_index < COUNT_W; bit_index = bit_index + 1) begin
        for (split = 1; split <= bit_index; split = split + 1) begin
          add[bit_index] = add[bit_index] | (lower[split-1] & upper[bit_index-split]);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Kogge-Stone levels
  // ---------------------------------------------------------------------------
  wire [N_STRIPS*COUNT_W-1:0] level_count[0:LEVELS];

  assign level_count[0] = i_count;

  genvar level;
  genvar strip;

  for (level = 0; level < LEVELS; level = level + 1) begin : g_level
    localparam SPAN = 1 << (FIRST_LEVEL + level);

    for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_strip
      if (strip >= SPAN) begin : g_combine
        assign level_count[level+1][strip*COUNT_W+:COUNT_W] = add(
            level_count[level][(strip-SPAN)*COUNT_W+:COUNT_W],
            level_count[level][strip*COUNT_W+:COUNT_W]
        );
      end else begin : g_pass
        assign level_count[level+1][strip*COUNT_W+:COUNT_W] =
            level_count[level][strip*COUNT_W+:COUNT_W];
      end
    end
  end

  assign o_count = level_count[LEVELS];

endmodule
