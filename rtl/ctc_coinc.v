// =============================================================================
// ctc_coinc.v : 3-of-4 road finding and trigger primitives
// =============================================================================
`include "ctc_defs.vh"

module ctc_coinc #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Trigger map
    input wire                     s_map_valid,
    input wire [  `CTC_BCID_W-1:0] s_map_bcid,
    input wire [  16*N_BOARDS-1:0] s_map,
    input wire [`CTC_ROAD_W_W-1:0] i_road_width,

    // Trigger primitive
    output wire                                  m_trig_valid,
    output wire [               `CTC_BCID_W-1:0] m_trig_bcid,
    output wire [                           2:0] m_trig_count,
    output wire [`CTC_MAX_CAND*`CTC_STRIP_W-1:0] m_trig_strip,
    output wire [ `CTC_MAX_CAND*`CTC_LAYERS-1:0] m_trig_layers,
    output wire                                  m_trig_overflow
);

  localparam N_STRIPS = 4 * N_BOARDS;
  localparam N_CH = 16 * N_BOARDS;

  // ---------------------------------------------------------------------------
  // Stage 1: map register
  // ---------------------------------------------------------------------------
  reg                     map_valid_reg;
  reg [         N_CH-1:0] map_reg;
  reg [  `CTC_BCID_W-1:0] map_bcid_reg;
  reg [`CTC_ROAD_W_W-1:0] map_width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_valid_reg <= 1'b0;
    end else begin
      map_valid_reg <= s_map_valid;
    end
  end

  // The road width is taken with its map, so a commit lands between maps
  always @(posedge clk) begin
    if (s_map_valid) begin
      map_reg       <= s_map;
      map_bcid_reg  <= s_map_bcid;
      map_width_reg <= i_road_width;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: layer match and firing roads
  // ---------------------------------------------------------------------------
  wire                width_one;
  wire                width_two;
  wire [    N_CH-1:0] match_next;
  wire [N_STRIPS-1:0] fire_next;

  assign width_one = (map_width_reg != {`CTC_ROAD_W_W{1'b0}});
  assign width_two = map_width_reg[1];

  genvar layer;
  genvar strip;

  for (layer = 0; layer < `CTC_LAYERS; layer = layer + 1) begin : g_layer
    wire [N_STRIPS+3:0] padded;

    // Two empty strips either side clip the window at the edges
    assign padded = {2'b00, map_reg[layer*N_STRIPS+:N_STRIPS], 2'b00};

    for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_strip
      wire near_one;
      wire near_two;

      assign near_one = padded[strip+1] | padded[strip+3];
      assign near_two = padded[strip] | padded[strip+4];
      assign match_next[layer*N_STRIPS+strip] = padded[strip+2] |
                                                (width_one & near_one) |
                                                (width_two & near_two);
    end
  end

  for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_fire
    wire [`CTC_LAYERS-1:0] layers;

    assign layers = {
      match_next[3*N_STRIPS+strip],
      match_next[2*N_STRIPS+strip],
      match_next[N_STRIPS+strip],
      match_next[strip]
    };
    assign fire_next[strip] = (layers[0] & layers[1] & (layers[2] | layers[3])) |
                              (layers[2] & layers[3] & (layers[0] | layers[1]));
  end

  reg                     road_valid_reg;
  reg [         N_CH-1:0] road_match_reg;
  reg [     N_STRIPS-1:0] road_fire_reg;
  reg [  `CTC_BCID_W-1:0] road_bcid_reg;
  reg [`CTC_ROAD_W_W-1:0] road_width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      road_valid_reg <= 1'b0;
    end else begin
      road_valid_reg <= map_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (map_valid_reg) begin
      road_match_reg <= match_next;
      road_fire_reg  <= fire_next;
      road_bcid_reg  <= map_bcid_reg;
      road_width_reg <= map_width_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: segment cut and candidates
  // ---------------------------------------------------------------------------
  wire                   cand_valid;
  wire [   N_STRIPS-1:0] cand;
  wire [       N_CH-1:0] cand_match;
  wire [`CTC_BCID_W-1:0] cand_bcid;

  ctc_coinc_segment #(
      .N_STRIPS(N_STRIPS)
  ) u_segment (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_valid     (road_valid_reg),
      .i_fire      (road_fire_reg),
      .i_match     (road_match_reg),
      .i_bcid      (road_bcid_reg),
      .i_road_width(road_width_reg),
      .o_valid     (cand_valid),
      .o_cand      (cand),
      .o_match     (cand_match),
      .o_bcid      (cand_bcid)
  );

  // ---------------------------------------------------------------------------
  // Stages 6 to 8: pick of the lowest four
  // ---------------------------------------------------------------------------
  ctc_coinc_pick #(
      .N_STRIPS(N_STRIPS)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_valid   (cand_valid),
      .i_cand    (cand),
      .i_match   (cand_match),
      .i_bcid    (cand_bcid),
      .o_valid   (m_trig_valid),
      .o_bcid    (m_trig_bcid),
      .o_count   (m_trig_count),
      .o_strip   (m_trig_strip),
      .o_layers  (m_trig_layers),
      .o_overflow(m_trig_overflow)
  );

endmodule
