// ===========================================================================
// ctc_cfg_scrub.v : count of registers repaired by the scrub
// ===========================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_cfg_scrub #(
    parameter N_BOARDS = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [`CTC_CFG_W(N_BOARDS)-1:0] i_differ,
    input  wire [            N_BOARDS-1:0] i_mask_repair,
    input  wire                            i_clear,
    output wire [                    15:0] o_scrub_cnt
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  // The static registers, then one AUTO_MASK register per board
  localparam N_COUNTED = N_REGS + N_BOARDS;
  localparam GROUP = 16;
  localparam N_GROUPS = (N_COUNTED + GROUP - 1) / GROUP;
  localparam PADDED = N_GROUPS * GROUP;
  localparam TOTAL_W = $clog2(PADDED + 1);

  // -------------------------------------------------------------------------
  // Repaired registers
  // -------------------------------------------------------------------------
  wire [16*N_REGS-1:0] differ_words;
  wire [   PADDED-1:0] repaired;
  reg  [   PADDED-1:0] repaired_reg;

  ctc_cfg_view #(
      .N_BOARDS(N_BOARDS)
  ) u_differ_view (
      .i_cfg  (i_differ),
      .o_words(differ_words)
  );

  genvar index;
  generate
    for (index = 0; index < PADDED; index = index + 1) begin : g_repaired
      if (index < N_REGS) begin : g_reg
        assign repaired[index] = |differ_words[16*index+:16];
      end else if (index < N_COUNTED) begin : g_mask
        assign repaired[index] = i_mask_repair[index-N_REGS];
      end else begin : g_pad
        assign repaired[index] = 1'b0;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      repaired_reg <= {PADDED{1'b0}};
    end else begin
      repaired_reg <= repaired;
    end
  end

  // -------------------------------------------------------------------------
  // Population count
  // -------------------------------------------------------------------------
  // Per group of 16 registers, then across the groups
  reg [5*N_GROUPS-1:0] group_count_reg;
  reg [5*N_GROUPS-1:0] group_count_next;
  reg [   TOTAL_W-1:0] total_reg;
  reg [   TOTAL_W-1:0] total_next;

  integer group;
  integer bit_index;
  integer sum_group;

  always @* begin
    total_next = {TOTAL_W{1'b0}};
    for (sum_group = 0; sum_group < N_GROUPS; sum_group = sum_group + 1) begin
      total_next = total_next + {{(TOTAL_W - 5) {1'b0}}, group_count_reg[5*sum_group+:5]};
    end
  end

  always @* begin
    for (group = 0; group < N_GROUPS; group = group + 1) begin
      group_count_next[5*group+:5] = 5'd0;
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        group_count_next[5*group+:5] = group_count_next[5*group+:5] +
            {4'd0, repaired_reg[GROUP*group+bit_index]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_count_reg <= {5 * N_GROUPS{1'b0}};
      total_reg       <= {TOTAL_W{1'b0}};
    end else begin
      group_count_reg <= group_count_next;
      total_reg       <= total_next;
    end
  end

  // -------------------------------------------------------------------------
  // Counter
  // -------------------------------------------------------------------------
  reg  [15:0] scrub_cnt_reg;
  wire [16:0] scrub_sum;

  assign scrub_sum = {1'b0, scrub_cnt_reg} + {{(17 - TOTAL_W) {1'b0}}, total_reg};

  always @(posedge clk) begin
    if (!rst_n || i_clear) begin
      scrub_cnt_reg <= 16'd0;
    end else begin
      scrub_cnt_reg <= scrub_sum[16] ? 16'hFFFF : scrub_sum[15:0];
    end
  end

  assign o_scrub_cnt = scrub_cnt_reg;

endmodule
