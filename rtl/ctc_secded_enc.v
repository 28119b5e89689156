// =============================================================================
// ctc_secded_enc.v : (72,64) extended Hamming encoder
// =============================================================================

module ctc_secded_enc (
    input  wire [63:0] i_data,
    output wire [71:0] o_code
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

  // Positions covered by check bit k, the check position itself excluded
  function [CODE_W-1:0] check_mask;
    input integer check_bit;
    integer candidate;
    begin
      check_mask = {CODE_W{1'b0}};
      for (candidate = 3; candidate < CODE_W; candidate = candidate + 1) begin
        if ((candidate & (1 << check_bit)) != 0 && (candidate & (candidate - 1)) != 0) begin
          check_mask[candidate] = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Data placement
  // ---------------------------------------------------------------------------
  wire [CODE_W-1:0] placed;

  genvar index;
  genvar check;

  assign placed[0] = 1'b0;
  for (check = 0; check < CHECK_W; check = check + 1) begin : g_check_slot
    assign placed[1<<check] = 1'b0;
  end
  for (index = 0; index < DATA_W; index = index + 1) begin : g_place
    assign placed[data_position(index)] = i_data[index];
  end

  // ---------------------------------------------------------------------------
  // Check bits and overall parity
  // ---------------------------------------------------------------------------
  wire [CODE_W-1:1] hamming;

  for (check = 0; check < CHECK_W; check = check + 1) begin : g_parity
    assign hamming[1<<check] = ^(placed & check_mask(check));
  end
  for (index = 0; index < DATA_W; index = index + 1) begin : g_copy
    assign hamming[data_position(index)] = i_data[index];
  end

  assign o_code = {hamming[CODE_W-1:1], ^hamming[CODE_W-1:1]};

endmodule
