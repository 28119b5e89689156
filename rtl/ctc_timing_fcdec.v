// =============================================================================
// ctc_timing_fcdec.v : fast-command frame check, decode and write assembly
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_fcdec (
    input wire clk,
    input wire rst_n,

    // Frame slot, one per crossing
    input wire                    i_slot,
    input wire                    s_fcmd_valid,
    input wire [`CTC_FRAME_W-1:0] s_fcmd_frame,
    input wire [ `CTC_XING_W-1:0] i_xing,

    // Decoded slot
    output wire                   o_step,
    output wire [`CTC_XING_W-1:0] o_step_xing,
    output wire                   o_l1a,
    output wire                   o_bcr,
    output wire                   o_ecr,
    output wire                   o_tp,
    output wire                   o_cal,
    output wire                   o_sbe,
    output wire                   o_dbe,
    output wire                   o_write_err,

    // Completed addressed write
    output reg                   m_wr_valid,
    output reg [`CTC_REG_AW-1:0] m_wr_addr,
    output reg [`CTC_REG_DW-1:0] m_wr_data
);

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  localparam FRAME_W = `CTC_FRAME_W;
  localparam DATA_W = `CTC_FC_DATA_W;
  localparam SYNDROME_W = 4;
  localparam NIBBLE_W = `CTC_FC_NIBBLE_W;
  localparam WR_FRAMES = `CTC_WR_FRAMES;
  localparam WR_COUNT_W = 3;
  localparam SHIFT_W = (WR_FRAMES - 1) * NIBBLE_W;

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
  reg               slot1_reg;
  reg               valid1_reg;
  reg [FRAME_W-1:0] frame1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot1_reg  <= 1'b0;
      valid1_reg <= 1'b0;
      frame1_reg <= {FRAME_W{1'b0}};
    end else begin
      slot1_reg  <= i_slot;
      valid1_reg <= i_slot & s_fcmd_valid;
      if (i_slot) frame1_reg <= s_fcmd_frame;
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome and overall parity
  // ---------------------------------------------------------------------------
  wire [SYNDROME_W-1:0] syndrome;
  wire                  parity;

  assign syndrome[0] = ^(frame1_reg & SYNDROME_MASK_0);
  assign syndrome[1] = ^(frame1_reg & SYNDROME_MASK_1);
  assign syndrome[2] = ^(frame1_reg & SYNDROME_MASK_2);
  assign syndrome[3] = ^(frame1_reg & SYNDROME_MASK_3);
  assign parity      = ^frame1_reg;

  reg                   slot2_reg;
  reg                   valid2_reg;
  reg [    FRAME_W-1:0] frame2_reg;
  reg [ SYNDROME_W-1:0] syndrome2_reg;
  reg                   parity2_reg;
  reg [`CTC_XING_W-1:0] xing2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot2_reg     <= 1'b0;
      valid2_reg    <= 1'b0;
      frame2_reg    <= {FRAME_W{1'b0}};
      syndrome2_reg <= {SYNDROME_W{1'b0}};
      parity2_reg   <= 1'b0;
      xing2_reg     <= {`CTC_XING_W{1'b0}};
    end else begin
      slot2_reg  <= slot1_reg;
      valid2_reg <= valid1_reg;
      if (slot1_reg) begin
        frame2_reg    <= frame1_reg;
        syndrome2_reg <= syndrome;
        parity2_reg   <= parity;
        xing2_reg     <= i_xing;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correction and classification
  // ---------------------------------------------------------------------------
  // Odd overall parity is a single error at the syndrome position (position 0
  // when the syndrome is zero), so only data positions need a flip.
  wire              frame_sbe;
  wire              frame_dbe;
  wire              frame_good;
  wire [DATA_W-1:0] data;

  assign frame_sbe  = valid2_reg & parity2_reg;
  assign frame_dbe  = valid2_reg & !parity2_reg & (syndrome2_reg != {SYNDROME_W{1'b0}});
  assign frame_good = valid2_reg & !frame_dbe;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_data
      localparam [SYNDROME_W-1:0] POSITION = DATA_POSITIONS[4*bit_index+:4];
      assign data[bit_index] = frame2_reg[POSITION] ^ (parity2_reg & (syndrome2_reg == POSITION));
    end
  endgenerate

  assign o_step      = slot2_reg;
  assign o_step_xing = xing2_reg;
  assign o_l1a       = frame_good & data[`CTC_FC_L1A];
  assign o_bcr       = frame_good & data[`CTC_FC_BCR];
  assign o_ecr       = frame_good & data[`CTC_FC_ECR];
  assign o_tp        = frame_good & data[`CTC_FC_TP];
  assign o_cal       = frame_good & data[`CTC_FC_CAL];
  assign o_sbe       = frame_sbe;
  assign o_dbe       = frame_dbe;

  // ---------------------------------------------------------------------------
  // Addressed write assembly
  // ---------------------------------------------------------------------------
  // A frame that carries no nibble ends any sequence in progress, so a missing
  // frame, a dropped frame and a frame without WR_VALID all break it alike.
  reg                   wr_active_reg;
  reg  [WR_COUNT_W-1:0] wr_count_reg;
  reg  [   SHIFT_W-1:0] wr_shift_reg;

  wire                  wr_frame;
  wire                  wr_first;
  wire                  wr_next;
  wire                  wr_last;
  wire                  wr_break;
  wire                  wr_stray;
  wire [  NIBBLE_W-1:0] nibble;

  assign nibble = data[`CTC_FC_NIBBLE_LSB+:NIBBLE_W];
  assign wr_frame = frame_good & data[`CTC_FC_WR_VALID];
  assign wr_first = wr_frame & data[`CTC_FC_WR_FIRST];
  assign wr_next = wr_frame & !data[`CTC_FC_WR_FIRST];
  assign wr_last = wr_active_reg & wr_next & (wr_count_reg == WR_FRAMES[WR_COUNT_W-1:0] - 1'b1);
  assign wr_break = slot2_reg & wr_active_reg & !wr_next;
  assign wr_stray = !wr_active_reg & wr_next;

  assign o_write_err = wr_break | wr_stray;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active_reg <= 1'b0;
      wr_count_reg  <= {WR_COUNT_W{1'b0}};
      wr_shift_reg  <= {SHIFT_W{1'b0}};
    end else if (slot2_reg) begin
      if (wr_first) begin
        wr_active_reg <= 1'b1;
        wr_count_reg  <= {{(WR_COUNT_W - 1) {1'b0}}, 1'b1};
        wr_shift_reg  <= {{(SHIFT_W - NIBBLE_W) {1'b0}}, nibble};
      end else if (wr_active_reg && wr_next) begin
        wr_active_reg <= !wr_last;
        wr_count_reg  <= wr_count_reg + 1'b1;
        wr_shift_reg  <= {wr_shift_reg[SHIFT_W-NIBBLE_W-1:0], nibble};
      end else begin
        wr_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_wr_valid <= 1'b0;
      m_wr_addr  <= {`CTC_REG_AW{1'b0}};
      m_wr_data  <= {`CTC_REG_DW{1'b0}};
    end else begin
      m_wr_valid <= wr_last;
      if (wr_last) begin
        m_wr_addr <= wr_shift_reg[SHIFT_W-1-:`CTC_REG_AW];
        m_wr_data <= {wr_shift_reg[SHIFT_W-`CTC_REG_AW-1:0], nibble};
      end
    end
  end

endmodule
