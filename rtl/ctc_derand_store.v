// =============================================================================
// ctc_derand_store.v : slot store in two single-port banks
// =============================================================================

module ctc_derand_store #(
    parameter WIDTH       = 32,
    parameter SLOT_ROWS   = 128,
    parameter BUFFER_ROWS = 16
) (
    input wire clk,
    input wire rst_n,

    // Record writes
    input wire                                        i_we,
    input wire [$clog2(SLOT_ROWS + BUFFER_ROWS)-1:0] i_waddr,
    input wire [                          WIDTH-1:0] i_wdata,

    // Packer reads
    input  wire                                        i_re,
    input  wire [$clog2(SLOT_ROWS + BUFFER_ROWS)-1:0] i_raddr,
    output wire [                          WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam ROWS = SLOT_ROWS + BUFFER_ROWS;
  localparam ADDR_W = $clog2(ROWS);
  localparam SPAN = 1 << ADDR_W;

  // ---------------------------------------------------------------------------
  // Bank choice
  // ---------------------------------------------------------------------------
  // Every row has a place in both banks. A write goes to the bank that the
  // read of the same cycle does not use, and the row's bank flop remembers
  // where its newest record went, so neither a write nor a read ever waits.
  reg  [ROWS-1:0] bank_reg;
  reg             read_bank_reg;

  wire [SPAN-1:0] bank_view;
  wire            read_bank;
  wire            write_bank;
  wire [     1:0] bank_read;
  wire [     1:0] bank_write;

  // Rows past the end read as bank 0
  generate
    if (SPAN > ROWS) begin : g_view_pad
      assign bank_view = {{(SPAN - ROWS) {1'b0}}, bank_reg};
    end else begin : g_view_full
      assign bank_view = bank_reg;
    end
  endgenerate

  assign read_bank  = bank_view[i_raddr];
  assign write_bank = i_re & ~read_bank;
  assign bank_read  = i_re ? {read_bank, ~read_bank} : 2'b00;
  assign bank_write = i_we ? {write_bank, ~write_bank} : 2'b00;

  integer row;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg      <= {ROWS{1'b0}};
      read_bank_reg <= 1'b0;
    end else begin
      for (row = 0; row < ROWS; row = row + 1) begin
        if (i_we && i_waddr == row[ADDR_W-1:0]) bank_reg[row] <= write_bank;
      end
      if (i_re) read_bank_reg <= read_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      ctc_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (ROWS),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .i_en   (bank_read[bank] | bank_write[bank]),
          .i_we   (bank_write[bank]),
          .i_addr (bank_write[bank] ? i_waddr : i_raddr),
          .i_wdata(i_wdata),
          .o_rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Each bank holds its last read word, so the output follows the last read
  assign o_rdata = read_bank_reg ? bank_rdata[1] : bank_rdata[0];

endmodule
