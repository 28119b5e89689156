// ===========================================================================
// ctc_deskew_drop.v : dropped hit counters and crossing overflow flags
// ===========================================================================
`include "ctc_defs.vh"

module ctc_deskew_drop #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Drops of the queue stage
    input wire [  16*N_BOARDS-1:0] i_drop,
    input wire [5*16*N_BOARDS-1:0] i_drop_tag,

    // Overflow flag of a closing crossing, read and cleared
    input  wire                  i_ovf_read,
    input  wire [`CTC_TAG_W-1:0] i_ovf_tag,
    output wire                  o_ovf,

    // Register read bus
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output reg                    o_reg_ack,
    output reg  [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam CH_PER_BOARD = `CTC_CH_PER_BOARD;
  localparam TAG_W = `CTC_TAG_W;
  localparam TAGS = 1 << TAG_W;
  localparam DROP_CNT_W = 5;
  localparam CNT_W = `CTC_REG_DW;

  // -------------------------------------------------------------------------
  // Per board: dropped tags and drops
  // -------------------------------------------------------------------------
  reg     [        TAGS-1:0] board_tags    [0:N_BOARDS-1];
  reg     [        TAGS-1:0] board_tags_reg[0:N_BOARDS-1];
  reg     [CH_PER_BOARD-1:0] board_drop_reg[0:N_BOARDS-1];
  integer                    board;
  integer                    channel;
  integer                    tag;

  always @* begin
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      board_tags[board] = {TAGS{1'b0}};
      for (
          channel = board * CH_PER_BOARD;
          channel < (board + 1) * CH_PER_BOARD;
          channel = channel + 1
      ) begin
        for (tag = 0; tag < TAGS; tag = tag + 1) begin
          if (i_drop[channel] && i_drop_tag[TAG_W*channel+:TAG_W] == tag[TAG_W-1:0]) begin
            board_tags[board][tag] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        board_tags_reg[board] <= {TAGS{1'b0}};
        board_drop_reg[board] <= {CH_PER_BOARD{1'b0}};
      end
    end else begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        board_tags_reg[board] <= board_tags[board];
        board_drop_reg[board] <= i_drop[board*CH_PER_BOARD+:CH_PER_BOARD];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Overflow flags by crossing tag
  // -------------------------------------------------------------------------
  reg [TAGS-1:0] ovf_reg;
  reg [TAGS-1:0] dropped_tags;

  always @* begin
    dropped_tags = {TAGS{1'b0}};
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      dropped_tags = dropped_tags | board_tags_reg[board];
    end
  end

  assign o_ovf = ovf_reg[i_ovf_tag];

  always @(posedge clk) begin
    if (!rst_n) begin
      ovf_reg <= {TAGS{1'b0}};
    end else begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (dropped_tags[tag]) ovf_reg[tag] <= 1'b1;
        else if (i_ovf_read && i_ovf_tag == tag[TAG_W-1:0]) ovf_reg[tag] <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // DROP_CNT per board
  // -------------------------------------------------------------------------
  reg [DROP_CNT_W-1:0] drops    [0:N_BOARDS-1];
  reg [DROP_CNT_W-1:0] drops_reg[0:N_BOARDS-1];
  reg [       CNT_W:0] count_sum[0:N_BOARDS-1];
  reg [     CNT_W-1:0] count_reg[0:N_BOARDS-1];

  always @* begin
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      drops[board] = {DROP_CNT_W{1'b0}};
      for (channel = 0; channel < CH_PER_BOARD; channel = channel + 1) begin
        drops[board] = drops[board] + {{(DROP_CNT_W - 1) {1'b0}}, board_drop_reg[board][channel]};
      end
      count_sum[board] = {1'b0, count_reg[board]} +
                         {{(CNT_W + 1 - DROP_CNT_W) {1'b0}}, drops_reg[board]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        drops_reg[board] <= {DROP_CNT_W{1'b0}};
      end
    end else begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        drops_reg[board] <= drops[board];
      end
    end
  end

  // Counters saturate, and a clear discards the drops counted in its cycle
  always @(posedge clk) begin
    if (!rst_n || i_clear) begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        count_reg[board] <= {CNT_W{1'b0}};
      end
    end else begin
      for (board = 0; board < N_BOARDS; board = board + 1) begin
        count_reg[board] <= count_sum[board][CNT_W] ? {CNT_W{1'b1}} : count_sum[board][CNT_W-1:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Register read
  // -------------------------------------------------------------------------
  reg [`CTC_REG_DW-1:0] read_data;
  reg                   own_addr;

  always @* begin
    read_data = {`CTC_REG_DW{1'b0}};
    own_addr  = 1'b0;
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      if (i_reg_addr == `CTC_A_DROP_CNT + board[`CTC_REG_AW-1:0]) begin
        read_data = count_reg[board];
        own_addr  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      o_reg_ack   <= 1'b0;
      o_reg_rdata <= {`CTC_REG_DW{1'b0}};
    end else begin
      o_reg_ack   <= i_reg_rd && own_addr;
      o_reg_rdata <= (i_reg_rd && own_addr) ? read_data : {`CTC_REG_DW{1'b0}};
    end
  end

endmodule
