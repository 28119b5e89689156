// ===========================================================================
// ctc_noise_decide.v : mask decision walk and hand-over
// ===========================================================================
`include "ctc_defs.vh"

module ctc_noise_decide #(
    parameter N_CH = 256
) (
    input wire clk,
    input wire rst_n,

    // Interval end, in (E, 0) + 2
    input wire                          i_start,
    input wire [`CTC_NOISE_LIMIT_W-1:0] i_limit,

    // Channel state, i_over in (E, 0) + 3
    input wire [N_CH-1:0] i_over,
    input wire [N_CH-1:0] i_auto_mask,

    // Hand-over
    output wire            o_pending,
    output wire            o_waiting,
    output wire            o_mask_ready,
    output wire [N_CH-1:0] o_mask_new,
    input  wire            i_mask_take,

    // Results
    output wire                          o_publish,
    output wire [              N_CH-1:0] o_flag_bits,
    output wire [`CTC_NOISE_LIMIT_W-1:0] o_flag_count,
    output wire                          o_taken,
    output wire [`CTC_NOISE_LIMIT_W-1:0] o_new_count
);

  localparam LIMIT_W = `CTC_NOISE_LIMIT_W;
  localparam WORDS = N_CH / 16;
  localparam AGE_W = 11;
  localparam SUM_W = LIMIT_W + 1;

  // Steps counted in cycles from (E, 0)
  localparam [AGE_W-1:0] AGE_START = 11'd3;
  localparam [AGE_W-1:0] AGE_MASK = 11'd4;
  localparam [AGE_W-1:0] AGE_ROOM = 11'd6;
  localparam [AGE_W-1:0] AGE_WALK = 11'd7;
  localparam [AGE_W-1:0] AGE_WALK_END = AGE_WALK + N_CH[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_PUBLISH = `CTC_NOISE_DECIDE - 1;
  localparam [AGE_W-1:0] AGE_READY = `CTC_NOISE_DECIDE;

  // -------------------------------------------------------------------------
  // Decision age
  // -------------------------------------------------------------------------
  reg              pending_reg;
  reg  [AGE_W-1:0] age_reg;
  reg              waiting_reg;
  reg              ready_reg;
  wire             take;

  assign take = ready_reg & i_mask_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      age_reg     <= {AGE_W{1'b0}};
      waiting_reg <= 1'b0;
      ready_reg   <= 1'b0;
    end else if (i_start) begin
      pending_reg <= 1'b1;
      age_reg     <= AGE_START;
      waiting_reg <= 1'b0;
      ready_reg   <= 1'b0;
    end else if (take) begin
      pending_reg <= 1'b0;
      waiting_reg <= 1'b0;
      ready_reg   <= 1'b0;
    end else if (pending_reg) begin
      if (age_reg != AGE_READY) age_reg <= age_reg + 1'b1;
      if (age_reg == AGE_PUBLISH) waiting_reg <= 1'b1;
      if (age_reg == AGE_READY) ready_reg <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Masked bits at (E, 0) + 4
  // -------------------------------------------------------------------------
  // The count is summed over two cycles, word by word and then whole, and
  // read at (E, 0) + 6.
  reg  [5*WORDS-1:0] word_set_reg;
  reg  [  SUM_W-1:0] used_reg;
  reg  [LIMIT_W-1:0] limit_reg;
  reg  [  SUM_W-1:0] used_sum;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      reg [4:0] word_count;

      integer bit_index;
      always @(*) begin
        word_count = 5'd0;
        for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
          word_count = word_count + {4'd0, i_auto_mask[16*word+bit_index]};
        end
      end

      always @(posedge clk) begin
        word_set_reg[5*word+:5] <= word_count;
      end
    end
  endgenerate

  integer word_index;
  always @(*) begin
    used_sum = {SUM_W{1'b0}};
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
      used_sum = used_sum + {{(SUM_W - 5) {1'b0}}, word_set_reg[5*word_index+:5]};
    end
  end

  always @(posedge clk) begin
    if (i_start) begin
      limit_reg <= i_limit;
    end
    used_reg <= used_sum;
  end

  // -------------------------------------------------------------------------
  // Walk in ascending channel order
  // -------------------------------------------------------------------------
  // Candidates and new bits rotate one channel per cycle, so after N_CH
  // steps both are back in channel order.
  reg  [   N_CH-1:0] cand_reg;
  reg  [   N_CH-1:0] new_reg;
  reg  [LIMIT_W-1:0] room_reg;
  reg  [LIMIT_W-1:0] new_count_reg;
  reg  [LIMIT_W-1:0] flag_count_reg;
  wire               walking;
  wire               give;

  assign walking = pending_reg && (age_reg >= AGE_WALK) && (age_reg < AGE_WALK_END);
  assign give    = cand_reg[0] && (room_reg != {LIMIT_W{1'b0}});

  always @(posedge clk) begin
    if (pending_reg && age_reg == AGE_START) begin
      cand_reg <= i_over;
    end else if (pending_reg && age_reg == AGE_MASK) begin
      cand_reg <= cand_reg & ~i_auto_mask;
    end else if (walking) begin
      cand_reg <= {cand_reg[0], cand_reg[N_CH-1:1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      new_reg        <= {N_CH{1'b0}};
      room_reg       <= {LIMIT_W{1'b0}};
      new_count_reg  <= {LIMIT_W{1'b0}};
      flag_count_reg <= {LIMIT_W{1'b0}};
    end else if (pending_reg && age_reg == AGE_ROOM) begin
      room_reg       <= ({1'b0, limit_reg} > used_reg) ? limit_reg - used_reg[LIMIT_W-1:0] :
                                                         {LIMIT_W{1'b0}};
      new_count_reg  <= {LIMIT_W{1'b0}};
      flag_count_reg <= {LIMIT_W{1'b0}};
    end else if (walking) begin
      new_reg        <= {give, new_reg[N_CH-1:1]};
      room_reg       <= room_reg - {{(LIMIT_W - 1) {1'b0}}, give};
      new_count_reg  <= new_count_reg + {{(LIMIT_W - 1) {1'b0}}, give};
      flag_count_reg <= flag_count_reg + {{(LIMIT_W - 1) {1'b0}}, cand_reg[0] & ~give};
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign o_pending    = pending_reg;
  assign o_waiting    = waiting_reg;
  assign o_mask_ready = ready_reg;
  assign o_mask_new   = new_reg;
  assign o_publish    = pending_reg && age_reg == AGE_PUBLISH;
  assign o_flag_bits  = cand_reg & ~new_reg;
  assign o_flag_count = flag_count_reg;
  assign o_taken      = take;
  assign o_new_count  = new_count_reg;

endmodule
