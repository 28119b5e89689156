// =============================================================================
// ctc_coinc_scan.v : segment position of every strip
// =============================================================================

module ctc_coinc_scan #(
    parameter N_STRIPS = 64,
    parameter MOD      = 3
) (
    input wire clk,

    // Firing roads below the top strip, with the load enable of stage 3
    input wire                i_load,
    input wire [N_STRIPS-2:0] i_fire,

    // Position j (0 to MOD/2) of strip s at [s*KEEP+j], one cycle after load
    output wire [N_STRIPS*(MOD/2+1)-1:0] o_position
);

  localparam LEVELS = $clog2(N_STRIPS);
  localparam SPLIT = (LEVELS + 1) / 2;
  localparam UPPER = LEVELS - SPLIT - 1;
  localparam KEEP = MOD / 2 + 1;

  // One-hot value rotated by a one-hot amount, modulo MOD
  function [MOD-1:0] rotate;
    input [MOD-1:0] value;
    input [MOD-1:0] amount;
    integer position;
    integer shift;
    begin
      rotate = {MOD{1'b0}};
      for (position = 0; position < MOD; position = position + 1) begin
        for (shift = 0; shift < MOD; shift = shift + 1) begin
          if (position >= shift) begin
            rotate[position] = rotate[position] | (value[position-shift] & amount[shift]);
          end else begin
            rotate[position] = rotate[position] | (value[position-shift+MOD] & amount[shift]);
          end
        end
      end
    end
  endfunction

  // The same, forming only the low KEEP positions
  function [KEEP-1:0] rotate_low;
    input [MOD-1:0] value;
    input [MOD-1:0] amount;
    integer position;
    integer shift;
    begin
      rotate_low = {KEEP{1'b0}};
      for (position = 0; position < KEEP; position = position + 1) begin
        for (shift = 0; shift < MOD; shift = shift + 1) begin
          if (position >= shift) begin
            rotate_low[position] = rotate_low[position] | (value[position-shift] & amount[shift]);
          end else begin
            rotate_low[position] = rotate_low[position] |
                                   (value[position-shift+MOD] & amount[shift]);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  // Element s maps the position of strip s-1 onto that of strip s: a firing
  // road below moves it on by one, a gap restarts it at 0. Each element is a
  // constant or a rotation, and a range of elements composes to the same.
  localparam [MOD-1:0] ZERO = 1;
  localparam [MOD-1:0] STEP = 2;

  wire [    N_STRIPS-1:0] leaf_const;
  wire [N_STRIPS*MOD-1:0] leaf_value;

  assign leaf_const[0] = 1'b1;
  assign leaf_value[MOD-1:0] = ZERO;

  genvar strip;
  genvar level;

  for (strip = 1; strip < N_STRIPS; strip = strip + 1) begin : g_leaf
    assign leaf_const[strip] = !i_fire[strip-1];
    assign leaf_value[strip*MOD+:MOD] = i_fire[strip-1] ? STEP : ZERO;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: lower Kogge-Stone levels
  // ---------------------------------------------------------------------------
  // Strips below strip 0 act as a restart at 0, so every strip combines
  wire [    N_STRIPS-1:0] low_const[0:SPLIT];
  wire [N_STRIPS*MOD-1:0] low_value[0:SPLIT];

  assign low_const[0] = leaf_const;
  assign low_value[0] = leaf_value;

  for (level = 0; level < SPLIT; level = level + 1) begin : g_low
    localparam SPAN = 1 << level;

    for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_strip
      wire           lower_const;
      wire [MOD-1:0] lower_value;
      wire           upper_const;
      wire [MOD-1:0] upper_value;

      if (strip >= SPAN) begin : g_lower
        assign lower_const = low_const[level][strip-SPAN];
        assign lower_value = low_value[level][(strip-SPAN)*MOD+:MOD];
      end else begin : g_edge
        assign lower_const = 1'b1;
        assign lower_value = ZERO;
      end

      assign upper_const = low_const[level][strip];
      assign upper_value = low_value[level][strip*MOD+:MOD];

      assign low_const[level+1][strip] = upper_const | lower_const;
      assign low_value[level+1][strip*MOD+:MOD] = upper_const ? upper_value : rotate(
          lower_value, upper_value
      );
    end
  end

  reg [    N_STRIPS-1:0] half_const_reg;
  reg [N_STRIPS*MOD-1:0] half_value_reg;

  always @(posedge clk) begin
    if (i_load) begin
      half_const_reg <= low_const[SPLIT];
      half_value_reg <= low_value[SPLIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: upper levels
  // ---------------------------------------------------------------------------
  wire [    N_STRIPS-1:0] high_const[0:UPPER];
  wire [N_STRIPS*MOD-1:0] high_value[0:UPPER];

  assign high_const[0] = half_const_reg;
  assign high_value[0] = half_value_reg;

  for (level = 0; level < UPPER; level = level + 1) begin : g_high
    localparam SPAN = 1 << (SPLIT + level);

    for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_strip
      wire           lower_const;
      wire [MOD-1:0] lower_value;
      wire           upper_const;
      wire [MOD-1:0] upper_value;

      if (strip >= SPAN) begin : g_lower
        assign lower_const = high_const[level][strip-SPAN];
        assign lower_value = high_value[level][(strip-SPAN)*MOD+:MOD];
      end else begin : g_edge
        assign lower_const = 1'b1;
        assign lower_value = ZERO;
      end

      assign upper_const = high_const[level][strip];
      assign upper_value = high_value[level][strip*MOD+:MOD];

      assign high_const[level+1][strip] = upper_const | lower_const;
      assign high_value[level+1][strip*MOD+:MOD] = upper_const ? upper_value : rotate(
          lower_value, upper_value
      );
    end
  end

  // Last level forms only the positions that can hold a candidate
  for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_last
    localparam SPAN = 1 << (LEVELS - 1);

    wire [MOD-1:0] lower_value;
    wire           upper_const;
    wire [MOD-1:0] upper_value;

    if (strip >= SPAN) begin : g_lower
      assign lower_value = high_value[UPPER][(strip-SPAN)*MOD+:MOD];
    end else begin : g_edge
      assign lower_value = ZERO;
    end

    assign upper_const = high_const[UPPER][strip];
    assign upper_value = high_value[UPPER][strip*MOD+:MOD];
    assign o_position[strip*KEEP+:KEEP] = upper_const ? upper_value[KEEP-1:0] : rotate_low(
        lower_value, upper_value
    );
  end

endmodule
