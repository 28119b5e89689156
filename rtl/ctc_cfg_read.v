// ===========================================================================
// ctc_cfg_read.v : register reads and the read bus master
// ===========================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_cfg_read #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Requests from the I2C target
    input  wire        s_rd_valid,
    input  wire [15:0] s_rd_addr,
    output wire        m_rd_valid,
    output wire [15:0] m_rd_data,

    // Local registers
    input wire [16*`CTC_CFG_REGS(N_BOARDS)-1:0] i_shadow_words,
    input wire [16*`CTC_CFG_REGS(N_BOARDS)-1:0] i_active_words,
    input wire [                     16*16-1:0] i_status_words,
    input wire [                      16*8-1:0] i_drift_words,
    input wire [            16*16*N_BOARDS-1:0] i_net_words,
    input wire [               16*N_BOARDS-1:0] i_auto_mask,

    // Read bus to the other units
    output wire        m_reg_rd,
    output wire [15:0] m_reg_addr,
    input  wire        s_reg_ack,
    input  wire [15:0] s_reg_rdata
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  localparam GROUP = 16;
  localparam N_GROUPS = (N_REGS + GROUP - 1) / GROUP;
  localparam TIMEOUT = `CTC_REG_TIMEOUT;
  localparam WAIT_W = $clog2(TIMEOUT);

  localparam [15:0] A_TP_DELAY = `CTC_A_TP_DELAY;
  localparam [15:0] A_CH_CFG = `CTC_A_CH_CFG;
  localparam [15:0] A_FIRST_REMOTE = `CTC_A_TIMING_STATUS;
  localparam [15:0] A_DRIFT_STATUS = `CTC_A_DRIFT_STATUS;
  localparam [15:0] A_DRIFT_NET = `CTC_A_DRIFT_NET;
  localparam [15:0] A_NOISE_FIRST = `CTC_A_NOISE_FIRST;
  localparam [15:0] A_AUTO_MASK = `CTC_A_AUTO_MASK;
  localparam [8:0] NOISE_BASE = R_NOISE_FIRST[8:0];
  localparam [4:0] BOARD_COUNT = N_BOARDS[4:0];
  localparam [8:0] CHANNEL_COUNT = N_CH[8:0];
  localparam [8:0] TP_DELAY_BASE = R_TP_DELAY[8:0];
  localparam [8:0] CH_CFG_BASE = R_CH_CFG[8:0];
  localparam [WAIT_W-1:0] WAIT_LAST = TIMEOUT[WAIT_W-1:0] - 1'b1;

  // -------------------------------------------------------------------------
  // Request
  // -------------------------------------------------------------------------
  // Addresses from 0x0200 to 0x7FFF belong to the other units, but for the
  // drift status, the move counters, DRIFT_NET and AUTO_MASK
  wire remote;
  wire drift_local;
  wire mask_local;

  assign drift_local = (s_rd_addr == A_DRIFT_STATUS) ||
                       ((s_rd_addr >= `CTC_A_MOVE_APPL_CNT) && (s_rd_addr <= `CTC_A_MOVE_DROP_CNT)) ||
                       (s_rd_addr[15:8] == A_DRIFT_NET[15:8]);
  assign mask_local = s_rd_addr[15:4] == A_AUTO_MASK[15:4];
  assign remote = !s_rd_addr[15] && (s_rd_addr >= A_FIRST_REMOTE) && !drift_local && !mask_local;

  reg        local_reg;
  reg [15:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_reg <= 1'b0;
      addr_reg  <= 16'd0;
    end else begin
      local_reg <= s_rd_valid && !remote;
      if (s_rd_valid) begin
        addr_reg <= s_rd_addr;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Local decode
  // -------------------------------------------------------------------------
  wire [14:0] offset;
  wire        active;
  wire        is_status;
  wire        is_global;
  wire        is_noise;
  wire        is_tp_delay;
  wire        is_ch_cfg;
  wire        is_drift;
  wire        is_net;
  wire        is_mask;
  wire [ 8:0] index;

  assign active = addr_reg[15];
  assign offset = addr_reg[14:0];
  assign is_status = !active && (offset[14:4] == 11'd0);
  assign is_global = ({1'b0, offset} >= `CTC_A_PHASE) && ({1'b0, offset} <= `CTC_A_GLOBAL_LAST);
  assign is_noise = ({1'b0, offset} >= `CTC_A_NOISE_FIRST) && ({1'b0, offset} <= `CTC_A_NOISE_LIMIT);
  assign is_drift = !active && (offset[14:3] == A_DRIFT_STATUS[14:3]);
  assign is_net = !active && (offset[14:8] == A_DRIFT_NET[14:8]);
  assign is_mask = !active && (offset[14:4] == A_AUTO_MASK[14:4]) && ({1'b0, offset[3:0]} < BOARD_COUNT);
  assign is_tp_delay = (offset[14:4] == A_TP_DELAY[14:4]) && ({1'b0, offset[3:0]} < BOARD_COUNT);
  assign is_ch_cfg = (offset[14:8] == A_CH_CFG[14:8]) && ({1'b0, offset[7:0]} < CHANNEL_COUNT);
  assign index       = is_ch_cfg   ? CH_CFG_BASE + {1'b0, offset[7:0]} :
                       is_tp_delay ? TP_DELAY_BASE + {5'd0, offset[3:0]} :
                       is_noise    ? NOISE_BASE + {3'd0, offset[5:0] - A_NOISE_FIRST[5:0]} :
                                     {4'd0, offset[4:0] - 5'h10};

  // -------------------------------------------------------------------------
  // Local read pipeline
  // -------------------------------------------------------------------------
  // Stage one picks a word inside each group of 16 registers, stage two
  // picks the group.
  reg  [      16*N_GROUPS-1:0] group_word_reg;
  reg  [                  4:0] group_reg;
  reg                          mapped_reg;
  reg                          status_reg;
  reg  [                 15:0] status_word_reg;
  reg                          drift_reg;
  reg  [                 15:0] drift_word_reg;
  reg                          net_reg;
  reg                          mask_reg;
  reg  [                 15:0] mask_word_reg;
  wire [            16*16-1:0] mask_words;
  reg  [                  3:0] net_group_reg;
  reg  [      16*N_BOARDS-1:0] net_word_reg;
  wire [  16*(N_BOARDS+1)-1:0] net_chain;
  reg                          stage_reg;
  reg                          local_done_reg;
  reg  [                 15:0] local_data_reg;

  wire [         N_GROUPS-1:0] group_hit;
  wire [  16*(N_GROUPS+1)-1:0] pick_chain;
  wire [                 15:0] group_pick;
  wire [        16*N_REGS-1:0] words;
  wire [16*N_GROUPS*GROUP-1:0] padded_words;

  assign words = active ? i_active_words : i_shadow_words;
  assign padded_words = {{(16 * (N_GROUPS * GROUP - N_REGS)) {1'b0}}, words};

  genvar group;
  generate
    for (group = 0; group < N_GROUPS; group = group + 1) begin : g_group
      localparam [4:0] GROUP_ID = group;

      wire [16*GROUP-1:0] group_words;

      assign group_words = padded_words[16*GROUP*group+:16*GROUP];
      assign group_hit[group] = group_reg == GROUP_ID;

      always @(posedge clk) begin
        group_word_reg[16*group+:16] <= group_words[{index[3:0], 4'd0}+:16];
      end
    end

    for (group = 0; group < N_GROUPS; group = group + 1) begin : g_pick
      assign pick_chain[16*(group+1)+:16] = pick_chain[16*group+:16] |
          ({16{group_hit[group]}} & group_word_reg[16*group+:16]);
    end
  endgenerate

  assign pick_chain[15:0] = 16'd0;
  assign group_pick = pick_chain[16*N_GROUPS+:16];

  // DRIFT_NET in the same two steps, one group per board
  genvar board;
  generate
    for (board = 0; board < N_BOARDS; board = board + 1) begin : g_net
      localparam [3:0] BOARD_ID = board;

      wire [16*16-1:0] board_words;

      assign board_words = i_net_words[16*16*board+:16*16];

      always @(posedge clk) begin
        net_word_reg[16*board+:16] <= board_words[{offset[3:0], 4'd0}+:16];
      end

      assign net_chain[16*(board+1)+:16] = net_chain[16*board+:16] |
          ({16{net_group_reg == BOARD_ID}} & net_word_reg[16*board+:16]);
    end
  endgenerate

  assign net_chain[15:0] = 16'd0;

  // AUTO_MASK words, the reserved ones of absent boards reading 0
  generate
    if (N_BOARDS < 16) begin : g_mask_pad
      assign mask_words = {{(16 * (16 - N_BOARDS)) {1'b0}}, i_auto_mask};
    end else begin : g_mask_full
      assign mask_words = i_auto_mask[16*16-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    group_reg       <= index[8:4];
    mapped_reg      <= is_global || is_noise || is_tp_delay || is_ch_cfg;
    status_reg      <= is_status;
    status_word_reg <= i_status_words[{offset[3:0], 4'd0}+:16];
    drift_reg       <= is_drift;
    drift_word_reg  <= i_drift_words[{offset[2:0], 4'd0}+:16];
    net_reg         <= is_net;
    net_group_reg   <= offset[7:4];
    mask_reg        <= is_mask;
    mask_word_reg   <= mask_words[{offset[3:0], 4'd0}+:16];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg      <= 1'b0;
      local_done_reg <= 1'b0;
      local_data_reg <= 16'd0;
    end else begin
      stage_reg      <= local_reg;
      local_done_reg <= stage_reg;
      if (stage_reg) begin
        local_data_reg <= status_reg ? status_word_reg :
                          drift_reg  ? drift_word_reg :
                          net_reg    ? net_chain[16*N_BOARDS+:16] :
                          mask_reg   ? mask_word_reg :
                          mapped_reg ? group_pick : 16'd0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Read bus master
  // -------------------------------------------------------------------------
  reg              bus_rd_reg;
  reg [      15:0] bus_addr_reg;
  reg              bus_wait_reg;
  reg [WAIT_W-1:0] bus_count_reg;
  reg              bus_done_reg;
  reg [      15:0] bus_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_rd_reg    <= 1'b0;
      bus_addr_reg  <= 16'd0;
      bus_wait_reg  <= 1'b0;
      bus_count_reg <= {WAIT_W{1'b0}};
      bus_done_reg  <= 1'b0;
      bus_data_reg  <= 16'd0;
    end else begin
      bus_rd_reg   <= s_rd_valid && remote;
      bus_done_reg <= 1'b0;
      if (s_rd_valid && remote) begin
        bus_addr_reg <= s_rd_addr;
      end
      if (bus_rd_reg) begin
        bus_wait_reg  <= 1'b1;
        bus_count_reg <= {WAIT_W{1'b0}};
      end else if (bus_wait_reg) begin
        bus_count_reg <= bus_count_reg + 1'b1;
        if (s_reg_ack) begin
          bus_wait_reg <= 1'b0;
          bus_done_reg <= 1'b1;
          bus_data_reg <= s_reg_rdata;
        end else if (bus_count_reg == WAIT_LAST - 1'b1) begin
          bus_wait_reg <= 1'b0;
          bus_done_reg <= 1'b1;
          bus_data_reg <= 16'd0;
        end
      end
    end
  end

  assign m_reg_rd   = bus_rd_reg;
  assign m_reg_addr = bus_addr_reg;

  // -------------------------------------------------------------------------
  // Response
  // -------------------------------------------------------------------------
  assign m_rd_valid = local_done_reg || bus_done_reg;
  assign m_rd_data  = bus_done_reg ? bus_data_reg : local_data_reg;

endmodule
