// =============================================================================
// ctc_ram_sp.v : single-port RAM wrapper
// =============================================================================

module ctc_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              i_en,
    input  wire              i_we,
    input  wire [ADDR_W-1:0] i_addr,
    input  wire [ WIDTH-1:0] i_wdata,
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

  wire read;

  assign read = i_en & ~i_we;

  generate
    if (USE_MACRO) begin : g_macro

      // -----------------------------------------------------------------------
      // Tiling of fakeram7_256x256
      // -----------------------------------------------------------------------
      localparam MACRO_WIDTH = 256;
      localparam MACRO_DEPTH = 256;
      localparam MACRO_ADDR_W = 8;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

      wire [       ROW_W-1:0] row;
      wire [MACRO_ADDR_W-1:0] word;
      wire [PADDED_WIDTH-1:0] wdata_padded;
      wire [PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];

      // Address split
      if (ROWS > 1) begin : g_row_addr
        assign row  = i_addr[ADDR_W-1:MACRO_ADDR_W];
        assign word = i_addr[MACRO_ADDR_W-1:0];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short_addr
        assign row  = 1'b0;
        assign word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, i_addr};
      end else begin : g_full_addr
        assign row  = 1'b0;
        assign word = i_addr[MACRO_ADDR_W-1:0];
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
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (i_en & (row == ROW_ID)),
              .we_in  (i_we),
              .addr_in(word),
              .wd_in  (wdata_padded[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column_index*MACRO_WIDTH+:MACRO_WIDTH])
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
        read_reg <= read;
        if (read) row_reg <= row;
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
      localparam SPAN = 1 << ADDR_W;

      reg  [WIDTH-1:0] memory    [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_reg;
      wire [WIDTH-1:0] word_at   [ 0:SPAN-1];

      // Read view over the whole address range. Addresses at or above DEPTH
      // read zeros, so a read past the end is defined in every netlist.
      genvar span_index;
      for (span_index = 0; span_index < SPAN; span_index = span_index + 1) begin : g_span
        if (span_index < DEPTH) begin : g_word
          assign word_at[span_index] = memory[span_index];
        end else begin : g_beyond
          assign word_at[span_index] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (i_en && i_we) memory[i_addr] <= i_wdata;
        if (read) rdata_reg <= word_at[i_addr];
      end

      assign o_rdata = rdata_reg;

    end
  endgenerate

endmodule
