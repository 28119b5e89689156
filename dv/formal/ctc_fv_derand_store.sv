// =============================================================================
// ctc_fv_derand_store.sv : slot store proof harness
// =============================================================================

module ctc_fv_derand_store #(
    parameter WIDTH       = 8,
    parameter SLOT_ROWS   = 128,
    parameter BUFFER_ROWS = 16
) (
    input wire clk,

    // Free inputs of the proof
    input wire                                       rst_n,
    input wire                                       we,
    input wire [$clog2(SLOT_ROWS + BUFFER_ROWS)-1:0] waddr,
    input wire [                          WIDTH-1:0] wdata,
    input wire                                       re,
    input wire [$clog2(SLOT_ROWS + BUFFER_ROWS)-1:0] raddr,
    input wire [$clog2(SLOT_ROWS + BUFFER_ROWS)-1:0] watch_row
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam ROWS = SLOT_ROWS + BUFFER_ROWS;
  localparam ADDR_W = $clog2(ROWS);

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] rdata;

  ctc_derand_store #(
      .WIDTH      (WIDTH),
      .SLOT_ROWS  (SLOT_ROWS),
      .BUFFER_ROWS(BUFFER_ROWS)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The derandomizer never reads a row in the cycle it writes it, and uses
  // only the rows of the store. One row, picked by the solver, is watched.
  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (watch_row < ROWS);
    if (we) assume (waddr < ROWS);
    if (re) assume (raddr < ROWS);
    if (we && re) assume (waddr != raddr);
  end

  reg [ADDR_W-1:0] watch_row_reg;

  always @(posedge clk) watch_row_reg <= watch_row;

  always @(*) begin
    if (!init_reg) assume (watch_row == watch_row_reg);
  end

  // ---------------------------------------------------------------------------
  // Reference of the watched row
  // ---------------------------------------------------------------------------
  // The newest word written to the row, and the word the last read of the row
  // returned while no other read followed it
  reg             written_reg;
  reg [WIDTH-1:0] newest_reg;
  reg             returned_reg;
  reg [WIDTH-1:0] returned_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg  <= 1'b0;
      returned_reg <= 1'b0;
    end else begin
      if (we && waddr == watch_row) begin
        written_reg <= 1'b1;
        newest_reg  <= wdata;
      end
      if (re) returned_reg <= written_reg && raddr == watch_row;
      if (re && raddr == watch_row) returned_word_reg <= newest_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Internal views
  // ---------------------------------------------------------------------------
  wire [ROWS-1:0] row_bank = u_store.bank_reg;
  wire            read_bank = u_store.read_bank_reg;
  wire [     1:0] bank_read = u_store.bank_read;
  wire [     1:0] bank_write = u_store.bank_write;
  wire [WIDTH-1:0] bank0_word = u_store.g_bank[0].u_ram.g_array.memory[watch_row];
  wire [WIDTH-1:0] bank1_word = u_store.g_bank[1].u_ram.g_array.memory[watch_row];
  wire [WIDTH-1:0] newest_stored = row_bank[watch_row] ? bank1_word : bank0_word;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Writes first, and no read is refused
      assert ((bank_read & bank_write) == 2'b00);
      if (re) assert (bank_read != 2'b00);
      if (we) assert (bank_write != 2'b00);

      // A read returns the row's newest word in the next cycle, and the word
      // holds until the next read
      if (returned_reg) assert (rdata == returned_word_reg);

      // Induction strength: the row's bank holds its newest word
      if (written_reg) assert (newest_stored == newest_reg);
    end
  end

endmodule
