// =============================================================================
// ctc_timing_fcheck.v : one input's frame capture, check and correction
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_fcheck (
    input wire clk,
    input wire rst_n,

    // Capture in phase 0, check in phase 1
    input wire                    i_slot,
    input wire                    i_check,
    input wire                    s_valid,
    input wire [`CTC_FRAME_W-1:0] s_frame,

    // Class and data, held for the step
    output reg                      o_clean,
    output reg                      o_corr,
    output reg                      o_dbe,
    output reg                      o_miss,
    output reg [`CTC_FC_DATA_W-1:0] o_data
);

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  localparam FRAME_W = `CTC_FRAME_W;
  localparam DATA_W = `CTC_FC_DATA_W;
  localparam SYNDROME_W = 4;
  localparam [FRAME_W-1:0] FRAME_XOR = `CTC_FRAME_XOR;

  // Positions covered by each syndrome bit
  localparam [FRAME_W-1:0] SYNDROME_MASK_0 = 16'hAAAA;
  localparam [FRAME_W-1:0] SYNDROME_MASK_1 = 16'hCCCC;
  localparam [FRAME_W-1:0] SYNDROME_MASK_2 = 16'hF0F0;
  localparam [FRAME_W-1:0] SYNDROME_MASK_3 = 16'hFF00;

  // Code positions of data bits d0 to d10
  localparam [4*DATA_W-1:0] DATA_POSITIONS = {
    4'd15, 4'd14, 4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd7, 4'd6, 4'd5, 4'd3
  };

  // ---------------------------------------------------------------------------
  // Capture in phase 0
  // ---------------------------------------------------------------------------
  // The pattern is removed on capture, where it costs only inverted flops.
  reg               valid_reg;
  reg [FRAME_W-1:0] code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      code_reg  <= {FRAME_W{1'b0}};
    end else if (i_slot) begin
      valid_reg <= s_valid;
      code_reg  <= s_frame ^ FRAME_XOR;
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome and overall parity
  // ---------------------------------------------------------------------------
  wire [SYNDROME_W-1:0] syndrome;
  wire                  parity;

  assign syndrome[0] = ^(code_reg & SYNDROME_MASK_0);
  assign syndrome[1] = ^(code_reg & SYNDROME_MASK_1);
  assign syndrome[2] = ^(code_reg & SYNDROME_MASK_2);
  assign syndrome[3] = ^(code_reg & SYNDROME_MASK_3);
  assign parity      = ^code_reg;

  // ---------------------------------------------------------------------------
  // Correction and class
  // ---------------------------------------------------------------------------
  // Odd overall parity is a single error at the syndrome position (position 0
  // when the syndrome is zero), so only data positions need a flip. The
  // correction sits here, in phase 1, to keep it off the step's path.
  wire [DATA_W-1:0] data;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_data
      localparam [SYNDROME_W-1:0] POSITION = DATA_POSITIONS[4*bit_index+:4];
      assign data[bit_index] = code_reg[POSITION] ^ (parity & (syndrome == POSITION));
    end
  endgenerate

  // The classes are high in the step cycle only
  always @(posedge clk) begin
    if (!rst_n) begin
      o_clean <= 1'b0;
      o_corr  <= 1'b0;
      o_dbe   <= 1'b0;
      o_miss  <= 1'b0;
      o_data  <= {DATA_W{1'b0}};
    end else begin
      o_clean <= i_check & valid_reg & !parity & (syndrome == {SYNDROME_W{1'b0}});
      o_corr  <= i_check & valid_reg & parity;
      o_dbe   <= i_check & valid_reg & !parity & (syndrome != {SYNDROME_W{1'b0}});
      o_miss  <= i_check & !valid_reg;
      if (i_check) o_data <= data;
    end
  end

endmodule
