// ===========================================================================
// ctc_scanmon_engine.v : fine-time histogram slots and RMW engine
// ===========================================================================
`include "ctc_defs.vh"

module ctc_scanmon_engine #(
    parameter N_LOCAL = 32,
    parameter ROW_W   = 8
) (
    input wire clk,
    input wire rst_n,
    input wire i_enable,

    // Pops of this engine's channels
    input  wire                           i_pop_valid,
    input  wire [            N_LOCAL-1:0] i_pop_hit,
    input  wire [`CTC_FINE_W*N_LOCAL-1:0] i_pop_fine,
    input  wire                           i_pop_pending,
    input  wire                           i_pop_bank,
    input  wire                           i_resolve,
    input  wire                           i_resolve_bank,
    output reg  [            N_LOCAL-1:0] o_lost,

    // Sweep
    input  wire i_sweep_start,
    input  wire i_sweep_all,
    input  wire i_sweep_bank,
    output wire o_sweep_busy,

    // Readout
    input  wire             i_rd_req,
    input  wire [ROW_W-1:0] i_rd_row,
    output reg              o_rd_valid,
    output wire [    255:0] o_rd_data,

    // Banks with increments still queued
    output reg [1:0] o_bank_busy
);

  // -------------------------------------------------------------------------
  // Geometry
  // -------------------------------------------------------------------------
  localparam LANES = 16;
  localparam ROWS_PER_BANK = (N_LOCAL * `CTC_BINS) / LANES;
  localparam ROWS = 2 * ROWS_PER_BANK;
  localparam LOCAL_W = clog2(N_LOCAL);
  localparam INDEX_W = clog2(N_LOCAL * `CTC_BINS);

  // Elaboration only
  // verilator coverage_off
  function integer clog2;
    input integer value;
    reg [31:0] v;
    begin
      v = value[31:0] - 32'd1;
      clog2 = 0;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
      if (clog2 == 0) clog2 = 1;
    end
  endfunction
  // verilator coverage_on

  // -------------------------------------------------------------------------
  // Channel slots, two per channel
  // -------------------------------------------------------------------------
  reg  [    N_LOCAL-1:0] occ0_reg;
  reg  [    N_LOCAL-1:0] occ1_reg;
  reg  [    N_LOCAL-1:0] pend0_reg;
  reg  [    N_LOCAL-1:0] pend1_reg;
  reg  [    N_LOCAL-1:0] bank0_reg;
  reg  [    N_LOCAL-1:0] bank1_reg;
  reg  [`CTC_FINE_W-1:0] fine0_reg [0:N_LOCAL-1];
  reg  [`CTC_FINE_W-1:0] fine1_reg [0:N_LOCAL-1];

  wire [    N_LOCAL-1:0] avail0;
  wire [    N_LOCAL-1:0] avail1;
  wire [    N_LOCAL-1:0] cand_hi;
  wire [    N_LOCAL-1:0] cand_lo;
  wire [    N_LOCAL-1:0] clr0;
  wire [    N_LOCAL-1:0] clr1;

  assign avail0  = occ0_reg & ~pend0_reg;
  assign avail1  = occ1_reg & ~pend1_reg;
  assign cand_hi = occ0_reg & occ1_reg & (avail0 | avail1);
  assign cand_lo = avail0 | avail1;

  // -------------------------------------------------------------------------
  // Selection: channels holding two entries go first
  // -------------------------------------------------------------------------
  // The lowest candidate is isolated as a one-hot word with a two's
  // complement, so selection and the field mux stay logarithmic in depth.
  // Both words are isolated side by side and chosen after, which keeps the
  // reduction of the high word off the adders.
  wire    [    N_LOCAL-1:0] lowest_hi;
  wire    [    N_LOCAL-1:0] lowest_lo;
  wire    [    N_LOCAL-1:0] lowest;
  wire                      sel_found;
  reg     [    LOCAL_W-1:0] sel_ch;
  reg     [`CTC_FINE_W-1:0] sel_fine;
  reg                       sel_bank;
  integer                   scan;

  assign lowest_hi = cand_hi & (~cand_hi + {{(N_LOCAL - 1) {1'b0}}, 1'b1});
  assign lowest_lo = cand_lo & (~cand_lo + {{(N_LOCAL - 1) {1'b0}}, 1'b1});
  assign lowest    = (|cand_hi) ? lowest_hi : lowest_lo;
  assign sel_found = |cand_lo;

  always @(*) begin
    sel_ch   = {LOCAL_W{1'b0}};
    sel_fine = {`CTC_FINE_W{1'b0}};
    sel_bank = 1'b0;
    for (scan = 0; scan < N_LOCAL; scan = scan + 1) begin
      if (lowest[scan]) begin
        sel_ch   = sel_ch | scan[LOCAL_W-1:0];
        sel_fine = sel_fine | (avail0[scan] ? fine0_reg[scan] : fine1_reg[scan]);
        sel_bank = sel_bank | (avail0[scan] ? bank0_reg[scan] : bank1_reg[scan]);
      end
    end
  end

  wire                   take;

  // -------------------------------------------------------------------------
  // Entry register and address stage
  // -------------------------------------------------------------------------
  reg                    entry_valid_reg;
  reg  [    LOCAL_W-1:0] entry_ch_reg;
  reg  [`CTC_FINE_W-1:0] entry_fine_reg;
  reg                    entry_bank_reg;
  reg                    addr_valid_reg;
  reg  [      ROW_W-1:0] addr_row_reg;
  reg  [            3:0] addr_lane_reg;
  reg                    addr_bank_reg;
  wire                   addr_take;

  assign take = sel_found & (~entry_valid_reg | (~addr_valid_reg | addr_take));

  genvar ch;
  generate
    for (ch = 0; ch < N_LOCAL; ch = ch + 1) begin : g_clr
      assign clr0[ch] = take & lowest[ch] & avail0[ch];
      assign clr1[ch] = take & lowest[ch] & ~avail0[ch];
    end
  endgenerate

  localparam [INDEX_W-1:0] BINS = `CTC_BINS;
  localparam [ROW_W-1:0] BANK_OFFSET = ROWS_PER_BANK[ROW_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = ROWS[ROW_W-1:0] - 1'b1;
  localparam [ROW_W-1:0] BANK0_LAST = ROWS_PER_BANK[ROW_W-1:0] - 1'b1;

  wire [INDEX_W-1:0] entry_index;
  wire [  ROW_W-1:0] entry_row;

  assign entry_index = {{(INDEX_W - LOCAL_W) {1'b0}}, entry_ch_reg} * BINS +
                       {{(INDEX_W - `CTC_FINE_W) {1'b0}}, entry_fine_reg};
  assign entry_row   = (entry_bank_reg ? BANK_OFFSET : {ROW_W{1'b0}}) +
                       {{(ROW_W - INDEX_W + 4) {1'b0}}, entry_index[INDEX_W-1:4]};

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
      entry_ch_reg    <= {LOCAL_W{1'b0}};
      entry_fine_reg  <= {`CTC_FINE_W{1'b0}};
      entry_bank_reg  <= 1'b0;
      addr_valid_reg  <= 1'b0;
      addr_row_reg    <= {ROW_W{1'b0}};
      addr_lane_reg   <= 4'd0;
      addr_bank_reg   <= 1'b0;
    end else begin
      if (~addr_valid_reg | addr_take) begin
        addr_valid_reg <= entry_valid_reg;
        addr_row_reg   <= entry_row;
        addr_lane_reg  <= entry_index[3:0];
        addr_bank_reg  <= entry_bank_reg;
      end
      if (take) begin
        entry_valid_reg <= 1'b1;
        entry_ch_reg    <= sel_ch;
        entry_fine_reg  <= sel_fine;
        entry_bank_reg  <= sel_bank;
      end else if (~addr_valid_reg | addr_take) begin
        entry_valid_reg <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Slot update: clear, resolve, insert
  // -------------------------------------------------------------------------
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      occ0_reg  <= {N_LOCAL{1'b0}};
      occ1_reg  <= {N_LOCAL{1'b0}};
      pend0_reg <= {N_LOCAL{1'b0}};
      pend1_reg <= {N_LOCAL{1'b0}};
      bank0_reg <= {N_LOCAL{1'b0}};
      bank1_reg <= {N_LOCAL{1'b0}};
      o_lost    <= {N_LOCAL{1'b0}};
    end else begin
      o_lost <= {N_LOCAL{1'b0}};
      for (slot = 0; slot < N_LOCAL; slot = slot + 1) begin
        if (i_resolve) begin
          if (pend0_reg[slot]) bank0_reg[slot] <= i_resolve_bank;
          if (pend1_reg[slot]) bank1_reg[slot] <= i_resolve_bank;
          pend0_reg[slot] <= 1'b0;
          pend1_reg[slot] <= 1'b0;
        end
        if (clr0[slot]) occ0_reg[slot] <= 1'b0;
        if (clr1[slot]) occ1_reg[slot] <= 1'b0;
        // A slot drained in this cycle counts as taken, which keeps the
        // selection out of the insert path.
        if (i_enable & i_pop_valid & i_pop_hit[slot]) begin
          if (~occ0_reg[slot]) begin
            occ0_reg[slot]  <= 1'b1;
            pend0_reg[slot] <= i_pop_pending;
            bank0_reg[slot] <= i_pop_bank;
          end else if (~occ1_reg[slot]) begin
            occ1_reg[slot]  <= 1'b1;
            pend1_reg[slot] <= i_pop_pending;
            bank1_reg[slot] <= i_pop_bank;
          end else begin
            o_lost[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Fine times carry no control meaning, so they are not reset
  always @(posedge clk) begin
    for (slot = 0; slot < N_LOCAL; slot = slot + 1) begin
      if (i_enable & i_pop_valid & i_pop_hit[slot]) begin
        if (~occ0_reg[slot]) begin
          fine0_reg[slot] <= i_pop_fine[`CTC_FINE_W*slot+:`CTC_FINE_W];
        end else if (~occ1_reg[slot]) begin
          fine1_reg[slot] <= i_pop_fine[`CTC_FINE_W*slot+:`CTC_FINE_W];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Port schedule: write-back, readout, RMW read, sweep
  // -------------------------------------------------------------------------
  reg              wb_valid_reg;
  reg  [ROW_W-1:0] wb_row_reg;
  reg  [      3:0] wb_lane_reg;
  reg              wb_bank_reg;
  reg              rd_pend_reg;
  reg  [ROW_W-1:0] rd_row_reg;
  reg              sweep_reg;
  reg  [ROW_W-1:0] sweep_row_reg;
  reg  [ROW_W-1:0] sweep_last_reg;

  wire             do_wb;
  wire             do_rd;
  wire             do_rmw;
  wire             do_sweep;
  wire [    255:0] ram_rdata;
  reg  [    255:0] wb_data;
  reg  [ROW_W-1:0] ram_addr;
  reg  [    255:0] ram_wdata;

  assign do_wb     = wb_valid_reg;
  assign do_rd     = ~do_wb & rd_pend_reg;
  assign do_rmw    = ~do_wb & ~rd_pend_reg & addr_valid_reg;
  assign do_sweep  = ~do_wb & ~rd_pend_reg & ~addr_valid_reg & sweep_reg;
  assign addr_take = do_rmw;

  // Saturating increment of the addressed lane
  integer lane;

  always @(*) begin
    wb_data = ram_rdata;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if ((wb_lane_reg == lane[3:0]) && (ram_rdata[16*lane+:16] != 16'hFFFF)) begin
        wb_data[16*lane+:16] = ram_rdata[16*lane+:16] + 16'd1;
      end
    end
  end

  always @(*) begin
    ram_addr  = addr_row_reg;
    ram_wdata = {256{1'b0}};
    if (do_wb) begin
      ram_addr  = wb_row_reg;
      ram_wdata = wb_data;
    end else if (do_rd) begin
      ram_addr = rd_row_reg;
    end else if (do_sweep) begin
      ram_addr = sweep_row_reg;
    end
  end

  // The enable is held low in reset, because the schedule registers are
  // unknown until the first reset edge.
  ctc_ram_sp #(
      .WIDTH (256),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk    (clk),
      .i_en   ((do_wb | do_rd | do_rmw | do_sweep) & rst_n),
      .i_we   (do_wb | do_sweep),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign o_rd_data = ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg   <= 1'b0;
      wb_row_reg     <= {ROW_W{1'b0}};
      wb_lane_reg    <= 4'd0;
      wb_bank_reg    <= 1'b0;
      rd_pend_reg    <= 1'b0;
      rd_row_reg     <= {ROW_W{1'b0}};
      o_rd_valid     <= 1'b0;
      sweep_reg      <= 1'b0;
      sweep_row_reg  <= {ROW_W{1'b0}};
      sweep_last_reg <= {ROW_W{1'b0}};
    end else begin
      wb_valid_reg <= do_rmw;
      if (do_rmw) begin
        wb_row_reg  <= addr_row_reg;
        wb_lane_reg <= addr_lane_reg;
        wb_bank_reg <= addr_bank_reg;
      end

      o_rd_valid <= do_rd;
      if (i_rd_req) begin
        rd_pend_reg <= 1'b1;
        rd_row_reg  <= i_rd_row;
      end else if (do_rd) begin
        rd_pend_reg <= 1'b0;
      end

      if (i_sweep_start) begin
        sweep_reg      <= 1'b1;
        sweep_row_reg  <= (i_sweep_bank & ~i_sweep_all) ? BANK_OFFSET : {ROW_W{1'b0}};
        sweep_last_reg <= (i_sweep_bank | i_sweep_all) ? LAST_ROW : BANK0_LAST;
      end else if (do_sweep) begin
        if (sweep_row_reg == sweep_last_reg) begin
          sweep_reg <= 1'b0;
        end
        sweep_row_reg <= sweep_row_reg + 1'b1;
      end
    end
  end

  assign o_sweep_busy = sweep_reg;

  // -------------------------------------------------------------------------
  // Banks still holding queued increments
  // -------------------------------------------------------------------------
  wire [N_LOCAL-1:0] held0;
  wire [N_LOCAL-1:0] held1;

  assign held0 = (occ0_reg & ~bank0_reg) | (occ1_reg & ~bank1_reg);
  assign held1 = (occ0_reg & bank0_reg) | (occ1_reg & bank1_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      o_bank_busy <= 2'b00;
    end else begin
      o_bank_busy[0] <= (|held0) | (entry_valid_reg & ~entry_bank_reg) |
                        (addr_valid_reg & ~addr_bank_reg) | (wb_valid_reg & ~wb_bank_reg);
      o_bank_busy[1] <= (|held1) | (entry_valid_reg & entry_bank_reg) |
                        (addr_valid_reg & addr_bank_reg) | (wb_valid_reg & wb_bank_reg);
    end
  end

endmodule
