// =============================================================================
// fakeram7_256x256.v : simulation model of the ASAP7 256x256 SRAM
// =============================================================================

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam WIDTH = 256;
  localparam DEPTH = 256;

  reg     [WIDTH-1:0] memory[0:DEPTH-1];
  integer             word;

  // The macro defines its output only after a read, so idle and write
  // cycles drive X to catch a consumer that samples it at the wrong time.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ((^{we_in, addr_in}) === 1'bx) begin
        $error("fakeram7_256x256: unknown control, we_in=%b addr_in=%h", we_in, addr_in);
        for (word = 0; word < DEPTH; word = word + 1) memory[word] <= {WIDTH{1'bx}};
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end else begin
      if (ce_in !== 1'b0) $error("fakeram7_256x256: unknown ce_in");
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
