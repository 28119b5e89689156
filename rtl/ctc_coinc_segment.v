// =============================================================================
// ctc_coinc_segment.v : run segmentation and candidate strips
// =============================================================================
`include "ctc_defs.vh"

module ctc_coinc_segment #(
    parameter N_STRIPS = 64
) (
    input wire clk,
    input wire rst_n,

    // Firing roads
    input wire                            i_valid,
    input wire [            N_STRIPS-1:0] i_fire,
    input wire [`CTC_LAYERS*N_STRIPS-1:0] i_match,
    input wire [         `CTC_BCID_W-1:0] i_bcid,
    input wire [       `CTC_ROAD_W_W-1:0] i_road_width,

    // Candidates, three cycles later
    output wire                            o_valid,
    output wire [            N_STRIPS-1:0] o_cand,
    output wire [`CTC_LAYERS*N_STRIPS-1:0] o_match,
    output wire [         `CTC_BCID_W-1:0] o_bcid
);

  localparam N_CH = `CTC_LAYERS * N_STRIPS;

  // Segment lengths 3 (width 1) and 5 (width 2), and the positions in a
  // segment that can hold its candidate. Width 0 needs no count.
  localparam MOD_ONE = 3;
  localparam MOD_TWO = 5;
  localparam KEEP_ONE = MOD_ONE / 2 + 1;
  localparam KEEP_TWO = MOD_TWO / 2 + 1;

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: position scans
  // ---------------------------------------------------------------------------
  wire [N_STRIPS*KEEP_ONE-1:0] position_one;
  wire [N_STRIPS*KEEP_TWO-1:0] position_two;

  ctc_coinc_scan #(
      .N_STRIPS(N_STRIPS),
      .MOD     (MOD_ONE)
  ) u_scan_one (
      .clk       (clk),
      .i_load    (i_valid),
      .i_fire    (i_fire[N_STRIPS-2:0]),
      .o_position(position_one)
  );

  ctc_coinc_scan #(
      .N_STRIPS(N_STRIPS),
      .MOD     (MOD_TWO)
  ) u_scan_two (
      .clk       (clk),
      .i_load    (i_valid),
      .i_fire    (i_fire[N_STRIPS-2:0]),
      .o_position(position_two)
  );

  reg                     half_valid_reg;
  reg [     N_STRIPS-1:0] half_fire_reg;
  reg [         N_CH-1:0] half_match_reg;
  reg [  `CTC_BCID_W-1:0] half_bcid_reg;
  reg [`CTC_ROAD_W_W-1:0] half_width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= i_valid;
    end
  end

  always @(posedge clk) begin
    if (i_valid) begin
      half_fire_reg  <= i_fire;
      half_match_reg <= i_match;
      half_bcid_reg  <= i_bcid;
      half_width_reg <= i_road_width;
    end
  end

  reg                         full_valid_reg;
  reg [N_STRIPS*KEEP_ONE-1:0] full_position_one_reg;
  reg [N_STRIPS*KEEP_TWO-1:0] full_position_two_reg;
  reg [         N_STRIPS-1:0] full_fire_reg;
  reg [             N_CH-1:0] full_match_reg;
  reg [      `CTC_BCID_W-1:0] full_bcid_reg;
  reg [    `CTC_ROAD_W_W-1:0] full_width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_valid_reg <= 1'b0;
    end else begin
      full_valid_reg <= half_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (half_valid_reg) begin
      full_position_one_reg <= position_one;
      full_position_two_reg <= position_two;
      full_fire_reg         <= half_fire_reg;
      full_match_reg        <= half_match_reg;
      full_bcid_reg         <= half_bcid_reg;
      full_width_reg        <= half_width_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: candidate of each segment
  // ---------------------------------------------------------------------------
  // A strip at position q of a segment of length L is its candidate when
  // q = (L-1)/2, and L follows from q and the roads firing just above.
  wire [N_STRIPS+1:0] fire_above;
  wire [N_STRIPS-1:0] cand_next;
  wire                width_one;
  wire                width_two;

  assign fire_above = {3'b000, full_fire_reg[N_STRIPS-1:1]};
  assign width_one  = (full_width_reg == 2'd1);
  assign width_two  = full_width_reg[1];

  genvar strip;

  for (strip = 0; strip < N_STRIPS; strip = strip + 1) begin : g_cand
    wire [KEEP_ONE-1:0] at_one;
    wire [KEEP_TWO-1:0] at_two;
    wire                run_two;
    wire                run_three;
    wire                run_four;
    wire                pick_one;
    wire                pick_two;

    assign at_one = full_position_one_reg[strip*KEEP_ONE+:KEEP_ONE];
    assign at_two = full_position_two_reg[strip*KEEP_TWO+:KEEP_TWO];

    // Run continues over the next one, two or three strips
    assign run_two = fire_above[strip];
    assign run_three = run_two & fire_above[strip+1];
    assign run_four = run_three & fire_above[strip+2];

    assign pick_one = (at_one[0] & !run_three) | (at_one[1] & run_two);
    assign pick_two = (at_two[0] & !run_three) |
                      (at_two[1] & run_two & !run_four) |
                      (at_two[2] & run_three);

    assign cand_next[strip] = full_fire_reg[strip] &
                              (width_two ? pick_two : (width_one ? pick_one : 1'b1));
  end

  reg                   cand_valid_reg;
  reg [   N_STRIPS-1:0] cand_reg;
  reg [       N_CH-1:0] cand_match_reg;
  reg [`CTC_BCID_W-1:0] cand_bcid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= full_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (full_valid_reg) begin
      cand_reg       <= cand_next;
      cand_match_reg <= full_match_reg;
      cand_bcid_reg  <= full_bcid_reg;
    end
  end

  assign o_valid = cand_valid_reg;
  assign o_cand  = cand_reg;
  assign o_match = cand_match_reg;
  assign o_bcid  = cand_bcid_reg;

endmodule
