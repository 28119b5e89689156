// =============================================================================
// ctc_secded_dec.v : (72,64) extended Hamming decoder
// =============================================================================

module ctc_secded_dec (
    input  wire [71:0] i_code,
    output wire [63:0] o_data,
    output wire        o_sbe,
    output wire        o_dbe
);

  // ---------------------------------------------------------------------------
  // Code geometry
  // ---------------------------------------------------------------------------
  localparam DATA_W = 64;
  localparam CODE_W = 72;
  localparam CHECK_W = 7;

  // Codeword position of data bit index, skipping powers of two
  function integer data_position;
    input integer data_bit;
    integer candidate;
    integer count;
    begin
      count         = -1;
      data_position = 0;
      for (candidate = 3; candidate < CODE_W; candidate = candidate + 1) begin
        if ((candidate & (candidate - 1)) != 0) begin
          count = count + 1;
          if (count == data_bit) data_position = candidate;
        end
      end
    end
  endfunction

  // Positions covered by syndrome bit k, the check position included
  function [CODE_W-1:0] syndrome_mask;
    input integer check_bit;
    integer candidate;
    begin
      syndrome_mask = {CODE_W{1'b0}};
      for (candidate = 1; candidate < CODE_W; candidate = candidate + 1) begin
        if ((candidate & (1 << check_bit)) != 0) syndrome_mask[candidate] = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Syndrome and overall parity
  // ---------------------------------------------------------------------------
  wire [CHECK_W-1:0] syndrome;
  wire               parity_error;

  genvar check;
  genvar position;
  genvar index;

  for (check = 0; check < CHECK_W; check = check + 1) begin : g_syndrome
    assign syndrome[check] = ^(i_code & syndrome_mask(check));
  end

  assign parity_error = ^i_code;

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------
  // A syndrome beyond position 71 with odd parity can only come from three or
  // more flipped bits, so it is reported as uncorrectable.
  wire syndrome_zero;
  wire syndrome_valid;

  assign syndrome_zero = (syndrome == {CHECK_W{1'b0}});
  assign syndrome_valid = (syndrome < CODE_W[CHECK_W-1:0]);

  assign o_sbe = parity_error & syndrome_valid;
  assign o_dbe = (!parity_error & !syndrome_zero) | (parity_error & !syndrome_valid);

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  wire [CODE_W-1:0] flip;
  wire [CODE_W-1:0] corrected;

  assign flip[0] = 1'b0;
  for (position = 1; position < CODE_W; position = position + 1) begin : g_flip
    localparam [CHECK_W-1:0] POSITION_ID = position;
    assign flip[position] = parity_error & (syndrome == POSITION_ID);
  end

  assign corrected = i_code ^ flip;

  for (index = 0; index < DATA_W; index = index + 1) begin : g_extract
    assign o_data[index] = corrected[data_position(index)];
  end

endmodule
