// =============================================================================
// ctc_ram_1r1w.v : one-read one-write RAM wrapper
// =============================================================================

module ctc_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              i_we,
    input  wire [ADDR_W-1:0] i_waddr,
    input  wire [ WIDTH-1:0] i_wdata,
    input  wire              i_re,
    input  wire [ADDR_W-1:0] i_raddr,
    output wire [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Implementation choice
  // ---------------------------------------------------------------------------
  localparam FLOP_LIMIT_BITS = 4096;
`ifdef CTC_ASAP7_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACRO = MACROS_ENABLED && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  generate
    if (USE_MACRO) begin : g_macro

      // -----------------------------------------------------------------------
      // Tiling of fakeregfile_128x64
      // -----------------------------------------------------------------------
      localparam MACRO_WIDTH = 64;
      localparam MACRO_DEPTH = 128;
      localparam MACRO_ADDR_W = 7;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

      wire [       ROW_W-1:0] write_row;
      wire [       ROW_W-1:0] read_row;
      wire [MACRO_ADDR_W-1:0] write_word;
      wire [MACRO_ADDR_W-1:0] read_word;
      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];

      // Address split
      if (ROWS > 1) begin : g_row_addr
        assign write_row  = i_waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row   = i_raddr[ADDR_W-1:MACRO_ADDR_W];
        assign write_word = i_waddr[MACRO_ADDR_W-1:0];
        assign read_word  = i_raddr[MACRO_ADDR_W-1:0];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short_addr
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
        assign write_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, i_waddr};
        assign read_word  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, i_raddr};
      end else begin : g_full_addr
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
        assign write_word = i_waddr[MACRO_ADDR_W-1:0];
        assign read_word  = i_raddr[MACRO_ADDR_W-1:0];
      end

      // Unused macro columns are written with zeros
      if (PADDED_WIDTH > WIDTH) begin : g_pad
        assign wdata_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, i_wdata};
      end else begin : g_no_pad
        assign wdata_padded = i_wdata;
      end

      // Macro array
      genvar row_index;
      genvar column_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row_index;
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : g_column
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (i_we & (write_row == ROW_ID)),
              .waddr_in (write_word),
              .wdata_in (wdata_padded[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (i_re & (read_row == ROW_ID)),
              .raddr_in (read_word),
              .rdata_out(row_rdata[row_index][column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // -----------------------------------------------------------------------
      // Read return and hold
      // -----------------------------------------------------------------------
      // The macro output is only defined after a read, so the last read data
      // is held in flops to keep o_rdata stable between reads.
      reg                 read_reg;
      reg     [ROW_W-1:0] row_reg;
      reg     [WIDTH-1:0] hold_reg;
      reg     [WIDTH-1:0] selected;
      integer             row_select;

      always @(posedge clk) begin
        read_reg <= i_re;
        if (i_re) row_reg <= read_row;
        hold_reg <= o_rdata;
      end

      // Row select as an AND-OR mux, so no read passes the end of the rows
      always @* begin
        selected = {WIDTH{1'b0}};
        for (row_select = 0; row_select < ROWS; row_select = row_select + 1) begin
          if (row_reg == row_select[ROW_W-1:0])
            selected = selected | row_rdata[row_select][WIDTH-1:0];
        end
      end

      assign o_rdata = read_reg ? selected : hold_reg;

    end else begin : g_array

      // -----------------------------------------------------------------------
      // Register array
      // -----------------------------------------------------------------------
      // Both ports act on the same edge, so a read of the address being
      // written returns the old word.
      reg [WIDTH-1:0] memory    [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (i_we) memory[i_waddr] <= i_wdata;
        if (i_re) rdata_reg <= memory[i_raddr];
      end

      assign o_rdata = rdata_reg;

    end
  endgenerate

endmodule
