// ===========================================================================
// ctc_cfg_regs.v : shadow registers, write ordering and commands
// ===========================================================================
`include "ctc_defs.vh"
`include "ctc_cfg_map.vh"

module ctc_cfg_regs #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Write sources
    input wire        s_i2c_valid,
    input wire [15:0] s_i2c_addr,
    input wire [15:0] s_i2c_data,
    input wire        s_fc_valid,
    input wire [15:0] s_fc_addr,
    input wire [15:0] s_fc_data,

    // Commit window
    input wire i_hold,
    input wire i_deskew_load,

    // Drift moves, ahead of this cycle's writes
    input  wire [   16*N_BOARDS-1:0] i_move_write,
    input  wire [16*16*N_BOARDS-1:0] i_move_words,
    input  wire [   16*N_BOARDS-1:0] i_move_parity,
    output wire [   16*N_BOARDS-1:0] o_written,

    // Shadow contents
    output wire [      `CTC_CFG_W(N_BOARDS)-1:0] o_shadow,
    output wire [16*`CTC_CFG_REGS(N_BOARDS)-1:0] o_shadow_words,
    output wire [   `CTC_CFG_REGS(N_BOARDS)-1:0] o_parity_err,

    // Commands
    output wire o_commit,
    output wire o_swap,
    output wire o_release,
    output wire o_clear,
    output wire o_noise_release,

    // AUTO_MASK clear requests
    output wire        o_clr_valid,
    output wire [ 3:0] o_clr_word,
    output wire [15:0] o_clr_data,

    // Status
    output wire        o_range_err,
    output wire [15:0] o_range_err_cnt
);

  localparam N_CH = 16 * N_BOARDS;
  `include "ctc_cfg_fields.vh"

  localparam [15:0] A_TP_DELAY = `CTC_A_TP_DELAY;
  localparam [15:0] A_CH_CFG = `CTC_A_CH_CFG;
  localparam [15:0] A_AUTO_MASK = `CTC_A_AUTO_MASK;
  localparam [4:0] BOARD_COUNT = N_BOARDS[4:0];
  localparam [8:0] CHANNEL_COUNT = N_CH[8:0];

  // -------------------------------------------------------------------------
  // Static address test
  // -------------------------------------------------------------------------
  function automatic is_static;
    input [15:0] addr;
    begin
      is_static = ((addr >= `CTC_A_PHASE) && (addr <= `CTC_A_GLOBAL_LAST)) ||
                  ((addr >= `CTC_A_NOISE_FIRST) && (addr <= `CTC_A_NOISE_LIMIT)) ||
                  ((addr[15:4] == A_TP_DELAY[15:4]) && ({1'b0, addr[3:0]} < BOARD_COUNT)) ||
                  ((addr[15:8] == A_CH_CFG[15:8]) && ({1'b0, addr[7:0]} < CHANNEL_COUNT));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Held writes
  // -------------------------------------------------------------------------
  // Shadow writes that arrive while the commit is switching are parked, one
  // per source, and applied in arrival order once the window closes.
  reg         i2c_held_reg;
  reg  [15:0] i2c_held_addr_reg;
  reg  [15:0] i2c_held_data_reg;
  reg         fc_held_reg;
  reg  [15:0] fc_held_addr_reg;
  reg  [15:0] fc_held_data_reg;
  reg         i2c_older_reg;

  wire        i2c_drain;
  wire        fc_drain;
  wire        i2c_park;
  wire        fc_park;
  wire        i2c_go;
  wire        fc_go;
  wire [15:0] i2c_addr;
  wire [15:0] i2c_data;
  wire [15:0] fc_addr;
  wire [15:0] fc_data;

  assign i2c_drain = i2c_held_reg && !i_hold;
  assign fc_drain  = fc_held_reg && !i_hold;

  // A write that meets a draining entry of its own source queues behind it
  assign i2c_park  = s_i2c_valid && ((i_hold && is_static(s_i2c_addr)) || i2c_drain);
  assign fc_park   = s_fc_valid && ((i_hold && is_static(s_fc_addr)) || fc_drain);

  assign i2c_go    = i2c_drain || (s_i2c_valid && !i2c_park);
  assign fc_go     = fc_drain || (s_fc_valid && !fc_park);
  assign i2c_addr  = i2c_drain ? i2c_held_addr_reg : s_i2c_addr;
  assign i2c_data  = i2c_drain ? i2c_held_data_reg : s_i2c_data;
  assign fc_addr   = fc_drain ? fc_held_addr_reg : s_fc_addr;
  assign fc_data   = fc_drain ? fc_held_data_reg : s_fc_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2c_held_reg  <= 1'b0;
      fc_held_reg   <= 1'b0;
      i2c_older_reg <= 1'b1;
    end else begin
      if (i2c_park && (!i2c_held_reg || i2c_drain)) begin
        i2c_held_reg <= 1'b1;
      end else if (i2c_drain) begin
        i2c_held_reg <= 1'b0;
      end
      if (fc_park && (!fc_held_reg || fc_drain)) begin
        fc_held_reg <= 1'b1;
      end else if (fc_drain) begin
        fc_held_reg <= 1'b0;
      end
      if (i2c_park && !fc_park) begin
        i2c_older_reg <= !(fc_held_reg && !fc_drain);
      end else if (fc_park) begin
        i2c_older_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (i2c_park && (!i2c_held_reg || i2c_drain)) begin
      i2c_held_addr_reg <= s_i2c_addr;
      i2c_held_data_reg <= s_i2c_data;
    end
    if (fc_park && (!fc_held_reg || fc_drain)) begin
      fc_held_addr_reg <= s_fc_addr;
      fc_held_data_reg <= s_fc_data;
    end
  end

  // -------------------------------------------------------------------------
  // Write order
  // -------------------------------------------------------------------------
  // I2C goes first unless only the fast-command write was parked, or both
  // were and the fast-command one is older. Commands and mask clears take
  // this order.
  wire        fc_first;
  wire        first_valid;
  wire [15:0] first_addr;
  wire [15:0] first_data;
  wire        second_valid;
  wire [15:0] second_addr;
  wire [15:0] second_data;

  assign fc_first     = fc_drain && (!i2c_drain || !i2c_older_reg);
  assign first_valid  = fc_first ? fc_go : i2c_go;
  assign first_addr   = fc_first ? fc_addr : i2c_addr;
  assign first_data   = fc_first ? fc_data : i2c_data;
  assign second_valid = fc_first ? i2c_go : fc_go;
  assign second_addr  = fc_first ? i2c_addr : fc_addr;
  assign second_data  = fc_first ? i2c_data : fc_data;

  // Register writes are decoded in the order taken with the window open, and
  // i_hold only gates the result. A mapped write never passes while i_hold is
  // asserted, and with it low both orders are the same. This keeps the
  // boundary flags off the decode and the parity trees.
  wire        open_i2c_valid;
  wire [15:0] open_i2c_addr;
  wire [15:0] open_i2c_data;
  wire        open_fc_valid;
  wire [15:0] open_fc_addr;
  wire [15:0] open_fc_data;
  wire        open_fc_first;
  wire        open_first_valid;
  wire [15:0] open_first_addr;
  wire [15:0] open_first_data;
  wire        open_second_valid;
  wire [15:0] open_second_addr;
  wire [15:0] open_second_data;

  assign open_i2c_valid    = i2c_held_reg || s_i2c_valid;
  assign open_i2c_addr     = i2c_held_reg ? i2c_held_addr_reg : s_i2c_addr;
  assign open_i2c_data     = i2c_held_reg ? i2c_held_data_reg : s_i2c_data;
  assign open_fc_valid     = fc_held_reg || s_fc_valid;
  assign open_fc_addr      = fc_held_reg ? fc_held_addr_reg : s_fc_addr;
  assign open_fc_data      = fc_held_reg ? fc_held_data_reg : s_fc_data;
  assign open_fc_first     = fc_held_reg && (!i2c_held_reg || !i2c_older_reg);
  assign open_first_valid  = open_fc_first ? open_fc_valid : open_i2c_valid;
  assign open_first_addr   = open_fc_first ? open_fc_addr : open_i2c_addr;
  assign open_first_data   = open_fc_first ? open_fc_data : open_i2c_data;
  assign open_second_valid = open_fc_first ? open_i2c_valid : open_fc_valid;
  assign open_second_addr  = open_fc_first ? open_i2c_addr : open_fc_addr;
  assign open_second_data  = open_fc_first ? open_i2c_data : open_fc_data;

  // -------------------------------------------------------------------------
  // Decode and legal range
  // -------------------------------------------------------------------------
  wire [ 8:0] first_index;
  wire [15:0] first_value;
  wire        first_accept;
  wire        first_range_err;
  wire        first_cmd;
  wire        first_parity;
  wire [ 8:0] second_index;
  wire [15:0] second_value;
  wire        second_accept;
  wire        second_range_err;
  wire        second_cmd;
  wire        second_parity;

  ctc_cfg_legal #(
      .N_BOARDS(N_BOARDS)
  ) u_first (
      .i_addr     (open_first_addr),
      .i_data     (open_first_data),
      .o_index    (first_index),
      .o_value    (first_value),
      .o_accept   (first_accept),
      .o_range_err(first_range_err),
      .o_cmd      (first_cmd)
  );

  ctc_cfg_legal #(
      .N_BOARDS(N_BOARDS)
  ) u_second (
      .i_addr     (open_second_addr),
      .i_data     (open_second_data),
      .o_index    (second_index),
      .o_value    (second_value),
      .o_accept   (second_accept),
      .o_range_err(second_range_err),
      .o_cmd      (second_cmd)
  );

  assign first_parity  = ^first_value;
  assign second_parity = ^second_value;

  // -------------------------------------------------------------------------
  // Register write enables
  // -------------------------------------------------------------------------
  // The second write wins on a shared register
  wire [   N_REGS-1:0] write_enable;
  wire [16*N_REGS-1:0] write_words;
  wire [   N_REGS-1:0] write_parity;

  genvar index;
  generate
    for (index = 0; index < N_REGS; index = index + 1) begin : g_write
      wire first_hit;
      wire second_hit;

      assign first_hit = open_first_valid && first_accept && (first_index == index);
      assign second_hit = open_second_valid && second_accept && (second_index == index);
      assign write_enable[index] = !i_hold && (first_hit || second_hit);
      assign write_words[16*index+:16] = second_hit ? second_value : first_value;
      assign write_parity[index] = second_hit ? second_parity : first_parity;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Shadow storage
  // -------------------------------------------------------------------------
  reg [CFG_W-1:0] shadow_reg;
  reg [CFG_W-1:0] shadow_next;
  reg [N_REGS-1:0] parity_reg;
  wire [N_REGS-1:0] parity_reset;
  wire [16*N_REGS-1:0] reset_words;

  integer board;
  integer channel;

  always @* begin
    shadow_next = shadow_reg;

    for (channel = 0; channel < N_CH; channel = channel + 1) begin
      if (i_move_write[channel]) begin
        shadow_next[F_CH_FINE+6*channel+:6]   = i_move_words[16*channel+:6];
        shadow_next[F_CH_COARSE+4*channel+:4] = i_move_words[16*channel+8+:4];
        shadow_next[F_CH_MASK+channel]        = i_move_words[16*channel+15];
      end
    end

    if (write_enable[R_PHASE]) begin
      shadow_next[F_PHASE+:6] = write_words[16*R_PHASE+:6];
    end
    if (write_enable[R_DEAD_TIME]) begin
      shadow_next[F_DEAD_TIME+:6] = write_words[16*R_DEAD_TIME+:6];
    end
    if (write_enable[R_L1A_DELAY]) begin
      shadow_next[F_L1A_DELAY+:4] = write_words[16*R_L1A_DELAY+:4];
    end
    if (write_enable[R_SKEW_A]) begin
      shadow_next[F_SKEW_A+:4] = write_words[16*R_SKEW_A+:4];
    end
    if (write_enable[R_SKEW_B]) begin
      shadow_next[F_SKEW_B+:4] = write_words[16*R_SKEW_B+:4];
    end
    if (write_enable[R_SKEW_SEL]) begin
      shadow_next[F_SKEW_SEL+:4] = write_words[16*R_SKEW_SEL+:4];
    end
    if (write_enable[R_L1_LATENCY]) begin
      shadow_next[F_L1_LATENCY+:9] = write_words[16*R_L1_LATENCY+:9];
    end
    if (write_enable[R_WINDOW]) begin
      shadow_next[F_WIN_LEN+:3] = write_words[16*R_WINDOW+:3];
      shadow_next[F_WIN_PRE+:3] = write_words[16*R_WINDOW+4+:3];
    end
    if (write_enable[R_ECR_LO]) begin
      shadow_next[F_ECR_LO+:16] = write_words[16*R_ECR_LO+:16];
    end
    if (write_enable[R_ECR_HI]) begin
      shadow_next[F_ECR_HI+:8] = write_words[16*R_ECR_HI+:8];
    end
    if (write_enable[R_ROAD_WIDTH]) begin
      shadow_next[F_ROAD_WIDTH+:2] = write_words[16*R_ROAD_WIDTH+:2];
    end
    if (write_enable[R_BUSY_THR]) begin
      shadow_next[F_BUSY_THR+:5] = write_words[16*R_BUSY_THR+:5];
    end
    if (write_enable[R_TP_MASK]) begin
      shadow_next[F_TP_MASK+:N_BOARDS] = write_words[16*R_TP_MASK+:N_BOARDS];
    end
    if (write_enable[R_TP_WIDTH]) begin
      shadow_next[F_TP_WIDTH+:6] = write_words[16*R_TP_WIDTH+:6];
    end
    if (write_enable[R_CAL_COUNT]) begin
      shadow_next[F_CAL_COUNT+:8] = write_words[16*R_CAL_COUNT+:8];
    end
    if (write_enable[R_CAL_SPACING]) begin
      shadow_next[F_CAL_SPACING+:8] = write_words[16*R_CAL_SPACING+:8];
    end
    if (write_enable[R_HIST_BOARD]) begin
      shadow_next[F_HIST_BOARD+:4] = write_words[16*R_HIST_BOARD+:4];
    end
    if (write_enable[R_STREAM_EN]) begin
      shadow_next[F_STREAM_EN] = write_words[16*R_STREAM_EN];
    end
    if (write_enable[R_STREAM_SLOTS]) begin
      shadow_next[F_STREAM_SLOTS+:5] = write_words[16*R_STREAM_SLOTS+:5];
    end
    if (write_enable[R_DRIFT_EN]) begin
      shadow_next[F_DRIFT_EN] = write_words[16*R_DRIFT_EN];
    end
    if (write_enable[R_GAP_BCID]) begin
      shadow_next[F_GAP_BCID+:12] = write_words[16*R_GAP_BCID+:12];
    end
    if (write_enable[R_DRIFT_PERIOD]) begin
      shadow_next[F_DRIFT_PERIOD+:8] = write_words[16*R_DRIFT_PERIOD+:8];
    end
    if (write_enable[R_DRIFT_XING]) begin
      shadow_next[F_DRIFT_XING+:5] = write_words[16*R_DRIFT_XING+:5];
    end
    if (write_enable[R_DRIFT_TARGET]) begin
      shadow_next[F_DRIFT_TARGET+:6] = write_words[16*R_DRIFT_TARGET+:6];
    end
    if (write_enable[R_DRIFT_AVG]) begin
      shadow_next[F_DRIFT_AVG+:3] = write_words[16*R_DRIFT_AVG+:3];
    end
    if (write_enable[R_DRIFT_THR]) begin
      shadow_next[F_DRIFT_THR+:4] = write_words[16*R_DRIFT_THR+:4];
    end
    if (write_enable[R_DRIFT_CAP]) begin
      shadow_next[F_DRIFT_CAP+:4] = write_words[16*R_DRIFT_CAP+:4];
    end
    if (write_enable[R_FAILOVER_EN]) begin
      shadow_next[F_FAILOVER_EN] = write_words[16*R_FAILOVER_EN];
    end
    if (write_enable[R_FCMD_PRIMARY]) begin
      shadow_next[F_FCMD_PRIMARY] = write_words[16*R_FCMD_PRIMARY];
    end
    if (write_enable[R_FAILOVER_LIMIT]) begin
      shadow_next[F_FAILOVER_LIMIT+:8] = write_words[16*R_FAILOVER_LIMIT+:8];
    end
    if (write_enable[R_R3_LATENCY]) begin
      shadow_next[F_R3_LATENCY+:9] = write_words[16*R_R3_LATENCY+:9];
    end
    if (write_enable[R_R3_BUFFERS]) begin
      shadow_next[F_R3_BUFFERS+:5] = write_words[16*R_R3_BUFFERS+:5];
    end
    if (write_enable[R_NOISE_FIRST]) begin
      shadow_next[F_NOISE_FIRST+:12] = write_words[16*R_NOISE_FIRST+:12];
    end
    if (write_enable[R_NOISE_LAST]) begin
      shadow_next[F_NOISE_LAST+:12] = write_words[16*R_NOISE_LAST+:12];
    end
    if (write_enable[R_NOISE_PERIOD]) begin
      shadow_next[F_NOISE_PERIOD+:4] = write_words[16*R_NOISE_PERIOD+:4];
    end
    if (write_enable[R_NOISE_THR]) begin
      shadow_next[F_NOISE_THR+:16] = write_words[16*R_NOISE_THR+:16];
    end
    if (write_enable[R_NOISE_AUTOMASK]) begin
      shadow_next[F_NOISE_AUTOMASK] = write_words[16*R_NOISE_AUTOMASK];
    end
    if (write_enable[R_NOISE_LIMIT]) begin
      shadow_next[F_NOISE_LIMIT+:9] = write_words[16*R_NOISE_LIMIT+:9];
    end

    for (board = 0; board < N_BOARDS; board = board + 1) begin
      if (write_enable[R_TP_DELAY+board]) begin
        shadow_next[F_TP_FINE+6*board+:6]   = write_words[16*(R_TP_DELAY+board)+:6];
        shadow_next[F_TP_COARSE+3*board+:3] = write_words[16*(R_TP_DELAY+board)+8+:3];
      end
    end

    for (channel = 0; channel < N_CH; channel = channel + 1) begin
      if (write_enable[R_CH_CFG+channel]) begin
        shadow_next[F_CH_FINE+6*channel+:6]   = write_words[16*(R_CH_CFG+channel)+:6];
        shadow_next[F_CH_COARSE+4*channel+:4] = write_words[16*(R_CH_CFG+channel)+8+:4];
        shadow_next[F_CH_MASK+channel]        = write_words[16*(R_CH_CFG+channel)+15];
      end
    end
  end

  ctc_cfg_view #(
      .N_BOARDS(N_BOARDS)
  ) u_reset_view (
      .i_cfg  (CFG_RESET),
      .o_words(reset_words)
  );

  // A move brings the parity of its word, and a write in the same cycle wins
  wire [N_REGS-1:0] move_enable;
  wire [N_REGS-1:0] move_parity;

  generate
    for (index = 0; index < N_REGS; index = index + 1) begin : g_parity
      if (index >= R_CH_CFG) begin : g_channel
        assign move_enable[index] = i_move_write[index-R_CH_CFG];
        assign move_parity[index] = i_move_parity[index-R_CH_CFG];
      end else begin : g_global
        assign move_enable[index] = 1'b0;
        assign move_parity[index] = 1'b0;
      end

      assign parity_reset[index] = ^reset_words[16*index+:16];

      always @(posedge clk) begin
        if (!rst_n) begin
          parity_reg[index] <= parity_reset[index];
        end else if (write_enable[index]) begin
          parity_reg[index] <= write_parity[index];
        end else if (move_enable[index]) begin
          parity_reg[index] <= move_parity[index];
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Channels written since the last commit
  // -------------------------------------------------------------------------
  // Cleared when a commit's deskew group loads. Held writes set the bit when
  // they land, after that load, so they count against the next boundary.
  reg [N_CH-1:0] written_reg;

  generate
    for (index = 0; index < N_CH; index = index + 1) begin : g_written
      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg[index] <= 1'b0;
        end else if (write_enable[R_CH_CFG+index]) begin
          written_reg[index] <= 1'b1;
        end else if (i_deskew_load) begin
          written_reg[index] <= 1'b0;
        end
      end
    end
  endgenerate

  assign o_written = written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= CFG_RESET;
    end else begin
      shadow_reg <= shadow_next;
    end
  end

  ctc_cfg_view #(
      .N_BOARDS(N_BOARDS)
  ) u_shadow_view (
      .i_cfg  (shadow_reg),
      .o_words(o_shadow_words)
  );

  assign o_shadow = shadow_reg;

  // -------------------------------------------------------------------------
  // Parity check
  // -------------------------------------------------------------------------
  // Not registered. The commit checks each group on the very values it loads
  // in the same cycle, so an upset between a registered check and the load
  // would pass unseen.
  generate
    for (index = 0; index < N_REGS; index = index + 1) begin : g_parity_check
      assign o_parity_err[index] = ^{o_shadow_words[16*index+:16], parity_reg[index]};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------------
  wire [4:0] open_command;
  wire [4:0] held_command;
  wire [4:0] command;
  reg        swap_reg;
  reg        release_reg;
  reg        clear_reg;
  reg        noise_release_reg;

  // While i_hold is asserted no parked write drains, so a command can only
  // come from the incoming writes.
  assign open_command = ((open_first_valid && first_cmd) ? open_first_data[4:0] : 5'd0) |
                        ((open_second_valid && second_cmd) ? open_second_data[4:0] : 5'd0);
  assign held_command = ((s_i2c_valid && (s_i2c_addr == `CTC_A_CMD)) ? s_i2c_data[4:0] : 5'd0) |
                        ((s_fc_valid && (s_fc_addr == `CTC_A_CMD)) ? s_fc_data[4:0] : 5'd0);
  assign command      = i_hold ? held_command : open_command;

  always @(posedge clk) begin
    if (!rst_n) begin
      swap_reg          <= 1'b0;
      release_reg       <= 1'b0;
      clear_reg         <= 1'b0;
      noise_release_reg <= 1'b0;
    end else begin
      swap_reg          <= command[`CTC_CMD_SWAP];
      release_reg       <= command[`CTC_CMD_RELEASE];
      clear_reg         <= command[`CTC_CMD_CLEAR];
      noise_release_reg <= command[`CTC_CMD_NOISE_RELEASE];
    end
  end

  assign o_commit        = command[`CTC_CMD_COMMIT];
  assign o_swap          = swap_reg;
  assign o_release       = release_reg;
  assign o_clear         = clear_reg;
  assign o_noise_release = noise_release_reg;

  // -------------------------------------------------------------------------
  // AUTO_MASK clear requests
  // -------------------------------------------------------------------------
  // The clear port takes one word a cycle, so both sources on one word are
  // merged. On two words the second, always the fast-command write, follows
  // one cycle later. Fast-command writes complete in phase 3, so the delay
  // never moves a clear past the load cycle (B, 0) + 1 of a boundary.
  function automatic is_auto_mask;
    input [15:0] addr;
    begin
      is_auto_mask = (addr[15:4] == A_AUTO_MASK[15:4]) && ({1'b0, addr[3:0]} < BOARD_COUNT);
    end
  endfunction

  wire        first_clr;
  wire        second_clr;
  wire        clr_merge;
  wire        clr_defer;
  reg         clr_late_reg;
  reg  [ 3:0] clr_late_word_reg;
  reg  [15:0] clr_late_data_reg;

  assign first_clr  = first_valid && is_auto_mask(first_addr);
  assign second_clr = second_valid && is_auto_mask(second_addr);
  assign clr_merge  = first_clr && second_clr && (first_addr[3:0] == second_addr[3:0]);
  assign clr_defer  = first_clr && second_clr && !clr_merge;

  always @(posedge clk) begin
    if (!rst_n) begin
      clr_late_reg <= 1'b0;
    end else begin
      clr_late_reg <= clr_defer;
    end
  end

  always @(posedge clk) begin
    if (clr_defer) begin
      clr_late_word_reg <= second_addr[3:0];
      clr_late_data_reg <= second_data;
    end
  end

  assign o_clr_valid = first_clr || second_clr || clr_late_reg;
  assign o_clr_word  = clr_late_reg ? clr_late_word_reg :
                       first_clr    ? first_addr[3:0] : second_addr[3:0];
  assign o_clr_data  = clr_late_reg ? clr_late_data_reg :
                       first_clr    ? first_data | (clr_merge ? second_data : 16'd0) : second_data;

  // -------------------------------------------------------------------------
  // Range errors
  // -------------------------------------------------------------------------
  // The events are registered before the count, because the write decode
  // and range check already fill the cycle.
  reg  [ 1:0] range_events_reg;
  wire [16:0] range_sum;
  reg         range_err_reg;
  reg  [15:0] range_err_cnt_reg;

  assign range_sum = {1'b0, range_err_cnt_reg} + {15'd0, range_events_reg};

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      range_events_reg  <= 2'd0;
      range_err_reg     <= 1'b0;
      range_err_cnt_reg <= 16'd0;
    end else begin
      range_events_reg <= {1'b0, !i_hold && open_first_valid && first_range_err} +
                          {1'b0, !i_hold && open_second_valid && second_range_err};
      if (range_events_reg != 2'd0) begin
        range_err_reg <= 1'b1;
      end
      range_err_cnt_reg <= range_sum[16] ? 16'hFFFF : range_sum[15:0];
    end
  end

  assign o_range_err     = range_err_reg;
  assign o_range_err_cnt = range_err_cnt_reg;

endmodule
