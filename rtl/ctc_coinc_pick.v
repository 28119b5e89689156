// =============================================================================
// ctc_coinc_pick.v : lowest four candidates and primitive register
// =============================================================================
`include "ctc_defs.vh"

module ctc_coinc_pick #(
    parameter N_STRIPS = 64
) (
    input wire clk,
    input wire rst_n,

    // Candidate strips
    input wire                            i_valid,
    input wire [            N_STRIPS-1:0] i_cand,
    input wire [`CTC_LAYERS*N_STRIPS-1:0] i_match,
    input wire [         `CTC_BCID_W-1:0] i_bcid,

    // Primitive, three cycles later
    output wire                                  o_valid,
    output wire [               `CTC_BCID_W-1:0] o_bcid,
    output wire [                           2:0] o_count,
    output wire [`CTC_MAX_CAND*`CTC_STRIP_W-1:0] o_strip,
    output wire [ `CTC_MAX_CAND*`CTC_LAYERS-1:0] o_layers,
    output wire                                  o_overflow
);

  localparam N_CH = `CTC_LAYERS * N_STRIPS;
  localparam LEVELS = $clog2(N_STRIPS);
  localparam SPLIT = (LEVELS + 1) / 2;

  // Thermometer count up to one past the last kept candidate
  localparam COUNT_W = `CTC_MAX_CAND + 1;

  // ---------------------------------------------------------------------------
  // Stage 6: lower count levels
  // ---------------------------------------------------------------------------
  wire [N_STRIPS*COUNT_W-1:0] leaf_count;
  wire [N_STRIPS*COUNT_W-1:0] half_count;

  genvar strip;

  for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_leaf
    assign leaf_count[strip*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, i_cand[strip]};
  end

  ctc_coinc_count #(
      .N_STRIPS   (N_STRIPS),
      .COUNT_W    (COUNT_W),
      .FIRST_LEVEL(0),
      .LAST_LEVEL (SPLIT)
  ) u_count_low (
      .i_count(leaf_count),
      .o_count(half_count)
  );

  reg                        half_valid_reg;
  reg [N_STRIPS*COUNT_W-1:0] half_count_reg;
  reg [        N_STRIPS-1:0] half_cand_reg;
  reg [            N_CH-1:0] half_match_reg;
  reg [     `CTC_BCID_W-1:0] half_bcid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= i_valid;
    end
  end

  always @(posedge clk) begin
    if (i_valid) begin
      half_count_reg <= half_count;
      half_cand_reg  <= i_cand;
      half_match_reg <= i_match;
      half_bcid_reg  <= i_bcid;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: upper count levels
  // ---------------------------------------------------------------------------
  wire [N_STRIPS*COUNT_W-1:0] full_count;

  ctc_coinc_count #(
      .N_STRIPS   (N_STRIPS),
      .COUNT_W    (COUNT_W),
      .FIRST_LEVEL(SPLIT),
      .LAST_LEVEL (LEVELS)
  ) u_count_high (
      .i_count(half_count_reg),
      .o_count(full_count)
  );

  reg                        full_valid_reg;
  reg [N_STRIPS*COUNT_W-1:0] full_count_reg;
  reg [        N_STRIPS-1:0] full_cand_reg;
  reg [            N_CH-1:0] full_match_reg;
  reg [     `CTC_BCID_W-1:0] full_bcid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_valid_reg <= 1'b0;
    end else begin
      full_valid_reg <= half_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (half_valid_reg) begin
      full_count_reg <= full_count;
      full_cand_reg  <= half_cand_reg;
      full_match_reg <= half_match_reg;
      full_bcid_reg  <= half_bcid_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: slot select
  // ---------------------------------------------------------------------------
  // Candidate s goes to slot k when exactly k candidates lie below it
  reg     [`CTC_MAX_CAND*`CTC_STRIP_W-1:0] strip_next;
  reg     [ `CTC_MAX_CAND*`CTC_LAYERS-1:0] layers_next;
  reg     [                   COUNT_W-1:0] strip_count;
  reg     [                   COUNT_W-1:0] total_count;
  reg     [               `CTC_LAYERS-1:0] strip_layers;
  reg     [                           2:0] count_next;
  reg                                      slot_hit;
  integer                                  scan_strip;
  integer                                  slot;
  integer                                  layer;

  always @* begin
    strip_next  = {(`CTC_MAX_CAND * `CTC_STRIP_W) {1'b0}};
    layers_next = {(`CTC_MAX_CAND * `CTC_LAYERS) {1'b0}};
    for (scan_strip = 0; scan_strip < N_STRIPS; scan_strip = scan_strip + 1) begin
      strip_count = full_count_reg[scan_strip*COUNT_W+:COUNT_W];
      for (layer = 0; layer < `CTC_LAYERS; layer = layer + 1) begin
        strip_layers[layer] = full_match_reg[layer*N_STRIPS+scan_strip];
      end
      for (slot = 0; slot < `CTC_MAX_CAND; slot = slot + 1) begin
        slot_hit = full_cand_reg[scan_strip] & strip_count[slot] & !strip_count[slot+1];
        strip_next[slot*`CTC_STRIP_W+:`CTC_STRIP_W] =
            strip_next[slot*`CTC_STRIP_W+:`CTC_STRIP_W] |
            ({`CTC_STRIP_W{slot_hit}} & scan_strip[`CTC_STRIP_W-1:0]);
        layers_next[slot*`CTC_LAYERS+:`CTC_LAYERS] =
            layers_next[slot*`CTC_LAYERS+:`CTC_LAYERS] |
            ({`CTC_LAYERS{slot_hit}} & strip_layers);
      end
    end
  end

  always @* begin
    total_count = full_count_reg[(N_STRIPS-1)*COUNT_W+:COUNT_W];
    if (total_count[3]) begin
      count_next = 3'd4;
    end else if (total_count[2]) begin
      count_next = 3'd3;
    end else if (total_count[1]) begin
      count_next = 3'd2;
    end else if (total_count[0]) begin
      count_next = 3'd1;
    end else begin
      count_next = 3'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Primitive register
  // ---------------------------------------------------------------------------
  // Fields are forced to 0 between primitives, so the port never shows a
  // stale candidate.
  reg                                  trig_valid_reg;
  reg [               `CTC_BCID_W-1:0] trig_bcid_reg;
  reg [                           2:0] trig_count_reg;
  reg [`CTC_MAX_CAND*`CTC_STRIP_W-1:0] trig_strip_reg;
  reg [ `CTC_MAX_CAND*`CTC_LAYERS-1:0] trig_layers_reg;
  reg                                  trig_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n || !full_valid_reg) begin
      trig_valid_reg    <= 1'b0;
      trig_bcid_reg     <= {`CTC_BCID_W{1'b0}};
      trig_count_reg    <= 3'd0;
      trig_strip_reg    <= {(`CTC_MAX_CAND * `CTC_STRIP_W) {1'b0}};
      trig_layers_reg   <= {(`CTC_MAX_CAND * `CTC_LAYERS) {1'b0}};
      trig_overflow_reg <= 1'b0;
    end else begin
      trig_valid_reg    <= 1'b1;
      trig_bcid_reg     <= full_bcid_reg;
      trig_count_reg    <= count_next;
      trig_strip_reg    <= strip_next;
      trig_layers_reg   <= layers_next;
      trig_overflow_reg <= total_count[`CTC_MAX_CAND];
    end
  end

  assign o_valid    = trig_valid_reg;
  assign o_bcid     = trig_bcid_reg;
  assign o_count    = trig_count_reg;
  assign o_strip    = trig_strip_reg;
  assign o_layers   = trig_layers_reg;
  assign o_overflow = trig_overflow_reg;

endmodule
