// =============================================================================
// ctc_l1buf.v : level-1 record ring with SECDED
// =============================================================================
`include "ctc_defs.vh"

module ctc_l1buf #(
    parameter N_BOARDS = 16
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   s_rec_valid,
    input  wire [                `CTC_XING_W-1:0] s_rec_xing,
    input  wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] s_rec,
    input  wire                                   s_rd_valid,
    output wire                                   s_rd_ready,
    input  wire [                `CTC_XING_W-1:0] s_rd_xing,
    output wire                                   m_rd_valid,
    output wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] m_rd_rec,
    output wire [            `CTC_REC_FLAG_W-1:0] m_rd_flags,
    input  wire                                   i_clear,
    input  wire                                   i_reg_rd,
    input  wire [                `CTC_REG_AW-1:0] i_reg_addr,
    output wire                                   o_reg_ack,
    output wire [                `CTC_REG_DW-1:0] o_reg_rdata
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam WORDS = `CTC_L1_WORDS(N_CH);
  localparam DATA_W = `CTC_ECC_DATA_W;
  localparam CODE_W = `CTC_ECC_CODE_W;
  localparam PADDED_W = WORDS * DATA_W;
  localparam STORED_W = WORDS * CODE_W;
  localparam TAG_W = `CTC_L1_TAG_W;
  localparam TAG_LSB = REC_W;
  localparam PAD_LSB = REC_W + TAG_W;
  localparam PAD_W = PADDED_W - PAD_LSB;
  localparam FLAG_W = `CTC_REC_FLAG_W;
  localparam DEPTH = `CTC_L1_DEPTH;
  localparam ADDR_W = `CTC_L1_ADDR_W;
  localparam XING_W = `CTC_XING_W;
  localparam FILL_W = ADDR_W + 1;
  localparam CNT_W = 16;
  localparam ERR_SUM_W = 4;
  localparam [FILL_W-1:0] FILL_FULL = DEPTH;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Write pipeline: capture, encode, store
  // ---------------------------------------------------------------------------
  reg                 capture_valid_reg;
  reg  [  XING_W-1:0] capture_xing_reg;
  reg  [   REC_W-1:0] capture_rec_reg;
  reg                 store_valid_reg;
  reg  [  XING_W-1:0] store_xing_reg;
  reg  [STORED_W-1:0] store_code_reg;
  wire [PADDED_W-1:0] capture_padded;
  wire [STORED_W-1:0] capture_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
      store_valid_reg   <= 1'b0;
    end else begin
      capture_valid_reg <= s_rec_valid;
      store_valid_reg   <= capture_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_rec_valid) begin
      capture_xing_reg <= s_rec_xing;
      capture_rec_reg  <= s_rec;
    end
    if (capture_valid_reg) begin
      store_xing_reg <= capture_xing_reg;
      store_code_reg <= capture_code;
    end
  end

  // Crossing tag above the record
  assign capture_padded = {{PAD_W{1'b0}}, capture_xing_reg[XING_W-1:ADDR_W], capture_rec_reg};

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_encode
      ctc_secded_enc u_enc (
          .i_data(capture_padded[word*DATA_W+:DATA_W]),
          .o_code(capture_code[word*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Records written since reset
  // ---------------------------------------------------------------------------
  // The ring holds the FILL records up to and including LAST. Anything else
  // reads as a no-data record, so no state depends on RAM written before reset.
  // Records arrive one per crossing in crossing order, so FILL is also the
  // span of crossings written.
  reg [XING_W-1:0] last_xing_reg;
  reg [FILL_W-1:0] fill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_xing_reg <= {XING_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
    end else if (store_valid_reg) begin
      last_xing_reg <= store_xing_reg;
      if (fill_reg != FILL_FULL) fill_reg <= fill_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration and RAM
  // ---------------------------------------------------------------------------
  // The write slot is known a cycle ahead, so reads are refused in it. The
  // RAM is idle in reset, also before the first clock has cleared the write
  // pipeline.
  wire                read_accept;
  wire                ram_en;
  wire [  ADDR_W-1:0] ram_addr;
  wire [STORED_W-1:0] ram_rdata;

  assign s_rd_ready  = rst_n & ~store_valid_reg;
  assign read_accept = s_rd_valid & s_rd_ready;
  assign ram_en      = rst_n & (store_valid_reg | read_accept);
  assign ram_addr    = store_valid_reg ? store_xing_reg[ADDR_W-1:0] : s_rd_xing[ADDR_W-1:0];

  ctc_ram_sp #(
      .WIDTH (STORED_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .i_en   (ram_en),
      .i_we   (store_valid_reg),
      .i_addr (ram_addr),
      .i_wdata(store_code_reg),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read pipeline: age, fetch, decode
  // ---------------------------------------------------------------------------
  reg                 age_valid_reg;
  reg  [  XING_W-1:0] age_reg;
  reg  [   TAG_W-1:0] age_tag_reg;
  reg                 fetch_valid_reg;
  reg                 fetch_nodata_reg;
  reg                 fetch_gone_reg;
  reg  [   TAG_W-1:0] fetch_tag_reg;
  reg  [STORED_W-1:0] fetch_code_reg;
  reg                 out_valid_reg;
  reg  [   REC_W-1:0] out_rec_reg;
  reg  [  FLAG_W-1:0] out_flags_reg;
  reg  [   WORDS-1:0] out_sbe_reg;
  reg  [   WORDS-1:0] out_dbe_reg;
  reg                 out_stale_reg;
  wire                age_in_ring;
  wire                age_gone;
  wire                any_dbe;
  wire                tag_differs;
  wire                nodata;
  wire [PADDED_W-1:0] fetch_data;
  wire [   WORDS-1:0] fetch_sbe;
  wire [   WORDS-1:0] fetch_dbe;
  wire [   WORDS-1:0] pad_flag;
  wire [   WORDS-1:0] word_sbe;
  wire [   WORDS-1:0] word_dbe;
  wire                fetch_empty;
  wire [  FLAG_W-1:0] fetch_flags;

  // Age of the crossing behind the newest one written
  always @(posedge clk) begin
    if (!rst_n) begin
      age_valid_reg   <= 1'b0;
      fetch_valid_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      age_valid_reg   <= read_accept;
      fetch_valid_reg <= age_valid_reg;
      out_valid_reg   <= fetch_valid_reg;
    end
  end

  // Outside the ring, a crossing behind the newest was overwritten once the
  // ring is full. One ahead of it, or any before the ring fills, was never
  // written since reset and is not counted stale.
  assign age_in_ring = (age_reg[XING_W-1:FILL_W] == {(XING_W - FILL_W) {1'b0}}) &&
      (age_reg[FILL_W-1:0] < fill_reg);
  assign age_gone = ~age_in_ring & ~age_reg[XING_W-1] & (fill_reg == FILL_FULL);

  always @(posedge clk) begin
    if (read_accept) begin
      age_reg     <= last_xing_reg - s_rd_xing;
      age_tag_reg <= s_rd_xing[XING_W-1:ADDR_W];
    end
    if (age_valid_reg) begin
      fetch_nodata_reg <= ~age_in_ring;
      fetch_gone_reg   <= age_gone;
      fetch_tag_reg    <= age_tag_reg;
      fetch_code_reg   <= ram_rdata;
    end
  end

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_decode
      ctc_secded_dec u_dec (
          .i_code(fetch_code_reg[word*CODE_W+:CODE_W]),
          .o_data(fetch_data[word*DATA_W+:DATA_W]),
          .o_sbe (fetch_sbe[word]),
          .o_dbe (fetch_dbe[word])
      );
    end
  endgenerate

  // The pad bits above the tag are stored as zeros. A corrected last word
  // with a pad bit set was miscorrected by three or more flips, so it is
  // reported as uncorrectable instead.
  assign pad_flag = {|fetch_data[PADDED_W-1:PAD_LSB], {(WORDS - 1) {1'b0}}};
  assign any_dbe = |(fetch_dbe | pad_flag);

  // An entry whose corrected tag is not the crossing read still holds another
  // crossing. An uncorrectable word wins, since its tag cannot be trusted.
  assign tag_differs = ~fetch_nodata_reg & ~any_dbe & (fetch_data[TAG_LSB+:TAG_W] != fetch_tag_reg);
  assign nodata = fetch_nodata_reg | tag_differs;

  assign word_sbe = fetch_sbe & ~pad_flag & {WORDS{~nodata}};
  assign word_dbe = (fetch_dbe | pad_flag) & {WORDS{~fetch_nodata_reg}};

  // A record with an uncorrectable word leaves empty, like a no-data record,
  // so that nothing downstream counts hits from a corrupted map.
  assign fetch_empty = nodata | any_dbe;

  assign fetch_flags[`CTC_REC_FLAG_NODATA] = nodata;
  assign fetch_flags[`CTC_REC_FLAG_SBE] = |word_sbe;
  assign fetch_flags[`CTC_REC_FLAG_DBE] = |word_dbe;

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      out_rec_reg   <= fetch_data[REC_W-1:0] & {REC_W{~fetch_empty}};
      out_sbe_reg   <= word_sbe;
      out_dbe_reg   <= word_dbe;
      out_flags_reg <= fetch_flags;
      out_stale_reg <= fetch_gone_reg | tag_differs;
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign m_rd_valid = out_valid_reg & rst_n;
  assign m_rd_rec   = out_rec_reg;
  assign m_rd_flags = out_flags_reg;

  // ---------------------------------------------------------------------------
  // Error counters
  // ---------------------------------------------------------------------------
  reg                     tally_valid_reg;
  reg     [ERR_SUM_W-1:0] tally_sbe_reg;
  reg     [ERR_SUM_W-1:0] tally_dbe_reg;
  reg                     tally_stale_reg;
  reg     [    CNT_W-1:0] sbe_count_reg;
  reg     [    CNT_W-1:0] dbe_count_reg;
  reg     [    CNT_W-1:0] stale_count_reg;
  reg     [ERR_SUM_W-1:0] sbe_words;
  reg     [ERR_SUM_W-1:0] dbe_words;
  wire    [      CNT_W:0] sbe_sum;
  wire    [      CNT_W:0] dbe_sum;

  integer                 index;
  always @(*) begin
    sbe_words = {ERR_SUM_W{1'b0}};
    dbe_words = {ERR_SUM_W{1'b0}};
    for (index = 0; index < WORDS; index = index + 1) begin
      sbe_words = sbe_words + {{(ERR_SUM_W - 1) {1'b0}}, out_sbe_reg[index]};
      dbe_words = dbe_words + {{(ERR_SUM_W - 1) {1'b0}}, out_dbe_reg[index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tally_valid_reg <= 1'b0;
      tally_sbe_reg   <= {ERR_SUM_W{1'b0}};
      tally_dbe_reg   <= {ERR_SUM_W{1'b0}};
      tally_stale_reg <= 1'b0;
    end else begin
      tally_valid_reg <= out_valid_reg;
      tally_sbe_reg   <= out_valid_reg ? sbe_words : {ERR_SUM_W{1'b0}};
      tally_dbe_reg   <= out_valid_reg ? dbe_words : {ERR_SUM_W{1'b0}};
      tally_stale_reg <= out_valid_reg & out_stale_reg;
    end
  end

  assign sbe_sum = {1'b0, sbe_count_reg} + {{(CNT_W + 1 - ERR_SUM_W) {1'b0}}, tally_sbe_reg};
  assign dbe_sum = {1'b0, dbe_count_reg} + {{(CNT_W + 1 - ERR_SUM_W) {1'b0}}, tally_dbe_reg};

  always @(posedge clk) begin
    if (!rst_n || i_clear) begin
      sbe_count_reg   <= {CNT_W{1'b0}};
      dbe_count_reg   <= {CNT_W{1'b0}};
      stale_count_reg <= {CNT_W{1'b0}};
    end else if (tally_valid_reg) begin
      sbe_count_reg <= sbe_sum[CNT_W] ? CNT_MAX : sbe_sum[CNT_W-1:0];
      dbe_count_reg <= dbe_sum[CNT_W] ? CNT_MAX : dbe_sum[CNT_W-1:0];
      if (tally_stale_reg && stale_count_reg != CNT_MAX) begin
        stale_count_reg <= stale_count_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status registers
  // ---------------------------------------------------------------------------
  reg                    reg_ack_reg;
  reg  [`CTC_REG_DW-1:0] reg_rdata_reg;
  wire                   hit_sbe;
  wire                   hit_dbe;
  wire                   hit_stale;

  assign hit_sbe   = i_reg_rd && (i_reg_addr == `CTC_A_L1_SBE_CNT);
  assign hit_dbe   = i_reg_rd && (i_reg_addr == `CTC_A_L1_DBE_CNT);
  assign hit_stale = i_reg_rd && (i_reg_addr == `CTC_A_L1_STALE_CNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= hit_sbe | hit_dbe | hit_stale;
      reg_rdata_reg <= ({`CTC_REG_DW{hit_sbe}} & sbe_count_reg) |
          ({`CTC_REG_DW{hit_dbe}} & dbe_count_reg) |
          ({`CTC_REG_DW{hit_stale}} & stale_count_reg);
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;


endmodule
