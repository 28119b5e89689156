// =============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 128x64 register file
// =============================================================================

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam WIDTH = 64;
  localparam DEPTH = 128;

  reg     [WIDTH-1:0] memory[0:DEPTH-1];
  integer             word;

  // Write port, a mask bit of one writes its data bit
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if ((^waddr_in) === 1'bx) begin
        $error("fakeregfile_128x64: unknown waddr_in=%h", waddr_in);
        for (word = 0; word < DEPTH; word = word + 1) memory[word] <= {WIDTH{1'bx}};
      end else begin
        memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      $error("fakeregfile_128x64: unknown wen_in");
    end
  end

  // Read port. The write above lands after this read on a shared edge, so a
  // read of the address being written returns the old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ((^raddr_in) === 1'bx) $error("fakeregfile_128x64: unknown raddr_in=%h", raddr_in);
      rdata_out <= memory[raddr_in];
    end else begin
      if (ren_in !== 1'b0) $error("fakeregfile_128x64: unknown ren_in");
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
